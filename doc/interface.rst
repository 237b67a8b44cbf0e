Logone-LLC interface
====================

Logone-LLC is a shared last-level cache of eight slices behind one distributor. It has
eight requester ports, one AXI4 master per slice, one APB4 slave for registers and two
level interrupts. Everything runs on one clock (``clk_i``) and one active-low
asynchronous reset (``rst_ni``). Names, widths and encodings given here as package
identifiers are those of ``lgn_pkg``.

Ports
-----

The top level is ``lgn_llc``. Its parameters size every slice, and the shipped design
uses the defaults.

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - Parameter
     - Default
     - Meaning
   * - ``SETS``
     - ``DEFAULT_SETS`` = 2048
     - sets per slice, a power of two, 4 or more
   * - ``WAYS``
     - ``NUM_WAYS`` = 16
     - ways per set, a power of two from 2 to 16
   * - ``TRACKERS``
     - ``NUM_TRK`` = 64
     - trackers per slice, 9 to 64 (see Retry and credit)

Port p is index p of every requester array and slice s is index s of every AXI array.

.. list-table::
   :header-rows: 1
   :widths: 30 8 26 36

   * - Signal
     - Dir
     - Type
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - clock, 450 MHz
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``port_llc_req_valid_i``
     - in
     - 8
     - request transfer valid, per port
   * - ``llc_port_req_ready_o``
     - out
     - 8
     - request transfer ready, per port
   * - ``port_llc_req_i``
     - in
     - 8 x ``lgn_req_t``
     - request transfer
   * - ``llc_port_rsp_valid_o``
     - out
     - 8
     - response transfer valid, per port
   * - ``port_llc_rsp_ready_i``
     - in
     - 8
     - response transfer ready, per port
   * - ``llc_port_rsp_o``
     - out
     - 8 x ``lgn_rsp_t``
     - response transfer
   * - ``llc_port_grant_o``
     - out
     - 8 x 16
     - credit grants, bit slice*2+class
   * - ``llc_mem_ar_valid_o``, ``mem_llc_ar_ready_i``, ``llc_mem_ar_o``
     - out, in, out
     - 8 x ``lgn_axi_ax_t``
     - AXI4 read address channel per slice
   * - ``llc_mem_aw_valid_o``, ``mem_llc_aw_ready_i``, ``llc_mem_aw_o``
     - out, in, out
     - 8 x ``lgn_axi_ax_t``
     - AXI4 write address channel per slice
   * - ``llc_mem_w_valid_o``, ``mem_llc_w_ready_i``, ``llc_mem_w_o``
     - out, in, out
     - 8 x ``lgn_axi_w_t``
     - AXI4 write data channel per slice
   * - ``mem_llc_r_valid_i``, ``llc_mem_r_ready_o``, ``mem_llc_r_i``
     - in, out, in
     - 8 x ``lgn_axi_r_t``
     - AXI4 read data channel per slice
   * - ``mem_llc_b_valid_i``, ``llc_mem_b_ready_o``, ``mem_llc_b_i``
     - in, out, in
     - 8 x ``lgn_axi_b_t``
     - AXI4 write response channel per slice
   * - ``apb_llc_psel_i``, ``apb_llc_penable_i``, ``apb_llc_pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``apb_llc_paddr_i``, ``apb_llc_pwdata_i``
     - in
     - 12, 32
     - APB4 address and write data
   * - ``apb_llc_pstrb_i``, ``apb_llc_pprot_i``
     - in
     - 4, 3
     - ignored
   * - ``llc_apb_pready_o``, ``llc_apb_prdata_o``, ``llc_apb_pslverr_o``
     - out
     - 1, 32, 1
     - APB4 completion
   * - ``llc_irq_error_o``
     - out
     - 1
     - error interrupt, level
   * - ``llc_irq_maint_o``
     - out
     - 1
     - maintenance-done interrupt, level

Every valid/ready pair is an ordinary handshake. A transfer takes place in a cycle in
which both are high. Once valid is high, the sender keeps it high and the payload
unchanged until the transfer. The receiver may make ready depend on valid, and the
sender must not make valid depend on ready. Outputs of the block follow the same rule.

Addresses and encodings
-----------------------

A byte address has 52 bits (``ADDR_W``). The line address is ``addr[51:6]``, the
offset in the line is ``addr[5:0]``, the set is the low ``log2(SETS)`` bits of the line
address and the tag is the rest of the line address. The slice of a line is
``slice_of_line(line)`` in ``lgn_pkg``: slice bit i is the XOR of every line address bit
whose index modulo 3 equals i. Any three consecutive line address bits therefore map
onto three independent slice bits, and every power-of-two stride of one line or more
visits the eight slices evenly. The slice bits are not removed from the set index, so
every set of every slice is used.

A line has two 32-byte beats. Line beat b holds line bytes 32b to 32b+31, and byte i of
a beat transfer is byte 32b+i of the line.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Encoding
     - Value
     - Meaning
   * - ``OPC_READ``
     - 0
     - read, READ class
   * - ``OPC_WRITE``
     - 1
     - write, WRITE class
   * - ``OPC_STASH``
     - 2
     - write from an I/O device, WRITE class, allocates only when the partition's
       ``STASH.EN`` is set
   * - other opcodes
     - 3 to 15
     - illegal
   * - ``CLS_READ``, ``CLS_WRITE``
     - 0, 1
     - request class (``class_of_opcode``). Opcodes other than 0, illegal ones
       included, are of the WRITE class.
   * - ``RSP_DATA``
     - 0
     - one beat of read data
   * - ``RSP_ACK``
     - 1
     - a write or stash is complete
   * - ``RSP_ERROR``
     - 2
     - the request was illegal or failed
   * - ``RSP_RETRY``
     - 3
     - the request was not admitted, retry with a credit

Request channel
---------------

A request is one or more transfers on its port's request channel. The first transfer is
the header and carries the first data beat, if any. Later transfers carry only data,
and their header fields are ignored. A request ends with the transfer that has ``last``
set, and its transfers are taken together (no transfer of another request of that port
goes between them).

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - Field
     - Width
     - Meaning
   * - ``addr``
     - 52
     - byte address of the first byte
   * - ``len``
     - 6
     - bytes minus one
   * - ``opcode``
     - 4
     - ``lgn_opcode_e``, other codes are illegal
   * - ``part``
     - 8
     - partition ID, 0 to 15 are legal
   * - ``rid``
     - 8
     - requester ID, returned with every response to the request
   * - ``credited``
     - 1
     - the request uses a reservation granted by its slice for its class
   * - ``data``
     - 256
     - one line beat of write data
   * - ``strb``
     - 32
     - byte strobes of ``data``
   * - ``poison``
     - 1
     - the data of this beat is poisoned
   * - ``last``
     - 1
     - final transfer of the request

The byte range of a request is offset to offset plus ``len``, with offset =
``addr[5:0]``. It touches line beat 0 when offset is below 32 and line beat 1 when offset
plus ``len`` is 32 or more.

- A read is one transfer with ``last`` set. Its ``data``, ``strb`` and ``poison`` are
  ignored.
- A write or stash carries one data transfer for each line beat that its range touches,
  lower line beat first, with ``last`` on the final one. A range inside one beat is one
  transfer.
- The written bytes are the strobed bytes inside the range. Strobes outside the range
  are ignored. A write with no written byte is still a write, and a line it hits or
  allocates is marked dirty.
- A write is full-line when offset is 0, ``len`` is 63 and all 64 bytes are strobed.
- ``poison`` marks every 64-bit word of the line that holds a written byte of that beat
  as poisoned. A poisoned word stays poisoned until all eight of its bytes are written
  in one request without poison. The data of a poisoned word is undefined.

A request is illegal in the following cases, checked in this order for the logged
code: an opcode above 2 (``ERR_REQ_OPCODE``), offset plus ``len`` above 63
(``ERR_REQ_CROSS``), ``part`` 16 or above (``ERR_REQ_PART``), and ``credited`` set with
no reservation for its port, slice and class (``ERR_REQ_CREDIT``). An illegal request
gets one ERROR, all of its transfers up to the one with ``last`` are dropped whatever
their number, it is logged in the request error record, and it makes no lookup and
takes no tracker. A credited request without a reservation also cancels one credit owed
to its port for that slice and class, when one is owed.

