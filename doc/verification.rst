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
  write must match exactly. A read whose lifetime meets a failed write of its line,
  from the W handshake to the B, may return the line as the slice held it or as
  memory keeps it, because the slice serves the line from its write-back buffer until
  the B arrives.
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
- While the logic is in reset, which ends at the second rising edge after ``rst_ni``
  rises, request ready, response valid, the grants, every AXI valid and ready output,
  ``PREADY`` and both interrupts are low. ``lgn_tb_top`` checks them at every rising
  edge and names the first output found high in each reset.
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
       ``credit_grant_timeout``, ``credit_grant_before_retry``, and the credit
       model's cases of the lagged grant decision, ``credit_lag_walk`` (a clean walk
       against an owed READ) and ``credit_lag_write`` (a WRITE sent at each offset
       after a freed tracker against an owed READ). ``rsv_timeout_port``: in two
       rounds, every port is owed a READ credit of one slice and is granted on its
       own, 300 cycles after the port before, and sends its credited read 4087 to
       4100 cycles after its grant pulse. One more read waits in front of the slice
       after its handshake. In the first round it is sent 4086 cycles after its pulse,
       20 cycles after a full-line write of its own port, which leaves the slice's
       round-robin pointer just past that port. Every other port queues four full-line
       writes two cycles before the read, so one write of each, at two cycles each,
       goes to the slice before the read. In the second round it is sent 4080 cycles after its pulse behind
       five illegal requests that its own port sends just before it. That port holds
       its response ready low until 60 cycles after the handshake, so it has no refusal
       room at the slice and the read waits in the distributor. Another port does the
       same with 24 ERRORs as load beside it. The bench takes the pulse and the
       handshake cycles at the port. A read whose handshake is at most 4095 cycles
       after the pulse claims the reservation and must get DATA with nothing logged
       beyond the illegal requests' own errors, and a later one must get ERROR with
       ``ERR_REQ_RSV_TIMEOUT`` and ``ERR_REQ_CREDIT`` logged. Each waiting read is
       taken to reach the slice at its AR less the fastest handshake-to-AR time of the
       round's other claiming reads, and the test fails unless its handshake is at
       most 4095 and its arrival later than 4095 cycles after its pulse.
       ``claim_port_*``: one port is owed two READ credits of a slice whose READ share
       is held by 58 stashes without allocation (B held) and 4 held fills, and each
       grant follows a released fill. The test runs the claim rule itself from the
       pulses and credited handshakes seen at the port (oldest reservation whose pulse
       is 0 to 4095 cycles before the handshake, return 4097 cycles after the pulse) and
       expects DATA for a claim, ERROR for none, and exactly those time-outs and
       ``ERR_REQ_CREDIT`` events in the request record. In ``claim_port_wait`` the
       first credited read is sent 60 to 120 cycles after its pulse and in
       ``claim_port_edge`` 4088 to 4095 cycles after it. Just before it the owed port
       sends the slice five illegal requests and holds its response ready low for 300
       cycles, so the port has no refusal room at the slice and the read waits in the
       distributor after its handshake. Another port does the same with 24 ERRORs as
       load beside it. The second grant comes while the first read waits, and the
       second credited read follows it
       (in ``claim_port_edge`` the second grant comes after the first reservation would
       have been returned). A third credited read must then find no reservation, and
       the wait variant also checks that nothing times out 4097 cycles after the second
       pulse. The case counts as reached when the first read's AR comes later after the
       second pulse than an unloaded read takes from handshake to AR. In
       ``claim_port_returned`` the second grant comes 200 to 400 cycles after the first
       and the first credited read is sent 4098 to 4110 cycles after the first pulse, so
       it claims the second reservation and the read behind it gets ERROR.
   * - Response time
     - ``rsp_fairness_full_line``: three ports in turn, each into a slice of its own,
       keep 8 to 16 full-line read hits of 32 resident lines outstanding (12 on the
       first), and send the next read in the cycle after one completes. Beside the
       stream the port sends its slice an illegal opcode, a full-line write hit, a
       read miss and a partial write miss, and another port sends an illegal opcode
       to the same slice just after the first. Every ERROR must come within
       64 + S cycles of its handshake and every ACK and DATA within T, while the
       stream goes on.
       ``rsp_fairness_one_beat`` does the same with one-beat read hits. RETRY is not
       among them. While the stream holds four trackers or more, a WRITE is retried
       only when no READ can be admitted either, and every READ is retried while the
       slice owes a READ credit, so a RETRY would stop the stream.
       ``rsp_retry_cross_slice``: four ports, the probe port among them, each keep 8
       to 16 read hits of a slice of their own outstanding, with response ready at
       100, 90 or 75%, while the probed slice has every tracker of one class held (58
       held fills or 58 stashes without allocation behind held B). In three rounds the
       probe port sends the slice an illegal request (opcode, range or partition) and
       an uncredited request of the held class, which must get ERROR and RETRY within
       64 + S cycles. The test counts S itself at the ports over each probe's
       handshake-to-answer window. ``rsp_retry_same_slice`` probes a WRITE RETRY
       and an ERROR beside the probe port's own stream of read hits of the same
       slice, with 58 stashes holding the WRITE share. The stream keeps only two reads
       outstanding, because a WRITE is retried for want of a tracker only while READ
       holds fewer than its reserve of four, and no stream read may be retried.
       ``rsp_reject_error`` runs at 2048 sets. Port 1 reads eight lines of every
       slice, and port 0 then keeps six full-line read hits of one slice outstanding
       and three of every other slice, so that it takes beats from all eight slices
       in turn. 400 cycles into the stream port 0 sends that slice three requests with
       opcode 5, and four cycles after the third handshake port 3, which has no other
       traffic, sends it one with opcode 6. Every ERROR must come within 64 + S cycles
       of its handshake. ``rsp_reject_retry`` holds the slice's WRITE share with 58
       stashes without allocation behind held B and sends one-beat WRITEs in place of
       the illegal requests, which must get RETRY within 64 + S cycles. Its stream
       keeps three reads of that slice outstanding, because with the WRITE share held
       a READ is admitted only while fewer than four READ trackers are in use.
       ``rsp_reject_all_slices`` probes the eight slices in turn, the probed slice
       taking six of the stream's reads, with an illegal opcode, a full-line write
       sent as one transfer and a partition of 16 or above from port 0, and a range
       across the line from port 3.
       ``rsp_reject_load``: every port keeps 32 full-line read hits of the eight slices
       outstanding while two slices have their WRITE share held, and every 20 to 120
       cycles each port sends an uncredited WRITE to a held slice or a burst of one to
       four illegal or badly framed requests to random slices. One port holds its
       response ready at 95%. ``rsp_reject_contend``: seven ports keep full-line writes
       going to one slice, and port 0 sends it three reads and then an illegal opcode,
       at sixteen start offsets. ``rsp_reject_flood``: port 0 sends illegal requests to
       every slice in turn beside eight reads in flight, and port 3 sends one now and
       then. The request path tests (``rsp_path_*``), the refusal room tests
       (``rsp_reject_room_*``) and the maintenance tests (``rsp_reject_maint_*``) are
       described in Request path and refusal room below. Every test of the top-level
       bench also judges every RETRY, and every ERROR that the reference model expects
       for an illegal or badly framed request, against 64 + S cycles from its header
       handshake, with S counted over all eight ports (``judge_answers`` in
       ``lgn_requester.svh``). An ERROR still missing past the bound fails at that cycle.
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
       timed over half a pass). ``maint_part_busy_way``: a clean and then an
       invalidate by partition start while a partial-write miss of that partition
       holds a way, neither reports done while the fill is held, and the walk returns
       to the way and writes its line back. ``drain_busy_way``: a drain to a quota of
       zero meets a busy way of the partition below its other lines, evicts every line
       once the fill ends and logs no over-quota event.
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
       memory at a fixed latency and in order. The ``data_ue_*`` bursts read the same
       hit lines both times, each beside victim and partial-write lines of its own, and
       the read hits of the burst with errors may take at most 1% and 8 cycles longer.
       The ``data_ce_ue_*`` bursts run twice on the same lines, with a reset of the
       design between them and the lines written again in the same order, so both start
       from the same state. Their read hits with errors may end at most K cycles after
       the clean burst's, K being the beat reads of read requests and victim reads that
       find an error, counted from the planted words (the bound of the specification's
       section on reads beside corrected words).
   * - Configuration and counters
     - ``waymask_dirty``, ``quota_occupancy``, ``stash_enable``, ``apb_registers``,
       ``counters_partition``.
   * - Maintenance under load
     - Commands run beside random reads, writes and stashes on all eight ports, sent
       in bursts with no gap between quieter stretches. The traffic stops only when the
       commands that it is meant to meet are done. When a command reports done, every
       byte of every line in its scope must hold in memory what the model held when the
       ``MAINT_CMD`` write began, or the data of a write still open then or sent later.
       ``MAINT_CMD`` must read back without its reserved bits, ``MAINT_STATUS`` must
       never show ``BUSY`` and ``DONE`` both set or both clear, and ``MAINT_DONE`` and
       the maintenance interrupt must rise at done and fall at the clear. Half of the
       commands are followed at once by a second one of the same scope, which must be
       refused while a walk runs. Illegal commands and ``CNT_SEL`` with ``KIND`` 3 are
       written at random, and the request record must count every refused write and
       hold the first one. Racing counter reads must never fall, and the hits and
       misses of a slice and partition must lie between the lookups answered before the
       read and those accepted by its end. Each test ends with a read of every line and
       empty slice error records, and the stash, reset and mix tests also with the
       counter checks of the full flush. None ends with the flush itself, because a walk
       takes two cycles a way (16,400 cycles at 512 sets) and the tests must stay within
       their share of the CI time.

       - ``maint_load_commands``: 12 commands by address back to back, then an
         invalidate of every line.
       - ``maint_load_partition``: partition 7 owns lines in ways 0 to 5 of the
         traffic's sets, which the traffic hits and writes but cannot evict, because
         its partitions may allocate ways 8 to 15 only. After six commands by address
         on those lines its occupancy must equal the lines left in each slice, and
         after an invalidate by partition 7 it must be zero.
       - ``maint_load_stash_quota``: partition 4 stashes with ``STASH.EN`` at a quota of
         6 lines and partition 5 at a quota of 0. Each stash of partition 5 must be in
         memory when its ACK comes, with one write and no read of its line. Halfway
         the quota of partition 4 drops to 2. Its polled occupancy must stay at or
         below 6, the drain must bring it to 2 or less in every slice, and once every
         request accepted before the drop has been answered, a slice read at 2 or less
         must never read more again.
       - ``maint_load_counters``: one request per slice in flight in all eight slices,
         so the replacement model predicts every hit and miss. Racing reads must lie
         between the model's count before and after the read, plus one for a request
         of that slice and partition in flight. Between two rounds four commands by
         address run alone, and each must write back exactly the model's dirty lines in
         scope. Every counter must then equal the model's, and the second round shows
         that the commands changed no HG or recency.
       - ``maint_load_reset``: three resets while a command runs. The maintenance
         registers and interrupts must then read zero, and a command by address
         written during the reset sweep must complete.
       - ``maint_load_mix``: stashes, a way mask, a quota and a stash enable changed
         under traffic (``STASH.EN`` is only ever set, because the settled occupancy
         bound counts a partition's stashes only while it is set), the patrol scrubber at 200 cycles, backpressure on AXI writes
         and reads, commands by address and racing counter reads.

       The walks here are an invalidate of every line and an invalidate by partition. A
       clean by partition or of every line is not run beside traffic in this group, and
       neither is counter wrap at 2^32, which a simulation cannot reach. The
       specification has no scope by set and way.
   * - Quota flags at a boundary
     - ``quota_boundary_behind``: in four slices a partition with quota 10, quota 5
       pending and four lines (one dirty in set 20) makes the miss to set 21 that ends
       the interval, and its next miss, to set 20, follows one to four cycles later
       with a hit of another partition between them from two cycles on. That miss is
       at the new quota, so it must evict the partition's own dirty line. The
       occupancy counter must not exceed 5, and the reads, write-backs, occupancy and
       the later hits and misses must be those of the replacement model taking the
       requests in the order sent. The bench steers only the send cycles, so the
       pipeline distance between the two misses is not seen. It also relies on
       requests of one slice sent a cycle apart being looked up in that order.
   * - Quota drain beside a miss
     - ``quota_drain_beside_miss``: in every slice a partition with nine lines gets
       quota 8, so the drain evicts exactly its first line in walk order (set 0, dirty).
       A read miss of another partition to a full set holding one line of the drained
       partition and an expired line of a third is sent a few cycles after the boundary
       write starts, at a different offset in each slice. Its victim is the drained
       partition's line while that partition is over its quota and the expired line
       once the drain step has gone. The write-backs must show one serial order, drain
       step then miss or miss then no drain eviction, and the occupancy counters and the
       later hits and misses must follow the model in that order. The cycle of the drain
       step is not visible, so a first round spreads the offsets six cycles apart and a
       second round, on partitions and sets of its own, steps them one cycle apart
       across the change of order that the first found. The test fails when the second
       round does not see both orders, and the log names the order in each slice.
   * - Quota replay bound
     - ``quota_replay_edge``: every way of sets 0 to 7 of slice 0 is valid, partitions 0
       to 3 hold a quarter of those lines each, and their quotas are that quarter with
       one line more for partition 3, so exactly one partition is one line short. All
       eight ports then keep eight misses each of random partitions and new lines of
       those sets queued for 8,000 cycles (a quarter of them partial writes), with
       40-cycle memory, so every lookup has misses at T4 and T5 ahead of it that can flip
       the flags it read. Every partition must be seen at its quota and below it, and
       never above it. Every request must end with DATA or ACK within the per-tracker
       term 2L + 128 times the slice's trackers, the model checks every read, and memory
       is compared with the model after a clean of every line. The tag pipeline checker
       fails the test when one request is replayed for its quota flags twice
       (``a_quota_replay_once``), and the runner prints the replay rate.
   * - Fills beside a hit flood
     - ``fill_parity_flood``: read misses to set 4 and then set 5 of slice 1 have their
       fills return while all eight ports send one-beat reads that hit beat 0 of lines
       in even sets of that slice, one lookup a cycle, for 1,000 cycles more than the
       response bound with the memory latency of the test (24 cycles). Every request must
       get its response within the bound, and the flood must cause no memory read. The
       set 5 fill uses idle banks, so its read must complete within 2L + 128 cycles of
       its send, one tracker's share of the bound, and the set 4 fill within the bound.
       Memory answers in order, so the set 4 fill is ready first. The bench cannot
       place the fills' data array requests against a given lookup.
   * - Drain beside fills
     - ``drain_beside_fills``: in every slice a partition with twelve dirty lines in
       sets 4, 8 and on to 48 gets quota 4, so the drain evicts eight of them with
       victim reads of banks 0 and 2. Twelve read misses of another partition to sets 6,
       10 and on to 50 have their fills held, and from 0 to 28 cycles after the boundary
       write starts, four cycles apart by slice, one fill is let through every two
       cycles. Every read must be answered with its data, each drained line written
       back exactly once with the data of the model and no other line written, and
       the occupancy, memory and later hits and misses must match the model. The cycle
       in which a drain step reads its victim is not visible, so the fills are spread
       over the drain rather than aimed at one step.
   * - Hit flood beside fills and scrubs
     - ``flood_fill``: the eight ports keep one-beat reads of beat 0 of 32 lines in even
       sets of slice 2 queued, six in flight each, so a lookup of even parity reaches T4
       in nearly every cycle. Once the flood has run for 300 cycles, read misses to four
       even and then four odd sets of that slice are sent, memory answers them in order
       after 20 cycles, and the flood runs on for the response bound plus 2,000 cycles.
       Every request must be answered within the bound with the model's data, and the
       flood must cause no memory read. The log gives the flood's answer rate and the
       cycle of each miss's first DATA beat, which the test watches on the port even
       after the watchdog has given the request up. ``flood_scrub`` is the same with a
       line in every set of the slice and the patrol scrubber at a period of 8 cycles,
       so scrub reads of both parities meet the flood and the fills.
   * - Quota edge under replays
     - ``quota_edge_replay``: partition 1 has a quota of 32 lines in slice 0, four of
       them resident in sets of their own. Partitions 1 and 2 stream misses (reads, and
       full and partial writes) to new lines in eight sets of slice 0, both allocating in
       ways 0 to 7 only, with an interval of 64 misses, while partition 1 reads its
       resident lines and partition 3 reads and writes lines of its own. Partition 2's
       misses evict partition 1's expired lines, so partition 1 keeps crossing the edge
       of its quota and the lookups behind those misses meet changed quota flags. Its
       occupancy counter is read over APB throughout and must never exceed 32, and must
       be seen both at 32 and below. Every request must be answered within the response
       bound with the model's data, and the settled occupancy, memory and counters are
       checked by a clean and an invalidate of every line at the end. The runner prints
       the quota replay count of every slice.
   * - Quota drain beside over-quota victims
     - ``quota_drain_victims``: in every slice a partition Q holds twelve dirty lines,
       each in way 15 of its own set, and its quota drops from unlimited to 8. Four of
       the sets are targets, where way 0 holds an expired dirty line of a thrashing
       partition X. A partition R that may allocate in ways 0 and 15 only sends a read
       miss to each target at a random cycle up to 300 cycles after the boundary write
       starts. In any serial order each miss evicts Q's line while Q is over its quota,
       the expired line after that, and takes the invalid way where the drain came
       first. After the drain has settled, Q must hold exactly 8 lines, exactly four of
       its lines must have been written back once with the model's data, no target may
       lose both lines, the drain's evictions outside the targets must follow walk
       order, and the occupancies of R and X must match the victims seen. Two rounds run
       on partitions of their own, on even and then odd sets near set 0, so the walk
       reaches them while the misses arrive.
   * - Quota rewrites under load
     - ``part_quota_in_flight``: in every slice partition 8 holds 64 lines in ways 0 to 3
       of sets 0 to 31 and partition 12 holds one line in ways 8 to 15 of each of sets 32
       to 63. The eight ports keep hits and misses of both in flight, and partition 13
       (ways 8 to 15, no quota) reads and writes partition 12's lines and overfills eight
       of its sets, with backpressure on every AXI channel and on the response ports.
       Under that load one boundary sets
       the quota of partition 8 to 8 and of partition 12 to 0, and partitions 12 and 13
       then read and write partition 12's lines in its last sets, which the walk reaches
       late. Once partition 8's drain has taken lines in some slice, a second boundary
       raises its quota to 24. Both occupancies are read over APB in every slice until
       the drains settle. Partition 12's may never rise after the first boundary, and
       partition 8's may never rise while it drains to 8. After the raise it must fall
       to exactly 24 where it was above 24, and elsewhere it may only rise, up to 24.
       Samples within 16 cycles of a ``CMD`` write are not judged. At least one slice
       must be above 24 at the raise, and at least one access to partition 12's last
       lines must go without a fill. With partition 12 empty, each of its reads of a
       line only it uses must make exactly one AR and each write or stash exactly one
       AW, beside partition 8's traffic. The request error record must stay empty (no
       ``ERR_DRAIN_OVER_QUOTA``). Partition 12 then reads every line the test touched.
       It cannot allocate, so each read checks the slice's copy or memory's against the
       model, and none may cause a write to memory. The hit and miss counters of the
       three partitions must count every answered request once. The runner prints the
       quota replay count of every slice.
   * - Way mask rewrites under load
     - ``part_mask_in_flight``: in every slice partition 4 holds dirty lines in ways 0 to
       7 of sets 0 to 7 and partition 5 reads and writes a pool of lines in ways 8 to 15.
       Under load on every port, with backpressure on every AXI channel and the response
       ports, one boundary gives partition 4 ways 12 to 15 and a quota equal to its
       occupancy, and partition 5 ways 8 to 11, so no mask allows ways 0 to 7. Partition
       4's lines there must keep hitting and its misses to new lines must each make one
       AR or AW with nothing installed, while both occupancies stay at 64. A second
       boundary raises partition 4's quota by 16. Its occupancy may then only rise, to
       at most 80, and partition 5's only fall. Until then partition 4's own lines must
       make no memory traffic. A third boundary gives partition 5 ways 0 to 7, where it
       must evict partition 4's dirty lines with one write-back each and at least one in
       all. The occupancies are read over APB throughout, and together they must come to
       128 in every slice at the end. The test ends with a read of every line by a
       partition with quota 0, the request error record and the counters, as above.
   * - Drain order under hits
     - ``part_drain_order``: in every slice partitions 1, 2 and 3 each hold four lines,
       half of them dirty, in their own four ways of sets 0 to 7, and partition 6 fills
       the last four ways. While every port sends hits to partition 6's lines, one
       boundary sets the three quotas to 8, 16 and 24 lines. Nothing else allocates or
       evicts in those ways, so each drain must take exactly the partition's lines of its
       first sets in walk order (sets 0 to 5, 0 to 3 and 0 and 1) and keep the rest.
       The occupancies are read in every slice with the higher partition first, and a
       partition may not be seen draining while a lower one is still over its quota.
       Each occupancy may only fall, never below its quota, and must settle at it. Every
       drained dirty line must be written back once and no other line, the request error
       record must stay empty, and the read of every line by a partition with quota 0
       must take the drained lines from memory and the kept ones from the slice.
   * - Exact victims under partition pressure
     - ``part_exact_pressure`` (access aging) and ``part_exact_miss_aging`` (miss
       aging): five partitions share four sets of every slice, with quotas of 0 to 20
       lines, way masks and stash enables. Each wave gives every slice one request,
       and the eight are sent in one cycle on eight ports. A third of the waves give
       every slice a miss of one partition to a new line, so quota edges are crossed in
       the same cycle in different slices. Reads, full and partial writes and stashes
       run with backpressure on every AXI channel and on the response ports, and the
       model predicts every hit, miss, dirty victim and write without allocation.
       After each of four phases the quotas, masks and stash enables are rewritten with
       the slices quiet. Quotas are lowered below the occupancy, raised, and set to
       zero, and the drains that follow are predicted in walk order with the write-back
       of every dirty drained line. The occupancy of every partition in use is compared
       with the model after each phase and each drain, and the hit and miss counters at
       the end. The test must see waves with misses at or one line below the quota in
       two or more slices, a stash that allocates at its partition's quota, and a
       drained dirty line. At the end memory must hold the model's data of every line
       that the model does not hold dirty, and each dirty line must read back with the
       model's data and no memory traffic.
   * - Errors under load
     - Five tests plant flips beside random traffic of every port that misses and evicts
       in sets 7 to 10 of every slice, and compare the error records with the events the
       bench expects. Only ``ecc_load_dirty_victims`` ends with a clean of every line and
       a memory compare, because that walk would double the run time of the others, which
       read every line they touched instead.

       - ``ecc_load_record_clears``: every slice holds six lines that get a single-bit
         flip before each read, check bits included, and two dirty lines with a
         double-bit word that every read of its beat finds, each flipped a third time at
         random once a read has made it sticky. Memory answers with RRESP and BRESP
         errors and stray beats. The records and ``IRQ_STATUS`` are cleared and read at
         random moments for 8,000 cycles. An array event is placed between the handshake
         of its read and 16 cycles after its last beat, and a memory event within 17
         cycles of its R or B. Each read must count at least the events that surely lay
         between the clear and the read and at most those that may have, with ``VALID``
         and ``OVERFLOW`` following the count and the first event one of those. An
         enabled bit that reads as set must show on the error line, and ``IRQ_ENABLE`` 0
         must keep it low. After the load one more read of every line is counted
         exactly.
       - ``ecc_load_scrub_misses``: partition 9 holds four lines in each of sets 12 to
         19 of every slice, with a correctable data word in four sets, a double-bit
         word, a correctable tag entry, a replacement parity error and an uncorrectable
         tag entry on a dirty line. The scrubber runs at a period of 3 for four nominal
         passes under load, while single-bit flips land in the traffic sets at most once
         per row, and then for two more without traffic. Each planted correctable error
         must be logged exactly once and each traffic flip at most once, the lost line
         once, and the double-bit word at least once and at most once per pass. The
         occupancy of partition 9 must fall by the lost line only, and every other line
         must still hit with the model's data.
       - ``ecc_load_dirty_victims``: way 0 of sets 140 and 141 of every slice holds a
         dirty line of partition 5 with a double-bit word in one beat and a single-bit
         flip in the other, and lines alone in sets 142 and 143 have a double-bit word.
         Under traffic with memory errors, at random moments, each victim set takes a
         read miss, the line of set 142 a write of all eight bytes of its bad word and
         the line of set 143 a write of one to seven of them. Memory must receive WUSER
         on the bad beat and corrected data in the other, a later read must return
         memory's poison, the fully written word must read clean and the partly written
         one poisoned, and each slice must log exactly two correctable and four
         uncorrectable data events beside its memory events.
       - ``ecc_load_clean_flips``: a clean of partition 10 starts over six dirty lines in
         each of sets 40 to 47 of every slice. Until the walk has written back all of
         them, reads, partial writes and stashes hit the lines and single-bit flips land
         in their data and tag rows at random moments, at most one per row. The rest of
         the walk runs without traffic. Reads must see corrected data, and when the
         clean is done memory must hold the corrected data of every line of an even
         set, which takes no writes. After a final read of every line, a data flip in an
         even set must have been logged exactly once and any other flip at most once,
         because a row write that read the row before the flip may overwrite it.
       - ``ecc_load_buffer_flips``: a tracker seen at an AR or AW handshake gets a
         single-bit flip in one beat of its request or victim line at random, in a data
         or strobe word, at most once per buffer row. Reads and the lines read back must
         see corrected data, the uncorrectable records must count exactly the memory
         events, and the first correctable event must be one of the flips.

       A tag or replacement flip is allowed one event, although several lookups of its
       set can be in the pipeline when it is found, because each lookup must see the
       effect of the lookups before it. A line buffer row can be read any number of
       times, so the correctable count of ``ecc_load_buffer_flips`` has no bound, and a
       flip that is overwritten before a read finds it is never seen. That test
       therefore does not show that any one buffer flip was corrected, only that no read
       returned a flipped bit and no flip was logged as uncorrectable. No double-bit flip
       is planted in the line buffer under load, because the bench cannot tell when a
       buffer row holds the line it expects and so cannot predict the poison. The
       ``ecc_lbuf_*`` tests plant them without traffic. For the same reason no
       uncorrectable tag entry is planted in a set that takes random traffic, since the
       bench cannot tell which line, and so which dirty data, would be lost.
   * - Lookups beside a rebuilding install
     - ``ecc_tag_busy_install_lookup``: 32 rounds, four in each slice, each in a set of
       sixteen clean lines of partition 0 with some of its first ways hit again, so that
       the replacement model's victim is a different way in each round. A miss in another
       set takes the slice's first tracker, a read miss of a new line of the set
       allocates the predicted way with its fill held, and the first miss then ends. A
       second read of the line takes the freed tracker and waits behind the miss, a
       double-bit flip (one tag bit, one check bit) lands in the busy way's tag entry, and
       no other lookup of the set follows, so the install rewrites the unreadable entry.
       A third read of the line is sent 4 cycles before to 27 cycles after the release of
       the fill, one offset a round. All four requests must get the model's data within
       6,000 cycles, and no bound assertion may fire. Afterwards every installed line
       must hit, each slice must hold 17 lines a round, the correctable records must be
       empty and the uncorrectable record may hold only ``ERR_TAG_UE``, at most one a
       round. The bench cannot see which tracker a request takes, only the AXI ID of a
       miss, so the rounds rely on a freed tracker going to the next request.
   * - Clean behind a slow B
     - ``maint_clean_slow_b``: partition 3 holds eight clean lines in slice 3, and
       partition 0 one dirty line in its last set, which the walk reaches last. A clean
       of every line starts, and memory holds the B of that line's write-back for 40,000
       cycles after its last W beat, so the slice waits on memory for the whole delay
       after its walk. Once the write-back has left, ``QUOTA[3]`` = 0 and
       ``CMD.END_INTERVAL`` are written. ``MAINT_STATUS`` is read every 1,000 cycles and
       the occupancy of partition 3 in slice 3 once, 2,000 cycles before the B. The clean
       may not report done before the B, the occupancy may not have fallen before the B,
       the clean must be done within 4,000 cycles of the B, and memory must equal the
       model's image at done. The drain must then take the occupancy to 0 with no write
       and no ``ERR_DRAIN_OVER_QUOTA``, and every drained line must miss. Its list line
       sets a budget of 90,000 cycles, and the run takes about 59,000. At 64 trackers
       the one held write-back cannot keep the walk from a tracker, because the
       maintenance reserve leaves it another, so the test meets the wait after the walk
       and the waiting drain but not a walk held between its steps.
   * - Reset
     - ``rand_reset``, ``reset_first_cycle``. ``reset_outputs``: six resets of 1, 2, 3,
       6, 17 and 40 cycles under traffic on every port, with backpressure on the
       response ports and every AXI channel. Before each reset an illegal request and a
       clean by address raise both interrupts, and rst_ni falls one cycle after a cycle
       with a response, an AR, an AW or a W on offer. Requests and an APB read of ``ID``
       are queued during the reset, so the read's access phase falls in the second
       synchronizer cycle. It must take one to three wait states (the second
       synchronizer cycle, then at most a setup cycle and one wait state) and return the
       ID, and ``IRQ_STATUS``, ``IRQ_ENABLE``, ``MAINT_STATUS`` and both interrupts must
       read zero after it. The requests queued in reset must get their data. The test
       fails when request ready, response valid, an AXI valid or ready output or an
       interrupt was never high in the cycle before a reset, so that the bench's reset
       check has something to catch.
   * - Performance (``dv/tests/perf``)
     - ``perf_hit_latency``, ``perf_hit_bandwidth_uniform``,
       ``perf_hit_bandwidth_one_slice``, ``perf_miss_throughput_clean``,
       ``perf_miss_throughput_dirty``, ``perf_isolation``, ``perf_isolation_512``,
       ``perf_isolation_pause``. The quota forms run at 512 sets with partitions 0 to 3
       holding every way of the sets in use in slice 0. Each quota is the partition's
       quarter of those lines, and partition 3 has one line more, so one partition is
       always a line short. When its miss evicts a line of another partition, that one
       becomes the one short. Allocations are then limited and the quota flags change
       while the window runs.
       ``perf_quota_hit_bandwidth_uniform`` and ``perf_quota_hit_bandwidth_one_slice``
       are the hit bandwidth tests with the footprint spread over the four partitions
       and, every 200 cycles, one one-beat miss of each partition into 16 full sets of
       slice 0 above the footprint. The beats of those misses are left out of the
       figure, and every memory read in the window must be one of them.
       ``perf_quota_miss_throughput_clean`` runs the clean miss test into slice 0 only,
       with random partitions, and a miss without allocation counts as a fill. In all
       three, the occupancy of each partition in slice 0 is read over APB throughout the
       window, and each must be seen at its quota and below it and never above it. The
       runner prints the quota replay rate of every slice from the tag pipeline checker's
       ``quota replays: N of M lookups`` line, or says that the count is not available.
   * - Data array (``dv/unit/data_array``)
     - ``data_array_random_1`` to ``_3`` (fills, hits, victims, partial writes and
       scrubs against a beat-level model of the array, the race of a read and a
       partial write of one beat, single and double flips, hit latency and bandwidth)
       and ``data_array_errors_1`` and ``_2`` (an error in nearly every beat read,
       correctable and uncorrectable mixed, with bursts that read all four banks
       together, and hit bandwidth with errors). Each test predicts the result of every
       bank read when the op arrives and checks both event ports in every cycle: the
       count, the lowest bank's info, and the cycle, three after the macro read. The
       storm must reach 100 cycles with errors on all four banks, 20 with four
       uncorrectable events and 1,000 with events of both records. Its burst rounds
       run past 240, up to 1,000, until it does, and a line with a beat of poisoned
       words only is filled again before a round, because no flip can reach it.
   * - Trackers (``dv/unit/tracker``)
     - ``tracker_chains``, ``tracker_set_wait``, ``tracker_cam_forward``,
       ``tracker_writeback``, ``tracker_memory``, ``tracker_errors``,
       ``tracker_random_1`` to ``tracker_random_3``, ``tracker_reset``,
       ``tracker_backpressure``, ``tracker_victim_window``, ``tracker_wakes``,
       ``tracker_set_order``, ``tracker_chain_heads``, described below.
   * - Slice at 9 trackers (``dv/unit/slice_small``)
     - ``slice_small_clean_slow_b``, ``slice_small_clean_slow_r``,
       ``slice_small_refusal`` and ``slice_small_refusal_room`` drive one
       ``lgn_slice`` at 4 sets, 2 ways and 9 trackers with the checkers of
       ``rtl/lgn_sim.f`` bound. Requests enter on port 0, and a memory model in the bench
       answers in order, 20 cycles after each AR or last W unless a test holds it longer.
       As the distributor does, the bench offers a header only after a cycle in which the
       slice's refusal room flag for its port was high.
       In ``slice_small_clean_slow_b`` a dirty line of partition 3 is cleaned by a clean
       of every line while the memory holds its B for 32,000 cycles, which is longer
       than the 30,000 cycles that ``a_walk_progress`` allows a walk without progress. At
       9 trackers the write-back holds the only tracker that maintenance can take, so the
       walk waits on the memory for all of that time. Partition 3's quota is set to 0 and
       the interval ends while the clean runs. The clean must be done after the B, with
       the written line in memory. The drain must then bring the occupancy of partition 3
       to 0 with no further memory write, and a read of the line must miss and return the
       written data. In ``slice_small_clean_slow_r`` a read miss waits 32,000 cycles for
       its R while a clean of every line runs. The clean must be done after the R and
       write nothing, the read must return the memory's data, and a second read must
       hit. ``slice_small_refusal`` sends an illegal partition alone, beside a waiting
       read miss (its ERROR must come before the miss's DATA) and beside a read hit (the
       hit's DATA beats must stay together), with the refusal lane popped as the
       distributor does and the three ``ERR_REQ_PART`` events expected.
       ``slice_small_refusal_room`` holds the refusals of port 0 so that two queue up,
       checks that the room flag falls, and sends a third illegal request, which must not
       be taken until the refusals are released. All three must then get ERROR. The clean
       tests fail on a RETRY or ERROR response, and every test on an unexpected error
       event, a checker assertion or the bench's cycle budget of 50,000 cycles. The
       top-level bench builds
       its slices with 64 trackers, where maintenance keeps two trackers of its own and
       can take free ones, so one write-back does not stop the walk and the top-level
       tests cannot reach this case.

Request path and refusal room
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A RETRY, or an ERROR for an illegal or badly framed request, must come back within
64 + S cycles of its header handshake, and part of that time goes to the request path in
front of the slice. The distributor keeps three transfers per port, and each slice
takes the port heads in round robin. A request therefore waits for at most three turns
(two transfers ahead of it in its port's FIFO and its own) of at most 7 x 2 + 1 cycles
each, plus about 5 cycles of fixed latency. A port's header competes for a slice only
while the slice's refusal room flag for that port is high, which is while the port's
refusal FIFO holds at most REJ_DEPTH - 2 (1) entries. A port whose refusals are not taken
therefore holds back only its own requests. Once the sweep is done the ingress keeps
ready high, except in the cycle after maintenance has been kept from the tracker
allocation port by completed requests for MT_WAIT (2) cycles in a row.

The bound checkers assert these rules in every test that builds the units:

.. list-table::
   :header-rows: 1
   :widths: 22 24 54

   * - Checker
     - Assertion
     - Checks
   * - ``lgn_ingress_chk``
     - ``a_write_slot``, ``a_write_pair``, ``a_slot_order``
     - No two-beat write is admitted while slot1 still holds a line buffer write
       (``slot1_valid_q |-> !wr_second``). A second write comes only with a first, and
       slot1 is valid only behind a valid slot0.
   * -
     - ``a_write_final_next``
     - A head that is not the final write of its request is followed in the next cycle
       by the final write of the same tracker.
   * -
     - ``a_write_depth``, ``a_write_valid``, ``a_write_order``, ``a_write_queued``,
       ``a_write_queued_trk``
     - A reference queue of four entries in the checker takes every line buffer write
       and releases one a cycle. It never holds more than two, the ingress writes the line
       buffer in exactly the cycles in which the queue holds an entry and writes its head,
       and the write class queue push comes exactly with a write's final entry, with its
       tracker.
   * -
     - ``a_ready_kept``, ``a_ready_force``, ``a_ready_after_sweep``
     - Ready is low in the cycle after a cycle without the sweep done or with
       ``mt_force``, and high in the cycle after any other cycle.
   * -
     - ``a_mt_wait_bound``, ``a_mt_force_blocked``, ``a_mt_force_free``,
       ``g_mt_wait[*].a_mt_force_late``
     - ``mt_blocked`` for MT_WAIT cycles in a row gives ``mt_force``, which comes only
       in a blocked cycle, never before MT_WAIT blocked cycles, and is followed by a
       cycle without a completed request.
   * -
     - ``a_rej_room_flag``, ``a_rej_room``
     - For every port, the room flag equals a refusal count of at most REJ_DEPTH - 2 in
       every cycle out of reset, and no refusal is pushed into a full refusal FIFO.
   * - ``lgn_dist_chk``
     - ``a_header_room``
     - A header newly loaded into the register of a slice had room for its port in its
       grant cycle.
   * -
     - ``a_second_beat``
     - A header without ``last`` is followed in the next cycle by a beat of the same
       port.
   * -
     - ``a_req_wait``
     - For every slice and port, the count of cycles in which the port requests the
       slice with ready high and is not taken stays at or below 14 (2 x (NUM_PORTS - 1)).
   * - ``lgn_slice_flow_chk``
     - ``a_header_room``
     - A new header comes only after a cycle with room for its port (rule E12 of the
       slice proofs).
   * -
     - ``a_maint_kept``, ``a_ready_drop``
     - Maintenance that could take a tracker is kept from the allocation port by
       completed requests for at most 2 cycles in a row. After the sweep, ready is low
       only in the cycle after that second cycle.

Three groups of top-level tests load the request path of one slice, all at 512 sets,
each probe judged against 64 + S cycles from its handshake:

- ``rsp_path_reads``, ``_writes``, ``_retry``, ``_walk`` and ``_scrub`` (seeds 811 to
  815). Ports 1 to 7 stream full-line writes to resident lines in slices A, B and C, and
  port 0 sends two requests, to A and then to B, and then the probe to C. Each test runs
  56 trials over four writer patterns: the writers move from A to B to C at swept
  times, each writer rotates over A, B and C, each write goes to a random one of them,
  and every writer writes to C. In ``_reads`` port 0 reads A and B and then sends an
  illegal request to C, and in ``_writes`` it sends full-line writes to A and B before
  the illegal request. In ``_retry`` 58 reads of C are held behind fills, which takes
  every READ tracker, so the probe's legal read gets RETRY. Afterwards every retried
  read is resent with a credit and must finish with DATA. In ``_walk`` a clean of every
  line runs and in ``_scrub`` the scrubber runs at ``SCRUB.PERIOD`` = 1, and in both
  port 0 sends all three requests to C.
- ``rsp_reject_room_error``, ``_hit``, ``_busy_error``, ``_busy_hit``, ``_split_error``,
  ``_slow_error`` and ``_slow_hit`` (seeds 811 to 817) choose a random slice and two
  ports, A and B. B first sends 24 single probes to the slice alone, and T0 is the
  longest answer (ERROR, or the first DATA beat for a hit). A then floods the slice with
  one-transfer illegal requests as fast as they are accepted, and 120 cycles later B
  sends 24 more probes, each of which must be answered within T0 + 2 cycles. Every flood
  request must get ERROR, and every ERROR is judged against 64 + S. In the busy tests A
  also keeps 8 read hits of another slice open, in the split test 35% of the flood goes
  to another slice, and in the slow tests A holds its response ready at 50% during the
  flood.
- ``rsp_reject_maint_write`` and ``_read`` (seeds 811 and 812, 450,000 cycles) fill one
  slice with 1,024 dirty lines (16 ways of sets 0 to 63, which the walk reaches first)
  and time a clean of every line alone (17,298 cycles, with the 1,024 write-backs in the
  first 3,081). The lines are made dirty again, and ports 1 to 7 stream full-line writes,
  or one-transfer reads of resident lines, to that slice for the first 8,000 cycles of a
  second clean of every line. During that window port 0 sends an illegal request every 35
  to 45 cycles (a bad opcode, a bad partition, a range across the line, a write with too
  few transfers), about 200 in all, and each ERROR is judged against 64 + S. The streams
  then stop and the clean runs on alone.

  Because the walk gets at least one tag pipeline slot in 16 issue cycles, the rate of
  write-backs in the window must be at least a 16th of the rate alone, less the four
  steps that can still be in flight when the window ends. The clean must end within 16
  times its time alone, which is a loose bound now that the load covers only part of it,
  and every line dirty at its start must be written back. The test prints the
  write-backs per 1,000 cycles under load and alone, and the fewest in any 1,000 cycles
  of the window.

The table gives the worst time of each test on this design and on the design before the
refusal room flag, to show which tests can fail. Times are in cycles from the handshake,
and the room tests give B's time beside the flood (T0 is 4 for an ERROR and 14 for a
hit).

.. list-table::
   :header-rows: 1
   :widths: 26 24 25 25

   * - Test
     - Limit
     - Before the room flag
     - This design
   * - ``rsp_reject_contend``
     - 64 + S (S = 0)
     - 68 to 69, fails
     - 46 to 48
   * - ``rsp_path_reads``
     - 64 + S
     - 32
     - 20
   * - ``rsp_path_writes``
     - 64 + S
     - 26
     - 17
   * - ``rsp_path_retry``
     - 64 + S
     - 28 (writers' RETRYs 35)
     - 22 (writers' RETRYs 31)
   * - ``rsp_path_walk``
     - 64 + S
     - 66, 3 of 56 trials over, fails
     - 45
   * - ``rsp_path_scrub``
     - 64 + S
     - 67, 2 of 56 trials over, fails
     - 45
   * - ``rsp_reject_room_error``
     - T0 + 2
     - 4
     - 4
   * - ``rsp_reject_room_hit``
     - T0 + 2
     - 14
     - 14
   * - ``rsp_reject_room_busy_error``
     - T0 + 2
     - 4 to 6
     - 4
   * - ``rsp_reject_room_busy_hit``
     - T0 + 2
     - 14 to 16
     - 14
   * - ``rsp_reject_room_split_error``
     - T0 + 2
     - 4
     - 4
   * - ``rsp_reject_room_slow_error``
     - T0 + 2
     - 4 to 9, 9 of 24 over, fails
     - 4
   * - ``rsp_reject_room_slow_hit``
     - T0 + 2
     - 14 to 24, fails
     - 14
   * - ``rsp_reject_maint_write``, ERROR
     - 64 + S
     - 25
     - 17
   * - ``rsp_reject_maint_write``, clean
     - 16 times the clean alone
     - 61,080
     - 24,741
   * - ``rsp_reject_maint_write``, write-backs per 1,000 cycles
     - a 16th of 332.4 alone
     - not run
     - 31.4
   * - ``rsp_reject_maint_read``, ERROR
     - 64 + S
     - 14
     - 11
   * - ``rsp_reject_maint_read``, clean
     - 16 times the clean alone
     - 41,259
     - 24,111
   * - ``rsp_reject_maint_read``, write-backs per 1,000 cycles
     - a 16th of 332.4 alone
     - not run
     - 52.4

Every test of the table passes on this design. ``rsp_reject_contend`` also passed at seeds
11, 22, 33 and 44, the path tests at seeds 1 to 3, and the maintenance tests at seeds 3
and 4. The maintenance figures before the room flag were taken with the load held for
the whole clean and with the dirty lines in sets 64 to 127, so the walk first crossed 64
clean sets under load. In that form the clean of every line under the write stream took
214,845 cycles on this design, within its limit of 276,768 (16 x 17,298), and 49,059
under the read stream. The write-back rate was not measured on the design before the room
flag.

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

Two benches run at reduced sizes, so that the parameters are exercised in simulation
beside the proofs: ``dv/unit/tracker_small`` builds the tracker bench with 9 trackers and
runs six of its tests there (``tracker_small_chains``, ``tracker_small_memory``, which
reaches the read limit of 6, ``tracker_small_errors`` and ``tracker_small_random_1`` to
``3``), and ``dv/unit/data_array_small`` builds the data array bench with 4 ways and
runs its random and error-storm tests there, at 4 and 16 sets. ``repl_quota_lag`` in the
replacement bench places allocations one and two lookups apart across a partition's
quota, so that the replay of a lookup whose quota flags went stale is checked against the
bench's model. ``make lint`` also lints one ``lgn_slice`` at 4 sets, 4 ways and 9
trackers, with and without its checkers (``lint-small``, ``lint-small-sim``,
``lint-slang-small``).

Tracker unit bench
~~~~~~~~~~~~~~~~~~

The tracker bench drives ``lgn_tracker`` alone, with its bound checker, at 512 sets.
Its neighbours are behavioural models in the bench:

- ingress allocates a free tracker for each request and pushes it into one of two class
  queues;
- the tag pipeline model issues one operation a cycle, woken trackers first and then
  the class queue heads in turn, looks up the CAM at T0, reads its answer at T2 and
  decides the outcome at T4 from its own tag array, the CAM answer, the busy ways and
  the four outcomes from the T0 cycle on, which it forwards itself. The tracker applies
  each outcome one cycle later, from its T5 register. It answers an install op with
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
- the CAM answer at T2 against the entries left by the outcomes before the lookup's T0
  cycle, never an entry made later, whether the looking tracker holds its line entry,
  and the busy ways and their trackers at T4, which may lack the allocation of the last
  cycle;
- wakes only with a cause, a chain member after the one it waits on has reached its
  install or hit, set waiters oldest first, and each waiter woken within 400 cycles of
  its cause (of the set waiters, the oldest);
- a tracker is shown free only after its last duty as the interface lists them, and
  the class counts drop it within two cycles of that duty, three after a B or an
  install or fill-fail outcome;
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
   * - ``tracker_vic_reader_b``
     - Reads of a victim line decided from two cycles before to two cycles after the
       B of its holder, a full-line write whose last duty is that B (OR-1).
   * - ``tracker_head_reissue``
     - Replayed lookups and set waiters that hold their line entry and go again with
       requests to their line joined behind them (OR-2).

``tracker_cam_forward`` places outcomes in the cycle before the lookup's T0 and in the
cycles from T0 on, and checks both sides of the boundary: the first in the CAM answer,
the others through the tag pipeline's forwarding.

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

Races at the hazard windows
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``race_*`` tests put two operations on one line, one set or one victim line at
every cycle of a window around the event that ends the hazard, so that the second one
meets the first in each stage of the tag pipeline and in the cycles in which the
trackers take the outcome. The ports cannot see the pipeline stages, so each window is
set from the port handshakes and the AXI handshakes that the bench controls. A read
hit takes its outcome about eight cycles after its handshake, and every window is
wider than the stages it aims at by several cycles on each side. The bench measures
each round's offset between the two handshakes (or the handshake and the last R beat
or the B), and a test fails when a cycle of its window was not reached.

Each round has its own set, so no round depends on the replacement state that an
earlier round left. Writes of different ports to one line take disjoint bytes. Every
test reads each line back after its rounds, ends with a clean (and for most, an
invalidate) of every line and a memory compare, and checks that no tracker was lost:
with every fill held, misses into fresh sets of each slice are admitted exactly up to
64 less the other class's reserve and the maintenance reserve (58), counted once for
reads and once for partial writes, because each class's reserve hides a lost tracker
of the other class. A round that does not finish within 6,000 cycles ends the test with
a state dump.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Stimulus
   * - ``race_same_line``
     - Two ports miss on one new line of a set of 16 dirty lines, 0 to 6 cycles
       apart: read and read, read and partial write in both orders, two partial
       writes, full-line write then read, read then full-line write.
   * - ``race_join_fill``
     - A read or partial write misses and its fill is held. A read or partial write
       of the line is sent from 14 cycles before to 6 after the fill is let through,
       with or without a request already parked on the line.
   * - ``race_join_fail``
     - As ``race_join_fill``, with an RRESP error on the held fill. Only the request
       that made the fill gets ERROR.
   * - ``race_busy_tag``
     - As ``race_join_fill`` with one to three requests parked on the line, which the
       fill wakes before the head's install op, so they look the line up while its
       way is still busy.
   * - ``race_writeback_b``
     - A full-line write evicts a dirty line, so the victim's B is its tracker's last
       duty. The B is held and let through, and a read of the victim is sent from 14
       cycles before to 4 after it, and 40 and 60 cycles before it. Once the read and
       the B have both been taken, four misses that evict dirty lines take trackers at
       once. The reader's port stops taking responses for 80 cycles on half the
       rounds.
   * - ``race_set_wait``
     - Partition 6 may allocate only way 4. Its first miss in a set holds the way, and
       a miss to another line of the set is sent from 14 cycles before to 6 after the
       first's fill, on odd rounds with a third miss one cycle behind. The first miss
       is a read, a partial write, a full-line write (swept over 0 to 20 cycles after
       its own handshake) or a read whose fill fails.
   * - ``race_stale_hit``
     - A set is filled so that its first line is the next victim. A miss to a new line
       takes that way, and a read or partial write of the old line follows 0 to 6
       cycles behind. The old line is clean or dirty and the miss is a read or a
       full-line write. The write-back of a dirty old line shows that the miss took
       its way, and the test fails when that never happened.
   * - ``race_reset``
     - A burst of misses, joins, victim reads and set conflicts into a dirty set, then
       a reset 0 to 33 cycles later. Requests queued during the reset (same line,
       victim line, other slice) and an ``ID`` read are taken in the first cycle that
       allows them.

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
owed credits. These lines start with ``DUMP``. The runner's limits are a backstop only:
900 seconds of processor time under ``make test``, so that a loaded machine cannot end a
test inside its cycle budget, and four times that in wall-clock time for a test that
stops running. A test that either ends is reported as ``FAIL <name>: limit of 900 CPU
seconds`` or ``FAIL <name>: wall-clock limit of 3600 s``.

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
running the two benches side by side. ``-O2`` was the default of ``LGN_OPT_FAST`` until
the later comparison with ``-O1`` in the README's CI section, and ``-O1`` is the default now.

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

The top-level benches compile Verilator's runtime library at ``-O2`` instead of its
default of ``-Os``. Its coverage code registers every point of the eight slices when a
test starts and writes them all at ``$finish``. On the 512-set coverage bench a run of
``rand_mix`` cut to 20 cycles took 1.5 s of CPU time with the library at ``-Os`` and
0.95 s at ``-O2``, which is paid by every top-level test. The coverage databases were
identical, and a whole run of ``rand_mix`` (seed 11) took 34.6 s and 34.0 s.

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
(``-fno-dfg``). The elaboration check flattens the eight slices. ``read_slang`` lowers
every process itself, so the script only asserts that none is left, and ``check`` runs
on the netlist before any ``opt_clean``, which covers dead logic as well. A
combinational loop and a latch in a small test module are still reported that way.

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

CI schedule and processor time
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``.ci/run`` runs lint, the elaboration check, the proofs, the mutant run and the tests
with coverage. On a machine of four cores or more they run side by side. The tests start
on half the cores, the proofs on three eighths and the mutant run on a quarter. The test
runner reads how many tests may run at once from a file (``LGN_JOBS_FILE``) before it
starts each test, and ``.ci/run`` rewrites that file every 10 s with the cores that the
other checks leave free. The shares of the proofs and of the mutant run pass to the tests
as those checks end, and one core stays with lint and the elaboration check while they
run. The tests, which finish last, then use the whole machine for their tail instead of
half of it. On two or three cores the checks run one after another, each on every core,
so the run takes about its CPU time divided by the cores, plus lint and the elaboration
check, which are mostly serial. ``dv/test_times.txt`` holds the time of every test on
the coverage benches, taken from the last CI run, and the runner starts the longest
first. The top-level benches build one after another, the 512-set bench first because
175 of the 183 top-level tests use it.

The tests' share of the CPU time splits as follows. The figures come from the last CI
run (eight cores, alone) and from single builds and runs on the shared machine at a load
average of about 10 to 15, all with ``/usr/bin/time`` (user plus system) and a compiler
cache that starts empty for each measurement.

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Item
     - CPU seconds
     - Measured with
   * - Tests with their coverage builds in the last CI run
     - 7,809
     - ``make test COVERAGE=1`` under ``.ci/run``
   * - The tests' own times (183 top-level, 69 unit)
     - 5,042
     - the sum of ``dv/test_times.txt``
   * - Build of the 512-set coverage bench, 3 jobs
     - 788
     - ``dv/run_tests.sh`` with ``LGN_BUILD_ONLY=1``
   * - Build of the eleven coverage unit benches, before and after ``-fno-dfg``
     - 1,072 and 755
     - the same
   * - The 69 unit tests on those benches, before and after
     - 255 and 276
     - ``dv/run_tests.sh`` with ``LGN_SKIP_BUILD=1``
   * - ``make elab``, before and after
     - 397 and 229
     - ``yosys`` with ``syn/elab.ys``

The 512-set build splits into 314 s for the fast code of the slice block at ``-O1``, 92 s
for its slow code at ``-O0``, 241 s for the fast code of the top-level model and the
test classes, 25 s for their slow code, 36 s for Verilator's runtime library and about
60 s for Verilator itself. The 2048-set bench was not timed alone. Its CI build took
about as long, and it runs only 8 tests (682 s). The test classes are the same C++ in both benches, but the precompiled header
includes the model's root, which depends on the set count, so the compiler cache cannot
share them.

The unit benches compile a runtime library of their own, because their flags differ
from the top-level benches'. The first unit bench builds alone, so that the others take
that library from the compiler cache, and their slow code is compiled at a named
``-O0``, so that its precompiled header is built by the same command as the fast one and
also comes from the cache. The eleven coverage unit benches took 342 and 385 CPU seconds
in two builds after these changes, against 411 and 421 before, with 82 compiler cache
misses instead of 99 and 100 (``dv/run_tests.sh`` with ``LGN_BUILD_ONLY=1``, two jobs,
empty cache, load average 4 to 7).

The slice block is compiled as position-independent code for its library. With
``-fno-semantic-interposition`` added, the 512-set coverage bench took 435 CPU seconds
to build against 446, and ``smoke_read_miss``, ``quota_occupancy`` and
``rand_axi_errors``, each run on both benches side by side, took 1.29, 30.4 and 35.5 s
against 1.23, 30.6 and 35.3 s (Verilator's CPU time, every run passed), so the option is
not used. Every compile of that build was timed alone, at a load average of about 10:
the slice block's fast code took 139 s and its slow code 47 s, the top level's fast code
138 s (62 s of it in the group that holds 64 files of the test classes), the precompiled
headers 21 s and the runtime library 18 s, 392 s of compiling in a build of 435 CPU
seconds.

The CPU time that Verilator reports at the end of a test, which ``dv/test_times.txt``
records, is about 1 s below the process's own. On the 512-set bench a short test
(``smoke_read_miss``) takes 3.6 s, of which roughly 0.7 s registers the coverage points
of the eight slices and 1.0 s writes the database. In the long tests the slice model
takes about 81% of the samples (``perf record`` over the first 60 s of ``rand_long``),
the top-level model and distributor about 10% and the bench classes about 2%, so the
bench is not the cost. Most cycles of the long tests go to the end-of-test flush. In
the 25 tests that clean and invalidate every line, the two walks take 918,504 of
2,041,590 cycles (``rand_long`` 131,256 of 147,369 at 2048 sets).

These were tried and not taken. Keeping the unit benches at ``-O0`` is cheaper than
``-O1``, whose build took 1,442 s. Verilator's lint stays as it is: ``--hierarchical``
does not apply to ``--lint-only``, turning off the optimizations after scheduling made
the emitted code larger and the run no faster (91 s against about 90 s for ``lgn_llc``
at 2048 sets), and ``-fno-reorder`` saved nothing. Keeping the hierarchy in ``read_slang``
(``--keep-hierarchy``) makes one module per slice instance, so it shares no work.

We timed the largest items of the run as single tasks and rows, a few at a time, on the
shared 8-core machine while a layout and other builds kept it at a load average of about
20 to 30, so the figures are upper bounds. The proof times come from
``formal/run_formal.sh BUILD PATTERN``, which runs the tasks whose name matches the
pattern and gives each task's CPU time (user and system) in its results table. The mutant
figures are ``scripts/mutants.sh run DIR ROWS`` under ``/usr/bin/time`` with an empty
compiler cache. The test figures are the coverage bench times in ``dv/test_times.txt``
from an earlier ``make test COVERAGE=1`` and were not measured again.

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Item
     - CPU seconds
     - Measured with
   * - The ten top-level mutant rows with the reference bench build, with the tests
       they name now (1,279 with their earlier tests)
     - 1,185
     - ``scripts/mutants.sh run DIR 'M2|M6|M7|M13|M14|M16|M17|M28|M38|M40'``
   * - ``flush_cover`` with ``smtbmc`` and yices
     - 842
     - ``formal/run_formal.sh BUILD '^flush_cover$'``
   * - The three equivalence rows (M3, M23, M36), with the partitions and engines of
       the Mutants section
     - 220
     - ``scripts/mutants.sh run DIR 'M3|M23|M36'``
   * - ``repl_part``
     - 430
     - ``formal/run_formal.sh``
   * - ``flush_data``
     - 401
     - ``formal/run_formal.sh``
   * - ``repl_least``
     - 373
     - ``formal/run_formal.sh``
   * - ``slice_own`` with ``abc bmc3``
     - 225
     - ``formal/run_formal.sh``
   * - ``rand_long``
     - 205
     - ``dv/test_times.txt``
   * - ``perf_isolation_pause``
     - 202
     - ``dv/test_times.txt``

The 27 proof tasks took 3,783 CPU seconds in these runs. After the nine items above come
``slice_busy`` (179), ``slice_quota`` (177), ``slice_cover`` (176) and the other slice
tasks at about 90 to 140 each. About 80 s of every slice task goes to Yosys before the
solver starts, and the AIG that ``abc bmc3`` needs costs another 60 to 90 s. The builds of
the two coverage benches and of the mutant reference bench were not timed alone in this
round.

We changed the engine of four slice tasks and of ``maint_walk_cover``. The properties,
assumptions and depths are the same, and every new run passed with the same results (the
covers of ``flush_cover`` at steps 7, 19, 24 and 24). The first figure of each pair was
taken at a load average of about 20 to 30 with the old and the new engine run one after
the other, and the second at about 8 to 15, for the three bounded tasks with both engines
side by side.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Task
     - Before
     - After
     - Measured with
   * - ``flush_cover``
     - ``smtbmc`` with yices, 842 and 721
     - ``smtbmc --stbv`` with yices, 515 and 362
     - ``formal/run_formal.sh``, and the task with its engine line changed
   * - ``slice_own``
     - ``abc bmc3``, 225 and 176
     - ``smtbmc`` with yices, 168 and 154
     - the same
   * - ``slice_quota``
     - ``abc bmc3``, 177 and 145
     - ``smtbmc`` with yices, 76 and 90
     - the same
   * - ``resp_once``
     - ``abc bmc3``, 127 and 127
     - ``smtbmc`` with yices, 99 and 110
     - the same
   * - ``maint_walk_cover``
     - ``smtbmc`` with yices, 87
     - ``smtbmc --stbv`` with yices, 15, the same covers at steps 33, 33 and 35
     - the same, side by side at a load average of about 5

With ``--stbv`` the state of each step is one bit vector instead of an uninterpreted sort,
and yices solved the steps of ``flush_cover`` that find the W beat and the end of the
write in seconds where it had taken minutes. Much of the rest is ``smtbmc`` writing the
three traces. With ``vcd_sim on`` in the task's options, SymbiYosys writes the traces by
simulation instead, and the task took 228 s in place of 362 s with the same covers.
``smtbmc`` with yices also saves the AIG of the three bounded tasks.

These engines were tried and were slower than the ones in use, so none was taken:

- ``repl_part``: ``smtbmc`` with yices, boolector and bitwuzla without its abstraction
  module, each stopped after 433 s to 441 s of solver time on the induction step, and
  bitwuzla with ``--stbv`` (491 s), against 430 s for the whole task with bitwuzla. The
  bitwuzla build here has no SAT back end other than CaDiCaL.
- ``flush_data``: ``abc bmc3`` with CaDiCaL (``-c``), which reached frame 16 after 130 s,
  and with Glucose (``-g``), frame 18 after 70 s, against frame 18 after 55 s with the
  default solver at a somewhat lower load, so both were stopped. ``smtbmc`` with yices
  was stopped at step 22 after 620 s of solver time, and with ``--stbv`` at step 24
  after 16 minutes.
- ``flush_cover``: ``smtbmc`` with boolector (over a minute on step 7, which yices
  solves in seconds) and ``smtbmc --stdt`` (yices does not take the datatype encoding and
  closed its input).
- ``slice_cover`` with ``--stbv`` (261 s against 176 s), and ``slice_busy`` with yices,
  stopped after 326 s of solver time against 179 s for the whole task with ``abc bmc3``.
- ``--stbv`` on the flow tasks and ``resp_cover``, run side by side with plain ``smtbmc``
  at a load average of about 17 to 27: ``flow_credit`` 186 s against 126 s,
  ``flow_credit_cover`` 203 s against 116 s, ``flow_grant`` 233 s against 132 s,
  ``flow_grant_cover`` 169 s against 101 s and ``resp_cover`` 191 s against 111 s.

The cover tasks write their traces as Yosys witness files only (``vcd off``). With a VCD,
``smtbmc`` reads back every signal of every step of each trace from the solver, which
took about 290 s of the 487 s of wall time of the engine of ``flush_cover`` in the last
``.ci/run``.
A VCD can be made from a witness file afterwards with Yosys's ``sim -r``. The solver
queries and the covers reached are the same. ``credit_bounded`` moved from ``smtbmc``
with bitwuzla to ``abc bmc3`` at the same 10 cycles. Each pair below was run as single
SymbiYosys tasks under ``/usr/bin/time`` on the shared 8-core machine at a load average
of about 8 to 20, and then the new form once more through ``formal/run_formal.sh BUILD
PATTERN`` with two jobs.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Task
     - Before, CPU s
     - After, CPU s
     - Second run of the new form, CPU s
   * - ``slice_cover``
     - 222
     - 147
     - 164
   * - ``slice_busy_cover``
     - 193
     - 127
     - 142
   * - ``flow_credit_cover``
     - 226
     - 154
     - 172
   * - ``flow_grant_cover``
     - 136 (side by side with the new form)
     - 115
     - 120
   * - ``resp_cover``
     - 143
     - 92
     - 122
   * - ``maint_walk_cover``
     - 14
     - 12
     - 14
   * - ``credit_bounded``
     - 115
     - 70
     - 70
   * - ``flush_cover``
     - 477 (last ``.ci/run``)
     - 292
     - not run

``flush_cover`` reaches about 3.7 GB in ``smtbmc``, so it was not run again beside the
top-level timing runs, and its figure before the change is the one of the last
``.ci/run``. The covers are reached at the same steps as before (7, 19, 24 and 24).
Together the changes save about 500 CPU seconds, so the 27 tasks come to about 4,400
against the 4,897 of the last ``.ci/run``, still above the share of 3,000 for the proofs.
In ``slice_busy``, Yosys takes about 200 of the 215 s: about 80 s to elaborate the slice
and 117 s to write the AIG, while ``bmc3`` solves the 10 cycles in under 3 s.
``repl_part`` alone took 1,337 CPU seconds and 1,725 s of wall time in that run, which
sets the wall time of ``make formal``.

These engines were also tried and were stopped, or failed, without a result:

- ``repl_part``: ABC's PDR (2 of about 250 outputs proved after 340 s), ``scorr`` before
  PDR (no result from ``scorr`` in 4.8 minutes), the induction step with z3 (19 minutes)
  and ``smtbmc --syn`` with yices (the model's synthesis alone took over 4 minutes).
- ``repl_least``: PDR, alone and after ``scorr`` (every output but ``victim == least_q``
  proved within a minute, then no progress in 2.5 to 5 minutes), and the base case alone
  with yices (5 minutes on step 3, where bitwuzla takes about 5 minutes in CI) and with
  boolector (2.5 minutes).
- ``flush_data``: ``smtbmc`` with bitwuzla (step 6 after a minute).
- ``slice_busy``: the BTOR engine with ``btormc``, whose model fails an internal
  assertion of the Yosys BTOR backend on this design.

We profiled two load tests (``maint_load_mix`` and ``part_exact_pressure``) on the mutant
reference bench (``-O0``) with ``perf record``. The functions of the bench's classes took
1.6% and 1.3% of the samples and the slice model nearly all the rest, so no bench code
was changed for speed.

The mutant rows now name shorter killing tests where one was found. The figures of the
mutant run are in the Mutants section.

The engine changes save about 520 to 590 CPU seconds of the proofs, which come to about
3,200 in the runs above. The other checks are unchanged, so ``.ci/run`` is expected at
about 13,100 CPU seconds before the tests that are still to come, above the limit of
11,000 and the aim of 10,000. On eight cores that is at least 1,640 s of wall time with
every core busy, which leaves little margin under 30 minutes. On two cores it is about
6,600 s plus the mostly serial lint and elaboration check, close to the limit of two
hours. ``.ci/run`` was not run with these changes.

Mutants
-------

``dv/mutants.tsv`` holds deliberate test bugs: one-line faults in the RTL that
``scripts/mutants.sh`` applies to a copy of the repository, never to the design itself.
``make mutants`` runs every row, and ``.ci/run`` runs ``make mutants``.

The rows were drawn by ``scripts/mutants.sh draw`` from a fixed seed, half on lines that
carry control (valid, ready, state and the like) and half on data, each with the first
operator swap of a fixed list that applies to the line. A row's line is found by its
text with runs of blanks squeezed, so a reformatted or moved line keeps its row. A row
never leaves the table. When the design rewrites its line, the same fault is put on the
line that now does that job, and until then the row counts as gone and fails the run. A
row whose job has left the design altogether is kept as retired, with the commit that
removed the job named in its notes.

A row names the check that runs it: a unit test, a top-level test, or an equivalence
proof (``eqy:NAME`` for ``dv/eqy/NAME.eqy``). A row is killed when its test, which must
pass on the design, fails on the mutant through its verdict, its cycle watchdog or a
bound assertion. A build error, the runner's time limits or a crash without a
verdict is not a kill. A row with a proof counts only when eqy proves every partition
equivalent, and an undecided or timed-out proof counts as a survivor. ``make mutants``
fails on a survivor, a row whose line is gone, a row without a check and more than two
waivers, and prints the count of each kind, retired rows included.

Two rows whose faults have moved onto the same line with the same change and name the
same check are one mutant. It is built and run once, and both rows take its result,
which the report says for the second row. M21 and M34 are such a pair today.

A proof runs under a limit of 1,800 CPU seconds for each of its processes
(``MUTANT_EQY_TIMEOUT``), and four times that in wall-clock time, like the tests' limit
under ``make test``. Other checks running beside a proof can then slow it but not end it.

The run first copies the repository once, unmutated, as the reference. Every test that a
row names runs there and must pass. Each unit row then builds only its own unit bench,
with one job and without C++ optimization (``-O0``), from the compiler cache that all
copies share.

Every file that Verilator generates includes the model's root class through the
precompiled header. A fault that keeps or removes a net changes the root class's
declarations, and then every file of the model is compiled again. A fault that leaves
the declarations alone recompiles only the one to three files that hold the changed
logic. Of the ten top-level rows, M2, M6, M7 and M14 change the declarations of the
slice block, and the other six take all but one to three of its 72 files from the cache.

Top-level rows share the reference's bench. The bench compiles ``lgn_slice`` as a
hierarchical block, a library of its own that the eight slices instance, so a mutant
inside the slice needs only that block again:

- The block is verilated from the mutant's copy with the reference's own argument file
  (about 25 s of CPU time) and compiled at ``-O0`` (about 140 s of CPU time when every
  file is compiled again, 2 GB at most per compiler job).
- Its wrapper module must match the reference's apart from two lines. Verilator writes
  a hash of the block's contents into the wrapper and the library, and the bench stops
  at start-up when the two differ. The mutant's library is therefore given the
  reference's hash after its ports were compared, and the scheduling costs are ignored.
- The library is linked with the reference's other objects, the bench and the top level
  unchanged (under a second).

A row whose module is also instanced outside the slice (the distributor's FIFOs and
arbiters, the registers) would change in the slice alone, so such a row rebuilds the
whole bench instead. The reference bench is built at ``-O0`` as well, which makes the
top-level tests about four times slower than under ``make test``, so rows name short
tests. At ``-O1`` a file of the block took 1.2 to 1.7 times its CPU time at ``-O0``.
That adds up to a minute to each full compile of the block, more than the short tests
would save, so the mutant benches stay at ``-O0``. A top-level row names the test that
killed its mutant in the least CPU time among the tests run against it on the mutant's
own bench, and its notes name the test it had before. All top-level builds of a run go
through one call of ``MUTANT_BUILD_WRAPPER`` when it is set, ``MUTANT_TOP_JOBS`` at once
with ``MUTANT_BUILD_JOBS`` compiler jobs each, beside the unit rows, and the top-level
tests run once they are built. Where one test kills several top-level rows, they share
it, so the reference runs seven top-level tests (``smoke_write_miss``,
``req_credit``, ``axi_bresp_twice``, ``ecc_tag_busy_join_alone``, ``maint_load_mix``,
``rsp_reject_room_slow_error`` and ``rsp_reject_flood``). All of them run at 512 sets,
so the reference builds one top-level bench.

The report of a run ends with the CPU seconds (user and system, from ``/usr/bin/time``)
of every step: the reference's unit builds, top-level build, unit tests and top-level
tests, and each row's build and run (a proof has only a run). We ran the table in three
parts with an empty compiler cache on the shared 8-core machine at a load average of
about 15 to 20. The top-level figures come from a run of the ten rows before they took
their present tests, with the tests' figures from a second run of the changed rows on
the same reference.

.. list-table::
   :header-rows: 1
   :widths: 55 15 30

   * - Step
     - CPU seconds
     - Measured with
   * - Reference top-level bench, 512 sets, ``-O0``
     - 609
     - ``scripts/mutants.sh run DIR 'M2|M6|M7|M13|M14|M16|M17|M28|M38|M40'``
   * - Slice blocks of the ten top-level rows (39 to 51 each)
     - 455
     - the same
   * - Top-level tests: four on the reference, ten on the rows
     - 48 and 73
     - the same, and ``scripts/mutants.sh run DIR 'M2|M13|M14|M17|M28|M38'``
   * - Reference builds of the three unit benches
     - 169
     - ``scripts/mutants.sh run DIR '<the 24 unit rows>'``
   * - Builds of the 24 unit rows (12 to 18 each, 54 for M8)
     - 405
     - the same
   * - Unit tests on the reference and on the 24 rows
     - 15 and 88
     - the same
   * - Equivalence proofs of M3, M23 and M36 (40, 105 and 74)
     - 220
     - ``scripts/mutants.sh run DIR 'M3|M23|M36'``

The steps add up to about 2,080 CPU seconds, against about 2,670 for the same steps
before the proofs and tests of this version (701 for the three proofs run one at a
time), and the run's share of the CI budget is 1,500. The builds are most of what is
left. Verilator takes about 36 s of each slice block's build and about 6 s of each unit
row's, and the fault of M8 changes the model's declarations, so its whole bench is
compiled again. The reference top-level bench compiled the 175 files of the bench
classes one by one, and each loaded the 110 MB precompiled header (1.1 s of CPU time
for a file of 174 bytes). No row of the slice changes those files, so the mutant run now
leaves the top level in its four groups and keeps only the slice block's 72 files
apart, so that a mutant still recompiles only its own. ``dv/run_tests.sh`` hands
``LGN_BLOCK_FLAGS`` (here ``--output-groups 0``) to the block alone. The reference
top-level build of ``scripts/mutants.sh run DIR M7`` took 272 CPU seconds instead of
392, with an empty compiler cache each time, and M7 was killed by the same bound
assertion. A row outside the slice, which rebuilds the whole bench, now recompiles a
group of the top level rather than one file.

For the unit benches we built the data array reference and M1 with three other
Verilator options (``dv/run_tests.sh`` with ``LGN_BUILD_ONLY=1`` and the mutant run's
flags, under ``/usr/bin/time``). None saved time over a run: ``--output-split 5000``
gave 83 and 15 s, ``-fno-inline`` 137 and 13 s and ``--no-decoration`` 80 and 17 s,
against 82 and 16 s without them.

The proof of M3 compares the tracker CAM with its mutant under eqy. The CAM's line-entry
and victim valid inputs come from registers cleared by the same reset
(``dv/eqy/lgn_tracker_cam_env.sv``), which is how the tracker entries drive them, and
both designs start from their reset state (Yosys ``sim``), so the proof covers every
run after a reset. The registers of the lookup address and tracker are matched, the
other CAM signals are left unmatched, and ABC's PDR proves every partition. The 16 bits
of the lookup response form one partition, which costs one run of the solver instead of
16. As a check of the setup, a mutant that loads the lookup valid register with 1 in
every cycle fails the same proof on the lookup response.

The proof of M36 compares one tracker entry with its mutant. The outcome kind is given
one-hot, as ``lgn_tracker`` registers it, and every other input of the entry is free,
the join bit included. The environment registers the entry's outputs once, so that no
compared net is also a register of the entry. Both designs start from their reset
state, as for M3.

The mutant sets the tail bit of an entry whose line entry is cleared in the same step (a
read served from a victim line). The CAM is the only reader of the tail bit in
``lgn_tracker`` and reads it only together with the line entry, and every step that
sets the line entry again sets the tail bit too. ``dv/eqy/lgn_tracker_entry_env.sv``
wires the entry as tracker 0 of the CAM, with the other 63 CAM entries free, and
compares the entry's other outputs and the CAM's outputs. The entry register that
holds the two bits is left unmatched. The environment's output and the register behind
it form one partition. It goes straight to ABC's PDR, as do the entry's state register
and two bits of the CAM's response register, which SAT induction of depth 2 cannot
prove. SAT induction proves the other partitions. As a check of the setup, a mutant
that keeps the tail bit when another request joins behind the entry fails the same
proof at the CAM's response register.

The proof of M23 compares one full-size data bank with its mutant. The bank's RAM is
replaced by open pins (``dv/eqy/lgn_data_bank_ram.sv``): the read data is a free input
shared by both designs, and the RAM's request, write enable, address and write data are
compared as outputs, so the proof holds for any RAM behind those pins. After a simulated
reset every input, the reset included, is free, so nothing is assumed about how the
slice drives the bank. Registers are matched by name apart from ``c_valid_q`` and
``c_log_ue_q``, which lets the induction see that stage C is never valid while the
reset value is held. SAT induction of depth 3 proves most partitions. The ten that it
cannot prove, among them the storage of the hit and victim queues, are proved by
k-induction of depth 2 with yices, and ABC's PDR stays behind it for a partition that
k-induction leaves open. As a check of the setup, the same proof fails on a bank whose
``c_valid_q`` resets to one and on one whose ``c_log_ue_q`` loads the correctable flags.

The three setup checks that fail a non-equivalent change (the lookup valid register of
M3 loaded with 1, the tail bit of M36 kept when a request joins, ``c_valid_q`` of M23
reset to one) were run again with these partitions and engines and still fail.

Earlier versions of the table broke that rule. Rows whose lines had been rewritten were
removed and new rows drawn in their place: M31 to M33 for M4, M5 and M8 (data bank), M34
and M35 for M22 and M25 (tracker entry), M36 to M38 for M21, M26 and M28 (tracker entry,
age matrix and tag pipeline), M39 for M37, whose mutant did not elaborate, and M40 and
M41 for M6 and M31 (ingress credit unit and data bank). M21 and M31 had survived their
tests when they were removed, and M26 had been waived. Every removed row is now back
under its own id with its first fault, on the line that does the job of its first line
today, and every drawn row stays:

- M4 and M5 sit on the data bank's C-stage suppress and fill wait, each beside a term for
  the R register added later, and M8 on the write port select, whose valid term is now
  carried by ``c_write_q``, so the first fault reads ``c_valid_q || c_write_q`` again.
- M6 sits on the pair's cancel condition. The ingress stopped driving the cancel input,
  and the pair hit and the cancel condition now meet on that line.
- M21 sat on the join branch of a set wait, which was the line of M34, and is now
  retired with M34.
- M22 clears the issued flag at the end of a fill (another copy of M35's text), and M25
  keeps its expression with the memory read state now a field of the entry.
- M26 sits on the zero fill of the age matrix rows, which the pick now reads, so the
  fault is no longer equivalent and its waiver is gone.
- M28 sits on the zero value of the tag outcome's own-way mask, which replaced the failed
  fill flag of the first draw. Its reach is wider than the first fault's: it stops the
  rebuild of unreadable busy tag entries for every lookup.
- M31 is retired. Its line counted reads in flight toward the room of the bank's error
  queue, which was removed together with that count in f64f8e5. Error events now leave
  the bank from stage C on the array's two event ports.
- M21 and M34 are retired. Their line took the line entry of a set-wait outcome that
  joined a chain. ``lgn_tag_outcome`` marks a join only on a parked or replay outcome,
  so the branch was never taken, and 6722c0c removed it together with the join branches
  of the no-allocation and write-back-wait outcomes. The proof of M34 rested on that
  rule as an assumption and was removed with the branch. The bound assertion
  ``a_join_parked_or_replay`` in ``lgn_tracker_chk`` now checks the rule in every test
  that builds the tracker.
- M43 is retired. Its line was the refusal term of the ingress ready, which dropped ready
  for every port while any port's refusal FIFO could not take the push of the cycle, and
  7cad632 took that term out of ready. Each port's FIFO now gives the distributor a room
  flag, and M45 puts a fault of the same kind on the count behind that flag.
- M37 never entered a run, because its mutant did not elaborate, and is not kept.

M23, waived before on reasoning alone, is now proved equivalent by eqy
(``dv/eqy/data_bank_log.eqy``), so no row of the table is waived.

Several rows have old text that occurs more than once in their file (M19, M35 and M36).
The runner takes the copy nearest to the drawn line number, and for each of these rows
we checked that this is the line that was drawn. When the join branches left the tracker
entry and the size check and the error-event merge changed the line buffer, the nearest
copy of M36 and of M19 became another line, so their line numbers were moved to the
lines that hold their faults.

The results below come from the ``make mutants`` run of ``.ci/run`` on this version, with
``MUTANT_JOBS`` of 2 beside the proofs and the tests on the 8-core build machine. It took
890 s and 2,060 CPU seconds. All 50 rows ran: 43 were killed, 3 proved equivalent by
eqy (M3, M23 and M36), 4 are retired (M21, M31, M34 and M43), and none survived, was
waived, gone or without a test. M2, M13 and M17 keep their text on lines 221, 548 and
303 of ``lgn_ingress.sv``, where ``smoke_write_miss`` kills each of them.

M42 names ``rsp_reject_flood``, which kills it by ``a_rej_wait``, and M49 names
``maint_load_mix``, which kills it by ``a_write_queued``. With ``rsp_reject_error`` and
``rand_mix`` before, the reference built a second bench at 2048 sets and ran
``rand_mix`` for about 227 CPU seconds at ``-O0``. The reference now builds one bench
(249 CPU seconds, against 524 for two) and its top-level tests take 122 CPU seconds
(against 360).

M45 to M51 carry faults of the request path:

- M45, the room count leaves out the refusal pushed in the same cycle;
- M46, the distributor ignores the room flag;
- M47, the room flag compares the count with REJ_DEPTH - 1;
- M48, slot1 takes the wrong beat;
- M49, a write admitted behind a two-beat write is dropped from the queue;
- M50, ``mt_force`` is tied low;
- M51, ready ignores ``mt_force``.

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
     - ``smoke_write_miss``
     - killed (verdict)
   * - M3
     - ``lgn_tracker_cam.sv``
     - control
     - ``eqy:tracker_cam``
     - proved equivalent
   * - M4
     - ``lgn_data_bank.sv``
     - control
     - ``data_array_random_1``
     - killed (verdict)
   * - M5
     - ``lgn_data_bank.sv``
     - control
     - ``data_array_random_1``
     - killed (bound assertion)
   * - M6
     - ``lgn_ingress_credit.sv``
     - control
     - ``req_credit``
     - killed (bound assertion)
   * - M7
     - ``lgn_axi_master.sv``
     - control
     - ``smoke_write_miss``
     - killed (bound assertion)
   * - M8
     - ``lgn_data_bank.sv``
     - control
     - ``data_array_random_1``
     - killed (verdict)
   * - M9
     - ``lgn_tracker_slot.sv``
     - control
     - ``tracker_small_random_1``
     - killed (verdict)
   * - M10
     - ``lgn_data_array.sv``
     - control
     - ``data_array_random_1``
     - killed (verdict)
   * - M11
     - ``lgn_tracker_cam.sv``
     - control
     - ``tracker_small_random_1``
     - killed (cycle watchdog)
   * - M12
     - ``lgn_line_buffer.sv``
     - control
     - ``line_buffer_reset_fill``
     - killed (verdict)
   * - M13
     - ``lgn_ingress.sv``
     - control
     - ``smoke_write_miss``
     - killed (bound assertion)
   * - M14
     - ``lgn_ingress_credit.sv``
     - control
     - ``req_credit``
     - killed (verdict)
   * - M15
     - ``lgn_data_bank.sv``
     - control
     - ``data_array_random_1``
     - killed (verdict)
   * - M16
     - ``lgn_axi_master.sv``
     - data
     - ``axi_bresp_twice``
     - killed (bound assertion)
   * - M17
     - ``lgn_ingress.sv``
     - data
     - ``smoke_write_miss``
     - killed (verdict)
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
     - ``line_buffer_err_priority``
     - killed (verdict)
   * - M21
     - ``lgn_tracker_entry.sv``
     - data
     - retired
     - retired, its job left the design
   * - M22
     - ``lgn_tracker_entry.sv``
     - data
     - ``tracker_small_memory``
     - killed (cycle watchdog)
   * - M23
     - ``lgn_data_bank.sv``
     - data
     - ``eqy:data_bank_log``
     - proved equivalent
   * - M24
     - ``lgn_line_buffer.sv``
     - data
     - ``line_buffer_unwritten_beat``
     - killed (verdict)
   * - M25
     - ``lgn_tracker_entry.sv``
     - data
     - ``tracker_small_memory``
     - killed (verdict)
   * - M26
     - ``lgn_tracker_age.sv``
     - data
     - ``tracker_small_random_1``
     - killed (verdict)
   * - M27
     - ``lgn_data_bank.sv``
     - data
     - ``data_array_random_1``
     - killed (bound assertion)
   * - M28
     - ``lgn_tag_outcome.sv``
     - data
     - ``ecc_tag_busy_join_alone``
     - killed (bound assertion)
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
     - retired
     - retired, its job left the design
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
     - retired
     - retired, its job left the design
   * - M35
     - ``lgn_tracker_entry.sv``
     - data
     - ``tracker_small_random_1``
     - killed (cycle watchdog)
   * - M36
     - ``lgn_tracker_entry.sv``
     - data
     - ``eqy:tracker_entry_tail``
     - proved equivalent
   * - M38
     - ``lgn_tag_pipe.sv``
     - data
     - ``ecc_tag_busy_join_alone``
     - killed (bound assertion)
   * - M39
     - ``lgn_tracker_age.sv``
     - data
     - ``tracker_small_random_1``
     - killed (verdict)
   * - M40
     - ``lgn_ingress_credit.sv``
     - control
     - ``req_credit``
     - killed (bound assertion)
   * - M41
     - ``lgn_data_bank.sv``
     - control
     - ``data_array_random_1``
     - killed (bound assertion)
   * - M42
     - ``lgn_dist_rsp.sv``
     - control
     - ``rsp_reject_flood``
     - killed (bound assertion)
   * - M43
     - ``lgn_ingress.sv``
     - control
     - retired
     - retired, its job left the design
   * - M44
     - ``lgn_dist_rsp.sv``
     - data
     - ``req_credit``
     - killed (verdict)
   * - M45
     - ``lgn_ingress.sv``
     - control
     - ``rsp_reject_room_slow_error``
     - killed (bound assertion ``a_rej_room_flag``)
   * - M46
     - ``lgn_dist.sv``
     - control
     - ``rsp_reject_room_slow_error``
     - killed (bound assertion ``a_header_room``)
   * - M47
     - ``lgn_ingress.sv``
     - control
     - ``rsp_reject_room_slow_error``
     - killed (bound assertion ``a_rej_room_flag``)
   * - M48
     - ``lgn_ingress.sv``
     - data
     - ``smoke_write_miss``
     - killed (bound assertion ``a_write_order``)
   * - M49
     - ``lgn_ingress.sv``
     - control
     - ``maint_load_mix``
     - killed (bound assertion ``a_write_queued``)
   * - M50
     - ``lgn_ingress.sv``
     - control
     - ``maint_load_mix``
     - killed (bound assertion ``a_mt_wait_bound``)
   * - M51
     - ``lgn_ingress.sv``
     - control
     - ``maint_load_mix``
     - killed (bound assertion ``a_ready_drop``)

Cover points
------------

The bench counts, and the tests print, the events that show a case was reached:
RETRY responses and grants per port, grants that came before their RETRY, reads
answered while their line was being written back, memory reads outstanding at most,
predicted hits, misses and write-backs in exact mode, and injected memory errors and
stray beats. A directed test fails when the case it was written for is not reached.

The coverage build (below) also samples covergroups for the plan's cover points. They
are bound into the design from ``dv/coverage`` and are compiled only into that build.

.. list-table::
   :header-rows: 1
   :widths: 24 22 54

   * - Covergroup
     - Bound into
     - Bins
   * - ``cg_tp_outcome``
     - ``lgn_tag_pipe``
     - every outcome kind at T4, including a read served from the write-back buffer
       (``writeback_hit``)
   * - ``cg_error_code``
     - ``lgn_regs_err``
     - every error code that reaches the error records, from any slice or the registers
   * - ``cg_maint_busy``
     - ``lgn_maint``
     - a busy way met by a walk by address, by partition, of every line, and by a drain
   * - ``cg_interval``
     - ``lgn_repl_part``
     - a boundary in each aging mode, a boundary in the cycle of a hit that raises the
       owner's sPHG, a miss refused allocation by a quota of zero under a full way mask
   * - ``cg_retry_credit``
     - ``lgn_slice``
     - a RETRY while every tracker is busy on one set, a credit grant, a reservation
       time-out
   * - ``cg_write_ue``
     - ``lgn_data_bank``
     - a write hit merged over a word with an uncorrectable error

The set compare of ``cg_retry_credit`` uses the nine set bits that every build has. The
write bin counts every write hit over an uncorrectable word, and the strobes of the write
are not looked at.

Code coverage
-------------

``make test COVERAGE=1`` builds every bench with Verilator's line, branch and user
coverage (``--coverage-line --coverage-user``) in ``build/test_cov`` and runs the same
lists as ``make test``. Every test writes its own database into
``build/test_cov/coverage``. ``make coverage`` merges them with ``verilator_coverage``,
writes ``build/coverage/coverage.md`` (the table per unit, every cover bin and every
hole) and an annotated copy of the sources, and fails on:

- a missing or empty database, or a line of one that cannot be parsed;
- lines or branches of the shipped RTL below 90%;
- a cover bin that no test hits and that has no waiver;
- an exclusion or waiver that matches nothing.

Verilator counts a line point per block of statements. We count the source lines that
each block spans, and a line is covered when a block that holds it ran in any instance of
any bench. A branch point is one arm of an ``if``, ``case`` or ``?:``. Combinational
blocks run once when the model settles at time zero, so line figures of combinational
code are optimistic, and the branch figures are the sharper measure.

Only the shipped RTL in ``rtl`` and ``rtl/lib`` is measured. ``dv/coverage/lgn_cov.vlt``
turns coverage off for the benches, the bound checkers, the behavioural RAM models with
the fault-injection package, and the wrapper that Verilator generates around the
hierarchical slice block. Every other point that no test can reach is listed, with its
reason, in ``dv/coverage/exclusions.txt``, matched by file and source text so that a
moved line keeps its entry.

Verilator 5.052 deletes the model of each hierarchical block in the final processes,
and its generated ``main`` writes the database afterwards from freed counters, which
crashed every top-level test. The coverage build therefore replaces ``vl_finish``
(``dv/coverage/lgn_cov_finish.cpp``, compiled with ``VL_USER_FINISH``) and writes the
database at ``$finish``. A test that ends in an assertion or ``$fatal`` writes none, and
it fails anyway.

The figures below come from ``make coverage`` in the ``.ci/run`` of this version, which
merged the 213 databases of ``make test COVERAGE=1`` (139 top-level tests, 8 performance
tests and 66 unit tests; the 4 known failures write their databases too).

.. list-table::
   :header-rows: 1
   :widths: 28 26 26 20

   * - Unit
     - Lines
     - Branches
     - Excluded points
   * - ``lgn_axi_master``
     - 64 of 64 (100.0%)
     - 20 of 20 (100.0%)
     - 0
   * - ``lgn_data_array``
     - 83 of 83 (100.0%)
     - 38 of 38 (100.0%)
     - 0
   * - ``lgn_data_bank``
     - 59 of 59 (100.0%)
     - 36 of 36 (100.0%)
     - 0
   * - ``lgn_dist``
     - 51 of 51 (100.0%)
     - 22 of 22 (100.0%)
     - 0
   * - ``lgn_dist_rsp``
     - 13 of 13 (100.0%)
     - 6 of 6 (100.0%)
     - 0
   * - ``lgn_fifo``
     - 10 of 10 (100.0%)
     - 14 of 14 (100.0%)
     - 0
   * - ``lgn_ingress``
     - 109 of 109 (100.0%)
     - 38 of 38 (100.0%)
     - 0
   * - ``lgn_ingress_credit``
     - 111 of 111 (100.0%)
     - 49 of 50 (98.0%)
     - 0
   * - ``lgn_line_buffer``
     - 129 of 129 (100.0%)
     - 85 of 86 (98.8%)
     - 0
   * - ``lgn_llc``
     - 5 of 5 (100.0%)
     - 0 of 0 (100.0%)
     - 0
   * - ``lgn_maint``
     - 151 of 151 (100.0%)
     - 84 of 84 (100.0%)
     - 0
   * - ``lgn_regs``
     - 177 of 177 (100.0%)
     - 69 of 70 (98.6%)
     - 0
   * - ``lgn_regs_err``
     - 35 of 35 (100.0%)
     - 26 of 26 (100.0%)
     - 2
   * - ``lgn_repl``
     - 75 of 75 (100.0%)
     - 80 of 80 (100.0%)
     - 0
   * - ``lgn_repl_part``
     - 84 of 86 (97.7%)
     - 59 of 60 (98.3%)
     - 4
   * - ``lgn_repl_victim``
     - 46 of 46 (100.0%)
     - 10 of 10 (100.0%)
     - 0
   * - ``lgn_rr_arb``
     - 10 of 10 (100.0%)
     - 8 of 8 (100.0%)
     - 0
   * - ``lgn_rst_sync``
     - 1 of 1 (100.0%)
     - 2 of 2 (100.0%)
     - 0
   * - ``lgn_secded_dec``
     - 10 of 11 (90.9%)
     - 0 of 0 (100.0%)
     - 6
   * - ``lgn_secded_enc``
     - 4 of 5 (80.0%)
     - 0 of 0 (100.0%)
     - 6
   * - ``lgn_slice_resp``
     - 48 of 48 (100.0%)
     - 48 of 48 (100.0%)
     - 0
   * - ``lgn_tag_issue``
     - 29 of 29 (100.0%)
     - 9 of 10 (90.0%)
     - 0
   * - ``lgn_tag_outcome``
     - 127 of 127 (100.0%)
     - 40 of 40 (100.0%)
     - 0
   * - ``lgn_tag_pipe``
     - 120 of 120 (100.0%)
     - 76 of 76 (100.0%)
     - 0
   * - ``lgn_tracker``
     - 76 of 76 (100.0%)
     - 44 of 44 (100.0%)
     - 0
   * - ``lgn_tracker_age``
     - 12 of 12 (100.0%)
     - 6 of 6 (100.0%)
     - 0
   * - ``lgn_tracker_cam``
     - 40 of 40 (100.0%)
     - 13 of 16 (81.2%)
     - 0
   * - ``lgn_tracker_entry``
     - 59 of 59 (100.0%)
     - 94 of 94 (100.0%)
     - 0
   * - ``lgn_tracker_err``
     - 16 of 16 (100.0%)
     - 12 of 12 (100.0%)
     - 0
   * - ``lgn_tracker_issue``
     - 26 of 26 (100.0%)
     - 40 of 40 (100.0%)
     - 0
   * - ``lgn_tracker_slot``
     - 6 of 6 (100.0%)
     - 4 of 4 (100.0%)
     - 0
   * - total
     - 1,786 of 1,790 (99.8%)
     - 1,032 of 1,040 (99.2%)
     - 18

Every one of the 45 cover bins was hit in the CI run of this version. Two bins were
redefined after an earlier run. The retry bin asked for all 64 trackers busy on one set,
which the class reserves prevent, and now counts a RETRY while every busy tracker holds a
line of one set and at least 58 are busy, which is what one class can hold beside the
other class's reserve of 4 and maintenance's 2 (hit 432 times). The walk bins count only
a walk's outcome, because the scrubber's busy ways had counted as walks by address. The
busy way met by a walk by partition and by a quota drain is hit by
``maint_part_busy_way`` and ``drain_busy_way``.

The holes left after the exclusions are these. None has a test yet.

- ``lgn_ingress``: the RETRY for an empty free mask. The admission count refuses a request
  before every tracker is busy, so we expect this guard to be unreachable, but it is not
  proved.
- ``lgn_ingress_credit``: a reservation used and another of its class timed out in the
  same cycle.
- ``lgn_tracker_entry`` and ``lgn_tracker_cam``: a write that waits for a write-back and
  joins a line chain (``park_join``), and the CAM's choice of the waiting victim entry.
- ``lgn_line_buffer``: the validity check of a victim beat read through the row function.
- ``lgn_tag_issue``: the maintenance starvation counter at its maximum.
- ``lgn_regs``: the counter-read state machine's default arm while the APB transfer
  holds.
- ``lgn_secded_enc`` and ``lgn_secded_dec``: the loop header of the column table
  function, which runs at elaboration but shares its text with a loop that runs.

We measured the cost of the coverage build on the loaded build machine, so the wall times
only bound it.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Value
     - Measured with
   * - Top-level bench at 512 sets, line and branch points only, 3 jobs
     - 11.0 minutes, 1,051 s CPU, 2.2 GB peak per process, load 7 to 16
     - ``dv/run_tests.sh`` with ``LGN_BUILD_ONLY=1``, ``/usr/bin/time``
   * - Top-level bench at 2048 sets with covergroups, 3 jobs
     - 28.7 minutes, 1,125 s CPU, 2.2 GB peak per process, load about 20
     - the same
   * - ``rand_mix`` (seed 11) on the plain and the coverage bench, side by side
     - 49.0 s and 70.3 s CPU (1.43 times), 22 MB and 95 MB resident
     - Verilator's CPU time at ``$finish``, ``/usr/bin/time``
   * - All 117 top-level tests at 512 sets, 4 jobs
     - 38 minutes, 2,554 s CPU, load 15 to 24
     - ``dv/run_tests.sh`` with ``LGN_SKIP_BUILD=1``
   * - The 8 tests at 2048 sets, 4 jobs
     - 13.9 minutes, 812 s CPU, load about 15
     - the same
   * - All 49 unit tests with their builds, 3 jobs
     - 59 minutes, 1,653 s CPU, load about 23
     - ``dv/run_tests.sh``
   * - Merge and report of 174 databases
     - 3.9 s
     - ``lgn_cov_report.py``

``.ci/run`` took 967 s to 1,237 s on an idle machine without coverage, most of it in the
tests. With 1.43 times the simulation time it is expected to come close to the limit of
30 minutes, which has not been measured.

Formal proofs
-------------

``make formal`` runs the SymbiYosys tasks in ``formal`` side by side
(``formal/run_formal.sh``). A task passes only when SymbiYosys reports PASS, and a
counterexample, an undecided proof, an error or the limit of 2,700 s per task fails the
target. The harnesses instance one unit
with its inputs free and constrain them only by assumptions, each with its reason in the
harness. Yosys takes immediate assertions only,
so each property is one expression checked on every clock edge after a reset at the
start. A proved property holds in every reachable state by k-induction, and the base
case and induction step are both run to the depth given. A few properties are lemmas that
the induction needs, and they are marked so below.

The figures below are from one run of ``make formal`` on the 8-core build machine at a
load average falling from 39 to 12, 322 s of wall time for the whole target, all but
a minute of it in ``repl_least``. The figure of ``dist_req`` comes from a separate run.

.. list-table::
   :header-rows: 1
   :widths: 16 22 40 22

   * - Task
     - Unit and size
     - Properties
     - Result
   * - ``secded_data``, ``secded_strobe``, ``secded_tag_large``, ``secded_tag_small``,
       ``secded_tag_reduced``
     - ``lgn_secded_enc`` into ``lgn_secded_dec`` at 64, 32, 41, 43 and 50 data bits
       (8, 7, 7, 7 and 7 check bits), every size that the design uses down to 4 sets
     - Without a flip the data, poison and flags come back as sent. Every single flip of
       any code bit is corrected and flagged correctable only. Every double flip is
       flagged uncorrectable only. One flip on a poisoned word never reads as
       correctable.
     - proved for every data value and flip position (combinational, so one step covers
       every input), 10 s to 40 s each
   * - ``repl_part``
     - ``lgn_repl_part``, 16 partitions
     - Allocation never raises a partition's occupancy above its quota. The registered
       quota flags equal occupancy compared with quota in every cycle. A thrashing
       partition's PHG is 0 or 1. The interval counter stays within the active interval.
       Lemmas: thrashing only after an interval of misses alone, and a zero count at the
       first configuration load. Run as four tasks (``repl_part_0_3`` to
       ``repl_part_12_15``), each asserting the properties of four partitions, with the
       unit's count of removed lines cut and assumed equal to the harness's own count.
       ``repl_part_count`` proves that equality under the same input assumptions.
     - proved, k-induction depth 2, 19 to 100 CPU s a task (``.ci/run``)
   * - ``repl_victim``
     - ``lgn_repl_victim``, 16 ways, 2048 sets
     - On the T4 registers: at most one victim, never a way that was busy at T3, always
       eligible and available, and the victim number matches the victim bit. Available
       ways are eligible and were idle at T3. A partition at its quota may only replace
       its own valid lines.
     - proved, k-induction depth 4, 16 s
   * - ``repl_least``
     - the same
     - The victim is the available way of the least key, the lowest such way on a tie, as
       a linear scan over the unit's keys finds it. The properties of ``repl_victim``
       are checked with it. The key of each way is taken as given.
     - proved, k-induction depth 4, 322 s
   * - ``credit_owed``
     - ``lgn_ingress_credit``, 8 ports, 2 classes, 64 trackers
     - Owed credits never pass 256. A grant goes only to a port and class that is owed a
       credit. An owed credit leaves only by its grant or by a cancel, one of each at
       most.
     - proved, k-induction depth 2, 52 s
   * - ``credit_reserve``
     - the same
     - A reservation is used only when one is held. The reservations held equal the
       grants made less those used or timed out (at the counters' width).
     - proved, k-induction depth 2, 45 s
   * - ``credit_bounded``
     - the same
     - A grant holds a reservation, and each class total equals the sum of its ports'
       reservations.
     - bounded, 10 cycles from reset, 58 s
   * - ``dist_req``
     - ``lgn_dist``, 8 ports and 8 slices, the product size
     - No header is granted to a slice without refusal room for its port. The second
       beat of a request follows its header to the same slice without arbitration, and
       the round-robin pointer does not move on it. A header whose request is buffered
       waits at most 14 cycles for its grant while its slice's ready and its room stay
       high. Lemmas: the port buffers hold whole requests in order and agree with the
       framing state, a locked slice holds the header whose second beat is at the head of
       the locked port's buffer, with the pointer just past the locked port, and the wait
       count plus twice the ports ahead plus a pending second beat is at most 14.
     - proved, k-induction depth 2, 22 CPU s (19 s of wall time)

The assumptions are these. The SECDED harness flips zero, one or two distinct bits of
the code word. The partition harness gets one operation a cycle at T4, an allocation only
with a miss and a victim removal only with an allocation, a partition at its quota
allocates only over its own line (the victim choice's side, proved in ``repl_victim``),
an operation after a change of the quota flags or a boundary is replayed (as
``lgn_repl`` does), and interval lengths of 4 to 24 (the registers refuse others).
Everything else is free. The victim, credit and distributor harnesses have no
assumptions. The distributor harness (``formal/dist/lgn_dist_req_fv.sv``) leaves port
valid, address and last and every slice's ready, room and sweep done free, and holds the
response side and the claims idle. Its wait counter restarts in any cycle in which the
slice's ready or the port's room is low, so the bound of 14 counts only cycles in which
the header could be taken. The credit
block works out the use of a reservation, the cancel and the retry from the request's
credited and legal bits and its own state, so a credited request that uses a reservation
and is retried because no tracker is free is among the cases proved.
Other units of the slice are not modelled, so a proof holds for any behaviour of them
within these assumptions.

What is not proved:

- that the key of each way follows the replacement rules. ``repl_least`` proves the
  choice among the keys, and the replacement unit tests check the keys;
- that a credited request with a reservation is always admitted (the interface rule).
  The ingress retries such a request when no tracker is free, so the rule rests on a
  reserved tracker staying free. That relation between the credit counts and the tracker
  pool spans the credit block, the ingress and the trackers, and no harness states it;
- the two properties of ``credit_bounded`` beyond 10 cycles. Their induction needs the
  agreement between the reservation slots and the counts, which no harness states yet.
  A reservation times out only after 4,096 cycles, so the bounded run never sees a
  time-out;
- the properties of ``lgn_repl`` between the two: the replay on a change of the quota
  flags and the bypass of the replacement rows. A harness of the whole unit with a RAM
  that reads any row closed its induction at depth 8, but its base case took five to ten
  minutes for each step from the sixth on, and was stopped;
- that no refusal FIFO overflows. ``dist_req`` proves that a header is granted only with
  room, which is with at most one refusal counted. At most one more request of the slice
  is granted and not yet counted (in the distributor's slice register or the ingress
  header register), so with the new one the three entries suffice. No harness holds the
  distributor and the ingress together, so this argument is checked only in simulation,
  by ``a_rej_room_flag`` and ``a_rej_room``.

The victim tasks run to depth 4. Yosys samples an immediate assertion in a clocked block
one cycle late, and the first choice reaches the T4 registers two cycles after the reset
cycle, so at depth 4 the base case sees it and a fault shows as a trace. We planted five
faults in copies of ``lgn_repl_victim``, and each failed ``repl_victim`` with a base-case
trace:

- a partition at its quota allowed any valid line;
- busy ways left in the available set;
- a tie won by both ways;
- candidates taken from the way mask alone, without the quota rule;
- a wrong victim number beside a correct victim bit.

A victim whenever a way is available follows from ``repl_least``. Stated alone (an
available way implies a victim), its induction did not finish in six minutes, while
the comparison with the scan closes. ``repl_least`` is the slowest task, at 4 to 5.5 minutes
on the loaded build machine. Beside the other checks of ``.ci/run`` it ran past the
former limit of 600 s, and took 1,099 s beside the mutant run, so the limit is 2,700 s. The planted faults above were not run against it.

Two faults planted in copies of ``lgn_ingress_credit`` failed their tasks: a credited
request that uses a reservation without holding one (``credit_reserve``), and an owed
credit cancelled by any request of its pair (``credit_owed``).

Two faults planted in copies of ``lgn_dist`` failed ``dist_req`` with a failed induction,
which SymbiYosys reports as UNKNOWN: the room term removed from the grant, and the arbiter
advancing on a second beat. The cover task ``dist_req_cover`` is not part of ``make
formal``. With bitwuzla it reaches a wait of 14 at step 18 in about 60 s, so the bound is
met exactly.

The SECDED proofs use z3, whose rewriting cancels the two parity trees of the encoder
and decoder. In a one-step bounded run, bitwuzla proved the 64-bit and 32-bit sizes in
35 s and 178 s, and none of bitwuzla, yices (ten minutes each) and boolector (seven
minutes) finished the 41-bit size. The other proofs use bitwuzla, and ``credit_bounded``
uses ABC's ``bmc3``. Bitwuzla was also the cheapest engine for the replacement proofs. With two tasks of ``make formal`` at a time,
``repl_least`` took 222 s of CPU time with bitwuzla, 243 s with ``smtbmc --unroll`` and
289 s with ``smtbmc --stbv``, while yices, boolector and ABC's PDR were stopped without
a result after 490 s, 300 s and 243 s. On ``repl_part`` (40 s with bitwuzla), yices took
78 s and PDR was stopped after 78 s, and on ``repl_victim`` (2 s) PDR took 15 s.

The same properties run as concurrent assertions in the bound checkers in every
Verilator test that builds the unit: ``lgn_repl_part_chk`` (``a_alloc_below_quota``,
``a_at_quota_exact``, ``a_over_quota_exact``, ``a_thrashing_alternates``,
``a_count_in_range``), ``lgn_repl_chk`` (``a_victim_onehot``, ``a_victim_not_busy``,
``a_victim_eligible``, ``a_victim_available``), ``lgn_repl_victim_chk``
(``a_victim_idle_at_t3``, ``a_at_quota_own_lines``), ``lgn_ingress_chk`` (``a_owed_max``,
``a_fire_owed``, ``a_consume_rsv``, ``a_grant_rsv``, ``a_rsv_total``) and
``lgn_ingress_credit_chk`` (``a_owed_kept``, ``a_rsv_counted``). ``a_owed_kept`` binds to
the credit block's own cancel, as the proof does. ``a_victim_not_busy`` in
``lgn_repl_chk`` checks the busy ways at T4, where an allocation one ahead can take the
chosen way, and ``a_victim_idle_at_t3`` checks the busy ways that the choice saw.
Both assertions of ``lgn_repl_victim_chk`` ran in the 18 replacement unit tests, at 2048
and 512 sets, without a failure. ``lgn_ingress_credit_chk`` has passed the Verilator lint
of its unit and the slang elaboration of the simulation build only, because the top-level
bench was not built again with it. The SECDED decoder is combinational, so
``lgn_secded_dec_chk`` checks it with immediate assertions: every decoded word is a
code word, its poisoned form, or one flip from the code word of the corrected data.
It is bound only in the SECDED unit bench, because an encoder beside every decoder of the
top level would slow every test. The checker catches a decoder that corrects the wrong
bit (a planted fault in a copy of the decoder, run in the SECDED bench).

Slice proofs
~~~~~~~~~~~~

The slice tasks in ``formal/slice`` run one whole ``lgn_slice`` at 4 sets, 4 ways and 9
trackers, the smallest count at which every class and maintenance can still take a
tracker. The harness top ``lgn_slice_fv`` leaves every input of the slice free and
``lgn_slice_env_fv`` constrains them with the rules below. Each rule is an assumption
once the neighbours are free. While the fixed traffic of the busy start drives them, the
same rule is an assertion, so Yosys checks the script against it in every simulated
cycle. The last column names the assertion that checks the rule in the Verilator
benches, where the real distributor, registers and bench memory drive the slice.

.. list-table::
   :header-rows: 1
   :widths: 8 52 40

   * - Rule
     - Assumption
     - Asserted in simulation by
   * - E1
     - The distributor holds a request transfer valid and unchanged until the slice
       takes it.
     - ``a_req_stable`` (``lgn_ingress_chk``), ``a_slice_req_stable``
       (``lgn_dist_chk``)
   * - E2
     - No request comes before the cycle after the sweep is done.
     - ``a_ready_after_sweep`` (``lgn_dist_chk``), on the port side: no port is ready
       before every slice's sweep is done
   * - E3
     - A request is at most two transfers, back to back from one port. The rule is read
       only with valid.
     - ``a_beats_together`` (``lgn_ingress_chk``), ``a_slice_no_interleave``
       (``lgn_dist_chk``)
   * - E4
     - A valid header carries the decode of ``decode_of_header``, as ``lgn_dist``
       makes it.
     - ``a_header_decode`` (``lgn_ingress_chk``), ``a_slice_decode`` (``lgn_dist_chk``)
   * - E5
     - A port pops a response beat only from a queue that offers one.
     - ``a_pop_valid`` (``lgn_dist_chk``)
   * - E6
     - Memory holds R and B valid and unchanged until taken. IDs, responses and data
       are otherwise free, because stray beats and error responses are legal input.
     - none. The bench memory holds a beat until it is taken by construction
       (``r_presenting``, ``b_presenting``)
   * - E7
     - The interval length is 4 to 24 and no way mask is empty in its low 4 bits,
       because the registers refuse other writes.
     - ``a_interval_range``, ``a_cfg_mask_not_empty`` (``lgn_regs_chk``)
   * - E8
     - One maintenance command at a time, with a legal op and scope, held unchanged
       until the slice reports it done.
     - ``a_mt_valid_pulse`` (``lgn_regs_chk``) for the one-cycle valid and the busy
       flag behind it. The hold and the legal fields are not asserted. The register
       block refuses a command while busy or with an illegal op or scope.
   * - E9
     - One counter read at a time, of a legal kind, with its selection held until the
       answer.
     - ``a_cnt_valid_onehot`` (``lgn_regs_chk``) for one slice at a time. The hold is
       not asserted. The APB access waits for the answer, so no write can change the
       selection.
   * - E10
     - Nothing is offered and nothing is claimed during reset.
     - none. The neighbours' valid flops are reset with the slice.
   * - E11
     - A credited header is offered only after a claim of its port and class that no
       earlier credited request has used, and at most four claims of a port and class
       wait for their requests. A request uses its claim when it completes. Claims are
       otherwise free, also where no reservation is open.
     - ``a_claim_handshake`` (``lgn_dist_chk``) for the claim of every credited header,
       ``a_credited_claimed`` and ``a_claim_room`` (``lgn_slice_flow_chk``)
   * - E12
     - A new header of a port, one that was not held waiting for ready in the cycle
       before, comes only after a cycle in which the slice's refusal room flag for that
       port was high. Second transfers and held headers need no room.
     - ``a_header_room`` (``lgn_slice_flow_chk``), and on the distributor side
       ``a_header_room`` (``lgn_dist_chk``)

The ownership, occupancy and quota tasks and the response tasks also narrow the
stimulus (``LGN_FV_LINES``). These restrictions are choices of the proof, not rules of
the interface, so no simulation asserts them. Each has its reason:

- requests and commands by address use tags 0 to 7 and partitions 0 to 3, and requests
  and claims come from ports 0 and 1. Other lines, partitions and ports behave alike.
  Partition numbers of 16 or more still come, as illegal requests;
- request IDs, request data and R data are zero, and R and B IDs are below 16. IDs are
  only returned, every ID at or above 9 is stray alike, and the data array and line
  buffer RAMs are cut (``cutpoint``), so every read of them returns any value and the
  data that was written is not used anyway;
- a quota is read up to 31 lines, because a quota of 16 or more never limits
  allocation in a slice of 16 lines, and way mask bits above the 4 ways are zero;
- the interval is 2^24 misses long, beyond the bound, so boundaries come from
  ``CMD.END_INTERVAL`` only;
- in ``slice_own`` and ``slice_cover`` (``LGN_FV_SCRUB``) the scrub period is below 16.
  The scrub counter starts at zero after the sweep, so a longer period has no scrub step
  within the bound. The other narrowed tasks keep the scrubber off. Without bit flips a
  scrub step changes no tag entry or occupancy, but it takes a maintenance tracker and a
  tag pipeline slot, so ``slice_quota`` and the response tasks do not see scrub steps
  beside the traffic. From the busy start a free scrubber would add nothing, because a
  cover run of ``slice_busy_cover`` with the scrubber free reached no scrub step at T4
  within its 10 cycles;
- no counter is read. A read changes no state of the slice.

The first 12 cycles after reset hold the reset sweep and its settling. The neighbours
stay idle with the registers at their reset values for that time, the script simulates
those cycles (``sim -w``) and the bounded run starts from the state they leave, so its
depth counts cycles of traffic only. A command or register write during the sweep is
therefore not covered, and the harness asserts that the sweep has ended when the
neighbours open. Yosys builds the slice with ``SYNTHESIS`` defined, which selects the
flop RAM models, so no fault injection is compiled in.

The ownership and quota tasks and the slice cover task then start from a symbolic idle
state (``LGN_FV_START``). After the warm cycles, ``formal/slice/slice_start.ys`` frees
the rows of the tag and replacement RAMs and the occupancy counters, and
``lgn_slice_fv`` assumes in the first cycle of traffic that they hold what an idle slice
can hold. It instances
``lgn_slice_start_chk`` with its assumptions on, so the start state is stated once, by
the predicates that the checker asserts in simulation:

- S1, every tag entry is a good code word (``a_idle_tag_codes``). Formal runs flip no
  bit, and the design writes the poison pattern only after an uncorrectable read, so no
  entry is poisoned;
- S2, the valid entries of a set hold different lines (``a_idle_lines_unique``);
- S3, every way entry and every 16-bit recency chunk of a replacement row has good
  parity (``a_idle_repl_parity``);
- S4, each replacement way is valid exactly when its tag entry is, and a valid way has
  the tag entry's owner (``a_idle_repl_match``);
- S5, the recency list of a set holds each of the 16 partitions once
  (``a_idle_recency_order``);
- S6, each occupancy counter equals the valid lines that its partition owns
  (``a_idle_occ_owned``).

Under the narrowed stimulus the stored tags are also assumed below 8 and the owners
below 4 (S7), so requests can hit stored lines. These two assumptions hold for every
entry, valid or not, and have no counterpart in ``lgn_slice_start_chk``. They narrow the start
like the stimulus does and remove no state of the lines that the traffic can reach.
Every other flop keeps its value from the sweep. The
trackers, queues and pipelines are empty, the quota flags are clear and every quota holds
its reset value of 65,535, so a quota below the occupancy comes from a boundary
(``CMD.END_INTERVAL``) during traffic. The memory stays free and can answer an AR in the
next cycle. The HG fields and dirty bits are free, and so are the owners of invalid ways
below 4.

The symbolic start therefore covers every array content that the six predicates allow,
but not every idle state. An idle slice can also hold an occupancy above a quota that is no longer being
drained (a drain that ended with ``ERR_DRAIN_OVER_QUOTA``), a partition at its quota
with lines outside its way mask, a clean or drain walk paused between steps with every
tracker free, set quota flags and slack, or stash and way mask settings other than the
reset values. The learning state of ``lgn_repl_part`` is also at its reset values:
every PHG is 15, no partition is thrashing, and the interval has no hit or miss. This
loses no victim order at the first choices, because a way's key is its owner's PHG less
its HG plus 15 and the HG fields are free, so every order of the keys can occur. Other
PHG values need a boundary within the bound. None of these is in the start set. Freeing
them would need predicates that tie the flags and slack to the occupancy and quota,
asserted at idle points beside the six above, and a longer solve. They are left to the busy start, which reaches a
drain and a lowered quota, and to simulation.

From this start a lookup can meet a full set at once. The cover task reaches a hit, a
miss that evicts a clean line of a full set and one that evicts a dirty line at step 7,
a scrub step at step 8 and a drain step at step 10. An install and a failed fill were not reached in
cycles 0 to 21 of a cover run of the same harness, which we stopped after 5 minutes in
cycle 22. The memory is not what makes them late, because it can already answer an AR
in the next cycle, which is as soon as AXI allows. In the fixed traffic of the busy start
(below), with the memory answering one cycle after each AR, a read miss accepted in cycle
c has its outcome in cycle c+6, its AR in c+10 and its R beats in c+11 and c+12, and then
returns its DATA beats in c+30 and c+31, has its install outcome in c+32 and frees its
tracker in c+35. A full-line write gets its ACK 23 cycles after its header and its
install 29 cycles after it. From the symbolic start an install is therefore more than 30
cycles of traffic away, and each further cycle of ``slice_own`` took about twice as long
as the one before, so no task from the symbolic start reaches one.

Busy start
^^^^^^^^^^

The busy start (``LGN_FV_BUSY``) lengthens the warm cycles by 66 cycles of fixed traffic
from ``lgn_slice_script_fv``, which Yosys simulates together with the sweep
(``sim -n 78 -assert -w``). The script behaves as legal neighbours do: a request
transfer is held until taken and decoded as ``lgn_dist`` decodes it, a header is first
offered only after a cycle with refusal room for its port, every offered response beat is
popped, the registers send legal values, and a memory model answers
each AR with two R beats and each write burst with a B, one cycle after the AR or the
last W beat. A credited header would be claimed in the cycle before it is offered, but
the script sends none, so it makes no claim. Its traffic comes from ports 0 and 1 with
rids 0 to 5:

- a full-line write that leaves a dirty line in set 0, and two reads that leave clean
  lines in sets 1 and 2, all of partition 0. Partitions 0 and 1 may use way 0 only;
- in cycles 52 to 59, 26 to 19 cycles before the end, a read miss of partition 1 (port
  0, rid 0), a read of tag 7, which the memory fails with SLVERR, and a full-line write
  of partition 1 (port 1, rid 1);
- in cycle 74, 4 cycles before the end, an interval end that lowers the quota of
  partition 0 to 0, so its lines are drained, and sets that of partition 1 to 4, with a
  read miss of partition 1 in set 0 that evicts the dirty line, and in cycle 75 a fourth
  read, which is retried because the read class holds its three trackers, so a read
  credit of port 0 is owed.

The state that the simulation leaves is reachable, because the script meets every rule
of the environment in every simulated cycle. ``lgn_slice_env_fv`` asserts its rules while
the neighbours are closed, and ``sim -assert`` fails the task on any of them. In the
simulation the sweep is done in cycle 5 and the distributor rule (E2) sees it in cycle 6,
before the first request of the script in cycle 12. The harness also asserts that the
sweep is done from the cycle in which the neighbours open. Yosys skips an assertion whose
enable is unknown in the simulation. The enables of these rules and of the checkers'
assertions are reset, sweep, script and valid flags, which were known in every simulated
cycle of ``slice_busy``, ``resp_once`` and ``flow_credit``. The only unknown flops of the
harness and checkers were payload copies before their first transfer, read only behind
those flags.

The other assertions of each task run during the simulated cycles as well. In
``slice_busy`` and ``slice_busy_cover`` that includes the six idle-point assertions of
``lgn_slice_start_chk``, instanced with its assumptions off at 4 sets, 4 ways and 9
trackers. The fixed traffic has two idle points, in cycles 11 and 52. The first finds
the empty arrays of the sweep and the second the three lines of the first requests. The
bounded run has none, because the read miss of cycle 74 holds its tracker until about
cycle 109, far past the bound, and a cover of an idle-point check within 10 cycles of the
busy start was not reached. At proof size the start predicates are therefore checked at
one idle point with lines stored, and the wider check is simulation at 512 sets.

After the fixed traffic every neighbour is free, under the same rules and narrowing as
from the other starts. Within 7 cycles of traffic the cover task sees the miss that
evicts the dirty line, the failed fill, an allocation that brings partition 1 to its
quota, a drain step and an install, and the response and flow covers below see DATA,
ACK and a grant. These events are the fixed traffic's own. The traces of those covers of
``slice_busy_cover`` carry no free request, R or B beat or command, and only the cover of
a drain step that lowers an occupancy uses an interval end. The ACK and DATA covers of
``resp_cover`` are reached by the write of port 1 with rid 1 and the read of port 0 with
rid 0 that the script sent in cycles 52 to 59. The covers show that the assertions see
those events, not that free traffic reaches them within the bound. A hit cover, reached
in step 8, shows a free request meeting a line that the fixed traffic left. A cover run
of ``resp_cover`` with two more covers, a DATA and an ACK response to a request whose
header was taken after the neighbours opened, reached neither within its 12 cycles.

The busy start is one traffic pattern, not a set of patterns. The data array and line
buffer reads and the decoder outputs are already cut when Yosys simulates the fixed
traffic, so they are unknown in those cycles, and every flop that takes an unknown value
from them starts the bounded run free (``sim -w`` writes no initial value for it). This
adds states and removes none. A waveform of the simulation of ``slice_busy`` lists them:
the storage of FIFOs at entries never written, the read-stage registers of the four data
banks (data, error flags, error word and write data), the read registers of both RAMs,
the second fill stage of the line buffer, the bank and row flags of line buffer readers
never granted, its victim-done tracker register and the data field of the response hold
register. Each is data or sits behind a valid flag whose value is known, so no control
state starts free. The start adds the events that the symbolic start cannot reach, but
only in the neighbourhood of that one pattern, so the two starts complement each other
and neither replaces simulation.

A fault planted in a copy of ``lgn_tag_check`` (a deliberate test fault, not part of the
design), in which the last way never matches, shows the difference. ``slice_own`` from
the symbolic start fails in frame 9, while the previous ``slice_own`` from the warm start
passes its 11 cycles with the same fault. As
with the response faults below, ``abc bmc3`` found the frame and SymbiYosys stopped with
an internal error while writing the trace, so the runner shows ERROR.

The occupancy property and the response tasks run from the busy start, because the
symbolic start did not fit the processor time of ``make formal`` for them:

- from the symbolic start, ``abc bmc3`` solved the first 9 cycles of ``slice_occ`` in
  136 s and was stopped after two more minutes on cycle 9. Stated as equal changes of a
  counter and of the written row on every edge, which with the start state gives the
  same result, it solved 10 cycles in 35 s and had not finished cycle 10 when it was
  stopped seven minutes later;
- ``resp_once`` passed its 12 cycles from the symbolic start with 128 s of processor time
  against 93 s from the warm start (in two runs at different loads), but a cover run of
  the same harness, with the symbolic request alone, popped the first ACK in cycle 12
  and no DATA response up to cycle 14, so 12 cycles still show no DATA or ACK response.

Every slice task also cuts the outputs of the data array and line buffer decoders
(``formal/slice/slice_cut.ys``). The reads of both RAMs are already free, so free decoder
outputs add only combinations of data and check outcome that a read cannot give. This
takes the decoders out of the model and pays for part of the longer solving from the
symbolic start. The hit and miss counters of ``lgn_repl_part`` were cut as well in
earlier versions, but the cut matched nothing: in the RTL only the counter read mux
reads them, nothing that a property sees reads the counter value, and Yosys removes them
while preparing the model (the log shows them created by ``proc`` and no wire of either
left after ``prep``). The interval miss count is ``miss_count_q`` and the hit and miss
flags of the learning are ``hit_flag_q`` and ``miss_flag_q``, which the cut never
touched. The script now asserts that neither counter is in the prepared model
(``select -assert-none``), so a change that reads them elsewhere fails every slice task.

The cut points name the banks with a pattern (``g_bank*``). We checked in the Yosys log of
each task (``model/design.log``) that it matches: the ownership, quota, busy and response
tasks remove all four data array RAMs and all four line buffer RAMs
(``g_bank[0]`` to ``g_bank[3]``, "making all cell outputs cutpoints"), and the flow tasks
cut the eight read registers, after which the RAMs have no reader and are gone from the
prepared model. The earlier form of the pattern, ``g_bank[*]``, matched the same eight
cells, so the RAMs were cut in the earlier runs as well, and the check made no run
cheaper.

The properties read the tag RAM rows and decode each entry against its check bits, the
allocations in flight from the trackers (``way_busy``, line and way), and the occupancy
and active quota of ``lgn_repl_part``. A row decided at T4 reaches the RAM one cycle
after the occupancy update of the same outcome, so the counters are compared with the
array one cycle late.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Task
     - Properties
   * - ``slice_own``
     - Every stored tag entry is a good code word, so no entry has a flipped bit or the
       poison pattern. The valid entries of a set hold different lines. Two allocations
       in flight never hold one line or one way. A line being installed is valid in no
       other way of its set.
   * - ``slice_quota``
     - An allocation never takes an occupancy above the active quota, where an
       allocation decided in the cycle of a boundary may use the quota of either side. A
       drain step never takes it below, where a step that lands next to a boundary may
       likewise use either quota. A settled partition is within its quota, where
       settled means that no drain of it is due or running, none has ended with
       ``ERR_DRAIN_OVER_QUOTA`` since the quota last changed, and a new quota has had three
       cycles to reach the maintenance engine.
   * - ``slice_cover``
     - Covers from the symbolic start: a hit, a miss that evicts a clean line of a full
       set, a miss that evicts a dirty line, a drain step, a scrub step, an allocation
       whose line is written valid into its way while the way is busy, an occupancy
       counter that rises and one that falls while it equals the lines its partition
       owns (counted from the second cycle of traffic, because the start frees the
       counters but not the harness's copy of their last value), and an allocation that
       brings an occupancy to a nonzero quota.
   * - ``slice_busy``
     - The properties of ``slice_own`` and ``slice_quota``, each partition's occupancy
       counter equals the valid lines it owns in the tag array, and the six idle-point
       assertions of ``lgn_slice_start_chk``.
   * - ``slice_busy_cover``
     - Covers from the busy start: a hit, a miss that evicts a dirty line, a drain step,
       an install, a failed fill, an allocation whose line is written valid into
       its way while the way is busy, an occupancy counter that rises and one that falls
       while it equals the lines its partition owns, an allocation that brings an
       occupancy to a nonzero quota, and a drain step that lowers an occupancy where the
       drain property checks it.

Each cover is sampled one cycle late, so SymbiYosys reports an event of cycle n at step
n+1. ``slice_quota`` does not exercise the drain property. From the symbolic start the
first drain step is at T4 in cycle 10 and its check comes two cycles later, past the
bound, and no drain ends within it either, so the settled case after a drain is not
exercised. ``slice_busy`` exercises the drain property, and no cover shows the settled
case after a drain in any task. ``slice_occ``, which checked the occupancy for 11 cycles
after the reset sweep, was replaced by ``slice_busy``, which checks it from the busy
start beside the other properties.

These are bounded proofs, and the bound is short. From the symbolic start the bound
covers hits, evictions of clean and dirty lines, allocations at a quota and drain steps
after a boundary that lowers a quota, but no install and no failed fill. From the busy
start it covers installs, failed fills, a dirty eviction and drain steps as well, but only
around the one state that the fixed traffic leaves. Other states with installs and failed
fills in flight are checked only by the same properties in simulation (below). A PDR run of the ownership properties (``abc pdr``) from the warm
start was still in frame 3 at its limit of 880 s and was undecided. The k-induction of
the whole slice was not tried, because its state (about 11,000 latches after folding)
has no invariants stated for the trackers and the tag pipeline.

The same properties are concurrent assertions in ``lgn_slice_chk``, bound into every
``lgn_slice`` of the Verilator benches at full size, where they see installs, evictions,
drains, faults and long random runs:

- ``a_row_lines_unique``: every row written into the tag RAM holds each line at most
  once among its valid entries with good check bits;
- ``a_alloc_lines_unique``: when an allocation starts, no other allocation in flight
  holds its line;
- ``a_alloc_only_own_way``: when an allocation starts, its line is valid in no other way
  of its set;
- ``a_row_holds_no_alloc``: one cycle after a row write, the row holds no line of an
  allocation in flight in any way but the allocation's own;
- ``a_occupancy_owned``: every occupancy counter, one cycle late, equals the count of
  valid lines of its partition in a shadow of the tag array kept from the row writes;
- ``a_settled_within_quota`` and ``a_drain_above_quota``: as in ``slice_quota`` (a drain
  step that lands next to a boundary may use the quota of either side), except
  that a partition counts as settled only 16 cycles after its quota changed or its last
  drain ended, the event bound of the error records, so that the drain's
  ``ERR_DRAIN_OVER_QUOTA`` event has arrived. The formal task waits three cycles after a
  quota change and none after a drain, which is stricter and held within its bound.

The shadow is kept from the written rows because a full count of the tag array in every
cycle would slow every test. A flip injected into a stored entry is not in the shadow,
which is right for a single flip, corrected and rewritten by the next lookup. A valid way
lost to a double flip keeps its occupancy when its replacement entry failed parity as
well, as the specification allows (``ecc_drain_over_quota`` builds that case), and the
lookup reports only the tag error, so ``a_occupancy_owned`` stops in a slice from the first
uncorrectable tag entry that a lookup finds there.

The checker has passed 47 top-level tests at 512 sets: the six smoke tests,
``rand_mix``, ``rand_dirty_evict``, the quota, occupancy, way mask and stash tests
(``quota_occupancy``, ``exact_quota``, ``exact_masks``, ``waymask_dirty``,
``counters_partition``, ``stash_enable``), the drain and tag error tests
(``ecc_drain_over_quota``, ``ecc_tag_double_occupancy``, ``ecc_tag_double_busy``,
``ecc_tag_double_busy_alone``, the six ``ecc_tag_busy_*`` tests, ``ecc_repl_parity``,
``scrub_single_bit``, ``scrub_double_bit``, ``ecc_stash_rresp``), the maintenance tests
``maint_scopes``, ``maint_scope_commands``, ``maint_reset_mid_walk``,
``invalidate_under_misses`` and ``flush_under_misses``, and ``exact_access``,
``exact_miss``, ``chains``, ``hot_line``, ``writeback_hit``, ``race_same_line``,
``race_set_wait``, ``one_way_wait``, ``chains_evict``, ``axi_rresp_fill``, ``set_wait_line_burst``,
``race_busy_tag``, ``race_writeback_b`` and ``race_join_fail``. Its first version failed
``ecc_drain_over_quota`` twice, once because the occupancy and the tag array part by
design after a lost way whose replacement entry failed parity, and once because the
drain's end event came after the drain had left the maintenance engine. Both were
checker faults, fixed as described above. The fixed checker ran 12 of these tests, and the other 35
passed with the first version, whose two changed assertions were only stricter. The other top-level tests were not run with it,
because the machine was loaded to about four times its cores and a full run would not
have finished in time. ``rand_backpressure`` was started once and ended at the runner's
900 s wall-clock limit with no assertion in its log, which was the machine load and not
a verdict.

The form of ``a_drain_above_quota`` that lets a drain step next to a boundary use the
quota of either side passed ``rand_mix``, ``rand_flush``, ``exact_quota``,
``quota_occupancy`` and ``ecc_drain_over_quota`` at 512 sets, with
``lgn_slice_start_chk`` bound as well. The other tests were not run again with it.

``lgn_slice_start_chk`` asserts the predicates of the symbolic start in every
``lgn_slice`` of the Verilator benches. It reads the behavioural tag and replacement RAMs
and the occupancy counters, and scans them whenever the slice becomes idle, which is when
the sweep is done, every tracker is free, the tag pipeline is empty from T0 to the T5
result, and no replacement row write or occupancy change is pending. The arrays cannot
change while the slice stays idle, and a scan in every cycle would slow the large
benches. A flip leaves a bad word for the slice to find later, so the checks stop in a
slice from the first flip queued anywhere in the bench or the first tag or replacement
error event of the slice, until the next reset, whose sweep rewrites both arrays. Each
predicate has its own assertion:

- ``a_idle_tag_codes``: every tag entry is a good code word;
- ``a_idle_lines_unique``: the valid entries of a set hold different lines;
- ``a_idle_repl_parity``: every way entry and recency chunk has good parity;
- ``a_idle_repl_match``: replacement valid bits and owners agree with the tag entries;
- ``a_idle_recency_order``: each recency list holds every partition once;
- ``a_idle_occ_owned``: each occupancy counter equals the valid lines its partition owns.

With the checker bound, 25 top-level tests at 512 sets passed: the six smoke tests, the
eight ``maint_*`` tests, ``rand_mix``, ``rand_flush``, and nine tests with flips, failed
fills, quota changes or resets (``ecc_tag_double_occupancy``, ``ecc_repl_parity``,
``scrub_double_bit``, ``ecc_drain_over_quota``, ``ecc_tag_busy_failed_fill``,
``rand_axi_errors``, ``rand_reset``, ``quota_occupancy`` and ``exact_quota``). In the
flip tests the checks stop at the first flip. The other top-level tests and the 2048-set
build were not run with it. The final checker, which adds the count of idle points
printed at the end, ran ``rand_mix``, ``rand_flush``, ``rand_reset``,
``ecc_repl_parity`` and ``maint_rand_flush`` again, and all passed. The random tests keep
the slices busy, so the checks are few: each slice of ``rand_mix``, ``rand_flush`` and
``rand_reset`` was checked at 3 or 4 idle points, and each slice of
``maint_rand_flush`` at 7 to 9. A fault planted in a copy of ``lgn_repl`` (a deliberate
test fault), which writes an allocated way's replacement owner with the low bit of the
partition flipped, failed ``smoke_write_miss`` and ``rand_mix`` on
``a_idle_repl_match``, ahead of every other check.

The six assertions are immediate assertions in a clocked block, so that Yosys can read
them as well. ``slice_busy`` and ``slice_busy_cover`` instance the checker with its
assumptions off at 4 sets, 4 ways and 9 trackers, on the flop RAMs, with the idle
condition above and no array error. Its assertions fire at the two idle points of the
fixed traffic (by ``sim -assert``) and at none of the bounded run (see Busy start). The
response and flow tasks, which start from the same state, do not instance it, because
with it there the run of ``make formal`` took 2,074 CPU seconds, above its budget of
2,000. The top-level tests above ran with the earlier concurrent form, which checked the
same condition in the same cycle. ``rtl/lgn_sim.f`` binds the immediate form into every
top-level bench, but no top-level test was run with it for the figures of this section.

Slice flow proofs
~~~~~~~~~~~~~~~~~

The tasks of ``formal/slice/flow.sby`` follow credits and trackers through one
``lgn_slice`` at 4 sets, 4 ways and 9 trackers, in the environment of the slice proofs
(``lgn_slice_env_fv``) from the busy start, so each depth counts cycles of free traffic
after the fixed traffic. The checker ``lgn_slice_flow_fv`` is bound into the slice and
follows every tracker, so the state it keeps is known after the fixed traffic. The tasks
are bounded runs with ``smtbmc`` and yices, and each has a cover task at its own depth.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Task
     - Properties
   * - ``flow_credit``
     - A reference counts the owed credits and reservations of every port and class from
       the RETRY decisions, the grants, the claims and the credited requests. A claim
       takes an unclaimed reservation of its pair from the cycle after the grant is on
       the port, and its result waits in a queue of the pair. A credited request takes
       the oldest result and uses a reservation when that claim took one, else it
       cancels a credit when one is owed after the grant of that cycle. A grant goes
       only to an owed pair and reaches the port one cycle after the slice decides it,
       and the slice's owed and reserved counts equal the reference. A credited request
       with a reservation is never retried. A request is admitted exactly when it gets
       no RETRY or ERROR, and then takes one tracker with its port and rid. No
       allocation takes a tracker that still holds a request or a maintenance step.
   * - ``flow_credit_cover``
     - A grant is made, a credited request with a reservation is admitted, a credited
       request comes without one, and a tracker is allocated again after it was freed.
   * - ``flow_grant``
     - While a class is owed a credit and the admission rule lets it take a tracker, the
       grant is decided within two cycles of the first cycle without an allocation and
       is on the port a cycle later, and at most CLASS_RESERVE + MAINT_RESERVE (6)
       allocations from the pool go ahead of it.
   * - ``flow_grant_cover``
     - A grant comes after a due cycle without an allocation, and one comes after an
       allocation went ahead of it.

``flow_credit`` adds no assumption to the environment. Stray R and B beats, RRESP and
RUSER errors, maintenance commands, the scrub period, counter reads and any legal
configuration stay free. It cuts the read data of the data array and line buffer RAMs
(``cutpoint`` on their read registers), so every read returns free data with any ECC
outcome, and like every slice task it cuts the decoders of both
(``formal/slice/slice_cut.ys``). The properties must hold whatever the data,
and the two arrays hold most of the state bits of the slice.

Since grants, uncredited admissions and maintenance steps read one tracker view (see
the interface notes on grants before admission), a RETRY is given only when the trackers
are really taken, and a grant needs a tracker of that class actually to be released.
From the warm start no tracker is released early enough for a grant within 12 cycles
(a depth-20 run of ``flow_grant_cover`` reached step 13 after about 6.5 minutes with no
grant), and from the symbolic idle start a cover run at depth 12 reached no grant
either. The busy start ends with the read class holding its three trackers and a read
credit of port 0 owed after the RETRY of the fourth read. The first of those trackers is
freed in cycle 6 of traffic, when its failed fill has ended, and the grant follows, so
the assertions on grants are exercised with a grant made: a grant only to an owed pair,
on the port one cycle after the decision, and within the wait and overtaking limits.

A reservation is used at the earliest three cycles after its grant reaches the port. The
grant of the busy start is on the port in cycle 8 of traffic, a claim can take it in
cycle 10 and the credited request can use it in cycle 11. ``flow_credit`` and
``flow_credit_cover`` therefore run 13 cycles, in which the use is reached at step 12 and
the assertions of that cycle check it. A cover run at the earlier depth of 12 did not
reach it. The owed and reserved counts after the use would be compared at step 13, but a
run of ``flow_credit`` at depth 14 had not finished that step after 6 minutes of solving
and was stopped, undecided. The claims are free within rule E11, so the
environment allows claims that find no reservation, claims before the grant's pulse and
several claims of one port and class waiting for their requests in every cycle.

Before the one tracker view, the grant decided on the previous cycle's tracker counts
and held back one tracker for an allocation in the cycle before, and the runs below are
of that version. A stricter form, a grant within two cycles of the cycle in which the admission
rule first allows it, fails at step 10. After a grant and its use, port 0 is still owed
a WRITE credit from step 6 on, and the rule holds at steps 6, 7 and 8 (F = 6 with R = 1,
W = 2, M = 0, then F = 5 with M = 1). The slice allocates a maintenance step at step 6,
decides the grant at step 8 and puts it on the port at step 9. An earlier run showed two
uncredited WRITE admissions going ahead of a due READ grant. The grant is late, not lost,
and the interface now states when it comes.

What the slice flow tasks do not show:

- one response to every request and the response time bound, which the response
  proofs below take up;
- memory holding the latest data after a clean of every line (see Slice flush checks);
- reservation time-outs and owed-count saturation, which need 4,096 cycles and 256
  RETRYs. The reference follows both rules, but the runs never reach them;
- grants from any other start than the state that the busy start leaves;
- the owed and reserved counts after a credited request has used a claimed
  reservation, which come one cycle past the bound of ``flow_credit``;
- anything after the first 13 cycles of traffic in ``flow_credit`` and 11 in
  ``flow_grant``.

``lgn_slice_flow_chk`` carries the properties of ``flow_credit`` for every port, class
and tracker as concurrent assertions in every Verilator test that builds the slice
(``a_fire_owed``, ``a_grant_fire``, ``a_owed_count``, ``a_rsv_count``,
``a_credited_admitted``, ``a_alloc_range``, ``a_admit_one``, ``a_admit_attr``,
``a_alloc_only_complete``, ``a_alloc_not_held``), with two response-form checks at every
port (``a_single_last``, ``a_data_together``). It follows the claims on
``dist_slice_claim_i`` as the reference of ``flow_credit`` does, and asserts rule E11 on
them (``a_credited_claimed``, ``a_claim_room``). There it also sees reservation time-outs,
owed-count saturation, DATA and ACK responses and long runs. The grant timing of
``flow_grant`` is not in it. The checker that follows the claims passed nine top-level
tests at 512 sets: ``retry_credit``, ``faulty_port``, ``rand_mix``,
``credit_other_class``, ``credit_grant_timeout``, ``credit_grant_before_retry``,
``credit_balance``, ``credit_lag_walk`` and ``credit_lag_write``. A copy of the checker
that counted the credited requests for which a reservation decided at arrival would
differ from the claim result found none in any slice of these nine tests. They therefore
do not exercise the case in which the claim rule matters, such as a grant between two
credited requests of one port and class in flight. The other tests and the 2048-set
build were not run with it.

Response proofs
~~~~~~~~~~~~~~~

The tasks of ``formal/slice/resp.sby`` follow one symbolic request through one
``lgn_slice`` at 4 sets, 4 ways and 9 trackers, in the environment and with the busy
start and narrowed stimulus of the slice proofs, so after the fixed traffic requests come
from port 0 or 1 with rid 0. The checker ``lgn_slice_resp_fv`` follows every pair of
port 0 or 1 and rid 0 to 7, which holds every request of the fixed traffic and of the
narrowed stimulus. For each pair it keeps whether a request is open (its header taken
and its beat with ``last`` not yet popped) and how many beats it has popped. It draws the
symbolic pair from free values in the first cycle of free traffic and holds it, and
assumes that a header with that pair is offered only when no request of the pair is
open (R1). The assumption is on the offer, not on its acceptance, so the slice's ready
does not decide which traces are kept.
Every response beat on that port with that rid therefore answers the open request. The
other pairs stay free, so several requests are in flight beside it.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Task
     - Properties
   * - ``resp_once``
     - No beat of the pair is offered while no request of the pair is open, so none
       before its header is taken and none after its beat with ``last`` has been popped.
       A response has at most two beats, and a beat without ``last`` is DATA. A refusal
       of the pair is offered only while its request is open with no beat taken, is
       RETRY or ERROR, and has no data beat of the pair offered beside it, and its pop
       closes the request. The environment pops a port's two lanes as the distributor
       does.
   * - ``resp_cover``
     - The request gets ERROR and RETRY through the refusal lane, ACK, and DATA in two
       beats.

The symbolic pair is drawn when the neighbours open rather than in the reset cycle,
because Yosys simulates the fixed traffic with an unknown value for it, and every pair is
followed for the same reason: a state that depends on the unknown pair would become a
free value at the start of the bounded run and give false results. An earlier form that
kept only the state of the symbolic pair reached all four covers at step 0 in that way.

What the response proofs do not show:

- DATA and ACK responses from any other start than the state that the busy start
  leaves. From the warm start a request to the empty cache needs a fill or an install,
  and a cover run to 20 steps reached neither in 11 steps. From the symbolic start, with
  the symbolic request alone, a cover run popped the first ACK (a write hit) in cycle 12
  and no DATA response in cycles 0 to 14;
- a response at all. A bounded run cannot show that something comes, only that nothing
  wrong comes before its depth;
- the response time bound. At 9 trackers, with memory answering within M cycles and
  every port ready, the bound of the interface is 9 * (2 * M + 128) cycles, 1,260 at
  M = 6, far beyond any depth that finishes, so no task states it and the environment
  has no memory latency assumption;
- requests of one port with different rids, which the narrowed stimulus rules out. The
  same checker without the narrowing needed 341 s for its sixth frame and was stopped;
- a DATA or ACK response to a request sent after the fixed traffic. Within 12 cycles
  only the requests of the fixed traffic get them, and ERROR and RETRY are the only
  responses that free requests were shown to get;
- a second request of the symbolic pair while one is open (R1), which the interface
  allows. The check cannot tell the beats of two open requests of one pair apart, so the
  harness forbids it. With the narrowed rid of 0 this leaves the symbolic port one
  request in flight at a time after the fixed traffic whenever the pair has rid 0.
  ``lgn_slice_answer_chk`` counts the open requests of every pair in simulation and has
  no such limit;
- anything after the first 10 cycles of traffic.

The k-induction of ``resp_once`` fails at its first step (``smtbmc`` with yices, depth 3,
288 s): it starts from an unreachable state in which a beat with the symbolic pair is
offered at the port before the header is taken. Induction needs lemmas that no stage of the
slice holds the pair before its header (ingress, tag pipeline, trackers, data array and
line buffer responses, response queues and their hold registers) and that exactly one
stage holds it from the header to its last beat. They are not written.

``lgn_slice_answer_chk`` carries the count of responses and the time bound into every
Verilator test that builds the slice. It keeps, for every port and rid, the number of
requests whose header the slice has taken and whose response has not yet been popped in
full, and asserts:

- ``a_no_phantom``: every offered beat has a request of its port and rid open;
- ``a_open_no_overflow``: no count wraps;
- ``a_within_bound``: a response ends within N * (2 * L + 128) cycles of the time from
  which the requests of its port and rid have been open without a response, counted
  without the cycles in which any queue of the slice held an offered beat that was not
  popped (the S term).

L is the longest memory time seen so far in the slice, from an AR or AW becoming valid
to its second R beat or its B, including the transactions still open. A request that
never gets its response shows in the test's cycle watchdog and the model's compare, not
in the checker. A duplicated response shows as a phantom beat once the count of its
pair is used up.

With the checker bound, every top-level test at 512 sets in ``dv/tests/list.txt`` ran
except six random ones (``rand_axi_in_order``, ``rand_axi_interleave``,
``rand_axi_reorder``, ``rand_hot_lines``, ``rand_poison`` and ``rand_poison_flips``).
Of the 130 that ran, 129 passed and ``data_ce_ue_beside`` failed as its known entry in
the list does, on its read timing and with no assertion. ``rand_malformed``,
``rand_axi_errors`` and ``rand_axi_stray`` first ended at the runner's 600 s wall-clock
limit at a load average near 35 and passed when run again with a limit of 1,800 s.
``rand_mix`` used no more processor time with the checker than the bench of the main
branch without it. The six random tests above, the 2048-set build and the unit benches
were not run with it, and no unit bench built ``lgn_slice`` at the time.

Two faults planted in copies of ``lgn_slice_resp`` (deliberate test faults, not part of
the design) failed ``resp_once`` at depth 8 from the warm start of the earlier version of
the harness, and were not run against this one: an ingress response never released, so it
is written into the queue again every cycle (a second response at step 4), and an
ingress response written with the low rid bit flipped (a beat with no request of its
pair at step 3). In both runs ``abc bmc3`` found the failing frame and SymbiYosys then
stopped with an internal error while writing the trace, so such a failure shows as
ERROR and not FAIL in the runner's table. It still fails the target.

Slice task results
~~~~~~~~~~~~~~~~~~

The table gives every slice task of this version apart from the flush tasks (see Slice
flush checks) with its start, its assumptions, its depth in cycles of traffic, its covers
and the result of one bounded or cover run, made before rule E12 was added. The rules E1
to E12,
the start predicates S1 to S7 and the response rule R1 are given above, each with the
assertion that checks it in simulation or the reason that none does. Narrowed means the
restrictions of ``LGN_FV_LINES``, which no simulation asserts because they are choices
of the proof. A cover reported at step n is an event of traffic cycle n-1. Each task was
run with ``sby -f -d BUILD formal/slice/FILE.sby TASK`` from the repository root under
``/usr/bin/time``, two tasks at a time, on the 8-core machine beside other work at a load
average of about 10 to 17. The time is processor time (user and system). About 80 s of
each is the build of the model and the simulation of the warm cycles.

.. list-table::
   :header-rows: 1
   :widths: 13 10 25 7 28 17

   * - Task
     - Start
     - Assumptions
     - Depth
     - Covers
     - Result
   * - ``slice_own``
     - symbolic idle
     - E1 to E12, narrowed with the scrubber free, S1 to S7
     - 11
     - in ``slice_cover``
     - passed, 209 s with ``abc bmc3``
   * - ``slice_quota``
     - symbolic idle
     - E1 to E12, narrowed with the scrubber off, S1 to S7
     - 11
     - in ``slice_cover``
     - passed, 183 s with ``abc bmc3``
   * - ``slice_cover``
     - symbolic idle
     - as ``slice_own``
     - 11
     - a hit, a miss that evicts a clean line of a full set and one that evicts a dirty
       line at step 7, a scrub step at step 8, an allocation written valid into its busy
       way, a rising and a falling counter that equal the lines owned and an allocation
       to a nonzero quota at step 9, a drain step at step 10
     - every cover reached, 181 s
   * - ``slice_busy``
     - busy
     - E1 to E12, also asserted on the fixed traffic, narrowed with the scrubber off
     - 10
     - in ``slice_busy_cover``
     - passed, 175 s
   * - ``slice_busy_cover``
     - busy
     - as ``slice_busy``
     - 10
     - an allocation written valid into its busy way at step 0, a miss that evicts a
       dirty line at step 3, a failed fill at step 4, a rising and a falling counter that
       equal the lines owned and an allocation to a nonzero quota at step 5, a drain step
       at step 6, an install at step 7, all events of the fixed traffic (see Busy
       start), and a hit and a drain step that lowers an occupancy at step 8
     - every cover reached, 171 s
   * - ``flow_credit``
     - busy
     - E1 to E12, also asserted on the fixed traffic, not narrowed
     - 13
     - in ``flow_credit_cover``
     - passed, 180 s
   * - ``flow_credit_cover``
     - busy
     - as ``flow_credit``
     - 13
     - a credited request without a reservation at step 2, a tracker allocated again
       after it was freed at step 7, a grant at step 9 and an admission with a
       reservation at step 12
     - every cover reached, 188 s
   * - ``flow_grant``
     - busy
     - as ``flow_credit``
     - 11
     - in ``flow_grant_cover``
     - passed, 127 s
   * - ``flow_grant_cover``
     - busy
     - as ``flow_credit``
     - 12
     - a grant after a due cycle without an allocation and one after an allocation went
       ahead of it, both at step 9
     - both covers reached, 103 s
   * - ``resp_once``
     - busy
     - E1 to E12, also asserted on the fixed traffic, narrowed with the scrubber off, R1
     - 10
     - in ``resp_cover``
     - passed, 162 s with ``abc bmc3``
   * - ``resp_cover``
     - busy
     - as ``resp_once``
     - 12
     - ERROR and RETRY at step 3, ACK at step 5, DATA in two beats at step 8, the ACK
       and DATA for requests of the fixed traffic
     - every cover reached, 133 s

The eleven tasks took 1,811 s of processor time together. On the same version of the
slice, before the harness drove the claims, ``flow_credit`` failed its owed and reserved
count checks at step 10 after 137 s and ``flow_grant`` passed in 151 s. With the claims
driven and the reference following them, ``flow_credit`` passed its former 11 cycles in
126 s, against 180 s for the 13 cycles of the table. The other tasks were not run before
the change. ``make formal`` was not run on this version, so its total is not given here
(see Processor time of the slice tasks for the last run). ``slice_own``, ``slice_quota`` and
``resp_once`` were run with ``abc bmc3`` for this table and now run on ``smtbmc`` with
yices, which was cheaper for all three (see CI schedule and processor time).

With rule E12 in the environment and the room flag in the slice, every task of the table
and both flush tasks passed again at the same depths, and every cover task reached all
its covers. The steps of the covers were not compared with the table. The processor
times recorded in that run are these:

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Task
     - Depth
     - Result
   * - ``flush_data``
     - 26
     - passed, 222 CPU s
   * - ``slice_own``
     - 11
     - passed, 98 CPU s
   * - ``slice_quota``
     - 11
     - passed, 61 CPU s
   * - ``slice_busy``
     - 10
     - passed, 403 CPU s with yices, 126 to 142 CPU s with bitwuzla
   * - ``flow_credit``
     - 13
     - passed, 145 CPU s

``slice_busy`` now runs on ``smtbmc`` with bitwuzla. With yices it spent nearly all of
its time on the assertions of step 6, on the ingress of this version whether or not E12
is assumed (the RTL before the refusal room flags solved in 54 CPU s of yices).
Boolector took 125 s and ``abc bmc3`` 184 s for the same model. With ``--stbv``, yices
reports a failure at step 1 on ``owned_match`` in ``lgn_slice_own_fv.sv`` whose witness
passes on the plain model, so the busy start's memory contents seem to be lost in that
encoding. ``flush_cover`` and ``maint_walk_cover`` run with ``--stbv``, and whether
their covers are reached on the intended start state has not been checked.

The other eight tasks (``flush_cover`` at 28 cycles, ``slice_cover``,
``slice_busy_cover``, ``flow_credit_cover``, ``flow_grant``, ``flow_grant_cover``,
``resp_once`` and ``resp_cover``) passed with no time recorded.

Slice flush checks
~~~~~~~~~~~~~~~~~~

The interface promises that after a clean of every line with no traffic in flight, memory
equals the data written by the requests. A bounded run of one slice does not reach the end
of such a clean. In the traces of the line tasks below the engine held one walk step at a
time, and no second tracker was granted to it while the first was busy. A step staged
in the first cycle is answered in cycle 7, and a dirty line's W beats follow in cycles 18
and 19, so the 8 steps of the smallest slice (4 sets, 2 ways) need far more than any
bound that finishes. We therefore split the claim at the boundary between the maintenance
engine and the rest of the slice, and prove each side on its own.

- The walk (``formal/maint/maint.sby``). ``lgn_maint_walk_fv`` instances ``lgn_maint``
  alone and follows one symbolic set and way. It proves that the walk of a clean of every
  line steps through every way once, in the order of the specification, that the
  followed way is acted on exactly once, and that the command reports done only after
  the write-back of that way has ended.
- The line (``formal/slice/flush.sby``). ``lgn_slice_flush_fv`` instances a whole
  ``lgn_slice`` in the middle of such a walk and follows one symbolic byte of one dirty
  line from the data array to the memory model. It proves, to a bound, that the clean step
  of that way writes exactly that byte to memory before its tracker reports the write
  ended, and that nothing else writes the line.

The two sides meet at two signals of ``lgn_maint``: the answer of a step
(``tp_out_i``, as the trackers forward it) and the write-pending flag of each tracker
(``trk_mt_wr_pending_i``). The walk takes the environment's side of both as free inputs
and counts a write-back as ended in the first cycle after an MT_WB answer in which its
tracker reports no memory write. The line task checks the other side on the slice: the
step of the followed way answers MT_WB, and when its tracker's flag falls, memory holds
the byte.

Walk
^^^^

``lgn_maint_walk_fv`` leaves every input of ``lgn_maint`` free within these rules:

- the registers send only a clean of every line, one at a time, while none is open;
- the tag pipeline takes a step when it is ready and answers every step once, after one
  cycle or more, in any order, with MT_DONE, MT_WB or MT_BUSY, the step's own tracker, set
  and way, and any link below the tracker count. Any order covers replays in the pipeline;
- the ingress grants any tracker below the tracker count, and each tracker's write-pending
  and allocation-busy flags are free in every cycle;
- no partition is over its quota, so no drain runs, and the scrubber is off. A drain
  leaves the engine idle with no step in flight and no revisit queued, as a finished clean
  does, and a command written during a drain is held until it ends.

The set and way followed are drawn in the reset cycle. The properties are:

- the cursor steps through the sets from 0 upward and the ways of each set from 0
  upward, one clean step each (``TP_OP_MT_CLEAN``, not by address, partition or drain),
  and counts exactly SETS x WAYS steps before done;
- a revisit goes back to a way that the cursor has passed;
- the followed way gets exactly one answer other than MT_BUSY per command;
- done comes only with no step in flight, after that answer, and after the write-back
  that an MT_WB answer started has ended.

The k-induction needs 35 lemma assertions, which the harness states after the properties: the
engine's phase, command and job agree with the open command, the step count equals the
staged step and the steps in the pipeline, the revisit queue has room, the cursor equals
the steps taken plus the staged one, every step in flight and every revisit lies before the
cursor, and the followed step has exactly one copy in flight from the moment the cursor
passes it until it is acted on. The cover task shows that a whole walk ends: a clean done
after a write-back of the followed way, after a write-back that ended while the engine
waited for its B, and after a revisit of the followed way.

We planted four faults in copies of ``lgn_maint`` (deliberate test faults, not part of the
design): a cursor that skips set 2, a walk that ends with a revisit still queued, a done
that does not wait for the B responses, and a busy way 0 that is never revisited. Each
fails the induction of ``maint_walk``, which SymbiYosys reports as UNKNOWN and ``make
formal`` counts as a failure. Run as bounded checks to 36 steps with an earlier form of
the harness, the skipped set failed at step 19 and the early end at step 32, both on a
lemma. The other two bounded runs were stopped, so for them only the failed induction was
seen.

Line
^^^^

``lgn_slice_flush_fv`` runs one ``lgn_slice`` at 4 sets, 2 ways and 9 trackers, the
smallest slice, with the same warm start as the other slice tasks (12 simulated cycles of
reset sweep). ``formal/slice/flush_start.ys`` then frees the tag and replacement RAM rows,
the occupancy counters and the walk state of the maintenance engine (phase, job, cursor),
and the harness assumes in the first cycle:

- the six predicates of ``lgn_slice_start_chk``, as in the symbolic start of the other
  slice tasks;
- the followed way, drawn in the reset cycle with the offset of the followed byte, holds
  a valid dirty line;
- the engine walks a clean of every line with its cursor at or before the followed way and
  no step in flight. Every other flop keeps its value from the sweep, so the trackers,
  queues and pipelines are empty.

The stimulus is narrower than that of the other slice tasks, each restriction with its
reason:

- no request, claim, register write, counter read or scrub. The interface promises the
  result only for a clean with no traffic in flight;
- stored tags use their two low bits and every owner is partition 0, and every recency
  list holds the partitions in order. Other lines and partitions are cleaned alike, a
  clean step chooses no victim, and the narrowing keeps the SECDED trees of the tag
  lookups small;
- the data array RAMs and their decoders are cut. A read of the followed line returns the
  followed byte in its lane and no poisoned or uncorrectable word, and every read is zero
  outside that lane, which keeps the SECDED trees of the line buffer small. A byte moved to
  another lane still shows as a zero. The harness asserts that no fill or write hit enters
  the data array, which is what makes the read assumption hold;
- the line buffer RAMs start at zero, so a write-back that read a row before its victim
  beats arrived would send a zero;
- the memory takes one AW at a time and its two W beats after it, which AXI4 allows, and
  answers each burst with a B after any delay. No read is expected, and the harness
  asserts that no AR comes.

The properties are:

- every AW is of a line that was valid and dirty in the first cycle;
- every W beat of the followed line carries the followed byte in its lane, with its strobe
  set and no poison, and the line gets one AW at most;
- the step of the followed way is answered once, with MT_WB. Two cycles after the answer
  the way holds the same line, valid and clean;
- when the tracker of that answer reports no memory write, memory holds the byte, and a
  clean done comes only after that.

The cover task narrows further, so that the walk ends within the bound and the solver has
little to search. It follows the last way of the walk from its own step, every other way
is invalid, the offset (byte 2 of word 1 in beat 1), the byte (5Ah) and the first memory
value (A5h) are fixed, no data array read is flagged correctable, AW and W are taken at
once and each B is sent as soon as it is owed. Its covers are the MT_WB answer of the
followed way, a W beat of the byte, the end of its write with the byte in memory, and the
clean done. Its environment lies within that of ``flush_data``, and its last covers come at
step 24, so the 26 cycles of ``flush_data`` include a write-back that ends and a clean
that reports done, and its last two properties are not vacuous.

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - Task
     - Start, size and depth
     - Result
   * - ``maint_walk``
     - ``lgn_maint`` at 4 sets, 2 ways, 9 trackers, from reset, k-induction depth 4
       (``smtbmc`` with bitwuzla)
     - proved, 5 s
   * - ``maint_walk_full``
     - the same at 2048 sets, 16 ways and 64 trackers, the product size
     - proved, 24 s
   * - ``maint_walk_cover``
     - 4 sets, 2 ways, 9 trackers, covers to 36 steps (``smtbmc --stbv`` with yices)
     - every cover reached (both write-back covers at step 33, the revisit at step 35),
       68 s with ``smtbmc`` and yices
   * - ``flush_data``
     - ``lgn_slice`` at 4 sets, 2 ways, 9 trackers, from the symbolic mid-walk start,
       bounded to 26 cycles (``abc bmc3``)
     - passed, 412 s. Earlier runs to 24 cycles took 446 s, and 310 s without the check
       that every AW is of a dirty line
   * - ``flush_cover``
     - the same with the cover narrowing, covers to 28 cycles (``smtbmc --stbv`` with
       yices)
     - every cover reached (the answer at step 7, the W beat of the byte at step 19, the
       end of the write and the clean done at step 24), 816 s with ``smtbmc`` and yices

The times are processor time (user and system) of each task run alone with
``/usr/bin/time`` on the 8-core build machine beside other jobs, at a load average of about
3 to 9, and not from a run of ``make formal``. Together they took 1,325 s, far above the
budget of 300 s for these tasks, and the two line tasks take 1,228 s of it. The build of
the model and the simulation of the warm cycles take 80 s to 130 s of each line task. The rest
of ``flush_cover`` goes to the steps that find the W beat (step 19) and the end of the write
(steps 23 and 24), and the rest of ``flush_data`` to cycles 18 to 25, where the byte passes
the line buffer. We did not find a cheaper form. The covers took about the same time from
a start with free tags, offset and byte. Bitwuzla had not finished step 8 of the cover task
after ten minutes, and ``btor btormc`` had not finished bound 7 after two. Starting the line
buffer rows at zero cut the solving of ``flush_data`` from about 270 s to 190 s. For the
walk, the induction took 160 s with yices and 9 s with bitwuzla, and the cover task 80 s
with yices and 278 s with bitwuzla, so each task uses the faster solver. The walk proof
at 4 sets and 4 ways, the size of the other slice tasks, took 5 s with bitwuzla and 187 s
with yices, and is not a task of its own, because ``maint_walk_full`` covers a larger
size. ``flush_cover`` and ``maint_walk_cover`` now run on ``smtbmc --stbv``, with which
yices solves the steps 19 to 24 of ``flush_cover`` in seconds, and the two tasks take
half to 60% and a sixth of the time they took on plain ``smtbmc`` (see CI schedule and
processor time).

Memory after a clean of every line
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Take a clean of every line accepted with no traffic in flight, and a line that is valid
and dirty in some way of its set at that moment. By the walk proof the command reports done
only after that way has been acted on once and the write-back of an MT_WB answer has
ended. By the line task the answer is MT_WB, the write carries the line's data byte for
byte (the offset is symbolic), memory holds it when the tracker's flag falls, and the way
is then clean. The start predicates let no other way of the set hold the line, the line
gets one AW, and no request runs, so no later step writes the line again and memory keeps
the data at done. A line that is valid and clean, or not in the cache, gets no AW (the
line task asserts that every AW is of a line dirty at the start), so its memory copy is the
one it had when the command was accepted.

The argument has these limits, which we have not closed:

- the line task is bounded. It covers a followed step that is staged within a few cycles
  of the start, from a start with no step in flight. A step staged while other steps or
  write-backs are in flight is covered by the walk proof for the engine, but not by the
  line task for the data path. Within the bound, the properties about later steps (one AW
  for the line, no AW of a clean line) see only the steps that fit in 26 cycles;
- that a clean line or a line not in the cache already matches memory is an invariant of
  fills and evictions, which no proof states. The memory compare of the simulation tests
  checks it;
- the walk is proved with drains and the scrubber off. The harness ties the command to a
  clean of every line, so invalidates and commands by address or partition are not
  covered;
- the line task narrows tags, owners, recency, data lanes and the line buffer's stale
  contents as listed above, and cuts the data array.

The property is also checked in simulation at 512 sets against the reference model.
``rand_flush``, ``maint_rand_flush`` and every test that sets ``flush_at_end`` or
``full_flush_at_end`` clean every line after their traffic and, as soon as the clean
reports done, compare every byte of every line that the model holds with the memory model.

Processor time of the slice tasks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The last ``.ci/run`` of this version ran ``make formal`` with three jobs on the 8-core
build machine beside the tests and the mutant run. Every one of the 27 tasks passed, in
1,886 s of wall time and 4,897 CPU seconds (4,793 user, 103 system), which is far above
the budget of 2,000 CPU seconds for the run. The longest tasks were ``repl_part``
(1,725 s of wall time), ``flush_data`` (767 s), ``flush_cover`` (570 s), ``repl_least``
(331 s) and ``slice_own`` (314 s), and the eleven slice tasks of the task table took 1,876
CPU seconds together. These figures are from before the cover tasks dropped their VCD
traces and ``credit_bounded`` moved to ``abc bmc3``.

Deeper slice proofs
~~~~~~~~~~~~~~~~~~~

The slice tasks of ``make formal`` stop after 10 to 13 cycles of traffic, which is too
short for a request sent after the busy start to get its DATA or ACK. ``make
formal-deep`` runs deeper tasks from ``formal/deep`` outside CI. It calls
``formal/run_formal.sh`` with ``LGN_FORMAL_LIST=deep``, two tasks at a time
(``FORMAL_DEEP_JOBS``), and ``FORMAL_DEEP_TASKS`` selects tasks by name. Each task is
stopped after 2,700 s of wall time, which holds its processor time within the limit of 45
minutes because one solver process runs a task, and every process is limited to 3 GiB of
virtual memory (``ulimit -v``). A task passes only as in ``make formal``, so a time-out, an
error or an unreached cover fails the target.

The tasks instance the harness of ``formal/slice`` (``lgn_slice_fv``,
``lgn_slice_env_fv``, ``lgn_slice_script_fv`` and the checkers) and add
``lgn_slice_deep_fv``, which holds the covers and the clean-read assumption below. The
harness top takes four options for them, each off by default, so the CI tasks build the
same model as before:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Option
     - Effect once the neighbours open
   * - ``LGN_FV_FIXED_MEM``
     - The memory model of the script keeps answering: AR, AW and W always ready, two R
       beats one cycle after each AR and a B one cycle after the last W beat, in order,
       with SLVERR for reads of tag 7. It holds 8 reads and 8 writes in flight. The
       script's clock runs on past the warm cycles to time the answers.
   * - ``LGN_FV_FIXED_REGS``
     - The registers keep the script's configuration and send no interval end, command,
       scrub step or counter read.
   * - ``LGN_FV_FEW_REQUESTS``
     - At most ``FREE_HEADERS`` request headers are taken (1 in these tasks). Their
       content and timing, the claims and the pops stay free within E1 to E12.
   * - ``LGN_FV_DEEP_CLEAN`` (in ``lgn_slice_deep_fv``)
     - No decoder of the data array or line buffer flags a correctable or uncorrectable
       error. Formal flips no bit and every stored word passes its encoder, so only the
       cut reads could give one.

These are narrowings of the proof, not rules of the interface. Without them each further
cycle cost about twice the one before, and depth 22 was out of reach. We measured this on
``deep_resp_once`` from the early busy start with ``abc bmc3``:

- with the narrowed stimulus of the slice tasks alone, frames 10, 11 and 12 ended after
  14 s, 39 s and 83 s;
- with fixed memory and registers, frame 11 ended after 25 s;
- adding at most two free headers, frames 14, 15 and 16 ended after 77 s, 153 s and
  271 s;
- with one free header and clean reads, all 22 frames ended after 309 s.

The stopped runs are not part of the table.

The response tasks start from an early busy start, the first 44 cycles of the fixed
traffic (``BUSY_STEPS=44``, ``sim -n 56``). It leaves three lines of partition 0 (a
dirty one in set 0 and clean ones in sets 1 and 2) and the read miss of partition 1 (port
0, rid 0) in flight, taken in the last cycle of the script with its AR still to come. The
flow tasks start from the busy start of ``make formal`` (66 cycles), where a grant and a
reservation's use fall within the bound. The quota tasks start from the symbolic idle
start of ``slice_quota``, with no option above and the stimulus of ``slice_quota``.

``lgn_slice_deep_fv`` marks the symbolic pair of ``lgn_slice_resp_fv`` fresh once a header
of the pair is taken with the neighbours free. By rule R1 every later response of the
pair then answers a request sent after the start, and the covers ask for DATA in two beats
and for an ACK to such a request. The drain cover asks for a drain step that lowers an
occupancy, seen where ``slice_quota`` checks the drain property.

.. list-table::
   :header-rows: 1
   :widths: 14 10 24 7 25 20

   * - Task
     - Start
     - Assumptions
     - Depth
     - Covers
     - Result
   * - ``deep_resp_once``
     - early busy
     - as ``resp_once``, with fixed memory and registers, one free header and clean
       reads
     - 22
     - in ``deep_resp_cover``
     - passed with ``abc bmc3``, 365 CPU s
   * - ``deep_resp_cover``
     - early busy
     - as ``deep_resp_once``
     - 22
     - DATA in two beats to a fresh request at step 13, ACK to a fresh request at
       step 18
     - both covers reached, 899 CPU s
   * - ``deep_flow_once``
     - busy
     - E1 to E12, also asserted on the fixed traffic, narrowed, fixed memory and
       registers, one free header, clean reads
     - 22
     - in ``deep_flow_cover``
     - passed with ``abc bmc3``, 221 CPU s
   * - ``deep_flow_cover``
     - busy
     - as ``deep_flow_once``, with R1
     - 22
     - a credited request without a reservation at step 2, a tracker allocated again
       at step 7, a grant, one after a due cycle without an allocation and one after an
       allocation went ahead of it at step 9, an admission with a reservation at
       step 12, and an ACK to a fresh request at step 19
     - every cover reached, 1,223 CPU s
   * - ``deep_slice_quota``
     - symbolic idle
     - as ``slice_quota``
     - 14
     - in ``deep_slice_quota_cover``
     - passed with ``abc bmc3``, 778 CPU s
   * - ``deep_slice_quota_cover``
     - symbolic idle
     - as ``slice_quota``
     - 14
     - an allocation to a nonzero quota at step 9, and a drain step that lowers an
       occupancy at step 12
     - both covers reached, 152 CPU s

``deep_resp_once`` and ``deep_resp_cover`` were run with ``sby -f -d BUILD
formal/deep/resp.sby TASK`` under ``/usr/bin/time``, side by side, before the file took
its present name, and not yet by ``make formal-deep``. Their peak resident memory was
1.06 GB and 1.15 GB. The four other tasks were
measured by one run of ``make formal-deep FORMAL_DEEP_TASKS='flow|quota'`` (the
runner's processor time, user and system), two at a time beside other work on the 8-core
machine, in 1,277 s of wall time for the longest. Their peak memory was not recorded.
Within the 14 cycles of ``deep_slice_quota`` the drain property of ``slice_quota`` is
now exercised on a drain step that evicts a line. The cover steps and times of the table
come from runs before rule E12. With E12 all six tasks passed again at the depths of the
table, and every cover task reached all its covers.

``deep_resp_once`` checks the properties of ``resp_once`` for 22 cycles, and the covers
show that a request sent after the start gets its DATA and its ACK within them, so the
assertions see those responses. The flow tasks carry the flow properties to the same
depth. What the deeper tasks do not show:

- memory that answers late, out of order, with stray beats or with errors other than
  the SLVERR of tag 7, which the tasks of ``make formal`` keep free;
- a configuration change, interval end, maintenance command or scrub step during the
  free cycles;
- more than one request sent after the start, so no second fresh request meets the
  first, and no RETRY of a fresh request in the response tasks, because one header
  cannot fill a class;
- errors in data array or line buffer reads;
- DATA to a fresh request from the busy start of ``make formal``. Reads there are
  retried until the owed credits are granted, and in a simulation of that start a
  credited read could use its reservation only from cycle 11, so its DATA lies beyond
  22 cycles;
- anything after 22 cycles, or after 14 in the quota tasks. No ``slice_busy`` task from
  another start was built.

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
- The flood tests cannot see T4 or the fill slot. That a lookup of one parity holds T4
  in nearly every cycle is inferred from the flood's answer rate, which is printed.
- ``quota_edge_replay`` keeps partition 1 at the edge of its quota, but the number of
  replays of one request is not visible at the ports, and the test does not aim many
  replays at one request. The replay count of each slice comes from the tag pipeline
  checker.
- ``quota_drain_victims`` draws the send cycles of its misses at random, because the
  cycle of a drain step is not visible. Which misses meet a drain step depends on the
  seed.
- ``part_quota_in_flight``, ``part_mask_in_flight`` and ``part_drain_order`` judge
  occupancy from APB samples, about 160 to 240 cycles apart per slice, so a rise and
  fall between two samples is not seen, and ``part_drain_order`` sees the drains of
  partitions 2 and 3 in progress in only five to eight samples a run. The number of
  quota replays of one request is not visible at the ports, and ``part_quota_in_flight``
  bounds it only through the counters, which must count every request once, and through
  the response bound.
- The ``part_*`` tests end without a clean of every line, because at 512 sets its walk
  takes about 16,400 cycles, which is more than the rest of each test. They read every
  line back or compare memory line by line instead, so a write-back of a dirty line
  that is still cached at the end is not exercised by them.
