# Logone-LLC shared last-level cache

Logone-LLC is a 16 MiB shared last-level cache in SystemVerilog: eight slices of 2048 sets
by 16 ways of 64-byte lines, 16 partitions with application-aware replacement (hit-gap
counters), SECDED on every array, eight requester ports, one AXI4 256-bit master per
slice and APB4 registers, on one 450 MHz clock. The specification is
`doc/interface.rst`, the microarchitecture is `doc/architecture.rst`, and the test plan is
`doc/verification.rst`.

This is a bring-up snapshot. Every unit is written in its final microarchitecture and
the whole design lints and elaborates, but the top-level regression does not pass yet.
The known-issues list below says exactly what runs and what does not.

## Block diagram

```
 port 0..7 ──> lgn_dist ──> lgn_ingress ──> class queues ──> lgn_tag_pipe <── lgn_maint
   (req/rsp,     │ hash,       │ legality, retry,             │ tag RAM, lgn_repl
    grants)      │ matching    │ credit, admission            │ (replacement RAM)
                 │             v                              v
 port 0..7 <── lgn_dist <── lgn_slice_resp <── lgn_data_array <── hit
                                   ^                           miss ──> lgn_tracker ──> lgn_axi_master ──> AXI4
                                   └──────── lgn_line_buffer <────────────┘      <─────────┘
 APB4 ──> lgn_regs (configuration, error records, interrupts, counters)    x8 slices
```

## Repository

| Path | Contents |
|---|---|
| `rtl/` | RTL, one module per file. `lgn_llc.f` is the full top (2048 sets), `lgn_slice.f` the layout slice (512 sets), `lgn_sim.f` adds the bound checkers in `rtl/chk/` |
| `rtl/lib/` | SECDED, FIFO, arbiter, reset synchronizer, RAM wrappers (ASAP7 macro tiling in synthesis, behavioural models with bit-flip injection in simulation) |
| `dv/` | top-level testbench (`dv/tb`), tests (`dv/tests`), unit benches (`dv/unit`), mutant table (`dv/mutants.tsv`), runner `dv/run_tests.sh` |
| `doc/` | specification, architecture, design review, protocol models, verification plan |
| `sw/include/lgn_regs.h` | register header |
| `model/` | rumur models of retry and credit and of the tag pipeline |
| `syn/` | elaboration script and ASAP7 macro black boxes |