A legal request breaks the framing when its number of transfers is not the one given
above: one for a read, and one for each line beat that the range of a write or stash
touches. Such a request is handled as follows:

- It gets one ERROR, is logged as ``ERR_REQ_FRAME`` with its address, makes no lookup
  and takes no tracker. A write or stash that breaks the framing writes nothing.
- It gets ERROR even when it would otherwise be retried, and it adds no owed credit.
- When ``last`` comes before the expected final transfer (too few), the request ends
  at the transfer with ``last``.
- When the expected final transfer comes without ``last`` (too many), it and every
  later transfer up to the one with ``last`` are dropped.

In either case the port's next transfer is the header of a new request, which is
checked as usual. An illegal request is logged with its illegal code whatever its number
of transfers. The block decides every response by the second transfer of a request, so
the ERROR of a request of three or more transfers can reach the port before the
transfer with ``last``. A credited request that has a reservation uses it when it gets
ERROR for its opcode, range, partition or framing, and the tracker returns to the pool.
Illegal requests and requests that break the framing never hang the block, and other
ports are not affected by them.

Response channel
----------------

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - Field
     - Width
     - Meaning
   * - ``rtype``
     - 2
     - ``lgn_rsp_type_e``
   * - ``rid``
     - 8
     - ``rid`` of the request answered
   * - ``data``
     - 256
     - DATA only: one whole line beat
   * - ``poison``
     - 1
     - DATA only: a word of this beat is poisoned or uncorrectable
   * - ``last``
     - 1
     - final transfer of the response
   * - ``slice``
     - 3
     - RETRY only: the slice of the request's address
   * - ``cls``
     - 1
     - RETRY only: the class of the request

Every request that completes a handshake on its port gets exactly one response:

- A legal read gets one DATA transfer for each line beat that its range touches, beat 0
  first, with ``last`` on the final one. Each carries the whole 32-byte line beat.
- A legal write or stash gets one ACK.
- A request that is not admitted gets one RETRY.
- An illegal request, a request that breaks the framing, a read or partial write whose
  fill failed, and a write without allocation whose memory write failed get one ERROR.

ACK, ERROR and RETRY are one transfer with ``last`` set. Fields that do not apply to a
response type carry no meaning and are not checked. The transfers of one response are
contiguous on the port, and responses to different requests, also of one port, can be
returned in any order. A port must keep accepting responses however its request
channel is stalled, because a response held at a port can hold up reads of other ports
in the same slice (the response bound below counts it).

An ACK is given once the write is visible to every later request: any request that
completes its handshake at any port after the ACK handshake sees the written data.
The same holds for the data returned by a read.

The one exception is a line whose write-back gets a BRESP error (``ERR_AXI_BRESP``, see
Errors). A read answered from the write-back buffer before the B returns the written
data. A read looked up after the B misses and returns memory's data, which can be older,
because memory may or may not have taken the failed write.

Retry and credit
----------------

Each slice has ``TRACKERS`` trackers (64 by default). A legal request is admitted when
a tracker is available for its class, and an admitted request holds its tracker until
its response has been handed over and any memory write that it caused has completed.
Each class keeps 4 trackers (``CLASS_RESERVE``) that the other class cannot take, and
maintenance keeps 2 (``MAINT_RESERVE``). An uncredited READ-class request is admitted
only when

   F > max(0, 4 - W) + max(0, 2 - M)

where F is the number of trackers neither in use nor reserved, W the number of
WRITE-class trackers in use or reserved and M the number of maintenance trackers in
use. The WRITE class follows the same rule with the READ-class count in place of W.
A credited request with a reservation is always admitted. A maintenance step is
admitted only when F > max(0, 4 - R) + max(0, 4 - W), with R the READ-class count
taken like W. That never holds with fewer than 2 * 4 + 1 trackers, so ``TRACKERS`` must
be 9 to 64, and at 9 every class and a memory read below the read limit stay reachable.
At most ``TRACKERS`` * 3 / 4 trackers of a slice (48 by default) have a memory read
issued and not yet filled.

A tracker's last duty is the latest of these events: its response handed to the slice
response unit, the outcome of its install or fill-fail op, the last read of its victim
line by another tracker, the B of its memory write, and its AXI error event on the error
port.
The slice's tracker counts drop a tracker two cycles after its last duty, or three
cycles after it when the last duty is the B or the outcome of an install or fill-fail
op, because both are registered before they reach the trackers. A request can therefore be retried up to that many cycles after
the last duty of a tracker. A failed read or write sends its error event in the cycle
after its R or B, and its tracker is held for that cycle.

- An uncredited request that is not admitted, or that arrives while its slice owes any
  credit for its class, gets RETRY with its slice and class. The slice then owes its
  port one credit for that class.
- Grants come before admission. The grant decision and the admission of uncredited
  requests and maintenance steps all read one view of the trackers. It is built from the
  tracker counts of the cycle before, which hold the allocations up to two cycles before.
  Each allocation outside a reservation and each grant made in the cycle before is taken
  off the reserve of its own class or of maintenance while those counts show that reserve
  short, and off the trackers that no reserve needs otherwise. When the view shows a
  tracker free that a class with credits owed may take under the reserves, the slice
  reserves it for one owed (port, class) and pulses the grant bit slice*2+class of that
  port for one cycle, whatever made the tracker free (a completion, an expired
  reservation, or a reserve that stopped binding). A slice makes at most one grant per
  cycle.
- Uncredited requests and maintenance steps admitted in a cycle see only the trackers
  left in the view after that cycle's grant, which takes one tracker off whatever its
  class. A freed tracker therefore reaches the view of every requester in the same
  cycle, and a class with credits owed gets it first. No maintenance step and no request
  of the other class can take it in the cycle before the grant sees it.
- The view is the exact pool state of a slice whose trackers are released when the
  counts drop them, so it is never optimistic, and neither a grant nor an admission
  takes a tracker that the reserves keep for another class or for maintenance. It is
  pessimistic only for trackers released since those counts, and by the same trackers
  for every requester. A tracker that a class with credits owed may take is therefore
  granted in the cycle after the counts drop it, unless the grant of that cycle goes to
  the other class, and no stream of allocations from the reserves can hide it for
  longer, whatever the tracker lifetimes.
- The owed count falls by one with each grant and the port holds one more reservation
  there.
- Each class has its own round-robin pointer over the ports, and a class pointer
  alternates between the classes when both have a port that can be granted. A pointer
  moves only past the port or class that it granted. After reset every pointer is at
  port 0 and the READ class.
- The port resends a retried request with ``credited`` set. It uses one reservation
  of its port, slice and class and is admitted. A port may use a reservation for any
  request of that class to that slice.
- A credited request claims its reservation at the handshake of its first transfer on
  the port, and it takes the oldest unclaimed reservation of its port, slice and class.
  Counting the cycle of the grant pulse on ``llc_port_grant_o`` as cycle 0, a handshake
  in cycles 0 to 4095 (``RSV_TIMEOUT`` - 1) claims the reservation. A claimed
  reservation is used when the request reaches the slice, however long the request
  waits in the distributor or behind other ports, and it no longer times out. A
  handshake before cycle 0 does not claim it.
- Every credited request claims a reservation of its own, in the order of the
  handshakes, so several credited requests of one port, slice and class can be in
  flight together. A credited request whose handshake finds no reservation to claim has
  no reservation and is illegal (see above).
- A reservation that no handshake has claimed by cycle 4095 is returned to the pool in
  cycle 4097 and logged as ``ERR_REQ_RSV_TIMEOUT``.
- The owed count of a port, slice and class saturates at 256 (``OWED_MAX``). A RETRY
  when it is already 256 is still sent, is logged as ``ERR_REQ_OWED_SAT`` and adds no
  credit.

