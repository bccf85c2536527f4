Design review
=============

The plan of Houilles-LVP was reviewed before any RTL was written, by working
concrete cases through it and recomputing its budgets. A second review of the
plan added five cases (R1 to R5). Two more faults (T1 and T2) were found by
tests after the RTL was written, and they changed the arbitration. A third
(T3) was a gap in the specification that a test exposed in the reference
model. The
change to thread-private line copies, with line ownership in flops, was
reviewed in the same way before its RTL was written. The review of the
change as planned found V1 to V4, and the review of this specification of it
found W1 to W4. Every finding below is fixed in the design that this
repository contains, and each row names the test or run that covers it.

A plain test name is a top-level test of ``dv/tests/tests.list`` or
``dv/tests/tests_extra.list``, and a name marked "unit" is a test of the
training testbench in ``dv/unit/train``. Both run in ``make test``. The
trace runs of ``dv/trace`` are run by ``make targets`` and also as a suite
of ``make test``. The Verification document says what each test checks.

.. list-table:: Findings
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - A load committing once per cycle used the single value port of its
       half-bank for both the read and the write of every update, so only
       half of the updates trained and its own lookups lost the port.
     - Serious
     - Separate read and write ports on every array. An update whose line
       an older update in flight supplies takes it by forwarding.
     - ``f11_hot_line``, unit ``hot_load``
   * - F2
     - Two updates of one line issued in consecutive cycles. The second read
       its counters at histories taken before the first one's write and
       trained the wrong counter.
     - Serious
     - Counters are read in S2 at the histories resolved by line forwarding,
       updated in S3 with forwarding by row and written in S4.
     - unit ``back_to_back``
   * - F3
     - Three lookups of one thread in one cycle used counter copies 0 to 2,
       leaving none for that thread's training.
     - Serious
     - A fourth read copy of every counter array serves training.
     - ``f3_same_thread_three_lookups``
   * - F4
     - Both threads looked up one PC in one cycle in shared mode. A shared
       read fed thread 0's value to thread 1.
     - Serious (isolation)
     - Only lookups of one thread with equal domain, set and tag share a
       read. Threads read their own copies of the arrays.
     - ``f4_same_pc_both_threads_shared``
   * - F5
     - Thread 0 alone in partitioned mode set both NRU bits of its ways. The
       reset of the NRU bits waited for ways 2 and 3, so the set was frozen.
     - Serious
     - NRU bits are set and cleared within the requester's allowed ways.
     - unit ``victims_partitioned`` and ``victims_shared``,
       ``train_miss_stream_one_set``
   * - F6
     - A streaming thread 1 held 24 entries of the shared VPQ pool and
       thread 0 lost a fifth of its predictions.
     - Serious
     - Each thread takes at most 16 pool entries.
     - ``make targets``, isolation run in partitioned mode
   * - F7
     - 48 loads of one thread committed in 24 cycles overflowed a 16-entry
       training queue.
     - Serious
     - A thread holds at most 32 entries. A two-entry input stage, from
       which the oldest update can issue directly, lets 32 entries committed
       at two per cycle drain with no drop.
     - unit ``burst`` and ``burst_withheld``,
       ``train_drain_full_vpq_partitioned``,
       ``train_drain_full_vpq_shared``
   * - F8
     - Thread 1 reallocated a way at the cycle in which thread 0's update of
       the old line read it, and thread 0's value was written into thread 1's
       line.
     - Serious (isolation)
     - Forwarding covers every older operation whose write lands in or after
       the cycle of the younger operation's read.
     - unit ``two_threads_partitioned`` and ``two_threads_shared``
   * - F9
     - After a reset, a predicted load wrote back a different value, found no
       entry and was ignored. A stale commit could free a live entry.
     - Serious
     - Commits carry the ROB id and are checked. A consumed writeback that
       finds no entry is reported as a mispredict.
     - ``f9_reset_in_flight``, ``reset_alone_mid_traffic``
   * - F10
     - In shared mode, urgent training of a streaming thread took read ports
       from the other thread's lookups.
     - Serious
     - Writes take no read port and each thread has its own read copy, so
       neither lookups nor training of one thread can take a port of the
       other.
     - ``make targets``, isolation run with caps
   * - F11
     - A line written every cycle was always torn between its meta read and
       its value read, so the hottest load never predicted.
     - Serious
     - A lookup takes one snapshot of its line, replaced by a write that
       lands in C0 or C1.
     - ``f11_hot_line``
   * - M1
     - After a switch from the 5-bit to the 4-bit profile, training kept
       decrementing from 31.
     - Minor
     - Training clamps its counter reads to the profile.
     - unit ``profile_switch``, ``mode_profile_switch``
   * - M2
     - The full block is past the 40,000 cells of one layout.
     - Minor
     - Layout runs at ``HlvCfgLayout``, one unit at a time, because the
       block is past that limit even there.
     - ``make synth`` at full size, ``make pnr`` of each unit at
       ``HlvCfgLayout``
   * - R1
     - The block was reset while the core ran. A mispredicted load wrote
       back during the reset and was neither compared nor reported.
     - Serious
     - ``ready_o`` is low during reset. The core treats as mispredicted every
       consumed prediction written back while ``ready_o`` is low or in the
       cycle before it fell.
     - ``random_partitioned`` and ``random_shared`` (consumed writebacks
       during a reset under traffic), ``f9_reset_in_flight``
   * - R2
     - In shared mode a streaming thread took all 32 pool entries and left
       the other thread 16.
     - Serious
     - The limit of 16 pool entries per thread applies in both sharing
       modes, so the VPQ is split 32 and 32.
     - ``vpq_shared_pool_limit``
   * - R3
     - A thread at its global occupancy cap with no line in a set could never
       allocate there, so its loads in that set never trained.
     - Serious
     - The cap limits the ways of one set that a thread may hold, so a
       thread at its cap always has a line of its own in the set.
     - unit ``caps_refusal``, ``train_caps_and_refusals``
   * - R4
     - In shared mode a streaming thread's lookups took read ports from the
       other thread's lookups and training, past the 5-point limit and the
       training target.
     - Serious
     - Each thread has its own read copy of the meta and value arrays.
     - ``f4_same_pc_both_threads_shared``, ``random_shared``, the
       throughput and isolation runs of ``make targets`` in shared mode
   * - R5
     - Software returned to shared mode before the partition walk ended, so
       one load could match two lines.
     - Serious
     - A return to shared mode written within three cycles of the change to
       partitioned mode is held pending until the partition clear has
       landed. The partition walk of the first design is gone, because the
       clear now needs no array port.
     - ``mode_sharing_round_trip``,
       ``v3_partition_with_allocations_in_flight``,
       ``mode_partition_during_walk``
   * - T1
     - A load committing every cycle was looked up every cycle too. Lookups
       beat non-urgent updates, so the training queue sat at the urgent
       level and urgent updates took the read port from 1,994 of 2,000
       lookups. The load was never predicted.
     - Serious
     - An update of the same line as the previous update of its thread,
       issued in the cycle before, takes the line from it and needs no read
       port.
     - ``f11_hot_line``, unit ``hot_load``
   * - T2
     - In a four-load loop, each update met a lookup of the same load in the
       same cycle, and 19,948 of 20,000 lookups got a bank conflict.
     - Serious
     - An update shares the reads of a winning lookup of the same line of
       its thread.
     - unit ``ride``, ``make targets``, isolation runs in partitioned mode
   * - T3
     - A load written back, then written back again in its commit cycle,
       was trained by the RTL but counted as a protocol error by the
       reference model. The specification did not say which writeback a
       commit sees.
     - Minor
     - A commit sees only the writebacks of earlier cycles, and its update
       carries the value stored before its cycle (Commit). The reference
       model now checks commits before the writebacks of the same cycle.
     - ``protocol_errors`` (seed 2)
   * - V1
     - An update of domain 5 issued before the invalidation command chose an
       invalid way. The walk passed the set before the write landed, so a
       valid domain 5 line survived the walk and a reused domain 5 hit it. A
       hit update landing in the cycle that the walk read the row was missed
       too.
     - Serious (isolation)
     - Walk operations keep forwarding from every older operation in flight,
       and an update whose domain is in the active or pending mask at its
       write stage is dropped as suppressed.
     - ``v1_update_before_inval``, ``walk_after_allocation``
   * - V2
     - Both threads missed in one set in consecutive cycles. Thread 1 chose
       its victim before thread 0's flop change landed and chose the same
       invalid way, so thread 0's new line was lost although another way was
       free, and occupancy drifted.
     - Minor
     - ``hlv_alloc`` holds each chosen victim until its write lands and
       removes it from the other thread's candidates. When both threads ask
       in one cycle, the favourite chooses first.
     - ``v2_alloc_same_set_same_cycle``, ``v2_alloc_same_set_consecutive``
   * - V3
     - A thread 0 allocation of way 2, chosen in shared mode, landed one
       cycle after a one-cycle partition clear, which left a line outside its
       owner's half. Back in shared mode two ways hit for one load.
     - Minor
     - The clear lands in the third cycle after the mode change, after every
       write of an update issued under shared mode, and a return to shared
       mode waits for it.
     - ``v3_partition_with_allocations_in_flight``,
       ``mode_sharing_round_trip``
   * - V4
     - With line ownership in flops, the meta rows were no longer cleared
       after reset. The first allocation read an X generation, and a netlist
       started from X never left X.
     - Minor
     - The initialization sweep still clears every meta row of both copies,
       beside the counter rows.
     - gate-level simulation from X (``make gls``)
   * - W1
     - A lookup group won its ports and an update of the same line shared its
       reads. The group was then killed by a flush (or suppressed, or refused
       a VPQ entry) and skipped its reads, so the sharing update had no line.
     - Serious
     - A group that wins its ports reads its meta and, on a hit, its value
       row, whatever happens to it afterwards.
     - ``w1_shared_read_of_stopped_group``, ``lookup_ports_before_checks``
   * - W2
     - An update followed its predecessor on the same set, tag and domain,
       but the predecessor's lookup had named a way and its own had not, so
       it took values of a line that was not its own. A named update whose
       line turned out stale skipped its read, and its follower had no line.
     - Serious
     - A follower needs the same lookup outcome as its predecessor, and an
       update that names a way reads that way's row even when it is stale.
     - ``w2_follower_other_outcome``, ``w2_stale_then_follower``
   * - W3
     - An invalidation command written during the initialization sweep
       started a walk while the sweep held every array port, so the start
       cycle of the walk and its bound were not defined.
     - Minor
     - A walk starts only when no walk runs and the sweep has ended.
     - ``w3_inval_during_sweep``
   * - W4
     - The arbiter granted a lookup group in its second step against the
       urgent walk, let an update share its reads, and then took the port
       away for an urgent update in its fourth step, so the sharing update
       rode a read that never happened.
     - Serious
     - The second step is a trial that takes no port. Lookup groups are
       granted once, against the ports taken by the walk and by urgent
       updates that do not share.
     - ``urgent_walk_meets_urgent_update``, ``random_shared_contention``

