Verification
============

Houilles-LVP is checked at three levels. The top-level testbench drives
``hlv_top`` through bus-functional models of rename, the load pipes, the ROB
and an APB4 master, and compares every response, VPQ index, mispredict report
and event counter with one transaction-level reference model. The model and
the tests are written from the interface specification only. Two units, the
VPQ with validation and the training pipeline, also have testbenches of their
own. A trace-driven bench replays the load streams of RISC-V programs and
measures the performance targets. Every module carries concurrent
assertions, and every simulation of ``make test`` runs with them on. Every
simulation also starts from a random initial state, in which the flops and RAM
models without a reset hold random bits drawn from a seed
(``+verilator+seed+N +verilator+rand+reset+2``). A listed test uses its own
seed as N, and the unit testbenches and trace runs use N = 1. The command
with its seed is the first line of the log of every top-level, engine and
trace run, and the unit testbench scripts print it before their run.

Reference model
---------------

The model (``dv/tb/hlv_model.svh``) is exact to the cycle at every port. It
holds the line valid and owner flops, both threads' copies of the line words
and both threads' counter tables twice: once as lookups see them, with the
writes that have landed, and once as training operations see them, in issue
order. Each cycle it does the following, in the order of the specification:

#. It applies the writes that lookups of the cycle see (those landing in the
   next cycle or earlier) and compares the responses, mispredict reports and
   register reads due.
#. It takes writebacks and commits, admits the lookups in port order and
   arbitrates the read ports of both copies among lookup groups, the oldest
   update of each thread and the walk operation, with urgency, shared reads
   and followers.
#. It moves the input stages and training queues, with suppressed and
   queue-full drops, and the walk and the sharing mode, with the pending
   return to shared mode and the partition clear.
#. It applies the operations issued in the previous cycle in issue order,
   once the masks of their suppression cycle are known, with the victim rules
   (favourite, held victims, refusals), the NRU touches, the rules for
   operations of one cycle, and the line and counter writes three and four
   cycles after issue.

Every response is compared on its reason, value and VPQ entry, and every
register read on all its bits. The read data must be 0 in every other
cycle and in a write or failed access, and ``pslverr_o`` must be low outside
the last cycle of an access. An event counter read is compared with the
events up to two cycles before it, and an occupancy read with the lines at
the end of the previous cycle.

Two outcomes are free in the specification. A lookup may get any free VPQ
index of its thread, so the model records the index that the block gives and
checks that it was free and in the thread's range. When two writebacks of one
load in one cycle carry different values, the model continues with one world
per value that may have been stored and drops a world at its first mismatch.
An error is reported only when no world matches.

The mispredicts of a thread are ranked by ROB age, which orders ids only while
they lie within 256 of each other. A writeback that fails its check can carry
any id, so the model reports the lowest port that no other mispredict of the
cycle is older than. For two ids that tie this is the lower port, as the
specification states. If every mispredict of the cycle has an older one, the
model accepts a report of any of them, but always requires a report.

The specification does not name the cycle in which a stale or refused update
is counted. The model counts both in the cycle after issue, where the
generation check and the victim choice are made.

Each test ends with a ``SUMMARY exact checks`` line that gives the number of
responses, table outcomes, bank conflicts and register reads compared, and the
number of training events of each kind that the model predicted. No response
is checked loosely. Use ``+model_trace_from=N`` (and ``+model_trace_to=M``) to
print the model's issue decisions, operations and compared responses for a
window of cycles, and ``+watch_counters`` to read the training counters in the
background of any test.

Tests
-----

``make test`` runs ``dv/run_all.sh``, which starts five suites at the same
time and ends with one line of totals: the two unit testbenches, the
top-level tests below, the trace runs of ``make targets``, whose every
figure counts as one check against its target, and the engine's tests. Each suite builds its
testbench once. The unit and top-level testbenches are built with coverage
instrumentation (see `Coverage`_) and at ``-O0``, because compiling them takes
far longer than running them. The trace bench is built without coverage. The
top-level tests run four at a time (``TEST_JOBS``). A suite's log is printed
when the suite ends. Seeds are fixed in the lists, which hold 61 tests in 78
runs. A failing test that is listed in ``dv/tests/known_issues.list`` is
reported but not counted, and so is a missed figure of the trace runs that
is listed in ``dv/trace/known_issues.list``.

.. list-table:: Top-level tests (``dv/tests/tests.list``, ``dv/tests/tests_extra.list``)
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Checks
   * - ``smoke``
     - Initialization sweep, enable, train and predict, register reset values
   * - ``random_partitioned``, ``random_shared``
     - Full-rate traffic on every port and flushes, with a reset in
       mid-traffic during which consumed writebacks arrive (R1), and the
       stale writebacks and commits after it
   * - ``f3_same_thread_three_lookups``
     - Three lookups of one thread per cycle while it trains every cycle
   * - ``f4_same_pc_both_threads_shared``
     - Both threads, one PC, one cycle, shared mode (isolation)
   * - ``f9_reset_in_flight``
     - Reset with predicted loads in flight, stale writebacks and commits
   * - ``f11_hot_line``
     - A load committing every cycle trains every update and stays
       predicted; a reallocation landing in C0 and C1 of a lookup
   * - ``flush_writeback_same_cycle``, ``protocol_errors``
     - Flush against a writeback of the same load; failed checks
   * - ``flush_one_past_full_window``
     - Thread 0 has 256 instructions in flight (ROB ids 0x000 to 0x0FF) and
       32 loads holding every entry of its VPQ range. A flush from 0x0FF
       frees only the youngest entry, which its refetch gets back. A flush
       from 0x100 squashes nothing, so 0x000 and every other load commit
       with no protocol error and train
   * - ``mispredict_wrap_tie``, ``mispredict_wrap_tie_orders``,
       ``mispredict_wrap_tie_between``, ``mispredict_age_cycle``
     - Thread 0 looks up predicted loads and then writes back three consumed
       wrong values in one cycle, one of them with a ROB id that names
       another load's entry, so it fails its check. The report of the next
       cycle must follow the ranking of the interface specification when the
       age compare does not order the ids. 0x105 (entry of 0x005) beside
       0x005 and 0x003 must give 0x105 in every port order, and 0x105, 0x007
       and 0x005 on ports 0 to 2 must give 0x005. Loads 0x000 and 0x0c8 with
       0x190 (entry of 0x090), whose ages compare in a circle, must give the
       lowest port in every order. The last three tests also check that
       each failing writeback counts one ``DROP_PROTOCOL``
   * - ``regs_reset_access``
     - Reset values, access types, byte strobes and every PSLVERR case,
       through the offsets of ``sw/hlv_regs.h``
   * - ``mode_enable_toggle``, ``mode_last_value_toggle``,
       ``mode_profile_switch``
     - Mode changes under traffic (M1 for the profile switch)
   * - ``mode_sharing_round_trip``
     - Partitioned and shared in both directions under traffic, and the
       deferred return to shared mode written two cycles after the change
       to partitioned mode (R5)
   * - ``mode_partition_during_walk``
     - A change to partitioned mode during an invalidation walk: the
       partition clear lands at once and the walk goes on
   * - ``walk_invalidate_under_traffic``, ``walk_second_command``,
       ``walk_domain_reuse``, ``walk_urgent_over_lookups``
     - Invalidation while the domain is in use, a pending command, reuse of
       a domain during its walk, a walk that ends within its bound while
       lookups need its ports in every cycle
   * - ``counters_vs_model``
     - All 19 counters of both threads, ``CLEAR``, 48-bit reads
   * - ``reset_alone_mid_traffic``
     - Two resets in mid-traffic, each followed by a lookup, a stale
       consumed writeback, a stale commit and an APB access in the first
       ready cycle (F9)
   * - ``reset_issue_plus1``, ``reset_issue_plus2``,
       ``reset_issue_plus3``, ``reset_issue_plus4``
     - A load of thread 0, domain 3 misses, is written back unconsumed and
       commits in cycle *c* with nothing else queued, so its update issues
       in *c* + 1 (checked against the model). ``rst_ni`` is then low for
       one cycle, one to four cycles after the issue, with assertions on.
       Registers read their reset values during the sweep, every counter
       reads zero after it, and a lookup of the same PC gets ``tag miss``
   * - ``train_reallocated_by_other_thread``
     - A held update of thread 0 whose line thread 1 has reallocated in
       shared mode is dropped as stale and writes nothing
   * - ``train_partial_tag_alias``
     - Two PCs of one thread with equal set and tag share one line
   * - ``train_counter_floor_penalty16``
     - A counter at 31 falls to zero under penalty 16 and stays there, and
       exactly the expected loads predict after their value changes
   * - ``train_drain_full_vpq_partitioned``,
       ``train_drain_full_vpq_shared``
     - A thread's 32 entries, committed at two per cycle, all train with no
       queue-full drop (F7)
   * - ``train_caps_and_refusals``
     - Per-set caps in shared mode, replacement of a thread's own line at
       its cap, and refusals at a cap of 0 (R3)
   * - ``train_miss_stream_one_set``
     - A stream of misses into one set in both sharing modes, with every
       line's presence checked against the replacement rule (F5)
   * - ``vpq_shared_pool_limit``
     - Each thread keeps its 32 entries in shared mode (R2)
   * - ``throughput_full_rate``
     - Three lookups, three writebacks and two commits per cycle
   * - ``v1_update_before_inval``, ``walk_after_allocation``
     - An update or allocation issued 0 to 4 cycles before an ``INVAL`` of
       its domain, in both sharing modes, and an allocation over a line of
       the walked domain issued one or two cycles before the walk operation
       of its set (V1)
   * - ``v2_alloc_same_set_same_cycle``, ``v2_alloc_same_set_consecutive``
     - Both threads allocate in one set in one cycle and in consecutive
       cycles, and get different ways (V2)
   * - ``v3_partition_with_allocations_in_flight``
     - The partition clear with allocations of both threads in flight (V3)
   * - ``evict_during_lookup``
     - Lookups in every cycle of a line that the other thread evicts, with
       the eviction landing in C0, C1 and C2 of a lookup, on each port
   * - ``urgent_walk_meets_urgent_update``
     - An urgent walk operation and an urgent update of one copy and bank in
       one cycle (W4)
   * - ``train_queue_full_during_suppression``
     - Queue-full drops while the oldest updates are dropped as suppressed
   * - ``w1_shared_read_of_stopped_group``
     - An update shares the reads of a group that is killed or refused a VPQ
       entry (W1)
   * - ``lookup_ports_before_checks``
     - A lower lookup port that is killed by a flush, suppressed by a walk
       or refused a VPQ entry still takes its read port from a higher port
       of its thread, in both sharing modes (W1)
   * - ``w2_follower_other_outcome``, ``w2_stale_then_follower``
     - The follower rule with a different lookup outcome and after a stale
       update that names a way (W2)
   * - ``w3_inval_during_sweep``
     - ``INVAL`` written during and just after the sweep (W3)
   * - ``random_shared_contention``
     - Both threads in 8 sets with changing caps, invalidations and a round
       trip through partitioned mode. Each run must see evictions by both
       threads, refusals and lines cleared by a walk
   * - ``nru_touch_then_allocations``, ``nru_touch_beside_allocation``,
       ``nru_last_bit_then_allocation``
     - Victim choices one and two cycles after an NRU touch, in the cycle of
       a touch of the same way, and one cycle after a touch that clears the
       other bits, with the victim ways worked out by hand
   * - ``nru_pair_after_touches_shared``,
       ``nru_pair_after_touches_partitioned``
     - Both threads allocate in one set one cycle after both touched it,
       with either thread as the favourite, in shared mode and within the
       halves of partitioned mode, where the favourite passes as well
   * - ``visible_update_partitioned``, ``visible_update_shared``
     - A line of each thread is looked up in every cycle around its
       allocation, the update that brings its counter to the threshold and
       the update that replaces its value, so that each write lands in C0, C1
       and C2 of a lookup. A lookup must see the new line from the cycle
       before its write and the new counters from the write cycle (see
       "Visibility of training" in ``doc/interface.rst``). In shared mode
       thread 1's line is in way 2.
   * - ``visible_three_lookups_partitioned``,
       ``visible_three_lookups_shared``
     - The same updates with three lookups of the line in every cycle. In
       shared mode thread 0's line is in way 2.
   * - ``visible_other_line_partitioned``, ``visible_other_line_shared``
     - Writes to the same way of the neighbouring set of the bank, to the
       other way of the line's half and to the other half of the set
       (the thread's own line in shared mode, the other thread's in
       partitioned mode) land in C0, C1 and C2 of lookups of a predicted
       line, which must not change. The new lines must be seen from the
       cycle before their write.