Grants travel on a vector without ready, while RETRY goes through the port's response
queue, so a grant can reach the port before the RETRY that it answers. A port must
therefore count grants per slice and class whether or not it has seen the RETRY yet,
and spend one on a retried request of that slice and class. A well-behaved port spends
every grant within the 4096-cycle time-out and should hold new uncredited requests for
a slice and class while it waits for a grant there, because each would only draw
another RETRY. The retry and credit rules here come out of a model check of the
protocol with one well-behaved and one faulty port, which found starvation when
admission could take a tracker before the grant or saw a released tracker a cycle
before it, a hang when grants were made only on a tracker's release, and unbounded
overtaking with one round-robin pointer over (port, class) pairs.

Memory interface
----------------

Each slice has its own AXI4 master with 256-bit data, 52-bit addresses and 6-bit IDs.
The ID of every transaction is the index of the tracker that issued it. A tracker has
at most one read and one write outstanding, so read IDs are unique among outstanding
reads and write IDs among outstanding writes.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Transaction
     - Form
   * - fill (read miss, partial write miss, read without allocation)
     - AR of the line address (``addr[5:0]`` zero), ARLEN 1, ARSIZE 5 (32 bytes), INCR
   * - write-back of a dirty line (victim, clean, invalidate, drain)
     - AW of the line address, AWLEN 1, AWSIZE 5, INCR, two W beats with all strobes set
   * - write or stash without allocation
     - as a write-back, with the request's written bytes as strobes (a beat with no
       written byte has all strobes clear)

AxLOCK, AxCACHE, AxPROT and AxQOS are 0. AxCACHE 0 is non-bufferable, so a B comes
from the final destination, which the done report of a flush relies on. RUSER and WUSER carry one poison
bit per beat: WUSER is set when any word of the beat is poisoned or uncorrectable, and
a set RUSER marks every word of that beat poisoned. W beats follow AW order and are
never interleaved. They may be sent before, with or after their AW, as AXI4 allows.
WLAST is set on the second beat.

The block accepts R beats interleaved across IDs and R and B in any order across IDs.
The first R beat of a burst is line beat 0. RLAST is not used, and the beat count
decides. RREADY and BREADY can be low for some cycles, but every beat and response is
taken within a bounded time.

- An R beat matches when a read with its ID has completed its AR handshake in an
  earlier cycle and has had fewer than two beats. A B matches when a write with its ID
  has completed its AW handshake and its last W beat in earlier cycles and has no B
  yet.
- Every other R beat or B is stray. It is accepted, dropped and logged
  (``ERR_AXI_STRAY_R`` or ``ERR_AXI_STRAY_B``, one event per beat).
- RRESP SLVERR or DECERR on either beat of a fill fails it (see Errors). EXOKAY is taken
  as OKAY.
- BRESP SLVERR or DECERR is logged as ``ERR_AXI_BRESP`` with the line address.

At most one AXI transaction is outstanding for any one line in the whole block, from
its AR or AW becoming valid until its last R beat or its B. In particular no read or
write of a line is issued while a write-back of that line is chosen or outstanding.

Reset
-----

The block has one clock and one reset domain, and the requesters and the memory fabric
share it. A reset of the block is a reset of all three. The block does not recognize
responses or transfers from before a reset, so a requester or a memory that is not
reset with it is outside this specification, and no part of the block can be reset
alone.

``rst_ni`` is asserted asynchronously and released inside the block through a two-flop
synchronizer, so the logic leaves reset two cycles after ``rst_ni`` rises. While the
logic behind a port is in reset, that port accepts no transfer and offers none: request
ready, response valid, grants, AXI valid and ready outputs, ``PREADY`` and both
interrupts are low.

- After reset every slice sweeps its tag and replacement arrays, one set per cycle, so
  the sweep takes SETS cycles. It leaves every line invalid, every HG 0 and every
  recency list with partition i at position i. ``STATUS.SWEEP_DONE`` shows each slice.
- Every requester port holds ready low until every slice has finished its sweep. Ready
  rises within SETS + 16 cycles of ``rst_ni`` rising, the two synchronizer cycles
  included.
- APB can be used from the first cycle after ``rst_ni`` rises. An access started while
  the logic is still in reset is held with wait states until reset has ended, then
  completes normally. Configuration written during the sweep is kept as pending.
- Reset loses the cache contents, including dirty data, and clears every tracker,
  credit, reservation, counter, error record and interrupt. Registers return to their
  reset values, and the replacement state of every partition is PHG 15, sPHG 0, hit
  and miss flags clear and not thrashing.
- No AXI transaction is issued before the sweeps have finished.

Lookups and outcomes
--------------------

Every admitted request is looked up in its slice. The lookups of one slice are
performed one at a time in one order, the lookup order, and each lookup sees the
effect of every lookup before it. A request can be looked up more than once (when it
waits behind another request to its line or for its set), and its final lookup is the
one that decides its result.

- Read hit. The requested beats are returned from the data array.
- Write or stash hit. The written bytes are merged into the line, which becomes dirty.
  Its owner does not change.
- Miss with allocation. A victim way is chosen and rewritten at once with the new line,
  owned by the requesting partition. A dirty valid victim is written back. A read or a
  write that is not full-line fetches the line from memory, and the written bytes are
  merged over the fill. A full-line write needs no fill. The way is busy from this
  lookup until the line has been written into it and installed (or until a failed fill
  has set it invalid).
- Miss without allocation. No way is eligible under the way mask and quota, or the
  request is a STASH and its partition's ``STASH.EN`` is clear. A read is served from a
  fill that is not installed. A write or stash is written to memory with its strobes
  and acknowledged after its B.
- Set wait. Eligible ways exist, but every one of them is busy. The request waits until
  an allocation in its set ends, and is then looked up again. Set waiters are woken
  oldest first.

A read installs a clean line. A write or stash that allocates installs a dirty line.

Ordering
--------

The table gives the outcome wherever requests meet on one line or one resource.
"Serial order" means the result equals that of performing the requests one at a time in
lookup order. That order places a request after every request whose response
handshake completed before its own request handshake. The one exception follows a
write-back that gets a BRESP error, as the table shows.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Two requests to one line from one port in one class
     - Performed in acceptance order at the port. Their responses can return in any
       order.
   * - Requests to one line from different ports, or in different classes from one port
     - Order is free. The result follows a serial order, in which each request sees
       every request before it.
   * - Requests to different lines of one set
     - Order is free, with a serial order per slice. Victims and replacement state
       follow that order.
   * - Many reads of one resident line, from any ports
     - All hit and run back to back. A hit never waits for another hit.
   * - A request to a line whose allocation (fill or full-line write) or memory access
       without allocation is in flight
     - Waits until that access has ended, then is looked up again, in the order the
       requests reached the line.
   * - A read of a line whose write-back is chosen or outstanding (the line has just
       been evicted)
     - Served from the write-back buffer with the line's last contents, once the victim
       data has been read out of the data array. Nothing is installed, and the lookup
       changes no replacement state and counts as neither hit nor miss.
   * - A read of a line after its write-back got a BRESP error (``ERR_AXI_BRESP``)
     - Misses and returns memory's data. Memory may or may not have taken the failed
       write, so the read can return older data than an earlier read answered from the
       write-back buffer. Serial order does not hold for such a pair.
   * - A write or stash to a line whose write-back is chosen or outstanding
     - Waits for the write-back's B, then is looked up again and normally misses.
   * - All eligible ways of a set busy
     - Set wait, as above. No request gets a response before its final lookup.
   * - No eligible way
     - Miss without allocation, as above. Later requests to that line wait for its
       memory access.
   * - Maintenance under traffic
     - See Maintenance. Requests and maintenance steps on one line follow a serial
       order. Maintenance skips busy ways and returns to them.
   * - Patrol scrub under traffic
     - Changes no data and no replacement state. A correction is one atomic read,
       correct and write, so it never lands over a newer write.
   * - Interval boundary in the same operation as a hit that raises sPHG
     - The hit belongs to the ending interval, so the sPHG it raises goes into the new
       PHG. The next lookup uses the new PHG and configuration.
   * - Configuration write under traffic
     - Takes effect at the next boundary of each slice, see Registers.
   * - Reset under traffic
     - Everything in flight is lost, see Reset.

