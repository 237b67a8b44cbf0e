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
       round-robin over the slices for responses and for refusals, grant fan-out,
       reservation claims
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
     - ``lgn_slice_resp``, ``lgn_slice_resp_ctrl``, ``lgn_slice_resp_queue``
     - one response queue per port, reservation of hit response space, source turns
       and the withhold of reservations for a waiting source
   * - Registers
     - ``lgn_regs``, ``lgn_regs_err``
     - APB4, pending configuration, error records, interrupts, counter access

Shared pieces live in ``rtl/lib``: the package, SECDED encoder and decoder, FIFOs,
round-robin arbiters, the reset synchronizer, the error-event merge (``lgn_err_merge``)
that the data array and the line buffer use, and the RAM wrappers (single-port and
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

The slice keeps its ready high after the start-up sweep except for one cycle that it
gives to maintenance. The maintenance engine takes the tracker allocation port in any
cycle in which no request completes, such as an idle cycle or the first transfer of a
two-transfer request. When requests have completed in two cycles
in a row while it waited, the ingress drops ready for the next cycle, so requests lose
at most one cycle in three to maintenance. Write beats wait in a two-entry queue in
front of the line buffer's write port, which writes one beat a cycle. A two-transfer
write adds both beats in the cycle of its second transfer, after a cycle that added
none, so two entries never overflow and a write costs the slice no idle cycle.

A header at the head of its port queue is therefore in its slice register after at most
one round of the slice's round-robin, in which each other port sends one request of at
most two transfers and maintenance takes at most one cycle in three. A header has at
most two transfers ahead of it in its port queue when its handshake completes, so it
waits for at most three such rounds. This request path is part of the 64 + S cycles of
a refusal.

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
into its class queue after the last beat. Each class queue keeps its oldest tracker in a
head register in front of a FIFO, so the issue arbiter and the tracker attribute lookup
start from flops. A tracker pushed into an empty queue is its head in the next cycle.

Admission must not wait on the trackers' class counts, which include the allocations up
to the previous cycle. The credit block computes the spare trackers of each pool a cycle
ahead, as registered compares against one to four. In the same cycle it works out from
the counts, for every pool, whether an allocation or a grant into any pool would take a
tracker that pool could have. That is the case unless it goes into another pool's
reserve that the counts show short. The late allocation and grant only select among
these, and the result is registered as one bit each per pool. In the next cycle these
two bits pick the compare that each pool reads. The grant reads it first, and a request
and a maintenance step read it one step further when the grant fires, so the late
request only selects. Grant, requests and maintenance thus see the same trackers, and a
released tracker reaches them all in the same cycle, where the grant takes it for a
class with credits owed.

A reservation is claimed at the port, because a credited request can wait in the
distributor for any time behind other ports or while the slice is not ready. At the
handshake of a credited header the distributor takes the slice from the hash that it
already computes for the port queue and the class from the opcode, and registers one
claim bit per slice, port and class. The slice sees the claim one cycle after the
handshake, and the request comes one cycle later at the earliest. All the times below
are counted on the one clock from the grant decision in the credit block (cycle F).

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Event
     - Cycle
   * - grant decision, the reservation counts in the pool
     - F
   * - grant pulse at the port (interface cycle 0)
     - F + 2
   * - reservation can be claimed
     - F + 3
   * - claim of a handshake in interface cycle k
     - F + 3 + k
   * - last claim that keeps the reservation (k = 4095)
     - F + 4098
   * - time-out, the reservation returns to the pool and is logged
     - F + 4099

The credit block keeps every unclaimed reservation in a slot with its pair, its place
in the pair's grant order and the cycle of its grant decision. The grant vector is
registered once more to give the pulse cycle, and a pair's count of claimable
reservations rises there, so a handshake before the pulse finds none. A claim takes
the oldest claimable slot of its pair and frees it. Its result, one bit, joins a queue
per port and class, and the credited request takes the head of its queue when it
arrives, which is then all that its outcome reads. A claimed reservation is used (also
by a request that gets ERROR for another reason), and a failed claim gives
``ERR_REQ_CREDIT``. The reservation stays in the pool counts from the grant decision
until the request arrives or the reservation times out. The queue has four entries,
because one port holds at most four credited headers between its handshake and the
ingress: three in its distributor queue and one in the slice register or the ingress
header register.

A slot falls due at F + 4099. The match against the cycle counter is made in
F + 4098 from flops and registered with the slot's pair, and the registered slot is
returned in F + 4099 without a condition. Grants come at most one a cycle, so at most
one slot is due in a cycle and time-outs never wait. A due slot is the oldest unclaimed
one of its pair, which gives the two cycles at the edge of the window:

- A claim of the pair in F + 4098 (interface cycle 4095) takes the matched slot, and
  the match is then not registered, so the reservation is used and not returned.
- A claim of the pair in F + 4099 (interface cycle 4096) sees the pair's claimable
  count less the due slot. It takes the pair's second slot when there is one, and it
  fails when the due slot was the only one.

The cycle counter has 13 bits, which covers the 4099 cycles of a slot's life.

The tag pipeline issues one operation per cycle. Its sources, from the highest
priority: tag row writes, woken trackers, the two class queue heads in round-robin,
and the maintenance engine, which, while it has work, gets at least one slot in every
16 cycles in which the pipeline can issue. The tag RAM is single-port and its macros
have no write mask, so every tag row write (a new line, a dirty bit, a correction, an
invalidation) is a whole row, built from the corrected row that the operation read, and
takes an issue slot of its own. A busy entry
that cannot be read is rebuilt from its holder's line, partition and kind. The tag
pipeline reads them at T4 through a tracker attribute port of its own and registers them
with the outcome, so the row encoder and the T1 and T2 forwarding start from flops.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - T0
     - issue, set index to the tag RAM and the replacement RAM from their own address
       registers, line address to the CAM, response space reserved for a read
   * - T1
     - RAM reads, CAM compare
   * - T2
     - SECDED correction of the 16 tag entries, forwarding of same-set writes, tag
       compare, CAM result, busy-way query
   * - T3
     - hit way, per-way victim keys, victim choice among the idle candidates, quota
       replay check
   * - T4
     - outcome, replacement update, data array request, write-back order searches
   * - T5
     - outcome register at the tracker boundary, tracker update, maintenance engine
       and wake order see the outcome

Outcomes are decided at T4 and are read hit, write hit, miss (victim allocated), parked
(joined the chain of a tracker holding the line), set wait, no allocation, hit on a
victim line, wait for a victim's write response, and replay. The data array request
and the replacement update leave at T4. Only the request's valid bit depends on the
outcome. Its way, operation and beats follow from the T4 registers (a lookup that hit,
a lookup that missed, or a maintenance step), and a victim read carries the lookup's own
line, because the array reads only the set, so the late row merge does not reach them. The trackers, the maintenance engine and the
wake order take the outcome one cycle later, from a register at the tracker boundary
(T5). A miss rewrites the victim's tag entry at once with the new tag and owner, and a
dirty victim is read into the tracker's victim line and written back. A read or
partial write issues an AXI read, and the fill lands in the request line under the
write strobes. The merged line is written into the data array, the requested beats are
returned from the line buffer, and the chain behind the tracker is woken. The tracker
then sends an install op through the wake port, which checks the way's tag entry
against the allocation and ends the allocation at its outcome. A miss therefore takes
two issue slots and one row write.

The first data array completion of an outcome (hit beat or captured victim) comes at
least three cycles after T4, so it always finds its tracker updated by T5.

A tracker is free again when its response has been handed to the slice response unit,
its install op has had its outcome, its memory write has had its B, no other tracker
still has to read its victim line, and its AXI error event, if it has one, has been
sent. A B is registered as a one-hot
vector before it reaches the 64 entries, so a victim entry lasts until one cycle after
its B. A failed read or write holds its tracker for one more cycle, in which the line
address is read for the error event. A BRESP and an RRESP error of the same cycle leave
as one event that counts both, so no event waits and the AXI channels never wait for
the records.

Outcome stage
-------------

At T4 the tracker side of the outcome is built from registered inputs only, and the
result is registered (T5) before it reaches the 64 entries:

- the outcome's tracker index is decoded to a one-hot select;
- the join decision and the chain link come from the tag pipeline, which carries the
  CAM's tail answer and the forwarded outcomes from T1 to T4, so nothing searches the
  tail at T4;
- the old tail's select (it loses its tail bit) and the victim holder's select (it
  gains a reader) are decoded from that link;
- the write-back order searches compare the operation's own line, taken from the tag
  pipeline's T4 register, and its victim line with the 64 victim entries, as described
  below.

The holder check of a victim read or wait and the own-line order search take the request's
line and the victim holder from the tag pipeline's T4 registers, not from the outcome,
whose line and link are chosen late in T4. The two are the same for every outcome that
reads those results (MISS, NO_ALLOC, VIC_HIT and VIC_WAIT, all of them lookups), so the
outcome kind only gates the results before the T5 register.

An entry's next state then depends on the registered selects, the registered outcome
fields and its own flops. The outcome kind is decoded once to one-hot bits in the T5
register. Every field and select of the T5 register is reset.

The fields that the entries read (the kind bits, way, link, join, fill and victim fields
and the search results) are held in four copies, one per group of 16 trackers, besides
the T5 register itself, so no flop drives more than 16 entries. A copy loads only when
the outcome's tracker is in its group. The copies therefore have different enables, and
synthesis cannot merge them back into one flop. A group without an outcome keeps the
fields of an older one, which its entries never read, because every entry reads them
only under its own select. The tracker checker asserts that the copy of the outcome's
group equals the T5 register. The error bit of a registered B is copied per group in
the same way, loaded only for a B of the group's trackers. The end of an allocation
(valid bit and set), which every set waiter compares, is also copied per group, and a
copy loads only while its group has a busy tracker. That covers every set waiter of the
next cycle, because a tracker is never a set waiter in the cycle after it was free.

The trackers send fills to the data array through two issue slots of their own, one per
set parity, each with its own round-robin grant over the trackers whose line has that
parity. The slot fixes the parity of its fill, so the array's bank check never reads the
attribute mux, and a fill refused beside lookups of one parity never holds back a fill
of the other. The array's ready comes from registers only (see the data array section),
so a fill that leaves its slot and the grant that refills it never wait on the T4
outcome.

Each slot counts the cycles in which its fill is refused. When the count reaches 16, a
registered withhold flag goes to the tag pipeline's issue arbiter, which issues no new
operation while the flag is high. The flag falls in the cycle after the fill enters. The
bound that this gives is stated with the data array.

The withhold flag and the data array's full flag stop only new operations. A tag row
write of an outcome already decided always takes its T0 slot, because the T0 address
register takes it from the outcome at T4 and has no place to keep it, and because a row
write claims no bank. Holding it back would lose the row write and leave the old tag
over data that a fill has replaced.

While either flag is high the maintenance share is not served. Its count keeps running
and stops at its limit, so the maintenance engine takes the first slot after the flag
falls. No clean, invalidate or drain step can therefore enter and claim the banks of the
waiting op.

The class-busy counts are popcounts of the trackers that stay busy in the next cycle
without this cycle's allocation. The allocation of the cycle is added after the
popcount, as a choice between the count and the count plus one, so the request path
from the ingress does not pass through the adder tree. The counts therefore still
include the allocation of the previous cycle.

The tag RAM and the replacement RAM take their T0 set index from address registers of
their own. The address is chosen a cycle earlier, from the row write of the outcome
then at T4 or else the operation that the issue register will hold, so no select or
shared fanout sits between those registers and the macros.

Hazards and forwarding
----------------------

These rules are what keep two operations on one line or one set from corrupting data
or hanging. Cycles are counted from an operation's T0 in cycle c, so its T4 is c+4 and
its T5 is c+5. Tracker state in cycle k holds every outcome applied at T5 before k,
which are the outcomes decided at T4 up to cycle k-2.

- CAM entries are made at the T5 of an outcome, never at acceptance. A tracker holds its
  line address while its fill or memory write is outstanding or while it is parked, and
  its victim address from its miss's T5 to the write-back's B. Hits never enter the CAM,
  so hot-line reads never wait on each other.
- The CAM compares at T1 (cycle c+1), so its answer covers the outcomes decided up to
  c-1. The tag pipeline forwards the four outcomes decided in cycles c to c+3 itself
  (at T1, T2, T3 and into T4), and a newer forwarded outcome overrides an older one
  and the CAM answer. An operation therefore knows at T4 every line entry and victim
  entry made before it. The CAM also reports whether the looking tracker already holds
  an entry for its own line.
- An outcome makes its tracker the new tail of its line's chain when it is a lookup
  that enters the CAM (parked, set wait, no allocation, victim wait, miss or replay)
  and its tracker did not already hold the entry. A reissued chain head that already
  holds the entry leaves the tail where it is. An install that rewrote its entry is
  forwarded as a block on its line, not as a tail, because it holds no line entry. A
  lookup behind it is replayed, or parks behind the real tail when one exists, so a
  parked outcome always names another tracker to wait on.
- A tracker that holds the line entry when it issues is always the head of its chain,
  because a member issues only after its link's entry has gone. Its lookup therefore
  ignores the tail answer and every forwarded join, and only a forwarded install block
  on its line makes it reissue.
- Any other lookup with a chain ahead of it is answered parked (or replay, when its hit
  went stale) and joins behind the link that T4 names. At T5 the joiner takes the entry
  and the tail bit, and the old tail loses its tail bit. A joiner waits on its link as
  a parked tracker does, also after a replay. A lookup without a chain takes a new
  entry.
- A parked tracker waits until its link no longer holds a line entry, and a tracker
  waiting on a write-back waits until the holder's victim entry is gone. These waits
  read the other tracker's flop every cycle instead of catching an end pulse, so a join
  behind an entry that ended between the CAM compare and T5, or in the T5 cycle itself,
  wakes one cycle after T5. A tracker that ends an entry cannot hold a new one within
  eight cycles (it must be freed, allocated again and pass the whole tag pipeline), so
  the flag a waiter reads belongs to the entry it was linked to.
- A read told to take its data from a victim line, or a write told to wait for a
  write-back, checks at T4 that the holder's victim entry is still valid and that the
  registered B does not reach the holder in that cycle, with the victim made by the
  outcome now in T5 forwarded. If the check fails, the outcome's tracker reissues. A
  reader is counted on the holder at T5. A holder whose B reached it at T4 or later
  still has its victim entry in the T5 cycle, so it cannot be freed before the count
  lands, and it is not freed while the count is not zero.
- A miss checks at T4 for a write-back of its own line, and a new write-back for an
  older write-back of its victim line. Both search the victim entries of that cycle,
  leave out entries that the registered B reaches in that cycle, and add the victim of
  the outcome in T5. When two write-backs of one line overlap, the newer one is
  named. The miss's memory read, or the newer write-back, waits until the named victim
  entry is gone.
- Busy ways (an allocation in flight) never hit, are never victims, and are skipped by
  maintenance and scrubbing. A lookup whose tag matches a busy way is a set wait, and
  the end of that allocation wakes it, also when the allocator's line entry has
  already ended. The busy ways of the set and their trackers are queried at T2 (cycle
  c+2), which covers allocations decided up to c. The allocations of c+1 and c+2 are
  added at T3 from the outcome registers, each as one way with its tracker, and the
  allocation of c+3 is added at T4 in the same way. The busy test of maintenance and
  scrub steps at T4 uses all of them, so a step that meets a busy way links its
  revisit to the allocating tracker. The victim choice at T3 needs no mask for the
  allocation of c+3, because that miss rewrites the row, so a lookup behind it on the
  same set is replayed (see the next rule).
- Every lookup whose result rests on a row that changed after it was read is replayed
  and never turned into another result at T4. This covers a hit on a way that a row
  write of c+3 changed (a stale hit, with or without a chain), a miss in a set whose
  row was written at c+3, and every result formed from the T3 keys and eligible ways
  (miss, no allocation and set wait) when the replacement row of the set was written
  at c+3, an interval ended at c+3, or a quota flag that the choice read may differ from
  its value after the lookups decided up to c+3. The quota part is decided at T3 and
  registered, as described under Replacement, so every term of this rule is a flop at
  T4.
- An allocation ends at the outcome of its install op (or of its failed fill), applied
  at T5. The query at T2 sees the ends decided up to c. An end of the same set decided
  in c+1 to c+3 is forwarded with the outcomes, and a lookup that would then be a miss
  or a set wait is replayed instead, because its busy ways may be stale. Every end of
  an allocation wakes its set, oldest waiter first. A set waiter sees the ends applied
  after its own T5, and the ones before that were forwarded, so no end is missed. A
  set waiter's age is the cycle of its set-wait outcome at T5, so a waiter that is woken
  and waits again goes behind every waiter already in its set.
- Until its install outcome the way is busy and its tracker is held, so a tag entry
  that became uncorrectable after the miss is still rebuilt from the tracker, either by
  a lookup of the set or by the install itself. A request that does not hit and meets
  such an entry in another tracker's way is replayed, because that way may hold its line,
  and the row write of its lookup rebuilds the entry. An install rewrites its entry only when
  the entry read differs from the allocation, so a clean install takes one issue slot
  and no row write. It changes neither the replacement state nor the occupancy.
- The replacement unit keeps its own same-set bypass, and its keys at T3 see every
  row written before that cycle.
- No AXI read or write is issued for a line while a write-back of it is chosen or
  outstanding. A read that finds the line in the victim buffer is served from there,
  and a write waits for the B and then misses. The victim buffer serves reads until the
  B arrives, also when the B reports an error, so a read decided before a failed B
  returns the dirty data. A read decided after it misses and returns memory's data,
  which can be older, because memory may or may not have taken the failed write.
- A victim line stays in its tracker until every reader that matched it has taken its
  data.
- Accesses to one data array entry are performed in arrival order, and a correction is
  an atomic read, correct and write inside the bank.

The maintenance engine counts its steps and reads the trackers' write-back flags
against the outcomes at T5, the cycle in which the trackers apply them, so a write-back
chosen by a step is always pending when the engine looks for it.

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

The victim choice leaves T4 so that the outcome only reads a registered way. T3 builds a
key per way (rule, remaining life, recency rank), compares all pairs, masks the busy
ways and picks the first idle candidate, and the chosen way, the candidate and
eligible vectors are registered for T4. The busy ways at T3 are the ones queried at T2
with the allocations of the two outcomes since then added as masks, so the choice
reads registered ways only. Per-partition state (PHG, sPHG, flags, thrash state,
occupancy, active configuration) is in flops, 16 entries per slice.

The interval miss count adds a miss in the cycle after its strobe, because the strobe
settles late in T4 and would otherwise sit at the head of the count's carry chain. A
pending-miss flop holds the miss for that cycle. The boundary compares the count with the
limit, or with the limit minus one when a miss is pending (both registered at the
configuration load), so it falls in the cycle of the miss that ends the interval.

The occupancy changes of a lookup settle only after its outcome at T4. To keep the count
of removed lines out of T4, the changes are registered as they arrive: the allocation
and its victim's decrement, netted per partition, and for each way whether its line was
removed and its owner. Each partition's count of removed lines and its net change are
formed from these registers in the T5 cycle and applied to the occupancy at the end of
that cycle. The quota flags are
registered beside the occupancy. Each is computed against both the active and the
pending quota, and an interval boundary only selects between the two, so the flags
always agree with the occupancy and the quota of their cycle. The difference of the
registered occupancy and each quota is formed from flops beside the count of removed
lines and takes the same change as the occupancy. A change (-17 to +1) moves the bits of
the difference above its low five by at most one, so only 7-bit sums of the low bits wait
for the count, and their carry selects between flags of the upper bits. Where the
occupancy saturates at zero or at its maximum, the flags are taken from the saturated
occupancy, as in the occupancy register. In cycle k
the occupancy and the registered flags hold the lookups decided at T4 up to k-2, one
cycle behind the rest of the partition state. A saturated slack (occupancy minus quota,
6 bits) is registered with the flags and is computed in the same way, against both
quotas with the boundary selecting, so in every cycle the at-quota flag equals
(slack >= 0) and the over-quota flag equals (slack >= 1). Adding the change still in T5
to it gives the flags after every lookup up to k-1, with no wide adder. The maintenance
engine reads these flags to start a drain.
The occupancy counter read over APB holds the lookups up to two cycles before the read.

The victim choice at T3 reads the requester's at-quota flag and every over-quota flag
from the registers, which miss the two lookups ahead of it. Its lookup must not allocate
on flags that these lookups changed, because that could take a partition past its quota.
The check is made at T3, in the cycle of the choice, and its result is registered with
the choice, so the T4 outcome, the occupancy change and the interval count start from
flops. The lookup is marked stale when either of the following holds:

- The flags after the lookup two ahead (the registered slack plus the change in T5)
  differ from the registered flags in the requester's at-quota flag or in any over-quota
  flag.
- The operation now at T4 may flip one of those flags. Its change is not known until its
  outcome, so we take the largest change it can make from T4 registers and compare it
  with the slack after the lookup two ahead. A lookup whose replacement result is a miss
  (every term of that result is a flop) may add a line to its partition and, when its
  registered victim way is valid, remove one from that way's owner. The two cancel when
  the owner is the lookup's own partition. Every other operation that can remove a
  line removes at most one from its way's owner: a drain step, an invalidate step (by
  address or by way) and a failed fill. Each is counted when its target way is valid in
  the replacement row, whether or not the tag outcome later acts on it, and a drain step
  only when its own drain decision (below) lets it evict. One added line flips the
  at-quota flag at a slack of -1 and the over-quota flag at 0, and one removed line
  flips the at-quota flag at 0 (quota not zero) and the over-quota flag at 1. An
  operation that clears uncorrectable ways may remove several lines, so it marks the
  lookup behind it stale at any slack.

