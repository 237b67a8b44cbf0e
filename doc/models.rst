Protocol models
===============

Two protocols of the slice are model-checked with rumur before their RTL is
written: retry and credit between the requester ports and ingress
(``model/credit.m``), and the tag pipeline with its trackers, CAM and
memory ordering (``model/tag_pipe.m``). Both are Murphi models at the
smallest size at which requests collide. ``make model`` installs rumur if it
is missing, makes each run's model from its source with ``sed``, generates C
from it, compiles it with ``cc -O2 -mcx16`` and runs it on four threads. A
run fails when it finds an error or gives no result within five minutes
(``MODEL_TIMEOUT``). Outputs go to ``build/model/``. The target is not part
of CI.

.. list-table::
   :header-rows: 1

   * - Run
     - Model
     - Size and scope
     - Checks
   * - ``credit_drain``
     - ``credit.m``
     - two trackers, no class reserve
     - invariants, deadlock, good port can drain
   * - ``credit_return``
     - ``credit.m``
     - two trackers, no class reserve
     - invariants, deadlock, reserved trackers come back
   * - ``credit_fair``
     - ``credit.m``
     - two trackers, no class reserve
     - invariants, deadlock, overtaking bound
   * - ``credit_reserve_read``
     - ``credit.m``
     - three trackers, one reserved per class, bad port sends READs only
     - all
   * - ``credit_reserve_write``
     - ``credit.m``
     - three trackers, one reserved per class, bad port sends WRITEs only
     - all
   * - ``tag_empty_<kinds>``
     - ``tag_pipe.m``
     - the set starts empty, two of the three request kinds (``read_full``,
       ``read_part``, ``full_part``), three runs
     - all
   * - ``tag_filled_<kinds>``
     - ``tag_pipe.m``
     - the set starts with lines 0 and 1 dirty, two of the three request
       kinds, three runs
     - invariants, deadlock

Each run is generated with ``rumur --threads 4 --pack-state off
--scalarset-schedules off`` and deadlock detection ``stuttering`` (retry
model) or ``stuck`` (tag pipeline). The last two options make the verifier
faster at the cost of memory and of scalarset names in traces that do not
stay fixed along a trace. The liveness properties are proved in a final pass
over the stored states that runs on one thread and takes about as long as the
search.

Retry and credit model
----------------------

The model has one slice, two ports and both classes. Port 0 is well behaved.
It holds new requests of a class while one of its requests of that class
waits for a grant, and it spends a grant only on a retried request. Port 1
misbehaves. It sends credited requests whether or not it holds a grant, it
never uses a grant, and at some point it may fall silent for good. Each port
has a request queue and a response queue into the slice. Grants have no
queue, so they can overtake the RETRY they answer.

The slice keeps per (port, class) an owed count and a reservation count, and
per tracker a state (free, reserved for a port and class, busy). It follows
the rules of the architecture (retry while any credit of the class is owed,
ERROR and one cancelled owed credit for a credited request without a
reservation, time-out of an unused reservation) plus the decisions below.

Sizes are scaled down. The base runs have two trackers and no class reserve
(4 of 64 scales to 0 of 2), so both classes share every tracker. The reserve
runs have three trackers and one reserved per class. The maintenance reserve
is not modeled. The good port has two requester IDs and the bad port one.
Owed counts saturate at 2.

Trackers are a scalarset, so rumur's symmetry reduction stores one state for
every renumbering of the trackers. Admission and grants take any free
tracker. Free trackers hold no other state, so this takes nothing away from
the earlier model, which took the lowest-numbered free tracker.

The two-tracker model is run three times. The overtaking counters observe and
never change what happens next, so ``credit_drain`` and ``credit_return``
leave them out and check one liveness property each, and ``credit_fair``
keeps them and leaves the liveness properties out. Every run checks the
invariants and deadlock. The reserve runs check everything, but the bad port
sends requests of one class only, READ in one run and WRITE in the other. A
bad port that mixes the classes is the source of almost all states. With
both classes the three-tracker model has about 2.0 million states without
the counters and 2.9 million with them, against 0.1 million with one class.

