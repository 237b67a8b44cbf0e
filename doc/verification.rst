Verification plan
=================

The cache is verified at two levels. The hardest units (replacement, tag pipeline,
data array and the front end) have benches of their own under ``dv/unit``. Everything
that can be seen at the ports is verified in the top-level bench, which drives
``lgn_llc`` through its eight requester ports, eight AXI4 masters and the APB4 slave,
and checks it against a transaction-level model of the memory image and of the
replacement state. The bench and the tests were written from the specification
(``doc/interface.rst``) and not from the RTL.

Top-level bench
---------------

The bench is plain SystemVerilog classes (``dv/tb``). One loop in the environment
drives every interface at the falling clock edge and samples it a time step later, so
each model sees a handshake in the cycle it completes at the next rising edge, and
the order of the models inside a cycle is fixed. Every random choice goes through one
generator seeded from ``+SEED``, so a seed gives the same run on any machine. The
design RAM models start from random contents (``+verilator+rand+reset+2``), and a
line that memory has never seen reads as a fixed function of the seed and its address.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Model
     - Behaviour
   * - Requester agent (8)
     - Sends reads, writes and stashes of one or two beats with strobes and poison,
       and malformed requests, also with any number of transfers. Transfers past the
       legal count carry the header of a legal read of another line, which the block
       must ignore. Follows retry and credit: a RETRY parks the request
       and counts an owed credit for its slice and class, grants are counted even
       when they come before their RETRY, a parked request is resent with
       ``credited`` set when a grant is in hand, and new requests for that slice and
       class wait meanwhile. Keeps requester IDs unique among outstanding requests.
       Applies random gaps and random ``rsp_ready`` backpressure.
   * - AXI4 memory (8)
     - One shared image. Latency per burst from a range, reordering across IDs,
       read interleaving, random ready and valid on every channel, SLVERR and DECERR
       on R and B, RUSER poison, stray R and B with unknown IDs, R before its AR
       handshake, B before the last W beat, and a beat past the end of a burst. A
       test can hold AR, AW, W, R or B for as long as it needs. A write answered
       with an error leaves memory unchanged.
   * - APB4 driver
     - Setup and access phases, wait states counted, PSLVERR returned.
   * - Reference model
     - The expected contents of every line touched (data and poison per 64-bit
       word). With one request per slice in flight it also runs the replacement
       model of each slice and predicts every hit, miss and dirty victim.

Checks
------

Every test runs these checks on every transfer:

- Read data and poison are those of the model. A read whose lifetime overlaps a
  write to the same bytes may return either value, and a byte covered by no such
  write must match exactly.
- A legal request gets DATA (read) or ACK (write, stash). ERROR is allowed only for
  an illegal request, where it is required, or when memory returned an error for the
  line during the request's lifetime.
- Exactly one final response per accepted request, with the right beats, ``last``
  flags, contiguous beats, and RETRY naming the request's own slice and class.
- Every request is answered within the specification's bound of 64 (2L + 128) + S
  cycles, where L is the longest memory transaction seen so far and S counts the
  cycles in which a port held ``rsp_ready`` low with a response offered.
- AXI bursts are ARLEN and AWLEN 1, size 32 bytes, INCR and line aligned, in the
  slice that the hash selects. Valid and payload hold until ready. W ``last`` is on
  the second beat. At most one AXI transaction per line is open at a time, which
  catches a line held in two ways and any read that overtakes a write-back.
- During reset no port accepts a request. After reset every port is ready within
  SETS + 18 cycles, and no AR or AW comes before that.
- In exact mode a fill of a line that the replacement model holds is an error, a
  predicted miss must have its AR and a predicted hit must have none, and every
  predicted dirty victim must be written back exactly once.
- After a full clean, memory equals the model's image, compared at the moment the
  flush reports done.
- Concurrent assertions in the design's bound checkers run in every test.

Writes from different ports or classes to the same bytes have no defined order, so
random tests never put two such writes in flight at once. Directed tests that share a
line give each port its own bytes.

Tests
-----