The first rule is exact. The second assumes that a miss of the replacement unit
allocates, so it also replays a lookup behind a miss that the tag outcome turns into
another result (parked, victim hit or wait, or a replay of its own), and behind a
cleared uncorrectable way, and behind a drain or invalidate step that the tag outcome
skips. A flag that is changed by the lookup two ahead and changed back by the next one
also replays. Every lookup that allocates has therefore read the flags after every
lookup before it.

The stale mark is read only when the lookup does not hit at T3, because only the miss,
no-allocation and set-wait results rest on the flags. A hit is served whatever the mark.
A stale lookup that does not hit is replayed like any other, at the cost of another
issue slot and another pass through the tag pipeline for its request.

A request is replayed for its quota flags at most once. A lookup that is replayed at T4
while its replacement result is a replay (stale quota flags, an interval boundary, a
replacement row written one cycle ahead, or no idle candidate) marks its tracker. The
mark is registered at T5 and lasts until the tracker's next request issues from its class
queue, so it covers every later lookup of the request, also after a park, a set wait or
another replay. The tag issue sends a marked lookup only when the issue register and T1
are empty, and issues nothing else while the marked lookup waits at the head of the wake
port. The lookup therefore reaches T3 with T4 and T5 empty, which is the rule already used
for the oldest lookup with no operation ahead of it: the change in T5 is zero, no
operation at T4 can flip a flag, and the flags it read are exact. Neither term of the
check can mark it, so it is not replayed for its quota again.

