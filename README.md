# Logone-LLC shared last-level cache

Logone-LLC is a 16 MiB shared last-level cache in SystemVerilog: eight slices of 2048 sets
by 16 ways of 64-byte lines, 16 partitions with application-aware replacement (hit-gap
counters), I/O stashing, SECDED on every array, eight requester ports, one AXI4 256-bit
master per slice and APB4 registers, on one 450 MHz clock. The specification is
`doc/interface.rst`, the microarchitecture is `doc/architecture.rst`, and the test plan is
`doc/verification.rst`.

Every unit is built in its final microarchitecture, and the top-level regression passes
apart from the tests listed under known issues. The design does not yet meet timing at
450 MHz, and the layout flow has not been run.

## Block diagram

```
 port 0..7 ──> lgn_dist ──> lgn_ingress ──> class queues ──> lgn_tag_pipe <── lgn_maint
   (req/rsp,     │ hash,       │ legality, retry,             │ tag RAM, lgn_repl    (walks, drain,
    grants)      │ per-port    │ credit, admission            │ (replacement RAM)     scrubber)
                 │ slice pick  v                              v
 port 0..7 <── lgn_dist <── lgn_slice_resp <── lgn_data_array <── hit
                                   ^                           miss ──> lgn_tracker ──> lgn_axi_master ──> AXI4
                                   └──────── lgn_line_buffer <────────────┘      <─────────┘
 APB4 ──> lgn_regs (configuration, maintenance, error records, interrupts, counters)    x8 slices
```

## Repository

| Path | Contents |
|---|---|
| `rtl/` | RTL, one module per file. `lgn_llc.f` is the full top (2048 sets), `lgn_slice.f` the layout slice (512 sets), `lgn_sim.f` adds the bound checkers in `rtl/chk/` |
| `rtl/lib/` | SECDED, FIFO, arbiter, reset synchronizer, RAM wrappers (ASAP7 macro tiling in synthesis, behavioural models with bit-flip injection in simulation, with the flip store in `lgn_sim_dpi.cpp`) |
| `dv/` | top-level testbench (`dv/tb`), tests (`dv/tests`), unit benches (`dv/unit`), mutant table (`dv/mutants.tsv`), runner `dv/run_tests.sh` |
| `doc/` | specification, architecture, design review, protocol models, verification plan |
| `sw/include/lgn_regs.h` | register header |
| `model/` | rumur models of retry and credit and of the tag pipeline |
| `syn/` | elaboration script, ASAP7 macro black boxes, synthesis configuration and SDC, timing script and report reader |

