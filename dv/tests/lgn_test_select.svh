function automatic lgn_test lgn_select_test(string name);
  lgn_test_smoke smoke;
  lgn_test_random random;
  lgn_test_exact exact;
  lgn_test_protocol protocol;
  lgn_test_hazard hazard;
  lgn_test_ecc ecc;
  lgn_test_config config_test;
  lgn_test_maint maint;
  lgn_test_credit credit;
  lgn_test_credit_lag credit_lag;
  lgn_test_errors errors;
  lgn_test_framing framing;
  lgn_test_array_events array_events;
  lgn_test_race race;
  lgn_test_credit_balance credit_balance;
  lgn_test_set_wait set_wait;
  lgn_test_busy_ways busy_ways;
  lgn_test_tag_rebuild tag_rebuild;
  lgn_test_review_timing review_timing;
  lgn_test_quota_replay quota_replay;
  lgn_test_flood flood;
  lgn_test_part_load part_load;
  lgn_test_maint_load maint_load;
  lgn_test_ecc_load ecc_load;
  lgn_test_reset_outputs reset_outputs;
  lgn_test_tag_install_lookup tag_install_lookup;
  lgn_test_maint_slow_b maint_slow_b;
  lgn_test_rsp_fairness rsp_fairness;
  lgn_test_rsv_timeout rsv_timeout;
  lgn_test_claim_port claim_port;
  lgn_test_rsp_retry rsp_retry;
  lgn_test_rsp_reject rsp_reject;
  lgn_test_rsp_contend rsp_contend;
  lgn_test_rsp_reject_load rsp_reject_load;
  lgn_test_rsp_reject_path rsp_reject_path;
  lgn_test_rsp_reject_maint rsp_reject_maint;
  lgn_test_rsp_reject_room rsp_reject_room;
  lgn_test test = null;
  case (name)
    "smoke_read_miss", "smoke_read_hit", "smoke_write_hit", "smoke_write_miss",
        "smoke_partial_write", "smoke_two_beat_read": begin
      smoke = new(name, name.substr(6, name.len() - 1));
      test  = smoke;
    end
    "rand_mix", "rand_backpressure", "rand_dirty_evict", "rand_flush", "rand_hot_lines",
        "rand_poison", "rand_malformed", "rand_axi_reorder", "rand_axi_interleave",
        "rand_axi_in_order", "rand_axi_errors", "rand_axi_stray", "rand_reset", "rand_long": begin
      random = new(name, name.substr(5, name.len() - 1));
      test   = random;
    end
    "exact_access", "exact_miss", "exact_masks", "exact_quota", "exact_pause": begin
      exact = new(name, name.substr(6, name.len() - 1));
      test  = exact;
    end
    "retry_credit", "retry_one_set", "faulty_port", "malformed", "reset_first_cycle",
        "apb_registers": begin
      protocol = new(name, name);
      test = protocol;
    end
    "writeback_hit", "chains", "chains_evict", "same_cycle_miss", "hot_line", "one_way_wait",
        "flush_under_misses", "invalidate_under_misses", "maint_scopes": begin
      hazard = new(name, name);
      test   = hazard;
    end
    "ecc_single_bit_race", "ecc_double_bit_partial_write", "ecc_poison_flip",
        "ecc_tag_double_busy", "ecc_tag_double_occupancy", "ecc_repl_parity", "rand_poison_flips",
        "axi_rresp_fill", "axi_bresp", "axi_stray_r", "axi_stray_b", "axi_extra_r", "axi_early_r",
        "axi_early_b", "ecc_tag_double_busy_alone", "ecc_poison_refill", "axi_rresp_twice",
        "axi_bresp_twice", "axi_stray_b_twice", "req_opcode", "req_cross", "req_part", "req_credit", "req_owed_saturation",
        "req_rsv_timeout", "record_all_slices": begin
      ecc  = new(name, name);
      test = ecc;
    end
    "reg_refused": begin
      config_test = new(name, name);
      test = config_test;
    end
    "waymask_dirty", "quota_occupancy", "stash_enable", "maint_rand_flush",
        "maint_flush_under_misses", "maint_invalidate_under_misses", "maint_scope_commands",
        "maint_reset_mid_walk", "maint_first_cycle", "scrub_single_bit", "scrub_double_bit",
        "counters_partition", "scrub_period": begin
      maint = new(name, name);
      test  = maint;
    end
    "credit_other_class", "credit_grant_timeout", "credit_grant_before_retry": begin
      credit = new(name, name.substr(7, name.len() - 1));
      test   = credit;
    end
    "credit_lag_walk", "credit_lag_write": begin
      credit_lag = new(name, name.substr(11, name.len() - 1));
      test = credit_lag;
    end
    "exact_gap_zero", "exact_rollover", "exact_pause_reuse": begin
      exact = new(name, name.substr(6, name.len() - 1));
      test  = exact;
    end
    "read_write_one_port", "tp_read_twice", "tp_write_reads", "tp_victim_writes": begin
      hazard = new(name, name);
      test   = hazard;
    end
    "ecc_lbuf_victim_single_before", "ecc_lbuf_victim_double_before",
        "ecc_lbuf_victim_single_after", "ecc_lbuf_victim_double_after", "ecc_lbuf_request",
        "ecc_drain_over_quota", "ecc_stash_rresp", "ecc_tag_busy_long", "ecc_tag_busy_dirty",
        "ecc_tag_busy_waiters", "ecc_tag_busy_failed_fill", "ecc_tag_busy_walk",
        "ecc_tag_busy_scrub", "ecc_tag_busy_long_alone", "ecc_tag_busy_dirty_alone",
        "ecc_tag_busy_failed_fill_alone": begin
      ecc  = new(name, name);
      test = ecc;
    end
    "err_bresp_clean", "err_rresp_slices", "err_rresp_waiters", "err_stray_run", "err_req_burst",
        "err_req_owed_ports", "err_rsv_timeouts", "err_count_saturation", "err_clear_same_cycle",
        "err_irq_masking", "err_reg_refused_kept", "err_ce_slices": begin
      errors = new(name, name);
      test   = errors;
    end
    "frame_illegal_transfers", "frame_extra_transfer", "frame_missing_transfer": begin
      framing = new(name, name);
      test = framing;
    end
    "data_ue_burst", "data_ue_beside", "data_ce_ue_mixed", "data_ce_ue_beside": begin
      array_events = new(name, name);
      test = array_events;
    end
    "race_same_line", "race_join_fill", "race_join_fail", "race_busy_tag", "race_writeback_b",
        "race_set_wait", "race_stale_hit", "race_reset": begin
      race = new(name, name.substr(5, name.len() - 1));
      test = race;
    end
    "credit_balance": begin
      credit_balance = new(name);
      test = credit_balance;
    end
    "set_wait_line_burst": begin
      set_wait = new(name);
      test = set_wait;
    end
    "maint_part_busy_way", "drain_busy_way": begin
      busy_ways = new(name, name);
      test = busy_ways;
    end
    "ecc_tag_busy_rebuilt_join", "ecc_tag_busy_join_alone": begin
      tag_rebuild = new(name);
      test = tag_rebuild;
    end
    "quota_boundary_behind", "quota_drain_beside_miss", "fill_parity_flood",
        "drain_beside_fills": begin
      review_timing = new(name, name);
      test = review_timing;
    end
    "quota_replay_edge": begin
      quota_replay = new(name);
      test = quota_replay;
    end
    "flood_fill", "flood_scrub", "quota_edge_replay", "quota_drain_victims": begin
      flood = new(name, name);
      test  = flood;
    end
    "part_quota_in_flight", "part_mask_in_flight", "part_drain_order", "part_exact_pressure",
        "part_exact_miss_aging":
    begin
      part_load = new(name, name);
      test = part_load;
    end
    "maint_load_commands", "maint_load_partition", "maint_load_stash_quota",
        "maint_load_counters", "maint_load_reset", "maint_load_mix": begin
      maint_load = new(name, name);
      test = maint_load;
    end
    "ecc_load_record_clears", "ecc_load_scrub_misses", "ecc_load_dirty_victims",
        "ecc_load_clean_flips", "ecc_load_buffer_flips": begin
      ecc_load = new(name, name);
      test = ecc_load;
    end
    "reset_outputs": begin
      reset_outputs = new(name);
      test = reset_outputs;
    end
    "ecc_tag_busy_install_lookup": begin
      tag_install_lookup = new(name);
      test = tag_install_lookup;
    end
    "maint_clean_slow_b": begin
      maint_slow_b = new(name);
      test = maint_slow_b;
    end
    "rsp_fairness_full_line", "rsp_fairness_one_beat": begin
      rsp_fairness = new(name, name.substr(13, name.len() - 1));
      test = rsp_fairness;
    end
    "rsv_timeout_port": begin
      rsv_timeout = new(name);
      test = rsv_timeout;
    end
    "claim_port_wait", "claim_port_edge", "claim_port_returned": begin
      claim_port = new(name, name.substr(11, name.len() - 1));
      test = claim_port;
    end
    "rsp_retry_cross_slice", "rsp_retry_same_slice": begin
      rsp_retry = new(name, name.substr(10, name.len() - 1));
      test = rsp_retry;
    end
    "rsp_reject_error", "rsp_reject_retry", "rsp_reject_all_slices": begin
      rsp_reject = new(name, name.substr(11, name.len() - 1));
      test = rsp_reject;
    end
    "rsp_reject_contend", "rsp_reject_flood": begin
      rsp_contend = new(name, name.substr(4, name.len() - 1));
      test = rsp_contend;
    end
    "rsp_reject_load": begin
      rsp_reject_load = new(name);
      test = rsp_reject_load;
    end
    "rsp_path_reads", "rsp_path_writes", "rsp_path_retry", "rsp_path_walk", "rsp_path_scrub": begin
      rsp_reject_path = new(name, name.substr(9, name.len() - 1));
      test = rsp_reject_path;
    end
    "rsp_reject_maint_write", "rsp_reject_maint_read": begin
      rsp_reject_maint = new(name, name.substr(17, name.len() - 1));
      test = rsp_reject_maint;
    end
    "rsp_reject_room_error", "rsp_reject_room_hit", "rsp_reject_room_busy_error",
        "rsp_reject_room_busy_hit", "rsp_reject_room_split_error", "rsp_reject_room_slow_error",
        "rsp_reject_room_slow_hit": begin
      rsp_reject_room = new(name, name.substr(16, name.len() - 1));
      test = rsp_reject_room;
    end
    default: test = null;
  endcase
`ifdef LGN_PERF_TESTS
  if (test == null) test = lgn_select_perf_test(name);
`endif
  return test;
endfunction