Selective-replay engine
-----------------------

The plan of the selective-replay engine was reviewed in the same way before
its RTL was written, and its findings R1 to R14 below are numbered within
this section. The specification written from the fixed plan changed it in a
few places (the drop rule of verdicts, the barrier's keep term, rule C9, the
two-stage select and a token table without destinations), and that revision
was reviewed again before the units were integrated, which found E1 to E8.
The engine's proofs found E9, and a review of its fix found E10. A review
of the specification with both fixes found E11 to E15. E11 changed the
predictor as well, and its test is a top-level test of ``dv/tests``. The
barrier rule that keeps a verdict of a load outside the window from moving
the barrier was reviewed twice before its RTL was finished, which found E16
to E20. Two more cases of that review need a core that gives a verdict
after its load commits, which rule C2 forbids and the engine cannot see,
and they are listed as known issues in the README.
A name in the last column is a test of ``dv/replay/tests_directed.list`` or
``dv/replay/tests.list``, run by ``dv/replay/run.sh`` in ``make test``.

.. list-table:: Findings of the engine's reviews
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A consumer of a predicted load issued and was then squashed by a
       flush. The load's mispredict still marked the squashed entry
       pending, so the barrier never dropped, and a flush meeting a verdict
       in flight freed its token twice.
     - Serious
     - A valid bit per entry, cleared by the flush, gates every mark,
       selection and acceptance. Verdict stages carry thread and ROB id and
       are dropped when squashed. Tokens are freed only through their live
       bit.
     - ``r1_squashed_consumer``, ``meet_flush_verdict_match``
   * - R2
     - A replayed producer fed a store whose data a younger load had taken
       by forwarding. The load and its consumers had empty vectors and
       committed the old data.
     - Serious
     - Rule C6: a replayed store is a new store execution for memory
       ordering, and a replayed branch resolves again.
     - ``r2_replayed_store``, ``random_both`` (the core model flushes the
       loads that C6 names)
   * - R3
     - A load whose address came from a mispredicted value loaded a value
       equal to its prediction by chance. Its correct verdict freed its
       token, and its consumer lost the dependence before the load's
       replay loaded another value.
     - Serious
     - A verdict of a pending load is dropped and its token stays live.
       Void executions give no verdict. A verdict whose token is already
       freed is dropped as an event.
     - ``r3_pending_load_verdict``
   * - R4
     - The engine was reset in mid-replay while the core ran on, so pending
       bits and the barrier were lost and dependents committed wrong values.
     - Serious
     - Rule C8, which E2 made stricter.
     - ``r4_reset_mid_replay``, ``random_reset``
   * - R5
     - A predicted load and its dependent committed in the verdict cycle,
       before the barrier rose. A replay accepted in the cycle of a new
       selection counted that selection as the re-execution.
     - Serious
     - Rule C2 (commit no earlier than the cycle after the verdict) and
       rule C3 (every execution selected up to the acceptance is void; the
       acceptance wins over a same-cycle issue report).
     - ``r5_accept_wins_over_issue``, ``meet_accept_and_issue``
   * - R6
     - A consumer selected in the match cycle escaped both the match and the
       stale check.
     - Minor
     - The match counts the selections of its own cycle.
     - ``r6_select_in_match_cycle``, ``meet_match_and_issue``
   * - R7
     - The credit showed 4 in two cycles before the first cycle's grants
       were counted, so the last four marked loads got no token.
     - Minor
     - The credit of a cycle counts every grant and free of the previous
       cycle.
     - ``r7_credit_after_grants``, ``meet_token_freed_and_granted``
   * - R8
     - An instruction that read only a load's prediction was replayed after
       the mispredict of a load that fed the first load's address, so
       "only value-dependent instructions" was wrong as worded.
     - Minor
     - The claim is dependence through registers on a load that was
       mispredicted or replayed.
     - ``r8_dependence_through_registers``
   * - R9
     - All four slots showed thread 0 while the core held them not ready,
       so thread 1 waited.
     - Minor
     - Slots are picked afresh every cycle, and each thread with candidates
       gets a slot.
     - ``r9_threads_take_turns``, ``hold_both_threads``
   * - R10
     - After ROB wrap-around, consumers with low indices were always picked
       ahead of their producer with a high index.
     - Minor
     - Oldest first from the barrier.
     - ``r10_oldest_first_after_wrap``
   * - R11
     - The dispatch read split over two cycles let the next group read a
       register before the previous group's write.
     - Minor
     - Vectors are read and bypassed in the dispatch cycle. The table write
       of a vector may land a cycle later, and every reader merges it.
     - ``r11_dispatch_bypass``, ``meet_issue_after_dispatch``
   * - R12
     - An eliminated move reported as a destination cleared the state of
       the register it shares.
     - Minor
     - Rule C7: a reported destination is newly allocated.
     - ``r12_no_destination``
   * - R13
     - The predictor's mispredict report names only the oldest mispredict of
       a thread, so wired to the verdict port it would never free tokens.
     - Minor
     - The core compares values and gives a verdict for every execution.
     - ``r13_verdict_every_execution``
   * - R14
     - Withdrawing a request in the flush cycle put a path from the flush
       through an age compare to the request outputs.
     - Minor
     - The core ignores a request of a squashed entry in the flush cycle,
       and the engine withdraws it in the next cycle.
     - ``r14_request_withdrawn_after_flush``
   * - E1
     - A barrier held the id of its mispredicted load after the load
       committed. With 256 instructions in flight, a flush at the id 256
       younger "squashed" the barrier by the wrap-bit compare and a pending
       consumer committed.
     - Serious
     - The barrier holds the id after the load, and nothing at or younger
       than it commits.
     - ``barrier_full_window``
   * - E2
     - A load's mispredict marked a consumer, the load committed, and the
       engine was reset. Rule C8 flushed after the oldest uncommitted
       predicted load, which no longer existed, and the consumer committed.
     - Serious
     - Rule C8: the core squashes every uncommitted instruction when
       ``ready_o`` falls and dispatches nothing until it rises.
     - ``r4_reset_mid_replay``, ``random_reset``
   * - E3
     - Register vectors and issued bits kept their values over a reset. A
       register reallocated while the engine was in reset was marked stale
       by a later match and never cleared, so its readers replayed forever.
     - Serious
     - Reset clears every register's vector, own token, issued and stale
       bits.
     - ``reset_clears_registers``
   * - E4
     - A squashed load's execution gave a verdict after the flush, when its
       ROB id had been reused by a new predicted load, and freed the new
       load's token.
     - Serious
     - Rule C9: an execution of a squashed instruction gives no verdict
       after the flush cycle.
     - ``random_flushes`` (the core model follows the rule)
   * - E5
     - The architecture described the barrier's keep term as a registered OR
       of the pending bits, which would drop the barrier one cycle early.
     - Minor
     - The keep term is the OR of the pending flops.
     - ``latency_barrier``, ``random_both``
   * - E6
     - Instructions dispatched while ``ready_o`` was low, and predicted loads
       that survived rule C8, raised protocol errors after the reset.
     - Minor
     - Rule C8 as in E2.
     - ``random_reset``
   * - E7
     - With five pending entries in each of four groups, one range per cycle
       gave 4, 1, 4, 1 requests.
     - Minor
     - Stage 1 picks the first two ranges.
     - ``rate_requests_two_ranges``
   * - E8
     - A load's counted verdict, its commit and the reuse of its ROB index
       in one cycle counted a protocol error.
     - Minor
     - No ``ERR_OVERWRITE`` when a counted verdict or the flush of the cycle
       frees the token.
     - ``meet_reuse_index_verdict_cycle``
   * - E9
     - With 256 instructions in flight, the barrier at the oldest and the
       youngest mispredicting, the raising id (the youngest plus one) had
       the barrier's index and the other wrap bit. The age compare ordered
       the two neither way, the raising id was taken, and pending entries
       fell behind the barrier.
     - Major
     - The kept barrier wins a tie of index, because a raising id lies one
       past a load in flight.
     - ``barrier_tie_full_window``, proof ``replay_barrier``
   * - E10
     - With 256 instructions in flight, a flush from one past the youngest
       squashed the oldest entry, whose id has the flush's index and the
       other wrap bit. It dropped a kept barrier and the oldest entry's
       pending bit, and it dropped a verdict of the oldest load in the same
       cycle, so wrong results could commit.
     - Major
     - An id with the flush's index and the other wrap bit is not squashed.
       Rule C4 orders an id against the barrier in the same way.
     - ``flush_tie_full_window``, ``flush_tie_verdict_oldest``
   * - E11
     - ``hlv_top`` squashed an id that was not older than the flush. With 256
       instructions in flight, a flush from one past the youngest freed the
       oldest load's VPQ entry, so its commit failed its check, counted a
       protocol error and did not train. The engine kept the same load.
     - Major
     - ``hlv_top`` squashes by the engine's rule (ROB age): an id with the
       flush's index and the other wrap bit is older and stays.
     - ``flush_one_past_full_window`` (top-level)
   * - E12
     - At a reduced configuration the barrier's id, the load's id plus one
       "with the carry into the wrap bit", could be read as setting an
       unused upper bit of the port.
     - Minor
     - The sum is taken modulo 2\ :sup:`RobIndexBits + 1`, and unused bits
       stay zero.
     - Proof ``replay_barrier`` at ``HlvReplayCfgFormal``, whose ids wrap
       every 16
   * - E13
     - The select note promised the oldest entry one cycle of two only while
       its thread had priority, which alternates, so C5's premise did not
       follow from it.
     - Minor
     - The note gives one of every two consecutive cycles whatever the
       priority, and C5 names the acceptance that the bound proof assumes.
     - Proofs ``replay_select_order`` and ``replay_select_bound``
   * - E14
     - No rule said when the core flushes after a refetch report. A core
       that flushed in *v* + 3 could commit a consumer of the prediction
       after the barrier dropped, because the load had no token.
     - Major
     - Rule C10: the core flushes in the cycle of the report.
     - ``random_modes``, whose core flushes in the report's cycle and
       checks the value of every committed instruction
   * - E15
     - A mispredict with the other wrap bit of an entry that had a token
       gave a refetch report by the outcome table but none by the text of
       the refetch report.
     - Minor
     - The report is defined as the last row of the outcome table.
     - ``verdict_other_wrap_had_token``
   * - E16
     - A refetch report of a load outside the window made a core that
       follows rule C10 flush from an id outside the span of its
       instructions. The flush squashed the barrier but not every pending
       entry, so a pending entry could commit.
     - Serious
     - Rule C10: the core flushes only after a reported load that is in
       flight. A report of a load that is not in flight follows a protocol
       error of the core and asks for nothing.
     - ``barrier_outside_window``, whose core presents no flush and checks
       the request and the barrier
   * - E17
     - A mispredict of a load outside the window took the refetch report
       from a load in flight without a token in the same cycle, because the
       age compare placed it older, so the load's consumer committed with
       the predicted value.
     - Serious
     - The report takes the loads held in the window first.
     - ``refetch_window_first``
   * - E18
     - A second verdict of a load that had committed, with its entry still
       valid, raised the barrier behind every instruction in flight. After
       256 more dispatches a new raising id compared older than it, and a
       pending entry could commit.
     - Serious
     - Only a mispredict that finds a live token of its load raises the
       barrier. Rule C2 states that a load gives no verdict after it
       commits.
     - ``late_verdict_freed_token``, ``no_token_no_barrier``
   * - E19
     - The rule that a report of a load not in flight asks for no flush was
       written in the refetch report section, while rule C10 still asked the
       core to flush after every report.
     - Minor
     - Rule C10 carries the condition, and the sentence was removed.
     - ``barrier_outside_window``
   * - E20
     - A mispredict that found no token kept the barrier through its match
       cycle, although it marks nothing, so a stream of verdicts outside the
       window could hold the barrier up.
     - Minor
     - The keep term counts only a mispredict that found a live token.
     - ``keep_needs_token``