The bound costs a request one more pass through the tag pipeline, from its outcome at
T4 through the tracker and the wake port to a new issue, and at most two cycles at the
issue while the slots ahead of it drain (longer only when a row write or the
maintenance share takes the slot first). The two slots stay empty, so each marked
lookup costs the pipeline at most two issue slots. In
``perf_quota_miss_throughput_clean`` (``make test``, 512 sets), where 3.4% of the
lookups of slice 0 are replayed for stale quota flags, the fill rate went from 0.282 to
0.281 fills per cycle. We kept the check at T3 as it is,
because deciding a marked lookup at T4 on the flags after the lookups ahead would bring
back the adder in T4 that the check at T3 removed. A lookup of a marked request may
still be replayed for other reasons (a stale row, an ended allocation, an interval
boundary), each bounded by its own rule.

A drain step is decided at T3 in the same way, and the decision is registered for the
tag outcome at T4, which reads nothing else of the quota state. For the step's partition
we take the slack after the lookup two ahead (the registered slack plus the change in T5)
and the largest change of the operation now at T4, as above:

- The step may evict one line of its partition when the partition stays over its quota
  after the largest change of the operation at T4. That is a slack of at least 2, or of 1
  when the operation at T4 cannot remove a line of the partition, and in both cases the
  operation at T4 neither clears uncorrectable ways nor ends an interval.