## Running

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full top, the layout slice and the simulation build (waivers in `rtl/lint/verilator.vlt`, each with its reason) |
| `make test` | every test in `dv/tests/list.txt`, `dv/tests/perf/list.txt` and `dv/unit/*/list.txt`, ending with `N passed, N failed` |
| `make elab` | Yosys (`read_slang`) elaborates the full top and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make model` | the rumur models (outside CI, installs the Debian package `rumur`) |
| `make mutants` | runs the rows of `dv/mutants.tsv` that name a test |

The test command is `.ci/run`, which runs `make lint`, `make elab` and `make test`. The
benches are built first, then the tests run in parallel with a limit of 300 seconds each.
Tests marked `known` in a list are counted as failed in the closing line but do not fail
the run. They are the known issues below.

## Features

What is built, with what has been run on it:

- Distributor with XOR slice hash, per-slice round-robin, and request, grant and accept
  matching of per-port response queues. Ingress with legality checks, class reserves,
  and retry and credit built to the protocol model's rules (grants decided before
  admission, level-triggered, one round-robin per class). Retry with all trackers busy
  passes at the top level, and the three tests of the model's cases do not yet.
- Tag pipeline with SECDED tags, same-set forwarding and replay, CAM lookups, set wait,
  no allocation, parked and write-back-buffer outcomes.
- Replacement and partitioning: hit-gap counters in both aging modes, per-set partition
  recency, PHG and sPHG learning with thrash alternation, monitor sets, intervals with
  pending and active configuration, way masks, quotas, occupancy, parity with safe
  victim, hit, miss and occupancy counters. The unit bench (`dv/unit/repl`, 18 tests
  against an independent model) passes.
- 64 trackers with address CAM, chains, oldest-first set waiters, write-back buffer
  hits, memory ordering, and an AXI master with stray R and B detection.
- Data array of four banks with SECDED per 64 bits, read-modify-write, atomic
  correction and poison. Line buffer in one-read-one-write RAMs with SECDED on data and
  strobes.
- Registers with pending configuration, refused writes, error records and interrupts.
- Maintenance engine: the reset sweep, clean and invalidate walks (by address, by
  partition and of every line) that revisit busy ways and report done only after the B
  of every memory write chosen or outstanding at the end of the walk, quota drains that
  stop at the quota, and the patrol scrubber.

## Measured results

No performance target has been measured yet. The measurement tests exist
(`dv/tests/perf`, run by `make test`) and are listed as known issues.

| Target (per slice) | Requirement | Measured | Make target |
|---|---|---|---|
| Unloaded hit latency | at most 16 cycles | not measured | `make test` (perf_hit_latency) |
| Hit bandwidth | at least 90% of a beat per cycle | not measured | `make test` (perf_hit_bandwidth_*) |
| Miss throughput, 160-cycle memory | one fill every 4 cycles | not measured | `make test` (perf_miss_throughput_*) |
| Isolation | at least 90% of solo hit rate | not measured | `make test` (perf_isolation*) |

| Check | Result | Make target |
|---|---|---|
| Lint, three builds | clean with the listed waivers | `make lint` |
| Elaboration of the full top at 2048 sets | no latch, loop, undriven or multiply driven net | `make elab` |
| Top-level tests at 512 sets | 25 pass, the rest are known issues | `make test` |
| Replacement unit bench | 18 of 18 pass | `make test` |
| Retry and credit model, two trackers | no error, 2,906,124 states | `make model` |
| Tag pipeline model | no error, 6,312,644 states | `make model` |

## Known issues

Each line is a failing test, a missed or unmeasured target, or a feature not built, with
its reason. Tests named here are marked `known` in their list.

- Top-level tests that have not passed. Passing on the design, measured with the top-level
  bench at 512 sets: the six smoke tests, `rand_mix`, `rand_backpressure`, `rand_malformed`,
  `rand_axi_reorder`, `rand_axi_interleave`, `rand_axi_in_order`, `rand_axi_errors`,
  `rand_axi_stray`, `rand_hot_lines`, `rand_reset`, `exact_pause`, `retry_credit`,
  `retry_one_set`, `faulty_port`, `malformed`, `reset_first_cycle`, `apb_registers`,
  `hot_line` and `one_way_wait`. Every other top-level test is marked `known`:
  - flush, invalidate and drain tests (`rand_flush`, `rand_dirty_evict`, `rand_poison`,
    `flush_under_misses`, `invalidate_under_misses`, `maint_scopes`, `quota_occupancy`,
    `ecc_tag_double_occupancy`) have not been run at the top level since the maintenance
    engine was built, so they stay `known`;
  - `credit_other_class`, `credit_grant_timeout` and `credit_grant_before_retry` fail their
    checks of the protocol-model cases CR-1, CR-2 and CR-4 (cause not yet found);
  - `exact_access`, `exact_miss`, `exact_masks` and `exact_quota` did not finish within
    900 seconds (`exact_pause` finishes in about 75), so a hang is likely;
  - `writeback_hit`, `chains`, `chains_evict`, `same_cycle_miss`, the `ecc_*` tests,
    `waymask_dirty` and `stash_enable` did not finish within a 240-second run on a loaded
    machine, so their result is unknown;
  - `rand_long` and the 2048-set performance tests have not been run to completion.
- Performance targets are not measured. The tests exist in `dv/tests/perf` and are
  marked `known` until they have run.
- Maintenance engine: it has no bench of its own in `make test`, and the top-level tests
  that use it have not been run on it yet (see above). The walk time of a flush has not
  been measured by a make target.
- I/O stashing is built as the allocation rule (stash enable), but no top-level stash test
  has passed.
- `make synth` and `make pnr` are not written, so there is no cell count, timing or layout
  figure. Paths that are likely long at 450 MHz: the T4 victim choice into the outcome and
  the tracker update, the response matching in the distributor, and the 64-input
  round-robin arbiters.
- The coverage and formal targets are not built.
- Mutants: 30 rows are drawn in `dv/mutants.tsv` and none has a test yet, because no drawn
  line lies in a unit whose own tests pass. `make mutants` is therefore not part of CI.
- Protocol models: the retry-and-credit run with three trackers and a class reserve took
  1,146 s on four threads, over the five-minute limit, and has not been cut down, so
  `make model` fails on it. The tag-pipeline model is cut to one request on its second
  port. Its cases TP-1 to TP-3 are not yet folded into the specification, and TP-1 (the
  chain head keeps its entry until its response is handed over) has not been checked
  against the RTL.
- The AXI master logs a stray R once per burst, on its RLAST beat, where the specification
  asks for one event per beat.
- The tag pipeline reports one error event per cycle, and rebuilds one uncorrectable busy
  tag entry per row write. A failed fill whose own tag entry is uncorrectable leaves its
  partition's occupancy one too high until the way is evicted.
- The line buffer carries one poison bit per beat at its interfaces, does not write back a
  corrected word (a correctable error is logged at every read), and reports errors with
  `{bank, tracker}` as info.
- A clean that meets a BRESP error leaves the line clean, so memory can hold stale data
  (stated in the specification).
- The reservation time-out runs per port and class and restarts at every grant or use, so
  an older unused reservation can outlive 4,096 cycles while its pair stays active.
- The distributor ends a request at `last` or at its second transfer. This only differs
  from the specification for a port that sends three or more transfers.
- The response bound in the specification is reasoned, not proved.
- Unit benches for the data array (fails, cause open), the line buffer and SECDED (both
  pass when run by hand) are not yet wired into `make test`.
- The top-level bench takes about eleven minutes to build on eight cores.