The tests are listed in ``dv/tests/list.txt`` with their set count and seed, and
``make test`` runs them through ``dv/run_tests.sh``. Each test prints ``TEST
PASSED`` or ``TEST FAILED`` with its first reason.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Group
     - Tests and what they show
   * - Main path
     - ``smoke_*``: read miss and hit, write hit and miss (full line without a
       fill, partial with one), sparse strobes, one- and two-beat reads.
   * - Random traffic
     - ``rand_mix``, ``rand_backpressure``, ``rand_dirty_evict``, ``rand_flush``,
       ``rand_hot_lines``, ``rand_poison``, ``rand_poison_flips``, ``rand_malformed``,
       ``rand_long`` (2048 sets): eight ports over conflict sets with evictions,
       backpressure on every channel, flips in every array. Each one ends with a
       clean and an invalidate of every line, a memory compare after each, and a
       check of the hit, miss and occupancy counters of every slice and partition.
   * - Memory interface
     - ``rand_axi_reorder``, ``rand_axi_interleave``, ``rand_axi_in_order``,
       ``rand_axi_errors``, ``rand_axi_stray``, and one directed test a case:
       ``axi_rresp_fill``, ``axi_bresp``, ``axi_stray_r``, ``axi_stray_b``,
       ``axi_extra_r``, ``axi_early_r``, ``axi_early_b``, and two events of one kind
       a cycle or two apart, both counted (``axi_rresp_twice``, ``axi_bresp_twice``,
       ``axi_stray_b_twice``).
   * - Replacement
     - ``exact_access``, ``exact_miss``, ``exact_masks``, ``exact_quota``,
       ``exact_pause``: every hit, miss and dirty victim predicted, in both aging
       modes, with masks, quotas, stash enables and a paused partition.
       ``exact_gap_zero`` (reuse at gap 0 in miss mode), ``exact_rollover`` (a hit
       that raises sPHG around the boundary), ``exact_pause_reuse`` (a reuse
       partition paused for two boundaries), ``ecc_repl_parity`` (safe victim).
   * - Retry and credit
     - ``retry_credit``, ``retry_one_set``, ``faulty_port``, ``credit_other_class``,
       ``credit_grant_timeout``, ``credit_grant_before_retry``.
   * - Hazards
     - ``writeback_hit``, ``chains``, ``chains_evict``, ``same_cycle_miss``,
       ``hot_line``, ``one_way_wait``, ``read_write_one_port``, and the tag
       pipeline model's cases ``tp_read_twice``, ``tp_write_reads``,
       ``tp_victim_writes``.
   * - Maintenance
     - ``flush_under_misses``, ``invalidate_under_misses``, ``maint_scopes``,
       ``maint_rand_flush``, ``maint_flush_under_misses``,
       ``maint_invalidate_under_misses``, ``maint_scope_commands``,
       ``maint_reset_mid_walk``, ``maint_first_cycle``, ``scrub_single_bit``,
       ``scrub_double_bit``, ``scrub_period`` (one set per ``SCRUB.PERIOD`` cycles,
       timed over half a pass).
   * - Errors and ECC
     - ``malformed``, ``ecc_single_bit_race``, ``ecc_double_bit_partial_write``,
       ``ecc_poison_flip``, ``ecc_poison_refill`` (a poisoned word written back and
       filled again poisons its whole beat), ``ecc_tag_double_busy``,
       ``ecc_tag_double_busy_alone`` (no lookup of the set before the fill ends),
       ``ecc_tag_double_occupancy``, busy tag entries that fail in other timings
       (``ecc_tag_busy_long``, ``_dirty``, ``_waiters``, ``_failed_fill``, ``_walk``,
       ``_scrub``, and the ``_alone`` forms of ``_long``, ``_dirty`` and
       ``_failed_fill``), line buffer flips in a request line (``ecc_lbuf_request``)
       and in a victim line, single and double, placed before the write-back reads
       the line (``ecc_lbuf_victim_single_before``, ``ecc_lbuf_victim_double_before``)
       and after it (``ecc_lbuf_victim_single_after``, ``ecc_lbuf_victim_double_after``),
       see below, a drain that ends over
       quota (``ecc_drain_over_quota``), an RRESP error on a stash that allocates
       (``ecc_stash_rresp``),
       one test a request error (``req_opcode``, ``req_cross``, ``req_part``,
       ``req_credit``, ``req_owed_saturation``, ``req_rsv_timeout``),
       ``record_all_slices``, ``reg_refused``.
   * - Error records
     - Bursts of events with exact counts, first event and overflow, each record read
       16 cycles after its last event: failed write-backs of a clean in three slices
       (``err_bresp_clean``), failed fills in four slices (``err_rresp_slices``), a
       failed fill with six requests on its line (``err_rresp_waiters``), runs of
       stray R and B in five slices (``err_stray_run``), request errors on every port
       and slice in one cycle (``err_req_burst``), owed-count saturation on three
       ports (``err_req_owed_ports``), 24 reservation time-outs
       (``err_rsv_timeouts``), correctable errors in every slice
       (``err_ce_slices``). Also count saturation of the request record
       (``err_count_saturation``), an event swept across a record clear and an
       interrupt clear (``err_clear_same_cycle``), interrupt enables and status
       (``err_irq_masking``) and refused register writes (``err_reg_refused_kept``).
   * - Request framing
     - Every port sends requests with the wrong number of transfers among legal
       traffic of its own, while the other ports do the same: illegal requests of 3, 4
       and 5 to 40 transfers, each kind of illegal header (``frame_illegal_transfers``),
       legal reads, writes and stashes with one transfer or more too many
       (``frame_extra_transfer``) and two-beat writes and stashes with one too few
       (``frame_missing_transfer``). Each is followed at once by legal requests on its
       port. Every one gets ERROR within 64 cycles of its header and is counted once
       in the request record (``ERR_REQ_FRAME`` for a legal header), and a misframed
       write leaves its line unchanged, which a read from the same port checks. The
       last two tests also send misframed requests of a class that is full, which get
       ERROR rather than RETRY and earn no grant, and misframe requests only when
       they are resent with a reservation, which must then be used (no
       ``ERR_REQ_RSV_TIMEOUT`` follows).
   * - Data array events
     - ``data_ue_burst``: 16 lines over even and odd sets of one slice, with an
       uncorrectable word in both beats, read 12 times from every port, so every read
       of a beat is one event on one of the four banks. ``data_ue_beside``: the same
       reads beside 32 evictions of dirty lines and 32 partial writes, all with
       uncorrectable words, so victim reads and read-modify-writes add events in the
       same cycles. ``data_ce_ue_mixed``: 192 lines read once, with a correctable word,
       an uncorrectable word or both in every beat and every case on every bank.
       ``data_ce_ue_beside``: 64 such lines beside 48 evictions and 64 partial writes of
       the same kind. Both records of the slice are read back to back while a burst
       runs, and each read must count at least the events whose array read lies 16
       cycles before it, told by the DATA beat, the ACK of a partial write or the last W
       beat of a victim. The final counts equal the beats read with an error (a beat with
       both kinds counts as uncorrectable). Each burst runs first on clean lines with
       memory at a fixed latency and in order, and the read hits of the burst with
       errors may take at most 1% and 8 cycles longer.
   * - Configuration and counters
     - ``waymask_dirty``, ``quota_occupancy``, ``stash_enable``, ``apb_registers``,
       ``counters_partition``.
   * - Reset
     - ``rand_reset``, ``reset_first_cycle``.
   * - Performance (``dv/tests/perf``)
     - ``perf_hit_latency``, ``perf_hit_bandwidth_uniform``,
       ``perf_hit_bandwidth_one_slice``, ``perf_miss_throughput_clean``,
       ``perf_miss_throughput_dirty``, ``perf_isolation``, ``perf_isolation_512``,
       ``perf_isolation_pause``.
   * - Trackers (``dv/unit/tracker``)
     - ``tracker_chains``, ``tracker_set_wait``, ``tracker_cam_forward``,
       ``tracker_writeback``, ``tracker_memory``, ``tracker_errors``,
       ``tracker_random_1`` to ``tracker_random_3``, ``tracker_reset``,
       ``tracker_backpressure``, ``tracker_victim_window``, ``tracker_wakes``,
       ``tracker_set_order``, ``tracker_chain_heads``, described below.