The VPQ testbench (``dv/unit/vpq``) checks admission, flushes with wrapping ROB
ids, writeback and commit checks and mispredict ranking against its own model,
in directed cases and 20,000 random cycles. The training testbench
(``dv/unit/train``) runs ``hlv_train`` with ``hlv_alloc`` against array models
that return garbage on a read of a row written in the same cycle. It compares
both thread copies of the table and every counter with a model of the update
rule after every write, and the line flops at the lookup read ports and the
occupancy counts in every cycle. Its tests cover F1, F2, F5, F7 and F8, stale
updates, aliasing, the counter floor, the profile switch, last-value mode,
caps, walks, suppression and urgency. They also cover an ``INVAL`` written 0 to
3 cycles after an update issues, walk operations issued from 2 cycles before
to 4 cycles after an allocation in their set or beside a following update,
both threads choosing victims in one set in one cycle or in consecutive cycles
(held victims, the favourite, and a refusal when the only candidate is held),
and the partition clear with updates in flight, updates that share a
lookup's reads and followers (``followers``, ``ride``).

The trace bench (``dv/trace``) drives both threads of ``hlv_top`` from the
load traces, each thread on its own program, and compares the responses,
mispredict reports and event counters with its own tallies. In the drop and
isolation runs each thread gets two lookup ports and one in alternate cycles,
keeps up to 32 loads in flight and writes each load back three cycles after
its response. The saturated runs give each thread one commit port. The paced
runs commit each thread's loads in program order at two instructions per
thread and cycle, using the instruction counts of the trace, and a load that
waited commits with at most one more instruction in its cycle. Both threads
share the two commit ports in the paced runs. The thread served first
alternates every cycle and takes as many ports as its due loads need, and the
other thread takes the rest. When both ports carry one thread, port 0 carries
the older load. A load that gets no port waits, and the loads behind it wait
too.

Each drop and isolation run logs the cycles in which one thread committed two
loads. A paced run also logs, for each thread, its committed loads that
directly follow a load with a VPQ entry in the program. It leaves its figures
unmeasured when a thread with such loads never committed two in one cycle, and
a second commit of one thread in a cycle whose load does not directly follow
the first fails a check. Beside a thread that commits nearly every cycle, a
thread gets both ports mostly in its own cycles. On ``table_lookup`` beside
the stream, thread 0 commits two loads together in 70 cycles, against 2,352
alone (``make targets``).

Coverage
--------

``make coverage`` runs ``make test`` and then ``dv/coverage/run.sh``. Every
testbench that ``make test`` builds is compiled with Verilator's
``--coverage-line``, and the top-level and training testbenches also with
``--coverage-user`` and the cover modules of ``dv/cover``. Each test writes its
own data file under ``build/test/coverage``, and the script fails when a test
that must pass left none.

The script merges the data files with ``verilator_coverage``. It then merges
every line and branch point over its instances, so that a source point counts
once and is covered when any instance covers it in any test.
``verilator_coverage --write-info`` converts the result to lcov format, and
``lcov --summary`` gives the figures for the files under ``rtl/``. A line is
covered when any point on it was hit. The branches are Verilator's branch
points, which are the two arms of every ``if`` (the ``else`` arm is counted
also where no ``else`` is written) and of every ``?:``. Verilator files
``case`` items as line points, so they count as lines. Expression and toggle
coverage are not collected.

.. list-table:: RTL coverage
   :header-rows: 1
   :widths: 20 15 40 25

   * - Figure
     - Target
     - Measured
     - Make target
   * - Lines
     - 90%
     - 99.6% (1,572 of 1,578)
     - ``make coverage``
   * - Branches
     - 90%
     - 98.2% (334 of 340)
     - ``make coverage``

Every exclusion is an entry of ``dv/coverage/lcovrc`` with its reason, and
lcov applies them. There is one: the ``ifndef SYNTHESIS`` blocks, which hold
the assertions, the shadow state that they check and the random start of the
RAM model, none of which is in the netlist. It removes 201 lines and 58
branches. The macro side of ``hlv_ram_1r1w`` (``ifdef HLV_MACROS``) is not
compiled in simulation and is not measured. The script also fails when a
figure is below its target or missing from the lcov summary.

