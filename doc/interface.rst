Houilles-LVP interface specification
====================================

Houilles-LVP predicts the values of loads for a two-thread RV64 core. Rename
sends up to three lookups per cycle and receives a response for each exactly
three cycles later. The load pipes send up to three writebacks per cycle, and
the block reports the oldest mispredicted load of each thread in the next
cycle. The ROB sends up to two commits and one flush per thread per cycle, and
only committed loads train the predictor. No port has backpressure. Software
controls the block through an APB4 slave.

Every number that verification needs is given in this document. Sizes are the
defaults of ``hlv_cfg_t`` in ``hlv_pkg`` (configuration ``HlvCfgDefault``).

Clock, reset and ready
----------------------

The block has one clock, ``clk_i``, and one active-low asynchronous reset,
``rst_ni``. You must release ``rst_ni`` synchronously to ``clk_i``, and a
reset must hold ``rst_ni`` low at one rising edge of ``clk_i`` at least.

``ready_o`` is low while ``rst_ni`` is low and rises at the first rising edge of
``clk_i`` at which ``rst_ni`` is high. A transfer on a core port (lookup,
writeback, commit or flush) is taken only in a cycle in which ``ready_o`` is
high. Core transfers presented while ``ready_o`` is low are ignored and
produce no response, report or count. An APB transfer presented while
``ready_o`` is low waits, as the Registers section describes.

A reset does the following:

- Every VPQ entry is freed and both training queues are emptied.
- Lookups in flight get no response (``valid`` stays low in the cycles where
  their responses would have been), and a mispredict report in flight is lost.
- Every register returns to its reset value and every event counter to zero.
  Invalidation commands that were active or pending are dropped, because the
  initialization sweep below removes every line anyway.
- The table arrays are not reset. In the first 128 cycles in which
  ``ready_o`` is high, at every configuration, the initialization sweep
  clears every line and every confidence counter. ``STATUS.INIT_BUSY`` reads
  1 during the sweep, and every lookup presented in it gets the reason
  ``initializing`` and no VPQ entry.

Because the logic behind the writeback port cannot compare values while it
is in reset, you must treat as mispredicted every load that consumed a
prediction and whose writeback was presented while ``ready_o`` was low or in
the cycle before ``ready_o`` fell. A writeback presented after the reset finds
no VPQ entry, and if it consumed a prediction it is reported as a mispredict
(see `Writeback`_).

Ports
-----

The request and response structs are type parameters of ``hlv_top``. The
defaults are declared in ``hlv_pkg``. A replacement type must keep every field
named below with the same width. ROB ids are 9 bits: an 8-bit index and a
wrap bit (bit 8).

.. list-table:: Ports of hlv_top
   :header-rows: 1
   :widths: 22 8 12 58

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``
     - in
     - logic
     - Clock, 400 MHz
   * - ``rst_ni``
     - in
     - logic
     - Asynchronous reset, active low
   * - ``ready_o``
     - out
     - logic
     - Transfers are taken only while high
   * - ``lookup_req_i[2:0]``
     - in
     - ``hlv_lookup_req_t``
     - Lookup requests, one per port
   * - ``lookup_rsp_o[2:0]``
     - out
     - ``hlv_lookup_rsp_t``
     - Response to the request of the same port three cycles earlier
   * - ``wb_req_i[2:0]``
     - in
     - ``hlv_wb_req_t``
     - Load writebacks
   * - ``mispredict_o[1:0]``
     - out
     - ``hlv_mispredict_t``
     - Oldest mispredicted writeback of each thread, one cycle after it
   * - ``commit_req_i[1:0]``
     - in
     - ``hlv_commit_req_t``
     - Committed loads, port 0 older than port 1 within a thread
   * - ``flush_req_i[1:0]``
     - in
     - ``hlv_flush_req_t``
     - Flush of thread 0 and thread 1
   * - ``psel_i`` ... ``pslverr_o``
     - 
     - APB4
     - Register port, see `Registers`_

.. list-table:: Transaction fields
   :header-rows: 1
   :widths: 22 18 8 52

   * - Struct
     - Field
     - Bits
     - Meaning
   * - ``hlv_lookup_req_t``
     - ``valid``
     - 1
     - Request present
   * -
     - ``thread``
     - 1
     - Hardware thread
   * -
     - ``domain``
     - 6
     - Software domain
   * -
     - ``pc``
     - 64
     - Load PC
   * -
     - ``rob_id``
     - 9
     - ROB id of the load
   * - ``hlv_lookup_rsp_t``
     - ``valid``
     - 1
     - Response present
   * -
     - ``predicted``
     - 1
     - ``value`` is a prediction
   * -
     - ``reason``
     - 3
     - ``hlv_reason_e``, see `Lookup`_
   * -
     - ``vpq_valid``
     - 1
     - The load holds a VPQ entry
   * -
     - ``vpq_idx``
     - 6
     - Index of that entry, zero when ``vpq_valid`` is low
   * -
     - ``rob_id``
     - 9
     - ROB id of the request
   * -
     - ``value``
     - 64
     - Predicted value, zero when ``predicted`` is low
   * - ``hlv_wb_req_t``
     - ``valid``, ``thread``
     - 1, 1
     - Writeback present, thread
   * -
     - ``vpq_idx``, ``rob_id``
     - 6, 9
     - Entry and ROB id from the load's response
   * -
     - ``consumed``
     - 1
     - The load's dependents used the predicted value
   * -
     - ``value``
     - 64
     - Actual loaded value
   * - ``hlv_mispredict_t``
     - ``valid``, ``rob_id``, ``vpq_idx``
     - 1, 9, 6
     - Report of the mispredicted writeback
   * - ``hlv_commit_req_t``
     - ``valid``, ``thread``, ``vpq_idx``, ``rob_id``
     - 1, 1, 6, 9
     - Commit of a load that holds a VPQ entry
   * - ``hlv_flush_req_t``
     - ``valid``, ``rob_id``
     - 1, 9
     - Squash every instruction of the thread at or after ``rob_id``

ROB age
~~~~~~~

Two ROB ids ``a`` and ``b`` of one thread compare by their wrap bits: if the
wrap bits are equal, ``a`` is older when its index is lower; if they differ,
``a`` is older when its index is higher. An id is squashed by a flush at
``f`` when it equals ``f`` or ``f`` is older than it. An id with the index of
``f`` and the other wrap bit is therefore not squashed. It lies 256
instructions behind ``f``, which happens when a thread has 256 instructions
in flight and the core flushes from one past the youngest. The core must
never have more than 256 instructions of one thread in flight. The
selective-replay engine compares and squashes ids by the same rules.

Lookup
------

A request presented in cycle *t* is answered in cycle *t* + 3 on the same port,
with the request's ``rob_id``. Every request that is taken gets exactly one
response, unless a flush kills it (see `Flush`_) or a reset intervenes.

Hashing
~~~~~~~

The set index is ``pc[8:1]``, the bank is ``pc[3:1]``, and the partial tag is
the XOR of the 10-bit chunks of ``pc >> 9``:
``pc[18:9] ^ pc[28:19] ^ pc[38:29] ^ pc[48:39] ^ pc[58:49] ^ pc[63:59]``.
At any configuration the set is ``pc[SetBits:1]``, the bank is
``pc[BankBits:1]`` and the tag is the XOR of the 10-bit chunks of
``pc >> (SetBits + 1)``. Bit 0 of the PC is not used.

Reasons
~~~~~~~

The reason is the first of the following that applies, checked in this order.

.. list-table:: Response reasons
   :header-rows: 1
   :widths: 8 22 70

   * - Code
     - Name
     - When
   * - 1
     - ``off``
     - ``CTRL.ENABLE`` is 0 in cycle *t*. No VPQ entry.
   * - 2
     - ``initializing``
     - The initialization sweep runs in cycle *t*. No VPQ entry.
   * - 3
     - ``suppressed``
     - The request's domain is in the active or pending invalidation mask in
       cycle *t*. No VPQ entry.
   * - 4
     - ``no VPQ entry``
     - The thread has no free VPQ entry for this request. No VPQ entry.
   * - 5
     - ``bank conflict``
     - The request lost a read port (see `Read ports`_). It keeps its VPQ
       entry and trains at commit.
   * - 6
     - ``tag miss``
     - No line matches.
   * - 7
     - ``low confidence``
     - A line matches but its best counter is below the threshold.
   * - 0
     - ``predicted``
     - The response carries a predicted value.