The checks are:

- reservations per (port, class) equal the trackers reserved for it;
- for the good port, owed plus reserved equals its retried requests not yet
  readmitted, and reserved equals grants in flight plus grants it holds plus
  credited resends in flight, so no credit or reservation is lost;
- class reserves hold;
- the good port never receives ERROR, an unexpected RETRY or an unexpected
  response, and its owed count never saturates;
- no deadlock (stuttering), and from every state the good port can drain and
  every reserved tracker can come back (rumur liveness, which checks that a
  state is reachable, also after the bad port falls silent);
- bounded overtaking: while the good port could take a free tracker, at most
  three trackers go to others before it gets one.

Tag pipeline model
------------------

The model is one set of two ways and three lines that map to it, so two lines
conflict and a third forces evictions. Port 0 sends two requests and port 1
one, each a READ, a full-line WRITE or a partial WRITE to any of the three
lines, at any time. Each request owns one tracker. The set starts empty, or
with lines 0 and 1 dirty. Each run takes one start state, and in each run the
ports send two of the three request kinds, so a scenario that needs a READ, a
full-line WRITE and a partial WRITE together is not explored.

Every ``clock`` rule is one cycle. The trackers apply the outcome held in T5,
the op in T4 gets its outcome (the tag row, the data and the reference image
change here, the tracker side goes into T5), T0 to T3 move on, and one op
issues. Woken trackers issue before the class
queue heads, which alternate between the classes. The model keeps these
tables:

- the tag row (valid, line, dirty per way) and the data of each way;
- tracker state, line CAM entries with the chain tail per line, and victim
  entries while a write-back is chosen or outstanding;
- per op in the pipeline, the CAM view of its line taken at T2 and the busy
  ways taken into T4, with the allocation of the outcome in T5 added;
- the outcome in T5, with the wake events for its set that came after its
  busy ways were taken;
- the wake queue and the queue of responses that trackers hand over;
- memory, which completes fills and write-backs in any order, and fails any
  fill it chooses.

Forwarding is modeled as the plan states it. The tag row seen at T4 includes
every older outcome. The CAM view includes every older outcome, the one in
T5 through forwarding, but not an entry that a tracker event removed after
T2, so an op can name a link that has ended. At T5 a tracker that parks or
waits for a write-back checks its link again, as the RTL's level waits do,
and goes round again when the link has ended. The busy ways are those at the start of the T4 cycle. The victim
is the lowest invalid way, else any way that is not busy (the replacement
policy is left free).

Quotas are not modeled, but their replay is. The quota check made at T3 is
registered into T4, and the model may set it for a lookup whenever one of the
two outcomes ahead of it is a miss, because only an allocation changes the
flags in the model's one set. A lookup with the check set that would take a
victim is replayed instead.

Data is one value per line. A write stores a value unique to its tracker, and
a reference image takes the value of each write at the point where it
takes effect in tag pipeline order. The checks are:

- a line is in at most one way, and two allocations never share a way;
- every read (hit, fill or write-back buffer) returns the image value;
- once every request is done, each line's cached copy and, for a clean or
  absent line, memory equal the image;
- responses of one port, class and line are handed over in acceptance order;
- a lookup never hits a way with an allocation in flight, and a victim way
  never has one;
- no deadlock (stuck), and every request can complete (rumur liveness).

Decisions
---------

These were needed to make the models pass, and the specification must state
them.

Retry and credit:

- Grants are level-triggered. In every cycle in which a free tracker can be
  taken by a class with credits owed, one grant is made, whatever freed the
  tracker (completion, time-out, reset, or a reserve that stopped binding).
- The grant is decided first in a cycle, and ingress admission sees only the
  trackers left after it.