Six lines and six branches stay uncovered. They are the early returns of
``hlv_train_halves``, ``hlv_meta_forward`` and ``hlv_values_forward`` in
``hlv_train_pkg`` and of ``pick_way`` in ``hlv_alloc``. Verilator 5.052
places the counter of an ``if`` arm that ends in ``return`` after the return,
so it never counts. The tests do take these arms: training in both sharing
modes runs every return of ``hlv_train_halves``, own-lane forwarding
(``c_line_forwarded_own_lane``) needs the forwarding returns, and the first
allocation into an empty set takes the first return of ``pick_way``.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are ``cover property`` statements and
covergroups in the modules of ``dv/cover``, which ``dv/cover/hlv_cover_bind.sv``
binds into the RTL. A cover property counts once over all its instances, and
a covergroup bin once over all its samples. There are 123 points, 36 cover
properties and 87 covergroup bins. The bins are those of the crosses below
and the 21 bins of the coverpoints that they cross. ``make coverage`` lists
every point with its hits in ``build/coverage/cover_points.txt`` and fails
when any point was never hit.

``hlv_cover_top`` reads only the ports of ``hlv_top`` and the nets between its
units, and ``hlv_cover_alloc`` reads the ports of ``hlv_alloc`` and its NRU
bits. The other modules read signals inside one unit (``hlv_lookup_arb``,
``hlv_lookup``, ``hlv_train_lane``, ``hlv_train_queue`` and ``hlv_ctx``), so
they must follow that unit when it changes. Points that read inside a unit are
marked with an asterisk below. ``hlv_cover_alloc`` keeps its own record of the
victims chosen in the last two cycles, taken from the victim ports, so that it
does not depend on how ``hlv_alloc`` holds them.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 34 42 24

   * - Point
     - Case
     - Source
   * - ``cg_response`` cross of port, thread and reason (48 bins)
     - Every response reason on every port for both threads
     - Response reasons
   * - ``cg_writeback`` (6 bins)
     - Every row of the writeback outcome table
     - Writeback
   * - ``cg_train`` cross of thread and outcome (12 bins)
     - Update of a held line, stale drop, allocation, refusal, suppressed
       drop and queue-full drop, for both threads
     - Training
   * - ``c_lookup_loses_to_lookup``\*,
       ``c_lookup_loses_to_urgent_update``\*,
       ``c_lookup_loses_to_urgent_walk``\*
     - A lookup loses its read port to a lower lookup of its thread, to an
       urgent update and to an urgent walk operation
     - Read ports
   * - ``c_update_rides_lookup``, ``c_update_rides_lookup_lane``\*
     - An update shares the reads of a winning lookup (T2)
     - Issue
   * - ``c_update_follows_predecessor``\*
     - An update takes the line from the previous update of its thread (T1)
     - Issue
   * - ``c_counter_floor_four_bit``\*, ``c_counter_ceiling_four_bit``\*,
       ``c_counter_floor_five_bit``\*, ``c_counter_ceiling_five_bit``\*
     - A decrement stops at zero and an increment at the maximum, in both
       profiles. The five-bit floor is the counter floor under penalty 16.
     - Update rule
   * - ``c_alias_hits_line``
     - A PC whose set, tag and domain equal those of another PC of the same
       thread matches a line
     - Corner case
   * - ``c_flush_with_squashed_writeback``
     - A flush in the same cycle as the writeback of a load it squashes
     - Corner case
   * - ``c_stale_line_of_other_thread``\*
     - A stale update whose named way the line flops now give to the other
       thread
     - Corner case
   * - ``c_domain_reuse_during_walk``
     - A lookup of a domain whose invalidation walk still runs
     - Corner case
   * - ``c_line_forwarded_own_lane``\*
     - An update takes its line from an older update of its own lane in
       flight (F1)
     - Design review
   * - ``c_counter_row_forwarded``\*
     - A counter row is forwarded from a write one or two cycles older (F2)
     - Design review
   * - ``c_three_lookups_one_thread_training``
     - Three lookups of one thread read counters beside its training (F3)
     - Design review
   * - ``c_same_pc_both_threads_shared``
     - Both threads look up one PC in one cycle in shared mode (F4)
     - Design review
   * - ``c_nru_reset_partitioned``\*
     - A touch sets the last NRU bit of a thread's two ways (F5)
     - Design review
   * - ``c_vpq_refused_beside_other_thread_partitioned``,
       ``c_vpq_refused_beside_other_thread_shared``
     - A thread is refused a VPQ entry while the other thread is admitted,
       in both sharing modes (F6, R2)
     - Design review
   * - ``c_burst_into_filling_queue``\*
     - Two updates arrive while the queue holds 12 or more (F7)
     - Design review
   * - ``c_flags_forwarded_other_lane``\*
     - An update reads the line flops of a set in which an allocation of the
       other thread, decided one cycle earlier, takes a way it reads (F8)
     - Design review
   * - ``c_stale_writeback_after_reset``
     - A consumed writeback finds no entry after a reset in mid-traffic (F9)
     - Design review
   * - ``c_urgent_update_beside_other_thread_shared``
     - An urgent update issues beside a lookup of the other thread on the
       same bank in shared mode (F10)
     - Design review
   * - ``c_snapshot_written_c0``\*, ``c_snapshot_written_c1``\*
     - A lookup matches a line that a write in C0 or C1 replaced (F11)
     - Design review
   * - ``c_counter_clamped_four_bit``\*
     - Training reads a counter above 15 in the 4-bit profile (M1)
     - Design review
   * - ``c_writeback_in_reset``
     - A consumed writeback is presented while ``ready_o`` is low (R1)
     - Design review
   * - ``c_allocation_at_cap``
     - A thread at its cap in a set allocates one of its own lines (R3)
     - Design review
   * - ``c_same_bank_both_threads_shared``
     - Both threads look up one bank in one cycle in shared mode (R4)
     - Design review
   * - ``c_sharing_deferred_by_partition_clear``\*
     - A return to shared mode is held pending until the partition clear
       (R5)
     - Design review
   * - ``c_victim_held_from_other_lane``
     - A thread asks for a victim in a set where the other thread holds a
       victim that it could otherwise take (V2)
     - Line copies
   * - ``c_two_victims_one_set``
     - Both threads take a victim in one set in one cycle (V2)
     - Line copies
   * - ``c_partition_clear_with_allocation``
     - The partition clear lands while a chosen victim has not been written
       (V3)
     - Line copies
   * - ``c_update_suppressed_at_write``\*
     - An update is dropped at its write stage because its domain is in the
       active or pending mask (V1)
     - Line copies

Each copy of the line arrays is written only by its own thread's lane, so
two cases of the earlier design no longer exist and have no point. Lanes no
longer share a write slot of the arrays, and no line word is forwarded from
one thread's lane to the other's. The point of F8 therefore covers the flop
change that the other thread's allocation forwards, which is how that case
now reaches an update.

M2 (the size of the block for one layout run) and V4 (the netlist leaving
reset from X) are checked by ``make synth``, ``make pnr`` and ``make gls``
and have no cover point. W1 to W4 are reached by their directed tests (see
the Design review) and have no point of their own. Every point above is hit
by the tests of ``make test``.

Assertions
----------

Each module ends with its assertions. Those that carry the properties of the
requirements are:

.. list-table:: Required properties
   :header-rows: 1
   :widths: 40 60

   * - Property
     - Assertions
   * - Every VPQ entry retires exactly once
     - ``a_alloc_only_free``, ``a_free_only_held``, ``a_free_once`` in ``hlv_vpq``
   * - A flush never touches the other thread's entries
     - ``a_flush_own_thread_only`` in ``hlv_vpq``
   * - Every prediction comes from a line of the requester's thread and
       domain
     - ``a_predict_own_context`` in ``hlv_lookup``, ``a_isolation_owner``
       and ``a_isolation_other_thread`` in ``hlv_train_lane``
   * - A queued update is written or dropped within the bound
     - ``a_update_bound`` in ``hlv_train_queue`` (issue within the bound),
       ``a_issued_update_finished`` in ``hlv_train`` (written three cycles
       after issue unless dropped)
   * - A thread holds at most one line of one domain and tag in a set
     - ``a_one_line_per_key`` in ``hlv_top``, against a shadow of every
       line's domain and tag in each copy kept from the table writes
   * - Occupancy counts equal the valid lines of each owner
     - ``a_occupancy_exact`` in ``hlv_top``, against a shadow of every
       line's valid bit and owner kept from the table writes

Formal proofs
-------------

``make formal`` runs ``formal/run.sh``. It runs every SymbiYosys task below
and prints one line per task with its result and time. A task that fails,
times out or ends undecided is counted as failed. Each harness under
``formal/`` starts from reset and restates its properties as clocked
assertions of one expression. Each harness also has a cover task that
reaches the cases its property is about, so that no proof passes on
constraints that rule them out.

The proofs run at ``HlvCfgFormal`` and are split at unit boundaries, because
the whole block, with its counter arrays in particular, is far too large for
a proof. Where a proof assumes what a neighbouring unit does, the last column
of the table names the proof that shows it. The assumptions that no proof
shows are listed at the end of this section.

