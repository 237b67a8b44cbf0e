Design review
=============

The plan was reviewed twice before design work by reviewers who had no part in it and
saw only the requirements and the plan. Each finding below was shown with a failing
case. DR-1 to DR-20 come from the first review and SR-1 to SR-6 from the second. Every
one is fixed in the architecture and the interface specification unless the fix
column says otherwise. The last column names the test or run written for the case.
Its result comes from that run and is not recorded here.

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 31 18

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - DR-1
     - Two lookups of one line issue a cycle apart. The younger compares the CAM before
       the older's outcome exists, so both miss (the line lands in two ways), or the
       younger reads a dirty victim's old row and fetches the line before the victim's
       write-back, losing the dirty bytes.
     - data corruption
     - CAM entries are made at the T4 outcome. T4 results are forwarded to younger
       operations in T1 to T3, or a stale younger operation is replayed in order.
       Memory order also covers write-backs that are chosen but not yet issued.
     - same_cycle_miss, tp_write_reads (TP-2 of the tag pipeline model)
   * - DR-2
     - With CAM entries made at acceptance, a read and a later write to one line sit in
       different class queues. The write issues first and parks behind the read, then
       the read parks behind the write, and neither wakes.
     - hang
     - CAM entries at T4 only. Order is defined per port and class and is free between
       classes and ports.
     - chains, read_write_one_port, tp_read_twice (TP-1), tp_victim_writes (TP-3)
   * - DR-3
     - Eight ports read one resident line. Every hit enters the CAM, so each read parks
       behind a hit that never wakes it.
     - hang
     - Hits never enter the CAM.
     - hot_line
   * - DR-4
     - A miss sees its only eligible way busy. That allocation ends before the miss
       registers as a set waiter, and no other wake comes. The same happens with a
       full-line write or a failed fill on the busy way.
     - hang
     - Every end of an allocation wakes its set. The busy test at T4 uses that cycle's
       tracker state. Waiters wake oldest first.
     - one_way_wait
   * - DR-5
     - A read finds a single-bit error in a beat and a partial write to that beat
       follows a cycle later. The correction is queued behind the write and restores
       the old bytes.
     - data corruption
     - A correction is one atomic read, correct and write in the bank, and a younger
       access to the entry waits for it.
     - ecc_single_bit_race
   * - DR-6
     - A flush of every line reaches a way whose partial-write miss waits for its fill,
       and writes the old contents under the new address or drops the acknowledged
       write.
     - data corruption
     - Maintenance and scrubbing skip busy ways and return to them. A flush is done
       only after the allocations in flight at its start have ended.
     - flush_under_misses, invalidate_under_misses
   * - DR-7
     - A double-bit error hits the tag entry of a way whose fill is in flight. The row
       is rewritten invalid and the acknowledged write is lost.
     - data corruption
     - An uncorrectable entry on a busy way is rebuilt from its tracker.
     - ecc_tag_double_busy
   * - DR-8
     - A double-bit tag error on an invalid way whose stale owner is partition 0
       decrements partition 0 below zero. The count wraps, the partition never
       allocates again and a drain never ends.
     - hang, quota broken
     - A parity-protected valid bit sits in the replacement entry. Occupancy moves only
       for a valid line and never below zero. A drain ends after one pass and logs a
       partition still over quota.
     - ecc_tag_double_occupancy, repl_invalidate
   * - DR-9
     - A faulty port resends a retried request as credited before any grant. It gets
       ERROR but the owed credit stays, a tracker is reserved for a port that will
       never use it, and in time every tracker is reserved.
     - hang
     - A credited request without a reservation cancels one owed credit. A reservation
       unused for 4096 cycles returns to the pool.
     - faulty_port, credit_grant_timeout, retry and credit model (``make model``)
   * - DR-10
     - A stray B with a live write ID arrives before that write's W beats, releasing the
       write-back hazard, and a read returns old memory data. An R before its AR
       handshake is taken the same way.
     - data corruption
     - An R matches only after its AR handshake and up to its beat count. A B matches
       only after the last W beat of its ID. Everything else is stray.
     - rand_axi_stray
   * - DR-11
     - Reset while a read is outstanding. After the sweep a new read with the same ID
       takes the old data. A reset between two W beats lets the fabric finish the old
       burst with new data.
     - data corruption
     - The block, its requesters and the memory fabric share one reset domain, and
       the specification says so. Pre-reset responses are not claimed to be caught.
     - rand_reset, reset_first_cycle
   * - DR-12
     - In miss mode a partition reused at HG 0 never sets its hit flag, is judged
       thrashing, and its lines become preferred victims.
     - wrong result
     - The hit flag is set on every hit.
     - exact_gap_zero, exact_miss, repl_miss_mode
   * - DR-13
     - The lookup right after the interval-ending miss formed its victim keys with the
       old PHG and configuration, so the reference model predicts another victim.
     - wrong result
     - The next lookup uses the new values even when already in flight (replayed if
       its keys are stale).
     - repl_rollover (same cycle), exact_rollover (hit against a ``CMD`` boundary at 16
       offsets), exact_access (order around each boundary)
   * - DR-14
     - Uniform read hits from eight ports to eight slices. A single response queue per
       slice waits on one busy port and caps the return side near 62% of a beat per
       port.
     - target missed
     - One response queue per port in each slice. Each distributor port picks its own
       slice, so a slice can serve several ports in one cycle.
     - perf_hit_bandwidth_uniform
   * - DR-15
     - In a miss flood each admitted request costs RETRY, grant and resend, four
       response transfers per fill at 0.25 fills a cycle, and reads can use only 54
       trackers.
     - target missed
     - Grants go on a sideband vector without ready. Class reserves drop to 4, leaving
       58 trackers for reads. Ports hold requests while a grant is owed.
     - retry_credit, perf_miss_throughput_clean and perf_miss_throughput_dirty (both run with the retry path active)
   * - DR-16
     - A reuse partition pauses for two intervals while a streamer causes the misses.
       It is judged thrashing at PHG 0 or 1 and its lines are evicted as expired.
     - target missed
     - An interval without access leaves a partition's state unchanged. Thrashing
       needs misses without hits.
     - exact_pause_reuse, exact_pause, repl_pause, perf_isolation_pause
   * - DR-17
     - The line buffer needs about one write and one and a half reads a cycle under
       dirty misses, and in flops it costs about 70,000 cells that do not shrink with
       the set count.
     - layout size
     - One-read-one-write RAMs banked by line kind and beat.
     - make synth-slice (line buffer 37,707 cells with its RAMs), perf_miss_throughput_dirty
   * - DR-18
     - A partition at its quota whose lines in a set all sit outside its new mask gets
       no allocation in that set.
     - minor
     - None. Masks limit allocation only, and other partitions evict those lines in
       time. The specification states it.
     - waymask_dirty, repl_quota
   * - DR-19
     - A 16-way victim choice as a four-level comparator tree is about 30 gate levels,
       over the 2.22 ns cycle.
     - timing
     - Per-way keys at T3, all-pairs comparison at T4.
     - make synth-sta-slice
   * - DR-20
     - At 512 sets each partition's 32 monitor sets are 6.25% of the slice, and a
       streamer at PHG 15 can hold up to 15 ways there.
     - minor
     - None. It is inherent to monitor sets at the maximum hit-gap. Isolation is
       measured at 2048 sets.
     - perf_isolation, perf_isolation_512
   * - SR-1
     - A write waits for its set. A younger write to the same line from the same port
       and class arrives, finds no CAM entry, allocates and completes, and the older
       write then lands over it.
     - data corruption
     - A set-waiting tracker enters the CAM at its outcome and keeps the entry through
       every reissue, so later requests to the line chain behind it. Its own reissue
       ignores the entry.
     - one_way_wait
   * - SR-2
     - A read matches a victim line in the write-back buffer. The victim's write
       completes, its tracker is freed and reused, and the read takes the new
       occupant's data. A request told to wait on a link that has already ended
       waits forever.
     - data corruption, hang
     - A tracker stays allocated until every reader of its victim line has taken its
       data. A request whose link ended since its lookup reissues at once.
     - writeback_hit, chains_evict
   * - SR-3
     - A flush walks past a dirty line whose write-back is still outstanding and
       reports done. Software reads memory and finds the old data.
     - data corruption
     - A flush reports done only after every memory write pending or outstanding at
       the end of its walk has had its B.
     - rand_flush, maint_scopes
   * - SR-4
     - Poison stored as two inverted check bits. One further bit flip makes the
       syndrome match a data column, so the word is corrected into clean, wrong data.
     - data corruption
     - Poison XORs the check bits with 0x7F, of weight 7. It matches no column and no
       double flip, so one more flip still decodes as uncorrectable.
     - ecc_poison_flip
   * - SR-5
     - The line buffer holds dirty victim and write data without a code. A bit flip
       there is written back to memory as clean data.
     - data corruption
     - Line buffer data and strobes carry SECDED. Uncorrectable words are poisoned and
       logged.
     - line_buffer_random_1 to 3 (line buffer unit bench)
   * - SR-6
     - A core reads lines stashed by an I/O partition. The hits are credited to the
       reader, so the I/O partition sees only misses, is judged thrashing, and its
       stashed lines are evicted before they are read. The same hits would also age
       and clear lines under the wrong partition's rules.
     - wrong result, target missed
     - A hit on another partition's line leaves its HG alone and sets the owner's hit
       flag and sPHG. Aging and recency follow the requesting partition.
     - repl_victim_rules (replacement unit), stash_enable

Model check of the grant view
-----------------------------

The retry and credit model, run with the grant reading the counts of the cycle before
as the interface then stated it, found three starvations and no lost credit. They keep
the names of the model's counterexamples. The fix was written into the interface and
then into the model and the credit block.

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 31 18

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - CR-5
     - A READ credit is owed while maintenance holds its reserve and the one tracker that
       no reserve needs. A step ends, and the next step takes the freed tracker in the
       cycle before the grant's view shows it. The loop repeats, and the READ is never
       granted.
     - starvation
     - The grant and the admission of uncredited requests and maintenance steps read one
       view, and the grant comes first in the cycle.
     - ``credit_fair_read``, ``credit_fair_write`` (``make model``), ``credit_lag_walk``
   * - CR-6
     - The loop of CR-5 with uncredited requests of the other class taking each freed
       tracker in place of maintenance steps.
     - starvation
     - As CR-5.
     - ``credit_fair_no_maint`` (``make model``), ``credit_lag_write``
   * - CR-7
     - WRITEs stream from the WRITE reserve while a READ credit is owed. The view takes
       each WRITE off the shared trackers, one too many, so the due grant stays hidden as
       long as every WRITE ends in the cycle after its allocation, which the slice cannot
       do.
     - starvation, not reachable in the slice
     - The view takes each allocation and grant of the cycle before off its own reserve
       while the counts show that reserve short, so it lags only released trackers.
     - ``credit_wait_no_maint`` (``make model``)

