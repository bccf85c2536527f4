Houilles-LVP microarchitecture
==============================

This guide is for designers who change the RTL. The behaviour at the ports
is specified in the Houilles-LVP interface specification; this
document describes how the units produce it. The algorithm is the tagged SAg
last-four-value predictor of Burtscher and Zorn, "Exploring Last n Value
Prediction", section 2, with the insertion rule, sizes, isolation and modes
of the interface specification.

Units
-----

``hlv_top`` instantiates every unit once and gates every incoming transfer
with ``ready_o``. Unit ports use the structs of ``hlv_pkg``. Struct fields
are sized for the largest configuration (``MaxSetBits``, ``MaxBankBits``),
and smaller configurations leave the upper bits zero.

.. list-table:: Units
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Job
   * - ``hlv_lookup``
     - Hash, VPQ admission request, the line snapshot, tag and context
       match against the line flops, value forwarding, registered response,
       lookup events
   * - ``hlv_lookup_arb``
     - The read-port arbiter of every half-bank copy (lookups, training
       lanes, walk lane) and the round of identical lookups
   * - ``hlv_conf``
     - Counter reads of the lookup ports (copies 0 to 2), forwarding of the
       counter write in the read cycle, profile clamp, four-way maximum with
       young-first ties, threshold and the winning slot
   * - ``hlv_vpq``
     - 64 entries split 32 per thread, three allocations, three result
       writes, three writeback views and updates, two commits, two flushes
   * - ``hlv_validate``
     - Writeback checks, 64-bit compares, oldest mispredict per thread
   * - ``hlv_train``
     - Input stages and 16-entry queues, the three lanes of the
       read-modify-write pipeline (thread 0, thread 1, walk), forwarding,
       counter reads (copy 3) and writes, the table writes of each copy
   * - ``hlv_alloc``
     - Line valid and owner flops, victim choice with held victims, NRU
       bits, occupancy counts, the partition clear
   * - ``hlv_ctx``
     - APB4 registers, modes, event counters, ``ready_o``, the
       initialization sweep and the walk sequencer
   * - ``hlv_table``
     - RAM wrappers and the initialization write multiplexer. No policy
   * - ``hlv_ram_1r1w``
     - Wrapper of one ``fakeregfile`` macro, with a behavioral model

Storage
-------

Half-bank *h* = 2 x bank + half. Half 0 holds ways 0 and 1, half 1 holds ways
2 and 3, and the way within the half is ``way[0]``. The set's row within its
bank is ``set >> BankBits``.

A line belongs to thread *T* exactly when its valid flop is set and its owner
flop is *T*. Both flops sit in ``hlv_alloc``, beside the NRU bit, for each of
the 1,024 lines. The rest of the line (domain, tag, generation, value count,
histories and the four values) is held in copy *T* of the meta and value
arrays. Copy *T* is written only by thread *T*'s training lane and read only
by thread *T*'s lookups, thread *T*'s lane and the walk lane. The words that
copy *T* holds for a way owned by the other thread, or for an invalid way,
are left over from thread *T*'s last line there and are never matched.

.. list-table:: Arrays
   :header-rows: 1
   :widths: 20 30 20 30

   * - Array
     - Instances
     - Row
     - Macro
   * - Meta
     - copy x half-bank x way in half (64)
     - set in bank
     - ``fakeregfile_64x64``, 32 rows used
   * - Values
     - copy x half-bank x slot (128)
     - {set in bank, way in half}
     - ``fakeregfile_64x64``
   * - Counters
     - thread x slot x copy (32)
     - ``history[9:3]``
     - ``fakeregfile_128x64``, 40 bits used
   * - Line valid, owner and NRU bits
     - 3 x 1,024 flops in ``hlv_alloc``
     -
     -
   * - VPQ, queues, registers
     - flops
     -
     -

A meta word holds domain, tag, generation, value count minus one and the
four histories (62 bits). Every array has one read port and one write port.
Counter arrays have four read copies: lookup port *p* reads copy *p* of its
thread's arrays and training reads copy 3. Counter ``history[2:0]`` sits at
bits ``5 x history[2:0] + 4`` to ``5 x history[2:0]`` of its row.

A read presents its row in cycle *c* and gets the data in cycle *c* + 1
only. A read of a row that is written in the same cycle is undefined, and
the behavioral model returns X. Every writer writes whole words (whole
counter rows), so a reader that meets a write to its row takes the whole
written word instead.