Victim line flips
~~~~~~~~~~~~~~~~~

A flip in a victim line reaches memory only if it lands before the AXI master reads the
line for its W beats, and the cycle of that read is not visible at the ports. The tests
therefore place the flip on one side of it, and each has one expected result.

- Before. AW and W are held while three dirty lines of other sets are evicted ahead of
  the victim, so the victim's AW is not yet on the channel and its W beats, which follow
  AW order, cannot be read. A read served from the victim line shows that the line has
  been captured. The flip then goes into beat 1, a read sees it, and the channels are
  released. A double-bit flip must leave as WUSER on beat 1 and a single-bit flip
  corrected, with two events in the record (the read and the write-back).
- After. Both W beats have been taken and B is held, so the line is still under
  write-back and reads are served from the victim line. Two reads see the flip, as
  poison or corrected data, and log two events. Memory keeps the clean beat, and the B
  adds no event.

The before tests assume that the master does not read a victim line for W while three
write-backs wait ahead of it on a stalled channel. The specification does not forbid
such a prefetch, but it would need seven beats held behind the one on the channel.

Unit benches (``dv/unit``) check the replacement unit, the data array, the line
buffer, SECDED, the registers and the trackers against models of their own. The results of the last
run on the design are in the README, with every test that does not pass yet listed as a
known issue.

Tracker unit bench
~~~~~~~~~~~~~~~~~~

The tracker bench drives ``lgn_tracker`` alone, with its bound checker, at 512 sets.
Its neighbours are behavioural models in the bench:

- ingress allocates a free tracker for each request and pushes it into one of two class
  queues;
- the tag pipeline model issues one operation a cycle, woken trackers first and then
  the class queue heads in turn, looks up the CAM at T0, reads its answer at T2 and
  decides the outcome at T4 from its own tag array, the CAM answer, the busy ways and
  the three outcomes after T0, which it forwards itself. It answers an install op with
  the tracker's own way, and that outcome ends the allocation. It sends read hits, write
  hits and victim reads to the data array model at T4;
- memory completes fills and write responses in any order after a latency from a
  range, with SLVERR on chosen fills and writes;
- the line buffer and data array models report victim captures, finished responses
  and finished beats, each bank in arrival order;
- every ready into the tracker is random.

Partitions stand for eligibility: partition 13 may use two ways, 14 one way and 15
none (no allocation), and the others four. Sets are preloaded with dirty lines, so
misses evict.

The reference model follows every tracker through its outcomes from the interface
and architecture documents and checks each handshake of the tracker against it:

- memory reads and writes only for a tracker that needs them, never for a line whose
  write-back is chosen or outstanding, never two open on one line, and at most 48
  reads outstanding;
- a write-back only after its victim data is captured, an install op exactly once for
  each allocation whose fill was written (never after a failed fill), the response of
  each outcome (DATA from the line buffer, ACK or ERROR) once;
- the CAM answer at T2 against the entries left by the outcomes up to the lookup's T0,
  never an entry made later, and the busy ways and their trackers at T4;
- wakes only with a cause, a chain member after the one it waits on has reached its
  install or hit, set waiters oldest first, and each waiter woken within 400 cycles of
  its cause (of the set waiters, the oldest);