- Grants use one round-robin pointer per class over ports and a pointer that
  alternates between the classes. Each moves only past what it granted. The
  pointers reset to port 0 and the READ class.
- A port counts grants per slice and class even before the RETRY they answer
  arrives, and spends one on any retried request of that slice and class.
- A well-behaved port spends a grant within the 4096-cycle time-out. The
  model lets only the misbehaving port's reservations expire.

Tag pipeline:

- A tracker holds its line CAM entry from its T5 outcome until its response
  has been handed to the slice response unit. The chain successor is woken
  then, not when the allocation ends.
- Every allocating miss holds a line entry, including a full-line write that
  needs no memory access, so a lookup never meets a busy way without one.
- A write that gets VIC_WAIT takes a line entry, so younger ops of its line
  park behind it.
- A reissue by a tracker that already holds a line entry (set waiter, woken
  chain member, VIC_WAIT) ignores the line's chain. Ignoring only its own
  entry would park a chain head behind its own successor.
- When an op at T5 is reissued because its link has ended, the younger ops of
  its line in T0 to T4 are reissued with it, in order.
- A SET_WAIT outcome is reissued at once when a wake event for its set occurs
  between the cycle its busy ways were taken and its T5.
- A failed fill keeps its way busy until its FILL_FAIL op has rewritten the
  way invalid. The ERROR response and the wake event for the set come at its
  T5.
- Responses that trackers hand over (ACK, ERROR, and DATA from the line
  buffer) leave in the order in which they became ready. DATA of read hits
  leaves in T4 order.

Counterexamples
---------------

Each counterexample below was produced by a model run without the rule that
now fixes it. The directed top-level test that reproduces each one is listed
with the verification plan. They were found with the runs as they stood
before the cuts described above (lowest free tracker, no symmetry, one run
per model size, the bad port in both classes at three trackers). We have not
checked that the cut runs still find them. CR-3 in particular came from a
three-tracker run and may need a bad port in both classes.

.. list-table::
   :header-rows: 1

   * - Case
     - Failing run
     - Fixing rule
   * - CR-1
     - Admission and grant decided independently. Port 1 streams READs into
       every tracker that frees while port 0's retried WRITE waits. The
       overtaking bound fails.
     - Grant first in the cycle.
   * - CR-2
     - One grant per tracker-free event. A tracker that is already free, or
       returns by time-out, stays free while credits are owed. Deadlock.
     - Level-triggered grants.
   * - CR-3
     - Reserve run with one round-robin over (port, class) pairs. Grants of
       the class that the reserve allows place port 1 ahead of port 0 every
       time. Port 0 is overtaken four times and the pattern repeats.
     - Per-class pointers over ports.
   * - CR-4
     - The good port drops a grant that arrives before its RETRY. The
       reservation invariant fails after eight steps.
     - Ports count grants per slice and class.
   * - TP-1
     - Port 1 reads line A twice. The first read misses. When its fill lands,
       the chained second read is woken, hits, and its DATA leaves before the
       first read's DATA from the line buffer.
     - Line entry held until the response is handed over.
   * - TP-2
     - Port 0 writes line A in full. Port 1 reads A twice. The first read's
       CAM view names the write, which completes before the read reaches T4,
       so the read is reissued. The second read, one op behind, hits and
       answers first.
     - Younger ops of the line are reissued with it.
   * - TP-3
     - The set starts with lines 0 and 1 dirty. Port 1 reads line 2 and
       evicts line 0. Port 0 writes line 0 in full twice. The first write gets
       VIC_WAIT, the write-back completes, and the second write, whose view
       still names the write-back, is reissued ahead of the first. The ACKs
       come back out of order.
     - VIC_WAIT takes a line entry.

After the T5 stage was added, two rules of it were removed in turn from a copy of
the tag pipeline model (``tag_empty_read_part``). Without the forwarding of the
outcome in T5 to the op that takes its CAM view in that cycle, a lookup hits a
way with an allocation in flight. Without the check of the link at T5, the run
deadlocks.