Line flops
~~~~~~~~~~

``hlv_alloc`` applies the flop changes of one cycle at its end: the
allocations of both thread lanes, the clears of the walk lane and the
partition clear. A lane allocation wins over a walk clear of
the same way in the same cycle, because a lane writes only lines whose
domain is not being invalidated. The partition clear is applied after the
lane and walk changes of its cycle. Occupancy counts are derived from the
transitions of the valid and owner flops, so they are exact at every cycle
boundary whatever the order of the requests. An allocation takes the valid
and owner bits that it replaces from its held victim, corrected for a
partition clear in the cycle before its write, so that the write stage needs
no second read of the flops. A thread lane drives the set and way of its
allocation from flops of their own, loaded only by allocations, so that the
flop forwarding does not wait on the high-fanout nets of the table write.

The NRU touches of a cycle are registered and written into the NRU bits at
the end of the next cycle, thread 0 first. The way of a new line is known only
after the victim choice, late in S1, so a lane sends the touch of a miss
without a way, marked as a victim's, and ``hlv_alloc`` takes the way and the
refusal from the victim it holds. Neither the NRU update nor the lane's touch
then waits on the victim choice. A victim choice applies the registered
touches to the NRU bits of its set, so it sees every touch of the cycles
before its own, as if the bits had been written at once.

Each reader sees the flops as they are at the start of its cycle, with the
changes of that cycle forwarded where this document says so. A victim choice
reads the NRU bits before the touches of its own cycle. The lookup
ports read the set of their lookup in C1 with the changes landing in C1
forwarded. The lanes read in S1 and forward, like line data, the changes
landing in S1 and the decisions of older operations in S2.

Lookup pipeline
---------------

.. list-table:: Lookup stages (request in cycle C0)
   :header-rows: 1
   :widths: 8 92

   * - Stage
     - Work
   * - C0
     - Identical-request grouping and arbitration of every enabled request,
       meta read of the needed halves on the thread's copy, and in parallel
       the kill by a flush, the reasons off, initializing and suppressed, and
       VPQ admission (``vpq_alloc_o``, ``vpq_grant_i`` in the same cycle)
   * - C1
     - Snapshot: the meta read, replaced per way by the own lane's table
       write of cycle C0 (registered) and then by its write of cycle C1.
       Line flops of the set with the changes of C1. Match, hit way,
       ``conf_req_o``, value read of the hit row on the port granted in C0
   * - C2
     - Prediction and winning slot from ``hlv_conf``, the value of that slot
       from the hit row, replaced by the own lane's C1 write of that row if
       there was one,
       ``vpq_result_o`` and the response register
   * - C3
     - Response and lookup event

Only thread *T*'s lane writes copy *T*, so the snapshot of a lookup takes
writes of one lane only. A flush kills a lookup in C0 (no admission, no read
request), C1 or C2 (no result write, no response) by the squash compare of
``hlv_pkg``.

The lookups see each lane's write through a copy of its S3 registers
(``lookup_write_o`` of ``hlv_train``), and never through the registers that
drive ``table_write_o``. The copy is one line record per read copy (row, meta
word, value way and values), with the meta enable of every half-bank and way
and the value enable of every half-bank decoded in S2. Each lookup compares
the domain and tag of the C1 write of both copies at the inputs, beside its
address compares, so that the late write data passes one compare before the
match.
In the table write, each half-bank gets the row and way of its own last
write, from registers loaded only by a write to that half-bank, so that each
address net reaches the macros of one half-bank only.

Arbiter
~~~~~~~

``hlv_lookup_arb`` grants, each cycle, the meta read ports of cycle C0/S0
together with the value read ports of the next cycle. Resources are the read
port of every (copy, half-bank). No write port is arbitrated, because each
copy has one writer. Requesters are taken in this order, each granted only
if every port it needs is free, after which those ports are taken:

#. the walk lane, if urgent;
#. a trial of the lookup groups, in port order, against the urgent walk
   only, which takes no port and only finds the groups that lanes can share;
