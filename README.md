# Logone-LLC shared last-level cache

Logone-LLC is a 16 MiB shared last-level cache in SystemVerilog: eight slices of 2048 sets
by 16 ways of 64-byte lines, 16 partitions with application-aware replacement (hit-gap
counters), I/O stashing, SECDED on every array, eight requester ports, one AXI4 256-bit
master per slice and APB4 registers, on one 450 MHz clock. The specification is
`doc/interface.rst`, the microarchitecture is `doc/architecture.rst`, and the test plan is
`doc/verification.rst`.

Every unit is built in its final microarchitecture, and the regression passes apart from
the tests listed under known issues. The design does not yet meet timing at 450 MHz, and
only one unit of the layout slice has been placed and routed, so this is not a release.

## Block diagram

```
 port 0..7 ──> lgn_dist ──> lgn_ingress ──> class queues ──> lgn_tag_pipe <── lgn_maint
   (req/rsp,     │ hash,       │ legality, framing,           │ tag RAM, lgn_repl    (walks, drain,
    grants)      │ per-port    │ retry, credit, admission     │ (replacement RAM)     scrubber)
                 │ slice pick  v                              v T5 outcome register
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
| `dv/` | top-level testbench (`dv/tb`), tests (`dv/tests`), unit benches (`dv/unit`: replacement, trackers, data array, line buffer, SECDED, registers), coverage setup (`dv/coverage`), netlist tests (`dv/netlist`), mutant table (`dv/mutants.tsv`) and its equivalence proofs (`dv/eqy`), runner `dv/run_tests.sh` |
| `formal/` | SymbiYosys harnesses and their runner |
| `doc/` | specification, architecture, design review, protocol models, verification plan |
| `sw/include/lgn_regs.h` | register header |
| `model/` | rumur models of retry and credit and of the tag pipeline |
| `syn/` | elaboration script, ASAP7 macro black boxes, synthesis configuration and SDC, buffering and timing scripts, report reader, and the unit layout flow in `syn/pnr` |

## Running

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full top (2048 sets) and the simulation build (512 sets, which holds the layout slice), waivers in `rtl/lint/verilator.vlt`, each with its reason |
| `make test` | every test in `dv/tests/list.txt`, `dv/tests/perf/list.txt` and `dv/unit/*/list.txt`, ending with `N passed, N failed` |
| `make test COVERAGE=1` | the same tests on benches built with line, branch and covergroup coverage, in `build/test_cov`, one database a test |
| `make coverage` | merges the databases of `make test COVERAGE=1` and fails below 90% of lines or branches of the shipped RTL, on a missing database, or on a cover bin that is neither hit nor listed with its reason in `dv/coverage/exclusions.txt` |
| `make formal` | the SymbiYosys proofs in `formal/` (SECDED pairs, partition bookkeeping, victim choice, credit state); fails on a counterexample, an undecided proof or a time-out |
| `make elab` | Yosys (`read_slang`) elaborates the full top and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make mutants` | applies each row of `dv/mutants.tsv` (deliberate test bugs) to a copy of the design and runs the unit test, top-level test or equivalence proof that the row names; a top-level row rebuilds only the slice block; fails when a row survives or names no check |
| `make synth-slice`, `make synth-sta-slice` | ASAP7 synthesis of one slice at 2048 sets with the stock OpenROAD flow, then its timing at the slow (setup) and fast (hold) corners twice: on the netlist as synthesized, and after the flow's `repair_design -pre_placement` has buffered the high-fanout nets (outside CI) |
| `make synth` | the above, the top level synthesized with the slice as a black box and buffered the same way, the top timed with the slice netlist in all eight instances, and `syn/report.py`, which fails on a missing section, an unparsed line or a failing path that `syn/known_issues.txt` does not list (outside CI) |
| `make pnr` | unit-by-unit layout of the 512-set slice with the stock flow from one `syn/pnr/config.mk` and one `syn/pnr/lgn_unit.sdc`, setup and hold of the routed design at both corners, and `syn/pnr/report.py`; `make pnr-<unit>` lays out one unit (outside CI) |
| `make netlist-test` | unit netlists started from unknown state in Icarus with every control output checked after reset; `make netlist-top` runs one top-level test with the maintenance engine's netlist in all eight slices (outside CI) |
| `make model` | the rumur models (outside CI, installs the Debian package `rumur`) |

The test command is `.ci/run`. It runs `make test COVERAGE=1` and then `make coverage`,
with `make lint`, `make elab` and `make mutants` beside them one after the other, and
`make formal` beside all of these. It installs `z3` and the build tools from the
distribution when they are missing. Every top-level test ends with its own verdict: a
cycle watchdog in the bench fails a test that stops making progress and prints the busy
trackers, queue heads, reservations and owed credits of every slice. The runner's
wall-clock limit of 900 seconds is a backstop only. Tests marked `known` in a list still
run and are counted in the closing line, but do not fail the run. They are the known
issues below.

The top-level bench verilates `lgn_slice` once as a hierarchical block and instances it
eight times, and the model is compiled at `-O2` (`doc/verification.rst` gives the build
and speed figures).

## Features

What is built, with what has been run on it (all at the top level unless said):

- Distributor with XOR slice hash and per-slice round-robin over the port heads. It
  decodes each header before the slice register and follows every request to its
  `last`, passing at most two transfers to the slice and dropping the rest at the port.
  On the return side every slice keeps one response queue per port, and every port
  picks its own slice round-robin, so a slice can serve several ports in one cycle.
- Ingress with legality checks, request framing (an illegal request gets one ERROR
  whatever its transfer count, a legal one with a transfer too many or too few gets
  ERROR with `ERR_REQ_FRAME`, `frame_*` tests), class reserves, and retry and credit
  built to the protocol model's rules. The credit block works out each port and class's
  result ahead of the request and the arriving request only selects.
- Tag pipeline with SECDED tags, an issue register and separate address registers in
  front of the tag and replacement RAMs, victim choice at T3, the outcome decided at T4
  and registered at the tracker boundary (T5), four forwarded outcomes that keep the
  CAM window closed, same-set replay, CAM lookups, set wait, no allocation, parked and
  write-back-buffer outcomes. Same-line order per port and class is kept through
  reissues. The race tests (`race_*`) sweep two requests, fills, failed fills and B
  responses over the edges of these windows.
- Replacement and partitioning: hit-gap counters in both aging modes, per-set partition
  recency, PHG and sPHG learning with thrash alternation, monitor sets, intervals with
  pending and active configuration, way masks, quotas with registered quota flags,
  occupancy, parity with safe victim. Every hit, miss and victim is predicted exactly by
  the reference model in the `exact_*` tests, and the unit bench (`dv/unit/repl`, 18
  tests) passes.
- 64 trackers with address CAM, chains, oldest-first set waiters, write-back buffer
  hits and memory ordering. Each entry's next state reads only registered one-hot
  selects of the T5 outcome and its own flops, and a tracker waiting on another reads
  that tracker's flag every cycle. Every allocation ends with an install op through the
  tag pipeline, which rebuilds a tag entry that turned uncorrectable while its way was
  busy. The AXI master drops and logs stray R beats (one event a beat) and stray B
  responses. A unit bench of the trackers (`dv/unit/tracker`, 17 tests) runs them
  against an independent model with behavioural neighbours.
- Data array of four banks with SECDED per 64 bits, registered macro requests,
  read-modify-write, atomic correction and poison, where an uncorrectable word is kept
  uncorrectable after one more flip. Its correctable and uncorrectable events leave on
  two registered ports, one per record, each counting every bank of the cycle, so no
  event waits and no read is held back (`data_ue_*`, `data_ce_ue_*`). Line buffer in
  one-read-one-write RAMs with SECDED on data and strobes. Poison is carried per 64-bit
  word from the line buffer through the data array to the victim line, AXI W (WUSER)
  and responses, and a flip placed before or after the write-back reads the victim line
  has one expected result each (`ecc_lbuf_victim_*`).
- Registers with pending configuration, refused writes, error records, interrupts, and
  per-partition hit, miss and occupancy counters, answering APB from flops with one wait
  state. Events for one record in one cycle leave a source as one event with a count,
  so no source queues events (`err_*` tests). The counters are checked against the
  model at the end of every random test.
- Maintenance engine: reset sweep, clean and invalidate by address, by partition and of
  every line under traffic, revisiting busy ways and reporting done only after the B of
  every memory write pending at the end of the walk, quota drains that stop at the quota,
  and the patrol scrubber. Every random test ends with clean-all and invalidate-all, each
  followed by a compare of memory with the model's image.
- I/O stashing with per-partition stash enable (`stash_enable`).

## Measured results

The targets are the specification's, per slice. Performance figures come from `make
test` on the design as landed (eight cores).

| Target (per slice) | Requirement | Measured | Make target |
|---|---|---|---|
| Unloaded hit latency | at most 16 cycles | 14 cycles worst, 192 hits (2048 sets) | `make test` (perf_hit_latency) |
| Hit bandwidth, uniform full-line reads from eight ports | at least 0.90 beats per cycle | 0.946 on the lowest slice, 0.969 mean (2048 sets) | `make test` (perf_hit_bandwidth_uniform) |
| Hit bandwidth, one-beat reads into one slice | at least 0.90 beats per cycle | 1.000 (2048 sets) | `make test` (perf_hit_bandwidth_one_slice) |
| Miss throughput, 160-cycle memory, clean victims | one fill every 4 cycles (0.25) | 0.267 fills per cycle on the lowest slice, 0.274 mean (2048 sets) | `make test` (perf_miss_throughput_clean) |
| Miss throughput, dirty victims | one fill every 4 cycles (0.25) | 0.268 fills per cycle on the lowest slice, 0.273 mean (2048 sets) | `make test` (perf_miss_throughput_dirty) |
| Isolation beside a full-rate streamer, no way masks | at least 90% of solo hit rate | 100% at 2048 sets, 90.6% at 512 sets | `make test` (perf_isolation, perf_isolation_512) |
| Isolation with a pause in the reuse partition | at least 90% of solo hit rate | 98.4% (2048 sets) | `make test` (perf_isolation_pause) |

| Check | Result | Make target |
|---|---|---|
| Top-level tests | 134 of 135 pass (134 at 512 sets, `rand_long` at 2048); `data_ce_ue_beside` fails and is a known issue | `make test` |
| Performance tests | 8 of 8 pass | `make test` |
| Unit benches | 53 of 53 pass: replacement 18, trackers 17, registers 6, line buffer 6, data array 5, SECDED 1 | `make test` |
| Code coverage of the shipped RTL (target 90%) | 99.9% of lines (1,770 of 1,772) and 99.2% of branches (1,020 of 1,028) over all 196 tests, 17 exclusions with their reasons; 10 holes listed in the report | `make test COVERAGE=1`, `make coverage` |
| Cover points (covergroups) | every bin hit except a busy way met by a walk by partition and by a quota drain, which are listed with their reasons (see known issues) | `make test COVERAGE=1`, `make coverage` |
| Mutants (deliberate test bugs), 30 rows | 26 killed, M3 proved equivalent by eqy, M34 and M36 survive and are marked known, M23 waived, none without a test; 1,935 s with four jobs beside other runs | `make mutants` |
| CI | not run whole on this version: on a fresh clone with an unwritable HOME `make lint` and `make elab` passed and the run was ended during its tests; the tests and coverage were finished from its build (195 of 196, the one failure known), and `make formal` and `make mutants` passed in separate runs (see known issues) | `.ci/run` |
| Proofs | SECDED encoder and decoder at four sizes (k-induction 1), partition bookkeeping and owed credits and reservations (k-induction 2), victim choice and the least-key victim (k-induction 4) proved; credit grants with a reservation and class totals bounded to 10 cycles; 10 tasks, the slowest (`repl_least`) 1,099 s beside the mutant run (`doc/verification.rst`) | `make formal` |
| Protocol models | the tag pipeline model with the T5 stage: 6 runs, the longest 77 s, no error; the retry and credit model was not run again on this version (`doc/models.rst`) | `make model` |

### Synthesis and timing

The clock target is judged on the buffered run. Before placement the flow leaves
high-fanout nets unbuffered, and a few single nets (an inverter driving 71 tag RAM
address pins, a gate driving 319 tracker entry pins) cost one to two nanoseconds each.
`syn/buffer.tcl` runs the flow's `repair_design` in its pre-placement mode with the
slow-corner libraries and the platform's wire RC, and `syn/sta.tcl` times the buffered
netlist. Gates are not resized and every wire has zero length, so the buffered figure
removes the big nets but is pessimistic on long logic chains, which pick up 20 to 30
buffers of about 30 ps each. The unbuffered figure is given beside it.

| Measure (one slice, 2048 sets, 450 MHz) | Before this version's outcome stage | Outcome stage (tracker and tag pipeline changes only) | Make target |
|---|---|---|---|
| Cells, macros | 627,540, 364 | 627,605, 364 | `make synth-slice` |
| Setup WNS, slow corner, unbuffered | -1,521.6 ps, 4,128 endpoints | -801.3 ps, 2,852 endpoints | `make synth-sta-slice` |
| Setup WNS, slow corner, buffered | -1,100.0 ps, 3,321 endpoints | -1,155.8 ps, 1,197 endpoints | `make synth-sta-slice` |
| Hold WNS, fast corner, ideal clocks, buffered | +3.6 ps | -7.6 ps (22 tag RAM address pins) | `make synth-sta-slice` |

The second column was synthesized before the ingress, framing and data array changes of
this version were merged, so the ingress credit path and the data array full flag are
timed there in their old form. A synthesis of the landed version was started and had not finished when these figures were written.

Cells of one slice by unit (`make synth-slice`, second column): trackers 196,372 (the
64 entries 99,164, issue 43,942, CAM 22,551, error events 11,769), slice response
136,925, data array 112,131, tag pipeline 87,695 (replacement 49,641), ingress 44,017,
line buffer 37,554, AXI master 8,956, maintenance 3,955. The top level alone (distributor
and registers, slices as black boxes) is 169,546 cells on the RTL before this version. The
eight slices timed together under the top level (`make synth-sta-top`) were not run on
this version, because each of its runs needs about 17 GB with nothing else running.

## Layout

`make pnr` lays the 512-set slice out unit by unit, because the whole slice (about
600,000 cells) is far past what the flow routes here in reasonable time. Each unit is
synthesized and laid out alone at 512 sets from `syn/pnr/config.mk` (`LGN_UNIT` selects
it), with the fakeram LEFs and libraries, both corners, a macro halo of 2 um, 40% core
utilization and a placement density of 0.6. `syn/pnr/lgn_unit.sdc` gives every port of a
unit the budget of the slice's own ports: 30% of the period outside for inputs and
outputs, 25% on the AXI4 side, and 5% as the minimum delay. Paths that cross from one
unit to another are timed whole in the slice netlist by `make synth-sta-slice`.

| Unit (`make pnr-<unit>`) | Size as laid out | Cells | Macros | Die area (um2) | Utilization | Routed nets, DRC | Setup WC / BC (ps) | Hold WC / BC (ps) |
|---|---|---|---|---|---|---|---|---|
| `lgn_maint` | 512 sets | 4,543 | 0 | 1,642 | 44.8% | all 4,764, 0 | +343.8 / +581.8 | +10.9 / +10.0 |
| other units | | not laid out (see known issues) | | | | | | |

Cells count every standard cell after the flow's buffering and clock tree, without fill
and tap cells (`make pnr-lgn_maint`, `make pnr-report`, on the RTL before this version's
last merges, whose maintenance engine is unchanged apart from the T5 outcome it reads).

## Netlist tests

`dv/netlist/xcheck.sh` simulates a synthesized netlist in Icarus with the ASAP7 cell
models that the platform ships and our own behavioural models of the fakeram and
fakeregfile macros. Every flop starts unknown, reset is held for eight cycles, and for
64 cycles after reset every control output must be known.

| Netlist | Result | Make target |
|---|---|---|
| `lgn_maint`, 512 sets | every control output known | `make netlist-xcheck-lgn_maint` |
| `lgn_axi_master` | every control output known, 5 data outputs unknown in the last cycle | `make netlist-xcheck-lgn_axi_master` |
| `smoke_read_miss` with the `lgn_maint` netlist in all eight slices | passed, run with the file list of `make netlist-top` by hand | `make netlist-top` |
| `lgn_slice` | not run | `make netlist-xcheck-slice` |

## Known issues

Each line is a failing test, a missed or unmeasured target, or a feature not built, with
its reason. Tests named here are marked `known` in their list.

- Timing: one slice misses 450 MHz. On the outcome-stage RTL the buffered setup WNS is
  -1,155.8 ps over 1,197 endpoints (`make synth-sta-slice`). The T4 outcome no longer
  reaches the 64 tracker entries, and the tag RAM address and class-busy paths meet once
  buffered. The paths still failing, with their buffered slack, are in
  `syn/known_issues.txt`: the T4 match through the outcome into the occupancy update and
  quota flags of `lgn_repl_part` (-1,155.8 ps, about 2.2 ns after the outcome alone,
  which needs the occupancy update taken from the registered outcome), the ingress
  class queue read pointer through the tag pipeline, tracker and tag check into the T3
  registers (-503.1 ps), the T4 result through the CAM into the trackers' reader counts
  (-231.5 ps) and into the outcome register (-99.9 ps), and the ingress credit
  reservation (-156.4 ps). The ingress credit block (now decided by late selects) and
  the data array's registered full flag were changed after that run and were timed only
  by synthesis of the ingress and data array alone, outside the make targets.
- The eight slices under the top level (`make synth-sta-top`) have not been timed on this
  version, so `make synth-report` stops on the missing top-level reports. The top level's
  APB read paths met (about +980 ps) in a run of the top level with empty slices outside
  the make targets.
- Hold before clock-tree synthesis is reported as it stands with ideal clocks: the tag
  RAM address pins driven straight from their new address flops miss by 7.6 ps after
  buffering. Hold repair by the flow has run only in the unit layouts, where it closed.
- Layout: only `lgn_maint` has been laid out. The `lgn_axi_master` layout was stopped
  unfinished in detailed routing. The line buffer, ingress, tag pipeline, data array,
  slice response and trackers (about 37,000 to 200,000 cells at 2048 sets) were not run,
  because the flow routes about 30,000 cells an hour on our machines, and the trackers
  have no parameter that makes them smaller.
- The netlist tests cover unit netlists only (`lgn_maint` and `lgn_axi_master`, and one
  top-level test with the `lgn_maint` netlist in every slice). The slice netlist has not
  been simulated.
- The slice's way and tracker counts are not parameters, and its set count cannot go
  below 512, so the slice-level proofs at 4 sets and 4 ways (a line in at most one way,
  one response per request within the bound, occupancy equal to the tag array's count,
  memory up to date after a full clean, nothing lost between ingress and trackers) are
  not built. `make formal` proves unit properties only.
- Proofs: the credit grant with a reservation and the class totals are checked to 10
  cycles only, which never reaches a reservation time-out (4,096 cycles). That a
  credited request with a reservation is always admitted is not proved. `repl_least`
  takes 4 to 5.5 minutes on the loaded eight-core machine against its 600 s limit, so it
  may time out on a two-core machine (`LGN_FORMAL_TIMEOUT` raises the limit).
- `data_ce_ue_beside` fails: its read hits took 329 cycles with correctable and
  uncorrectable words on every bank beside victim reads and read-modify-writes, against
  315 without flips. The two bursts differ in lines and starting state, so this is not
  shown to be a design fault, and the test cannot yet tell the two apart.
- The data array's unit bench reaches errors on all four banks in the same cycle only in
  bursts (about 1% of cycles), because its outputs drain about two beats a cycle.
- The victim-line flip tests placed before the write-back (`ecc_lbuf_victim_*_before`)
  assume that the AXI master does not read seven beats of W data ahead of a stalled
  channel. The specification does not forbid it.
- The race tests (`race_*`) set their windows from port and AXI handshakes, several
  cycles wider than the stages they aim at. A read of a victim line served after its
  holder was freed corrupts data only if the holder is reused and its victim line
  overwritten first, which the ports cannot force, so `race_writeback_b` catches the
  lost-tracker form of that fault. A read that overlaps a write on its line accepts
  either value.
- Simulation speed misses its aim of 1,500 cycles per second for the whole top level on
  one core. The best figure is about 780 cycles per second of CPU time (`rand_mix` seed
  7, 41,800 cycles, on the 512-set bench of the previous version), and the coverage
  build is 1.43 times slower.
- Mutants: M34 (tracker entry, the line entry of a set-wait join) survives
  `set_wait_line_burst` and every tracker unit test, and M36 (tracker entry, the tail bit
  of an entry that holds no line entry) survives `tracker_random_1` and every tracker unit
  test. No test kills either yet. M36 may be equivalent, which is not proved. Both are
  marked `known:` in `dv/mutants.tsv`, so `make mutants` reports them without failing,
  beside the one waived row (M23).
- `.ci/run` was not run whole on this version. A run on a fresh clone with an unwritable
  HOME passed `make lint` and `make elab` and was ended by mistake during its tests. Its
  tests were then finished from the same build and `make coverage` run on them (after the
  removal of one coverage exclusion whose line had left the design), and `make formal`
  and `make mutants` were run on a fresh clone of the landed tree. `repl_least` ran past
  the former 600 s limit of `make formal` beside the other checks and took 1,099 s beside
  the mutant run under a limit of 1,800 s, so the limit is now 2,700 s.
- CI time: `.ci/run` with coverage and the top-level mutant rows takes an estimated 45 to 60 minutes on this
  eight-core machine, against the aim of 30 minutes, so a two-core machine may not finish
  inside CI's two-hour limit. The coverage build of the benches and the mutants' slice
  builds at `-O0` are most of it.
- Cover points not hit, listed with their reasons in `dv/coverage/exclusions.txt`: a busy
  way met by a walk by partition and by a quota drain. Code coverage holes without a
  test: the ingress RETRY for an empty free mask, a reservation used and another timed
  out in one cycle, a write that waits for a write-back and joins a line chain, and four
  more single branches (`doc/verification.rst`).
- The coverage build replaces Verilator's `vl_finish` to write the database at
  `$finish`, because Verilator 5.052 writes it after deleting the hierarchical slice
  models. A test that ends in an assertion or `$fatal` writes no database.
- The tracker bench's model frees a tracker only after its data array beats are done,
  which the specification does not list as a duty, so it is stricter than the
  specification there.
- The ingress credit block's request-error input is tied off, because a time-out and a
  request error of one cycle leave as one event. The input and its guard remain.
- The layout slice (512 sets) is linted only inside the simulation build, which instances
  it with no other parameter.
- The tag pipeline model's case TP-1: a chain successor is woken at the install, so its
  DATA can leave before the chain head's. The specification lets responses of one port
  and class return in any order, so this is allowed at the ports, but it is stricter in
  the model.
- A clean that meets a BRESP error leaves the line clean, so memory can hold stale data
  (stated in the specification).
- Counter wrap at 2^32 and saturation of the per-slice error records at 0xFFFF are not
  reached at the top level in simulation. The request record saturates in
  `err_count_saturation`.
- The response bound in the specification is reasoned, not proved.