.. list-table:: Proofs
   :header-rows: 1
   :widths: 17 13 40 30

   * - Task
     - Kind
     - Property
     - Assumptions
   * - ``vpq_pdr``
     - PDR
     - ``hlv_vpq`` with ``hlv_validate``: every entry is held exactly while
       a shadow built from the specification holds it, and is freed once,
       by the commit or flush that the specification names. Grants go to
       requests only.
     - None
   * - ``flush_thread0``, ``flush_thread1``
     - PDR
     - Two copies of ``hlv_vpq`` with ``hlv_validate`` that differ only in
       a flush of the other thread keep equal entries and outputs for the
       observed thread.
     - None
   * - ``isolation_induction``
     - k-induction, depth 4
     - ``hlv_lookup`` with ``hlv_conf`` and ``hlv_alloc``: a granted lookup
       matches exactly the ways that hold a valid line of its thread with
       its domain and tag once the writes of C1 land. A prediction, in the
       VPQ result and in the response, comes from such a line and carries a
       value of that line's row, read on the right port or forwarded from
       the write of C1.
     - At most one line per thread, domain and tag in a set
       (``lines_induction``). Lane writes (one line record per copy with
       free half-bank and way enables), flop changes, lane requests and
       counters are free, within the limits of ``hlv_train``: value reads
       only after a granted read of that half (``lines_induction``). VPQ
       grants go to requests only (``vpq_pdr``).
   * - ``lines_induction``
     - k-induction, depth 8
     - ``hlv_train`` with ``hlv_alloc``: a thread never holds two valid
       lines with the same domain and tag in one set, counting the line
       flops and its own copy. Three invariants support it: once
       partitioned mode has settled every line lies in its owner's half,
       the words that an update holds in S2 equal its copy, and an update
       of a line writes the domain and tag it was issued with. The task
       also shows the limits that ``isolation_induction`` places on the
       training side.
     - Grants as ``arbiter_pdr`` shows, mode changes and the sweep as
       ``ctx_pdr`` shows. Queue heads, walked domains and NRU bits are
       free, so any order of updates and any victim among the candidates
       is covered.
   * - ``arbiter_pdr``
     - PDR
     - ``hlv_lookup_arb``: an urgent update is refused at most once in a
       row. Grants go to requests only, a lane shares a lookup's reads only
       with a read request, and a walk operation is never granted with a
       thread lane that reads a half of its bank.
     - A walk operation is urgent only after waiting (``train_lane``), and a
       thread lane reads only its own copy (``lines_induction``).
   * - ``ctx_pdr``
     - PDR
     - ``hlv_ctx``: the partition clear comes exactly two cycles after the
       first partitioned cycle, shared mode never starts while a clear is
       pending, ``ready_o`` is low in the first cycle after reset, the sweep
       never starts again once it has ended, and walk sets are in range.
     - None
   * - ``train_lane``
     - k-induction, depth 8
     - ``hlv_train`` with ``hlv_alloc``: an issued update that is not stale,
       refused or suppressed is written three cycles after its issue, and a
       walk operation is urgent only after waiting ``WalkWait`` cycles.
     - Grants go to requests only (``arbiter_pdr``).
   * - ``train_order``
     - k-induction, depth 8
     - A committed update keeps its place and its contents in the input
       stage and the queue.
     - As for ``train_bound_pdr``
   * - ``train_bound_pdr``
     - PDR
     - A committed update is written or dropped within 27 cycles of its
       commit, and issued or dropped within 24. This is the bound of
       ``a_update_bound``, (depth + 2) x (``UrgentWait`` + 2) + 3, at this
       configuration. The lane's keep, stale and refusal decisions are
       free.
     - An urgent update is refused at most once in a row
       (``arbiter_pdr``), a kept update was issued (``train_lane``), the
       followed update keeps its place (``train_order``), and no commit
       arrives in the first cycle after reset or during the sweep.
   * - ``train_bound_bmc``
     - BMC, depth 45
     - The same bound, for the first 45 cycles after reset.
     - As for ``train_bound_pdr``

The cover tasks (``vpq_cover``, ``flush_cover``, ``isolation_cover``,
``lines_cover``, ``arbiter_cover``, ``ctx_cover``, ``train_cover_lane`` and
``train_cover_bound``) reach a commit after writeback and a squash beside the
other thread's entries, two flushed copies that differ in the other thread, a
prediction on every port, one from a line written in C1 and one beside the
other thread's line of the same domain and tag, the same domain and tag held
by both threads, a set full of one thread's lines, an update finding the line
that an older update is still allocating, an urgent update refused and then
granted, a partition clear followed by a return to shared mode, a written
update, and an update that issues behind two urgent updates.

The formal configuration differs from the default as follows.

.. list-table:: Formal configuration
   :header-rows: 1
   :widths: 40 30 30

   * - Parameter
     - ``HlvCfgFormal``
     - ``HlvCfgDefault``
   * - Sets, banks
     - 4, 2
     - 256, 8
   * - VPQ entries per thread, reserved
     - 4, 2
     - 32, 16
   * - Training queue depth, urgent level
     - 4, 3
     - 16, 12
   * - ``UrgentWait``, ``WalkWait``
     - 2, 2
     - 8, 8

Note the following limits of the proofs.

- No proof runs at ``hlv_top`` or at the default configuration. The bound of
  183 cycles at the default configuration follows from the same rule, but it
  is checked only by ``a_update_bound`` in simulation.
- The harnesses model the meta arrays themselves. A read returns its row in
  the next cycle, and a read of a row written at the same clock edge
  returns free data. The value and counter arrays are free inputs.
  ``hlv_table`` and its RAM wrappers are not part of any proof.
- The isolation and uniqueness proofs hold the meta words of one set, chosen
  freely at the start, and reads of every other set return free data. Because
  every set is handled alike, the properties then hold for every set.
