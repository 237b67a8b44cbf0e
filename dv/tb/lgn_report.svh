class lgn_report;
  static int unsigned failures = 0;
  static string first_reason = "";
  static longint cycle = 0;
  static int unsigned verbosity = 0;
  static
  longint
  stall_cycles = 0;  // cycles in which a port held rsp_ready low with a response offered
  static longint latency_bound = 0;  // the specification's L, as seen so far
  static longint unsigned maint_polls = 0;  // MAINT_STATUS reads while a command is awaited
  static bit tracing;  // +TRACE_LINE given
  static logic [lgn_pkg::LINE_ADDR_W-1:0] trace_line;

  // The cycle watchdog in the top level prints the state dump when one is asked for, and
  // ends the test after it when finish_requested is set
  static bit dump_requested;
  static bit finish_requested;
  static int unsigned dumps;

  static function void fail(string reason);
    if (failures == 0) first_reason = reason;
    failures++;
    if (failures <= 50) $display("ERROR: cycle %0d: %s", cycle, reason);
  endfunction

  // Ask for one dump of the ports and the slices' trackers and ingress state
  static function void request_dump();
    if (dumps == 0) dump_requested = 1'b1;
  endfunction

  // Fail, dump the state and end the test at the next clock edge
  static function void fail_and_finish(string reason);
    fail(reason);
    dump_requested   = 1'b1;
    finish_requested = 1'b1;
  endfunction

  static function void note(string text);
    if (verbosity > 0) $display("NOTE: cycle %0d: %s", cycle, text);
  endfunction

  // Requests, memory transactions and model updates of one line, for debugging
  static function void trace(logic [lgn_pkg::LINE_ADDR_W-1:0] line, string text);
    if (tracing && line == trace_line) $display("TRACE: cycle %0d: line %h: %s", cycle, line, text);
  endfunction

  static function void info(string text);
    $display("INFO: cycle %0d: %s", cycle, text);
  endfunction
endclass
