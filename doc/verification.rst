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
assertions, and every simulation runs with them on and with the arrays
starting from random contents.

Reference model
---------------

The model (``dv/tb/hlv_model.svh``) keeps the table, the per-thread counter
tables, NRU bits, occupancy, the VPQ, the training queues, the modes and the
walk. Where the specification leaves an outcome open, the model accepts every
legal one:

- A committed update becomes visible to lookups somewhere in its window
  (line write between *c* + 4 and *c* + 202, counters one cycle later, in
  commit order per thread). The model evaluates each lookup against every
  prefix of the thread's updates that the window allows and narrows the
  window once a response shows which prefix was visible.
- Conflicts among lookups of one thread are exact. A lookup may also lose to
  an urgent update or walk operation of its thread, which the model accepts
  only when one can exist.
- A queue-full drop is first guessed from a model of the issue rules and then
  settled by reading ``DROP_QUEUE_FULL``. A thread whose drops cannot be
  settled is checked loosely (isolation and protocol only) from then on.
- Two threads training one set in shared mode may apply in either order.

Each test prints how many table-dependent responses were checked exactly. The
random partitioned tests are checked exactly. The random shared tests are
checked exactly for about an eighth of their responses, because the model
widens its window whenever both threads train one set.

Tests
-----

``make test`` runs ``dv/run_all.sh``, which starts the three suites below at
the same time and ends with one line of totals. Each suite builds its
testbench once, with coverage instrumentation (see `Coverage`_), and the
top-level tests then run four at a time (``TEST_JOBS``). The testbenches are
compiled at ``-O0``, because compiling them takes far longer than running
them. A suite's log is printed when the suite ends. Seeds are fixed in the
lists. A failing test that is listed in ``dv/tests/known_issues.list`` is
reported but not counted.

.. list-table:: Top-level tests (``dv/tests/tests.list``, ``dv/tests/tests_extra.list``)
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Checks
   * - ``smoke``
     - Initialization sweep, enable, train and predict, register reset values
   * - ``random_partitioned``, ``random_shared``
     - Full-rate traffic on every port, flushes, protocol errors and resets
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
   * - ``regs_reset_access``
     - Reset values, access types, byte strobes and every PSLVERR case,
       through the offsets of ``sw/hlv_regs.h``
   * - ``mode_enable_toggle``, ``mode_last_value_toggle``,
       ``mode_profile_switch``
     - Mode changes under traffic (M1 for the profile switch)
   * - ``mode_sharing_round_trip``, ``mode_partition_during_walk``
     - Partitioned and shared in both directions, the deferred return to
       shared mode (R5)
   * - ``walk_invalidate_under_traffic``, ``walk_second_command``,
       ``walk_domain_reuse``, ``walk_urgent_over_lookups``
     - Invalidation while the domain is in use, a pending command, reuse of
       a domain during its walk, a walk that ends within its bound while
       lookups need its ports in every cycle
   * - ``counters_vs_model``
     - All 19 counters of both threads, ``CLEAR``, 48-bit reads
   * - ``reset_alone_mid_traffic``
     - Reset in mid-traffic and an access on every port in the first cycle
       after it (R1)
   * - ``train_*``
     - Stale updates after a reallocation by the other thread, partial-tag
       aliasing, the counter floor under penalty 16, the VPQ drain (F7),
       caps and refusals, a miss stream into one set (F5)
   * - ``vpq_shared_pool_limit``
     - Each thread keeps its 32 entries in shared mode (R2)
   * - ``throughput_full_rate``
     - Three lookups, three writebacks and two commits per cycle

The VPQ testbench (``dv/unit/vpq``) checks admission, flushes with wrapping ROB
ids, writeback and commit checks and mispredict ranking against its own model,
in directed cases and 20,000 random cycles. The training testbench
(``dv/unit/train``) runs ``hlv_train`` with ``hlv_alloc`` against array models
that return garbage on a read of a row written in the same cycle, and compares
the whole table and every counter with a model of the update rule after every
write. Its tests cover F1, F2, F5, F7 and F8, stale updates, aliasing, the
counter floor, the profile switch, last-value mode, caps, walks, suppression
and urgency.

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
     - 99.9% (1,339 of 1,341)
     - ``make coverage``
   * - Branches
     - 90%
     - 99.3% (293 of 295)
     - ``make coverage``

Every exclusion is an entry of ``dv/coverage/lcovrc`` with its reason, and
lcov applies them. There is one: the ``ifndef SYNTHESIS`` blocks, which hold
the assertions, the shadow state that they check and the random start of the
RAM model, none of which is in the netlist. It removes 157 lines and 48
branches. The macro side of ``hlv_ram_1r1w`` (``ifdef HLV_MACROS``) is not
compiled in simulation and is not measured. The script also fails when a
figure is below its target or missing from the lcov summary.

