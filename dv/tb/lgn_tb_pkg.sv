package lgn_tb_pkg;
  import lgn_pkg::*;
`ifdef LGN_REPL_MODEL
  import lgn_repl_model_pkg::*;
`endif

  typedef class lgn_env;

  `include "lgn_random.svh"
  `include "lgn_report.svh"
  `include "lgn_line.svh"
  `include "lgn_memory_image.svh"
  `include "lgn_tb_request.svh"
  `include "lgn_ref_model.svh"
  `include "lgn_requester.svh"
  `include "lgn_axi_memory.svh"
  `include "lgn_apb_driver.svh"
  `include "lgn_reg_helper.svh"
  `include "lgn_traffic_cfg.svh"
  `include "lgn_env.svh"
  `include "lgn_test.svh"
endpackage