Unit timing model
-----------------

The layout is signed off unit by unit against boundary budgets. The units
were first timed from their own clock pins, while the budgets assumed clock
trees of 175 ps for flops and 350 ps for macros, so the units with shorter
trees missed setup on their inputs and those with longer trees missed hold.
The model was changed to a balanced block clock tree, with every unit timed
from a reference register, and the change was reviewed by working concrete
cases through it before any unit was laid out against it. The review found
L1 to L7, and the first layouts against the changed model found L8. The fix
of L8 was reviewed the same way, by cases worked through small netlists,
which found L9 to L11. The layouts against the fixed model found L12 and
L13. The fix of L13, hold times placed from the fast-corner margins of the
synthesized block, was reviewed the same way before any unit was laid out
against it, and the review found L14 to L21. The first layouts against it
found L22. ``make budget`` and ``make pnr`` are the runs that cover them.

.. list-table:: Findings of the unit timing model
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - A unit output that drives a block port was given the port's time
       plus half a crossing (790 ps for a 750 ps port, 1,540 ps for the APB
       read data), so the unit could pass with its output 40 ps late.
     - Serious
     - An output that a block port loads takes the slack of its path
       without a crossing, and ``make budget`` fails when a written time is
       later than the block port it drives.
     - ``make budget``
   * - L2
     - The unit SDC put no load on an output and no driver on an input, so
       a wire between two units was in no check. 8.7 fF on
       ``hlv_replay_window`` ``pending_o[20]`` took 17 ps of its slack.
     - Serious
     - The units are taken to abut. Every unit input is driven by a
       ``BUFx2`` and every output carries 3 fF.
     - ``make pnr``
   * - L3
     - An output that only block ports load had to hold only until 75 ps
       before the reference register at both corners. At the fast corner,
       where the tree is about 35% faster, that is 36 to 49 ps after the
       block's clock pin, short of the 100 ps that the port promises.
     - Serious
     - Every output holds for 40 ps after its flops clock, except an output
       that a block input reaches through logic alone (L8, L10).
     - ``make pnr``
   * - L4
     - Two units whose trees line up at the slow corner speed up by
       different factors (0.63 and 0.71 were measured), so at the fast
       corner their reference registers differ by up to 18 ps, more than
       the hold split between driver and receiver left.
     - Serious
     - The receiver assumes a hold of 20 ps after its flops clock, 20 ps
       less than the driver holds, and the check asks for 20 ps of setup
       slack at the fast corner.
     - ``make pnr``
   * - L5
     - ``hlv_train_lane`` and ``hlv_train_queue`` were laid out with the
       parameters of thread 0 only, while the thread number changes their
       logic, so the netlists of thread 1 (about 15,000 cells) were in no
       layout.
     - Serious
     - ``make pnr`` lays out both units once more with the parameters of
       thread 1.
     - ``make pnr``
   * - L6
     - An input missing from the budget's list of block-facing ports took
       the hold time between units, 115 ps later than a block port may
       change.
     - Serious
     - The budget lists the inputs that only unit flops drive, and every
       other input takes the block's hold time (L8 and L9 narrow the list).
     - ``make budget``, ``make pnr``
   * - L7
     - The flops of the walk wait counter in ``hlv_train``, outside every
       unit, were clocked at 0 ps in the budget, against 175 ps for all
       others.
     - Minor
     - The budget clocks every flop of the block by the balanced tree. The
       counter is in no unit layout (see the README's known issues).
     - ``make budget``
   * - L8
     - An output that a block input reaches through logic inside the unit
       must still hold for 40 ps after the flops clock, 190 ps after the
       input may change, so the unit must pad the path through it.
       ``hlv_validate`` passes ``wb_req_i`` to its outputs this way and misses
       hold at BC by 65.6 ps after its repair.
     - Serious
     - ``make budget`` marks every unit port bit that a block input reaches
       through logic alone, from its earliest arrival with every block input
       but the reset given a time far before the clock edge. Such an output
       holds only as long as the block inputs, and every input it drives
       takes the block's hold time, so the receiver pads the path ahead of
       its own flops. Outputs into ``hlv_table`` keep the hold between
       units and are padded by their driver, because the table's inputs run
       straight to macro pins across its array (and see L12).
     - ``make budget``, ``make pnr`` (``hlv_validate``)
   * - L9
     - A unit placed once per thread has one hold class per port bit. Where a
       block input reaches an output in one instance only, the output holds
       only as long as the block inputs, and a receiver of the other
       instance that it drives through logic outside the units still assumed
       the hold between units, which no check saw.
     - Serious
     - An input holds for the budget between units only when every unit
       output that drives it, directly or through logic outside the units,
       holds for it too, in every instance. ``make budget`` also fails when a
       receiver on the same net assumes a longer hold than its driver gives.
     - ``make budget``
   * - L10
     - An output that a block input reaches and that drives a block output
       port is checked against the block's hold time from the reference
       register, taken at 250 ps at both corners. Its paths from the unit's
       own flops change at the fast corner's tree delay plus one
       clock-to-output delay after the block's clock pin, which no check
       compares with the 100 ps of the block port.
     - Minor
     - None. The flop paths clear the 100 ps unless the fast corner's tree
       up to the unit's flops is shorter than about 70 ps. It is listed in
       the README's known issues.
     - None
   * - L11
     - A unit placed once per thread can take an input that a block input
       reaches in one instance into an output that holds for the budget
       between units, through a path that a constant blocks in the other.
       The layout then pads that path by 190 ps, as before the fix of L8.
     - Minor
     - None. It costs hold buffers only, and a layout that cannot pad it
       fails hold in ``make pnr``.
     - ``make pnr``
   * - L12
     - A bit that a block input reaches and that crosses late in the cycle
       leaves its receiver too little time for the delay chain that its
       hold needs, about 180 ps at BC, which takes about 350 ps at WC.
       ``hlv_replay_window`` took ``lookup_i`` at 2,577 ps and ``vector_i``
       at about 2,300 ps, ``hlv_replay_ctx`` took ``events_i`` at about
       2,565 ps, and ``hlv_train_walk`` took ``issue_i`` late, and all three
       missed hold, by up to 157 ps.
     - Serious
     - The driver pads an output that a block input reaches, and holds it
       for the budget between units, when its time leaves its receivers less
       than 350 ps of slack. An input driven through logic outside the units
       holds for that budget when every unit output that drives it does and
       no block input reaches it by another way. The budget still places
       such a bit by its maximum delays alone, and counts the delay of the
       block input as time of the unit that passes it on.
     - ``make budget``, ``make pnr``
   * - L13
     - The fix of L12 still takes a bit that a block input reaches to change
       at 100 ps, whatever logic lies before it, so a chain through several
       units asks for the full hold chain of about 190 ps at BC at one
       crossing. ``hlv_vpq`` had to hold ``view_o``, its read mux selected by
       the index that ``hlv_validate`` passes from ``wb_req_i``, until
       290 ps and missed BC hold by 73.6 ps, and ``hlv_validate`` missed by
       43.1 ps from ``view_i[226]`` to ``wb_o[215]``. In the synthesized block
       the mux output arrives at 177 ps at the earliest and meets hold with
       6 ps to spare.
     - Serious
     - ``make budget`` times the synthesized block at BC with the block
       inputs at 100 ps and no crossing charge (``syn/budget_hold.tcl``), and
       gives every reached bit a hold time from its earliest arrival *a* and
       the earliest change *r* that the paths after it tolerate. With
       *a* - *r* of 20 ps or more the time lies halfway, and otherwise the
       receiver pads, or the driver where the receiver lacks the setup
       slack or is ``hlv_table``. The receiver takes the bit 20 ps earlier.
     - ``make budget``, ``make pnr`` (``hlv_vpq``, ``hlv_validate``)
   * - L14
     - The 20 ps spread is charged at every crossing. A unit that passes a
       reached bit straight through, between two bits placed halfway, must
       delay it by its synthesized delay plus 20 ps, although the spread
       applies once per path, at the capturing unit. With 10 ps of setup
       slack on that arc the unit cannot pad, where the rule of L12 asked it
       for nothing.
     - Serious
     - None. A feedthrough's two port buffers give most of the 20 ps at BC,
       and a unit that cannot pad fails hold in ``make pnr``. Charging the
       spread only on paths into the unit's own flops needs a per-input
       analysis of the unit's fanout, which is not built.
     - ``make pnr``
   * - L15
     - A receiver time clamped to 100 ps, from a hold time between 100 and
       120 ps, would fail a net check that asks for 20 ps between driver and
       receiver.
     - Serious
     - The net check accepts a receiver time of the larger of 100 ps and the
       driver's hold time less 20 ps, which is safe because nothing changes
       before a block input.
     - ``make budget``
   * - L16
     - Where the receiver of a net driven by a block input lacks setup
       slack, the rule names the driver to pad, but the driver is the block
       port, so no one pads and the receiver assumes a later change than the
       port promises.
     - Serious
     - A bit that a block input or logic outside the units drives into a
       unit keeps 100 ps, so its receiver pads.
     - ``make budget``
   * - L17
     - The hold formulas of the review text take every unit from a
       reference at 250 ps, while ``hlv_table`` is timed from a macro at
       310 ps.
     - Serious
     - None needed in the flow. ``syn/constraint.sdc`` subtracts the unit's
       own reference time, 310 ps in ``hlv_table``, from every hold time.
     - ``make pnr`` (``hlv_table``)
   * - L18
     - At BC the macro lag of 60 ps shrinks with the rest of the tree, so a
       bit that ``hlv_table`` drives can change about 20 ps earlier against
       the flops of its receiver than the 18 ps spread allows.
     - Minor
     - None. The table's outputs are macro read data, which change 218 ps
       after the macro clock in the macros' timing model at both corners,
       far after the 290 ps that they must hold for. This is listed with the
       clock insertion in the README's known issues.
     - None
   * - L19
     - Logic outside the units between two units is in no layout and under
       no check, so a hold time that credits its synthesized delay can be
       met in synthesis only.
     - Serious
     - A bit driven into a unit through logic outside the units keeps
       100 ps (L16), so no delay outside the units is credited. The logic
       itself stays in no layout (README's known issues).
     - ``make budget``
   * - L20
     - Clamping a hold time at 290 ps leaves a receiver whose paths need a
       later change, a macro pin of ``hlv_table``, with a negative margin
       that it cannot pad. The macros clock at 310 ps and hold their inputs
       for 50 ps, so even a bit that only flops drive, held to 290 ps by the
       budget between units, asks the table for about 90 ps of padding.
     - Serious
     - Hold times are not clamped above, except for a bit that another
       instance holds for the budget between units, which holds no longer
       than 290 ps. Every bit that a unit drives into ``hlv_table``, held
       or reached, is held by its driver until the table's paths no longer
       need it, 20 ps past the earliest change they tolerate.
     - ``make budget``, ``make pnr`` (``hlv_table``)
   * - L21
     - The rule did not say which members of a group give *a* and *r*, or
       which receiver's slack decides the padding side, and the driver's own
       setup slack is never checked when it pads.
     - Minor
     - *a* and *r* are taken over every member of the group, and the
       receiver pads only when every member has the slack. The driver's
       slack is not checked, and a driver that cannot pad fails hold in
       ``make pnr``.
     - ``make pnr``
   * - L22
     - The fix of L16 gives every bit driven through logic outside the units
       100 ps, which undoes the fix of L12 for them. ``hlv_train_walk`` takes
       ``issue_i`` through the issue logic of ``hlv_train`` at 2,409 ps, and
       it missed BC hold by 55.8 ps on ``s1_valid_q``, with no setup slack
       left for the chain.
     - Serious
     - Where only unit outputs drive that logic and the receiver lacks the
       setup slack for the chain, or is ``hlv_table``, those outputs hold
       until the receiver's paths no longer need the bit, and the receiver
       takes it to change 20 ps before the earliest of them.
     - ``make budget``, ``make pnr`` (``hlv_train_walk``)
