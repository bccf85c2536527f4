Houilles-LVP microarchitecture
==============================

This guide is for designers who change the RTL. The behaviour at the ports
is specified in the interface specification (``interface.rst``); this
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
     - Hash, VPQ admission request, the read-port arbiter of every half-bank
       copy (lookups, training lanes, walk lane), the line snapshot, tag and
       context match, value forwarding, registered response, lookup events
   * - ``hlv_conf``
     - Counter reads of the lookup ports (copies 0 to 2), forwarding of the
       counter write in the read cycle, profile clamp, four-way maximum with
       young-first ties, threshold and value select
   * - ``hlv_vpq``
     - 64 entries split 32 per thread, three allocations, three result
       writes, three writeback views and updates, two commits, two flushes
   * - ``hlv_validate``
     - Writeback checks, 64-bit compares, oldest mispredict per thread
   * - ``hlv_train``
     - Input stages and 16-entry queues, the three lanes of the
       read-modify-write pipeline (thread 0, thread 1, walk), forwarding,
       counter reads (copy 3) and writes, all table writes
   * - ``hlv_alloc``
     - Victim choice, NRU bits, occupancy counts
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
   * - NRU, VPQ, queues, registers
     - flops
     -
     -

Every array has one read port and one write port. The meta and value arrays
have one read copy per thread, written together through one write port, so
that lookups and training of one thread never take a port from the other
thread in shared mode. Counter arrays have four read copies: lookup port *p*
reads copy *p* of its thread's arrays and training reads copy 3. Counter
``history[2:0]`` sits at bits ``5 x history[2:0] + 4`` to
``5 x history[2:0]`` of its row.

A read presents its row in cycle *c* and gets the data in cycle *c* + 1
only. A read of a row that is written in the same cycle is undefined, and
the behavioral model returns X. Every writer writes whole words (whole
counter rows), so a reader that meets a write to its row takes the whole
written word instead.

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
     - Snapshot: the meta read, replaced per way by the table write of
       cycle C0 (registered) and then by the table write of cycle C1.
       Match, hit way, ``conf_req_o``, value read of the hit row on the
       port granted in C0
   * - C2
     - Values of the hit row, replaced by the C1 table write of that row if
       there was one, ``conf_values_o``, prediction from ``hlv_conf``,
       ``vpq_result_o`` and the response register
   * - C3
     - Response and lookup event

A flush kills a lookup in C0 (no admission, no read request), C1 or C2 (no
result write, no response) by the squash compare of ``hlv_pkg``.

Arbiter
~~~~~~~

The arbiter in ``hlv_lookup`` grants, each cycle, the meta read ports of
cycle C0/S0 together with the value read ports of the next cycle. Resources
are the read port of every (copy, half-bank) and the write slot of every
half-bank three cycles later. Requesters are taken in this order, each
granted only if every resource it needs is free, after which those
resources are taken:

#. the walk lane, if urgent;
#. lookup groups, in port order, against the urgent walk only;
#. thread lanes that share the reads of a lookup group that won in step 2
   (same copy, bank, row, tag and domain, with the lane's halves among the
   group's), together with urgent thread lanes, the round-robin favourite
   first on write slots. A sharing lane takes only write slots;
#. lookup groups again, against the read ports taken in step 3 by an urgent
   lane of their thread that does not share;
#. thread lanes that are neither urgent nor sharing, the favourite first,
   if no lookup request of their copy needs one of their read ports;
#. the walk lane, if not urgent, on the same condition.

Every request that is valid while the block is enabled and not initializing
takes part, whatever its flush, suppression and VPQ outcome, so that no
compare of the VPQ, the flush or the suppression mask lies on the path to
the macro addresses. All requests of one thread in one cycle need the same
halves, so two of them overlap exactly when they need the same ports, and
the winner of a port is the lowest port that needs it. Step 4 only changes
the groups of a thread whose urgent lane took ports, because each thread
reads its own copy. Putting sharing and urgent lanes in
one class keeps the bound of the specification: an urgent update loses to
the other thread's sharing update at most once.

Lookups of one thread never take the other thread's copy, so step 3 orders
only lookups of one thread against each other. Lookups need no write slot.
Lanes and the walk need the write slots of their halves. The round-robin
favourite changes to the other thread when both thread lanes request and
the favourite is granted while the other is not.

Training pipeline
-----------------

``hlv_train`` has three lanes with the same stages. Lane *T* carries updates
of thread *T* and reads copy *T*. The walk lane carries walk operations and
reads copy ``set[0]``.

.. list-table:: Training stages (issue in cycle S0)
   :header-rows: 1
   :widths: 8 92

   * - Stage
     - Work
   * - S0
     - ``lane_req_o`` granted by ``lane_grant_i``, meta read of the needed
       halves
   * - S1
     - Meta of the set with identity forwarding (valid, owner, domain, tag,
       generation) from the table writes of S0 and S1 and from the operation
       of any lane in S2 of the same set. Generation check or tag match,
       victim from ``hlv_alloc``, NRU touch, value read of the target row
       (``lane_value_read_o``) when the line is not new
   * - S2
     - Full line forwarding from the table writes of cycles S0, S1 and S2
       (the last from the S3 register of the older operation), per-slot
       compare, history shift, insertion, counter read (copy 3) at the
       resolved old histories, suppression check
   * - S3
     - ``table_write_o``, occupancy changes, counter update with forwarding
       from the counter write of this cycle (S4 register of the older
       update of the lane) and of the previous cycle
   * - S4
     - ``counter_write_o``, the same row into every copy

A thread lane's request carries ``read``, ``tag`` and ``domain``. It drives
``read`` low when its head follows the lane's previous update (same set, tag,
domain and sharing mode, halves among those read, issued in the cycle
before). Such a follower starts its S1 view from its predecessor's words and
its S2 values from its predecessor's S3 register. ``lane_ride_i`` is high
with the grant when the update shares the reads of a winning lookup group.
A riding or following update drives no value read in S1. A riding update
takes, in S2, the data of the value port that the group's leader read in C1,
which is its own line, or its line comes from a forwarded write.

Each lane has its own counter arrays (thread lanes) or none (walk), so
counter forwarding stays within a lane. Line forwarding crosses lanes,
because two threads can write one set in shared mode and the walk writes
every set.

Each thread has a two-entry input stage, loaded from ``push_i`` in the cycle
after the commit, and a 16-entry FIFO. The head is the FIFO head, or the
older input-stage entry when the FIFO is empty. Input-stage entries that do
not issue enter the FIFO at the end of the cycle if they fit, counting the
space freed by an issue from the FIFO in that cycle, and are dropped
otherwise.

Walk and initialization
-----------------------

``hlv_ctx`` holds ``walk_req_o`` with the set to visit until ``walk_issue_i``
reports its issue, then moves to the next set. After set 255 has issued, the
walk ends when ``walk_busy_i`` falls. The walk lane counts the cycles that
its request waits and raises ``urgent`` at 8.

After reset, ``hlv_ctx`` drives ``init_meta_o`` and ``init_counter_o`` with
``init_row_o`` counting from 0. ``hlv_table`` then writes zero to that row
of every meta array (rows below the meta array's depth) and of every counter
array, in every copy. ``init_busy_o`` is high for the 128 cycles of the
sweep, so no lookup reads and no lane issues while it runs.

Timing
------

Every macro output is used in the cycle after its read and is registered
before more than a forwarding select and a compare. The longest expected
paths are C1 (meta read, forwarding, tag compare, hit way, counter and value
addresses), C2 (counter select, four-way maximum, 64-bit value select), S2
(line forwarding, four 64-bit compares, insertion) and the writeback path
(VPQ value select, 64-bit compare, age compare).
