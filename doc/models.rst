Protocol models
===============

Two protocols of the slice are model-checked with rumur before their RTL is
written: retry and credit between the requester ports and ingress
(``model/credit.m``), and the tag pipeline with its trackers, CAM and
memory ordering (``model/tag_pipe.m``). Both are Murphi models at the
smallest size at which requests collide. ``make model`` installs rumur if it
is missing, makes each run's model from its source with ``sed``, generates C
from it, compiles it with ``cc -O2 -mcx16`` and runs it on four threads
(``MODEL_THREADS``). A run fails when it finds an error or gives no result
within five minutes (``MODEL_TIMEOUT``). A run that is known to find a
starvation of the specification's grant rule (``KNOWN_<run>`` in
``model/model.mk``) is reported as ``KNOWN-FAIL`` when it stops on that error,
and fails on any other result. Outputs go to ``build/model/``. The target is
not part of CI.

.. list-table::
   :header-rows: 1

   * - Run
     - Model
     - Size and scope
     - Checks
   * - ``credit_drain_<class>``
     - ``credit.m``
     - four trackers, one reserved per class and one for maintenance, the bad
       port sends READs (``read``) or WRITEs (``write``), two runs
     - invariants, deadlock, good port can drain
   * - ``credit_return_<class>``
     - ``credit.m``
     - the same, two runs
     - invariants, deadlock, credits and trackers come back
   * - ``credit_fair_<class>``
     - ``credit.m``
     - the same, two runs
     - invariants, deadlock, starvation watch
   * - ``credit_fair_no_maint``
     - ``credit.m``
     - the same without maintenance steps, the bad port sends READs
     - invariants, deadlock, overtakes of the starvation watch
   * - ``credit_wait_no_maint``
     - ``credit.m``
     - the same
     - invariants, deadlock, starvation watch
   * - ``credit_exact_<class>``
     - ``credit.m``
     - the same as ``credit_fair_<class>``, with grants decided on exact
       counts, two runs
     - invariants, deadlock, starvation watch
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

The model has one slice, two ports, both classes and the maintenance
engine. Port 0 is well behaved. It holds new requests of a class while one
of its requests of that class waits for a grant, and it spends a grant only
on a retried request. Port 1 misbehaves. It sends credited requests whether
or not it holds a grant, it never uses a grant, and at some point it may
fall silent for good. Each port has a request queue and a response queue
into the slice. Grants have no queue, so they can overtake the RETRY they
answer.

The slice keeps per (port, class) an owed count and a reservation count, and
per tracker a state (free, reserved for a port and class, claimed by a
credited request on its way, busy with a request, or held by a maintenance
step). It follows the rules of the
interface (admission under the class and maintenance reserves, retry while
any credit of the class is owed, ERROR and one cancelled owed credit for a
credited request without a reservation, time-out of an unused reservation,
per-class port pointers and a class pointer) and the grant rule as the
interface states it. The grant decision, the admission of uncredited
requests and the admission of maintenance steps of a cycle all read one
view, the spare trackers of each class and of maintenance at the end of the
cycle before. Admission takes one tracker off the view for each tracker
already taken in the cycle, the grant included, whatever its class. Ingress
reads the owed counts and reservations of the start of the cycle, so it does
not see the grant made before it in the same cycle.

One ``slice cycle`` rule is one cycle of the slice. It makes the grant, then
either takes one request from the head of one port's queue or starts one
maintenance step, and finally registers the view for the next cycle. A
request and a maintenance step share the ingress allocation port, and a
request that arrives keeps the step out of that cycle. Completions,
maintenance step ends, time-outs and everything the ports do happen between
these rules. The view therefore misses a tracker freed between two cycles
for one cycle, for the grant and admission alike, which is the lag of the
counts register. The rule may also pick no port, so idle cycles exist.