Review of the maintenance engine and the response return
---------------------------------------------------------

The maintenance engine and the distributor's response return (each port picks its own
slice, so a slice can serve several ports in one cycle) changed the architecture after
the plan, so they were reviewed the same way, by reading the RTL and the specification
without simulation. The reviewer traced a victim chosen one cycle ahead of the walker, a
clean racing a write hit in both orders, a write waiting for a fill, back-to-back drain
steps, revisit queue occupancy, commands during the reset sweep and during a drain, and
on the response side double pops, interleaved beats and starvation, and found no data
corruption, hang or lost response. The findings below are the ones it could show.

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 31 18

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - MR-1
     - With ``SCRUB.PERIOD`` = P and no contention, the scrub counter is held at zero in
       the cycle its step is staged, so steps come every P + 1 cycles.
     - minor
     - The counter restarts in the cycle a step is staged, so an uncontended scrubber
       steps every P cycles, and P = 1 works.
     - ``scrub_period`` (directed test of the period), an assertion in the maintenance
       checker
   * - MR-2
     - A drain meets a line of its partition whose fill is still outstanding. The walk
       revisits the way once the fill installs and evicts it, while the partitioning
       section said busy ways are skipped and the partition logged as still over its
       quota.
     - minor
     - The specification now says that a drain revisits busy ways, as the RTL does.
     - quota_occupancy (line not busy there)
   * - MR-3
     - A walk step that finds its way busy only through the allocation made two
       outcomes earlier links its revisit to its own, free tracker, so the revisit
       runs at once and costs one more lookup.
     - performance
     - The revisit links to the tracker of the allocation two outcomes back.
     - an assertion in the tag pipeline checker (a step that meets a busy way links to
       another tracker); no directed test

Review of the outcome stage
---------------------------

Registering the outcome at the tracker boundary (T5), moving the victim choice to T3
and querying the busy ways at T2 changed the architecture, so the new text was reviewed
the same way before its RTL was written, by a reviewer who saw only the requirements
and the architecture. The reviewer traced two lookups of one line in consecutive
cycles, joins on tails that end between the CAM compare and T5, set waits racing the
ends of allocations, victim reads around the B, interval boundaries, reset with
outcomes in every stage, the class counts and the hit latency, and found the cases
below. It also asked for a timing run of T3, which now holds the key formation, the
pairwise compare and the pick.

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 31 18

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - OR-1
     - A read of a victim line reaches T4 in the cycle of the AXI B of the holder, whose
       B is its last duty. If the check at T4 only rejects the cycle in which the
       registered B reaches the holder, the holder could be freed before the reader
       select lands at T5, and a new miss would overwrite the victim line.
     - data corruption
     - The check rejects the cycle in which the registered B reaches the holder (one
       cycle after the AXI B). A holder whose registered B comes at T4 or later still
       has its victim entry in the T5 cycle, so the reader count lands before it can
       be freed. A checker assertion requires every reader select to name a tracker
       with a live victim entry.
     - ``tracker_vic_reader_b`` (reads of a victim line at T4 from two cycles before
       to two after the B), ``race_writeback_b``, the tracker checker
   * - OR-2
     - A chain head that holds its line entry reissues while a joiner sits behind it.
       If any tail other than itself counted as a chain ahead, it would reissue
       forever and the joiner would never wake.
     - hang
     - A tracker that holds its line entry when it issues is the head, so its lookup
       ignores the tail answer and the forwarded joins. Only a forwarded install block
       makes it reissue. A joiner after a replay waits on its link like a parked
       tracker.
     - ``tracker_chain_heads``, ``tracker_head_reissue`` (a replay, then a second
       request to the line; a set waiter with a joiner behind it), the tag pipeline
       checker
   * - OR-3
     - A hit at T3 on the way that the miss one operation ahead allocates at T4. If
       only a stale hit with a chain were replayed, the lookup could become a miss at
       T4 with the same victim, and two trackers would allocate one way.
     - data corruption
     - Every lookup whose hit or miss rests on a row written at c+3 is replayed and is
       never turned into another result at T4.
     - ``race_stale_hit`` (hit on the way allocated one operation ahead), the tag
       pipeline checker
   * - OR-4
     - A chain member is woken by its link's fill before the link's install op. Its
       lookup matches the tag of the still busy way, and the text gave no outcome.
     - data corruption
     - A tag match on a busy way is a set wait, woken by the end of that allocation
       (or a replay when an end of the set was forwarded).
     - ``race_busy_tag`` (member woken by the fill ahead of the install op)
   * - OR-5
     - A lookup with no eligible way (or only busy ones) is decided from keys formed
       before an interval boundary of the operation one ahead, against the rule that
       the next lookup uses the new values.
     - minor
     - Every result formed from the T3 keys (miss, no allocation, set wait) is replayed
       when the row was written at c+3, an interval ended or a quota status changed.
     - the replacement checker
   * - OR-6
     - An install or fill-fail outcome reaches its tracker at T5, so the class counts
       drop three cycles after it, while the specification said two.
     - minor
     - The specification now gives three cycles for these outcomes, as for the B.
     - tracker bench count checks
   * - OR-7
     - The miss cost in tag slots left out the install op (three slots, four with an
       install rewrite, 0.75 of the pipeline at the miss throughput target).
     - minor
     - The bandwidth note gives three or four slots per miss.
     - ``perf_miss_throughput_clean``, ``perf_miss_throughput_dirty``
   * - OR-8
     - A walk step that meets a way busy only through a forwarded allocation cannot
       link its revisit to the allocator if the forwarded masks carry no tracker.
     - performance
     - Each forwarded allocation carries its tracker, at T3 and at T4.
     - the tag pipeline checker (MR-3 assertion)
   * - OR-9
     - The fixes of DR-1, DR-4, DR-19 and SR-2, and the tag pipeline model, describe
       the stage timing before this change.
     - minor
     - Those rows record each fix as it was first made. The architecture document
       describes the current stages, and the tag pipeline model follows them.
     - ``make model`` (tag pipeline model)
   * - OR-10
     - An install outcome ends the only busy way of a set one cycle before a lookup of
       that set reaches T4. The trackers still show the way busy, and a set wait given
       for that lookup reaches T5 one cycle after the end, so its tracker never compares
       that end. With no later end in the set, the waiter hangs. The tracker unit bench
       gave such set waits, because its tag pipeline model did not replay on a forwarded
       end.
     - none in the RTL (bench fault)
     - None in the RTL. A set waiter compares only the ends applied after its own T5,
       and the tag pipeline replays a miss or set wait when an end of its set was
       decided after its busy-way query. The bench's model now replays those lookups,
       and the tracker checker asserts that no set wait reaches T5 within three cycles
       of an end of its set.
     - ``lgn_tracker_chk`` in every test, ``tracker_wakes`` (at least two such
       replays), ``tracker_small_random_3``, ``race_set_wait``

Review of the registered occupancy
----------------------------------

Applying the occupancy changes at T5 and computing the quota flags from the registered
occupancy changed the architecture, so the note describing the change was reviewed
before its RTL was finished, by a reviewer who saw only the requirements, the
specification and the note. The reviewer traced allocations of one partition one and two
lookups apart across its quota, a flag that moves and returns within two lookups, drain
steps behind evictions, the largest decrement of one lookup against the saturated slack,
interval boundaries and the pending quota, the occupancy counter read over APB and reset
with a change in T5, and found the cases below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 31 18

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - TR-1
     - A partition held at its quota loses a line to another partition's miss, and the
       next two misses of other partitions are replayed although their choices read
       neither that partition's at-quota flag nor a changed over-quota flag. Each such
       eviction can cost up to four replays, where the one-lookup rule cost two.
     - performance
     - The replay compares only the requester's at-quota flag and the over-quota flags,
       which are the flags the victim choice reads.
     - ``repl_random_*`` (the unit bench predicts every replay with the same rule)
   * - TR-2
     - A miss of a partition comes two lookups after the allocation that brought the
       partition to its quota. Its choice read flags without that allocation, so if the
       replay still followed the one-lookup rule it would allocate past the quota. The
       proof of the partition unit assumed the replay and would pass with either rule.
     - minor
     - The proof assumes an allocation is allowed by the flags registered a cycle
       before its commit and proves the occupancy before the lookup, with the change
       in T5, below the quota. The checker compares that occupancy with the quota at
       every allocation in simulation, with the real replay. A check of no-allocation
       and set-wait results against eligible ways formed from the current flags is not
       built.
     - ``repl_quota_lag`` (a miss two lookups behind the quota-reaching allocation is
       replayed and then refused allocation), ``a_alloc_below_quota``, ``make formal``
       (repl part)

Review of the reduced sizes
---------------------------