Replacement and partitioning
----------------------------

The policy is application-aware replacement with hit-gap counters, as in "ACR:
Application Aware Cache Replacement for Shared Caches in Multi-Core Systems",
section 3.2, with the partition ID in place of the core ID. The rules below let a
reference model predict every hit, miss and victim while at most one request per set
is in flight, where a write-back counts as in flight until its B. Lookups to different
sets of a slice interact only through the interval miss counter and the occupancies.
Near an interval boundary, or while a quota limits allocation, the prediction also
needs the order of lookups across sets, which is not visible at the ports. A testbench
that needs exact prediction there keeps one request per slice in flight.

State
~~~~~

Each slice keeps its own state:

- per way: valid, dirty, owner partition and a hit-gap counter HG (0 to 15, ``HG_MAX``);
- per set: a recency list of the 16 partitions, most recent first;
- per partition: predicted hit-gap PHG, shadow value sPHG, a hit flag, a miss flag, a
  thrash state (normal, one miss-only interval, thrashing), a phase bit, the occupancy
  (valid lines owned), and the active way mask, quota and stash enable;
- a miss counter for the interval.

After reset every partition has PHG 15, sPHG 0, both flags clear, normal thrash state
and phase 0. Every way is invalid with HG 0, and position i of every recency list holds
partition i.

Monitor sets
~~~~~~~~~~~~

Set s of a slice is a monitor set of partition ``monitor_part(s[8:0])`` when
``is_monitor_set(s, log2(SETS))`` is true, both functions of ``lgn_pkg``. The low nine set
bits pick the partition (bits 3 to 0 XOR bits 7 to 4, with bit 8 XORed into bit 0), and a slice with more
than 512 sets keeps a set as a monitor set only when its upper bits equal a fold of its
low nine bits. Bit j of the fold is the XOR of the set bits i, 0 <= i <= 8, with
i mod (log2(SETS) - 9) = j, and the set is a monitor set when its bits log2(SETS) - 1
to 9 equal the fold. With 512 sets or more, each partition therefore has exactly 32 monitor
sets per slice and no set monitors two partitions. Every set bit takes part, so the
monitor sets spread over the slice and do not line up with power-of-two strides. At 512
sets every set is a monitor set of one partition.

Below 512 sets every set is still a monitor set, of the partition that ``monitor_part``
gives for its index zero-extended to nine bits, so some partitions have fewer than 32 or
none (at 4 sets, sets 0 to 3 monitor partitions 0 to 3). Such builds serve the proofs
and do not meet the 32 monitor sets per partition that the shipped sizes give.

The effective PHG of partition q in set s is 15 when s is a monitor set of q, and PHG of
q otherwise. A line of q is expired when its HG is above its owner's effective PHG, and
its remaining life is effective PHG minus HG (negative once expired).

Update at a lookup
~~~~~~~~~~~~~~~~~~

Only a request's final lookup updates the state, and only when it is a hit, a miss with
allocation or a miss without allocation. Set waits, lookups that wait behind another
request to the line, and reads served from the write-back buffer change nothing. For a
lookup by partition p in set s:

- Hit on way h owned by q. q's hit flag is set, and sPHG of q rises to HG of h when HG
  of h is above it. When q is p, HG of h is cleared. When q is another partition, HG of
  h is left alone.
- Miss (with or without allocation). p's miss flag is set and the slice miss counter
  increments. With allocation, the victim way becomes valid, owned by p, with HG 0.
- Aging. In access mode (``CTRL.AGING_MISS`` 0) every lookup ages p. In miss mode only
  misses age p. Aging increments the HG of every valid line of p in the set, saturating
  at 15, except the line that was hit or inserted by this lookup. Lines of other
  partitions are never aged.
- Recency. p moves to the front of the set's recency list on every lookup.
- Occupancy. An allocation adds one to p and takes one from the victim's owner when the
  victim was valid.

The victim is chosen from the state before the lookup's own update. A hit on another
partition's line credits the line's owner, because that is whose reuse the hit shows.
Stashed lines are a case in point: an I/O partition never hits its own stashed lines,
and without this rule it would be judged thrashing and its stashed lines would be
evicted before the consumer reads them.

Victim choice
~~~~~~~~~~~~~

For a miss by partition p:

1. The eligible ways are the ways set in p's active way mask. When p's occupancy is at
   or above its active quota, only the eligible ways that hold a valid line of p stay
   eligible.
2. With no eligible way, the request is a miss without allocation.
3. Busy ways and ways with an uncorrectable tag entry are removed. With none left, the
   request is looked up again later: after an allocation in the set ends when a busy
   way was eligible (set wait), or at once otherwise, because the lookup rewrites the
   uncorrectable entries invalid and they are candidates at the next lookup.
4. The first rule that leaves a candidate picks:

   a. an invalid way, lowest index first;
   b. a line whose owner is over its quota (occupancy above quota);
   c. an expired line;
   d. any line.

   Within rules b to d the smallest remaining life wins, then the owner that is least
   recent in the set's recency list, then the lowest way.

No eligible way means no allocation, rather than a victim outside the mask or over the
quota, because either of those would break the isolation that the mask and quota
exist to give.

Intervals
~~~~~~~~~

An interval ends in a slice at the lookup that brings its miss counter to 2^k, with k
the active ``CTRL.INTERVAL_LOG2``, or when ``CMD.END_INTERVAL`` is written. That lookup is
the last of the old interval, and a boundary caused both ways at once is one boundary.
At the boundary, for each partition:

- hit flag set: PHG becomes sPHG + 1, at most 15, the thrash state becomes normal and
  the phase 0;
- miss flag set, hit flag clear, thrash state normal: PHG becomes 15 and the thrash
  state becomes one miss-only interval;
- miss flag set, hit flag clear, thrash state one miss-only interval or thrashing: the
  state becomes thrashing, PHG becomes the phase bit, and the phase toggles (PHG is 0
  in the first thrashing interval, then 1, 0 and so on);
- neither flag set: PHG, thrash state and phase are left as they are, so a paused
  partition keeps its lines.

Then sPHG, the hit flag, the miss flag and the miss counter are cleared, and the pending
configuration becomes active. The next lookup uses the new values even if it was
already under way.

A thrashing partition alternates between 0 and 1 rather than staying at 15 (the
choice the reference leaves open). A streaming partition at 15 would hold up to 15
ways of every set for a whole interval and undo the isolation of the other partitions.
Its monitor sets still keep its lines for a gap of 15, so any reuse is seen there and
the partition leaves the thrashing state within one interval of it. Below 512 sets a
partition without a monitor set can stay in the thrashing state.

Way masks, quotas and stashing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- A way mask limits allocation only. Lines in ways outside the mask stay valid, hit and
  are evicted normally, so a mask change loses no data. A partition at its quota whose
  own lines in a set all sit outside its mask gets no allocation in that set until
  other partitions evict them.
- Allocation never raises a partition's occupancy above its quota.
- When a slice activates a quota below a partition's occupancy, its maintenance engine
  drains that partition. It walks the sets from 0 upward and the ways from 0 upward and
  evicts the partition's lines (writing back dirty ones) until the occupancy equals the
  quota. A busy way is revisited once its allocation ends, as in a walk. A drain ends
  after one pass over the sets, and a partition still over its quota then is logged as
  ``ERR_DRAIN_OVER_QUOTA``. Meanwhile
  its lines are preferred victims by rule b. A drain step evicts a line only if the
  partition is still over its quota at that step, so a drain never takes the occupancy
  below the quota, and the drain ends early once the occupancy equals the quota. A step
  that meets an operation in flight that may take the partition to its quota, or the end
  of an interval, is revisited like a busy way. A revisited drain step enters the tag
  pipeline behind two empty slots, so it is decided on exact occupancy and is not
  revisited again for operations in flight. A step that lands in the cycle of a boundary
  may leave the occupancy at the quota on either side of it.
  Partitions that go over their quota at one boundary are drained one after another,
  lowest first.