- The step is revisited when the slack is at least 1 but the operation at T4 may remove
  the partition's last line over its quota, clears uncorrectable ways, or ends an
  interval (the quota of the next cycle is not known at T3). The tag outcome answers a
  valid, readable line of the partition with MT_BUSY and the step's own tracker as the
  link, so the engine issues the step again from its revisit queue.
- The step is skipped when the slack is 0 or less.

The decision can only be more cautious than the exact flags at T4, never less, so a drain
step never takes its partition below its quota, and a step whose decision went stale is
revisited rather than acted on.

A revisited drain step is sent by the tag issue only when the issue register and T1 are
empty, and nothing else is sent while it waits, as for a marked lookup. The maintenance
engine marks every step it issues from its revisit queue. The revisited step reaches T3
with T4 and T5 empty, so the change in T5 is zero, no operation at T4 can move the
partition and the decision is exact. It can then be revisited again only for a busy way,
which waits for the allocation to end, or for an interval boundary ended by the ``CMD``
register in its T3 cycle, so no traffic of other partitions can revisit one step again
and again. The step's own tracker holds no allocation, so a revisit linked to it is ready
at once and issues in the engine's next free slot. A revisit costs the pipeline at most
two issue slots.

A drain step that lands in the cycle of a boundary may leave its partition at the quota
on either side of the boundary, as an allocation may.