- a tracker is shown free only after its last duty as the interface lists them, and
  the class counts drop it within two cycles of that duty, three after a B;
- the maintenance flags show every allocation in flight and every write-back chosen or
  outstanding, a cycle after its outcome at the latest, and drop within three cycles
  of its end;
- ``ERR_AXI_RRESP`` and ``ERR_AXI_BRESP`` once for every failed fill and write, with
  the line address, within 16 cycles, counting an event's ``extra`` field.

A test fails on any of these, on a cycle budget, on 3,000 cycles without a handshake,
or when the case that it was written for is not reached.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Stimulus
   * - ``tracker_chains``
     - Bursts of 6 to 10 reads, writes and stashes to one line, some resident (DR-2,
       and DR-3 for the resident lines).
   * - ``tracker_set_wait``
     - Lines of one set in partitions 13 and 14, with 10% failed fills (DR-4).
   * - ``tracker_cam_forward``
     - Two or three lookups of one line 1 to 6 cycles apart, and a lookup of a dirty
       line 1 to 6 cycles after the miss that evicts it (DR-1).
   * - ``tracker_writeback``
     - Reads and writes of lines just evicted, with write responses after 100 to 200
       cycles.
   * - ``tracker_memory``
     - 240 misses and requests without allocation over 64 sets, reads answered after
       150 to 300 cycles.
   * - ``tracker_errors``
     - A burst of 48 reads and writes without allocation that all fail, so a failed
       fill and a failed write complete in most cycles, then 40% SLVERR on fills and
       writes of allocating requests.
   * - ``tracker_random_1`` to ``3``
     - 1,500 requests over six sets and every partition kind, 3% replays, 4% errors,
       60% ready on every channel.
   * - ``tracker_reset``
     - A second reset in the middle of traffic; no CAM answer before the first lookup.
   * - ``tracker_backpressure``
     - Long stretches without ready on every output; an item offered must stay
       offered and unchanged until taken.
   * - ``tracker_victim_window``
     - Reads and writes of a line around its write-back's B; the victim match holds
       only while the write-back is live.
   * - ``tracker_wakes``
     - Two streams into one set from partitions of one way each, so set waits race
       the ends of allocations; each woken tracker issues again exactly once.
   * - ``tracker_set_order``
     - Many set waiters woken by one end, in the order of their set-wait outcomes.
   * - ``tracker_chain_heads``
     - Chains of three to five behind a miss, a set waiter, a request without
       allocation and a write waiting for a write-back.

``tracker_cam_forward`` places outcomes in the lookup's T0 cycle and in the cycles
after it, and checks both sides of the boundary: the first in the CAM answer, the
others through the tag pipeline's forwarding.

The documents leave some of the tracker's side of the protocol open. The model
expects a lookup told REPLAY to take a line entry and go again after the tail that
its CAM answer named, or at once when there is none. It accepts either choice in the
cases below, because the ports stay correct with both:

- the ERROR of a failed fill may leave before the fill-fail op reaches T4;
- a read served from the write-back buffer whose victim's write response arrives in
  the same cycle may be served or sent again;
- the class counts may include the allocation of the cycle.

The bench does not drive maintenance trackers or maintenance outcomes, and it accepts
a write without allocation whether or not it shows in ``trk_mt_wr_pending_o``. Data,
strobes and poison are not modelled, because they pass through the line buffer and
data array.

The bench took 6.6 to 10.5 minutes to build with four jobs on the shared build machine
under a load of 28 to 34, and each test ran in 1 to 8 seconds (``dv/run_tests.sh``,
build and test logs).

Corner cases of the requirements:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Test
   * - Hit on a line in the write-back buffer
     - ``writeback_hit``
   * - Partial write into a line with a double-bit error
     - ``ecc_double_bit_partial_write``
   * - Way mask that excludes ways holding the partition's dirty lines
     - ``waymask_dirty``
   * - All trackers on one set with retries pending
     - ``retry_one_set``
   * - Interval rollover in the same cycle as a hit that raises sPHG
     - ``exact_rollover`` sweeps the hit over 16 cycles around the boundary command,
       and ``repl_rollover`` in the replacement unit bench covers the same cycle

Design review findings with a top-level test: DR-1 ``same_cycle_miss``, DR-2
``chains``, DR-3 ``hot_line``, DR-4 ``one_way_wait``, DR-5 ``ecc_single_bit_race``,
DR-6 ``flush_under_misses``, DR-7 ``ecc_tag_double_busy``, DR-8
``ecc_tag_double_occupancy``, DR-9 ``faulty_port`` and ``credit_grant_timeout``,
DR-10 ``rand_axi_stray``, DR-11 ``rand_reset`` and ``reset_first_cycle``, DR-12
``exact_miss``, DR-13 ``exact_access``, DR-16 ``exact_pause``, DR-18
``waymask_dirty``. DR-14, DR-15 and DR-20 are measured by the performance tests,
DR-17 and DR-19 by synthesis.

Builds, budgets and run time
----------------------------

