package lgn_tests_pkg;
  import lgn_pkg::*;
  import lgn_tb_pkg::*;

  `include "lgn_test_smoke.svh"
  `include "lgn_test_random.svh"
  `include "lgn_test_exact.svh"
  `include "lgn_test_protocol.svh"
  `include "lgn_test_hazard.svh"
  `include "lgn_test_ecc.svh"
  `include "lgn_test_config.svh"
  `include "lgn_test_credit.svh"
  `include "lgn_test_credit_lag.svh"
  `include "lgn_test_maint.svh"
  `include "lgn_test_errors.svh"
  `include "lgn_test_framing.svh"
  `include "lgn_test_array_events.svh"
  `include "lgn_test_race.svh"
  `include "lgn_test_credit_balance.svh"
  `include "lgn_test_set_wait.svh"
  `include "lgn_test_busy_ways.svh"
  `include "lgn_test_tag_rebuild.svh"
  `include "lgn_test_review_timing.svh"
  `include "lgn_test_quota_replay.svh"
  `include "lgn_test_flood.svh"
  `include "lgn_test_part_load.svh"
  `include "lgn_test_maint_load.svh"
  `include "lgn_test_ecc_load.svh"
  `include "lgn_test_reset_outputs.svh"
  `include "lgn_test_tag_busy_link.svh"
  `include "lgn_test_maint_slow_b.svh"
  `include "lgn_test_rsp_fairness.svh"
  `include "lgn_test_rsv_timeout.svh"
`ifdef LGN_PERF_TESTS
  `include "perf/lgn_perf_select.svh"
`endif
  `include "lgn_test_select.svh"
endpackage
