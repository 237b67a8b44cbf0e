Logone-LLC architecture
=======================

The cache is eight identical slices behind one distributor (``lgn_dist``), with one
register block (``lgn_regs``) on APB4. Everything runs on one 450 MHz clock and one
reset, released through ``lgn_rst_sync``. A slice holds SETS sets of 16 ways of 64-byte
lines, 2 MiB at the default 2048 sets. The layout build uses 512 sets. What is seen at
the ports is specified in the interface document, and this note describes how we build
it.

Units
-----

.. code-block:: text

    ports ─> dist ─> ingress ─> class queues ─> tag pipeline <─ maintenance, scrub, drain
                       │ retry, grant, error       │ tag RAM, repl RAM, tracker CAM
                       v                           v
    ports <─ dist <─ slice response <─ data array <─ hit       trackers ─> AXI master ─> memory
                       ^                           miss ─────────^    │         │
                       └──────── line buffer (fill and write-back) <──┘<────────┘

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Unit
     - Module
     - Job
   * - Distributor
     - ``lgn_dist``, ``lgn_dist_rsp``
     - port registers, slice hash, per-slice round-robin over port heads, per-port
       round-robin over the slices for responses, grant fan-out
   * - Ingress
     - ``lgn_ingress``, ``lgn_ingress_credit``
     - legality checks, tracker admission, retry and credit, class queues, write beats
       into the line buffer
   * - Tag pipeline
     - ``lgn_tag_pipe``, ``lgn_tag_issue``, ``lgn_tag_check``, ``lgn_tag_outcome``
     - issue arbitration, one lookup per cycle, SECDED on tags, set hazards, outcome
   * - Replacement
     - ``lgn_repl``, ``lgn_repl_part``, ``lgn_repl_victim``
     - replacement RAM read-modify-write with same-set bypass, parity, victim choice,
       hit-gap learning, intervals, way masks, quotas, occupancy, counters
   * - Trackers
     - ``lgn_tracker``, ``lgn_tracker_entry``, ``lgn_tracker_cam``, ``lgn_tracker_age``,
       ``lgn_tracker_slot``, ``lgn_tracker_issue``, ``lgn_tracker_err``
     - 64 trackers, address CAM, same-line chains, set waiters, wake-up, memory
       request scheduling
   * - Data array
     - ``lgn_data_array``, ``lgn_data_bank``
     - four banks of 288-bit entries, SECDED per 64 bits, read-modify-write, poison
   * - Line buffer
     - ``lgn_line_buffer``
     - request line and victim line per tracker, fill merge, responses from lines in
       flight
   * - AXI master
     - ``lgn_axi_master``
     - AR, AW and W issue, R and B return, ID and beat checks, error responses
   * - Maintenance
     - ``lgn_maint``
     - reset sweep, clean and invalidate walks, quota drain, patrol scrub
   * - Slice response
     - ``lgn_slice_resp``
     - one response queue per port, reservation of hit response space
   * - Registers
     - ``lgn_regs``, ``lgn_regs_err``
     - APB4, pending configuration, error records, interrupts, counter access

Shared pieces live in ``rtl/lib``: the package, SECDED encoder and decoder, FIFOs,
round-robin arbiters, the reset synchronizer, and the RAM wrappers (single-port and
one-read-one-write), which map to ASAP7 macros in synthesis and to behavioral models
with bit-flip injection in simulation.

Life of a request
-----------------

The distributor buffers each port in a three-entry queue, hashes the header's address
and arbitrates per slice among the port heads that target it. No legal request has more
than two transfers, so the distributor passes at most the first two transfers of a
request to its slice and accepts and drops the rest up to ``last``, at one a cycle and
without waiting for queue space. A long request therefore costs its slice no more
cycles than a legal one. A header competes only once its second transfer, if it has
one, is queued behind it, so a request's transfers stay together and a port that
stalls between them never holds a slice. A slice takes at most one transfer per cycle.

The distributor also decodes each port head (opcode, partition, range end, line
crossing and whether a write touches both beats) and registers the decode with the
transfer, so that the slice's checks start from flops. This keeps the range adder off
the slice's input path, on which the wire from the distributor takes 30% of the period.

The ingress ends a request at ``last`` or at its second transfer and checks it in the
cycle of that transfer. A second transfer without ``last`` stands for a request of
three or more transfers. An illegal request, and a legal one whose transfer count is
not the expected one (one for a read, one per touched beat for a write or stash), is
answered with ERROR on the spot and takes no tracker. A legal one gets a free tracker,
its write beats go into the tracker's request line, and the tracker index is pushed
into its class queue after the last beat.

Admission must not wait on the trackers' class counts, which include the allocations
up to the previous cycle. The credit block computes the spare trackers of each pool a
cycle ahead and takes off the allocation and the grant of the previous cycle, so the
request only selects among registered compares. A reservation that times out is picked
from flops as well, and it waits a cycle when its port and class use a reservation in
the same cycle.