The ``WAYS`` and ``TRACKERS`` parameters and set counts below 512 were added so that the
proofs run on one slice of 4 sets, 4 ways and 9 trackers. The new sentences were
reviewed against the rest of the specification (admission and reserves, victim choice,
way masks, monitor sets, register refusals and array layouts) by working the tracker
counts from the admission formulas, and the change of the grant wording that followed
was reviewed the same way.

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 31 18

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - PR-1
     - At 4 ways a write of 0x0010 to ``WAYMASK[p]`` was accepted, because the refusal
       looked at bits 15 to 0, and left partition p with no eligible way in any set.
     - spec violation (reduced builds)
     - A mask whose bits WAYS-1 to 0 are all zero is refused.
     - none yet at 4 ways. ``apb_registers`` covers the 16-way rule
   * - PR-2
     - At 9 trackers READ and WRITE each hold at most 3 trackers, so the read limit of 6
       never binds, and maintenance never holds more than one tracker, so two drain
       steps or a scrub step beside a walk step never meet.
     - minor (proof coverage)
     - None. 9 is the smallest count that lets maintenance take a tracker. The proofs at
       that size leave these cases to simulation. 10 trackers would reach the read
       limit and 12 the walk's four steps.
     - simulation at 64 trackers
   * - PR-3
     - The array layouts, the quota limit of SETS times 16 and the parameter ranges were
       written for 16 ways, so a bit flip at bit 160 of a replacement row at 4 ways
       missed the recency list.
     - minor
     - Layouts, the quota sentence and one parameter table are given in terms of
       ``WAYS``. The ``GEOMETRY`` reset value is still given for 2048 and 512 sets
       only.
     - none
   * - PR-4
     - Below 16 sets some partitions have no monitor set, and a thrashing partition
       without one can stay thrashing, against two unscoped sentences.
     - minor
     - Both sentences apply to 512 sets and more, and the specification says that
       smaller builds serve the proofs.
     - none
   * - PR-5
     - At 4 sets the tag entry has 50 data bits, a size that no SECDED proof covered.
     - minor
     - A SECDED task at 50 data bits was added.
     - ``secded_tag_reduced`` (``make formal``)
   * - PR-6
     - The grant decision reads lagged counts, so after an allocation that the other
       class takes from its own reserve a due grant is hidden for a cycle and a second
       request of that class takes its tracker, against the sentence that it cannot.
     - spec violation, bounded
     - The interface states the lagged view and that a grant comes within two cycles of
       the first cycle without an allocation. Whether at most CLASS_RESERVE +
       MAINT_RESERVE allocations can go ahead of it while the other class's count moves
       around its reserve is not settled.
     - ``flow_grant`` (known failing, run by hand)

Review of the slice proof environment
-------------------------------------

The slice proof environment was reviewed assumption by assumption against the
specification, for assumptions that the outside world does not guarantee and for
properties that the depth or the assumptions make vacuous. No proof was run for the
review.

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 31 18

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - FR-1
     - The occupancy property compares the counters with the tag array one cycle late,
       and the drain property aligns a drain step with the counter one cycle after T4.
       Registering the occupancy update one stage later moves both by a cycle.
     - false failure, missed fault (after that change)
     - Both offsets moved with the occupancy change at T5, in the proof and in
       ``lgn_slice_chk``; an allocation next to a boundary may use the quota of either of
       the two cycles before.
     - ``slice_occ``, ``slice_quota``, ``lgn_slice_chk`` in every simulation
   * - FR-2
     - An allocation by the lookup that ends an interval uses the old quota and lands
       when the new, lower quota is active, which the quota property counted as a
       violation.
     - false failure
     - An allocation in the cycle of a boundary may use the quota of either side.
     - ``slice_quota``
   * - FR-3
     - "Settled" is read from the maintenance engine's own drain state and its
       ``ERR_DRAIN_OVER_QUOTA``, so a drain that never starts or stops early leaves the
       partition unsettled and the property silent.
     - missed fault
     - Open. Without bit flips a drain cannot end over its quota, so that can be
       asserted instead.
     - ``slice_quota``, ``lgn_slice_chk``
   * - FR-4
     - Covers ran deeper than the assertions they supported, and the drain assertion
       cannot be reached within the proof depth.
     - vacuous property
     - Covers run at the proof depth. The plan says that no drain step is within the
       bound.
     - ``slice_cover``
   * - FR-5
     - The environment assumed a way mask with a bit below ``WAYS``, which the register
       block did not guarantee at 4 ways.
     - over-constraint
     - Fixed with PR-1.
     - ``slice_own``
   * - FR-6
     - The request decode is assumed equal to the design's own ``decode_of_header``, so
       a fault in it cannot be seen by the slice proofs.
     - minor
     - Stated in the plan as the distributor's part.
     - none
   * - FR-7
     - A tag entry holding the poison pattern is counted as no line, although the
       specification never writes one without a bit flip.
     - minor
     - Open. Every entry after the sweep can be asserted to be a good code word.
     - ``slice_own``
   * - FR-8
     - The data check after a clean allowed one write to its line at a time, which hides
       the order of two writes to one line from one port and class.
     - over-constraint
     - The task was dropped before it reached a useful depth. The plan lists the data
       check after a clean as not shown.
     - simulation (``rand_flush``)
   * - FR-9
     - The same task assumed no poison on any request.
     - minor
     - Dropped with FR-8.
     - simulation
   * - FR-10
     - The response-bound task asserted 40 cycles at a depth of 30, so it could not
       fail, and 40 cycles is not the specification's bound.
     - vacuous property
     - The task was dropped. The plan gives the specification's bound and says it is
       not shown.
     - simulation watchdog
   * - FR-11
     - With the warm start and a depth of 11 cycles of traffic, no install, eviction,
       failed fill or drain step is within the bound.
     - minor (claim)
     - The plan states the depth and what falls outside it, and simulation carries
       those cases.
     - ``lgn_slice_chk`` in simulation
   * - FR-12
     - The scrubber is off because it "changes no tag entry", which is what the
       ownership property should show, so a scrub step writing a stale row would go
       unseen.
     - over-constraint
     - Open. The scrub period can be left free or small in the ownership task.
     - none
   * - FR-13
     - The data check after a clean of every line could not be reached, because 16 walk
       steps with one maintenance tracker take longer than the depth.
     - vacuous property
     - Dropped with FR-8. A clean by address is one step and would fit a bounded task.
     - simulation (``rand_flush``)

Review of the class queue heads and the repair attribute port
-------------------------------------------------------------

The path from a class queue's read pointer through the attribute lookup, the row encoder
and the tag check to the T3 registers failed the clock by 503 ps in the slice netlist. The
change keeps each class queue's head in a register and reads the repair holder's
attributes through a tracker port of their own at T4, registered beside the result
register. Its first version also picked the reservation that times out a cycle ahead.
The change note was reviewed before its RTL, against the architecture and interface
documents, the RTL of the ingress, the credit block, the tag issue, the tag pipeline and
the tracker's attribute port, the ingress and credit checkers, the credit proofs and the
tests that predict time-out cycles. The reviewer timed both failing paths again with
OpenSTA on the buffered slice netlist of commit e5c32f2, from which the known timing
issues come, and ran no simulation or proof. The RTL of the change (commit e3a43d6)
was then read as a whole diff against the main branch. It follows the second version of
the note, and the fix column gives what it does.

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 31 18

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - TR-3
     - The class FIFO read is 402 ps of the 2,602 ps path. A head register alone leaves
       about -130 ps, because the head still reaches the row encoder through the shared
       attribute port, and its attributes arrive at 33% of the period against a 30% input
       budget.
     - timing
     - The repair holder's attributes come from a second read port at T4 and are
       registered, so the encoder, the merges and the tag check start from flops (about
       1,570 ps by the same delays, an estimate). The row write keeps its cycle and its
       holder.
     - none. The slice has not been timed again.
   * - TR-4
     - With the time-out pick registered, a due reservation whose older one was used in
       the cycle before, or any due reservation in the cycle after a picked one is used,
       is returned a cycle later than before. The proposed interface sentence covered only
       reservations of one pair that are due together.
     - minor (specification text)
     - The time-out change was withdrawn. The -156.4 ps figure came from a netlist older
       than the credit block's late selects (commit 7d18eea), and the current block meets
       the clock alone with the 30% request budget.
     - ``make synth-unit-lgn_ingress``
   * - TR-5
     - The registered pick freed a reservation's slot without the pair's reservation count
       being non-zero, which relies on the slots agreeing with the counts, a property that
       no assertion or proof states.
     - minor
     - Withdrawn with TR-4.
     - none
   * - TR-6
     - A pick held by ``req_err_i`` was neither used nor returned, so the rule that left it
       out of the next pick did not hold as written. The input is tied low in the ingress
       and free in the credit proofs.
     - minor
     - Withdrawn with TR-4.
     - none
   * - TR-7
     - No test was shown to reach a use of the picked pair in the pick cycle, a pick used
       the cycle before, or two reservations of one pair timing out back to back.
     - minor
     - Withdrawn with TR-4.
     - none
   * - TR-8
     - The never-refuse assertion of the class queues reads the FIFO's ready, which a push
       into the head register bypasses.
     - minor
     - The assertion covers head and FIFO together (at most ``TRACKERS`` entries). The
       checker keeps its own FIFO per class and checks the head's valid bit and tracker,
       and that the head is valid whenever the FIFO holds an entry.
     - ``lgn_ingress_chk`` in every top-level test
   * - TR-9
     - The ingress unit fails port to port, from ``trk_ing_free_i`` to
       ``ing_trk_alloc_trk_o`` (-20.8 ps buffered, -125.8 ps with area mapping), and the
       note left it out because the slice list did not show it, although that list comes
       from an older ingress.
     - minor
     - The lowest free tracker is found by a tree of pairwise picks (commit 99840dc). A
       SAT check in yosys showed it gives the old loop's index for every free vector. The
       known timing issues give the unit's figures with the tree, which meets the clock
       with speed mapping and misses its port budgets by 12.5 ps (buffered) with the area
       mapping of the slice.
     - ``make synth-unit-lgn_ingress`` (with ``ABC_AREA=1`` for the area mapping)
   * - TR-10
     - The holder's attributes are now read at T4, one cycle before the row write. Nothing
       checks that they equal the holder's attributes in the row-write cycle.
     - minor
     - A slice checker assertion compares the registered copy with the holder's
       attributes in every row write that repairs an entry.
     - ``lgn_slice_chk``, ``ecc_tag_double_busy``, ``ecc_tag_double_busy_alone``,
       ``ecc_tag_busy_*`` (nine tests)
   * - TR-11
     - The new index leaves the tag pipeline from the T4 repair choice, where the unit
       already had an open path, and returns through a 64:1 mux of about 52 bits.
     - minor
     - Open. Neither unit has been timed with the new ports.
     - ``make synth-unit-lgn_tag_pipe``, ``make synth-unit-lgn_tracker``

Review of the tracker search keys
---------------------------------