#. thread lanes that share the reads of a group that won its trial in step 2
   (same copy, bank, row, tag and domain, with the lane's halves among the
   group's), which take no port, and urgent thread lanes that do not share;
#. lookup groups, in port order, against the ports taken in steps 1 and 3;
#. thread lanes that are neither urgent nor sharing, if no lookup request of
   their copy needs one of their read ports;
#. the walk lane, if not urgent, if no lookup request of either copy needs
   one of its read ports.

A lane that follows its previous update needs no port and is always
granted. Every request that is valid while the block is enabled and not
initializing takes part, whatever its flush, suppression and VPQ outcome, so
that no compare of the VPQ, the flush or the suppression mask lies on the
path to the macro addresses. All requests of one thread in one cycle need
the same halves, so two of them overlap exactly when they need the same
ports, and the winner of a port is the lowest port that needs it. The two
thread lanes never meet in the arbiter, since each reads only its own copy.

A walk operation needs the ports of both halves of its bank in both copies.

Training pipeline
-----------------

``hlv_train`` has three lanes with the same stages. Lane *T* carries updates
of thread *T*, reads and writes copy *T*. The walk lane carries walk
operations, reads both copies and writes no array.

.. list-table:: Training stages (issue in cycle S0)
   :header-rows: 1
   :widths: 8 92

   * - Stage
     - Work
   * - S0
     - ``lane_req_o`` granted by ``lane_grant_i``, meta read of the needed
       halves
   * - S1
     - Meta of the set with forwarding of the own lane's writes of S0 and
       S1 and its decision in S2. Line flops of the set with the changes
       landing in S1 and the decisions in S2 of every lane. Generation check
       or tag match, victim from ``hlv_alloc``, NRU touch, value read of the
       target row (``lane_value_read_o``) when the line is not new
   * - S2
     - Line forwarding from the own lane's writes of cycles S0, S1 and S2,
       per-slot compare, history shift, insertion, counter read (copy 3) at
       the resolved old histories, suppression check
   * - S3
     - ``table_write_o`` of the own copy and its copy for the lookups, line
       flop change, counter update
       with forwarding from the counter write of this cycle (S4 register of
       the older update of the lane) and of the previous cycle
   * - S4
     - ``counter_write_o``, the same row into every copy

A thread lane's request carries ``read``, ``tag`` and ``domain``. It drives
``read`` low when its head follows the lane's previous update (same set, tag,
domain and sharing mode, halves among those read, issued in the cycle
before). Such a follower starts its S1 view from its predecessor's words and
its S2 values from its predecessor's S3 register. ``lane_ride_i`` is high
with the grant when the update shares the reads of a winning lookup group.
A riding or following update drives no value read in S1. A follower needs
the same lookup outcome as its predecessor (the same named way, or no named
way), and an update that names a way reads that way's row even when it is
stale, so a follower's values are always those of its own line. A lookup
group that wins its ports reads its meta and, on a hit, its value row even
when it is killed, suppressed or refused a VPQ entry, because a riding
update takes that row. A riding update
takes, in S2, the data of the value port that the group's leader read in C1,
which is its own line, or its line comes from a forwarded write.

Line data forwarding stays within a lane, because only lane *T* writes copy
*T*. Only the walk lane, which reads both copies, also takes the meta words
that the thread lanes write. A thread lane forwards its S3 write, to itself
and to the walk lane, from registers of its own (set, way and meta word,
loaded only by a write), not from those that drive ``table_write_o``,
because the set and way of the table write reach the address pins of every
macro of the copy. Flop forwarding crosses lanes: an operation in S1 takes
the flop changes that the other lanes' operations in S2 will make, and the
changes landing in its own cycle. A thread update in S2 whose domain is in the walk
mask or the pending mask is dropped there as suppressed, and the decision it
publishes to younger operations then changes nothing, so no operation
forwards a write that does not land.

Victims
~~~~~~~

A thread lane asks ``hlv_alloc`` for a victim in S1 when its update
allocates. ``hlv_alloc`` holds each chosen victim (set and way) while its
operation is in S2 and S3, whether or not the write then lands, and the
other lane never picks a held way. When both lanes ask in one set in one
cycle, the round-robin favourite picks first among its candidates and the
other picks among its own candidates without that way. The favourite passes
to the other thread after every such cycle, also when one of them is
refused. With no candidate left, the allocation is refused. Each lane's
choice without each of the four ways is computed beside its first choice,
and the other lane's request and first choice only select among them, so
the two choices are made side by side rather than one after the other.