- A STASH allocates like a WRITE when its partition's ``STASH.EN`` is set. Otherwise a
  STASH hit updates the line in place and a STASH miss is written to memory without
  allocation.
- Occupancy changes only for a line that was valid, and never goes below zero. It is
  decremented for a valid victim, an invalidation, a drain eviction, a failed fill and
  an uncorrectable tag entry whose replacement entry was valid with good parity.

Maintenance and scrubbing
-------------------------

A maintenance command is written through ``MAINT_CMD`` (see Registers). Clean writes
back every dirty line in scope and keeps it valid and clean. Invalidate writes back
every dirty line in scope and then invalidates it, so no data is lost. The scope is one
line (sent to its slice only), one partition, or every line (sent to every slice). A
slice walks its sets, one way per step, while requests continue.

When the command reports done:

- every line in scope that was dirty when the command was accepted has been written
  to memory with data at least as new as at that moment, and every such write has had
  its B;
- for invalidate, every line in scope that was valid when the command was accepted has
  been invalidated at least once. Lines allocated after that can still be valid.

After a clean or invalidate of every line with no traffic in flight, memory equals the
data written by the requests. An invalidate changes occupancy, a clean does not, and
neither changes HG or recency of the remaining lines. Maintenance lookups are not
counted as hits or misses.

Walks
~~~~~

Each step of a walk is one maintenance lookup of one way in the tag pipeline. The walk
visits the sets from 0 upward and the ways of each set from 0 upward, and a command by
address is a single lookup of its line. A step acts only on a valid line in scope.
Clean writes a dirty line back and leaves it valid and clean. Invalidate writes a dirty
line back and invalidates the line, clean or dirty. The write-back is made by a
maintenance tracker and is ordered with requests to the line exactly as the write-back
of an evicted line is (see Ordering), so a read in the meantime gets the line's last
contents and a write waits for the B. A step that finds its way busy skips it, and the
walk returns to that way once the allocation that holds it has ended, so every way in
scope is handled.

While the walk has a step ready it gets at least one tag pipeline slot in every 16
cycles in which the pipeline can issue, and it takes other slots only when no request or
wake-up is waiting. The pipeline cannot issue while the data array is full or while a
fill or scrub read that was refused for 16 cycles holds it, and the walk then waits as
well. A step that changes a tag row needs one more slot for the row write, so requests
keep at least 14 of every 16 cycles in which the pipeline can issue, and the walk always
progresses. The walk has at most 4 steps in flight and each step holds a tracker, from
the maintenance reserve or from trackers that no class reserve needs.

After the last step of its walk, a slice records every tracker that has a memory write
chosen or outstanding, whatever caused the write, and it is done when each of those
writes has had its B. This covers a dirty line that a request evicted before the walk
reached its set.

- A command written during the reset sweep is held and starts when the sweep ends.
- A ``MAINT_CMD`` write while ``MAINT_STATUS.BUSY`` is 1 is refused (see Refused
  writes), and the running command goes on.
- A reset during a command ends it. ``MAINT_STATUS`` reads zero afterwards and no
  interrupt is raised, and the cache contents are lost as with any reset.
- A slice runs one walk at a time. A command that arrives during a drain waits for the
  drain to end, and a drain that becomes due during a command waits until its slice
  has finished its part of the command. When both wait, the command goes first. Neither is lost.

Patrol scrub
~~~~~~~~~~~~

Every ``SCRUB.PERIOD`` cycles the scrubber of a slice sends one scrub step through the
maintenance slot. The step reads the tag row and the replacement row of the scrub set
and corrects them as a lookup does, then reads both beats of the first valid way of
that set at or after the scrub way that is neither busy nor uncorrectable. Each beat is
corrected in place in one atomic read, correct and write, so the correction never lands
over a newer write, and an uncorrectable word stays poisoned. The next step starts at
the following way. When the set has no such way left, the scrubber moves to the next
set, so an empty set takes one period. Busy ways are skipped and are not revisited.
What a step finds is logged at the granularity of Error records: at most one event for
the tag row and at most one for each data beat. A scrub step takes one maintenance slot
and one tracker, like a walk step, and goes ahead of the walk's next step when both are
ready.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Case
     - What the block does
     - Logged
   * - opcode 3 to 15
     - ERROR, transfers dropped up to ``last``, no lookup
     - ``ERR_REQ_OPCODE`` with the address
   * - range crosses the line (offset + ``len`` > 63)
     - ERROR, as above
     - ``ERR_REQ_CROSS``
   * - ``part`` 16 or above
     - ERROR, as above
     - ``ERR_REQ_PART``
   * - credited request without a reservation
     - ERROR, as above, and one owed credit of its port, slice and class is cancelled
     - ``ERR_REQ_CREDIT``
   * - legal request with too few or too many transfers
     - ERROR, transfers dropped up to ``last``, no lookup, nothing written
     - ``ERR_REQ_FRAME`` with the address
   * - reservation unused for 4096 cycles
     - the tracker returns to the pool, no response
     - ``ERR_REQ_RSV_TIMEOUT`` with port and class
   * - owed count at 256
     - RETRY as usual, no credit added
     - ``ERR_REQ_OWED_SAT`` with port and class
   * - RRESP error on a fill for an allocation
     - the requester gets ERROR (read, partial write or stash), the line is not
       installed, the way becomes invalid and the write is not performed
     - ``ERR_AXI_RRESP`` with the line address
   * - RRESP error on a read without allocation
     - ERROR
     - ``ERR_AXI_RRESP``
   * - BRESP error on a write without allocation
     - ERROR instead of ACK
     - ``ERR_AXI_BRESP``
   * - BRESP error on a write-back
     - the line is not in the cache any more (or is clean), so memory holds stale
       data. No retry. A read of the line answered from the write-back buffer before
       the B arrived returns the written data, and a later read returns memory's data.
     - ``ERR_AXI_BRESP`` with the line address
   * - stray R beat or B
     - accepted and dropped
     - ``ERR_AXI_STRAY_R`` or ``ERR_AXI_STRAY_B`` with the ID
   * - single-bit tag error
     - corrected, the row is rewritten, the lookup is unaffected
     - ``ERR_TAG_CE``
   * - double-bit tag error on a way that is not busy
     - the entry never hits and is rewritten invalid, occupancy as above. The line's
       contents are lost, and a later request to it misses.
     - ``ERR_TAG_UE`` with set and way
   * - double-bit tag error on a busy way
     - the entry is rebuilt from the allocation in flight, nothing is lost
     - ``ERR_TAG_UE``
   * - single-bit data error
     - corrected data is used and the word is corrected in place
     - ``ERR_DATA_CE``
   * - double-bit data error
     - the beat is returned with ``poison`` set, or written back with WUSER set. The
       word is rewritten with the sticky pattern, so it stays uncorrectable.
     - ``ERR_DATA_UE`` at every read that finds it
   * - partial write into a beat with an uncorrectable word
     - the word becomes clean only if all eight of its bytes are written, and is stored
       poisoned otherwise
     - ``ERR_DATA_UE``
   * - partial write into a beat with a correctable word
     - corrected, then merged, nothing lost
     - ``ERR_DATA_CE``
   * - poisoned word (from a requester or RUSER)
     - stored poisoned, returned with ``poison``, written back with WUSER. One more bit
       flip still reads as uncorrectable.
     - not logged
   * - replacement state parity error
     - the lookup takes a safe victim (the lowest eligible invalid way, else the lowest
       eligible valid way, in both cases neither busy nor uncorrectable, with
       eligibility from the tag entries), and the set's
       state is rebuilt with valid and owner from the tag entries, HG 0 and the
       recency list reset, then updated by the lookup. Hits and misses are unaffected.
     - ``ERR_REPL_PARITY`` with set and way
   * - single- or double-bit error in the line buffer
     - corrected, or the uncorrectable word is poisoned (every word of the beat when it
       is the strobe word). The stored word is not rewritten, because a line stays in
       the buffer only until its tracker is freed.
     - ``ERR_LBUF_CE`` or ``ERR_LBUF_UE`` at every read that finds it
   * - drain leaves a partition over quota
     - the drain ends
     - ``ERR_DRAIN_OVER_QUOTA``
   * - empty way mask, negative quota, interval length outside 4 to 24
     - refused with ``PSLVERR``, value unchanged
     - ``ERR_REG_REFUSED``