``make test`` builds each bench once for each set count that its tests use and shares
it across every list: the top-level bench at 512 sets, and at 2048 sets for
``rand_long`` and ``dv/tests/perf``, and each unit bench in ``dv/unit/<name>`` from its
``files.f`` and ``top`` at the set counts of its ``list.txt``. The builds run side by
side, then the tests run in parallel, one process each. A list line is ``name bench
sets seed``, followed by ``known`` for a test that is expected to fail and ``cycles=N``
for a fixed cycle budget. A known test still runs and prints its verdict, but it does
not fail the run.

The eight slices of the top-level bench share one compiled model. ``lgn_slice`` is a
hierarchical block (``dv/lgn_sim.vlt``), verilated and compiled once as a library, and
the top-level model reaches it through a small wrapper for each slice. Verilator 5.052
puts the library in place of the slice only in a run that is given a hierarchical
parameters file, and it writes such a file only for blocks with type parameters. Without
one, the top-level run specialized ``lgn_slice`` again and compiled a full copy of it, so
``dv/verilate_block.sh`` hands the top-level run an empty parameters file. The wrapper
makes every output of a slice depend on every input, so the slice's responses and the
distributor's pops look like a combinational loop at the top level. The bench build
waives UNOPTFLAT for that reason, and Verilator settles the loop by evaluating it again.
The lint targets see the whole design and still report real loops. The top-level run
only generates its C++ (``--binary`` is replaced by ``--main --exe --timing`` in its
argument file), and the generated makefile then compiles the block library and links
the bench. With ``--build`` in the top-level run, the block library was compiled twice
in one folder at the same time, and the 2048-set link once failed on a partial archive.

On an otherwise idle 8-core machine, ``.ci/run`` on a fresh clone took 967 s: the two
top-level benches built from an empty cache side by side with ``make lint`` and then
``make elab``, and all 139 tests of the lists.

Each hierarchical block has its own copy of every package, so the RAM models'
bit-flip queue and the watchdog's dump request are kept in a small C file
(``rtl/lib/lgn_sim_dpi.cpp``) that the RAM models, the checkers and the bench reach
through DPI. A RAM model takes its slice number from its instance path
(``g_slice[N]``). The bound checkers of the slice's units are compiled into the block.
The block is verilated from the design files alone (``dv/verilate_block.sh``), because
the bench packages hold delays, which Verilator does not allow in a block that is built
as a library. The generated C++ goes through ccache when it is installed, so a slice
that has not changed is not compiled again when only the bench or the tests change.

A cycle watchdog in ``lgn_tb_top`` gives every test its own verdict. By default the
budget ends 2T cycles after the last accepted response or completed memory
transaction, where T is the response bound of the specification with the L and S seen
so far. A test that keeps making progress runs on, and a hang ends within 2T cycles.
RETRY responses do not count as progress, and neither does a full walk, which at 2048
sets can run longer than 2T with no memory traffic. While the bench waits for a
maintenance command, its own limit for the command (``maint_limit`` in
``lgn_reg_helper.svh``) ends a hung walk instead. A list line with ``cycles=N`` sets a fixed
budget instead (``+CYCLES=N``). When the budget runs out, the test prints ``TEST FAILED:
cycle budget``, each port's sent, accepted, retried and outstanding counts, and, from the
bound checkers inside every slice, the trackers that are not free (state, line, way,
link, victim and memory flags) and the ingress class queue heads, reservations and
owed credits. These lines start with ``DUMP``. The runner's wall-clock limit (900 s
under ``make test``) is a backstop only, and a test that it ends is reported as ``FAIL
<name>: wall-clock limit``.

The figures below were measured on the 8-core build machine while other jobs kept it
loaded (a load average of about 30), so the times are upper bounds and only figures taken
side by side compare well. The first column is the build of ``main`` before the fix, in
which the top-level model held its own copy of the slice, and the second is the build
that uses the shared slice block. Both compile the generated C++ with ``-Os``
(``LGN_OPT_FAST``). The simulation rates were measured by running the two benches at the
same time on the same test and seed. Cycles are the simulated time at ``$finish``
divided by the 10 ps clock period, and seconds are the user CPU time.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Figure
     - Copy of the slice
     - Shared slice block
     - Measured with
   * - Generated C++ of the top-level model at 512 sets
     - 438 files, 353 MB
     - 155 files, 16 MB
     - ``make test`` (``dv/run_tests.sh``), ``.cpp`` and ``.h`` files of the build folder
   * - Generated C++ of the slice block at 512 sets
     - 54 files, 49 MB
     - 54 files, 49 MB
     - the same, in ``Vlgn_slice_e``
   * - Verilator run of the top-level model
     - about 5 minutes, 3.6 GB resident
     - 12 s, memory not measured
     - ``make test``, times of the generated files and ``ps``
   * - Whole build of the 512-set bench
     - 34 minutes (8 jobs)
     - 5.7 minutes (4 jobs) with the slice library taken from ccache, not measured from an empty cache
     - ``make test``, times of the generated files
   * - ``rand_mix`` (seed 11), about 1,800 cycles on one core
     - 7.9 s, about 230 cycles/s
     - 4.6 s, about 390 cycles/s
     - ``/usr/bin/time -v`` on the bench binary of ``make test``
   * - ``req_owed_saturation`` (seed 114), its whole budget of 45,968 cycles on one core
     - 189 s, about 240 cycles/s
     - 108 s, about 430 cycles/s
     - ``/usr/bin/time -v`` on the bench binary of ``make test``
   * - Lint of ``lgn_llc`` at 2048 sets
     - 388 s, 3.1 GB
     - not measured again
     - ``make lint-llc`` without ``-fno-dfg``
   * - Elaboration check
     - 309 s, 6.0 GB
     - not measured again
     - ``make elab``