## Running

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full top, the layout slice and the simulation build (waivers in `rtl/lint/verilator.vlt`, each with its reason) |
| `make test` | every test in `dv/tests/list.txt`, `dv/tests/perf/list.txt` and `dv/unit/*/list.txt`, ending with `N passed, N failed` |
| `make elab` | Yosys (`read_slang`) elaborates the full top and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make mutants` | applies each row of `dv/mutants.tsv` that names a test to a copy of the design and runs that test |
| `make synth-slice`, `make synth-sta-slice` | ASAP7 synthesis of one slice at 2048 sets with the stock OpenROAD flow, and its timing at the slow (setup) and fast (hold) corners (outside CI) |
| `make synth` | the above plus the top level timed against a model of the slice, and `syn/report.py` (outside CI) |
| `make model` | the rumur models (outside CI, installs the Debian package `rumur`) |

The test command is `.ci/run`, which runs `make lint` and `make elab` side by side, then
`make test`. Every top-level test ends with its own verdict: a cycle watchdog in the bench
fails a test that stops making progress and prints the busy trackers, queue heads,
reservations and owed credits of every slice. The runner's wall-clock limit of 900
seconds is a backstop only. Tests marked `known` in a list still run and are counted in
the closing line, but do not fail the run. They are the known issues below.

## Features

What is built, with what has been run on it (all at the top level unless said):

- Distributor with XOR slice hash and per-slice round-robin over the port heads. On the
  return side every slice keeps one response queue per port, and every port picks its
  own slice round-robin, so a slice can serve several ports in one cycle.
- Ingress with legality checks, class reserves, and retry and credit built to the
  protocol model's rules (grants decided before admission, level-triggered, one
  round-robin per class, a time-out per reservation from its own grant). The credit
  tests of the model's cases CR-1, CR-2 and CR-4 pass.
- Tag pipeline with SECDED tags, same-set forwarding and replay, CAM lookups, set wait,
  no allocation, parked and write-back-buffer outcomes. Same-line order per port and
  class is kept through reissues (the tag pipeline model's cases TP-2 and TP-3 pass as
  `tp_write_reads` and `tp_victim_writes`).
- Replacement and partitioning: hit-gap counters in both aging modes, per-set partition
  recency, PHG and sPHG learning with thrash alternation, monitor sets, intervals with
  pending and active configuration, way masks, quotas, occupancy, parity with safe
  victim. Every hit, miss and victim is predicted exactly by the reference model in the
  `exact_*` tests, and the unit bench (`dv/unit/repl`, 18 tests) passes.
- 64 trackers with address CAM, chains, oldest-first set waiters, write-back buffer
  hits and memory ordering, and an AXI master that drops and logs stray R beats (one
  event a beat) and stray B responses.
- Data array of four banks with SECDED per 64 bits, read-modify-write, atomic
  correction and poison, where an uncorrectable word is kept uncorrectable after one
  more flip. Line buffer in one-read-one-write RAMs with SECDED on data and strobes.
- Registers with pending configuration, refused writes, error records, interrupts, and
  per-partition hit, miss and occupancy counters.
- Maintenance engine: reset sweep, clean and invalidate by address, by partition and of
  every line under traffic, revisiting busy ways and reporting done only after the B of
  every memory write pending at the end of the walk, quota drains that stop at the quota,
  and the patrol scrubber.
- I/O stashing with per-partition stash enable (`stash_enable`).

## Measured results

Figures from one run of `make test` on the design (eight cores, with other jobs
running). The targets are the specification's, per slice.

| Target (per slice) | Requirement | Measured | Make target |
|---|---|---|---|
| Unloaded hit latency | at most 16 cycles | 12 cycles worst, 192 hits (2048 sets) | `make test` (perf_hit_latency) |
| Hit bandwidth, uniform full-line reads from eight ports | at least 0.90 beats per cycle | 0.958 on the lowest slice, 0.972 mean (2048 sets) | `make test` (perf_hit_bandwidth_uniform) |
| Hit bandwidth, one-beat reads into one slice | at least 0.90 beats per cycle | 1.000 (2048 sets) | `make test` (perf_hit_bandwidth_one_slice) |
| Miss throughput, 160-cycle memory, clean victims | one fill every 4 cycles (0.25) | 0.277 fills per cycle on the lowest slice (2048 sets) | `make test` (perf_miss_throughput_clean) |
| Miss throughput, dirty victims | one fill every 4 cycles (0.25) | 0.272 fills and 0.272 write-backs per cycle on the lowest slice (2048 sets) | `make test` (perf_miss_throughput_dirty) |
| Isolation beside a full-rate streamer, no way masks | at least 90% of solo hit rate | 100% at 2048 sets, 90.6% at 512 sets | `make test` (perf_isolation, perf_isolation_512) |
| Isolation with a pause in the reuse partition | at least 90% of solo hit rate | 98.4% (2048 sets) | `make test` (perf_isolation_pause) |

| Check | Result | Make target |
|---|---|---|
| Top-level tests | 81 of 84 pass (83 tests at 512 sets, `rand_long` at 2048); the other three are known issues | `make test` |
| Performance tests | 8 of 8 pass | `make test` |
| Unit benches | replacement 18, data array 3, line buffer 3, SECDED 1, registers 5, all pass | `make test` |
| Mutants with a test (data array and line buffer rows) | 9 killed, 4 survived, 1 ended by the wall-clock limit, 1 gone (see known issues) | `make mutants` |
| One slice at 2048 sets, ASAP7 | 599,607 cells, 364 macros, 1.024e6 µm² | `make synth-slice` |
| Its timing at 450 MHz | setup WNS -1,821.7 ps, TNS -7,120,344.5 ps over 12,087 endpoints; hold WNS -1.0 ps | `make synth-sta-slice` |
| Retry and credit model, two trackers | no error, 2,906,124 states | `make model` |
| Tag pipeline model | no error, 6,312,644 states | `make model` |

Cells of one slice by unit (`make synth-slice`): trackers with their CAM 220,758, slice
response 132,923, data array 98,172, tag pipeline 80,753 (of which replacement 47,920),
line buffer 37,707, ingress 20,257, AXI master 8,918.

## Known issues

Each line is a failing test, a missed or unmeasured target, or a feature not built, with
its reason. Tests named here are marked `known` in their list.

- `rand_poison` and `rand_poison_flips` fail: a read returns a beat poisoned where the
  model expects it clean. The likely cause, not yet confirmed, is that the line buffer
  carries one poison bit per beat towards the data array, so a word that a partial-write
  miss writes whole over a poisoned fill beat is stored poisoned.
- `req_owed_saturation` ends at its cycle budget before the owed-credit count saturates.
  Whether the design or the test's budget is at fault is not yet known.
- Timing: one slice misses 450 MHz by 1.8 ns. Most failing paths are single gates
  driving 65 to 299 loads that synthesis left unbuffered (AXI write completion into all
  64 tracker entries, the occupancy count into the tracker tail flags, a bank queue
  pointer into the macro select, the replacement write register). The paths are listed
  in `syn/known_issues.txt`. They have not been pipelined yet. The top level and the
  eight slices together have not been synthesized or timed, and `make pnr` is not
  written.
- Mutants (deliberate one-line test bugs, each applied to a copy): 15 of the 30 rows
  (data array and line buffer) name their unit bench. In the last `make mutants` run
  M1, M4, M5, M8, M18, M19, M20, M29 and M30 were killed. M12, M23, M24 and M27
  survived and have no new test yet. M10 hangs the data array bench, which has no cycle
  watchdog, so the wall-clock limit ended it and it is not a kill. M15's line is gone.
  The other 15 rows lie in units that only the top-level bench exercises and name no
  test yet. Because of the survivors, `make mutants` is not part of `.ci/run` yet.
- The coverage and formal targets are not built.
- The top-level bench build takes about 13 minutes on eight idle cores. The slice is
  verilated as a hierarchical block, but the top-level model still contains its own
  copy of the slice, so the build is not shorter than before. Simulation of the whole
  top level runs at about 560 cycles per second (`req_owed_saturation`, 45,968 cycles in
  82 s of CPU), against an aim of 1,500.
- Two error events of the same AXI kind that meet while the first is still waiting to
  be logged are counted once (found by reading `lgn_tracker.sv`, not run).
- A busy tag entry that turns uncorrectable is rebuilt only when a lookup of its set
  reads it before the allocation ends.
- The tag pipeline model's case TP-1: a chain successor is woken at the install, so its
  DATA can leave before the chain head's. The specification lets responses of one port
  and class return in any order, so this is allowed at the ports, but it is stricter in
  the model.
- The scrubber reads one line every `SCRUB.PERIOD` + 1 cycles (MR-1 in the design
  review), and a walk step that meets an allocation two outcomes old can cost one extra
  lookup (MR-3).
- A clean that meets a BRESP error leaves the line clean, so memory can hold stale data
  (stated in the specification).
- The distributor ends a request at `last` or at its second transfer. This only differs
  from the specification for a port that sends three or more transfers.
- Counter wrap at 2^32 and error-record saturation at 0xFFFF are not reached at the top
  level in simulation. The register unit bench covers saturation of the request record.
- Protocol models: the retry-and-credit run with three trackers and a class reserve took
  1,146 s on four threads, over the five-minute limit, and has not been cut down, so
  `make model` fails on it. The tag-pipeline model is cut to one request on its second
  port.
- The response bound in the specification is reasoned, not proved.