An interval boundary reloads the active configuration at the end of its cycle. A lookup
at T3 in that cycle chose with the old configuration and is replayed from a registered
boundary flag. A lookup at T3 in the next cycle reads the new way masks and quotas, and
the registered quota flags were already computed against the pending quota.

The replacement unit merges the rows written in the two previous cycles into T1 and the
row written in the previous cycle into T2, T3 and T4, with the set compares registered a
cycle ahead. The compare against the new T0 set starts from a copy of the replacement
RAM's address register, so the macro address pins and the compare do not share one
flop. The T4 merge and the row update read a copy of the write register, with a copy of
its select, that drives nothing else, so the row update loop carries no fanout of the
RAM write data or of the earlier merges. The write registers load with every operation
at T4 and are read only behind the registered write flag, which keeps the late write
enable off their enable pins.

Data array and line buffer
--------------------------

The data array has four banks of single-port macros with 288-bit entries. Beat b of a
line in set s sits in bank 2b + s[0], so the two beats of a line are in different banks
and consecutive sets alternate. Each bank has its own queue. A partial write is a
read-modify-write inside the bank, because the macros have no write mask.

A bank reads, decodes and corrects in three registered stages (R drives the macro pins,
B decodes the read data, C writes a correction or a merged beat back through the same
port). Each read of a beat gives at most one error event, which leaves the bank in C.
The array takes the events of all four banks in the same cycle, with no queue, and
registers them onto two ports, one for uncorrectable and one for correctable events.
Each port shows the lowest bank's event and counts the other banks in ``extra``. An
event therefore reaches its port three cycles after its macro read, whatever the other
banks find, and the bank never waits for its events to be taken.