The tag pipeline issues one operation per cycle. Its sources, from the highest
priority: tag row writes, woken trackers, the two class queue heads in round-robin,
and the maintenance engine, which gets at least one slot in 16 while it has work. The
tag RAM is single-port and its macros have no write mask, so every tag row write (a new
line, a dirty bit, a correction, an invalidation) is a whole row, built from the
corrected row that the operation read, and takes an issue slot of its own.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - T0
     - issue, set index to the tag RAM and the replacement RAM, line address to the CAM,
       response space reserved for a read
   * - T1
     - RAM reads
   * - T2
     - SECDED correction of the 16 tag entries, forwarding of same-set writes, tag
       compare, CAM result
   * - T3
     - hit way, busy ways, per-way victim keys
   * - T4
     - victim choice, outcome, replacement update, tracker update, data array request

Outcomes at T4 are read hit, write hit, miss (victim allocated), parked (joined the
chain of a tracker holding the line), set wait, no allocation, hit on a victim line,
wait for a victim's write response, and replay. A miss rewrites the victim's tag entry
at once with the new tag and owner, and a dirty victim is read into the tracker's
victim line and written back. A read or partial write issues an AXI read, and the fill
lands in the request line under the write strobes. The merged line is written into the
data array, the requested beats are returned from the line buffer, and the chain behind
the tracker is woken. The tracker then sends an install op through the wake port, which
checks the way's tag entry against the allocation and ends the allocation at its
outcome. A miss therefore takes two issue slots and one row write.

A tracker is free again when its response has been handed to the slice response unit,
its install op has had its outcome, its memory write has had its B, no other tracker
still has to read its victim line, and its AXI error event, if it has one, has been
sent. A B is registered as a one-hot
vector before it reaches the 64 entries, so a victim entry lasts until one cycle after
its B. A failed read or write holds its tracker for one more cycle, in which the line
address is read for the error event. A BRESP and an RRESP error of the same cycle leave
as one event that counts both, so no event waits and the AXI channels never wait for
the records.

Hazards and forwarding
----------------------

These rules are what keep two operations on one line or one set from corrupting data
or hanging.

- CAM entries are made at the T4 outcome, never at acceptance. A tracker holds its line
  address while its fill or memory write is outstanding or while it is parked, and its
  victim address from victim choice to the write-back's B. Hits never enter the CAM, so
  hot-line reads never wait on each other.
- The CAM compares at T1 against the tracker state left by the outcome of the
  operation's T0 cycle, so its answer at T2 reflects every outcome up to that cycle. The
  tag pipeline forwards the outcomes of the three cycles after T0 itself (at T2, at T3
  and into T4), and an operation whose inputs went stale is replayed in order: a replay
  goes behind the chain tail that the tracker knows at T4, which includes the outcomes
  forwarded after the CAM answer.
- A set-waiting tracker enters the CAM at its T4 outcome and keeps the entry through
  every reissue, so a later request to its line chains behind it rather than
  overtaking it. A reissue ignores its own entry.
- When a tracker is told to wait on a link whose entry has ended since the lookup, it
  reissues at once instead of waiting for a wake that will not come. A parked tracker
  wakes one cycle after its link's entry ends, and no tracker can join behind an entry
  in its last cycle, so no wake is missed.
- Busy ways (an allocation in flight) never hit, are never victims, and are skipped by
  maintenance and scrubbing. The busy-way test at T4 uses the tracker state of that
  cycle, and every end of an allocation wakes its set, oldest waiter first. A set
  waiter's age is the cycle of its set-wait outcome, so a waiter that is woken and waits
  again goes behind every waiter already in its set.
- An allocation ends at the outcome of its install op, not when the fill is written into
  the data array. Until then its way is busy and its tracker is held, so a tag entry
  that became uncorrectable after the miss is still rebuilt from the tracker, either by
  a lookup of the set or by the install itself. An install rewrites its entry only when
  the entry read differs from the allocation, so a clean install takes one issue slot
  and no row write. It changes neither the replacement state nor the occupancy. A lookup
  of the line within three cycles behind an install that did rewrite the entry is
  answered parked and reissues.
- The replacement unit keeps its own same-set bypass. A miss whose victim keys (formed
  at T3) could be stale because the previous operation changed the same row, an
  interval ended, or a quota status changed, is replayed.
- No AXI read or write is issued for a line while a write-back of it is chosen or
  outstanding. A read that finds the line in the victim buffer is served from there,
  and a write waits for the B and then misses.
- A victim line stays in its tracker until every reader that matched it has taken its
  data.
- Accesses to one data array entry are performed in arrival order, and a correction is
  an atomic read, correct and write inside the bank.

Ordering
--------

Class queues are FIFOs and every same-line conflict goes through a CAM chain, so
requests of one port and class to one line complete in acceptance order. Between
classes or ports the order is free, and each request sees the effects of every request
before it in tag pipeline order. Reads and writes sit in separate class queues so that
a read can never park behind a write that parks behind it.

Replacement
-----------

The replacement RAM is one-read-one-write, read at T0 and written after T4 by every
operation. A row holds, per way, valid, HG, owner and a parity bit, and the set's
partition recency list with one parity bit per 16 bits (228 bits). Valid and owner are
also in the tag entry, so a parity error can be repaired from the tags and occupancy
never depends on one array alone.