We then compared the optimization levels of the generated C++ on the shared block, again
running the two benches side by side. ``-O2`` is now the default of ``LGN_OPT_FAST``.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Figure
     - ``-Os``
     - ``-O2``
     - Measured with
   * - Whole build of the 512-set bench from an empty cache
     - not measured
     - 16.6 minutes (4 jobs)
     - ``make test``, times of the generated files
   * - ``rand_mix`` (seed 11), two runs
     - 4.4 s and 4.7 s
     - 3.8 s and 4.2 s
     - ``/usr/bin/time -v`` on the bench binary of ``make test``
   * - ``req_owed_saturation`` (seed 114), 45,968 cycles
     - 100 s, about 460 cycles/s
     - 88 s, about 520 cycles/s
     - ``/usr/bin/time -v`` on the bench binary of ``make test``

The shared block also simulates faster. We have not profiled why, and expect it is
because the eight slices now run one copy of the slice's code instead of eight. Both rates stay well below the aim of 1,500 cycles per second. A profile of ``rand_mix``
on the shared block (``perf record``) puts about half of the time in one function that
updates the 64 tracker entries, their age matrix and the ingress credit state, about
13% in the data array, about 9% in the tag pipeline and under 3% in the bench. On the
build of ``main`` the pair scan of ``lgn_tracker_chk`` took about 3% and the other bound
checkers under 1% each, so the rate is set by the design's own logic.

We then changed that logic where it did work on every cycle for nothing. A tracker
entry's flops load only in a cycle in which something happens to that entry, the age
matrix keeps its upper triangle as 64-bit rows that one touch updates with a mask, and
the ingress credit skips its reservation time-out scans while no reservation is held.
Each changed module was run in lock-step against its previous version with every output
compared in every cycle (2 million cycles for the entry, 3 million for the credit
state, 200,000 for the age matrix) with no mismatch, and the top-level logs of the
tests compared were identical. The figures below are CPU time, because the build
machine was loaded (load average 25 to 36), which makes wall time meaningless.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Figure
     - Before
     - After
     - Measured with
   * - ``rand_mix`` (seed 7), 41,800 cycles, both benches side by side
     - 81 s to 86 s CPU, about 500 cycles/s
     - 52 s to 55 s CPU, about 780 cycles/s
     - the bench binary of ``make test`` (512 sets), Verilator's CPU time at ``$finish``
   * - The same test, the first 400 cycles under ``valgrind --tool=callgrind``
     - 1,318.5 M instructions
     - 941.4 M instructions
     - start-up included in both
   * - ``perf_miss_throughput_clean`` (2048 sets)
     - 60.4 s CPU
     - 37.8 s CPU
     - the bench binary of ``make test``
   * - ``perf_hit_bandwidth_uniform`` (2048 sets)
     - 53.6 s CPU
     - 29.3 s CPU
     - the bench binary of ``make test``

The aim of 1,500 cycles per second is still missed. In a callgrind profile of the new
build the rest is spread thin: the data array and line buffer take about 11%, the tag
pipeline's ECC encode and check about 5% and its replacement update about 5%, the
bound checkers' sampling about 4%, the CAM compares about 4% and the per-bank decode of
the data array completions in the tracker about 3%.

The lint of ``lgn_llc`` runs Verilator's whole optimizer over the eight inlined slices,
and its data-flow stages take about 140 s of the 388 s, so ``make lint`` leaves them out
(``-fno-dfg``). The elaboration check flattens the eight slices, and ``read_slang``
already lowers the processes that the script's ``proc`` then scans again for about
40 s.

The behavioural RAM models in ``rtl/lib`` do no work in a cycle without a read or a
write. A RAM without ``HOLD_RDATA`` still shows random data after a cycle without a
read, but the noise is drawn together with the read rather than on every idle cycle,
so it stays the same until the next read. A queued bit flip is taken at the RAM's next
access. A flip queued before the previous clock edge is applied ahead of that access
and a later one after its write, which is where the flip used to land when every RAM
looked at the queue on every edge. The clock period for that test is taken from the
first two edges. The single-port model is the two-port model driven from one address.