The tag pipeline has no ready toward the array. The array raises a full flag when a
bank queue, the queue of hits awaiting return or the queue of writes awaiting data has
fewer than eight free entries, and the tag pipeline issues no new operation while it is
high. At most five ops are then still in the tag pipeline, and they always find room.
The array also raises the flag when a scrub read has been refused for 16 cycles in a
row, and keeps it high until the read enters (see below). The flag is
registered to keep the queue counts off the tag pipeline's issue path, and it is
decoded from the counts of the next cycle so that it changes in the same cycles as an
unregistered flag would.

Besides the tag pipeline's op, the array takes one op a cycle from the trackers' two
fill slots (fill writes) or the maintenance engine (a scrub read). That op must not share
a bank with the tag pipeline's op of the same cycle, and
only one op a cycle can enter the queue of writes awaiting data. The tag pipeline's op
leaves at T4 from the outcome, which is decided late in the cycle, so the array does not
compare against it. Instead the tag pipeline registers a claim with the op that enters
T4, decoded from the T3 op alone:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Op entering T4
     - Banks claimed
     - Write-data push claimed
   * - lookup of a read
     - both banks of its set (s[0] and 2 + s[0])
     - no
   * - any other lookup (a write or stash)
     - both banks of its set
     - yes
   * - clean, invalidate or drain step
     - both banks of its set
     - no
   * - install, failed fill, sweep, scrub step
     - none
     - no

A drain step is an invalidate step of the maintenance engine (``TP_OP_MT_INVAL``), so it
claims both banks of its set like any other invalidate step, and the two-beat victim
read of the dirty line that it evicts lies inside that claim.

Every data array request that the outcome can send (a hit on the requested beats, or the
two-beat victim read of a dirty miss or a clean, invalidate or drain step) lies inside
this claim. A waiting op fits when its banks are outside the claimed banks and have more
than eight free entries, and, for a fill, when the write-data push is not claimed and
that queue has more than eight free entries. The array takes one of the ops that fit,
through a round-robin of two levels. The upper level alternates between the scrub read
and the fills, and the lower level alternates between the fills of the two parities. A
fill can therefore lose three turns in a row (scrub read, fill of the other parity, scrub
read), and a scrub read one. An op that does not fit is never chosen, so it never holds
back one that does. All of these inputs are flops, so ``da_trk_req_ready`` and the bank queue
selects start each cycle from registers, and the outcome only gates the tag pipeline's
own push. The data array checker asserts that the T4 request never leaves its claim and
that the array takes an op whenever one fits.

A claim that the outcome does not use (a clean miss, a parked, set wait, no-allocation,
victim or replay outcome, a write lookup that does not hit, or the other bank of a
one-beat hit) is given back at T4, and the bank stays idle for that cycle. Each lookup
delays a waiting fill or scrub of its set parity by one cycle, whether it hits or not,
and a write or stash lookup delays a fill of either parity. A miss takes three or four
tag slots, of which one is its lookup, so under misses about two cycles in three carry
no claim, against the one fill in four cycles that miss throughput needs.

Lookups of one parity can arrive every cycle for as long as the ports send them, for
example one-beat read hits to even sets from all eight ports, and then a fill of that
parity would never fit, nor would a scrub read of that parity. Two refusal counts bound
this. A fill refused for 16 cycles raises the withhold flag of the trackers, and a scrub
read refused for 16 cycles raises the data array's full flag. Either flag stops the tag
pipeline's issue until the op enters, and the op is refused for at most 80 cycles:

- 16 cycles until its count reaches the limit, and one more until the registered flag
  stops the tag pipeline's issue,
- at most 6 cycles until the claims of the ops already issued have passed T4 (five
  stages, and one cycle that a tag row write can hold the op at T0),
- at most 50 cycles for its bank queues (16 entries each) and, for a fill, the
  write-data queue to drain to nine or more free entries. Each queue is then at most
  10 ops above that: 9 from before and one that an op taking a turn can add (a scrub
  read beat or a fill of the other parity for a fill, a fill of the same parity for a
  scrub read). No further scrub read can follow, because it needs a scrub step from the
  tag pipeline. Each op takes at most four cycles, because a merge holds its bank for
  four cycles and a bank gets at least one read return or victim beat in four, and each
  correction write takes one more cycle,
- at most 3 cycles of turns for a fill and 1 for a scrub read.