- Two assumptions are shown by no proof. That no commit arrives in the
  first cycle after reset or during the sweep follows from the interface
  specification, because transfers are ignored while ``ready_o`` is low and
  lookups take no VPQ entry during the sweep. The arbiter harness gives each
  lookup its halves by the rule of ``hlv_lookup`` (both halves in shared
  mode, its thread's half otherwise), restated in the harness.

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of
the RTL and runs the test named in the row. The rows are deliberate test
bugs on lines drawn with ``shuf`` by ``dv/mutants/draw.sh``, half of them in
control logic, each with a fault from a fixed list of operators. A row counts
as caught when its copy builds and its test fails, an assertion stop
included. Rows whose line has gone are removed, and later draws only add
rows with new ids (M31 to M46). Sixteen rows have left the table, eleven of
them (two control, nine data) with the change to thread-private line
copies and one (M37, whose lint-only line in ``hlv_lookup`` was removed)
with the compact lane-write port of the lookups, and the rows drawn in
their place keep 15 rows of each kind.
``dv/mutants/waivers.tsv`` gives the reason for each waived survivor.

Not covered
-----------

Expression and toggle coverage are not collected. The isolation proof works
at ``hlv_lookup`` with ``hlv_conf`` and ``hlv_alloc``, not at ``hlv_top``,
and no proof runs at the default size. The known-issues list of the README
names every check that is missing or unmet.

Selective-replay engine
=======================

The engine has a testbench of its own in ``dv/replay``, run by
``dv/replay/run.sh`` as the suite ``replay`` of ``make test``. It drives
``hlv_replay_top`` at ``HlvReplayCfgDefault`` and checks every output in
every cycle against one transaction-level reference model. The model, the
core model and the tests were written from the interface specification
only. Every module of the engine carries concurrent assertions, and a
failed assertion fails its test. The replay rules were also model-checked
in Murphi (``make model``, see the interface specification, section
"Protocol models").

Replay reference model
----------------------

The model (``dv/replay/hlv_replay_model.svh``) keeps the token tables, the
register table, the window entries, the verdict stage, the barriers, the
refetch reports, the select's two ranges and priority thread, the registers
and the event counters. Each cycle it compares ``ready_o``, the credits,
the barriers, the refetch reports, the APB read data and error, and the
set of requests of each thread, whose slot positions the specification
leaves free. The read data must be 0 in every cycle other than the access
phase of a read without ``PSLVERR``, and ``pslverr_o`` must be low outside
the access phase. Barrier and refetch ids are compared exactly, also where
the ROB age compare leaves the oldest of a cycle's ids open, because the
model picks them by the port rule of the specification (Commit barrier). It
then applies the cycle's transfers in the order of the specification:
acceptances, issue reports, verdicts in their match cycle, flushes, the
match, acceptances over matches, dispatches slot by slot, column clears,
and the verdicts entering the pipeline. Counters are compared
with the read lag of two cycles that the specification gives.

Core model and end-to-end check
-------------------------------

The core model (``dv/replay/hlv_replay_core.svh``) generates a program for
each thread (ALU operations, loads, stores and branches over a few
architectural registers and addresses), computes every instruction's golden
result with an in-order interpreter, and runs the program out of order
under rules C1 to C10. It renames onto the 512 registers, marks loads as
consuming a prediction within the credit, with a wrong prediction at a set
rate, selects up to six instructions a cycle, forwards stores to loads,
gives a verdict for every non-void execution of a predicted load, voids
executions on an acceptance, repairs replayed stores and branches by
flushes (C6), flushes in the cycle of a refetch report (C10), flushes at
random, holds the request slots not ready at random or for long stretches,
and commits in order behind the barriers.

At every commit it checks that the instruction's last execution read the
golden source values, address and memory value, which is the end-to-end
rule that every committed instruction read actual values only. At the end
of a test it drains both threads and checks the architectural state,
progress, that every token came back, and the event counters against its
own counts of grants, refetches, requests and acceptances. With the engine
replaced by one that never replays, the end-to-end check fails on every
mispredict, so it can fail.

Replay tests
------------

.. list-table:: Random tests of ``dv/replay/tests.list``
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus
   * - ``random_both`` (seeds 1 and 2)
     - Both threads, default rates
   * - ``random_thread0``
     - Thread 0 alone
   * - ``random_backpressure``
     - Request slots ready at a low rate
   * - ``random_flushes``
     - A high rate of flushes
   * - ``random_rob_wrap``
     - Up to 256 instructions in flight, ROB ids wrapping many times
   * - ``random_modes``
     - ``CTRL.ENABLE`` and ``CTRL.REFETCH_ONLY`` written under traffic, each
       of the four modes at least twice in a shuffled order
   * - ``random_reset``
     - Resets of the engine alone in mid-replay, with the core following C8
   * - ``random_long_stall``
     - Request slots held not ready for long stretches with both threads
       replaying

The directed tests of ``dv/replay/tests_directed.list`` work a case at the
ports and check its outcome with values worked out from the specification,
on top of the model's check.

.. list-table:: Directed tests
   :header-rows: 1
   :widths: 34 66

   * - Tests
     - Cases
   * - ``r1_squashed_consumer`` to ``r14_request_withdrawn_after_flush``
     - The failing cases of the review findings R1 to R14
   * - ``barrier_full_window``, ``reset_clears_registers``,
       ``rate_requests_two_ranges``, ``meet_reuse_index_verdict_cycle``
     - The failing cases of the revision review findings E1, E3, E7 and E8
   * - ``murphi_ce1_reset_after_commit``, ``murphi_ce2_match_cycle_selection``
     - The counterexamples of the protocol models, at the ports
   * - ``meet_*`` (17 tests besides the one above)
     - Each row of the specification's table of transfers that meet in one
       cycle, and a load marked pending in its own match cycle
   * - ``chain_select_timing``
     - A chain of dependents selected before, in and after the verdict and
       match cycles
   * - ``no_free_token``, ``verdict_without_token``, ``verdict_after_free``,
       ``slot_reuse_live_token``
     - No free token, a verdict of an entry that never had a token, verdicts
       dropped as freed, a slot reused while its token is live. A mispredict
       that finds no live token raises no barrier, and a second verdict in
       the match cycle of the first, which still finds the token, does
   * - ``disable_under_traffic``, ``refetch_only_under_traffic``
     - Mode changes under traffic
   * - ``hold_both_threads``
     - Request slots held not ready for 200 cycles with both threads
       replaying
   * - ``reset_first_cycle``
     - Reset alone, and a transfer on every port in the first cycle after it
   * - ``rate_*``, ``latency_*``
     - The rates and latencies of the specification
   * - ``apb_*``
     - Register map, reset values, ``PSLVERR`` cases, sticky errors,
       ``CLEAR`` and the holding register
   * - ``barrier_tie_full_window``, ``flush_tie_full_window``,
       ``flush_tie_verdict_oldest``, ``verdict_other_wrap_had_token``
     - Ids at the wrap, the failing cases of E9, E10 and E15: a full window
       whose youngest load mispredicts while the barrier stands at the
       oldest, a flush from one past the youngest, alone and beside a
       verdict of the oldest, and a mispredict with the other wrap bit of an
       entry that had a token
   * - ``unordered_refetch_pair``, ``unordered_refetch_three``,
       ``unordered_refetch_circle``
     - Mispredicts of loads outside the window, whose ids the age compare
       does not order: two ids on one index, a third id that orders a tie,
       and circles in every port order. Each case checks the one refetch id
       that the port rule gives, and that no barrier rises. The circles are
       repeated with the three loads held in the window without a token,
       which gives the same report and no barrier, and with the three
       holding tokens past the limit of 256 in flight, where the barrier
       takes the lowest port's id and no report is given.
   * - ``unordered_barrier_kept``, ``unordered_barrier_kept_circle``,
       ``unordered_barrier_raising_tie``, ``barrier_tie_three_raising``
     - Raising ids of loads with live tokens beside a barrier kept for a
       pending consumer: a raising id tied with the kept id, at 256 in
       flight, and a circle with the kept id, which only a core past the
       limit of 256 can give. Two raising ids on one index cannot meet,
       because a dispatch on the index frees the other load's token, so the
       third test holds one load of the pair with a token and checks that
       the other gives the refetch report. Each case checks the one barrier
       and refetch id that the rule gives, and the barrier's fall after the
       consumer's acceptance. The last test is the legal full-window case,
       in which three loads mispredict while the barrier stands at the
       oldest.
   * - ``barrier_outside_window``, ``barrier_outside_past_youngest``,
       ``barrier_outside_no_barrier``, ``barrier_outside_other_thread``,
       ``barrier_outside_same_cycle``
     - Mispredicts of loads outside the window raise no barrier. The first
       test is the failing case of the rule's change: a mispredict of 0x180,
       whose index holds 0x080, while the barrier stands at 0x010 for the
       pending 0x0a0. The others cover ids one past the youngest and beyond
       with a kept barrier, no barrier at all followed by a mispredict and
       its dependents, thread 1 beside a pending entry of thread 0, and a
       load outside the window beside a load with a token in one cycle, then
       beside a load of the window without a token, which raises nothing and
       takes the report. Each checks the barrier, the refetch id and the
       request ids cycle by cycle.
   * - ``refetch_window_first``, ``keep_needs_token``,
       ``no_token_no_barrier``, ``late_verdict_freed_token``
     - Mispredicts that find no live token. A load of the window without a
       token is reported ahead of an older id outside the window on a lower
       port, and neither raises. A barrier kept only by a pending entry falls
       two cycles after the entry's acceptance although a mispredict without
       a token arrives in the acceptance cycle. A load beyond credit raises
       nothing alone, beside a younger load with a token in the same cycle
       and in the cycle after one, whose barrier alone is seen. A late
       mispredict of a load whose token a counted verdict freed is dropped
       and raises nothing.
   * - ``barrier_split_group_order``, ``barrier_split_sweep``
     - The request order around the barrier's group. The first test works
       the upper and lower parts of the group in turns under refusals, a
       lower part that holds only the load's own index, and the group after
       the barrier's between the two parts. The second sweeps barrier
       offsets 0 to 15 in both threads with a core that accepts at random,
       older mispredicts that move the barrier down its group or into the
       group behind, and readers of stale results.
   * - ``rate_requests_lower_part``, ``rate_requests_lower_behind``,
       ``rate_requests_two_groups_behind``, ``slots_thread1_alone``
     - States that the other tests miss (see `Replay coverage`_). The lower
       part of the barrier's group is the second range after the upper part
       or after a group behind it, two groups behind the barrier's group are
       the first two ranges, and thread 1 holds all its tokens and all four
       request slots.

A failing test listed in ``dv/replay/known_issues.list`` is reported but not
counted. ``unordered_barrier_kept_circle`` is listed there. After its first
round moves the barrier to 0x111 while the consumer 0x011 is pending, the
engine presents that entry as 0x111, with the barrier's wrap bit instead of
its own, so the model's request check and the request assertion of
``hlv_replay_props`` fail and the test stops. The case needs 259
instructions in flight, past the limit of 256, so a core that keeps the
rules never meets it. The second round of the test (barrier 0x00f) does not
run.

.. list-table:: Rates and latencies measured by the directed tests (``make test``)
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - Specification
     - Measured
   * - Dispatches, issue reports and verdicts per cycle
     - 4, 6, 3
     - 4.00, 6.00, 3.00
   * - Barrier after a mispredict verdict
     - 1 cycle
     - 1
   * - First request after a mispredict verdict
     - 3 cycles
     - 3
   * - Requests per cycle, one thread, 64 pending entries
     - 4
     - 4.00
   * - Requests per cycle, five pending entries in each of four groups
     - 4
     - 4.00
   * - Requests per cycle, two threads
     - 4
     - 4.00
   * - Fewest requests of a thread in a cycle while both have candidates
     - 1
     - 1

Replay coverage
---------------

``make coverage`` measures the engine on its own, next to the figures of
the whole RTL. ``dv/coverage/run.sh`` merges only the data files of the
replay suite (``build/test/coverage/replay``), so that no other testbench
adds to the engine's figures, and reports the lines and branches of
``rtl/hlv_replay_*.sv`` in the way described in `Coverage`_. With coverage
on, ``dv/replay/run.sh`` also compiles the cover modules of
``dv/cover/cover_replay.f`` into the testbench. The script fails when an
engine figure is below its target or missing, and when an engine cover
point was never hit.

.. list-table:: Engine coverage, replay suite only
   :header-rows: 1
   :widths: 20 15 40 25

   * - Figure
     - Target
     - Measured
     - Make target
   * - Lines
     - 90%
     - 99.8% (991 of 993)
     - ``make coverage``
   * - Branches
     - 90%
     - 100.0% (101 of 101)
     - ``make coverage``

The engine has no exclusion of its own. The ``ifndef SYNTHESIS`` rule of
``dv/coverage/lcovrc`` removes its assertion blocks, as it does for the rest
of the RTL.

Two lines stay uncovered. They are the body of ``hlv_replay_token_bits`` in
``hlv_replay_pkg``, which runs only while the parameters are elaborated.

Replay cover points
~~~~~~~~~~~~~~~~~~~

The engine's cover points are ``cover property`` statements in the
``hlv_cover_replay_*`` modules, which ``dv/cover/hlv_cover_replay_bind.sv``
binds into ``hlv_replay_top``, ``hlv_replay_token``, ``hlv_replay_window``,
``hlv_replay_verdict`` and ``hlv_replay_select``. A point of
``hlv_replay_top`` reads its ports only. The others read the ports of their
unit and its registered state (``*_q``), so they must follow that state
when it is renamed. No point reads inside ``hlv_replay_rename``. Two points
need a register's vector and read it from the window instead: the entry
that names a register as destination holds the vector that its dispatch
wrote there, and the column clears keep both equal. Verilator counts the
points of a generate loop as one, so every slot and thread has a statement
of its own. There are 59 points, and ``make coverage`` lists them with the
others in ``build/coverage/cover_points.txt``.

In the table, R1 to R14 name the failing case of each finding of the
engine's design review (``doc/design_review.rst``, section "Selective-replay
engine"), and "Same cycle" a row of the table "Outcomes of replay transfers
that meet in one cycle" of the interface specification. The test named in
the last column hits the point on its own, and other tests may hit it too.

.. list-table:: Replay cover points
   :header-rows: 1
   :widths: 32 12 34 22

   * - Point
     - Case
     - Shows
     - Hit by
   * - ``c_slot0_thread0_accepted`` to ``c_slot3_thread0_refused``
     - Slots
     - A request of thread 0 in each slot, accepted and refused
     - ``chain_select_timing``
   * - ``c_slot1_thread1_accepted`` to ``c_slot3_thread1_refused``
     - Slots
     - A request of thread 1 in slots 1 to 3, accepted and refused
     - ``hold_both_threads``
   * - ``c_slot0_thread1_accepted``, ``c_slot0_thread1_refused``
     - Slots
     - A request of thread 1 in slot 0, accepted and refused
     - ``slots_thread1_alone``
   * - ``c_credit_full_thread0``, ``c_credit_full_thread1``
     - Credit
     - A credit of 16
     - ``reset_first_cycle``
   * - ``c_credit_zero_thread0``
     - Credit
     - Every token of thread 0 live
     - ``meet_token_freed_and_granted``
   * - ``c_credit_zero_thread1``
     - Credit
     - Every token of thread 1 live
     - ``slots_thread1_alone``
   * - ``c_verdict_correct``
     - Verdict
     - A counted correct verdict
     - ``meet_two_verdicts_one_cycle``
   * - ``c_verdict_mispredict``
     - Verdict
     - A counted mispredict
     - ``latency_barrier``
   * - ``c_verdict_dropped_pending``
     - Verdict
     - A verdict dropped as pending
     - ``r3_pending_load_verdict``
   * - ``c_verdict_dropped_freed``
     - Verdict
     - A verdict dropped as freed
     - ``verdict_after_free``
   * - ``c_verdict_no_token``
     - Verdict
     - A verdict of a load that never had a token
     - ``verdict_without_token``
   * - ``c_barrier_raised``
     - Barrier
     - A barrier rises
     - ``latency_barrier``
   * - ``c_barrier_moved_older``
     - Barrier
     - A valid barrier moves to an older id
     - ``meet_two_mispredicts_consecutive``
   * - ``c_barrier_dropped_by_drain``
     - Barrier
     - A barrier drops with nothing pending and no flush
     - ``meet_two_mispredicts_consecutive``
   * - ``c_barrier_dropped_by_flush``
     - Barrier
     - A barrier drops because a flush squashes its id
     - ``meet_flush_verdict_match``
   * - ``c_stale_source_at_issue``
     - Issue
     - An issue report with a stale source
     - ``chain_select_timing``
   * - ``c_select_lower_part_second_range``
     - Select
     - The lower part of the barrier's group as second range
     - ``rate_requests_lower_part``
   * - ``c_r1_flush_squashes_issued_consumer``
     - R1
     - A flush squashes an issued entry whose vector holds a live token
     - ``r1_squashed_consumer``
   * - ``c_r2_flush_after_replay``
     - R2
     - A flush in the cycle after an acceptance spares the accepted entry and
       squashes younger ones
     - ``r2_replayed_store``
   * - ``c_r3_correct_verdict_of_pending_load``
     - R3
     - A correct verdict of a pending load is dropped
     - ``r3_pending_load_verdict``
   * - ``c_r4_reset_under_barrier``
     - R4
     - Reset while a barrier is up
     - ``r4_reset_mid_replay``
   * - ``c_r5_accept_and_issue``
     - R5, same cycle
     - An acceptance and an issue report of the same entry
     - ``r5_accept_wins_over_issue``, ``meet_accept_and_issue``
   * - ``c_r6_match_and_issue_of_dependent``
     - R6, same cycle
     - A dependent selected for the first time in the match cycle
     - ``r6_select_in_match_cycle``, ``meet_match_and_issue``
   * - ``c_r7_grants_in_consecutive_cycles``
     - R7
     - Grants to one thread in two consecutive cycles
     - ``r7_credit_after_grants``
   * - ``c_r8_match_marks_predicted_load``
     - R8
     - A match marks a load that holds a token
     - ``r8_dependence_through_registers``
   * - ``c_r9_both_threads_refused``
     - R9
     - Both threads shown in a cycle with a refused slot
     - ``r9_threads_take_turns``
   * - ``c_r10_request_below_barrier_index``
     - R10
     - A request whose index is below its barrier's index after the wrap
     - ``r10_oldest_first_after_wrap``
   * - ``c_r11_read_of_last_group``
     - R11
     - A source written by the previous dispatch group
     - ``r11_dispatch_bypass``
   * - ``c_r12_no_destination``
     - R12
     - A dispatch with sources and no destination
     - ``r12_no_destination``
   * - ``c_r13_verdict_counted_under_barrier``
     - R13
     - A verdict counted for a load at or younger than its thread's barrier
     - ``r13_verdict_every_execution``
   * - ``c_r14_request_squashed``
     - R14
     - A request shown for an entry that the flush of the same cycle squashes
     - ``r14_request_withdrawn_after_flush``
   * - ``c_meet_verdict_free_and_dispatch_reader``
     - Same cycle
     - A counted verdict frees a token that a dispatched source holds
     - ``meet_verdict_and_dispatch``
   * - ``c_meet_two_verdicts_counted``
     - Same cycle
     - Two verdicts of one thread counted together
     - ``meet_two_verdicts_one_cycle``
   * - ``c_meet_flush_and_verdict_first_cycle``,
       ``c_meet_flush_and_verdict_match_cycle``
     - Same cycle
     - A flush squashes a verdict in its first or in its match cycle
     - ``meet_flush_verdict_first``, ``meet_flush_verdict_match``
   * - ``c_meet_accept_producer_and_reader``
     - Same cycle
     - An acceptance and an issue report reading its destination
     - ``meet_accept_producer_and_reader``
   * - ``c_meet_accept_and_match``
     - Same cycle
     - An acceptance and a match of the same entry
     - ``meet_accept_and_match``
   * - ``c_meet_issue_after_dispatch``
     - Same cycle
     - An issue report in the cycle after its dispatch
     - ``meet_issue_after_dispatch``
   * - ``c_meet_dispatch_over_match``
     - Same cycle
     - A dispatch reallocates a register that a match marks
     - ``meet_dispatch_wins_over_match``
   * - ``c_meet_token_freed_and_granted``
     - Same cycle
     - A token freed and a grant in one thread and cycle
     - ``meet_token_freed_and_granted``
   * - ``c_meet_accept_and_flush``
     - Same cycle
     - An acceptance of an entry that the flush squashes
     - ``meet_accept_and_flush``
   * - ``c_meet_verdict_and_accept``
     - Same cycle
     - A verdict and an acceptance of the same load
     - ``meet_verdict_and_accept``
   * - ``c_meet_consecutive_mispredicts``
     - Same cycle
     - Mispredicts of one thread in consecutive cycles
     - ``meet_two_mispredicts_consecutive``
   * - ``c_meet_dispatch_over_live_token``
     - Same cycle
     - A dispatch into an entry whose token is live
     - ``meet_dispatch_live_token``
   * - ``c_meet_ctrl_write_and_dispatch``
     - Same cycle
     - A ``CTRL`` write and a predicted load dispatched together
     - ``meet_ctrl_write_and_dispatch``

Replay assertions
-----------------

Among the assertions of the engine's modules, these carry its invariants:
a token is never granted while live and a free finds a live token
(``hlv_replay_token``), a surviving verdict has exactly one outcome and
frees at most once (``hlv_replay_verdict``), every pending entry is valid,
issued and at or younger than a valid barrier of its thread, and no
squashed entry stays valid (``hlv_replay_window``), a stale register is
issued and a dispatched or accepted register is clean
(``hlv_replay_rename``), a request shows only an entry pending at the start
of its cycle, never twice, and both threads get a slot when both have
candidates (``hlv_replay_select``), and no output shows a transfer while
``ready_o`` is low (``hlv_replay_top``).

Replay proofs
-------------

``make formal`` runs the engine's proofs at ``HlvReplayCfgFormal``: eight
entries per thread, eight registers, two tokens per thread and select groups
of two entries. ``formal/hlv_formal_replay_top.sv`` (tasks of
``formal/replay.sby``) drives ``hlv_replay_top`` as a core that keeps the
rules of the core:

- Each thread has a ROB of at most eight instructions. A dispatch takes the
  next ids in slot order, never in a cycle in which its thread is flushed,
  and a flush names an id in flight.
- A destination is a free register. A source is a register of the own
  thread written by an older instruction or already committed, or one that
  no dispatch has written since reset. A committed register can be freed at
  any later cycle.
- An issue report names an instruction in flight with its own destination
  and sources as above. A verdict names a predicted load that has executed
  since its last verdict, once per cycle at most.
- Beside these legal verdicts, the core gives stray verdicts, the
  ``ERR_VERDICT`` case of a load outside the window. A stray verdict
  (correct or mispredict, on any port, of either thread) names an id that
  is not in flight, and its entry is not valid with the verdict's wrap bit
  at the start of the cycle. It changes nothing in the core.
- The oldest instruction commits once it has executed and has its verdict,
  and only when it is older than the barrier and is neither accepted nor
  squashed in that cycle.
- Transfers are presented only while ``ready_o`` is high, and a reset
  squashes everything in flight.

The harness keeps the token that each entry holds, by the credit rule and
the table of verdict outcomes, and reads the token tables, the window and
the verdict stage by hierarchical reference. It reads nothing inside
``hlv_replay_rename``. The token and request tasks free the register
table's outputs (``cutpoint``), so they hold whatever vectors and stale
flags it gives. The barrier task takes two rules of those outputs as
assumptions, and the rename task checks them on the whole engine, to depth
5 only: a dispatch vector names only tokens that are live and not freed in
that cycle or granted to an older load of its thread in that cycle, and an
issue report is stale only when a source's producer is pending.

``formal/hlv_formal_replay_select.sv`` (``formal/replay_select.sby``) drives
``hlv_replay_select`` alone. Its pending bits and barriers are free within
the window's rules: a thread with a pending entry has a barrier that was
also valid in the previous cycle and has only moved to an older id, and
every pending entry is at or younger than both. The core accepts a request
once it has been shown in at least one of every two cycles for two cycles
(C5), and an accepted entry is not pending in the next cycle. The window's
rules are the barrier property of the barrier task below.

The bound task is proved by k-induction to depth 13. The harness asserts
helper invariants (``a_help_*``) that keep the induction to states the
select can reach, and the bound task proves them together with the bound:

- The range registers of ``hlv_replay_select`` hold the first two parts, in
  age order from the barrier of the previous cycle, that had an entry
  pending and not shown in that cycle. The split register holds that
  barrier's offset in its group.
- The acceptance count of an entry never passes two, and it is at least one
  in the cycle after the entry was shown. An entry shown in the previous
  cycle was pending then, and an entry accepted in the previous cycle was
  shown then.
- While the wait is counted, the watched entry was pending and not shown in
  the previous cycle.

The order task leaves the helpers out.

.. list-table:: Replay proofs (``make formal`` within ``make ci``)
   :header-rows: 1
   :widths: 20 16 46 18

   * - Task
     - Kind
     - Property
     - Result
   * - ``replay_tokens``
     - k-induction, depth 3
     - A grant takes a free token, two grants of a cycle never share one,
       and a counted verdict frees a live token that no other verdict of
       the cycle frees. Every live token belongs to exactly one entry that
       holds it by the specification, and a token is freed exactly in the
       cycle in which its load's hold ends (verdict, flush or overwrite).
     - Pass, 27 s
   * - ``replay_withdraw``
     - k-induction, depth 3
     - A request shown in the cycle in which a flush squashes its entry is
       not shown in the next cycle.
     - Pass, 14 s
   * - ``replay_barrier``
     - BMC, depth 11
     - Every pending entry is in flight, is at or younger than a valid
       barrier of its thread and is shown by its own ROB id. Nothing pending
       commits.
     - Pass, 309 s
   * - ``replay_rename``
     - BMC, depth 5
     - The two rules of the register table's outputs that the barrier task
       assumes
     - Pass, 90 s. Five steps reach dispatches that read live tokens but
       no stale register, so the second rule is not exercised.
   * - ``replay_select_order``
     - PDR
     - The oldest pending entry of a thread is shown in at least one of
       every two cycles, and a request shows only a pending entry.
     - Pass, 11 s
   * - ``replay_select_bound``
     - k-induction, depth 13
     - Under C5, a pending entry is shown within 12 cycles, counted from
       the last cycle in which an older entry of its thread became pending.
     - Pass, 86 s

The cover tasks reach a token freed by a counted verdict in each thread, by
a flush and by an overwrite, a grant in a cycle that frees a token, pending
entries in both threads, a commit under a raised barrier, a stray mispredict
on the index of an entry in flight while its thread has a pending entry, a
request of an entry squashed in its cycle, requests of both threads in one
cycle, the oldest entry shown after a cycle without, and an entry shown
after waiting three cycles (``replay_cover``, ``replay_select_cover``).

Before the fix of design review E9, the barrier task failed on a fault of
``hlv_replay_verdict``. When a thread
has 256 instructions in flight (eight at this configuration) and its barrier
stands at the oldest of them, a mispredict of the youngest raises an id
exactly 256 above the barrier. The two ids have the same index and differ
in the wrap bit, so neither is older by the ROB age rule, and the oldest
pick takes the verdict's id over the kept barrier. The counterexample:

.. list-table:: Barrier counterexample (thread 0, ``HlvReplayCfgFormal``)
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Stimulus and state
   * - 2 to 6
     - Ids 0 to 8 are dispatched. The mispredict verdict of load 0 in cycle
       4 raises the barrier to 1, load 0 commits in cycle 5, and its match
       marks entries pending, so ids 1 to 8 are in flight in cycle 6.
   * - 7
     - Mispredict verdict of load 8, the youngest.
   * - 8
     - Expected by the specification: the barrier stays at 1, the older of
       1 and 9. Observed: the barrier is 9 (index 1, wrap bit set), so the
       pending entries 3, 5 and 6 compare older than the barrier and may
       commit. The task reported the failure in step 9.

The kept barrier now wins such a tie, and the task passes to depth 11.
The window's rules that the select harness assumes are this barrier
property, proved to that depth only.

Every property also runs in simulation. ``dv/replay/hlv_replay_props.sv``
binds ``hlv_replay_props`` into every ``hlv_replay_top`` at its own
configuration, and ``dv/replay/run.sh`` compiles it, so the replay tests
check it at ``HlvReplayCfgDefault``. It keeps the same token shadow and
checks the token, barrier and request properties above. For presentation
it checks the oldest-entry form, because the bound of 12 cycles is proved
only at the formal configuration.

Replay mutants
--------------

Rows M47 to M85 of ``dv/mutants/mutants.tsv`` are the engine's 30
deliberate test bugs, 15 in control logic and 15 in data logic, drawn by
``BLOCK=replay dv/mutants/draw.sh``. Each names a regular expression of the
replay tests. ``dv/replay/run.sh`` runs the directed tests first, so a
caught row stops within seconds of its build. Nine rows drawn earlier left
the table: M48, whose fault text the draw script wrote wrong so that it did
not build, M52 and M57, whose decoder lines were rewritten, M62, M65, M68
and M72, whose lines left ``hlv_replay_rename`` when the register table was
split into banks, M55, whose line left ``hlv_replay_verdict`` with the
unordered-age pick, and M82, which named the same line and fault as M70.
M77 to M85 were drawn in their place. Every row but M84 is
caught. M84 is waived in ``dv/mutants/waivers.tsv``: it changes the count of
entries below the barrier's offset in ``hlv_replay_select``, and no test,
the request-order tests ``barrier_split_group_order`` and
``barrier_split_sweep`` included, has caught it. A variant of the sweep
that puts more than 256 instructions of a thread in flight, which the
interface specification forbids (section ROB age), fails with M84 applied,
but the unmodified design fails it in the same cycle with the same request
set, so that run does not tell the two apart. M56 and M67, which drop the
lower part of the barrier's group from the select ranges, are caught by
``rate_requests_lower_part``, and M85 by ``r9_threads_take_turns``.

Not covered in the engine
-------------------------

``make gls`` runs the engine's netlist at ``HlvReplayCfgLayout`` in Icarus
Verilog from unknown values. Its directed test covers a mispredict, its
replay and the counters, but it drives no flush, no load without a token and
no APB write, so those paths of the netlist are checked for unknown values
only while idle. ``make pnr`` signs off ``hlv_replay_token``,
``hlv_replay_select`` and ``hlv_replay_ctx``. The detailed routing of
``hlv_replay_window`` and ``hlv_replay_rename`` did not finish (see the
README's known issues). No proof runs at the default configuration, and the
barrier and register-table proofs are bounded.

Benefit of the selective-replay engine
--------------------------------------

``make benefit`` compares, on the project's own RISC-V programs, the
instructions that the engine replays after a value mispredict with the
instructions that a refetch would discard for the same mispredict. It runs
outside CI, needs the packages gcc-riscv64-unknown-elf and qemu-user, and
fails when a tool is missing. It takes a few minutes and writes
everything under ``$(BUILD)/benefit``.

``dv/workloads/benefit.sh`` builds every program of ``dv/tests/cases`` with
the flags of ``make workloads`` and runs it under ``qemu-riscv64
-one-insn-per-tb -d cpu,nochain``. ``dv/workloads/dependence_trace.py``
disassembles every executed PC with ``riscv64-unknown-elf-objdump`` and
writes one line per instruction with its destination and source registers,
the value of a load, and the address of a load or store taken from the
logged registers. A trace stops after the same 20,000 loads as the committed
load traces. The bench ``dv/workloads/tb_benefit.sv`` steps the predictor's
reference model (``hlv_model``, unchanged) cycle by cycle in last-four mode
and answers for the block with the model's own expected responses. The
predictions, and the cycle in which a training update becomes visible to
lookups, are therefore those of the specification. Before it reports, the
bench checks its counts of lookups, predictions, mispredicts and commits
against the model's event counters and stops on any disagreement.

Each program runs alone on thread 0 with the following timing.

.. list-table:: Timing model of make benefit
   :header-rows: 1
   :widths: 22 78

   * - Step
     - Model
   * - Rename
     - Four instructions a cycle in program order, at most three of them
       loads, each load presented as a lookup. Rename stops while 256
       instructions are between rename and commit.
   * - Dispatch
     - Three cycles after rename, with the lookup response. A predicted load
       takes a token when the credit of that cycle allows, in slot order.
   * - Verdict
     - Every load reaches its verdict and writeback a fixed latency *L*
       after dispatch. Other instructions complete one cycle after dispatch.
   * - Tokens
     - 16. A token is held from dispatch to the match cycle after the
       verdict and can be granted again from the next cycle.
   * - Commit
     - In order, four a cycle, at most two loads with a VPQ entry (the commit
       ports), a load no earlier than the cycle after its verdict. Training
       happens at commit, in order, in the model.

A mispredict is a predicted load whose loaded value differs from the
prediction. Its window is the instructions younger than the load and
dispatched before its verdict. A refetch discards the whole window. The
replay set is the part of the window whose sources depend on the load
through registers, directly or through other results. A register becomes
dependent when an instruction with a dependent source writes it, and clean
again when an instruction without one writes it. ``x0`` never carries a
dependence. A mispredicted load that got no token falls back to refetch, and
the table counts it as a refetch fallback only. The replay and discard
averages are taken over the mispredicts that held a token.

The model makes these assumptions, and you should read the figures with
them in mind.

- Every instruction of the window is taken to have issued before the
  verdict with the predicted value. The replay count is therefore an upper
  bound, because the engine does not replay a consumer selected after the
  verdict.
- Recovery takes no time. Replays and refetches do not move later
  instructions, and every mispredict is measured alone on the same
  timeline, so overlapping windows count in each. Only the committed path is
  traced, so branches are predicted perfectly.
- Every load has the same latency. 8, 32 and 96 cycles stand for hits in the
  first and second cache levels and a miss. At 96 cycles the ROB limits the
  window.
- Memory dependences are not replayed by the engine but repaired by the core
  (rule C6). The column "Store-to-load" gives the share of replayed
  mispredicts whose replay set holds a store that a younger load of the
  window reads at its actual address. The core flushes from that load, and
  the counts do not include this flush. Addresses that the wrong value
  produced are not known and are not checked.
- A replayed branch redirects when its outcome changed (rule C6). The column
  "Dependent branch" gives the share of replayed mispredicts whose replay
  set holds a branch or jump. Whether its outcome changed is not evaluated.

Both counter profiles are run, the 5-bit profile (threshold 16, penalty 16)
being the one selected after reset and the 4-bit profile (threshold 9,
penalty 3) the one meant for a re-execute core. The totals over the six
programs are given below, and ``make benefit`` prints the same figures for
every program.

.. list-table:: Totals of make benefit, six programs, 600,993 instructions, 118,635 loads
   :header-rows: 1
   :widths: 10 10 10 11 12 12 11 12 12

   * - Latency
     - Profile
     - Predicted
     - Mispredicts
     - Replayed per mispredict
     - Discarded by refetch per mispredict
     - Refetch fallback
     - Dependent branch
     - Store-to-load
   * - 8
     - 5-bit
     - 24,355
     - 3,154
     - 4.31
     - 29.11
     - 0.0%
     - 23.9%
     - 8.9%
   * - 32
     - 5-bit
     - 17,881
     - 2,258
     - 4.76
     - 123.68
     - 1.7%
     - 19.8%
     - 35.1%
   * - 96
     - 5-bit
     - 10,472
     - 841
     - 5.82
     - 240.44
     - 1.3%
     - 3.6%
     - 82.0%
   * - 8
     - 4-bit
     - 31,051
     - 7,035
     - 3.94
     - 28.93
     - 0.0%
     - 27.3%
     - 4.3%
   * - 32
     - 4-bit
     - 22,229
     - 4,630
     - 3.58
     - 123.71
     - 7.4%
     - 44.3%
     - 19.7%
   * - 96
     - 4-bit
     - 12,225
     - 1,577
     - 5.59
     - 240.26
     - 1.1%
     - 9.9%
     - 62.8%

Fewer loads are predicted at longer latencies because every load holds its
VPQ entry from lookup to commit, and a thread has 32. At 8 cycles the model
also drops committed loads from training with a full queue (up to 45% of
them in ``stream``), because one thread commits up to two loads a cycle and
its training lane takes one. The paced trace runs of ``make targets``
commit two instructions per thread and cycle instead of four, and drop no
committed load. ``stream`` loads pseudo-random values, each from its own
instruction, and gets no prediction. To run other points, set ``LATENCIES``
(in cycles) and ``PROFILES`` (``five``, ``four``), for example
``make benefit LATENCIES="8 16"``.