Two searches that the trackers make for an outcome at T4, the victim holder check and the
own-line write-back order search, took their line and holder from the outcome, which is
chosen late. They failed the clock by 231.5 ps and 99.9 ps in the slice netlist. The
change takes the request's line and the victim holder from the tag pipeline's T4
registers instead, and the outcome kind only gates the results before the T5 register.
The change note was reviewed before its RTL, against the architecture's outcome stage
and hazard rules, the RTL of the trackers, the address CAM, the tracker entry (every
reader of the T5 search results), the tag outcome and the tag pipeline's T3 to T4 hazard
register, the tracker checker and the equivalence proofs of the tracker entry and CAM.
The reviewer checked that for every outcome that reads a search result the new key equals
the old one: a request's outcome line is its own line, the link of a victim hit or victim
wait is the forwarded victim holder, and a join is marked only on a parked or replay
outcome. No simulation or proof was run for the review, and no finding was blocking.
The RTL of the change (commit 5394eea) was then read as a whole diff against the main
branch. It follows the note, and the fix column gives what it does.

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 31 18

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - TR-12
     - If the tag pipeline drove either new key from another register, or a later edit
       gave a request's outcome another line or link, the trackers would read the wrong
       write-back without any visible error.
     - minor
     - The tracker checker asserts both equalities on every outcome that reads them. The
       tracker bench counts the compared cases (a victim outcome whose holder had ended, a
       miss behind a write-back of its line).
     - ``lgn_tracker_chk`` in every top-level test, tracker unit bench
   * - TR-13
     - The unit bench drives misleading keys for outcomes that do not read them, and its
       expected results must not come from the design's own T5 fields.
     - minor
     - Expected results come from the tracker bench's reference model. A misleading key
       names a tracker with a live write-back of another line, when one exists.
     - ``tracker_search_keys``
   * - TR-14
     - The slice gains two nets, and the slice proofs build the slice at 4 sets, 4 ways
       and 9 trackers.
     - minor
     - Open. No slice proof task has been run with the new nets.
     - ``make formal`` (one slice task)
   * - TR-15
     - After the change the join bit and the chain link are the only outcome-chosen
       fields decoded to 64 flops before the T5 register.
     - minor
     - Open. Their slack has not been reported.
     - ``make synth-unit-lgn_tracker``

Review of the repair replay
---------------------------

A busy way whose tag entry became unreadable, with no lookup of its set before the
allocator's line entry ended, let a read of that line miss beside it and take a second
way. The fix replays a request that does not hit and meets an unreadable busy way, and the
row write of its lookup rebuilds one such entry from its holder. The reviewer read the fix
(commit 90902d7, the tag outcome and the architecture sentence) against the hazard rules and
ran nothing.

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 31 18

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - TR-16
     - A lookup that merges the row written one cycle earlier still sees the rebuilt way
       as unreadable, because the result row keeps the bad bit of busy ways, and is
       replayed once more. With several unreadable busy ways each lookup rebuilds one.
     - performance
     - None. The extra replays are bounded by the number of such entries, and a reissue
       reads the rebuilt row from the RAM.
     - ``ecc_tag_busy_join_alone``, ``ecc_tag_busy_rebuilt_join``
   * - TR-17
     - The new replay adds a term to the T4 outcome select, which is on the tag
       pipeline's worst unit path.
     - timing
     - Open. The unit has not been timed with the fix.
     - ``make synth-unit-lgn_tag_pipe``

Review of the quota replay at T3
--------------------------------

The quota replay held the T4 outcome for about 740 ps, because the flags after the two
lookups ahead were added up and compared in T4. The change decides it at T3 from the
flags after the lookup two ahead and the largest change that the operation at T4 can
make, and registers it with the victim choice. It also gives the replacement unit's
bypass compares and row update loop flops of their own. The note is the Replacement
section of the architecture. The rows below are the cases that the note must handle,
written before the RTL for a reviewer to check against the note, and the fix column gives
the rule that handles each. The unit bench predicts every replay with these rules. The
top-level quota tests replay no lookup for its quota flags with their traffic, so they are
not named below. Cycles are counted as in the hazard rules, with the lookup
L at T3 in cycle c+3, the lookup one ahead at T4 and the lookup two ahead at T5.

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 31 18

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - TR-18
     - Partition P is one line below its quota. The lookup one ahead misses in P and
       evicts a line of partition Q, so P reaches its quota. L misses in P and its choice
       read P's at-quota flag clear, so it would evict another partition's line and take
       P past its quota.
     - quota rule
     - The operation at T4 adds a line to P with a victim of another owner, and P's
       slack after the lookup two ahead is -1, so L is marked stale at T3 and replayed.
     - ``repl_quota``, ``repl_quota_lag``, ``repl_random_*``
   * - TR-19
     - The same allocation is two lookups ahead of L instead of one.
     - quota rule
     - The flags after the lookup two ahead come from the registered slack plus the
       change in T5 and differ from the flags that the choice read, so L is replayed.
       This is the old comparison, made one cycle earlier.
     - ``repl_quota_lag``, ``repl_random_*``
   * - TR-20
     - Partition Q is one line over its quota and the lookup one ahead evicts a line of Q
       for another partition. L's choice read Q's over-quota flag set and may prefer Q's
       lines, which the reference model, with the new flags, would not.
     - wrong victim
     - A removed line at slack 1 flips the over-quota flag, so L is replayed. Every
       over-quota flag is checked, whatever L's partition.
     - ``repl_random_*``
   * - TR-21
     - A partition held at its quota misses over and over, each miss evicting its own
       line. If the check replayed every lookup behind a miss at slack 0, every second
       miss of that stream would be replayed.
     - performance
     - The added and the removed line cancel when the registered victim's owner is the
       missing partition, and a hit changes no occupancy, so neither replays L.
     - ``repl_random_*``
   * - TR-22
     - The replacement result of the operation one ahead is a miss, but the tag outcome
       turns it into another result (parked, victim hit or wait, or a replay of its own).
       Its change was assumed, so L replays without need.
     - performance
     - None. The T3 check cannot wait for the outcome of the operation ahead. The rate
       is printed by the tag pipeline checker as ``quota replays: N of M lookups`` per
       slice.
     - ``repl_random_*`` (the bench predicts the rule)
   * - TR-23
     - The lookup two ahead flips a flag and the lookup one ahead flips it back, so the
       flags after both equal the flags that L read. The old comparison did not replay.
     - performance
     - None. The case needs two allocations at the same slack edge in two cycles.
     - ``repl_random_*``
   * - TR-24
     - The miss one ahead of L ends the interval at T4, so the configuration reloads at
       the end of the cycle in which L chose with the old way masks, quotas and PHG.
     - wrong victim
     - The registered boundary flag replays L, as before.
     - ``repl_rollover``
   * - TR-25
     - The interval ends two lookups ahead of L and the new quota of P is lower. L reads
       the new configuration, but a check against the old quota would pass L on flags
       that do not hold.
     - quota rule
     - The registered flags and slack are computed against the pending quota in the
       boundary cycle, and the zero-quota test reads the active quota, which is already
       the new one, so both terms of the check use the new quota.
     - ``repl_rollover``, ``repl_random_*``
   * - TR-26
     - L is replayed for its quota flags while the lookup behind it hits in the same set.
     - wrong row
     - A replayed lookup changes no recency, HG or valid bit, and writes a row only to
       repair a parity or tag error, so the hit behind it is replayed only after such a
       repair, as before the change.
     - ``repl_random_*``
   * - TR-27
     - The operation one ahead clears several uncorrectable ways, so its decrement is
       larger than one line.
     - quota rule
     - Any operation at T4 with an uncorrectable way marks L stale, whatever the slack.
       Such clears occur only after tag errors.
     - ``repl_invalidate``
   * - TR-28
     - The copies of the T0 set, the write register and its T4 select must hold the
       same value as their originals wherever they are read, or a lookup would merge the
       wrong row with no error.
     - wrong row
     - The replacement unit checker asserts that each copy equals its original.
     - ``lgn_repl_chk`` in the unit bench and every top-level test
   * - TR-29
     - A lookup is replayed whenever the operation ahead of it may change a flag, so a
       lookup that keeps landing behind misses at a slack edge could be replayed many
       times.
     - hang
     - A replay changes no occupancy, and the oldest lookup with no operation ahead of
       it that does not hit is decided on exact flags, so the first lookup of every
       stream proceeds. The tag pipeline model replays a lookup behind a lookup that
       does not hit and checks that every request still completes.
     - ``make model``, the cycle watchdog of every top-level test
   * - TR-50
     - A fresh reading of the note could take the registered slack as computed against
       the active quota only. Then, with P's active quota 10, pending quota 5 and
       occupancy 4, a miss of P ends the interval and the slack loads -6 while the flags
       load against 5. A miss of P behind it checks -6 + 1, finds no flip and allocates,
       so a later miss can take P to 6 lines over a quota of 5.
     - quota rule
     - The RTL computes the slack like the flags, against both quotas with the boundary
       selecting, and the note now says so. The partition checker and proof assert that
       the at-quota flag equals (slack >= 0) and the over-quota flag (slack >= 1) in
       every cycle.
     - ``lgn_repl_part_chk`` in the unit bench and every top-level test, formal
       ``repl.sby part``, ``repl_random_*`` (each run must load a changed quota with a
       lookup two behind the boundary)
   * - TR-51
     - Q's quota was lowered to 8 with 9 lines and a drain is running. A drain step one
       ahead of L evicts a line of Q, and L, a miss of R, read Q's over-quota flag set and
       picks another line of Q. If the largest change of the drain step were not counted,
       both lines would go and Q would end at 7, which no serial order gives. A failed
       fill removes one line in the same way.
     - quota rule
     - A drain step, an invalidate step and a failed fill at T4 count as one removed line
       of the target way's owner when that way is valid in the replacement row. The RTL
       already did this. The note now names them, and the replacement checker asserts
       that every allocation, victim and removed line at T4 lies inside the largest
       change that the lookup behind it assumed.
     - ``lgn_repl_chk`` in the unit bench and every top-level test, ``repl_random_*``
       (each run must meet an invalidate or failed fill at a slack edge ahead of a
       lookup)
   * - TR-52
     - The note applied the stale mark to any lookup, so a read hit behind a flag change
       would be replayed for nothing.
     - performance
     - The mark is read only for a lookup that does not hit at T3, which the RTL already
       did. The tag pipeline checker asserts that the replacement result is never read
       for a hit and that a hit with no stale row, chain, block or busy way is served.
     - ``lgn_tag_pipe_chk`` in every top-level test
   * - TR-53
     - The number of quota replays of one request has no bound. Traffic that keeps a
       partition at a slack edge can mark the same request on every pass.
     - hang
     - A lookup replayed while its replacement result is a replay marks its tracker
       until the tracker's next request issues from its class queue. A marked lookup is
       issued only with the issue register and T1 empty, so it reaches T3 with T4 and
       T5 empty and reads exact flags. A request is therefore replayed for its quota
       at most once, at the cost of one pass and at most two empty issue slots. The
       tag pipeline checker asserts the bound, and the tag pipeline model asserts that
       no marked lookup is marked stale.
     - ``quota_replay_edge``, ``a_quota_replay_once`` and ``a_quota_replayed_spaced``
       in every top-level test, ``make model``