A word is reported as poisoned, and not as an error, only when its syndrome equals the
poison pattern exactly. A real double-bit error never has that syndrome.

Reads beside corrected words
----------------------------

A read of a data array beat that finds a correctable or uncorrectable word writes the
beat back into its bank, corrected or with the sticky pattern, as one atomic read,
correct and write. The bank port is single, so the write takes one cycle of that bank
from the reads queued behind it. Reads of the other banks are not held by it. Every
write hit reads the beats it writes, a whole one too, and logs what that read finds. A
partial write writes its beat anyway, and the correction goes out with the merged beat at no
extra cost.

The cost is bounded as follows:

- Every beat read by a read request or by a victim read that finds an error, of either
  kind, delays the block by at most one cycle.
- A burst of requests in which K such beat reads find an error therefore gives its last
  read DATA beat at most K cycles later than the same burst on the same lines without
  errors, started from the same state with the same memory timing.

Response time
-------------

Every request that completes its handshake at a port gets its response within

   T = N * (2 * L + 128) + S cycles

of that handshake. N is the number of trackers of a slice (``TRACKERS``, 64 by
default). L is the largest number of cycles the memory takes from an AR or AW becoming
valid to its last R beat or its B, ready stalls included. S is the number of cycles in
that time in which any port of the block held its response ready low while a response
was offered to it. With 64 trackers, L = 160 and no response backpressure, T is 28,672
cycles. The bound covers the worst case in which all N trackers of a slice queue on
one line or one set and each in turn waits for a write-back and a fill. It is a design
bound that the testbench watchdog checks, not a proved one. RETRY responses, and ERROR
responses to illegal requests and to requests that break the framing, need no tracker
and come back within 64 + S cycles.

Performance targets
-------------------

These are the specification's targets, per slice. They are not guarantees for every
traffic pattern, and the results belong with the make target that measured them.

- Unloaded hit latency: at most 16 cycles from the request handshake to the first DATA
  beat's handshake.
- Hit bandwidth: read hits sustain at least 90% of one 32-byte beat per cycle over
  20,000 cycles.
- Miss throughput: with 160-cycle memory latency, random misses sustain one fill every
  four cycles.
- Isolation: a reuse-friendly partition beside a partition streaming at full rate keeps
  at least 90% of its solo hit rate, with no way masks set, at 2048 sets.

Registers
---------

The APB4 slave has a 12-bit byte address (``APB_ADDR_W``) and 32-bit data. Every
register is one aligned 32-bit word. ``PSTRB`` and ``PPROT`` are ignored and a write
always writes the whole word. Bits not named in a table are reserved, read as zero and
ignore writes.

Access types:

- RW: read and write.
- RO: read only. A write completes without ``PSLVERR`` and has no effect.
- WO: write only. A read returns zero.
- W1C: a write of 1 to a bit clears it, a write of 0 leaves it.

An access to an address that is not listed below (including an address with
``PADDR[1:0]`` not zero) reads zero, completes with ``PSLVERR`` and has no other effect.
It is not logged.

An access other than a ``CNT_DATA`` read completes with at most one wait state once the
block is out of reset. A ``CNT_DATA`` read completes within 64 cycles of its access
phase.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 22 8 16 42

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x4C474E01
     - identification (``LGN_ID_VALUE``)
   * - 0x004
     - ``GEOMETRY``
     - RO
     - see fields
     - geometry of the build
   * - 0x010
     - ``CTRL``
     - RW
     - 0x00000C00
     - aging mode and interval length, pending
   * - 0x014
     - ``CMD``
     - WO
     - 0x00000000
     - end the interval now
   * - 0x018
     - ``SCRUB``
     - RW
     - 0x00000000
     - patrol scrub period
   * - 0x01C
     - ``STATUS``
     - RO
     - 0x00000000
     - sweep done per slice, maintenance busy
   * - 0x020
     - ``IRQ_STATUS``
     - W1C
     - 0x00000000
     - interrupt causes
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - 0x00000000
     - interrupt enables
   * - 0x100 + 0x10 p
     - ``WAYMASK[p]``
     - RW
     - 0x0000FFFF
     - ways partition p may allocate, pending
   * - 0x104 + 0x10 p
     - ``QUOTA[p]``
     - RW
     - 0x7FFFFFFF
     - occupancy quota of partition p per slice, pending
   * - 0x108 + 0x10 p
     - ``STASH[p]``
     - RW
     - 0x00000000
     - stash allocation enable of partition p, pending
   * - 0x200
     - ``MAINT_CMD``
     - RW
     - 0x00000000
     - maintenance command, a write starts it
   * - 0x204
     - ``MAINT_ADDR_LO``
     - RW
     - 0x00000000
     - maintenance byte address bits 31 to 0
   * - 0x208
     - ``MAINT_ADDR_HI``
     - RW
     - 0x00000000
     - maintenance byte address bits 51 to 32
   * - 0x20C
     - ``MAINT_STATUS``
     - RO
     - 0x00000000
     - maintenance busy and done
   * - 0x300
     - ``ERR_REQ_STATUS``
     - RW
     - 0x00000000
     - request error record, status word
   * - 0x304
     - ``ERR_REQ_INFO_LO``
     - RO
     - 0x00000000
     - request error record, info bits 31 to 0
   * - 0x308
     - ``ERR_REQ_INFO_HI``
     - RO
     - 0x00000000
     - request error record, info bits 51 to 32 and slice
   * - 0x400 + 0x20 s
     - ``ERR_CE_STATUS[s]``
     - RW
     - 0x00000000
     - correctable error record of slice s, status word
   * - 0x404 + 0x20 s
     - ``ERR_CE_INFO_LO[s]``
     - RO
     - 0x00000000
     - correctable record, info bits 31 to 0
   * - 0x408 + 0x20 s
     - ``ERR_CE_INFO_HI[s]``
     - RO
     - 0x00000000
     - correctable record, info bits 51 to 32
   * - 0x410 + 0x20 s
     - ``ERR_UE_STATUS[s]``
     - RW
     - 0x00000000
     - uncorrectable error record of slice s, status word
   * - 0x414 + 0x20 s
     - ``ERR_UE_INFO_LO[s]``
     - RO
     - 0x00000000
     - uncorrectable record, info bits 31 to 0
   * - 0x418 + 0x20 s
     - ``ERR_UE_INFO_HI[s]``
     - RO
     - 0x00000000
     - uncorrectable record, info bits 51 to 32
   * - 0x800
     - ``CNT_SEL``
     - RW
     - 0x00000000
     - counter selection
   * - 0x804
     - ``CNT_DATA``
     - RO
     - 0x00000000
     - selected counter, read with wait states

The partition index p runs from 0 to 15 and the slice index s from 0 to 7. Offsets
0x10C + 0x10 p, 0x30C, 0x40C + 0x20 s and 0x41C + 0x20 s are unmapped. The offsets are
``REG_*`` in ``lgn_pkg`` and ``LGN_REG_*`` in the software header ``sw/include/lgn_regs.h``,
which also carries every field shift, mask and reset value below.

