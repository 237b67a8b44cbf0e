// Random traffic from every port with checking by the memory-image model
class lgn_test_random extends lgn_test;
  string variant;

  function new(string name, string variant);
    super.new(name);
    this.variant = variant;
  endfunction

  function void backpressure_everywhere();
    foreach (env.port[index]) begin
      env.port[index].request_gap_percent = 30;
      env.port[index].response_ready_percent = 60;
    end
    foreach (env.mem[slice]) begin
      env.mem[slice].ar_ready_percent = 50;
      env.mem[slice].aw_ready_percent = 50;
      env.mem[slice].w_ready_percent  = 50;
      env.mem[slice].r_valid_percent  = 60;
      env.mem[slice].b_valid_percent  = 60;
    end
  endfunction

  virtual task run();
    lgn_traffic_cfg cfg = new();
    int unsigned resets = 0;
    cfg.requests_per_port = 300;
    cfg.conflict_sets = 4;
    cfg.conflict_tags = 24;
    cfg.parts = '{0, 1, 2, 3};
    env.full_flush_at_end = 1;
    env.wait_ready();

    case (variant)
      "mix": ;
      "backpressure": backpressure_everywhere();
      "dirty_evict": begin
        cfg.read_percent  = 25;
        cfg.write_percent = 55;
        cfg.conflict_sets = 2;
        cfg.conflict_tags = 40;
      end
      "flush": begin
        cfg.read_percent  = 40;
        cfg.write_percent = 40;
      end
      "hot_lines": begin
        cfg.hot_lines   = 3;
        cfg.hot_percent = 60;
      end
      "poison": cfg.poison_percent = 10;
      "malformed": cfg.malformed_percent = 10;
      "axi_reorder": begin
        foreach (env.mem[slice]) begin
          env.mem[slice].latency_min = 10;
          env.mem[slice].latency_max = 200;
          env.mem[slice].interleave  = 0;
        end
      end
      "axi_interleave": begin
        foreach (env.mem[slice]) begin
          env.mem[slice].latency_min = 5;
          env.mem[slice].latency_max = 40;
          env.mem[slice].r_valid_percent = 70;
        end
      end
      "axi_in_order": begin
        foreach (env.mem[slice]) begin
          env.mem[slice].reorder = 0;
          env.mem[slice].interleave = 0;
        end
      end
      "axi_errors": begin
        foreach (env.mem[slice]) begin
          env.mem[slice].rresp_error_percent = 5;
          env.mem[slice].bresp_error_percent = 5;
        end
      end
      "axi_stray": begin
        foreach (env.mem[slice]) begin
          env.mem[slice].stray_r_percent = 1;
          env.mem[slice].stray_b_percent = 1;
          env.mem[slice].early_r_percent = 2;
          env.mem[slice].early_b_percent = 2;
          env.mem[slice].extra_beat_percent = 5;
        end
      end
      "reset": resets = 3;
      "long": begin
        cfg.requests_per_port = 1500;
        cfg.conflict_sets = 16;
        backpressure_everywhere();
      end
      default: fail($sformatf("unknown random variant %s", variant));
    endcase

    fork
      env.random_traffic(cfg);
      begin
        for (int unsigned count = 0; count < resets; count++) begin
          env.wait_cycles(lgn_random::range(800, 3000));
          env.reset_dut(lgn_random::range(2, 40));
        end
      end
    join
    report();
  endtask

  task report();
    int unsigned retried = 0;
    int unsigned completed = 0;
    int unsigned reads = 0;
    int unsigned writes = 0;
    longint slowest = 0;
    foreach (env.port[index]) begin
      retried += env.port[index].retried;
      completed += env.port[index].completed;
    end
    foreach (env.mem[slice]) begin
      reads += env.mem[slice].reads;
      writes += env.mem[slice].writes;
    end
    foreach (env.traffic_sent[index]) begin
      lgn_tb_request request = env.traffic_sent[index];
      if (!request.done) fail($sformatf("%s: never answered", request.describe()));
      else if (!request.dropped && request.accept_cycle >= 0 &&
               request.done_cycle - request.accept_cycle > slowest)
        slowest = request.done_cycle - request.accept_cycle;
    end
    lgn_report::info($sformatf(
                     "%0d requests sent, slowest response %0d cycles after its handshake",
                     env.traffic_sent.size(),
                     slowest
                     ));
    lgn_report::info($sformatf(
                     "%0d responses, %0d retries, %0d memory reads, %0d memory writes, %0d reads checked, %0d during a write-back, %0d resets",
                     completed,
                     retried,
                     reads,
                     writes,
                     env.model.reads_checked,
                     env.model.reads_during_writeback,
                     env.resets
                     ));
  endtask
endclass