Two lines and two branches stay uncovered. They are the early returns of
``hlv_train_halves`` in ``hlv_train_pkg``, which the partitioned and shared
tests execute. Verilator 5.052 places the counter of an ``if`` arm that ends
in ``return`` after the return, so it never counts.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are ``cover property`` statements and
covergroups in the modules of ``dv/cover``, which ``dv/cover/hlv_cover_bind.sv``
binds into the RTL. A cover property counts once over all its instances, and
a covergroup bin once over all its samples. There are 119 points, 32 cover
properties and 87 covergroup bins. ``make coverage`` lists every point with
its hits in ``build/coverage/cover_points.txt`` and fails when any point was
never hit.

``hlv_cover_top`` reads only the ports of ``hlv_top`` and the nets between its
units. The other modules read signals inside one unit, so they must follow
that unit when it changes. They are marked with an asterisk below.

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
     - A stale update whose named way now holds a line of the other thread
     - Corner case
   * - ``c_domain_reuse_during_walk``
     - A lookup of a domain whose invalidation walk still runs
     - Corner case
   * - ``c_line_forwarded_own_lane``\*
     - An update takes its line from an older update in flight (F1)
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
   * - ``c_line_forwarded_other_lane``\*
     - An update takes its line from a write of the other thread in flight
       (F8)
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
   * - ``c_sharing_deferred_by_partition_walk``\*
     - A return to shared mode waits for the partition walk (R5)
     - Design review

M2 (the size of the block for one layout run) is not a simulation case and
has no cover point. Every other point is hit by the tests of ``make test``.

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
     - ``AllocOnlyFree``, ``FreeOnlyHeld``, ``FreeOnce`` in ``hlv_vpq``
   * - A flush never touches the other thread's entries
     - ``FlushOwnThreadOnly`` in ``hlv_vpq``
   * - Every prediction comes from a line of the requester's thread and
       domain
     - ``a_predict_own_context`` in ``hlv_lookup``, ``a_isolation_owner``
       and ``a_isolation_other_thread`` in ``hlv_train_lane``
   * - A queued update is written or dropped within the bound
     - ``a_update_bound`` in ``hlv_train_queue``
   * - Occupancy counts equal the valid lines of each owner
     - ``a_occupancy_exact`` in ``hlv_top``, against a shadow of every
       line's valid bit and owner kept from the table writes

Formal proofs
-------------

``make formal`` runs SymbiYosys at ``HlvCfgFormal`` (4 VPQ entries per thread,
4 sets, 4-entry training queues). Each property is restated as a clocked
single-expression assertion in a harness under ``formal/``, next to a cover
statement that shows it is not vacuous.

.. list-table:: Proofs
   :header-rows: 1
   :widths: 30 70

   * - Proof
     - Result and scope
   * - ``vpq_pdr``
     - Every VPQ entry is held exactly while a shadow built from the
       specification holds it, and is freed at most once, by the commit or
       flush that the specification names. Proved by PDR
   * - ``flush_thread0``, ``flush_thread1``
     - Two copies of the VPQ and validation that differ only in a flush of
       the other thread keep equal entries and outputs for the observed
       thread. Proved by PDR
   * - ``isolation_induction``
     - A prediction of ``hlv_lookup`` with ``hlv_conf`` comes from a snapshot
       line whose owner, domain and tag match the request. Proved by
       k-induction (depth 6), assuming at most one matching line per set
   * - ``train_bound_pdr``, ``train_bound_bmc``, ``train_order``,
       ``train_lane``
     - A queued update is written or dropped within 34 cycles of its
       commit, the bound of ``a_update_bound`` at this configuration,
       assuming an arbiter that refuses an urgent update at most twice in a
       row. Proved by PDR, and by BMC to depth 45
   * - ``arbiter_pdr``
     - ``hlv_lookup`` refuses an urgent update at most twice in a row.
       Proved by PDR

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of
the RTL and runs the test named in the row. The rows are deliberate test
bugs on lines drawn with ``shuf`` by ``dv/mutants/draw.sh``, half of them in
control logic, each with a fault from a fixed list of operators. A row counts
as caught when its copy builds and its test fails, an assertion stop
included. Rows whose line has gone are removed and later draws only add
rows. ``dv/mutants/waivers.tsv`` gives the reason for each waived survivor.

Not covered
-----------

Expression and toggle coverage are not collected. The isolation proof works at ``hlv_lookup`` and ``hlv_conf``, not at ``hlv_top``, and no
proof runs at the default size. The known-issues list of the README names
every check that is missing or unmet.