Fields
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 10 22 10 38

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - ``GEOMETRY``
     - 7:0
     - ``SETS_LOG2``
     - 11
     - log2 of the sets per slice (11 at 2048 sets, 9 at 512)
   * - ``GEOMETRY``
     - 15:8
     - ``WAYS``
     - 16
     - ways per set, a power of two from 2 to 16
   * - ``GEOMETRY``
     - 23:16
     - ``SLICES``
     - 8
     - slices
   * - ``GEOMETRY``
     - 31:24
     - ``PORTS``
     - 8
     - requester ports
   * - ``CTRL``
     - 0
     - ``AGING_MISS``
     - 0
     - 0 ages per access to the set, 1 ages per miss to the set
   * - ``CTRL``
     - 12:8
     - ``INTERVAL_LOG2``
     - 12
     - an interval ends after 2^k misses in a slice, k from 4 to 24
   * - ``CMD``
     - 0
     - ``END_INTERVAL``
     - 0
     - 1 ends the current interval at once in every slice
   * - ``SCRUB``
     - 15:0
     - ``PERIOD``
     - 0
     - cycles between two patrol scrub reads in each slice, 0 stops the scrubber
   * - ``STATUS``
     - 7:0
     - ``SWEEP_DONE``
     - 0
     - bit s is 1 once slice s has finished its reset sweep
   * - ``STATUS``
     - 8
     - ``MAINT_BUSY``
     - 0
     - a maintenance command is running
   * - ``IRQ_STATUS``, ``IRQ_ENABLE``
     - 0
     - ``REQ_ERR``
     - 0
     - an event was logged in the request error record
   * - ``IRQ_STATUS``, ``IRQ_ENABLE``
     - 1
     - ``CE``
     - 0
     - an event was logged in a correctable error record
   * - ``IRQ_STATUS``, ``IRQ_ENABLE``
     - 2
     - ``UE``
     - 0
     - an event was logged in an uncorrectable error record
   * - ``IRQ_STATUS``, ``IRQ_ENABLE``
     - 3
     - ``MAINT_DONE``
     - 0
     - a maintenance command finished
   * - ``WAYMASK[p]``
     - 15:0
     - ``WAYS``
     - 0xFFFF
     - bit w allows partition p to allocate way w
   * - ``QUOTA[p]``
     - 31:0
     - ``LINES``
     - 0x7FFFFFFF
     - signed quota in lines per slice
   * - ``STASH[p]``
     - 0
     - ``EN``
     - 0
     - 1 lets a STASH of partition p allocate
   * - ``MAINT_CMD``
     - 1:0
     - ``OP``
     - 0
     - 1 clean, 2 invalidate (``lgn_mt_op_e``)
   * - ``MAINT_CMD``
     - 5:4
     - ``SCOPE``
     - 0
     - 0 by address, 1 by partition, 2 all lines (``lgn_mt_scope_e``)
   * - ``MAINT_CMD``
     - 11:8
     - ``PART``
     - 0
     - partition for scope 1
   * - ``MAINT_ADDR_LO``
     - 31:0
     - ``ADDR``
     - 0
     - byte address bits 31 to 0 for scope 0, bits 5 to 0 are ignored
   * - ``MAINT_ADDR_HI``
     - 19:0
     - ``ADDR``
     - 0
     - byte address bits 51 to 32 for scope 0
   * - ``MAINT_STATUS``
     - 0
     - ``BUSY``
     - 0
     - the last command is running
   * - ``MAINT_STATUS``
     - 1
     - ``DONE``
     - 0
     - the last command has finished
   * - ``ERR_*_STATUS``
     - 15:0
     - ``COUNT``
     - 0
     - events logged since the record was cleared, saturating at 0xFFFF
   * - ``ERR_*_STATUS``
     - 28:24
     - ``CODE``
     - 0
     - code of the first event (``lgn_err_code_e``)
   * - ``ERR_*_STATUS``
     - 30
     - ``OVERFLOW``
     - 0
     - more than one event since the record was cleared
   * - ``ERR_*_STATUS``
     - 31
     - ``VALID``
     - 0
     - the record holds an event, write 1 clears the record
   * - ``ERR_*_INFO_LO``
     - 31:0
     - ``INFO``
     - 0
     - info bits 31 to 0 of the first event
   * - ``ERR_*_INFO_HI``
     - 19:0
     - ``INFO``
     - 0
     - info bits 51 to 32 of the first event
   * - ``ERR_REQ_INFO_HI``
     - 26:24
     - ``SLICE``
     - 0
     - slice that reported the first event (0 for ``ERR_REG_REFUSED``)
   * - ``CNT_SEL``
     - 2:0
     - ``SLICE``
     - 0
     - slice of the counter
   * - ``CNT_SEL``
     - 11:8
     - ``PART``
     - 0
     - partition of the counter
   * - ``CNT_SEL``
     - 17:16
     - ``KIND``
     - 0
     - 0 hits, 1 misses, 2 occupancy (``lgn_cnt_kind_e``)
   * - ``CNT_DATA``
     - 31:0
     - ``VALUE``
     - 0
     - value of the selected counter at the read

The reset value of ``GEOMETRY`` is 0x0808100B at 2048 sets and 0x08081009 at 512 sets.

Pending and active configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``CTRL``, ``WAYMASK``, ``QUOTA`` and ``STASH`` are pending registers. A write changes
only the pending value, and a read returns the pending value. Each slice copies every
pending value into its own active copy at its next interval boundary, and only the
active copy has an effect. At reset the active copies hold the reset values. A write
to ``CMD.END_INTERVAL`` makes a boundary at once in every slice, so software writes its
configuration and then ``CMD`` to apply it.

A request accepted at its port after the APB write to ``CMD`` has completed is
handled with the new configuration. A request accepted earlier can be handled with
either. The new interval length applies from the interval that begins at the
boundary, and its miss count starts at zero.

``SCRUB`` is not pending and takes effect within 16 cycles of the write.

The active quota of a slice is the pending quota limited to 0xFFFF. A quota at or above
the number of lines in a slice (SETS times WAYS) never limits allocation, so the reset
value means no limit.

Refused writes
~~~~~~~~~~~~~~

The following writes are refused. A refused write completes with ``PSLVERR``, leaves
the register unchanged and logs ``ERR_REG_REFUSED`` in the request error record, with
``PADDR`` in info bits 11 to 0 and ``PWDATA`` in info bits 43 to 12.

- ``CTRL`` with ``INTERVAL_LOG2`` below 4 or above 24 (``INTERVAL_LOG2_MIN``,
  ``INTERVAL_LOG2_MAX``). The aging mode bit of that write is not taken either.
- ``WAYMASK[p]`` with bits WAYS-1 to 0 all zero (bits 15 to 0 at the default 16 ways).
- ``QUOTA[p]`` with bit 31 set.
- ``MAINT_CMD`` with an ``OP`` other than 1 or 2, a ``SCOPE`` of 3, or while
  ``MAINT_STATUS.BUSY`` is 1.
- ``CNT_SEL`` with ``KIND`` 3.

Interrupts
~~~~~~~~~~

An ``IRQ_STATUS`` bit is set by every event of its kind, whether or not the record was
already valid. An event in the same cycle as a write that clears its bit leaves the bit
set. ``llc_irq_error_o`` is high while any of ``IRQ_STATUS`` bits 2 to 0 is set with its
enable. ``llc_irq_maint_o`` is high while ``IRQ_STATUS.MAINT_DONE`` is set with its
enable. Both are level outputs driven from flops.

Maintenance commands
~~~~~~~~~~~~~~~~~~~~

Software writes ``MAINT_ADDR_LO`` and ``MAINT_ADDR_HI`` first when the scope is by
address, then ``MAINT_CMD``. The write to ``MAINT_CMD`` sets ``MAINT_STATUS.BUSY`` and
``STATUS.MAINT_BUSY``, clears ``MAINT_STATUS.DONE`` and sends the command to the slice
that owns the address (scope 0) or to every slice (scopes 1 and 2). When every slice
that received it has finished, ``BUSY`` falls, ``DONE`` rises and
``IRQ_STATUS.MAINT_DONE`` is set. A read of ``MAINT_CMD`` returns the last accepted
command.

Error records
~~~~~~~~~~~~~

There is one request error record in the register block and, in each slice, one
correctable and one uncorrectable record. Bits 4 and 3 of a code select its record
(0 and 3 request, 1 correctable, 2 uncorrectable), so the request codes of every slice
share the one request record.