Review of the drain decision at T3
----------------------------------

The drain check held the T4 outcome of the buffered slice netlist 47.2 ps over the
clock, because the tag outcome read the over-quota flags formed from the registered
slack and the change in T5. The change decides a drain step at T3 from the same slack
and the largest change of the operation at T4, registers the decision, and has the tag
outcome read only that register. It also gives the replacement RAM's write address a
register of its own. The note is the drain paragraph of the Replacement section of the
architecture. The rows below are the cases worked against the note. Cycles are counted
as in the quota replay rows, with the drain step D of partition Q at T4. The unit bench
predicts every drain decision. ``quota_drain_beside_miss`` sends the miss at a range of
offsets from the drain's first step and checks the result against both serial orders,
but does not record the stages in which the two met.

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 31 18

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - QD-1
     - Q is one line over its quota and D evicts a line of Q. The lookup L at T3, a miss
       of partition R, read Q's over-quota flag set and picked another line of Q, so Q
       would end one line below its quota.
     - quota rule
     - D's decision at its T3 let it evict, so its largest change counts one removed
       line of Q. At a slack of 1 that flips Q's over-quota flag, and L is replayed.
     - ``lgn_repl_chk`` (``a_removal_counted``) and ``repl_random_*``, which predict
       every replay and decision, ``quota_drain_beside_miss``
   * - QD-2
     - A miss M of R is one ahead of D and takes a line of Q as a line over its quota,
       so Q reaches its quota at M's outcome. D's T3 saw M at T4, before its outcome.
     - quota rule
     - M's largest change removes a line of Q at a slack of 1, so D is marked for a
       revisit and answered MT_BUSY. When it is issued again Q is at its quota and the
       step is skipped. The checker and the partition proof assert that a step allowed
       to evict finds Q over its quota at T4.
     - ``a_drain_evict_over_quota`` in the unit bench and every top-level test,
       ``make formal`` (repl part), ``repl_random_*``, ``quota_drain_beside_miss``
   * - QD-3
     - The tag outcome turns M of QD-2 into another result (parked, victim hit or a
       replay), so Q stays over its quota, yet D was marked for a revisit.
     - performance
     - None. D comes back from the revisit queue a few cycles later and is decided
       again. A drain ends only when the revisit queue is empty, so no line is left.
     - ``repl_random_*`` (the bench counts revisits)
   * - QD-4
     - Drain steps of Q issue back to back at a slack of 1. If every drain step at T4
       counted as a removed line whatever its own decision, a step that was itself
       revisited would still mark the one behind it, and so on down the run, and none
       would evict.
     - performance
     - A drain step counts as a removed line only when its own decision lets it evict.
       The drain flag is read only with an invalidate op, because the issue stage
       passes the maintenance engine's flag with every op, and a failed fill must
       always count.
     - ``repl_random_*`` (runs of drain steps on an over-quota partition, with the
       drain flag set on other ops), ``a_removal_counted``
   * - QD-5
     - A lookup at T4 ends the interval with a new quota for Q, and a drain step of Q is
       at T3 in that cycle, so its decision uses the quota that ends there. The
       lookups at T3 and T2 behind the boundary meet the same change.
     - quota rule
     - A drain step at T3 in a boundary cycle is revisited, and one at T4 acts before the
       boundary in serial order. The lookup at T3 is replayed from the boundary flag, and
       the one at T2 reads flags already computed against the new quota.
     - ``quota_boundary_behind``, ``repl_rollover``, ``repl_random_*``
   * - QD-6
     - The operation at T4 clears uncorrectable tag entries, so it may remove several
       lines of Q.
     - quota rule
     - D is revisited at any slack.
     - ``make formal`` (repl part, the decrement is free within the declared change)
   * - QD-7
     - The write register's set drove the replacement RAM's address pins and its own
       hold loop and the bypass compares (-686.2 ps unbuffered).
     - timing
     - The macro pins take a copy that loads every cycle from the T4 set, which changes
       only with a valid op. The replacement checker asserts that the copy equals the
       write register's set in every cycle.
     - ``lgn_repl_chk`` (``a_write_addr_copy``), ``make synth-unit-lgn_tag_pipe``
   * - QD-8
     - A drain step is revisited whenever the operation ahead of it may take Q to its
       quota, so traffic that keeps misses of other partitions cancelled at Q's slack
       edge can revisit the same step many times.
     - hang (while such traffic lasts)
     - A revisited drain step now enters behind two empty slots and is decided on exact
       occupancy, so operations in flight cannot revisit it again (RV-22).
     - ``lgn_tag_pipe_chk`` (``a_drain_revisit_spaced``), ``quota_drain_victims``,
       ``ecc_drain_over_quota``
   * - QD-9
     - The issue arbiter passes the maintenance engine's drain flag with every op it
       issues, so a lookup or tracker op issued while the engine holds a drain step
       carried the flag through the tag pipeline. When the drain step went first, the
       read miss of ``quota_drain_beside_miss`` took the expired line of a third
       partition, as it should, and the slice checker took that eviction for a drain
       step that left the partition below its quota. No unit acted on the flag for such
       ops, but the replacement unit now counts a drain step's removal by it.
     - checker failure (wrong quota count if the flag were read alone)
     - The tag pipeline keeps the drain flag only with the engine's invalidate steps,
       and the replacement unit reads it only with an invalidate op as well, so
       ``a_drain_above_quota`` checks drain steps alone, as before.
     - ``quota_drain_beside_miss``, ``repl_random_*`` (the flag is set on other ops)

Review of the data array acceptance
-----------------------------------

Every failing endpoint of the buffered slice netlist lay on one path family. The T4
outcome decided whether the tag pipeline sent a data array request, the array's
acceptance of a tracker or scrub op compared its banks against that request, and the
ready ran on through the trackers' fill slot and grant into all 64 entries and into the
bank queues. The change has the tag pipeline register a claim of banks and of the
write-data push with the op that enters T4, and the array accepts the other op against
the claim. The T5 outcome fields that every entry reads are also held in four copies.
The cases below come with the change note, ahead of its RTL, and have not been reviewed.

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 31 18

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - TR-30
     - A read hit of beat 0 in a set of parity p and a fill of another set of parity p
       reach the array in the same cycle. Both need bank p.
     - data corruption (if both were pushed)
     - The lookup entered T4 with banks p and 2 + p claimed, so the fill is not ready
       in that cycle and enters in the next. A fill of the other parity enters beside
       the hit.
     - ``data_array_random_*``, ``lgn_data_array_chk`` in every test
   * - TR-31
     - A T4 request that touched a bank outside its claim, or wrote without the
       write-data claim, would be pushed beside an accepted op into one queue, and one
       of the two would be lost.
     - data corruption
     - The claim covers every request the outcome can send, both beats for a victim
       read. The data array checker asserts that the request's banks lie in the claim
       and that a write hit had the write claim. The bank queues select the accepted op
       by its own accept, not by the tag pipeline's banks.
     - ``lgn_data_array_chk`` in every test, ``data_array_random_*``
   * - TR-32
     - A lookup of parity p misses a clean line while a fill of parity p waits and bank p
       has nine free entries. The claim is given back at T4, but the fill still waits.
     - performance
     - None. The fill enters one cycle later. The banks stay idle for that cycle and no
       queue count changes, so the full flag and the margin of eight are as before.
     - ``perf_miss_throughput_clean``, ``perf_miss_throughput_dirty``
   * - TR-33
     - The same lookup meets a bank p queue with eight free entries. The fill waits for
       room, and in the cycle the room returns a new lookup of parity p may claim it.
     - performance
     - None. Room and claim are both flops of the same cycle, and a fill waits only for
       lookups of its parity that hold T4, at most one a cycle.
     - ``data_array_random_*`` (fill wait counts in its summary)
   * - TR-34
     - A write or stash lookup claims the write-data push, so a fill of either parity
       waits beside it even when the lookup misses.
     - performance
     - None. Only one op a cycle can enter the write-data queue, which already held a
       fill back beside every write hit.
     - ``perf_miss_throughput_dirty``
   * - TR-35
     - A correction write leaves bank p's C stage in the cycle a fill of parity p is
       accepted beside a claim of the other parity.
     - minor
     - The write takes the port in place of the bank's issue and delays the queue head
       by one cycle. Acceptance reads only the free count, so the fill enters as before.
     - ``data_array_errors_*``, ``ecc_*`` top-level tests
   * - TR-36
     - A scrub read waits on the same rule as a fill, although it reads only one bank.
     - performance
     - None. The maintenance engine has one scrub read in flight at a time, and it
       waits only for lookups of its parity that hold T4.
     - ``scrub_*`` top-level tests
   * - TR-37
     - The outcome kind bits of the T5 register drive all 64 entries from one flop
       each (-603.0 ps in the unbuffered slice netlist).
     - timing
     - The fields that entries read are copied per group of 16 trackers. A copy loads
       only for an outcome of its group, so the copies have different enables and
       cannot be merged in synthesis.
     - ``make synth-unit-lgn_tracker``
   * - TR-38
     - A group's copy keeps an older outcome's fields while another group has the
       outcome. An entry that read them without its select would take a stale outcome.
     - hang or data corruption (if read)
     - Every entry reads the fields only under its own select. The tracker checker
       asserts that the copy of the outcome's group equals the T5 register.
     - ``lgn_tracker_chk`` in every test, ``tracker_*`` unit tests
   * - TR-39
     - The tag pipeline gains a register beside its T4 stage, and a fill can enter the
       array a cycle later than before.
     - minor
     - None. The claim adds no stage, stall or bypass that the tag pipeline sees, and the
       tag pipeline model already lets a fill land in the data array at any later step.
     - ``make model``
   * - TR-40
     - The end of an allocation (valid bit and set) also reaches all 64 set-wait
       compares from one register, and its copies would load together, so synthesis
       could merge them.
     - timing
     - A group's copy loads only while the group has a busy tracker. The tracker checker
       asserts that every tracker busy in the cycle of an end finds it in its group's
       copy.
     - ``lgn_tracker_chk`` in every test, ``tracker_set_wait``,
       ``set_wait_line_burst``, ``race_set_wait``
   * - TR-41
     - With one fill slot, eight ports send one-beat read hits to even sets, one lookup a
       cycle. Every T4 op claims banks 0 and 2, so the even fill in the slot is refused
       every cycle, and an odd fill cannot enter the occupied slot although banks 1 and 3
       are idle. A flood of 30,000 cycles passes the response bound of 28,672 cycles.
     - hang (response bound exceeded while the flood lasts)
     - One fill slot per set parity, so an odd fill enters beside even lookups. A fill
       refused for 16 cycles raises a registered withhold flag that stops the tag
       pipeline's issue until it enters, which bounds its refusal at 80 cycles. The
       tracker checker asserts the flag and the bound.
     - ``lgn_tracker_chk`` in every test, ``tracker_fill_flood``,
       ``data_array_random_*``
   * - TR-42
     - A scrub read waits for a bank that a run of lookups claims, and the array's turn
       is the scrub's. The turn alternated only on an accept, so no fill of either parity
       entered while the scrub waited.
     - hang (while the run of lookups lasts)
     - Each waiting op is checked against the claim on its own, and the array takes one
       of those that fit, with turns only among them. The data array checker asserts
       that an op is taken whenever one fits.
     - ``lgn_data_array_chk`` in every test, ``data_array_random_*``,
       ``data_array_errors_*``
   * - TR-43
     - The claim table had no row for a drain step, yet a drain evicts dirty lines with
       a two-beat victim read at T4. Read as claiming nothing, a fill of the same parity
       would be pushed into the victim read's bank queues in the same cycle.
     - data corruption (under that reading)
     - None in the RTL. A drain step is an invalidate step (``TP_OP_MT_INVAL``) and
       claims both banks of its set. The claim table names drain steps in that row.
     - ``lgn_data_array_chk`` (T4 request inside its claim) in every test,
       ``ecc_drain_over_quota``
   * - TR-44
     - A read or a scrub correction of a row could reach the macro between a partial
       write's read in R and its merged write from C, and one of the two writes would be
       lost.
     - data corruption (if it could happen)
     - None. The bank issues nothing while a merge is in R or B, and the merge's write
       has the port in C. A scrub read issued before the merge corrects the row first,
       and the merge, which suppresses the error that C is correcting, writes after it.
     - ``data_array_random_*``, ``data_array_errors_*``,
       ``ecc_double_bit_partial_write``, ``smoke_partial_write``
   * - TR-45
     - A scrub read waits while the tracker fill is refused, although its bank is free.
     - performance
     - Fixed with TR-42. A scrub read that fits is taken while a fill is refused.
     - ``lgn_data_array_chk`` in every test, ``data_array_random_*``
   * - TR-46
     - A read arrives while a dirty line's write-back is outstanding and is answered
       from the victim line, and the write-back then fails with a BRESP error. The
       reference model of the top-level bench had already turned the line back into
       memory's copy at the W handshake, so it took the written data for a byte that
       memory never held. The per-parity fill slots changed the timing of
       ``rand_axi_errors`` (seed 21) enough to reach this case.
     - false failure (bench)
     - None in the RTL. The interface specification states that a read answered from
       the write-back buffer before the B returns the written data. The reference model
       accepts the written data or memory's copy for a read whose window meets the
       interval from the W handshake to the B. The tracker checker already asserts that
       a reader is counted on a victim line only while its entry is valid.
     - ``rand_axi_errors``, ``lgn_tracker_chk`` (``a_reader_holder_live``)