Input stage and queue
~~~~~~~~~~~~~~~~~~~~~

Each thread has a two-entry input stage, loaded from ``push_i`` in the cycle
after the commit, and a 16-entry FIFO. The head is the FIFO head, or the
older input-stage entry when the FIFO is empty. Input-stage entries that do
not issue enter the FIFO at the end of the cycle if they fit, counting the
space freed by an issue from the FIFO in that cycle, and are dropped
otherwise.

Walk, partition clear and initialization
----------------------------------------

A walk starts only when no walk runs and the sweep has ended. ``hlv_ctx``
holds ``walk_req_o`` with the set to visit until ``walk_issue_i``
reports its issue, then moves to the next set. After set 255 has issued, the
walk ends when ``walk_busy_i`` falls. The walk lane counts the cycles that
its request waits and raises ``urgent`` at 8. A walk operation reads the
meta of both halves of its set in both copies, takes each valid way's domain
from its owner's copy (with the forwarding of that copy's lane), and clears
the valid flop of every way whose domain is in the walk's mask in S3.

A change from shared to partitioned mode written in cycle *a* clears, at
the end of cycle *a* + 3, the valid flop of every line outside its owner's
half. The last update issued under shared mode issues in cycle *a* and
changes the flops in cycle *a* + 3, so the clear covers every line written
under shared mode. ``hlv_alloc`` keeps, per thread, the number of its lines
outside its own half, so the clear needs no array port and no count of the
flops. A return to shared mode written in cycles *a* + 1 to *a* + 3 takes effect
in cycle *a* + 4, after the clear.

