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

  static function void fail(string reason);
    if (failures == 0) first_reason = reason;
    failures++;
    if (failures <= 50) $display("ERROR: cycle %0d: %s", cycle, reason);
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