TR-41 to TR-45 come from a later review that worked concrete cases through the
architecture text of the change. The fix of TR-41, TR-42 and TR-45 was first taken out
because ``rand_axi_errors`` then failed. That failure is TR-46, a timing gap in the
bench's reference model and not a fault of the fill slots, and the fix is back in. TR-43
and TR-44 needed no change to the RTL.

Review of the quota replay bound
--------------------------------

The fix of TR-53 marks a tracker whose lookup is replayed while its replacement result
is a replay, and issues the later lookups of its request behind two empty slots, as the
Replacement section of the architecture describes. TR-59 is the timing of the data array
request at 16 ways. The cases below come with the changes and have not been reviewed.

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 31 18

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - TR-54
     - The mark is registered at T5. If the replayed tracker reached the head of the
       wake port in the cycle the mark register held it, and the mark were read only
       from the per-tracker flags, the lookup would issue without the empty slots and
       could be replayed for its quota again.
     - hang (the bound would not hold)
     - The issue compares the wake head with the T5 mark register as well as with the
       per-tracker flags.
     - ``a_quota_replayed_spaced`` and ``a_quota_replay_once`` in every top-level test
   * - TR-55
     - The replacement unit has no output for the quota flag, so the mark is set for
       every replay whose replacement result is a replay. Requests replayed for an
       interval boundary, a replacement row written one cycle ahead or a set with no
       idle candidate are spaced as well.
     - performance
     - None. Each such request costs at most two issue slots per later lookup. With
       the mark, ``perf_quota_miss_throughput_clean`` (``make test``, 512 sets) gave
       0.281 fills per cycle against 0.282 before it, with 236 of 6,935 lookups of
       slice 0 replayed for stale quota flags. A quota flag from the replacement unit
       would limit the mark to quota replays.
     - ``perf_quota_*``, ``perf_miss_throughput_*``
   * - TR-56
     - While a marked lookup waits at the head of the wake port, a row write or the
       maintenance share may take the slot, so the wait can pass two cycles.
     - minor
     - None. No new op enters while it waits, so the row writes end with the ops already
       in the pipeline, and the maintenance share takes one slot in 16, which restarts
       the two-cycle wait once at most.
     - ``quota_replay_edge``
   * - TR-57
     - A marked lookup can still be replayed at T4 for a stale row, an ended
       allocation, an unreadable busy way or an interval boundary.
     - minor
     - None. The mark stays, so its next lookup is spaced again and cannot be replayed
       for its quota. The other replays keep the bounds of their own rules (TR-29 and
       the hazard rules of the architecture).
     - ``race_*``, ``quota_boundary_behind``
   * - TR-58
     - Several marked trackers queued in the wake port issue at one lookup in three
       cycles, and the class queue heads behind them wait.
     - performance
     - None. Marks come at the quota replay rate, and the issue rate returns to one a
       cycle once the marked lookups have gone.
     - ``perf_quota_miss_throughput_clean``
   * - TR-59
     - At 16 ways the tag pipeline alone misses its port budget by 66.3 ps from the
       tag row merge select (``merge_q[4]``) to the data array request port. The select
       spreads over the whole row, the victim's tag is picked from it by the registered
       way, and the outcome then chose the request's line, way, operation and beats.
     - timing
     - Only the request's valid bit reads the outcome. The way, operation and beats
       follow from the T4 registers, and a victim read carries the lookup's own line,
       because the data array reads only the set. The hit latency keeps 14 cycles.
       The unit then meets its budget by 24.7 ps buffered (141.9 ps unbuffered), with
       the worst path from the same select to the outcome port, and 44.2 ps to the
       request's valid bit.
     - ``a_da_with_outcome`` and ``lgn_data_array_chk`` in every top-level test,
       ``make synth-unit-lgn_tag_pipe LGN_PARAMS_lgn_tag_pipe="SETS 512"``

Review of the deeper slice proofs
---------------------------------