After reset, ``hlv_ctx`` drives ``init_meta_o`` and ``init_counter_o`` with
``init_row_o`` counting from 0. ``hlv_table`` then writes zero to that row
of every meta array of both copies (rows below the meta array's depth) and
of every counter array. ``init_busy_o`` is high for the 128 cycles of the
sweep, so no lookup reads and no lane issues while it runs. The line flops
are reset. The meta rows are cleared although the flops mark every line
invalid, so that the generation of the first line allocated in a way is
read from a known word.

Timing
------

Every macro output is used in the cycle after its read and is registered
before more than a forwarding select and a compare. The longest expected
paths are C1 (meta read, forwarding, flop select, tag compare, hit way,
counter and value addresses), C2 (counter select, four-way maximum, 64-bit
value select), S2 (line forwarding, four 64-bit compares, insertion) and the
writeback path (VPQ value select, 64-bit compare, age compare).

Selective-replay engine
=======================

``hlv_replay_top`` is a block of its own, with its own file list
(``rtl/hlv_replay.f``), package (``hlv_replay_pkg``) and configuration struct
(``hlv_replay_cfg_t``). Its behaviour at the ports is specified in the
chapter "Selective-replay engine" of the interface specification. This
chapter describes how its units produce it.

Replay units
------------

``hlv_replay_top`` gates every incoming transfer and every output with
``ready_o`` and ORs the units' event and error fields into the counters of
``hlv_replay_ctx``. Each event field is driven by exactly one unit.

.. list-table:: Units of the engine
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Job
   * - ``hlv_replay_token``
     - Per-thread token tables (live bit and load ROB id), grants within the
       credit, registered credits, the verdict lookup by ROB id against the
       live tokens, frees by counted verdicts, flushes and overwrites, and
       the column-clear mask of each cycle
   * - ``hlv_replay_rename``
     - The register table (thread, vector, own token, issued, stale), the
       dispatch vectors with bypass inside the group, the stale check of
       the issue reports, and the register updates of dispatches, issue
       reports, matches, acceptances and column clears. The registers are
       held in banks (``hlv_replay_rename_bank``).
   * - ``hlv_replay_window``
     - The entry table (valid, wrap bit, vector, destination, predicted,
       had-token, issued, pending), dispatch writes, issue reports, the
       match, flushes, acceptances and column clears of entry vectors
   * - ``hlv_replay_verdict``
     - The verdict pipeline (classification in *v*, outcome in *m*), the
       commit barrier and the refetch report
   * - ``hlv_replay_select``
     - The two-stage choice of up to four pending entries, the request
       slots and the acceptances
   * - ``hlv_replay_ctx``
     - ``ready_o``, the APB4 registers and, in ``hlv_replay_counters``, the
       per-thread event counters

Replay storage
--------------

Every table is in flops, because each takes a column clear every cycle and
many reads in parallel, which no RAM macro offers.

The register table is split into banks of 64 registers, eight at
``HlvReplayCfgDefault``. Every bank receives the dispatch, issue report,
acceptance, column-clear and match inputs of the whole table and acts only
on the ids whose upper bits equal its bank index. A dispatch read or a stale
check is the OR of the partial results of all banks, of which at most one is
non-zero. The bank index is a port rather than a parameter, so all banks are
one module after elaboration.

.. list-table:: Flops of the engine at HlvReplayCfgDefault
   :header-rows: 1
   :widths: 30 40 30

   * - Table
     - Organization
     - Flops
   * - Window entries
     - 2 x 256 x (valid, wrap, 16-bit vector, destination valid and id,
       predicted, had-token, issued, pending)
     - about 16,400
   * - Registers
     - 512 x (thread, 16-bit vector, own token valid and id, issued, stale)
     - about 12,300
   * - Tokens
     - 2 x 16 x (live, 9-bit ROB id)
     - 320
   * - Counters
     - 2 x 11 x 48 bits, and the holding register
     - about 1,070

The plan gave each token the load's destination too. The engine does not
keep it, because the own token of a register is cleared by comparing it with
the column-clear mask in the register table, which needs no pointer from the
token.

Replay pipeline
---------------

A dispatch is read in its own cycle: the input vector of each slot is the
OR of up to three register vectors, with the vectors and own tokens of older
slots of the same thread bypassed, masked by the cycle's column clear. The
register's thread, own token, issued and stale bits are written at the end
of that cycle. Its vector is held in one of four registers and written into
the table a cycle later, and every reader of the table (the next group's
reads, the match and the column clear) merges those four registers in, so
the table write stays off the read path. Rule C9 of the specification keeps
an issue report out of the dispatch cycle, so no report meets the write of
its own dispatch.

Each 8-bit entry index, and the 6-bit register index within a bank, is
decoded from two predecoded halves, with one AND per entry or register
instead of a full compare. The upper three bits of a register id are
compared with the bank index once per bank. Each register's own token is
folded into its read value from flops, so a dispatch read is a single AND-OR
behind the decoded source id.

A verdict takes two cycles. In *v* the token unit compares its ROB id with
the 16 live tokens of its thread, and the window reads the entry's valid,
wrap, predicted, had-token and pending bits. The result is registered with
the verdict. In *m* the verdict is checked against the flush of *m*, the live
bit of its token and the entry's pending bit, and a counted verdict frees its
token and, if it is a mispredict, drives the match mask of its thread. The
match is one AND-OR per entry and per register over the vector and the mask,
gated by the issued bit or an issue report of the same cycle, so it is about
one 32-bit add deep.

The barrier is a register per thread. Its keep term is an OR of the
thread's pending flops and the verdict stage, so the wide OR of the pending
bits never meets the match in one cycle. It holds the id after the
mispredicted load, so that it stays comparable with every id in flight
after the load commits. A mispredict raises it only when the token unit
finds a live token of its load in *v*, so a verdict of a load outside the
window, or of one that has already committed, never moves it past a
pending entry. The refetch report takes the verdicts of loads held in the
window before the others, so a verdict outside the window never hides the
report of a load in flight.

The select works in two stages. In *c* - 1 it ORs the pending bits of every
aligned group, splits the barrier's group at the barrier index, removes the
entries shown in *c* - 1 and picks the first range in age order with a
rotating priority encoder that finds the first two ranges. The two ranges
are registered. In *c* it takes the first four pending entries of the two
ranges and splits the slots between the threads. Every request is a function of flops, so no input reaches
``request_o`` in the same cycle.

Replay timing
-------------

The clock is 2.5 ns on ASAP7. The longest paths expected are the dispatch
read (12 reads of 512 vectors and the in-group bypass, then the write), the
issue report's stale check into the register and entry updates, the match
with the issue reports of its cycle, and stage 1 of the select. The
``make synth SYNTH_TOP=hlv_replay_top`` run gives their slack (see the
README).

The synthesis reads the RTL with slang's instance caching switched on
(``--disable-instance-caching=false`` in ``syn/config.mk``). Without it every
bank instance becomes a module of its own, and ABC maps the same logic eight
times.
