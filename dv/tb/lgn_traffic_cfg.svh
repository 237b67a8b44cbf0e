class lgn_traffic_cfg;
  bit [7:0] ports = 8'hFF;
  int unsigned requests_per_port = 200;
  int unsigned read_percent = 50;
  int unsigned write_percent = 40;  // the rest are stashes
  int unsigned full_line_percent = 30;
  int unsigned two_beat_read_percent = 50;
  int unsigned poison_percent = 0;
  int unsigned malformed_percent = 0;
  logic [lgn_pkg::ADDR_W-1:0] address_base = 52'h0_0100_0000;
  int unsigned address_lines = 4096;  // footprint in lines
  int unsigned parts[$] = '{0};
  int unsigned max_outstanding = 16;
  int unsigned conflict_sets = 0;  // draw lines from this many sets of every slice
  int unsigned conflict_set_base = 7;
  int unsigned conflict_tags = 24;  // lines per set and slice
  int unsigned hot_lines = 0;  // a few lines of slice 0 that every port hits often
  int unsigned hot_percent = 0;
endclass