The slice proofs gained a busy start, a state left by 66 cycles of fixed, legal traffic
that Yosys simulates after the sweep, so that installs, failed fills, DATA and ACK
responses and a grant fall within the bound. The rows below are what the runs of that
work found in the harnesses and in the way the runs were read. None of them is a design
fault.

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 31 18

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - DP-1
     - The cut points named the data and line buffer banks with ``g_bank[*]``, which
       could have been read as a literal and left the RAMs in the model.
     - none (checked)
     - The Yosys logs show all eight RAMs cut, with the old pattern and with
       ``g_bank*``, which the tasks now use.
     - every slice task
   * - DP-2
     - The drain property took any fall of a partition's occupancy two cycles after a
       drain step against the present quota. A boundary that raised partition 0's quota
       from 0 to 16 in the cycle in which a drain step of that partition landed failed
       ``slice_busy`` in frame 8.
     - false failure
     - A step that lands next to a boundary may use the quota of either side, as an
       allocation already may. ``lgn_slice_chk`` had the same form and was changed in the
       same way.
     - ``slice_busy``, ``slice_quota``, ``lgn_slice_chk``
   * - DP-3
     - The response and flow checkers drew their symbolic pair and tracker in the reset
       cycle. Simulated through the fixed traffic they are unknown, so the state kept for
       them became a free value at the start, and ``resp_cover`` reached all four covers
       at step 0.
     - vacuous property
     - Every pair and every tracker is followed, and the response checker draws its pair
       when the neighbours open and checks only from then on.
     - ``resp_once``, ``resp_cover``, ``flow_credit``
   * - DP-4
     - The response checker allowed one request of the symbolic pair in the whole run.
       After the fixed traffic both pairs that the narrowed stimulus can send had been
       used, so ERROR and RETRY could not be reached.
     - over-constraint
     - A new request of the pair is allowed once the last one has had its response, and
       a beat is checked against the open request.
     - ``resp_cover``
   * - DP-5
     - The busy start is one concrete state, so the bounded runs from it see installs,
       failed fills and grants only near that one traffic pattern.
     - minor (claim)
     - Stated in the plan beside the symbolic start, which covers every content of the
       arrays but no install (see DP-17). Simulation carries the other states.
     - ``lgn_slice_chk``, ``lgn_slice_flow_chk``, ``lgn_slice_answer_chk``
   * - DP-6
     - An install is more than 30 cycles after its request, and the memory already
       answers in the next cycle, so a faster memory cannot bring installs within the
       bound from the symbolic start.
     - minor (claim)
     - The busy start instead. The latencies are in the plan.
     - ``slice_busy_cover``
   * - DP-7
     - Review finding 3. The cover of a partition owning a line that its counter shows
       held in the first cycle of traffic through the start assumption, and at once from
       the busy start, so it showed no occupancy update.
     - vacuous cover
     - Replaced by two covers, an occupancy that rises and one that falls while the
       counter equals the lines its partition owns. Their first form was reached in the
       first cycle again, against the harness's stale copy of the counters, so they count
       from the second cycle of traffic.
     - ``slice_cover``, ``slice_busy_cover``
   * - DP-8
     - Review finding 2. From the symbolic start the first drain step is at T4 in cycle
       10 and the drain property checks it two cycles later, past the bound of 11, so
       ``slice_quota`` never exercises it, nor the settled case after a drain.
     - vacuous property
     - Stated in the plan. A cover of a drain step that lowers an occupancy in the
       cycle where the property checks it is added from the busy start. Deepening
       ``slice_quota`` to 13 cycles was not tried, because from the symbolic start each
       further cycle has taken about twice as long as the one before.
     - ``slice_busy``, ``slice_busy_cover``
   * - DP-9
     - Review finding 4. The ownership property accepted a poisoned tag entry, while the
       plan stated that no entry has a flipped bit. A fault that wrote poison over a
       good line would have passed.
     - weak property
     - Formal flips no bit and reads no uncorrectable tag entry, so the property now
       demands the good code word for every entry.
     - ``slice_own``, ``slice_busy``
   * - DP-10
     - Review finding 10. The plan gave two cycles for a new quota to reach the
       maintenance engine, where the harness waits three.
     - minor (claim)
     - Plan text corrected.
     - ``slice_quota``
   * - DP-11
     - Review finding 5. The narrowing of stored tags and owners at the symbolic start
       applies to every entry, valid or not, with no counterpart in the idle checker,
       while the plan called the owners of invalid ways free.
     - minor (claim)
     - Plan text corrected. The narrowing removes no state that the narrowed traffic
       can reach.
     - ``slice_own``, ``slice_quota``, ``slice_cover``
   * - DP-12
     - Review finding 8. The data reads and decoder outputs are cut before the fixed
       traffic is simulated, so the busy start is not one state. Flops fed by the unknown
       values start free.
     - minor (claim)
     - Plan text corrected. This adds states and removes none. The affected flops were
       not listed.
     - every task from the busy start
   * - DP-13
     - Review finding 6. The idle checker, whose predicates are the symbolic start, had
       only run at 512 sets and never at the proof's 4 sets, 4 ways and 9 trackers.
     - unchecked assumption
     - The checker's assertions became immediate so that Yosys reads them, and the
       busy slice tasks instance it with its assumptions off. It is checked at the idle
       points of the fixed traffic and of the bounded run. The response and flow tasks
       leave it out to stay within the processor time of ``make formal``.
     - ``slice_busy``, ``slice_busy_cover``
   * - DP-14
     - Review finding 11. The response harness forbade the acceptance of a second
       request of the symbolic pair, which involves the slice's ready, so a held offer
       that the slice took cut the trace off.
     - over-constraint
     - The assumption now forbids the offer itself.
     - ``resp_once``, ``resp_cover``
   * - DP-15
     - Review finding 9. The hit and miss counters were cut because only a counter read
       sees them, with no record of their fan-out.
     - none (checked)
     - The cut matched nothing, because Yosys removes both counters from the prepared
       model as nothing that a property sees reads them. The script now asserts that
       they are absent, and the cut is gone.
     - every slice, response and flow task
   * - DP-16
     - Review finding 12. Both data checks of the flush harness are vacuous.
     - none (stated)
     - Already a known issue in the plan, with no cover reached.
     - ``flush_data``, ``flush_cover``
   * - DP-17
     - Review finding 1. The symbolic start frees only the arrays and the occupancy.
       Idle states with an occupancy above a quota that is no longer drained, a paused
       walk, set quota flags or other way masks and stash settings are outside it.
     - stated limit
     - Stated in the plan. Freeing them needs predicates on flags and slack at idle
       points and a longer solve, which did not fit this round.
     - ``slice_busy`` in part, simulation
   * - DP-18
     - Review finding 7. The environment assumptions are not checked on the script's
       outputs during the fixed traffic, so the busy start is reachable by construction
       only. Whether the first request in cycle 12 meets the sweep rule was not decided.
     - stated limit
     - Stated in the plan. Asserting the environment conditions on the script while
       the neighbours are closed was not done.
     - none

Review of the drain decision and the replay mark
------------------------------------------------

A later review worked concrete cases through the text of the drain decision at T3, the
quota replay mark and the fill slots. The rows below are its findings on the drain and
the mark. Its findings on the fill slots and the withhold have their own section.

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 31 18

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - RV-20
     - D has quota 100 and occupancy 102. Software sets the quota to 102 and writes
       ``CMD`` to end the interval. A drain step at T3 in the boundary cycle sees slack 2
       against the old quota and evicts at T4, when the new quota is active, so D ends at
       101 (review finding 2).
     - quota rule (one extra eviction, no data lost)
     - The specification now lets a drain step that lands in the cycle of a boundary
       leave the occupancy at the quota on either side of it, as an allocation already
       may, and ``a_drain_above_quota`` checks exactly that. A step decided on the old
       quota is not wrong under either quota.
     - ``lgn_slice_chk`` (``a_drain_above_quota``), ``slice_busy``
   * - RV-21
     - The mark is set for every replay whose replacement result is a replay, so a
       second miss to a set that the miss ahead of it wrote one cycle earlier is marked
       and its later lookups cost two issue slots each (review finding 6).
     - performance
     - None yet, as TR-55. The replacement unit has the stale-quota term, but not as an
       output. The cost was measured only with quota replays
       (``perf_quota_miss_throughput_clean``), and the miss throughput tests without
       quotas keep their targets.
     - ``perf_miss_throughput_*``, ``perf_quota_*``
   * - RV-22
     - A drain step revisited with MT_BUSY and its own tracker as the link: the text did
       not say when the engine issues it again, and a reading that waits for an end of
       allocation would never issue it (review finding 7). Traffic that keeps other
       partitions' misses at the partition's slack edge could also revisit one step
       without end (QD-8).
     - hang (in one reading)
     - The engine issues a revisit when its linked tracker holds no allocation, which the
       step's own tracker never does, so the step is ready at once. The engine marks every
       step it issues from its revisit queue, and the tag issue sends a marked drain step
       only behind two empty slots, so it is decided on exact occupancy.
     - ``lgn_tag_pipe_chk`` (``a_drain_revisit_spaced``), ``quota_drain_victims``,
       ``quota_drain_beside_miss``, ``ecc_drain_over_quota``
   * - RV-23
     - A row write in the issue register or T1 while a marked lookup waits: the text did
       not say whether it counts as occupying a slot (review finding 10).
     - documentation
     - A row write does not count. It takes the T0 slot of the RAMs but enters neither
       the issue register nor T1, and it changes no occupancy, so the flags the marked
       lookup reads stay exact.
     - ``a_quota_replayed_spaced``

Review of the fill slots and the withhold
-----------------------------------------

The trackers send fills through two slots, one per set parity, the data array takes an
op only outside the bank claim of the op entering T4, and a fill refused for 16 cycles
raises a registered withhold flag that stops the tag pipeline's issue. The rows below
answer the review of that change. We checked each case against the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 31 18

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - RV-10
     - Review finding 1. A miss at T4 decides its row write, and the withhold flag rises
       in the next cycle. If the flag held back the row write, the T0 address register
       would lose it, the old tag would stay over the fill's data and a later hit would
       return the wrong line.
     - none in the RTL (text unclear)
     - The row write bypasses the issue arbiter, so neither the withhold nor the full
       flag holds it back. The architecture now says that both flags stop only new
       operations and why a decided row write always issues.
     - text only
   * - RV-11
     - Review finding 3. One-beat read hits to even sets every cycle claim banks 0 and 2
       in every T4, so an even scrub read never fits. Only fill slots counted refusals,
       so the scrub read had no bound and ``SCRUB.PERIOD`` was not met while the hits
       lasted.
     - performance
     - The data array counts the cycles in which the scrub read is refused and raises
       its full flag after 16 of them until the read enters. The bound is 80 cycles, as
       for a fill, and the architecture gives the budget.
     - ``a_scrub_refuse_bound`` and ``a_full_flag`` in ``lgn_data_array_chk``, and the
       scrub flood of the ``data_array`` unit tests. ``data_array_random_1`` fails it on
       the RTL before the change (one scrub read in 3000 cycles).
   * - RV-12
     - Review finding 4. If the maintenance share were served through a withhold, a
       clean, invalidate or drain step could claim the banks of the waiting fill and
       push its victim read into them. The interface also said that requests keep 14
       slots in 16, which is false while the flag is high.
     - none in the RTL (text unclear)
     - The issue arbiter serves nothing while a flag is high. The share's count keeps
       running and stops at its limit, so the engine takes the first slot after the
       flag falls. Both documents now count only cycles in which the pipeline can
       issue. The maintenance wait property of ``lgn_tag_pipe_chk`` counted the cycles of a
       fill's withhold and could fail when a withhold outlasted 16 cycles while a step
       waited. It now skips those cycles, and allows two more for a revisited drain
       step that waits for the slots ahead of it to empty.
     - ``lgn_tag_pipe_chk`` (``a_maint_share``) in every top-level test
   * - RV-13
     - Review finding 5. A read served from the write-back buffer returns the dirty
       data, the B then reports an error, and a later read misses and returns memory's
       data. This contradicts the visibility rule of the response channel and serial
       order.
     - none in the RTL (text contradiction)
     - The response channel and the ordering table now state this exception, and say
       memory's data rather than an older copy, because memory may or may not have
       taken the failed write.
     - text only, ``rand_axi_errors`` run once after the change
   * - RV-14
     - Review finding 8. The turns among waiting ops could be read as one rotation or as
       two levels. With two levels an even fill can lose three turns (scrub read, odd
       fill, scrub read), where the budget counted two.
     - none in the RTL (budget short by one cycle and two queue entries)
     - The architecture names the two-level round-robin and counts three turns for a
       fill and one for a scrub read, with the queue entry that each turn can add. The
       sums are 76 and 74 cycles, inside the 80 that the checkers assert.
     - ``a_fill_refuse_bound`` in ``lgn_tracker_chk``, ``a_scrub_refuse_bound`` in
       ``lgn_data_array_chk``
   * - RV-15
     - Review finding 9. The budget said the queues drain to eight or fewer entries,
       which is the fit rule only for a queue of 17 entries.
     - none (wording)
     - The budget now says nine or more free entries and gives the depth of 16.
     - text only