Sizes are scaled down. There are four trackers, one reserved per class and
one for maintenance (4 and 2 of 64 scale to 1 and 1 of 4), so one tracker is
left that no reserve needs. At most two maintenance steps are in flight, so
maintenance can take that tracker as well. The good port has two requester
IDs and the bad port one. Owed counts saturate at 2. Trackers are a
scalarset, so rumur's symmetry reduction stores one state for every
renumbering of the trackers. Admission and grants take any free tracker.
The views are kept in every state, because admission reads them when no
credit is owed, and this makes the runs several times larger than with the
grant's view alone. The views are cleared in the runs with exact counts,
which do not read them.

Each run checks the invariants and deadlock, and one of three further
properties. The bad port sends requests of one class only, READ in one run
and WRITE in the other. The checks are:

- reservations per (port, class) equal the trackers reserved for it, and
  its claimed reservations equal its claimed credited requests in flight;
- for the good port, owed plus reserved equals its retried requests not yet
  readmitted, and reserved equals grants in flight plus grants it holds plus
  credited resends in flight, so no credit or reservation is lost;
- the free trackers cover what every reserve still lacks, and no grant,
  request or maintenance step takes a tracker that exact counts would not
  give it;
- the good port never receives ERROR, an unexpected RETRY or an unexpected
  response, and its owed count never saturates;
- no deadlock (stuttering), and from every state the good port can drain
  (``credit_drain_<class>``), and every tracker can become free with no
  credit owed (``credit_return_<class>``). These are rumur liveness
  properties, which check that such a state is reachable, also after the bad
  port falls silent;
- the starvation watch (``credit_fair_<class>``). While the good port is
  owed a credit of a class and exact counts would grant it, an allocation to
  anyone else that leaves fewer trackers for that class counts as an
  overtake, and a cycle without its grant counts as a wait. An allocation
  from the other class's or maintenance's own reserve leaves as many
  trackers and is not an overtake. Both counts clear with a grant to the
  good port in that class, and more than 3 overtakes or 6 waits is an error.
  ``credit_fair_no_maint`` counts overtakes only (``WATCH_WAIT``).

The watch limits were chosen so that the same model with grants decided on
exact counts passes (``credit_exact_<class>``), so a failure of the watch
comes from the lag.

The specification leaves some timing open, and the model decides it as
follows:

- The view holds every allocation of the cycle before exactly and misses
  only the trackers freed since. This is the interface's view, which takes
  each allocation off the reserve it came from, with the frees lagging by
  one cycle in place of the counts' delay.
- A maintenance step takes a tracker only in a cycle without a request, as
  the ingress does, so at most one tracker is allocated a cycle besides the
  grant.
- A credited request claims one unclaimed reservation of its port and class
  when it enters its port's request queue, which stands for its handshake,
  and carries the result to ingress. Ingress uses the claimed reservation,
  or answers ERROR when the claim found none.
- Ingress decides from the owed counts of the start of the cycle. An
  uncredited request of a class whose last owed credit is granted in that
  cycle is still retried. A RETRY adds no credit when the count was
  saturated at the start of the cycle, even if that cycle's grant lowers it.
- A maintenance step is admitted under the maintenance formula of the
  interface whenever fewer than two steps are in flight, and it ends at any
  time.
- Only the bad port's reservations time out, at any time after their grant
  while no handshake has claimed them, which stands for the 4096 cycles.
- A tracker can end in any cycle after its allocation, also the next one.
  The slice holds a tracker for several cycles, so the model covers shorter
  lifetimes than the slice has.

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
two outcomes ahead of it is a miss or a failed fill, because only these change
the occupancy in the model's one set. A lookup with the check set that would
take a victim is replayed instead and marks its tracker. A marked tracker's
next lookup is issued only with T1 and T2 empty, and nothing else is issued
while it waits at the head of the wake queue. The model asserts that no
marked lookup has the check set, which bounds the quota replays of one
request at one. A copy of the ``tag_empty_read_full`` run in which the marked
lookup issues without the empty slots fails that assertion after 6,731 states.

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
- A well-behaved port spends a grant within the 4096-cycle time-out, and a
  reservation is claimed at the handshake of the credited request, so the
  time the request then waits does not count. The model lets only the
  misbehaving port's unclaimed reservations expire.