- The first event after a clear is captured: ``VALID`` rises and ``CODE`` and ``INFO``
  hold that event until the next clear.
- ``COUNT`` counts every event logged into the record, including the first, and
  saturates at 0xFFFF. ``OVERFLOW`` rises with the second event.
- Several events for one record in one cycle are all counted. The one captured is from
  the lowest slice, then the lowest source in that slice. The sources of a slice rank in
  this order: ingress, tag pipeline, trackers, data array, line buffer, AXI master and
  maintenance. The data array and the line buffer each report correctable and
  uncorrectable events side by side, and both kinds rank in their unit's place, so a
  data array event is captured ahead of a line buffer event of the same record and
  cycle. A refused register write ranks after every slice. Which of several events of
  one source in one cycle is captured is not specified.
- A write of 1 to ``VALID`` clears the whole record (``VALID``, ``OVERFLOW``, ``COUNT``,
  ``CODE`` and ``INFO``). An event in the same cycle as the clear is captured as the
  first event of the cleared record. Writes to the other status bits are ignored.

Events are counted at this granularity:

- a lookup or scrub read of a tag row gives at most one event: ``ERR_TAG_UE`` for the
  lowest uncorrectable way, else ``ERR_REPL_PARITY``, else ``ERR_TAG_CE`` for the lowest
  correctable way. The other errors of that row are handled all the same;
- a read of a data beat, or of a line buffer beat, gives at most one event: the
  uncorrectable code for the lowest uncorrectable word, else the correctable code for
  the lowest correctable word. A word holding the poison pattern gives none;
- a failed fill gives one ``ERR_AXI_RRESP``, a failed write one ``ERR_AXI_BRESP``, each
  stray R beat one ``ERR_AXI_STRAY_R`` and each stray B one ``ERR_AXI_STRAY_B``;
- each illegal request, request that breaks the framing, reservation time-out,
  owed-count saturation, refused register write and unfinished drain gives one event.

An event reaches its record within 16 cycles. For an array error the 16 cycles count
from the array read that finds it. Reporting never holds back a read. The data array
can find an error in each of its four banks in every cycle, correctable and
uncorrectable mixed, and every such event is counted within that bound while reads go
on at full rate. A read hit's DATA beat leaves the port after the read that produced
it, so the record counts the beat's event no later than 16 cycles after the beat.

The info layout depends on the code.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Codes
     - Info
   * - ``ERR_REQ_OPCODE``, ``ERR_REQ_CROSS``, ``ERR_REQ_PART``, ``ERR_REQ_CREDIT``,
       ``ERR_REQ_FRAME``
     - byte address of the request
   * - ``ERR_REQ_RSV_TIMEOUT``, ``ERR_REQ_OWED_SAT``
     - port in bits 2 to 0, class in bit 3
   * - ``ERR_REG_REFUSED``
     - ``PADDR`` in bits 11 to 0, ``PWDATA`` in bits 43 to 12
   * - ``ERR_TAG_CE``, ``ERR_TAG_UE``, ``ERR_REPL_PARITY``
     - way in bits 3 to 0, set from bit 8 up (for a parity error the lowest way whose
       parity failed, 0 when only the recency list failed)
   * - ``ERR_DATA_CE``, ``ERR_DATA_UE``
     - way in bits 3 to 0, beat in bit 4, word in bits 6 and 5, set from bit 8 up
   * - ``ERR_LBUF_CE``, ``ERR_LBUF_UE``
     - tracker in bits 5 to 0, line kind in bit 6 (0 request line, 1 victim line),
       beat in bit 7, word in bits 10 to 8 (4 is the strobe word)
   * - ``ERR_AXI_RRESP``, ``ERR_AXI_BRESP``
     - byte address of the line (bits 5 to 0 zero)
   * - ``ERR_AXI_STRAY_R``, ``ERR_AXI_STRAY_B``
     - AXI ID in bits 5 to 0
   * - ``ERR_DRAIN_OVER_QUOTA``
     - partition in bits 3 to 0

Counters
~~~~~~~~

Each slice keeps, for each partition, a hit counter, a miss counter and its occupancy.
Hit and miss counters are 32 bits, count from zero after reset, wrap at 2^32 and are
not cleared by a read. A request is counted once, at its final lookup, under the
partition of the request: a read or write hit counts a hit, and a miss with allocation
or without allocation counts a miss. A read served from the write-back buffer is
counted in neither. Occupancy is the number of valid lines that the slice holds for
the partition.

Software writes ``CNT_SEL`` and then reads ``CNT_DATA``. The read holds ``PREADY`` low
until the selected slice has returned the value. A slice always answers in time, but
should it not answer, the read still completes within 64 cycles, reading zero with
``PSLVERR``, so a fault cannot hang the APB bus. This is not logged.
Fault injection and array layouts
---------------------------------

In simulation every RAM of the block is a behavioral model that starts with random
contents and can flip stored bits on command. The testbench calls
``lgn_fault_pkg::flip(ram_id, row, bit_index)`` to queue one flip, which the model
applies at its next clock edge. ``lgn_fault_pkg::ram_id(slice, kind, bank)`` is
slice * 256 + kind * 16 + bank. A flip changes the stored contents until the row is next
written. Rows and bits are the logical layouts below, independent of how the arrays are
tiled into macros in synthesis.

.. list-table::
   :header-rows: 1
   :widths: 18 14 22 46

   * - Array
     - Kind, bank
     - Row
     - Row contents
   * - tag
     - ``RAM_TAG`` (0), 0
     - set
     - WAYS entries, entry w at bits [w * C +: C]
   * - replacement
     - ``RAM_REPL`` (1), 0
     - set
     - WAYS * 10 + 68 bits, see below
   * - data
     - ``RAM_DATA`` (2), 2b + s[0]
     - (s >> 1) * WAYS + way
     - line beat b of the line in set s and that way, four words
   * - line buffer
     - ``RAM_LBUF`` (3), 0 to 3
     - tracker
     - bank 0 request line beat 0, 1 request line beat 1, 2 victim line beat 0,
       3 victim line beat 1

Tag entry. With T = 46 - log2(SETS) tag bits, the entry data is {valid, dirty,
owner[3:0], tag[T-1:0]} (tag at bit 0, valid at bit T+5) and the entry is
{check[6:0], data}, so C = T + 13 (48 bits at 2048 sets, 50 at 512).

Replacement row. Way w takes bits [w * 10 +: 10] = {parity, owner[3:0], HG[3:0], valid},
valid at bit 0. With B = WAYS * 10 (160 at 16 ways), the recency list takes bits
[B +: 64], four bits per position, with position 0 (most recent) at bits [B +: 4].
Recency parity bit j, at bit B + 64 + j, covers list bits [B + 16j +: 16]. Every parity
bit is even: the XOR of the bits it covers and itself is zero.

Data word. A data beat is four 72-bit words, word i at bits [i * 72 +: 72] =
{check[7:0], data[63:0]}, holding bytes 8i to 8i+7 of the beat with byte 8i in data
bits 7 to 0.

Line buffer. Every bank row is 327 bits. It holds a beat as four data words in the data
layout at bits [287:0] and the beat's strobes at bits [288 +: 39] = {check[6:0],
strb[31:0]}. Victim lines store all strobes set.

The code on every array is a Hsiao-style SECDED code. Data bit i has check column i of
``lgn_ecc_pkg::column``: the weight-3 check patterns in ascending order, then the
weight-5 patterns. Check bit j is the XOR of the data bits whose column has bit j set. A
poisoned word has its check bits XORed with 0x7F, which has weight 7, matches no
column, and is never the syndrome of a double flip. A single further flip of a poisoned
word therefore decodes as uncorrectable, never as correctable. A data word that a read
finds uncorrectable is rewritten with its check bits XORed with the sticky pattern 0xBF
(``SECDED_STICKY``), which is also of weight 7 but is not the poison pattern. It
therefore keeps decoding as uncorrectable, and is logged by every read, also after one
further flip.