Review of the proof start states
--------------------------------

The slice tasks start from one of three states after the reset sweep: the warm start,
the symbolic idle start, whose tag and replacement rows and occupancy counters are free
under the predicates of ``lgn_slice_start_chk``, and the busy start, which Yosys reaches
by simulating 66 cycles of fixed traffic. We read ``formal/slice`` (all but the flush
harness), ``lgn_slice_start_chk`` and the RTL that they constrain, simulated the busy
start in Yosys with a waveform, and checked each finding against the RTL and the
interface. Every slice task except the flush tasks was run again on this version after
the fixes, one at a time and once more in a full run of ``formal/run_formal.sh``, and
every one passed. None of the rows is a design fault.

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 31 18

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - PS-1
     - The environment rules were not checked on the fixed traffic of the busy start
       (DP-18), so its state was legal by construction only, and whether the first
       request in cycle 12 met the sweep rule was not decided.
     - unchecked assumption
     - ``lgn_slice_env_fv`` asserts each rule while the fixed traffic drives the
       neighbours and assumes it afterwards, so ``sim -assert`` checks the script in all
       78 simulated cycles. The script meets every rule. The sweep is done in cycle 5 and
       the rule sees it in cycle 6, before the first request.
     - the simulation of every task from the busy start
   * - PS-2
     - The decode rule and the one-port rule of the request channel held in every cycle,
       valid or not. The distributor's slice register keeps its last transfer, whose
       decode matches its fields, so the rules are true of ``lgn_dist``. But they bound
       an idle payload that the slice should not read, and asserted on the fixed traffic
       they failed on the free payload of the warm cycles.
     - minor
     - Both rules apply only with valid, as ``a_header_decode`` and ``a_beats_together``
       in ``lgn_ingress_chk`` state them. Every task passes with the rules narrowed so.
     - every slice task
   * - PS-3
     - The scrubber was off in the narrowed tasks (FR-12, open) because it changes no tag
       entry. A scrub step also takes a maintenance tracker and a tag pipeline slot and
       reads two data beats, and 16 refused scrub reads stop the tag pipeline, so it
       changes how lookups and allocations interleave.
     - over-constraint
     - ``slice_own`` and ``slice_cover`` leave the period free below 16. The scrub
       counter starts at zero after the sweep, so a longer period has no step within the
       bound, and a cover shows a scrub step at T4 in step 8. From the busy start the same
       cover was not reached within 10 cycles, so the busy tasks keep the scrubber off.
       ``slice_quota`` and the response tasks keep it off as well, because ``slice_own``
       took 216 s of processor time with it against 131 s before.
     - ``slice_own``, ``slice_cover``
   * - PS-4
     - The plan said that ``slice_busy`` checks the idle-point assertions at the idle
       points of the fixed traffic and of the bounded run. The fixed traffic has two, in
       cycles 11 and 52, and the first sees the empty arrays of the sweep. The bounded
       run has none, because the read miss of cycle 74 holds its tracker until about
       cycle 109.
     - vacuous property (in the bound)
     - Plan corrected. A cover run of the ``slice_busy`` harness with a cover of an
       idle-point check did not reach it in 10 cycles. At proof size the predicates are
       checked at one idle point with lines stored, and simulation at 512 sets carries
       the rest.
     - ``lgn_slice_start_chk`` in the top-level benches
   * - PS-5
     - The covers of ``slice_busy_cover`` were reached with the neighbours idle. Their
       traces carry no free request, R or B beat or command, and only the cover of a
       drain step that lowers an occupancy uses an interval end. The install, failed
       fill, eviction and drain steps that they show are the fixed traffic's own, and so
       are the ACK and DATA of ``resp_cover`` (the script's write of port 1, rid 1 and
       read of port 0, rid 0).
     - vacuous cover (claim)
     - Plan states that these covers show that the assertions see those events, not that
       free traffic reaches them within the bound. A hit cover from the busy start,
       reached at step 8, now shows a free request meeting a line that the fixed traffic
       left.
     - ``slice_busy_cover``, ``resp_cover``
   * - PS-6
     - The flops that start free after the busy simulation, because they take unknown
       values from the cut reads, were not listed (DP-12). Yosys also skips an
       assertion whose enable is unknown in the simulation.
     - none (checked)
     - Listed from a waveform of the simulation of ``slice_busy``: FIFO storage never
       written, the read-stage registers of the data banks, the read registers of both
       RAMs, the second fill stage and unused reader flags of the line buffer, its
       victim-done tracker register and the data of the response hold register. Each is
       data or sits behind a valid flag with a known value. In every simulated cycle the
       only unknown flops of the harness and checkers were the payload copies of the
       environment (and the header copy of the flow checker) before their first
       transfer, each read only behind a valid flag with a known value, so no assertion
       was skipped. The simulations of ``resp_once`` and ``flow_credit`` leave the same
       slice flops free and every checker flop known at the end, apart from the symbolic
       pair, which is drawn when the neighbours open.
     - ``slice_busy``
   * - PS-7
     - The symbolic start keeps the learning state of ``lgn_repl_part`` at reset: every
       PHG at 15, no thrashing partition and no hit or miss in the interval. The plan did
       not say so.
     - minor (claim)
     - None. A way's key is its owner's PHG less its HG plus 15 and the HG fields are
       free at the start, so every order of the keys can occur at the first choices.
       Other PHG values need a boundary, which ``CMD.END_INTERVAL`` can give in any
       cycle. Plan states it beside DP-17.
     - ``slice_own``, ``slice_cover``
   * - PS-8
     - Four environment rules have no assertion in simulation: R and B held until taken,
       a maintenance command held until done with its fields legal, a counter selection
       held until its answer, and nothing offered in reset. The bench memory, the
       register block's refusal and its APB wait states give them by construction.
     - unchecked assumption
     - Open. The plan names the assertion of every other rule. The four belong to the
       bench memory and ``lgn_regs_chk``.
     - none
   * - PS-9
     - The response harness forbids a second request of the symbolic pair while one is
       open, which the interface allows. With the narrowed rid of 0 the symbolic port then
       has one request in flight at a time after the fixed traffic whenever the pair has
       rid 0.
     - over-constraint (stated)
     - None. The check cannot tell apart the beats of two open requests of one pair.
       Plan states it. ``lgn_slice_answer_chk`` counts open requests per pair in
       simulation.
     - ``lgn_slice_answer_chk``
   * - PS-10
     - The plan gave the late requests of the fixed traffic as 28 and 16 cycles before its
       end. The waveform shows them in cycles 52 to 59 and 74 and 75, that is 26 to 19
       and 4 and 3 cycles before the end.
     - none (wording)
     - Plan text corrected.
     - text only
   * - PS-11
     - A maintenance command written during the reset sweep, which starts when the sweep
       ends, configuration written during the sweep and a reset under traffic are outside
       every slice task. The neighbours stay idle for the 12 warm cycles and the harness
       resets once.
     - stated limit
     - None. The warm cycles are simulated with fixed inputs, so a command in them would
       add one concrete case. The plan states the limit.
     - ``maint_first_cycle``, ``reset_first_cycle``, ``rand_reset``,
       ``maint_reset_mid_walk``
   * - PS-12
     - No response check sees a DATA or ACK to a request sent after the fixed traffic.
       A cover run of ``resp_cover`` with a DATA and an ACK cover for a request whose
       header was taken after the neighbours opened reached neither in 12 cycles. Free
       requests were shown to get ERROR and RETRY only.
     - vacuous property (in part)
     - None within the bound. ``resp_once`` checks no phantom or duplicate beat for the
       DATA and ACK of the fixed traffic's requests only. The plan says so, and
       ``lgn_slice_answer_chk`` carries the check in simulation.
     - ``lgn_slice_answer_chk``

Review of the response turns and the claim at the port
------------------------------------------------------

Two changes were written into the architecture and the interface specification before
their RTL: the slice response unit's source turns with the withhold of hit reservations
for a waiting source, and the claim of a reservation at the handshake of the credited
request with the time-out counted from the grant pulse. A reviewer with no part in them
worked cases through the plan cycle by cycle, from the requirements and the two
documents alone.

.. list-table::
   :header-rows: 1
   :widths: 6 34 11 31 18

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - RC-1
     - A credited handshake in interface cycle 4095 is claimed in the cycle in which the
       time-out match of its slot is made from flops that still show the slot
       unclaimed. The slot is then returned while the request is admitted on it, so the
       pool counts one tracker more than exists and a spurious time-out is logged.
     - data corruption
     - A claim that takes the slot in the match cycle drops the due match, so the
       reservation is used and not returned. The architecture states both edge cycles.
     - ``rsv_timeout_port`` (handshakes 4087 to 4100 after the pulse)
   * - RC-2
     - A handshake in interface cycle 4096 is claimed in the cycle in which the pair's
       only slot falls due. The plan said only that such a claim takes the pair's second
       slot, and a claim counted from the pair's claimable count would succeed.
     - unspecified behaviour
     - The claim sees its pair's count less the due slot and fails, so the request gets
       ERROR with ``ERR_REQ_CREDIT`` and the time-out is logged.
     - ``rsv_timeout_port``
   * - RC-3
     - A port that takes two-beat hits from all eight slices pops its queue in one
       slice only on that slice's turns, so an ERROR written there leaves about 98
       cycles after its request with the port ready in every cycle. The counted bounds
       leave out the cycles in which the distributor serves other slices, but the
       interface's 64 + S did not.
     - bound broken
     - RETRY and ERROR leave the slice through one refusal FIFO per port beside the
       response queues, and the distributor takes a port's refusal ahead of its data
       between responses, so neither waits for the port's other responses or for other
       ports. The interface bound stays 64 + S.
     - ``rsp_fairness_full_line``, ``rsp_fairness_one_beat`` (P = 0)
   * - RC-4
     - The state table let a port leave the hit turn without a reservation when a
       source waited again, against the text. With a steady supply of ACK and RETRY and
       the T0 slot taken by higher-priority ops, a read could wait without bound.
     - unspecified behaviour
     - The hit turn ends only with a reservation of the port. The RTL already did so,
       the table is corrected and the queue checker asserts it (``a_turn_kept``,
       ``a_turn_taken``).
     - checker assertions in every top-level test