The 16-way victim choice does not fit one cycle as a comparator tree (about 30 gate
levels). T3 builds a key per way (rule, remaining life, recency rank) and T4 compares
all pairs and reduces. Per-partition state (PHG, sPHG, flags, thrash state, occupancy,
active configuration) is in flops, 16 entries per slice.

Data array and line buffer
--------------------------

The data array has four banks of single-port macros with 288-bit entries. Beat b of a
line in set s sits in bank 2b + s[0], so the two beats of a line are in different banks
and consecutive sets alternate. Each bank has its own queue. A partial write is a
read-modify-write inside the bank, because the macros have no write mask.

The line buffer gives each tracker a request line and a victim line in
one-read-one-write RAMs, banked by line kind and beat. Fills, victim reads, write-backs
and responses need about one write and one and a half reads a cycle under dirty
misses, which a single macro could not give, and flops would cost about 70,000 cells
that do not shrink with the set count. Data and strobes carry SECDED.

Memories
--------

The RAM wrappers tile each array over the ASAP7 macro that gives the smallest area with
a fixed cost per macro (``lgn_macro_pkg``). The counts below follow from that rule.

.. list-table::
   :header-rows: 1
   :widths: 14 8 22 28 28

   * - Array
     - Ports
     - Rows x bits
     - Macros at 2048 sets
     - Macros at 512 sets
   * - tag
     - single
     - SETS x 768 (800 at 512 sets)
     - 20 fakeram7_2048x39
     - 8 fakeram7_256x256
   * - replacement
     - 1R1W
     - SETS x 228
     - 64 fakeregfile_128x64
     - 16 fakeregfile_128x64
   * - data, per bank
     - single
     - 8 SETS x 288
     - 64 fakeram7_2048x39
     - 16 fakeram7_2048x39
   * - line buffer, per bank
     - 1R1W
     - 64 x 327
     - 6 fakeregfile_64x64
     - 6 fakeregfile_64x64

At 2048 sets a slice stores 1.6 Mbit of tags, 467 Kbit of replacement state, 18.9 Mbit
of data and 84 Kbit of line buffer, about 21.0 Mbit in all. At 512 sets it stores
about 5.3 Mbit. The data array and line buffer have four banks each. Everything else,
including the trackers, the CAM and the response queues, is in flops.

Hit latency
-----------

A read hit is counted from its header handshake on the port (cycle 0) to its first DATA
beat on the port. Each row below is one register stage of an unloaded slice, and the
cycle in which the step ends is given.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Step
     - Cycles
     - Ends in cycle
   * - distributor port buffer
     - 1
     - 1
   * - slice arbitration and the slice output register
     - 1
     - 2
   * - ingress check, tracker allocation and the read class queue
     - 1
     - 3
   * - issue arbitration, attribute lookup and the issue register
     - 1
     - 4
   * - tag pipeline, T0 (tag RAM read) to T4 (outcome and data array request)
     - 4
     - 8
   * - bank queue
     - 1
     - 9
   * - bank issue into the registered macro request
     - 1
     - 10
   * - SRAM read
     - 1
     - 11
   * - SECDED correction and the bank's hit queue
     - 1
     - 12
   * - in-order hit return into the slice response queue
     - 1
     - 13
   * - response arbitration and the port output buffer
     - 1
     - 14
   * - total (the specification's limit is 16)
     - 14
     -

Both beats of a two-beat read are read by their banks in the same cycles, so the second
beat follows the first without a gap. ``perf_hit_latency`` (``make test``, 2048 sets)
measures 14 cycles for every port, slice and read shape, which matches the table.

Bandwidth and miss throughput
-----------------------------

- Hits. The tag pipeline takes one operation per cycle, and a 2-beat read needs one
  lookup every two cycles. The data array and the slice response path move one beat a
  cycle. A read hit holds its tracker for about 14 cycles, so full-rate hits need about
  seven trackers. Each slice keeps one response queue per port, and every port of the
  distributor picks its own slice round-robin and stays with it to the last beat of a
  response. A slice can therefore hand beats to several ports in one cycle. A single
  queue per slice would cap the return side near 62% of a beat per port, and a
  one-to-one matching of slices to ports, which we built first, near 83% (measured by
  ``perf_hit_bandwidth_uniform``, ``make test``).
- Misses. With 160-cycle memory latency a fill holds one of 48 read slots for about
  165 cycles, which gives 0.29 fills a cycle against the 0.25 needed. A miss holds its
  tracker for about 190 cycles, and reads can use 58 trackers (64 less the write and
  maintenance reserves), which gives 0.30. Each miss costs two tag slots (lookup and
  row write), two bank writes and at most three response transfers (two DATA beats
  and a RETRY), and its grant goes on a sideband without ready.

Reset
-----

One reset domain covers the block, its requesters and its memory fabric, because a
response to a request from before a reset could otherwise be matched to a new request
with the same ID. After reset each slice's maintenance engine sweeps the tag and
replacement rows through the tag pipeline, one set a cycle, and the distributor keeps
every port's ready low until all slices have finished.
