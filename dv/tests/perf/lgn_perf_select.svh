`include "perf/lgn_perf_test.svh"
`include "perf/lgn_perf_hit_latency.svh"
`include "perf/lgn_perf_hit_bandwidth.svh"
`include "perf/lgn_perf_miss_throughput.svh"
`include "perf/lgn_perf_isolation.svh"

function automatic lgn_test lgn_select_perf_test(string name);
  lgn_perf_hit_latency latency;
  lgn_perf_hit_bandwidth bandwidth;
  lgn_perf_miss_throughput throughput;
  lgn_perf_isolation isolation;
  case (name)
    "perf_hit_latency": begin
      latency = new(name);
      return latency;
    end
    "perf_hit_bandwidth_uniform", "perf_hit_bandwidth_one_slice": begin
      bandwidth = new(name, name == "perf_hit_bandwidth_one_slice", 1'b0);
      return bandwidth;
    end
    "perf_quota_hit_bandwidth_uniform", "perf_quota_hit_bandwidth_one_slice": begin
      bandwidth = new(name, name == "perf_quota_hit_bandwidth_one_slice", 1'b1);
      return bandwidth;
    end
    "perf_miss_throughput_clean", "perf_miss_throughput_dirty": begin
      throughput = new(name, name == "perf_miss_throughput_dirty", 1'b0);
      return throughput;
    end
    "perf_quota_miss_throughput_clean": begin
      throughput = new(name, 1'b0, 1'b1);
      return throughput;
    end
    "perf_isolation", "perf_isolation_512", "perf_isolation_pause": begin
      isolation = new(name, name == "perf_isolation_pause");
      return isolation;
    end
    default: return null;
  endcase
endfunction