The sums are 76 cycles for a fill and 74 for a scrub read, which we round up to 80. The
tracker checker asserts that no fill is refused for more than 80 cycles and that the
withhold flag is high after 16 refusals. The data array checker asserts the same bound
for a scrub read and that the full flag is high after its 16 refusals. Under such a flood
a scrub read can therefore come up to 80 cycles later than ``SCRUB.PERIOD`` asks. Each of
the N trackers in the worst case of the response bound (see the interface
specification, Response time) fills once, and 80 cycles lie inside the 128 cycles per
tracker that the bound allows beyond memory time. A withhold costs the tag pipeline at
most the cycles in which the flag is high, and it arises only when lookups claim the
banks of a waiting fill or scrub read (or, for a fill, the write-data push) at T4 for 16
cycles in a row.

A correction or merge write that leaves a bank's C stage takes the macro port in place of
that bank's issue. Acceptance reads only the queue's free count, so such a write delays
the queue head by a cycle and never the acceptance of an op. The eight entries of margin
cover it, as they cover an op that is claimed and not sent.

A partial write reads its row in R and writes the merged beat from C. While the write is
in R or B, the bank issues nothing, and while it is in C, its write has the port. No
read, scrub read or fill of the bank therefore reaches the macro between the read and
the write of the merge. A scrub read issued before the merge can still be in B or C
when the merge reads the row. The merge then sees the same error, does not log it again
(the suppression of an error that C is correcting), and writes its merged beat after the
scrub's correction, so the later write wins.

The line buffer gives each tracker a request line and a victim line in
one-read-one-write RAMs, banked by line kind and beat. Fills, victim reads, write-backs
and responses need about one write and one and a half reads a cycle under dirty
misses, which a single macro could not give, and flops would cost about 70,000 cells
that do not shrink with the set count. Data and strobes carry SECDED.

Slice response
--------------

Each slice keeps one response queue of ten entries per port (``lgn_slice_resp_queue``,
in flops), and ``lgn_slice_resp_ctrl`` writes the queues from three sources:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Source
     - Responses
   * - data array
     - DATA beats of read hits, into entries reserved at T0
   * - line buffer
     - DATA of misses and of reads served from a victim line, one or two beats
   * - trackers
     - ACK, and ERROR of a request whose memory access failed

The data array never waits, because its hit beats leave in order and have nowhere to
stop. A read therefore reserves two entries of its port's queue when it issues at T0,
and the tag issue holds a read back while its port cannot take the reservation. The
outcome gives back what the read does not use (both entries unless it hits, one for a
one-beat hit), and the release is applied one cycle after T5 to keep the replacement
write-back off the reservation path. A data array beat turns one reserved entry into a
stored one.

The answer to the tag issue is a flop per port, computed a cycle ahead from the count,
the reservations and every case of the cycle's change. It allows a reservation while the
stored and reserved entries after the cycle's changes leave two free. The line buffer
and the trackers write n entries when the stored and reserved entries plus n leave two free, the
slack for a reservation granted from the previous cycle's view. A two-beat line buffer
response is held until both beats are in hand and then written in one cycle (n = 2). A
port takes one write a cycle, and a data array beat of the port, or the cycle between
the two beats of its data array response, keeps the other sources out.

A reservation may take a queue up to its last entry, while the other sources need two
free entries beyond their own. A stream of read hits to one port would then keep them
out for as long as it lasts. Two rules per port bound the wait of every source:

- The line buffer and the trackers take turns at each port when both offer a response
  for it, whether or not the response fits. Only the chosen source may write, so
  one-entry writes cannot keep a two-beat response out, and a source waits for at most
  one response of the other.
- When one of them has offered a response for the port for 16 cycles in a row without
  being written, the port withholds reservations from the next cycle until one of the
  two has written. The reads of the port then have a turn: the port does not withhold
  again until they have taken one reservation.

.. list-table::
   :header-rows: 1
   :widths: 16 28 56

   * - State of a port
     - Reservations
     - Next state
   * - open
     - allowed when they fit
     - withheld when a source has waited 16 cycles
   * - withheld
     - none
     - hit turn after a write of the line buffer or the trackers
   * - hit turn
     - allowed when they fit
     - kept until a read of the port takes a reservation, then withheld when a source
       has waited 16 cycles by that cycle and open otherwise

The withhold is registered into the same answer flop, so it adds one gate to the
reservation decision and nothing to the tag issue. Without a waiting source the port
stays open, so a stream of hits alone keeps its latency and bandwidth. The 16 cycles of
grace keep a response that the queue takes within a few pops from stopping the port's
reads, because a withheld read at the head of the read class queue holds the tag issue
for every port.

For the bounds we count the cycles of a port in which its queue can make progress.
Cycles in which the queue offers a head that the distributor does not pop (ready low at
the port, or another slice's turn) and cycles in which the queue is empty while entries
are still reserved (beats still in the data array) are not counted. In every counted
cycle the queue pops, or it is empty with nothing reserved, and then the chosen source
writes.

- A withhold ends within 10 counted cycles before the write that ends it. No entry is
  added while it lasts, so at most the ten entries in use when it began can pop.
- A waiting source is written within 31 counted cycles. It waits at most 16 cycles
  before the first withhold, and after that at most 14 entries can pop before it: the ten
  in use when the withhold began, one reservation of two entries in the hit turn after a
  write of the other source, and that source's response of up to two entries. The other
  source's write can take one more counted cycle with the queue empty.
- A read of the port waits for at most one withhold, because the hit turn that follows
  it allows the reservation whenever it fits. The other sources leave at most eight
  entries in use, so in that turn only the port's own earlier reads can make it wait.

The queue checker asserts both counted bounds and the order of the states, including
that a port leaves the hit turn only in a cycle in which it takes a reservation. The time that
the counted bounds leave out is the port's own backpressure (the S term of the response
bound), the distributor's round-robin over the slices and the data array's delay of the
beats already reserved.