VPQ admission
~~~~~~~~~~~~~

The VPQ has 64 entries: 16 reserved for each thread and a shared pool of 32,
of which each thread may hold at most 16 in either sharing mode. A thread can
therefore hold 32 entries whether or not the other thread runs, and the
entries are split statically: thread 0 uses indices 0 to 31 and thread 1
uses indices 32 to 63. At any configuration thread *T* uses indices
*T* x ``VpqPerThread`` to (*T* + 1) x ``VpqPerThread`` - 1. The limit of 16
pool entries per thread in shared mode keeps a streaming thread from taking
the pool from the other thread.

The lookups of one thread in one cycle are admitted in port order. A request
gets an entry if its thread has a free entry left after the lower ports of the
cycle have taken theirs. Which free index it gets is not specified, but it is
always within the thread's range and not held by another load. An entry freed
by a commit or flush in cycle *t* can be given to a lookup in cycle *t* + 1.

An entry is held from the request until its load is committed or squashed,
including when the response reason is ``bank conflict``, ``tag miss`` or
``low confidence``.

Read ports
~~~~~~~~~~

The table is organized as 256 sets of 4 ways in 8 banks (``pc[3:1]``). Each
bank is split in two halves: half 0 holds ways 0 and 1, half 1 holds ways 2
and 3. Every half-bank has one read port per thread, so lookups of different
threads never compete for a port.

In partitioned mode a lookup of thread *T* reads half *T* of its bank. In
shared mode it reads both halves. Every request presented while the block is
enabled and not initializing takes part in the arbitration, even if in the
same cycle it is killed by a flush, suppressed or refused a VPQ entry. Ports
are assigned before those checks to keep the request path short, so such a
request can still take a port from a higher port and then gets its own
reason. Requests of one thread with equal domain, set and tag share one read
and get the same outcome. Other requests of the thread that need a port of
the same half-bank conflict: the lower port wins, and a request that needs
two halves gets both or neither.

A lookup can also lose a port to an update of its thread or to a walk
operation, which reads both threads' copies, but only when that operation is
urgent (see `Training`_ and `Invalidation walk`_). It never loses a port to
the other thread's lookups or updates, or to a non-urgent operation.

Match and prediction
~~~~~~~~~~~~~~~~~~~~

A line matches when it is valid, its owner thread equals the request's thread,
and its domain and tag equal the request's. Only the ways that the request
reads are searched. A request never matches more than one line.

Each line holds up to four values. Slot 0 holds the youngest value, and the
valid slots are always slots 0 to ``count - 1``. Each slot has a 10-bit
outcome history. Each thread has four tables of 1024 confidence counters, one
per slot, and slot *i* of a line uses counter ``table[i][history[i]]`` of the
line's thread. Counters are 5 bits. In the 4-bit profile a counter above 15
reads as 15.

Among the valid slots, the one with the highest counter wins, and a tie goes
to the lower slot. The lookup predicts the winner's value if its counter is at
least the threshold: 9 in the 4-bit profile and 16 in the 5-bit profile. In
last-value mode only slot 0 is considered.

Visibility of training
~~~~~~~~~~~~~~~~~~~~~~

A lookup presented in cycle *t* sees every line write, every change of a
line's valid bit or owner, and every counter write that lands in cycle
*t* + 1 or earlier. A training update issued in cycle *i* writes its line
in cycle *w* = *i* + 3 and its counters in cycle *w* + 1, so a lookup
presented in cycle *w* - 1 sees the new line with the counters as they were
before the update, and a lookup presented in cycle *w* or later sees both.
The same holds for the eviction of a line by the other thread's allocation
in cycle *w*, for the invalidations of a walk operation issued in cycle *i*,
which land in cycle *i* + 3, and for the partition clear (see `Modes`_).
Writes are never torn: a lookup sees each line either wholly before or
wholly after each write.

For a commit in cycle *c* that is not dropped, *w* is at least *c* + 4 and
at most *c* + 183 (see `Training`_). Updates of one thread are written in
commit order.

Writeback
---------

A writeback of thread *T* in cycle *w* is checked against entry ``vpq_idx``.
The check passes when the entry is held by a load of thread *T* with an equal
``rob_id`` and that load's response has been given (cycle *t* + 3 or later).

.. list-table:: Writeback outcomes
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Check passes, lookup predicted, ``consumed`` set, values differ
     - Mispredict. The value is stored for training.
   * - Check passes, ``consumed`` set, lookup did not predict
     - Protocol error, counted, and reported as a mispredict. The value is
       stored for training.
   * - Check passes, any other case
     - The value is stored for training. Not reported.
   * - Check fails, ``consumed`` set
     - Protocol error, counted, and reported as a mispredict. No entry changes.
   * - Check fails, ``consumed`` clear
     - Protocol error, counted. No entry changes.
   * - A flush of thread *T* in cycle *w* squashes ``rob_id``
     - Ignored entirely: no report, no count, no entry change.

Values are compared on all 64 bits. A second writeback of the same load is
checked again and replaces the stored value. If two writebacks of the same
load arrive in one cycle, the stored value is either of them.

For each thread, the mispredicts of cycle *w* are ranked by ROB age, and the
oldest is reported in cycle *w* + 1 with its ``rob_id`` and ``vpq_idx``.
A writeback that fails its check can carry the ROB index of another
mispredict of its thread with the other wrap bit. The age compare orders
these two ids neither way, so the reported load is the mispredict that no
other mispredict of the thread in cycle *w* is older than, on the lowest
writeback port if several qualify. With only these two, that is the lower
port. If every mispredict of the thread in cycle *w* has an older one, the
one on the lowest writeback port is reported.
``mispredict_o[T].valid`` is high for that one cycle only.

Commit
------

A commit of thread *T* in cycle *c* is checked like a writeback. A commit
whose check fails is ignored and counted as a protocol error. A commit whose
check passes frees the entry at the end of cycle *c*. If the load was written
back in an earlier cycle, the commit is counted (``COMMITTED``, and
``CORRECT`` or ``INCORRECT`` if the lookup predicted) and its update is passed
to the thread's training queue. If it was not written back in an earlier
cycle, it is counted as a protocol error and does not train. The update
carries the value stored before cycle *c*, so a second writeback in the
commit cycle changes neither the count nor the update. A commit in the same
cycle as a flush that squashes it is ignored.

Two commits of one thread in one cycle are taken in port order, so a second
commit of the same entry in that cycle fails its check. A commit of a
load whose lookup was refused an entry is not possible, because such a load
has no VPQ index.

Flush
-----

A flush of thread *T* in cycle *f* frees every VPQ entry of thread *T* whose
ROB id is squashed by the flush id, at the end of cycle *f*. It also kills
every lookup of thread *T* presented in cycles *f* - 2 to *f* whose ROB id is
squashed: such a lookup gets no response and is not counted. A lookup killed
in the cycle it is presented takes no VPQ entry, so a higher port of its
thread can get that entry. A flush never
changes an entry, a lookup or a report of the other thread. Training updates
are never flushed, because they come from committed loads.

Training
--------

Queue
~~~~~

A commit that trains places its update in a two-entry input stage of its
thread in cycle *c* + 1. In that cycle the oldest update of the thread,
whether in the queue or the input stage, can issue. The rest of the input
stage enters the thread's 16-entry queue at the end of cycle *c* + 1,
counting the space freed in that cycle by an issue or a suppressed drop from
the queue. An update
that does not fit is dropped and counted as ``DROP_QUEUE_FULL``. With these
rules a thread's 32 VPQ entries committed at two per cycle drain with no
drop when the thread's training is not blocked.

Issue
~~~~~

Each thread issues at most one update per cycle, oldest first. An update of a
domain that is in the active or pending invalidation mask when it is the
oldest is dropped without issue and counted as ``DROP_SUPPRESSED``. An update
needs the read port of its thread for its halves of its bank. Its halves are
its thread's half in partitioned mode. In shared mode they are the half of
the matched way for an update whose lookup matched a line, and both halves
otherwise. Each thread writes only its own copy of the arrays, so the
updates of the two threads never compete for a port, in either mode.