We profiled ``rand_mix`` (seed 11) on the bench of ``main`` before the change with
``perf record -F 200``. The RAM models' idle-cycle work was small: the random-number
calls took 0.05% of the samples and the flip-queue checks 0.1%. Most of the time goes
to the slice's own logic, chiefly the tracker and the ingress, then the replacement
state of the tag pipeline and the response side. The assertion sampling of the bound
checkers (``_eval_sample``) takes 6.3%. The generated slice code calls the random
generator only in its initial code, because the RTL never assigns X, so ``--x-assign
unique`` costs nothing at run time. We did not try Verilator threads for the 2048-set
tests.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Figure
     - Before
     - After
     - Measured with
   * - Generated C++ of the slice block at 512 sets
     - 55 files, 45.5 MB
     - 55 files, 46.3 MB
     - ``make test`` (``dv/run_tests.sh``), Verilator's report in the build log
   * - Generated C++ of the top-level model at 512 sets
     - 105 files, 15.0 MB
     - 105 files, 15.0 MB
     - the same
   * - Verilator run of the slice block
     - 34.9 s CPU
     - 39.5 s CPU
     - the same
   * - Whole build of the 512-set bench from an empty cache, 4 jobs
     - 297 s, beside the 2048-set build, load not recorded
     - 1,097 s at a load average of about 25
     - ``dv/run_tests.sh`` with ``LGN_BUILD_ONLY=1``, wall time
   * - ``rand_mix`` (seed 11), 41,800 cycles, both benches side by side
     - 91.5 s CPU, about 460 cycles/s
     - 85.6 s CPU, about 490 cycles/s
     - Verilator's CPU time at ``$finish``

The lint targets were measured on an unchanged copy of ``main`` with ``/usr/bin/time``
while the machine was loaded. User CPU time, which the load changes least, was 115 s for
``lgn_llc`` at 2048 sets, 142 s for the simulation build, 17 s for ``lgn_slice`` at 512
sets and 5 s for the three slang runs, 279 s in all. ``make lint`` now leaves out the
separate slice runs of both tools, because the simulation build instances
``lgn_slice`` at 512 sets with no other parameter, which saves about 18 s of CPU time.
``make lint`` on this version then took 307 s of user CPU time (1,008 s wall), measured
later at a higher load, which raises the CPU time of the same work, so the two totals do
not compare directly.
The lint still runs its two Verilator runs side by side, so its wall time is set by the
simulation build. Turning off more of Verilator's optimizations than the data-flow stage
made ``lgn_llc`` report false combinational loops in the tracker, and ``-fno-inline``
made the simulation build slower (156 s), so neither is used.

Mutants
-------

``dv/mutants.tsv`` holds deliberate test bugs: one-line faults in the RTL that
``scripts/mutants.sh`` applies to a copy of the repository, never to the design itself.
``make mutants`` runs every row that names a test, and ``.ci/run`` fails when one of
them survives.

The rows were drawn by ``scripts/mutants.sh draw`` from a fixed seed, half on lines that
carry control (valid, ready, state and the like) and half on data, each with the first
operator swap of a fixed list that applies to the line. A row's line is found by its
text with runs of blanks squeezed, so a reformatted or moved line keeps its row. A row
leaves the table only when its line is gone from the design, and ``scripts/mutants.sh
replace ID`` then draws one row in its place from the same file and of the same kind.

A row is killed when its unit test, which must pass on the design, fails on the mutant
through its verdict, its cycle watchdog or a bound assertion. A build error, the
runner's wall-clock limit or a crash without a verdict is not a kill.

The run first builds each unit bench that the rows need from an unmutated copy and runs
their tests there. That checks that every named test passes on the design and fills
the compiler cache that all copies share. Each mutant then builds only its own unit
bench, with one job and without C++ optimization (``-O0``), and the rows run side by
side, ``MUTANT_JOBS`` at once (one per core, or half the cores under ``.ci/run``, where
the tests run at the same time). The bench's own C++ does not change between mutants,
so a mutant recompiles only the few files that hold the changed module.

M31 to M33 were drawn in place of M4, M5 and M8, whose lines left the data bank with
its registered macro request, and M34 and M35 in place of M22 and M25, whose lines left
the tracker entry when its flops moved to event enables. M26 is waived because the value
it changes is never read. M3 is equivalent by the same kind of reasoning, but the table
allows two waivers, so it stays without a test. M31 survived ``data_array_random_1``,
because the unit bench never fills the bank's error queue, and M34 survived
``tracker_chain_heads`` and ``tracker_random_1``, so neither names a test until one
catches it.

The results below come from ``make mutants`` inside ``.ci/run`` on an idle eight-core
machine, where the run of its 16 rows took 567 s beside the tests (``MUTANT_JOBS`` of
4), and for M34 and M35 from ``scripts/mutants.sh run`` of those rows alone. On the loaded
build machine the run of 18 rows had taken 3,426 s of wall time and 2,047 s of CPU time.

