class lgn_apb_driver;
  typedef enum {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } phase_e;

  virtual lgn_apb_if vif;
  phase_e phase;
  bit queued;
  bit finished;
  bit owner;
  int unsigned tickets;  // transfers asked for, served in order
  int unsigned serving;
  bit op_write;
  logic [lgn_pkg::APB_ADDR_W-1:0] op_addr;
  logic [lgn_pkg::APB_DATA_W-1:0] op_data;
  logic [lgn_pkg::APB_DATA_W-1:0] read_data;
  bit slave_error;
  bit in_reset;
  int unsigned transfers;
  int unsigned wait_states;
  longint cycle;
  longint done_cycle = -1;  // cycle of the last completed access phase

  function new(virtual lgn_apb_if vif);
    this.vif = vif;
    idle_outputs();
  endfunction

  function void idle_outputs();
    vif.psel = 0;
    vif.penable = 0;
    vif.pwrite = 0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  function void reset();
    phase = APB_IDLE;
    if (queued) begin
      finished = 1'b1;
      slave_error = 1'b1;
    end
    queued = 0;
  endfunction

  task transfer(bit write, logic [lgn_pkg::APB_ADDR_W-1:0] addr,
                inout logic [lgn_pkg::APB_DATA_W-1:0] data, output bit slverr);
    // Callers are served in the order they asked, so a thread that polls a register back
    // to back cannot keep another thread off the bus
    int unsigned ticket = tickets++;
    while (owner || serving != ticket) @(posedge vif.clk_i);
    owner = 1'b1;
    op_write = write;
    op_addr = addr;
    op_data = data;
    finished = 0;
    queued = 1'b1;
    while (!finished) @(posedge vif.clk_i);
    if (!write) data = read_data;
    slverr = slave_error;
    owner  = 0;
    serving++;
  endtask

  task write(logic [lgn_pkg::APB_ADDR_W-1:0] addr, logic [lgn_pkg::APB_DATA_W-1:0] data,
             output bit slverr);
    logic [lgn_pkg::APB_DATA_W-1:0] value = data;
    transfer(1'b1, addr, value, slverr);
  endtask

  task read(logic [lgn_pkg::APB_ADDR_W-1:0] addr, output logic [lgn_pkg::APB_DATA_W-1:0] data,
            output bit slverr);
    logic [lgn_pkg::APB_DATA_W-1:0] value = '0;
    transfer(1'b0, addr, value, slverr);
    data = value;
  endtask

  function void drive();
    if (in_reset) begin
      idle_outputs();
      phase = APB_IDLE;
      return;
    end
    case (phase)
      APB_IDLE: begin
        if (queued) begin
          vif.psel = 1;
          vif.penable = 0;
          vif.pwrite = op_write;
          vif.paddr = op_addr;
          vif.pwdata = op_write ? op_data : '0;
          vif.pstrb = op_write ? 4'hF : 4'h0;
          phase = APB_SETUP;
        end else begin
          idle_outputs();
        end
      end
      APB_SETUP: begin
        vif.penable = 1;
        phase = APB_ACCESS;
      end
      default: ;
    endcase
  endfunction

  function void sample ();
    if (in_reset || phase != APB_ACCESS) return;
    if (vif.pready) begin
      read_data = vif.prdata;
      slave_error = vif.pslverr;
      queued = 0;
      finished = 1'b1;
      done_cycle = cycle;
      transfers++;
      phase = APB_IDLE;
    end else begin
      wait_states++;
    end
  endfunction
endclass