An update shares the reads of a lookup group of its thread that wins its
read ports in the same cycle when the two have the same set, tag and domain
and the group reads every half that the update needs. It then needs no port.
A lookup and an update of one load in the same cycle therefore never
conflict. A group that wins its ports reads its meta words and, on a hit,
the values of its line, even when a flush kills it, its domain is
suppressed or it is refused a VPQ entry, so that a sharing update always
gets its line.

An update with the same set, tag, domain and sharing mode as the previous
update of its thread, issued in the cycle before, with the same lookup
outcome (both name the same way, or neither names a way) and with halves
among the halves that update read, takes the line from that update and
needs no read port. An update that names a way reads that way's line even
when it turns out stale, so that a following update of the same way gets
the line. A load that commits every cycle therefore trains every cycle while its
lookups keep the read port.

The oldest update of a thread becomes urgent when it has been the oldest for
8 cycles without issuing, or when the thread's 16-entry queue (not counting
the input stage) holds 12 or more updates. A suppressed oldest update is
dropped in a cycle in which its thread issues nothing, one per cycle, and
frees its queue entry in that cycle. An update that is stopped for more than
one reason is counted once, under the first of them in pipeline order.

Priorities for a read port of thread *T*, highest first:

#. an urgent walk operation,
#. an urgent update of thread *T* that cannot share a lookup's reads,
#. lookups of thread *T*, lower port first,
#. an update of thread *T* that shares a winning lookup's reads,
#. a non-urgent update of thread *T*,
#. a non-urgent walk operation.

A non-urgent update waits while any lookup request of its thread needs one
of its read ports, and a non-urgent walk operation waits while any lookup
request of either thread or an issuing update needs one of its read ports,
whether or not that request wins the port. An update that needs no read
port always issues.

An urgent update loses only to an urgent walk operation, and a walk
operation becomes urgent again only after waiting 8 more cycles, so the
oldest update issues within 10 cycles of becoming the oldest and writes its
line 3 cycles after issue. An update enters the input stage in cycle *c* + 1
with at most 17 updates ahead of it, so it issues by cycle *c* + 180 and
writes its line by cycle *c* + 183. Its counters follow one cycle later.

An update issued in cycle *i* that is not dropped writes its line in cycle
*i* + 3 and its counters in cycle *i* + 4. An update whose domain is in the
active or pending invalidation mask in cycle *i* + 2 is dropped there as
``DROP_SUPPRESSED`` and writes nothing, although its NRU touch stays.

Update rule
~~~~~~~~~~~

An update carries the lookup's outcome. If the lookup matched a line, the
update names that way and the line's generation. The update applies to that
line when the way is valid, owned by the update's thread, among the ways
that the update's mode allows, and still holds the same generation, domain
and tag. Otherwise it is dropped as stale (``DROP_STALE``).

If the lookup missed or lost a read port, the update searches the allowed
ways for a valid line of its thread with its domain and tag. If it finds
one, it updates it. If not, it allocates a new line (see `Replacement`_).

For an update of an existing line, each valid slot is compared with the
actual value on all 64 bits. In last-value mode only slot 0 is compared.

- A history shifts left by one bit and takes the outcome in bit 0
  (``history = {history[8:0], outcome}``).
- A matching slot shifts 1 into its history and its counter is incremented,
  saturating at 15 in the 4-bit profile and 31 in the 5-bit profile.
- Every other compared slot shifts 0 into its history and its counter is
  decreased by the penalty (3 in the 4-bit profile, 16 in the 5-bit profile),
  stopping at zero.
- The counter read before the update is clamped to the profile's maximum
  first, so a counter of 31 in the 4-bit profile is updated from 15.
- The counter updated for slot *i* is ``table[i][old history of slot i]``.
- If no slot matched in last-four mode, the values and their (shifted)
  histories move one slot older, the value in slot 3 is dropped if the line
  held four, and the actual value enters slot 0 with history zero. The value
  count grows by one up to four.
- If slot 0 did not match in last-value mode, the actual value replaces slot
  0 with history zero. The other slots are unchanged.

A new line has the owner thread, domain and tag of the update, one value
(the actual value in slot 0) and history zero. Its generation is that of the
last line of the same thread in that way plus one (modulo 16), counting from
0 after the initialization sweep. Each thread keeps its own generations,
because each thread's lines are held in its own copy of the arrays. A line
that the other thread evicts or the walk invalidates keeps its generation
for the next allocation. Allocation changes no counter.

Replacement
~~~~~~~~~~~

In partitioned mode thread 0 owns ways 0 and 1 and thread 1 owns ways 2 and 3
of every set, and each thread searches, matches and allocates only in its own
ways. In shared mode both threads use all four ways, and each thread has an
occupancy cap ``CAPS.CAPn`` from 0 to 4 that limits how many ways of one set
it may hold. The cap applies per set, so that a thread at its cap always has
a line of its own in the set to replace.

The candidate ways of an allocation are:

- partitioned mode: the thread's two ways;
- shared mode, fewer of the thread's lines in the set than its cap: all four
  ways;
- shared mode, at or above the cap: the thread's own lines in the set.

A way that the other thread's update has chosen as its victim is then
removed from the candidates while that update is in the two cycles after
its choice (issue + 2 and issue + 3), whether or not its write then lands.
When both threads ask for a victim in one set in one cycle, the favourite
chooses first and its way is removed from the other's candidates. Thread 0
is the favourite after reset, and the favourite passes to the other thread
after each such cycle, also when one of the two is refused. The NRU bits
that a victim choice reads are those before the touches of its own cycle.

If there is no candidate left (a cap of 0 in a set where the thread holds
no line, or every candidate removed), the allocation is refused and counted
as ``REFUSALS``. Otherwise the victim is the lowest invalid candidate, then
the lowest candidate whose NRU bit is clear, then the lowest candidate. NRU
bits are clear after reset. Every update that finds its line or allocates
one sets that way's NRU bit in the cycle after it issues, even if an
invalidation later stops its write. If the bits of all of the thread's
allowed ways (its two ways in partitioned mode, all four in shared mode)
would then be set, those other than the written way are cleared. When both
threads touch one set in one cycle, thread 0's touch is applied first.

An allocation over a valid line of the other thread evicts that line. Per-
thread occupancy counts the valid lines of each owner. It is exact at every
cycle boundary and is read from ``OCC0`` and ``OCC1``.

Ordering
~~~~~~~~

Training and walk operations take effect in the order of their issue
cycles. An operation issued in cycle *i* sees the result of every operation
issued before cycle *i*, of either thread or the walk, including the lines
those will write and the victims they chose, and sees none of the operations
issued in cycle *i* or later, except as stated in `Replacement`_ for two
victims chosen in one cycle. Updates of one thread apply in commit order.

The partition clear of a change to partitioned mode in cycle *a* (see
`Modes`_) lands in cycle *a* + 3 and is seen by updates issued in cycle
*a* + 2 or later, as by lookups presented then.

Operations issued in one cycle write in one cycle and are applied together:

- an update of a line and an allocation by the other thread over that line:
  the update is written (into its thread's copy and counted as ``TRAINED``)
  and the line then belongs to the allocating thread;
- a walk operation's invalidation and an allocation of the same way: the
  new line stays valid;
- the NRU touches of both threads: thread 0's first.

The order of every write therefore follows from the commits, the lookups and
the walk, and the outcome of every update is exact.

Modes
-----

The mode fields are in ``CTRL`` and ``CAPS``. A change written in cycle *a*
applies to lookups presented in cycle *a* + 1 or later and to updates issued
in cycle *a* + 1 or later. Lookups and updates already in flight finish
under their old mode.

.. list-table:: Mode changes
   :header-rows: 1
   :widths: 30 70

   * - Change
     - Effect
   * - ``ENABLE`` to 0
     - Lookups get ``off`` and take no VPQ entry. Loads already holding
       entries are validated, committed and trained as usual.
   * - ``LAST_VALUE``
     - Lines keep all their values. Last-value mode looks at and trains slot
       0 only.
   * - ``PROFILE``
     - Counters keep their values, clamped when read.
   * - ``SHARING`` to partitioned
     - Applies at once. If the effective mode was shared, every line
       outside its owner's ways is invalidated at the end of cycle *a* + 3,
       after the writes of updates issued under shared mode, which land by
       then. Occupancy counts drop in the same cycle. If the effective mode
       was already partitioned (a return to shared was pending), the write
       only cancels the pending return.
   * - ``SHARING`` to shared
     - Applies at once, unless it is written in cycles *a* + 1 to *a* + 3
       after a change to partitioned mode in cycle *a*. It is then held
       pending (``STATUS.SHARING_PENDING`` reads 1) and takes effect at the
       end of cycle *a* + 3, after the clear, as if written in that cycle:
       lookups presented and updates issued from cycle *a* + 4 use shared
       mode, and a later change to partitioned mode starts a new clear. This keeps a thread from holding
       two matching lines after a quick change back and forth.
   * - ``CAPS``
     - Applies to later allocations. Lines above a lowered cap stay until
       replaced.

Invalidation walk
-----------------

Writing a domain number to ``INVAL`` in cycle *a* adds it to the pending
mask from cycle *a* + 1. In a cycle in which no walk runs, the sweep has
ended and the pending mask is not empty, the pending mask becomes the walk's
mask at the end of the cycle and the pending mask clears (with a command
written in that cycle kept pending). The walk's first operation then
requests its ports in the next cycle. A walk visits sets 0 to 255 in order and invalidates
every valid line whose domain is in its mask. It clears the valid bit and
keeps the rest of the line, including its generation. Occupancy counts
follow. Lookups continue during the walk.

From cycle *a* + 1 until the walk of that domain has ended, lookups of the domain get ``suppressed`` and its training
updates are dropped as ``DROP_SUPPRESSED``. This includes updates already
issued that would write their line in cycle *a* + 2 or later. A line written
earlier is removed by the walk, so a domain reused after its walk ends finds
none of its earlier lines. A load that commits after the walk ends trains
its domain as usual, even if it was looked up before the ``INVAL`` write.
You must therefore write ``INVAL`` only when no load of the domain's earlier
context is still uncommitted on either thread.

A walk operation needs the read ports of both halves of its bank in both
threads' copies. It issues in the cycle of its grant and invalidates its
lines in the third cycle after it (issue + 3), seeing every operation issued
before it. It has the lowest priority until it has waited 8 cycles, after
which it has the highest. Each operation issues within 9 cycles. When the
operation of set 255 issues in cycle *j*, the walk ends at the end of cycle
*j* + 4, and its domains are no longer suppressed from cycle *j* + 5, so a
walk ends within 256 x 9 + 4 = 2308 cycles of its first request. The next
walk can start at the end of cycle *j* + 5. ``STATUS.WALK_BUSY``
reads 1 from the cycle after a command until the last walk ends.

Registers
---------

The APB4 slave has no wait states and a 12-bit byte address. Registers are 32
bits wide and reserved bits read 0. ``PREADY`` follows ``ready_o``, so a
transfer presented during reset waits, and its access completes in the
first cycle in which ``ready_o`` is high. Writes honour ``PSTRB`` byte by
byte. ``PSLVERR`` is returned, and the access has no effect, for an address
that is not in the map, an address that is not a multiple of 4, a write to a
read-only register, and any access with ``PPROT[0]`` clear (unprivileged).
A read of a write-only register returns 0.
``PRDATA`` is 0 in every cycle other than the last cycle (``PSEL``,
``PENABLE`` and ``PREADY`` high) of a read that returns no ``PSLVERR``,
and ``PSLVERR`` is low in every cycle other than the last cycle of an access.

.. list-table:: Register map
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x484C5650
     - Block identifier
   * - 0x004
     - ``CTRL``
     - RW
     - 0x00000004
     - [0] ``ENABLE``, [1] ``LAST_VALUE`` (1 last value, 0 last four),
       [2] ``PROFILE`` (1 5-bit, 0 4-bit), [3] ``SHARING`` (1 shared,
       0 partitioned). Reads back the value last written.
       ``STATUS.SHARING_EFFECTIVE`` gives the sharing mode in use.
   * - 0x008
     - ``CAPS``
     - RW
     - 0x00000202
     - [2:0] ``CAP0``, [10:8] ``CAP1``, ways per set in shared mode. A value
       above 4 is stored as 4.
   * - 0x00C
     - ``INVAL``
     - WO
     - 
     - [5:0] ``DOMAIN``, taken when ``PSTRB[0]`` is set
   * - 0x010
     - ``STATUS``
     - RO
     - 0x00000001
     - [0] ``INIT_BUSY``, [1] ``WALK_BUSY``, [2] ``WALK_PENDING``,
       [3] ``SHARING_EFFECTIVE``, [4] ``SHARING_PENDING``
   * - 0x014
     - ``CLEAR``
     - WO
     - 
     - Writing 1 to bit 0 clears every event counter, including the events
       of that cycle
   * - 0x020
     - ``WALK_MASK_LO``
     - RO
     - 0
     - Domains 0 to 31 of the running walk
   * - 0x024
     - ``WALK_MASK_HI``
     - RO
     - 0
     - Domains 32 to 63 of the running walk
   * - 0x028
     - ``PEND_MASK_LO``
     - RO
     - 0
     - Pending domains 0 to 31
   * - 0x02C
     - ``PEND_MASK_HI``
     - RO
     - 0
     - Pending domains 32 to 63
   * - 0x030
     - ``OCC0``
     - RO
     - 0
     - [10:0] valid lines owned by thread 0
   * - 0x034
     - ``OCC1``
     - RO
     - 0
     - [10:0] valid lines owned by thread 1
   * - 0x100 + 0x100 *T* + 8 *i*
     - ``CNT`` *i* ``_LO``
     - RO
     - 0
     - Bits 31:0 of counter *i* of thread *T*
   * - 0x104 + 0x100 *T* + 8 *i*
     - ``CNT`` *i* ``_HI``
     - RO
     - 0
     - Bits 47:32 of counter *i* of thread *T*

Event counters
~~~~~~~~~~~~~~

Every counter is 48 bits and wraps. Reading ``_LO`` copies bits 47:32 of the
same counter into the one holding register of the block, and reading ``_HI``
of any counter returns the holding register, so a read of ``_LO`` followed by
``_HI`` is atomic. A lookup is
counted in the cycle of its response, a commit in its own cycle, and an
update when it is dropped or written. A writeback or commit that fails its
check, and a writeback that sets ``consumed`` for a load that did not
predict, count in their own cycle, an update dropped for a full queue in
*c* + 1 after its commit in *c*, and an update dropped as stale or refused
in *i* + 1 after its issue in *i*. A read sees the events of cycles up
to two cycles before it, because the increments are registered before they
are added.

.. list-table:: Event counters, index *i*
   :header-rows: 1
   :widths: 6 22 72

   * - *i*
     - Name
     - Counts
   * - 0
     - ``LOOKUPS``
     - Responses with ``valid`` set
   * - 1
     - ``PREDICTIONS``
     - Responses with ``predicted`` set
   * - 2
     - ``CORRECT``
     - Committed loads whose lookup predicted the written-back value
   * - 3
     - ``INCORRECT``
     - Committed loads whose lookup predicted another value
   * - 4
     - ``COMMITTED``
     - Commits that passed the check and were written back
   * - 5 to 11
     - ``RSN_OFF``, ``RSN_INIT``, ``RSN_SUPPRESSED``, ``RSN_NO_VPQ``,
       ``RSN_BANK_CONFLICT``, ``RSN_TAG_MISS``, ``RSN_LOW_CONF``
     - Responses with reason code *i* - 4. ``RSN_NO_VPQ`` also counts the
       loads that go untrained for lack of a VPQ entry.
   * - 12
     - ``DROP_QUEUE_FULL``
     - Updates dropped because the training queue was full
   * - 13
     - ``DROP_STALE``
     - Updates dropped by the generation check
   * - 14
     - ``DROP_SUPPRESSED``
     - Updates dropped because their domain was being invalidated
   * - 15
     - ``DROP_PROTOCOL``
     - Writebacks and commits that failed their check, and commits without
       a writeback
   * - 16
     - ``ALLOCATIONS``
     - New lines written
   * - 17
     - ``REFUSALS``
     - Allocations refused for lack of a candidate way
   * - 18
     - ``TRAINED``
     - Updates written to the table, including new lines

Coverage is ``PREDICTIONS / LOOKUPS`` and accuracy is
``CORRECT / (CORRECT + INCORRECT)``, both per thread.

Where requests meet
-------------------

.. list-table:: Outcomes of requests that meet on one resource
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Identical lookups (thread, domain, set, tag) in one cycle
     - One read, the same outcome for both, separate VPQ entries
   * - Other lookups of one thread needing one half-bank
     - Lower port wins; the others get ``bank conflict``
   * - Lookups of different threads, same set, same cycle
     - Independent; no conflict and no shared read (each reads its own copy)
   * - Lookup and a training write of its line
     - The lookup sees the whole line before or after the write, by the rule
       in `Visibility of training`_
   * - Two threads training one set (shared mode)
     - Ordered by issue cycle; in one cycle, as listed in `Ordering`_. Each
       thread writes its own copy, so neither takes a port from the other
   * - Both threads allocating in one set, same or consecutive cycles
     - Different victims: the favourite first in one cycle, held victims
       removed from the other's candidates (see `Replacement`_)
   * - Lookup of a line that the other thread evicts
     - The lookup hits if presented before cycle *w* - 1 of the eviction,
       and misses from then on
   * - Training update and walk on one line
     - Ordered by issue cycle like two updates; an update of a domain in
       either mask at issue + 2 never writes
   * - Flush and writeback of the same load, same cycle
     - The writeback is ignored
   * - Flush and commit of the same load, same cycle
     - The commit is ignored
   * - Flush while the load's lookup is in flight
     - The lookup is killed (no response) and its entry freed
   * - Writeback and commit of the same load, same cycle
     - The commit finds no writeback: protocol error, no training
   * - Two writebacks of one load, same cycle
     - Either value is stored
   * - Commit and lookup admission, same cycle
     - The freed entry is available from the next cycle
   * - ``CLEAR`` and an event, same cycle
     - The event is cleared
   * - ``INVAL`` write and a lookup of that domain, same cycle
     - The lookup is not suppressed; lookups from the next cycle are

Selective-replay engine
=======================

The selective-replay engine ``hlv_replay_top`` lets the core recover from a
value mispredict by re-executing only the instructions that consumed the
wrong value, directly or through other results, instead of flushing every
instruction younger than the load. It follows the selective invalidation and
parallel validation of "Using value prediction as a complexity-effective
solution to improve performance" (Moreno), section 3.2, items d to f. Its
ports speak of instructions, physical registers and ROB ids, so any value
predictor can feed it, and it has no port to ``hlv_top``.

Each thread has 16 tokens. A load that consumes a prediction gets a free
token of its thread at dispatch. Every physical register carries a
dependence vector, one bit per token of its producer's thread, naming the
predictions its value rests on, and separately the own token of its
producer if that is a load with a token. The input vector of a dispatched
instruction is the OR of its sources' vectors and own tokens, and its
destination takes that vector. A vector therefore covers a chain of any
length in one step.

When a verdict says that the load holding token *k* was mispredicted, the
engine marks in one step every issued instruction whose input vector holds
*k* as pending, and every register whose vector holds *k* and whose
producer has issued as stale. The load itself is neither, because the core
writes its actual value at the verdict. Token *k* is then freed and bit *k*
is cleared in every vector (the column clear). From then on, wrong values
are tracked by the stale bits: an instruction selected while one of its
sources is stale becomes pending, and its destination stale. The engine
presents pending instructions on four request slots, and blocks the commit
of everything younger than the oldest mispredicted load with a pending
dependent through a commit barrier.

The claim of the engine is this: every replayed instruction depends through
registers on a load that was mispredicted or was itself replayed, and every
committed instruction's last execution read actual values only, provided
the core follows the rules in `Rules of the core`_.

Sizes below are the defaults of ``hlv_replay_cfg_t`` in ``hlv_replay_pkg``
(configuration ``HlvReplayCfgDefault``).

Replay clock, reset and ready
-----------------------------

The engine has one clock, ``clk_i``, and one active-low asynchronous reset,
``rst_ni``, released synchronously and held low at one rising edge of
``clk_i`` at least. ``ready_o`` is low while ``rst_ni`` is low and rises at the first rising edge of ``clk_i`` at which ``rst_ni`` is high.
While ``ready_o`` is low, every input transfer is ignored, every output is
zero (no request, barrier, refetch report or credit) and an APB transfer
waits because ``pready_o`` follows ``ready_o``.

After a reset every token is free, no entry is valid or pending, every
register has an empty vector, no own token and clear issued and stale bits,
no barrier is raised, the registers hold their reset
values and the counters are zero. The register table is reset because a
register that is read after the reset may never be written by a dispatch
that the engine sees. A verdict or request in flight at the reset is lost,
so the core must follow rule C8.

In this chapter, cycle *c* is the cycle in which a transfer is presented at
the ports. The engine samples it at the rising edge that ends *c*, and the
state it writes is seen from cycle *c* + 1 on.

Replay ports
------------

The transaction structs are type parameters of ``hlv_replay_top`` with
defaults in ``hlv_replay_pkg``. A replacement type must keep every field
named below with the same width. ROB ids are 9 bits (an 8-bit index and a
wrap bit) and compare by age as in `ROB age`_. Physical register ids are 9
bits in one namespace shared by both threads. An instruction's sources are
always registers written by its own thread.

.. list-table:: Ports of hlv_replay_top
   :header-rows: 1
   :widths: 24 6 24 46

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - Clock, 400 MHz, and asynchronous reset, active low
   * - ``ready_o``
     - out
     - logic
     - Transfers are taken only while high
   * - ``dispatch_i[3:0]``
     - in
     - ``hlv_replay_dispatch_t``
     - Dispatched instructions, lower slot older within a thread
   * - ``credit_o[1:0]``
     - out
     - ``logic [4:0]``
     - Tokens that thread *T* may take in this cycle
   * - ``issue_i[5:0]``
     - in
     - ``hlv_replay_issue_t``
     - Instructions selected by the scheduler in this cycle
   * - ``verdict_i[2:0]``
     - in
     - ``hlv_replay_verdict_t``
     - Outcome of an execution of a load that consumed a prediction
   * - ``request_o[3:0]``
     - out
     - ``hlv_replay_request_t``
     - Replay request slots
   * - ``request_ready_i[3:0]``
     - in
     - logic
     - The core accepts the request of that slot in this cycle
   * - ``barrier_o[1:0]``
     - out
     - ``hlv_replay_rob_t``
     - Commit barrier of thread *T*
   * - ``refetch_o[1:0]``
     - out
     - ``hlv_replay_rob_t``
     - Refetch report of thread *T*
   * - ``flush_i[1:0]``
     - in
     - ``hlv_replay_rob_t``
     - Flush of thread *T* from a ROB id on
   * - ``psel_i`` ... ``pslverr_o``
     - 
     - APB4
     - Register port, as for ``hlv_top``, see `Replay registers`_

.. list-table:: Replay transaction fields
   :header-rows: 1
   :widths: 24 16 8 52

   * - Struct
     - Field
     - Bits
     - Meaning
   * - ``hlv_replay_dispatch_t``
     - ``valid``, ``thread``, ``rob_id``
     - 1, 1, 9
     - Instruction present, its thread and ROB id
   * -
     - ``dst_valid``, ``dst``
     - 1, 9
     - Newly allocated destination register, if any
   * -
     - ``src_valid``, ``src``
     - 3, 3 x 9
     - Up to three source registers
   * -
     - ``predicted``
     - 1
     - The instruction is a load that consumes a prediction
   * - ``hlv_replay_issue_t``
     - ``valid``, ``thread``, ``rob_id``, ``dst_valid``, ``dst``,
       ``src_valid``, ``src``
     - as above
     - The selected instruction, with the registers given at its dispatch
   * - ``hlv_replay_verdict_t``
     - ``valid``, ``thread``, ``rob_id``
     - 1, 1, 9
     - The load whose execution is judged
   * -
     - ``mispredict``
     - 1
     - 1 when the loaded value differs from the prediction
   * - ``hlv_replay_request_t``
     - ``valid``, ``thread``, ``rob_id``
     - 1, 1, 9
     - An instruction to re-execute
   * - ``hlv_replay_rob_t``
     - ``valid``, ``rob_id``
     - 1, 9
     - Barrier, refetch report or flush

Replay configuration
--------------------

.. list-table:: Fields of hlv_replay_cfg_t
   :header-rows: 1
   :widths: 18 40 14 14 14

   * - Field
     - Meaning
     - ``HlvReplayCfgDefault``
     - ``HlvReplayCfgLayout``
     - ``HlvReplayCfgFormal``
   * - ``RobIndexBits``
     - ROB index bits; the wrap bit sits above them
     - 8 (256 entries per thread)
     - 5
     - 3
   * - ``PregBits``
     - Physical register id bits
     - 9 (512 registers)
     - 6
     - 3
   * - ``Tokens``
     - Tokens per thread, the width of a vector
     - 16
     - 8
     - 2
   * - ``GroupBits``
     - Entries per select group, as a power of two
     - 4 (16)
     - 3
     - 1

At a reduced configuration the ports keep their widths. ROB ids then use
bits ``RobIndexBits`` to 0 (the wrap bit is bit ``RobIndexBits``), register
ids use the low ``PregBits`` bits, and the unused upper bits must be zero.

Rules of the core
-----------------

The mechanism is exact only if the core follows these rules. The testbench's
core model follows them, and a violation that the engine can see is counted
as a protocol error (see `Replay errors and modes`_).

.. list-table:: Rules of the core
   :header-rows: 1
   :widths: 6 94

   * - Rule
     - Statement
   * - C1
     - An issue report is given in the cycle in which the scheduler selects
       the instruction, every time it is selected, and the instruction reads
       its sources as they are in that cycle.
   * - C2
     - After a verdict in cycle *v*, every instruction selected from *v* + 1
       on reads the load's actual value. A load that consumed a prediction
       commits no earlier than *v* + 1, and gives no verdict after it
       commits. Every non-void execution of such a load gives exactly one
       verdict, and a load gets at most one verdict per cycle.
   * - C3
     - After a request accepted in cycle *a*, the instruction counts as not
       executed. Every execution of it selected in or before *a* is void: its
       result never wakes a consumer or writes the register, and it gives no
       verdict. Its destination is not ready for selections from *a* + 1
       until it re-executes. A replayed load returns its loaded value and does
       not consume its prediction again, but it gives a verdict.
   * - C4
     - No instruction at or younger than a valid commit barrier of its
       thread commits. An id with the barrier's index and the other wrap
       bit counts as older than the barrier. A
       load is dispatched as consuming a prediction only within the credit of
       its thread in that cycle, except in refetch-only mode.
   * - C5
     - A request that is presented in at least one of every two consecutive
       cycles is accepted within a bounded number of cycles. The engine's
       presentation bound is proved for a core that accepts such a request
       after two of those cycles (see the verification guide, Replay
       proofs).
   * - C6
     - Effects beyond the destination register are the core's to repair. A
       replayed store counts as a new store execution for memory ordering, so
       every younger load that took its data or overlaps its old or new
       address is flushed and refetched. A replayed branch resolves again and
       redirects if its outcome changed.
   * - C7
     - A reported destination is a newly allocated register. An eliminated
       move is dispatched with no destination.
   * - C8
     - When ``ready_o`` falls, the core squashes every uncommitted
       instruction of both threads, and it dispatches nothing until
       ``ready_o`` rises. The engine's reset loses every pending bit, barrier
       and token, so no instruction that the engine tracked may commit
       after it.
   * - C9
     - An instruction is selected no earlier than the cycle after its
       dispatch, and never after the cycle in which a flush squashes it. An
       execution of a squashed instruction gives no verdict after the flush
       cycle. No instruction of a thread is dispatched in a cycle in which
       that thread is flushed.
   * - C10
     - In the cycle in which ``refetch_o[T]`` is valid and the reported load
       is in flight, the core flushes thread *T* from the instruction after
       it, unless a flush of that cycle already squashes that instruction,
       and commits no instruction of *T* younger than the load in that
       cycle. The load had no token and marked nothing, so it raises no
       barrier. A report of a load that is not in flight follows a
       protocol error of the core and asks for nothing.

State
-----

The engine keeps, for each thread, a table of 16 tokens (live bit and ROB
id of the load), and for each thread a window of 256 entries
indexed by the ROB index. An entry holds a valid bit, the wrap bit of its ROB
id, its input vector, its destination, whether it was dispatched as
consuming a prediction, whether it ever had a token, an issued bit and a
pending bit. Each of the 512 registers holds its producer's thread, a
vector, an own token (valid bit and token number), an issued bit and a stale
bit. An entry is valid from its dispatch until a flush squashes it or a
later dispatch reuses its index. There is no commit port: the vectors of a
committed instruction are empty once the older loads' verdicts have cleared
their columns.

A vector bit or own token *k* of thread *T* refers to token *k* of *T*.
Whenever a token is freed, for any reason, its bit is cleared at the end of
that cycle in every entry vector and register vector of its thread, and
every own token equal to it is cleared (the column clear). This includes the
vectors written by a dispatch in the same cycle.

Dispatch and credits
--------------------

``credit_o[T]`` shows, in cycle *c*, the number of tokens of thread *T* that
are free at the start of *c*, that is after every grant and free of *c* - 1.
It shows 0 while ``CTRL.ENABLE`` is 0 or ``CTRL.REFETCH_ONLY`` is 1, from the
cycle after the APB write that sets that mode. Grants in *c* use only tokens
free at the start of *c*, so a token freed in *c* can be granted from *c* + 1
on. Which free token a load gets is not visible at the ports.

A dispatch in cycle *d* does the following at the end of *d*, slot by slot in
order within a thread:

- The input vector is the OR of the vector and the own token of every valid
  source, minus the tokens freed in *d*. A source that names the destination
  of an older slot of the same thread in the same cycle takes that slot's
  new vector and own token.
- A load with ``predicted`` set takes a free token while the thread has
  credit left in *d*. The first ``credit_o[T]`` such loads of thread *T* in
  slot order get a token, and the rest get none. A load without a token is
  counted in ``NO_TOKEN``, and outside refetch-only mode it is a protocol
  error (``ERR_NO_CREDIT``).
- The entry at the ROB index is written: valid, wrap bit, input vector,
  destination, ``predicted``, had-token (set when a token was granted),
  issued and pending cleared. If a token of the thread that is live at the
  start of *d* belongs to a load with that ROB index, that token is freed
  with its column clear, and a protocol error is counted
  (``ERR_OVERWRITE``) unless a counted verdict or the flush of *d* frees it
  too. A counted verdict in *d* lets the core commit the load in *d* and
  reuse its index at once.
- The destination register, if any, is written: the thread, the input
  vector, the own token if one was granted, issued and stale cleared. A
  dispatch wins over every other update of that register in *d*.

Issue reports
-------------

An issue report in cycle *c* of a valid entry that a flush in *c* does not
squash and that is not accepted in *c* does this at the end of *c*:

- The entry's issued bit is set, and so is the issued bit of the
  destination register named in the report.
- If any valid source register named in the report is stale at the start
  of *c*, the entry becomes pending and that destination register becomes
  stale.

An issue report of an entry that is not valid at the start of *c* (or whose
wrap bit differs) is ignored and counted as a protocol error
(``ERR_ISSUE``), unless the flush of *c* squashes it, in which case it is
ignored silently.

Verdicts
--------

A verdict presented in cycle *v* is ignored if a flush in *v* squashes its
load. Otherwise the engine looks for a live token of the thread whose load
has the verdict's ROB id, and the verdict goes to the match cycle
*m* = *v* + 1, where it is dropped with no effect and no count if a flush in
*m* squashes its load, except that a mispredict that falls in the last row
of the table below still gives its refetch report, counted in ``REFETCH``,
but counts no ``ERR_VERDICT``. The entry's valid, wrap, predicted and
had-token bits are those at the start of *v*. A verdict that survives has
exactly one outcome, the first row of the table that applies:

.. list-table:: Outcome of a verdict
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome in *m*
   * - Live token found in *v*, still live at the start of *m*, entry not
       pending at the start of *v* or of *m*
     - Counted (``CORRECT`` or ``MISPREDICTED``). The token is freed at the
       end of *m* with its column clear. A mispredict also runs the match.
   * - Live token found in *v*, entry pending at the start of *v* or of *m*
     - Dropped as pending (``DROPPED_PENDING``). The token stays live, and
       the verdict of the load's re-execution counts.
   * - Live token found in *v*, no longer live at the start of *m*
     - Dropped as freed (``DROPPED_FREED``)
   * - No live token, the entry is valid, has the verdict's wrap bit and has
       had a token
     - Dropped as freed (``DROPPED_FREED``)
   * - No live token otherwise (the load never had a token)
     - A mispredict gives a refetch report (see below), a correct verdict is
       ignored. Either is a protocol error (``ERR_VERDICT``) if the entry is
       not valid, has another wrap bit, or was not dispatched with
       ``predicted`` set.

The match of a mispredict of token *k* of thread *T* in *m* does this at the
end of *m*:

- Every valid entry of *T* whose input vector holds *k*, that is issued at
  the start of *m* or selected in *m*, that a flush in *m* does not squash and
  that is not accepted in *m*, becomes pending.
- Every register of *T* whose vector holds *k* and whose producer is issued
  at the start of *m* or selected in *m* becomes stale, unless a dispatch
  writes the register or an acceptance of its producer clears it in *m*.

The matches of several verdicts of one cycle are combined. Note that the
mispredicted load itself is not marked, because its input vector does not
hold its own token, and that its destination keeps its issued bit.

A verdict is dropped as pending when its load was pending at the start of
*v* or *m*, because that execution read wrong inputs and may have used a
wrong address. A load that an older load's match marks pending in *m* itself
is not dropped: its consumers are covered by the older load's token in the
load's destination vector, or by the stale bit of that destination.

Commit barrier
--------------

``barrier_o[T]`` tells the core that no instruction of thread *T* at or
younger than its ROB id may commit. Its ROB id is that of the instruction
after the oldest mispredicted load that raised it (the load's id plus one,
modulo 2\ :sup:`RobIndexBits + 1`, so the carry goes into the wrap bit and
no unused upper bit is set), so the load itself may commit. Only a load
with a live token raises it. Such a load is in flight (rule C2), so the id
stays within 256 of every instruction in flight. The barrier is a register,
computed at the end of each cycle *c*:

- A thread keeps its barrier when it is valid in *c*, the flush of *c* does
  not squash its ROB id, and either some entry of *T* is pending at the start
  of *c* or a mispredict verdict of *T* presented in *c* - 1 that found a
  live token is still in its match cycle (not squashed in *c* - 1 or *c*).
- Every mispredict verdict of *T* presented in *c* that finds a live token
  of its load in *c* and is not squashed by the flush of *c* raises the
  barrier, whatever its outcome will be. A mispredict that finds no live
  token raises nothing, because it marks nothing and its refetch report,
  if it gives one, holds back the younger instructions (rule C10). Its load
  can lie outside the window, and the id after it can then lie older than
  entries that are pending.
- The barrier of *c* + 1 is valid if it is kept or raised, and its ROB id is
  the oldest of the raising verdicts' ids plus one and, if kept, the old
  id. A kept id and a raising id with the same index and different wrap
  bits are ordered neither way by the age compare. This happens when a
  thread has 256 instructions in flight, the barrier stands at the oldest
  and the youngest mispredicts. The kept id is then the older one and
  stays, because a raising id lies one past a load in flight.
- The age compare is transitive only over ids within one span of 256
  consecutive ids. The raising ids and the kept id lie within one such span
  while the core keeps the rules C1 to C10 and its limit of 256
  instructions of a thread in flight. If it does not, they can leave no id,
  or several, that no other of these ids is older than, with the kept id
  older than a raising id of its index. The barrier then takes the id of
  the lowest verdict port among those that qualify, or of the lowest
  verdict port if none qualifies. The kept id ranks after the three ports.

The barrier is therefore up in *v* + 1 for a mispredict in *v* of a load
with a live token, and stays up while anything of its thread is pending.
Every pending entry is at or younger than the barrier of its thread, for a
core that keeps these rules. A verdict of a load outside the window, which
is a protocol error, does not change the barrier.

Refetch report
--------------

``refetch_o[T]`` is valid in *v* + 1 with the ROB id of the oldest mispredict
verdict of thread *T* presented in *v* whose outcome is the last row of the
outcome table, and that the flush of *v* does not squash. Such a verdict found
no live token, and its entry is not valid, has another wrap bit or has never
had a token. The core flushes everything younger than that load, as it would
without the engine (rule C10). A flush in *v* + 1 does not withdraw the
report. The verdicts whose entry is valid with their wrap bit at the start
of *v* (loads held in the window) are taken first, so a verdict of a load
outside the window is reported only when no load of the window is. When
the verdicts' ids do not lie within one span of 256 consecutive ids, the
oldest is chosen by the rule of the barrier.

Replay requests
---------------

The engine presents up to four requests per cycle on ``request_o``. A
request of slot *i* is accepted in cycle *a* when ``request_o[i].valid`` and
``request_ready_i[i]`` are both high in *a*. Slots are picked afresh every
cycle, so a request that is not accepted stays pending and may be shown
again later, in any slot. At the end of *a*, an acceptance clears the
entry's pending and issued bits and its destination's stale and issued bits,
unless the flush of *a* squashes the entry. The acceptance wins over an issue
report and a match of the same entry or register in *a*.

The requests of cycle *c* are chosen from the entries pending at the start
of *c* as follows. The 256 entries of a thread are split into ranges, in age
order from the thread's barrier: the entries from the barrier's index to the
end of its aligned group of 16, the following aligned groups of 16 in index
order with wrap-around, and last the entries of the barrier's group below
its index. Without a barrier the order starts at index 0.

1. In *c* - 1 the engine picks, for each thread, the first two ranges that
   hold an entry pending at the start of *c* - 1 and not shown in *c* - 1.
   The barrier of *c* - 1 sets the order.
2. In *c* its candidates are the entries of those ranges pending at the
   start of *c*, the first range before the second and lowest index first
   within a range, at most four.
3. The priority thread alternates every cycle, thread 0 in the first cycle
   in which ``ready_o`` is high. When both threads have candidates, the priority thread takes
   up to three slots and the other thread the remaining slots. When one
   thread has candidates, it takes up to four.

Which slot a request takes is free. An entry is shown in at most one slot,
and only while it is pending at the start of the cycle, so a request is
withdrawn in the cycle after its acceptance or after a flush that squashes
it. Note that the oldest pending entry of a thread is shown in at least one
of every two consecutive cycles in which it is the oldest, whichever thread
has priority, because a thread with candidates always takes a slot and the
entry is first in its own order unless it was shown in the cycle before. A
producer is therefore never starved by its consumers, and the premise of C5
holds for it.

Replay flush
------------

A flush of thread *T* in cycle *f* from ROB id *F* squashes every entry of
*T* whose ROB id is *F* or younger than *F*, and at the end of *f* it clears
their valid and pending bits and frees every live token of *T* whose load is
squashed, with its column clear. It never changes anything of the other
thread. A verdict, issue report or acceptance of a squashed entry in *f* is
ignored, and a verdict of a squashed load in its match cycle *f* is dropped.
The core must ignore a request for a squashed entry shown in *f*, and the
engine withdraws it in *f* + 1. Registers are not changed by a flush,
because the core reallocates a squashed destination before any instruction
reads it.

*F* names an instruction of *T* in flight or the id one past the youngest.
With 256 instructions in flight, that id has the index of the oldest
instruction and the other wrap bit, and the age compare orders the two
neither way. Such an id is taken as older than *F* and is not squashed,
so a flush that follows the youngest instruction squashes nothing. Rule C4
orders an id against the commit barrier in the same way.

Replay errors and modes
-----------------------

.. list-table:: Errors and modes
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - A load is dispatched as consuming a prediction beyond the credit
     - No token, counted in ``NO_TOKEN``; a protocol error
       (``ERR_NO_CREDIT``) except in refetch-only mode. Its mispredict
       verdict gives a refetch report.
   * - A verdict of an entry that is not valid, has another wrap bit or was
       not dispatched as consuming a prediction
     - A mispredict gives a refetch report, a correct verdict is ignored;
       both are protocol errors (``ERR_VERDICT``)
   * - A verdict of an entry whose token is already freed, or that is
       pending
     - Dropped and counted as an event, not an error
   * - A dispatch into an entry whose token is still live
     - The old token is freed with its column clear, protocol error
       (``ERR_OVERWRITE``)
   * - An issue report of an entry that is not valid
     - Ignored, protocol error (``ERR_ISSUE``)
   * - ``CTRL.ENABLE`` cleared or ``CTRL.REFETCH_ONLY`` set
     - Credits are 0 from the next cycle. Tokens already granted and
       replays under way finish normally, and loads dispatched as consuming
       a prediction without a token are recovered by refetch reports.

Replay registers
----------------

The APB4 slave behaves as that of ``hlv_top`` (see `Registers`_): no wait
states, ``pready_o`` follows ``ready_o``, ``PSTRB`` honoured, and ``PSLVERR``
with no effect for an unmapped or unaligned address, a write to a read-only
register, and an access with ``PPROT[0]`` clear. A field change takes effect
at the end of the access cycle. The C header ``sw/hlv_replay_regs.h`` gives
the offsets and fields.

.. list-table:: Replay register map
   :header-rows: 1
   :widths: 10 14 8 12 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x484C5652
     - Block identifier
   * - 0x004
     - ``CTRL``
     - RW
     - 0x00000001
     - [0] ``ENABLE``, [1] ``REFETCH_ONLY``
   * - 0x008
     - ``STATUS``
     - RO
     - 0x00010100
     - [0] ``BARRIER0``, [1] ``BARRIER1`` (barrier valid), [8:4]
       ``CREDIT0``, [16:12] ``CREDIT1`` (free tokens at the start of the cycle,
       whatever the mode)
   * - 0x00C
     - ``ERRORS``
     - RW1C
     - 0
     - Sticky protocol errors, bit 4 *T* + *e* for thread *T*: *e* = 0
       ``ERR_NO_CREDIT``, 1 ``ERR_VERDICT``, 2 ``ERR_OVERWRITE``, 3
       ``ERR_ISSUE``. Writing 1 clears a bit; an error in the same cycle sets
       it again.
   * - 0x010
     - ``CLEAR``
     - WO
     - 
     - Writing 1 to bit 0 clears every event counter, including the events
       of that cycle
   * - 0x100 + 0x100 *T* + 8 *i*
     - ``CNT`` *i* ``_LO``
     - RO
     - 0
     - Bits 31:0 of counter *i* of thread *T*
   * - 0x104 + 0x100 *T* + 8 *i*
     - ``CNT`` *i* ``_HI``
     - RO
     - 0
     - Bits 47:32 of counter *i* of thread *T*, through the holding
       register as for ``hlv_top``

The counters are 48 bits, wrap, and are read as those of ``hlv_top``: a read
sees the events of cycles up to two cycles before it. An error bit set in
cycle *c* reads as 1 from *c* + 1.

.. list-table:: Replay event counters, index *i*
   :header-rows: 1
   :widths: 6 20 74

   * - *i*
     - Name
     - Counts, in the cycle given
   * - 0
     - ``GRANTED``
     - Tokens granted (dispatch cycle)
   * - 1
     - ``CORRECT``
     - Counted correct verdicts (match cycle)
   * - 2
     - ``MISPREDICTED``
     - Counted mispredict verdicts (match cycle)
   * - 3
     - ``DROPPED_PENDING``
     - Verdicts dropped as pending (match cycle)
   * - 4
     - ``DROPPED_FREED``
     - Verdicts dropped as freed (match cycle)
   * - 5
     - ``REQUESTED``
     - Valid request slots, each cycle
   * - 6
     - ``ACCEPTED``
     - Accepted requests, including those of entries squashed in that cycle
   * - 7
     - ``REFETCH``
     - Refetch reports presented
   * - 8
     - ``BARRIER``
     - Cycles with a valid barrier
   * - 9
     - ``NO_TOKEN``
     - Loads dispatched as consuming a prediction that got no token
   * - 10
     - ``ERRORS``
     - Every protocol error, in the cycle that sets its error bit. Two
       errors of one kind and thread in one cycle add 2 although they set
       one bit.

Replay rates and latencies
--------------------------

.. list-table:: Rates and latencies
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Dispatches, issue reports and verdicts per cycle
     - 4, 6 and 3, never stalled
   * - Barrier after a mispredict verdict in *v* of a load with a live token
     - Valid in *v* + 1
   * - First request of a mispredict in *v* whose match marks an entry, the
       thread having no other pending entry
     - Presented in *v* + 3
   * - Requests per cycle, a thread with at least four candidates in its
       first two ranges, the core always ready
     - 4 in every such cycle
   * - Requests per cycle, each thread with pending entries
     - At least one in every cycle in which both have candidates

Where replay requests meet
--------------------------

.. list-table:: Outcomes of replay transfers that meet in one cycle
   :header-rows: 1
   :widths: 44 56

   * - Case
     - Outcome
   * - Verdict freeing token *k* and a dispatch reading a source whose vector
       holds *k*
     - The dispatched vector is written without *k*
   * - Two verdicts of one thread
     - Both take effect; their matches and column clears are combined
   * - Verdict in its match cycle and an issue report of a dependent
     - The dependent counts as issued for the match and becomes pending
   * - A flush and a verdict of a squashed load in its first or match cycle
     - The verdict has no effect and no count
   * - Acceptance and an issue report of the same entry
     - The acceptance wins: the execution is void, the entry is not issued
   * - Acceptance of a producer and an issue report reading its destination
     - The reader sees the stale bit at the start of the cycle and becomes
       pending; the destination is clean at the end of the cycle
   * - Acceptance and a match of the same entry
     - The acceptance wins: the entry is neither pending nor issued
   * - Issue report in the cycle after its own dispatch
     - The report sees the entry and registers as written by the dispatch
   * - A dispatch reallocating a register that a match marks
     - The dispatch wins: the register is not stale
   * - A token freed and a grant in one cycle
     - The grant takes another token; the freed one can be granted from the
       next cycle and is counted in the next cycle's credit
   * - Acceptance and a flush that squashes the entry
     - No effect on the entry or its destination; still counted in
       ``ACCEPTED``
   * - Verdict and acceptance of the same load in one cycle
     - The verdict is dropped as pending (the entry was pending at the start
       of *v*)
   * - Two mispredicts of one thread in consecutive cycles
     - The barrier takes the older load's id plus one; each match runs in its
       own cycle
   * - Dispatch into an entry whose token is live
     - The old token is freed; a grant to the new load takes a token free at
       the start of the cycle
   * - ``CTRL`` write and a dispatch, same cycle
     - The credit of that cycle still applies; the mode counts from the
       next cycle

Protocol models
---------------

The replay rules were model-checked in Murphi before the RTL was written.
Neither model has ROB id wrap, so the tie of a kept barrier with a raising
id and the flush from one past the youngest of a full window are checked
only by directed tests and by the barrier proof (see the verification guide).
``make model`` runs both models with rumur (outside CI), each under a limit
of five minutes. ``model/replay_protocol.m`` is the protocol between the
engine and an abstract core at the transaction level: thread 0 has four
instructions and two tokens, thread 1 one mispredicted load, and loads,
stores with forwarding, flushes, commits, acceptances and engine resets
happen in any order. ``model/replay_pipeline.m`` is the engine cycle by
cycle, with the token, register and entry tables, the verdict stage, the
barrier, the two select ranges and two ports of each kind. Both check that
every committed instruction read correct values only, that every replay is
explained by a mispredicted or replayed load reached through registers,
that tokens are neither lost nor duplicated, that nothing pending commits,
and that both threads can always drain.

.. list-table:: Results of make model
   :header-rows: 1
   :widths: 20 16 16 12 36

   * - Model
     - States
     - Rules fired
     - Time
     - Left out
   * - ``replay_protocol``
     - 1,670,932
     - 13,065,258
     - 79 s
     - Cycle timing, ROB id wrap, the modes, more than one source or a
       source other than the previous instruction, store addresses from
       registers, loads that run ahead of an older store's data, correct
       predictions in thread 1
   * - ``replay_pipeline``
     - 1,066,684
     - 2,749,088
     - 240 s
     - A fourth entry, ROB id wrap, engine reset and the modes, stores,
       flushes of thread 1 other than refetch, more than one source or a
       source other than the previous entry, commits held back by the core

The models found one fault. Rule C8 first flushed only after the oldest
uncommitted load that consumed a prediction. A load's mispredict marked a
consumer, the load committed in the next cycle and the engine was then
reset, so nothing was flushed and the consumer committed a value computed
from the prediction. Rule C8 now squashes every uncommitted instruction.
The case and a second one that confirms the match of selections in the
match cycle are directed tests (``murphi_ce1_reset_after_commit`` and
``murphi_ce2_match_cycle_selection``).

Writing the models required these decisions, which the rules above
include: the register table is cleared by reset, no thread is dispatched in
its flush cycle, the select ranges are taken from the barrier of the cycle
in which they are chosen, a slot that the priority thread leaves goes to the
other thread only up to its candidates, and a verdict of an execution that
read a wrong address may have either outcome.