Refusals
--------

RETRY, and ERROR of illegal and badly framed requests, need no tracker and do not go
through the response queues. The ingress pushes each into a refusal FIFO of its port
(three entries of type, rid and class), and the FIFO heads leave the slice on ports of
their own beside the response queues. The ingress also sends the distributor a room flag
per port, a flop that is high while the port's FIFO holds at most one entry, and a
header of that port competes for the slice only while its flag is high. One request of
the slice can be on its way and not yet counted (in the distributor's slice register or
the ingress header register), so the flag leaves one entry for it and one for the header
granted now. A port's refusals thus hold back only its own later requests to that
slice, never the requests of other ports, and three entries let one port be refused in
every cycle while the distributor takes one refusal a cycle.

In ``lgn_dist_rsp`` each port has a refusal lane beside its data lane, each with its own
round-robin over the slices. Between responses the refusal lane goes first, so a RETRY
or ERROR waits for the rest of the response in progress and not for the data responses
queued before it. After four refusals in a row a waiting data response has a turn, so a
port that keeps sending refused requests cannot hold its own data back for good. The
slice index of a RETRY is the refusal lane's grant.

A refusal at the head of its FIFO is taken within 13 cycles in which the port's output
buffer has room: the heads of the other seven slices and two data turns of three cycles
(two beats and a cycle for a late second beat). A refusal behind two others of its
slice waits at most three such rounds, 39 cycles with room. A data response at the head
of its queue waits at most 53 such cycles while refusals stream: four refusals and a
three-cycle turn for each of the other seven slices, and four refusals more. Both head
bounds are proved for ``lgn_dist_rsp`` alone by k-induction (``formal/dist``), and the
refusal bound is also asserted in every simulation (``lgn_dist_chk``, ``a_rej_wait``).
A port only fills the FIFOs of several slices that far by sending a stream of refused
requests.

Error events
------------

Each unit sends its events on ports of its own, at most one event per port and cycle.
An event names the first error of its cycle and counts the further errors of the same
record in ``extra``, so no unit queues its events or holds back its work for them. The
data array (one source per bank) and the line buffer (one per reader) merge their
events in ``lgn_err_merge``, which registers the lowest source's event on each port. The
register block registers the events of every slice, adds up their counts per record
and picks the captured event by slice and then by port index in the next cycle, and
updates the records in the third. A data array event is thus in its record six cycles
after its macro read.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Index
     - Unit
     - Events
   * - 0
     - ingress
     - illegal requests, reservation time-outs and owed-count saturation
   * - 1
     - tag pipeline
     - tag and replacement errors of one lookup
   * - 2
     - trackers
     - failed fills and writes (an RRESP and a BRESP error of one cycle as one event)
   * - 3
     - data array
     - uncorrectable errors of up to four banks
   * - 4
     - data array
     - correctable errors of up to four banks
   * - 5
     - line buffer
     - uncorrectable errors of up to four readers
   * - 6
     - AXI master
     - stray R beats and B responses
   * - 7
     - maintenance
     - a drain that ends over quota
   * - 8
     - line buffer
     - correctable errors of up to four readers

The correctable port of the line buffer comes last, but the ports between it and the
data array carry no correctable events, so the captured event still follows the
specification's order of units.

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

The tag pipeline, replacement, data array and maintenance units also take ``WAYS``
(default ``NUM_WAYS``), so that the proofs can run on a slice of 4 sets and 4 ways built
from the same RTL. WAYS must be a power of two from 2 to 16, because a data bank row
address is the set and way bits side by side and the walk cursor wraps at the way count.
SETS must be a power of two of 4 or more, and TRACKERS must be from 9 to 64, because
below nine trackers a maintenance step could never be admitted past the two class
reserves of four. ``lgn_llc``, ``lgn_slice`` and every unit that is built alone for a
bench or a layout stop at elaboration with an error message when a size they take is
outside these ranges.
In a reduced build:

- the tag row and the replacement row hold WAYS entries, and the recency list follows the
  last way entry;
- every package field and register keeps its width, so a way number is still ``WAY_W``
  bits and below WAYS, and the way masks and the busy ways from the trackers stay
  ``NUM_WAYS`` bits, of which the bits at WAYS and above are ignored;
- at 4 sets and 4 ways the tag, replacement and data arrays hold 4096 bits or fewer
  each, so the wrappers build them of flops in synthesis.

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
beat follows the first without a gap. The outcome register at T5 is not on this path,
because the data array request leaves at T4. ``perf_hit_latency`` (``make test``, 2048 sets)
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
  maintenance reserves), which gives 0.30. Each miss costs three tag slots (lookup, row
  write and install op, four when the install rewrites its entry), two bank writes and at most three response transfers (two DATA beats
  and a RETRY), and its grant goes on a sideband without ready.

Reset
-----

One reset domain covers the block, its requesters and its memory fabric, because a
response to a request from before a reset could otherwise be matched to a new request
with the same ID. After reset each slice's maintenance engine sweeps the tag and
replacement rows through the tag pipeline, one set a cycle, and the distributor keeps
every port's ready low until all slices have finished. The FIFOs show ready while they
are held in reset, so the AXI master gates every ready it drives with a flag that rises
in the first cycle after reset.