- The grant and the admission of uncredited requests and maintenance steps
  read one view, so a freed tracker reaches them in the same cycle and the
  grant takes it first (CR-5 and CR-6).
- The view takes each allocation of the cycle before off the reserve it came
  from, so it is pessimistic only for freed trackers and never hides a due
  grant behind allocations from the reserves (CR-7).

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

Each of CR-1 to CR-4 was produced by a model run without the rule that now
fixes it. They were found with an earlier form of the retry model, at two
and three trackers with grants decided on exact counts, no maintenance, the
lowest free tracker and no symmetry. The present model has not been run
without those rules. CR-5 to CR-7 were found by the model with the grant
reading the counts of the cycle before, admission reading the counts of its
own cycle, and one tracker taken off the view for each allocation of the
cycle before, whatever its reserve. The directed top-level test that sets
up each case is listed with the verification plan.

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
   * - CR-5
     - ``credit_fair_read`` and ``credit_fair_write``. Port 0 has a READ in a
       tracker and a second READ retried, and maintenance holds its reserve
       and the tracker that no reserve needs. A maintenance step ends. In the
       next cycle admission sees the free tracker and the next step takes it,
       while the grant still reads the counts from before, so port 0 gets
       nothing. The states repeat, and port 0 is overtaken without bound.
     - One view for grant and admission. Runs ``credit_fair_read`` and
       ``credit_fair_write`` pass, test ``credit_lag_walk``.
   * - CR-6
     - ``credit_fair_no_maint``. The same loop with requests in place of
       maintenance. Port 0 owes a WRITE credit, and each time a tracker
       frees, an uncredited READ of port 1 is admitted in that cycle, ahead
       of the grant.
     - One view for grant and admission. Run ``credit_fair_no_maint``
       passes, test ``credit_lag_write`` (classes swapped).
   * - CR-7
     - ``credit_wait_no_maint``. Port 0 owes a READ credit and streams
       WRITEs, each taken from the WRITE reserve and ended before the next
       cycle. Every grant decision sees the counts before the last WRITE
       ended and takes one tracker off for it, which is the pessimism by one
       that the interface allows, so the due grant stays hidden for good.
       The loop needs a tracker that ends in the cycle after its
       allocation, which the slice does not do.
     - Allocations taken off their own reserve in the view. Run
       ``credit_wait_no_maint`` passes. No test, see below.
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

CR-5 and CR-6 do not depend on short tracker lifetimes. Whenever a tracker
frees, admission under the old rule sees it one cycle before the grant does,
and a maintenance step or an uncredited request of another class or port
that is waiting in that cycle takes it. The ingress already read the grant's
view for admission, so the design passed both tests before the interface
required it. In ``credit_lag_walk`` a clean walk runs on the maintenance
reserve while a READ credit is owed, and the READ must be granted by the
second tracker that a released fill frees (the bench cannot see whether the
walk had a step waiting for a tracker in that cycle). In
``credit_lag_write`` one full-line WRITE is sent at each of 32 offsets after
a released READ fill, some accepted before the owed READ's grant and some
after, and every one must be retried.

CR-7 needs an allocation from a reserve in every cycle. The reserves of one
class and of maintenance hold six trackers, and a tracker passes T0 to T5
and the two cycles before the counts drop it, so the six cannot give one
allocation a cycle for long, and CR-7 has no top-level test. It showed that
a view that takes every allocation off the shared trackers gives no bound on
the wait without a minimum tracker lifetime. With each allocation taken off
its own reserve the view lags only the frees, and the bound no longer
depends on tracker lifetimes. The model's view takes each allocation off
exactly, while the slice decides the reserve from its registered counts,
which can still hold a tracker of that reserve that has just ended. That is
the same lag for every reader, and it is not modeled separately.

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