We also confirmed the two DR-9 rules with the credit model. Without the
cancelled owed credit and without the time-out, a port that never uses its
grant hangs its class (deadlock in a 23-step trace). With the time-out alone
the slice still makes progress.

Results
-------

The table gives the last ``make model`` run. The tag pipeline runs were made
again after the quota replay was added to the model, one run of each through
its ``make model`` target, on a shared machine with a layout run beside them
(load average about 30 on 8 cores), so the times are wall-clock times under load. The retry runs come from a
second ``make model`` after the liveness split, which rebuilt only them.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Result
     - Time
   * - credit_drain
     - 1,055,664
     - pass
     - 175 s
   * - credit_return
     - 1,055,664
     - pass
     - 74 s
   * - credit_fair
     - 1,589,240
     - pass
     - 101 s
   * - credit_reserve_read
     - 99,924
     - pass
     - 12 s
   * - credit_reserve_write
     - 98,582
     - pass
     - 12 s
   * - tag_empty_read_full
     - 1,107,088
     - pass
     - 54 s
   * - tag_empty_read_part
     - 2,624,989
     - pass
     - 122 s
   * - tag_empty_full_part
     - 929,356
     - pass
     - 42 s
   * - tag_filled_read_full
     - 1,092,643
     - pass
     - 24 s
   * - tag_filled_read_part
     - 2,169,237
     - pass
     - 46 s
   * - tag_filled_full_part
     - 1,093,489
     - pass
     - 24 s

Before the liveness split, the two-tracker run with both liveness properties
took 273 s for 1,055,664 states in the same conditions, too close to the
limit to keep.

What the models leave out
-------------------------

- Credit: the maintenance reserve, more than two ports, the 256 owed limit
  (scaled to 2), the real time-out length, and grant and response latency
  other than "any order".
- Credit, to stay within five minutes: the two liveness properties and the
  overtaking bound are checked in separate runs at two trackers (which loses
  no behaviour, because none of them changes the model), and at three trackers
  the bad port never sends requests of both classes. Its misbehaviour in two
  classes at once (for example holding a WRITE reservation while it streams
  READs) is checked only at two trackers, where no class reserve exists.
- Tag pipeline, to stay within five minutes: port 1 sends one request, not
  two, so per-port order is checked for port 0 only, and a chain has at most
  three members. A run with two requests per port found no error in the
  first 13.2 million states but did not finish within 200 seconds. No run
  has all three request kinds, and the liveness property is checked only
  from the empty set. From the filled set with READs and partial WRITEs the
  search took 65 s for 1,523,181 states, and the liveness pass gave no
  result within the rest of the five minutes. With all three, the run from the filled start
  state gave no result within five minutes through ``make model``, and the
  one from the empty set passed with 2,928,475 states in 255 s.
- Tag pipeline contents: one set, no replacement state (the victim is free),
  no way masks, quotas (only their replay) or no-allocation outcome, no
  stashing, no maintenance, scrubbing or draining, no ECC or poison, and one
  data value per line. A
  partial write therefore wins the whole fill merge, and stale memory data
  shows up only through reads.
- The busy-way query at T2 and the masks added at T3 are modeled as the busy
  ways at the start of the T4 cycle with the allocation in T5 added. The
  replay of a miss after a forwarded end of an allocation in its set is not
  modeled, only that of a set wait.
- The tag row write slot is not modeled as a separate issue. The row seen at
  T4 is taken as exact, which is what the forwarding rule claims.
- Data array bank queues are modeled as performing each access when the tag
  pipeline or tracker issues it, which equals in-order service of one entry.
- Trackers are never reused, so the rule that keeps a tracker until its
  VIC_HIT readers have taken the victim data is not exercised.
- The reset sweep, AXI IDs and stray responses, and write-back buffer hits
  on partly captured victims.