.. list-table::
   :header-rows: 1
   :widths: 8 26 10 30 26

   * - Row
     - File
     - Kind
     - Test
     - Result
   * - M1
     - ``lgn_data_array.sv``
     - control
     - ``data_array_random_1``
     - killed (verdict)
   * - M2
     - ``lgn_ingress.sv``
     - control
     - none
     - no test
   * - M3
     - ``lgn_tracker_cam.sv``
     - control
     - none
     - no test
   * - M6
     - ``lgn_ingress_credit.sv``
     - control
     - none
     - no test
   * - M7
     - ``lgn_axi_master.sv``
     - control
     - none
     - no test
   * - M9
     - ``lgn_tracker_slot.sv``
     - control
     - ``tracker_writeback``
     - killed (verdict)
   * - M10
     - ``lgn_data_array.sv``
     - control
     - ``data_array_random_1``
     - killed (cycle watchdog)
   * - M11
     - ``lgn_tracker_cam.sv``
     - control
     - ``tracker_set_wait``
     - killed (cycle watchdog)
   * - M12
     - ``lgn_line_buffer.sv``
     - control
     - ``line_buffer_reset_fill``
     - killed (verdict)
   * - M13
     - ``lgn_ingress.sv``
     - control
     - none
     - no test
   * - M14
     - ``lgn_ingress_credit.sv``
     - control
     - none
     - no test
   * - M15
     - ``lgn_data_bank.sv``
     - control
     - ``data_array_random_1``
     - killed (verdict)
   * - M16
     - ``lgn_axi_master.sv``
     - data
     - none
     - no test
   * - M17
     - ``lgn_ingress.sv``
     - data
     - none
     - no test
   * - M18
     - ``lgn_data_bank.sv``
     - data
     - ``data_array_random_1``
     - killed (verdict)
   * - M19
     - ``lgn_line_buffer.sv``
     - data
     - ``line_buffer_random_1``
     - killed (verdict)
   * - M20
     - ``lgn_line_buffer.sv``
     - data
     - ``line_buffer_random_1``
     - killed (verdict)
   * - M21
     - ``lgn_tracker_entry.sv``
     - data
     - none
     - no test
   * - M23
     - ``lgn_data_bank.sv``
     - data
     - waived
     - waived, equivalent by reasoning
   * - M24
     - ``lgn_line_buffer.sv``
     - data
     - ``line_buffer_unwritten_beat``
     - killed (verdict)
   * - M26
     - ``lgn_tracker_age.sv``
     - data
     - waived
     - waived, equivalent by reasoning
   * - M27
     - ``lgn_data_bank.sv``
     - data
     - ``data_array_random_1``
     - killed (bound assertion)
   * - M28
     - ``lgn_tag_pipe.sv``
     - data
     - none
     - no test
   * - M29
     - ``lgn_data_array.sv``
     - data
     - ``data_array_random_1``
     - killed (verdict)
   * - M30
     - ``lgn_data_bank.sv``
     - data
     - ``data_array_random_1``
     - killed (verdict)
   * - M31
     - ``lgn_data_bank.sv``
     - control
     - none (``data_array_random_1`` survived)
     - no test
   * - M32
     - ``lgn_data_bank.sv``
     - control
     - ``data_array_random_1``
     - killed (verdict)
   * - M33
     - ``lgn_data_bank.sv``
     - control
     - ``data_array_random_1``
     - killed (bound assertion)
   * - M34
     - ``lgn_tracker_entry.sv``
     - data
     - none (``tracker_chain_heads`` and ``tracker_random_1`` survived)
     - no test
   * - M35
     - ``lgn_tracker_entry.sv``
     - data
     - ``tracker_wakes``
     - killed (cycle watchdog)

Rows in the ingress, the tag pipeline and the AXI master have no test, because only the
top-level bench reaches those units. Rebuilding the top-level bench for one mutant (M2,
in ``lgn_ingress``) took 1,758 s with 4 jobs on the loaded build machine, with a
compiler cache from a build of ``main`` in which 113 of 510 compilations hit, which is
longer than the whole mutant run (``dv/run_tests.sh`` with ``LGN_BUILD_ONLY=1``, wall
time).

Cover points
------------

The bench counts, and the tests print, the events that show a case was reached:
RETRY responses and grants per port, grants that came before their RETRY, reads
answered while their line was being written back, memory reads outstanding at most,
predicted hits, misses and write-backs in exact mode, and injected memory errors and
stray beats. A directed test fails when the case it was written for is not reached.
Functional coverage through covergroups is not collected yet.

Not tested yet
--------------

- The interval rollover in the same cycle as a hit that raises sPHG, at the top level.
  The exact tests keep one request per slice in flight, and from the ports the cycle of
  the boundary cannot be seen, so ``exact_rollover`` sweeps the hit around it. The
  replacement unit bench covers the same-cycle case.
- The overtaking bound between ports in the retry protocol (CR-3 of the protocol
  model).
- Counter wrap at 2^32 and error-record count saturation at 0xFFFF at the top level,
  which take too long to reach in simulation. The register unit bench covers the
  request record's saturation.
- Reset alone of a clock domain other than the block's own, since the block has one.

Known weaknesses of the bench
-----------------------------

- The read check accepts, byte by byte, any value written by an overlapping write,
  so a read that mixes old and new bytes of one write is not caught.
- The victim of a clean line is checked only through later hits and misses, and a
  victim is told by its line, not by its way.
- Random traffic keeps writes of different ports and classes to one line apart in
  time, so same-byte races between ports are left to the directed chain tests, which
  use disjoint bytes.
- A memory error makes every ERROR on that line acceptable for the lifetime of the
  requests it overlaps, including requests that did not use the failed fill.
- The data array event tests compare the cycles of a burst on clean lines with a later
  burst on flipped lines. Beside evictions and partial writes the two bursts use other
  victim sets and partial-write lines and start from another state, so their cycles can
  differ for other reasons than the errors. ``data_ue_beside`` took 431 and 430 cycles
  in one run, and an earlier form of it that ran after a burst of hits alone took 413
  and 432.