The table gives the last run of each model, on a shared machine with a layout
run and bench builds beside it (load average 15 to 30 on 8 cores), with
``make model``'s four threads. The times are wall-clock times under load and
vary by a factor of two or more from run to run. The tag pipeline runs were
made in one ``make model`` with its defaults. The retry runs were made again,
at most two at a time, after the model took the claim of a reservation at the
handshake. ``credit_drain_read`` and ``credit_drain_write`` gave no result
within the five-minute limit on the first try, so all six drain, return and
fair runs were repeated one at a time with ``MODEL_TIMEOUT=1500``. The two
drain runs took longer than five minutes there too, so under this load they
miss the target's limit, and the other runs kept within it. In copies of
``credit_fair_no_maint`` with an assertion against each of two ingress cases
(a request retried on a credit granted in its own cycle, and a credited
request of the bad port whose claim found nothing and that meets a
reservation granted after its handshake), each assertion fails within 1,200
states, so the model reaches both cases.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Result
     - Time
   * - credit_drain_read
     - 1,419,850
     - pass
     - 417 s
   * - credit_drain_write
     - 1,369,376
     - pass
     - 351 s
   * - credit_return_read
     - 1,419,850
     - pass
     - 273 s
   * - credit_return_write
     - 1,369,376
     - pass
     - 202 s
   * - credit_fair_read
     - 2,015,830
     - pass
     - 191 s
   * - credit_fair_write
     - 1,947,028
     - pass
     - 208 s
   * - credit_exact_read
     - 362,760
     - pass
     - 62 s
   * - credit_exact_write
     - 355,724
     - pass
     - 68 s
   * - credit_fair_no_maint
     - 412,738
     - pass
     - 72 s
   * - credit_wait_no_maint
     - 513,014
     - pass
     - 127 s
   * - tag_empty_read_full
     - 2,320,384
     - pass
     - 87 s
   * - tag_empty_read_part
     - 6,067,585
     - pass
     - 211 s
   * - tag_empty_full_part
     - 2,117,074
     - pass
     - 70 s
   * - tag_filled_read_full
     - 1,221,845
     - pass
     - 11 s
   * - tag_filled_read_part
     - 2,639,043
     - pass
     - 33 s
   * - tag_filled_full_part
     - 1,208,119
     - pass
     - 17 s

In an earlier form of the model, in which only the grant read the view and
the view was kept in every state, a run with both liveness properties and
the bad port sending READs took 221 s for 917,576 states on one thread.

What the models leave out
-------------------------

- Credit: more than two ports and more than one slice, the 256 owed limit
  (scaled to 2), the four walk steps in flight (scaled to two), the real
  time-out length and time-outs of the good port, tracker lifetimes and the
  delay from a tracker's last duty to the counts (a tracker ends at any time
  between two cycles), grant and response latency other than "any order",
  and the error records of time-outs and saturation.
- Credit, where the ingress does more than the model: a credited request
  with a reservation that finds no free tracker in the free vector is
  retried and uses its reservation. The model gives each reservation a
  tracker of its own, and in the slice the free vector is current while the
  counts lag, so this cannot happen while the reserves hold. An illegal
  credited request (opcode, range, partition or framing) uses its
  reservation and gets ERROR. The bad port's requests are all legal, and an
  admitted request that ends at once leaves the same counts. Time-outs come
  at most one a cycle and wait a cycle while their pair uses a reservation,
  where the model lets them come at any time.
- Credit, to stay within five minutes: the bad port sends requests of one
  class a run, and the two liveness properties and the starvation watch are
  checked in separate runs. Its misbehaviour in two classes at once (for
  example holding a WRITE reservation while it streams READs) is not
  checked. With both classes, the drain run had seen 3.56 million states
  after 557 s on one thread and gave no result within 600 s.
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
