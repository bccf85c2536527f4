# Houilles-LVP

Houilles-LVP is a load value predictor for a two-thread RV64 core. Its table
holds 1,024 tagged lines in 256 sets of 4 ways. A line keeps the last four
64-bit values of one load with a 10-bit outcome history per value, and each
thread has separate SAg confidence counters. A line also carries its owner
thread and a 6-bit software domain, and a lookup matches a line only when
both equal those of the request, so no thread or domain gets a prediction
from another's data.

Rename sends three lookups per cycle and receives a predicted value, or the
reason why none was given, three cycles later. The load pipes send three
writebacks per cycle, and the block reports the oldest mispredicted load of
each thread one cycle later. The ROB commits two loads per cycle, and only
committed loads train the table. The core-side ports have no backpressure.
The block runs on one clock at 400 MHz on ASAP7 with one active-low
asynchronous reset.

This is release 1.1. It contains the predictor of release 1.0 and the first
companion block, the selective-replay engine `hlv_replay_top` (see the
section Selective-replay engine), each usable alone. Release 1.1 changes one
rule of the predictor: a flush no longer squashes an id with the flush's
index and the other wrap bit, which a core with 256 instructions in flight
gives when it flushes from one past the youngest (interface specification,
ROB age). Both blocks pass `make ci`, `make synth` at 400 MHz with positive
slack and `make gls`. The units are laid out against boundary budgets in
which the input and output delays of every unit boundary add up to the
clock period under a balanced block clock tree (see Layout), and `make pnr`
fails (see Known issues). The second
companion block, a memory-dependence predictor, is not built yet (see Known
issues), and no known issue is a data corruption or a hang while the core
keeps to the protocol of the interface specification.

```
 lookups x3 responses x3  commits x2  flushes x2   writebacks x3 mispredicts x2
    |           ^            |           |             |              ^
+---v-----------+----+    +--v-----------v------+   +--v--------------+-------+
| hlv_lookup         |    | hlv_vpq             |   | hlv_validate            |
|  hash, admission,  |--->|  64 entries,        |<->|  64-bit compares,       |
|  snapshot, match,  |    |  32 per thread      |   |  oldest mispredict      |
|  response          |    +----------+----------+   +-------------------------+
| hlv_lookup_arb     |               | committed loads
|  half-bank ports   |               v
+-+-----+---------+--+    +----------v----------+        +--------------------+
  |     |         ^       | hlv_train           |        | hlv_alloc          |
  | +---v-------+ |       |  input stages,      |<------>|  line valid,       |
  | | hlv_conf  | +-------|  16-entry queues,   | victim |  owner and NRU     |
  | |  counters,|  lane   |  lanes: thread 0,   | flops  |  flops, caps,      |
  | |  maximum, |  grants |  thread 1, walk     |        |  occupancy         |
  | |  threshold|         +----------+----------+        +--------------------+
  | +---+-------+                    |                    line flops are read
  |     |                            |                    by hlv_lookup too
+-v-----v----------------------------v----------------------------------------+
| hlv_table   meta and values, one copy per thread    192 fakeregfile_64x64   |
|             counters per thread, 4 read copies       32 fakeregfile_128x64  |
+-----------------------------------------------------------------------------+
+-----------------------------------------------------------------------+
| hlv_ctx   APB4 registers, modes, event counters, invalidation walk,   |<-APB4
|           initialization sweep                                        |
+-----------------------------------------------------------------------+
```

A lookup is hashed and given a VPQ entry in `hlv_lookup`, whose arbiter
(`hlv_lookup_arb`) assigns the half-bank read ports. It reads the meta and
value words of its thread's copy in `hlv_table`, matches them against the
line flops of `hlv_alloc`, and takes its confidence from `hlv_conf`. A
writeback is compared in `hlv_validate` with the prediction held in its VPQ
entry. A commit moves the entry into its thread's training queue in
`hlv_train`, where a lane updates the line by read-modify-write and asks
`hlv_alloc` for a victim when the load has no line. A flush frees the VPQ
entries of its thread and also stops that thread's lookups in flight.
`hlv_ctx` holds the modes that the other units read, the event counters, the
invalidation walk, which the walk lane of `hlv_train` carries out, and the
sweep that clears the arrays after reset.

## Features

- Tagged SAg last-four-value prediction as in Burtscher and Zorn, "Exploring
  Last n Value Prediction", section 2. A value already held in a line is not
  duplicated. A new value enters the youngest slot and the oldest drops.
- Run-time modes set through APB4: off, last value or last four, the counter
  profile (4-bit counters with threshold 9 and penalty 3, or 5-bit counters
  with threshold 16 and penalty 16), and the sharing mode (static way
  partition, or shared ways with a per-thread cap on the ways held in one
  set).
- Three lookups, three writebacks, two commits and one flush per thread
  per cycle. A response comes three cycles after its request and a
  mispredict report one cycle after its writeback.
- Separate copies of the meta and value arrays for each thread, with the
  valid and owner bits of the lines in flops, so the two threads share no
  array port in either sharing mode.
- A 64-entry prediction queue (VPQ) split 32 and 32 between the threads,
  writeback and commit checks by ROB id, and per-thread flushes.
- Training at commit only, through two 16-entry queues and a five-stage
  read-modify-write pipeline with forwarding. A generation check drops
  updates to lines that have been reallocated.
- Domain invalidation by a walk that runs while lookups continue.
- APB4 registers, 19 event counters of 48 bits per thread, and the C header
  `sw/hlv_regs.h`.

The interface specification (`doc/interface.rst`) gives the ports, the
cycle behaviour and the register map in full. The microarchitecture is
described in `doc/architecture.rst`, the design review and the tests that
cover its findings in `doc/design_review.rst`, and the test plan, proofs and
coverage in `doc/verification.rst`.

## Configuration

Sizes are fields of the configuration struct `hlv_cfg_t` in `hlv_pkg`, which
you pass to `hlv_top` as the parameter `Cfg`. The request and response
structs are type parameters of `hlv_top` with defaults in `hlv_pkg`. A
replacement type must keep the fields named in the interface specification
with the same width.

| Field | `HlvCfgDefault` | `HlvCfgLayout` | `HlvCfgFormal` |
| --- | --- | --- | --- |
| `SetBits` (sets) | 8 (256) | 4 (16) | 2 (4) |
| `BankBits` (banks) | 3 (8) | 1 (2) | 1 (2) |
| `VpqPerThread`, `VpqReserved` | 32, 16 | 4, 2 | 4, 2 |
| `TrainQueueDepth`, `UrgentLevel` | 16, 12 | 4, 3 | 4, 3 |
| `UrgentWait`, `WalkWait` | 8, 8 | 8, 8 | 2, 2 |
| `CapReset` | 2 | 2 | 2 |

`HlvCfgDefault` is the product configuration. `HlvCfgLayout` is used for
layout and the gate-level simulation (through `syn/hlv_top_layout.sv`), and
`HlvCfgFormal` for the proofs.

After reset the block is disabled, in last-four mode with the 5-bit profile
and partitioned ways (`CTRL` = 0x4), and each thread may hold 2 ways of a set
in shared mode (`CAPS` = 0x202). Set `CTRL.ENABLE` to start predicting. The
arrays are not reset. For the first 128 cycles in which `ready_o` is high,
at every configuration, the block clears the lines and counters, and
lookups get the reason `initializing`.

## Ports

| Port | Dir | Width or type | Description |
| --- | --- | --- | --- |
| `clk_i` | in | 1 | Clock, 400 MHz |
| `rst_ni` | in | 1 | Asynchronous reset, active low, released synchronously |
| `ready_o` | out | 1 | Transfers are taken only while high |
| `lookup_req_i` | in | 3 x `hlv_lookup_req_t` | Thread, domain, PC and ROB id of a load at rename |
| `lookup_rsp_o` | out | 3 x `hlv_lookup_rsp_t` | Prediction or reason, VPQ index, three cycles after the request |
| `wb_req_i` | in | 3 x `hlv_wb_req_t` | Actual value of a load and whether it consumed the prediction |
| `mispredict_o` | out | 2 x `hlv_mispredict_t` | Oldest mispredicted writeback of each thread, one cycle later |
| `commit_req_i` | in | 2 x `hlv_commit_req_t` | Committed loads, port 0 older than port 1 within a thread |
| `flush_req_i` | in | 2 x `hlv_flush_req_t` | Squash of one thread from a ROB id on |
| `psel_i` to `pslverr_o` | | APB4 | Register port, 12-bit byte address, 32-bit data |

Lookups, writebacks, commits and flushes presented while `ready_o` is low
are ignored. An APB transfer presented then waits, because `pready_o`
follows `ready_o`.

## Selective-replay engine

`hlv_replay_top` lets the core recover from a value mispredict by
re-executing only the instructions that consumed the wrong value, directly
or through other results, instead of flushing everything younger than the
load. It follows the selective invalidation and parallel validation of
Moreno, "Using value prediction as a complexity-effective solution to
improve performance", section 3.2, items d to f. It is usable alone: its
ports carry instructions, physical registers and ROB ids, and any value
predictor can feed it.

Each thread has 16 tokens. A load that consumes a prediction takes a token
at dispatch, and every physical register carries a vector of the tokens its
value rests on. A mispredict verdict marks, in one step, every issued
instruction whose vector holds the load's token as pending and every
affected register as stale. The engine shows the pending instructions on
four request slots, oldest first from the commit barrier of their thread,
and the barrier holds back the commit of everything at or behind it until
they are replayed.

```
 dispatch x4   credits x2   issue reports x6   verdicts x3     flushes x2
     |             ^               |                |               |
+----v-------------+----+   +------v--------+  +----v---------------v-----+
| hlv_replay_token      |   | hlv_replay_   |  | hlv_replay_window        |
|  16 tokens per thread,|-->| rename        |<-|  2 x 256 entries, match, |
|  credits, verdict     |   |  512 registers|->|  flushes, acceptances    |
|  lookup, column clear |-->|  vectors,     |  | hlv_replay_verdict       |
+-----------------------+   |  stale bits   |  |  verdict pipeline,       |
                            +---------------+  |  barrier, refetch report |
                                               +----+-----------+---------+
+-----------------------+   pending bits, barriers  |           |
| hlv_replay_select     |<--------------------------+           v
|  two-stage choice,    |                            barriers x2, refetch x2
|  4 request slots      |--> requests x4 (valid, ready)
+-----------------------+
+-----------------------+
| hlv_replay_ctx        |<-- APB4
|  registers, counters  |
+-----------------------+
```

### Engine features

- Four dispatches, six issue reports and three verdicts per cycle, never
  stalled. The input vector of a dispatch is the OR of its sources'
  vectors, with bypass inside the group, so a chain of any length is
  covered in one step.
- Registered credits per thread, counting every grant and free of the
  previous cycle.
- A verdict is matched over the whole window in the cycle after it,
  including the selections of that cycle, and for a load with a token the
  commit barrier of its thread is up in that cycle.
- Four request slots with valid and ready, picked afresh every cycle,
  oldest first per thread from the barrier, each thread served in every
  cycle in which both have work. The first request of a verdict in cycle
  *v* comes in *v* + 3.
- Flushes, dropped verdicts of pending and freed loads, a refetch report
  for mispredicted loads that never had a token, sticky protocol error
  bits, and the modes enable and refetch-only.
- APB4 registers, 11 event counters of 48 bits per thread, and the C
  header `sw/hlv_replay_regs.h`.

The core must follow the rules C1 to C10 of the interface specification
(chapter "Selective-replay engine"), which also gives the ports, the cycle
behaviour, the registers and the outcome of every pair of transfers that
meet in one cycle. `doc/architecture.rst` describes the units, and
`doc/verification.rst` the reference model, the core model and the tests.

| Field of `hlv_replay_cfg_t` | `HlvReplayCfgDefault` | `HlvReplayCfgLayout` | `HlvReplayCfgFormal` |
| --- | --- | --- | --- |
| `RobIndexBits` (entries per thread) | 8 (256) | 5 (32) | 3 (8) |
| `PregBits` (registers) | 9 (512) | 6 (64) | 3 (8) |
| `Tokens` | 16 | 8 | 2 |
| `GroupBits` (select group) | 4 (16) | 3 (8) | 1 (2) |

After reset the engine is enabled (`CTRL` = 0x1) and every token is free.
The transaction structs are type parameters of `hlv_replay_top` with
defaults in `hlv_replay_pkg`, and its file list is `rtl/hlv_replay.f`.

### Engine results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Engine tests checked against the reference model and the end-to-end rule | all pass | Miss: of 82 directed and 9 random runs, 90 pass and `unordered_barrier_kept_circle` fails (see Known issues) | `make test` |
| Dispatches, issue reports and verdicts per cycle | 4, 6, 3 | 4.00, 6.00, 3.00 | `make test` |
| Barrier after a mispredict verdict | 1 cycle | 1 | `make test` |
| First request after a mispredict verdict | 3 cycles | 3 | `make test` |
| Requests per cycle, one thread with enough pending entries, two threads | 4 | 4.00 | `make test` |
| Line and branch coverage of the engine's RTL from its own tests | 90% and 90% | 99.8% (991 of 993) and 100.0% (101 of 101) | `make coverage` |
| Engine cover points hit | all | 59 of 59 | `make coverage` |
| Engine proofs at `HlvReplayCfgFormal` (tokens, withdrawal, barrier, register table, oldest entry shown, presentation bound) and cover tasks | all pass | 6 proofs and 2 cover tasks pass: 4 by induction, the barrier to depth 11 and the register table to depth 5 (bounded) | `make formal` |
| Engine mutants caught | 30 of 30, at most 2 waived | 29 caught, M84 waived (see Known issues) | `make mutants` |
| Worst setup slack, full size, slow corner, before placement | 0 ps or more at 2.5 ns | +97.4 ps, TNS 0 | `make synth` |
| Standard cells and area, full size | | 524,630 cells, 61,351 um2 | `make synth` |
| Units laid out at `HlvReplayCfgLayout` with every net routed, no DRC violation and no negative slack at either corner against the unit budgets | all 5 | Miss: none checked against the current budgets but `hlv_replay_window`, which fails (see Layout and Known issues) | `make pnr` |
| Netlist at `HlvReplayCfgLayout` in Icarus from X: control outputs after reset, directed test | all known, passes | 0 unknown in 162 cycles, directed test passes | `make gls` |
| Murphi protocol and pipeline models | pass, each under 5 minutes | pass, 79 s and 240 s | `make model` |

The engine's cells at full size (`make synth`) are
mostly flops and the decoders around them:

| Unit | Cells | Area (um2) |
| --- | --- | --- |
| `hlv_replay_rename` (eight banks of 64 registers, 39,129 cells each) | 314,636 | 34,932 |
| `hlv_replay_window` with `hlv_replay_verdict` (16,524 cells) | 181,856 | 23,071 |
| `hlv_replay_select` | 12,239 | 1,299 |
| `hlv_replay_token` | 8,760 | 1,047 |
| `hlv_replay_counters` in `hlv_replay_ctx` | 6,721 | 957 |
| The rest of `hlv_replay_ctx` and `hlv_replay_top`, which synthesis merges | 418 | 45 |

`make benefit` measures, outside CI and with no target, what the engine
saves on the project's six RISC-V programs, with the loads predicted by the
predictor's reference model in last-four mode (see the verification guide,
Benefit of the selective-replay engine, for its timing model and limits).
With the 5-bit counter profile, a mispredict replays 4.31, 4.76 and 5.82
instructions on average where a refetch would discard 29.11, 123.68 and
240.44, at load latencies of 8, 32 and 96 cycles. 0.0%, 1.7% and 1.3% of
the mispredicts found no token and fell back to refetch. With the 4-bit
profile the figures are 3.94, 3.58 and 5.59 replayed against 28.93, 123.71
and 240.26 discarded, with 0.0%, 7.4% and 1.1% refetched. The replay counts
are upper bounds, because every instruction of the window is taken to have
read the prediction.

## Building and testing

`make ci` is the test command of the repository. CI calls it through
`.ci/run`, which installs the packages it needs and runs `make -k -j 6 -O ci`.
A run of release 1.1 from a clean clone took 34 minutes on an 8-core
machine with 23 GB, with the compiler cache of the mutants starting empty.
This state was run from a clean clone beside layout jobs that loaded the
machine twice over: every check passed except six mutants that did not end
within the runner's 30-minute limit, and run again alone, those six were
caught in 21 to 65 s each. The other targets run outside CI.

`make mutants` first builds one unmodified copy of each testbench and keeps
its compiled objects in a ccache folder under `build/mutants`, so that each
mutant copy recompiles only the files that its fault changes. The top-level
testbench is built with Verilator's gate pass turned off (`-fno-gate`),
because that pass took 371 of the 400 s of its verilation.

| Command | What it does |
| --- | --- |
| `make ci` | `lint`, `test`, `elab`, `formal`, `mutants` and `coverage` |
| `make lint` | Verilator `-Wall` and slang on the full-size and layout builds of both blocks |
| `make test` | Unit testbenches, the top-level tests against the reference model, the trace runs of `make targets`, and the engine's tests (`dv/replay/run.sh`) |
| `make elab` | Yosys reads both blocks and checks for latches, loops and bad drivers |
| `make formal` | SymbiYosys proofs of the required properties of both blocks, at `HlvCfgFormal` and `HlvReplayCfgFormal` |
| `make coverage` | Runs `make test` with coverage on and checks line, branch and cover-point coverage of the RTL, and of the engine alone from its own tests |
| `make mutants` | Applies the 60 deliberate test bugs of `dv/mutants/mutants.tsv`, 30 for each block, to copies of the RTL and runs their tests |
| `make synth` | ASAP7 synthesis of both blocks at full size and 400 MHz, failing on a negative setup slack; `make synth SYNTH_TOPS=hlv_replay_top` synthesizes the engine alone |
| `make budget` | Synthesizes both blocks at their layout configurations and writes the boundary time and hold time of every unit port to `syn/budget_hlv_top.sdc` and `syn/budget_hlv_replay_top.sdc` (see Layout) |
| `make model` | The Murphi models of the engine with rumur (Debian package `rumur`), outside CI |
| `make pnr` | Layout of each unit of both blocks at `HlvCfgLayout` and `HlvReplayCfgLayout` with the stock OpenROAD flow, then the routing, DRC and two-corner timing check of `syn/pnr_check.sh` |
| `make gls` | For each block, the tests on the RTL, then the X check and the directed test on its synthesized netlist at the layout configuration in Icarus Verilog (`GLS_BLOCKS=hlv_replay_top` runs the engine alone) |
| `make targets` | Trace-driven runs that measure the performance targets |
| `make workloads` | Rebuilds the load traces from the RISC-V programs |
| `make benefit` | Replayed against refetched instructions per value mispredict on the RISC-V programs, outside CI |

To run some of the top-level tests only, pass a regular expression to the
test script, for example `dv/run_tests.sh walk_`. Seeds are fixed in
`dv/tests/tests.list` and `dv/tests/tests_extra.list`.

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
lcov, Icarus Verilog 13 for `make gls`, and OpenROAD-flow-scripts in
`$FLOW_HOME` for `make synth`, `make pnr` and `make gls`.

Load traces come from the project's own RISC-V programs in
`dv/tests/cases/`, built with gcc-riscv64-unknown-elf. The commit log comes
from Debian's qemu-user (`qemu-riscv64 -one-insn-per-tb -d cpu,nochain`), which
logs the registers before each instruction. It stands in for Spike's
`--log-commits`, because no package registry reachable here serves Spike.
`dv/workloads/commit_loads.py` takes each load's PC, value and distance from
the previous load from that log. The traces are committed with their generator, and `make workloads`
rebuilds them (it needs the packages gcc-riscv64-unknown-elf and qemu-user).

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Worst setup slack, full size, slow corner, before placement | 0 ps or more at 2.5 ns | +236.9 ps, TNS 0 | `make synth` |
| Cells (224 of them macros) and area, full size | | 304,705 cells, 89,142 um2 | `make synth` |
| Lookups, validations and trains per cycle, partitioned | 3, 3, 2 | 3.00, 3.00, 2.00 | `make targets` |
| Lookups, validations and trains per cycle, shared | 3, 3, 2 | 3.00, 3.00, 2.00 | `make targets` |
| Committed loads dropped from training, both modes, saturated commits, six traces | below 1% | 0.00% on all | `make targets` |
| Committed loads dropped from training, both modes, paced commits on shared ports, six trace pairs | below 1% | 0.00% on all, with two commits of one thread in 1,633 to 7,639 cycles of each run | `make targets` |
| Change of thread 0's coverage and accuracy beside the streaming thread, partitioned, saturated | within 1 point | 0.00 and 0.00 on all traces | `make targets` |
| The same, partitioned, paced | within 1 point | Miss: coverage 1.09 on `stencil`. At most 0.28 and 0.06 on the other traces | `make targets` |
| The same, shared with caps of 2, saturated and paced | within 5 points | 0.00 and 0.00 saturated, at most 1.09 and 0.06 paced | `make targets` |
| Top-level tests checked against the reference model, each from a random initial state | every response | every response of 81 of 81 runs | `make test` |
| Line and branch coverage of the RTL, both blocks | 90% and 90% | 99.7% and 98.6% | `make coverage` |
| Cover points of the test plan hit, both blocks | all | 182 of 182 | `make coverage` |
| Formal tasks of both blocks (17 proofs and 10 cover tasks) | all pass | 27 of 27 | `make formal` |
| Deliberate test bugs caught | 30 of 30, at most 2 waived | 30 caught, none waived | `make mutants` |
| Netlist of `hlv_top_layout` in Icarus from X: control outputs after reset, directed test | all known, passes | 0 unknown in 764 cycles, 30 loads with 0 errors | `make gls` |
| Units laid out at `HlvCfgLayout` with every net routed, no DRC violation and no negative slack at either corner against the unit budgets | all 10, both threads of the per-thread units | Miss: 5 of 12 layouts pass, `hlv_table` not laid out (see Layout and Known issues) | `make pnr` |

`make test` runs the trace measurements of `make targets` as one of its
suites, so every figure of `make targets` is also checked in CI. A miss
listed in `dv/trace/known_issues.list` is reported but not counted. The trace
runs drive both threads from the load traces, each thread paired with a
different program. The saturated runs give each thread its own commit port
and commit one load per thread each cycle, which is the full training rate
of one thread. They keep one port per thread because a saturated thread
alone with both ports would commit at its lookup rate of 1.5 loads per
cycle, far above the rate of any trace at two instructions per cycle. The
paced runs commit each thread's loads in program order after the
instructions before them, at two instructions per thread per cycle. By the
traces' instruction counts, that is 0.39 (`table_lookup`) to 0.91
(`stream`) loads per thread and cycle. Both threads share the two commit
ports in the paced runs. The thread served first alternates every cycle and
takes both ports when its next two loads are due, and the other thread
takes the port left. Two loads of one thread are due together only when
they are adjacent in the program, which every trace but `stream` gives.
Each paced run logs the cycles in which one thread committed two loads. The
isolation runs compare thread 0 beside a streaming thread 1 (unique PCs,
random values) with thread 0 running alone.

The synthesis figures come from hierarchical synthesis with the stock flow,
timed with no wire load and before any buffering. Reset recovery and
removal are timed in the layout only, because the reset net is not yet
buffered after synthesis.

### Synthesis by unit

The largest units of the full-size synthesis (`make synth`), each with the
units it contains, are:

| Unit | Cells | Area (um2) |
| --- | --- | --- |
| `hlv_lookup` with `hlv_lookup_arb` | 83,682 | 7,992 |
| `hlv_vpq` | 68,416 | 10,530 |
| `hlv_alloc` (line flops, NRU bits, victim choice) | 52,325 | 5,739 |
| `hlv_train_lane` with its update and snoop, each of two | 25,008 and 25,097 | 2,743 and 2,761 |
| `hlv_ctx_counters` | 11,649 | 1,665 |
| `hlv_train_queue`, each of two | 8,403 and 8,394 | 1,333 and 1,334 |
| `hlv_train_walk` with its two snoops | 10,899 | 1,032 |
| `hlv_conf` | 6,658 | 745 |

### Layout

The whole block has 103,912 cells even at `HlvCfgLayout` (the synthesis
step of `make gls`), past the 40,000 cells of one whole-block layout,
because the 64-bit datapaths of the ports do not shrink with the table.
`make pnr` therefore lays out the units one at a time at `HlvCfgLayout`, from
one flow configuration (`syn/config.mk`) and one SDC (`syn/constraint.sdc`).

The block's clock tree is taken to be balanced: the top level of the tree
reaches each unit's clock pin early enough that the flops of every unit clock
at the same time, 250 ps after the block's clock pin at the slow corner, and
the macros of `hlv_table` 60 ps later, because their 160 clock pins need a
deeper tree of their own. A unit is therefore timed from the clock at one of
its own registers, its reference register, and not from its clock pin. The
reference is the middle clock pin in name order among the unit's flops (a
macro's read clock in `hlv_table`, which has no flops), so the same pin serves
every step of the flow and the check. The unit's own tree then counts only by
its spread around that register, at each corner.

Every signal that crosses a unit boundary has a boundary time *t*, the time
after the block's clock pin at which it crosses. The SDC gives the driving
unit an output delay of 2,500 - (*t* - 250) ps and the receiving unit an
input delay of *t* - 250 ps, both from the reference register (*t* - 310 ps
in `hlv_table`), so the two delays of every boundary add up to the clock
period. Block ports cross at 750 ps, except the APB read data and error, which
follow the access phase through the register read mux (1,500 ps), and the
engine's requests, which the select picks after the flops of the cycle
(1,250 ps). The units are taken to abut, so every unit input is driven by a
`BUFx2` and every unit output carries 3 fF, the input buffer of the
neighbouring unit and a short wire.

A block port changes no earlier than 100 ps after the block's clock pin. A
unit port bit that only unit flops drive, through no path from a block
input, holds for 40 ps after its flops clock (290 ps), about one
clock-to-output delay of a flop at the fast corner, block ports included.
The receiver assumes 20 ps (270 ps), because the reference registers of two
units line up at the slow corner only, and at the fast corner, where their
trees speed up by different factors, they can differ by about 18 ps. For the
same reason `syn/pnr_check.sh` asks for 20 ps of setup slack at the fast
corner.

A bit that a block input reaches through logic alone, in this unit or in
units before it, and every bit into `hlv_table`, has a hold time *h* of its
own. The driver holds it until *h*, and the receiver takes it to change at
*h* - 20 ps, but never before 100 ps. `make budget` times the synthesized
block at the fast corner with every block input changing at 100 ps and no
crossing charge (`syn/budget_hold.tcl`), and takes the bit's earliest
arrival *a* and the earliest change *r* that the paths after it still meet
hold with. Where *a* - *r* is 20 ps or more, *h* lies halfway between
*r* + 20 and *a*, and neither side needs to pad. Otherwise the receiver pads,
with *h* = *a*, unless its setup slack on the bit is too small for the delay
chain (at the slow corner a chain takes about 350/170 of its fast-corner
delay), and then the driver pads, with *h* = *r* + 20. Every bit into
`hlv_table` is held by its driver until *r* + 20, because the table's inputs
run straight to macro pins across its array, and its macros clock at 310 ps
and keep their inputs for 50 ps. A bit that a block input or logic outside
the units drives into a unit keeps 100 ps, so its receiver pads, except
where only unit outputs drive that logic and the receiver lacks the setup
slack (or is `hlv_table`). Then those unit outputs hold until *r* + 20, and
the receiver takes the bit to change 20 ps before the earliest of them,
because the logic outside the units is credited with no delay.

`make budget` places *t* for every unit port bit. It synthesizes each block
at its layout configuration with every module kept and times it with every
flop clocked 250 ps and every macro 310 ps late, and with every crossing into
a unit charged 80 ps for port buffers and wires (160 ps into `hlv_table`,
whose port wires cross its macro array). The slack of the worst path through
a bit is then shared between the two sides in proportion to their delays,
with at least 100 ps (or half the slack, if less) for each side, because a
short side, such as a flop that drives a port, grows most in the layout. A
unit next to a block port takes all of the slack on its side, and an output
that a block port loads must reach it by the block port's own time. `make
budget` also lists the unit port bits that hold for 290 ps, writes the hold
time of every other bit, and fails when a receiver takes a bit to change
later than 20 ps before its driver's hold time, unless at 100 ps. The times
are in `syn/budget_hlv_top.sdc` and `syn/budget_hlv_replay_top.sdc`, and
`make budget` must be run again when the RTL changes.

A unit placed once per thread (`hlv_train_lane`, `hlv_train_queue`) has one
time per port bit for both instances, and `make pnr` lays it out once for
each thread, because the thread number changes its logic. `make budget` times
every instance and gives one time to every group of bits that must agree: the
bits on one net, and the same port bit of both instances, together with the
units at the other end of each instance's nets. The time is the mean of the
bits' own times, held within the range that every net of the group leaves in
the synthesized block. `make budget` then reads the written file back and
fails unless the two delays of every boundary of every instance add up to the
clock period.

`syn/pnr_check.sh` passes a unit only when every net is routed, the router
reports no DRC violation, every port has its own minimum and maximum delay,
setup and hold slack are not negative at the slow (WC) and fast (BC)
corners against that SDC, the unit's tree reaches its reference register
within the 250 ps (310 ps in `hlv_table`) of the balanced tree at WC, and the
reset recovery and
removal paths are timed (`hlv_table` has no flops and no reset input).

The predictor's units were laid out with the flow steps of `make pnr`
(`NUM_CORES` of 2 or 4, several units at once) and checked with
`syn/pnr_check.sh` against the budgets and hold times of the current
commit. The worst slack of each check is in ps. `hlv_validate` was laid
out under the hold rule before the current one, and `hlv_ctx`,
`hlv_train_walk` and both `hlv_train_queue` layouts against the budgets
before the unit outputs ahead of logic outside the units were held, all of
the same RTL. Their routed databases were then checked against the current
budgets. Every other unit was laid out against the current budgets. `hlv_table` was
not laid out to a detailed route. Its flow run to global routing against
the current budgets gave +11.9 ps WC setup and +20.2 ps BC hold, which is
no sign-off figure.

| Unit | Cells | Area (um2) | Setup, WC | Hold, WC | Setup, BC | Hold, BC | Router DRC | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `hlv_validate` | 2,959 | 300 | +8.1 | +84.5 | +205.2 | +2.5 | 0 | passes |
| `hlv_ctx` | 15,286 | 2,017 | +22.1 | +39.5 | +118.7 | +4.8 | 0 | passes |
| `hlv_alloc` | 4,704 | 521 | +11.4 | +31.8 | +89.6 | +17.1 | 0 | passes |
| `hlv_train_walk` | 1,811 | 195 | +56.3 | +44.6 | +153.8 | +24.1 | 0 | passes |
| `hlv_train_lane`, thread 0 | 19,686 | 2,250 | +20.7 | +37.9 | +95.3 | +8.7 | 0 | passes |
| `hlv_train_lane`, thread 1 | 19,542 | 2,242 | -11.4 | +30.2 | +100.8 | -2.4 | 0 | fails |
| `hlv_lookup` | 32,019 | 3,248 | +9.9 | +10.4 | +99.0 | -2.9 | 0 | fails hold |
| `hlv_train_queue`, thread 0 | 3,911 | 535 | +14.6 | +8.9 | +101.8 | -17.4 | 0 | fails hold |
| `hlv_train_queue`, thread 1 | 3,830 | 532 | +10.9 | +14.0 | +109.6 | -30.8 | 0 | fails hold |
| `hlv_vpq` | 10,487 | 1,560 | -10.5 | +54.1 | +143.3 | -46.3 | 0 | fails |
| `hlv_conf` | 8,004 | 865 | +15.7 | -19.3 | +116.9 | -65.4 | 0 | fails hold |
| `hlv_table` (80 macros) | | | | | | | | not laid out |

Every layout in the table has every net routed, every port with its own
minimum and maximum delay, the reset timed and its tree within the balanced
tree. The failing paths are listed in the Known issues.

Every unit repairs setup and hold after clock tree synthesis in a hook of its
own (`syn/hlv_cts_repair.tcl`), which may use the hold buffer cells that the
platform otherwise keeps unused, and as many buffers as it needs, for the
delay chains of the inputs that a block port can reach. Every repair aims
10 ps past zero (hold 20 ps in `hlv_table`).

The units use 40% core utilization, except `hlv_train_lane` and
`hlv_lookup` (30%), `hlv_table` (35%) and `hlv_train_walk` (15%), whose
thousands of ports need the perimeter.

`hlv_table` has no flops, so every input goes straight to a macro pin.
`syn/hlv_table_macros.tcl` places its 80 macros in 20 groups of four, in
three rows of seven, whose clock pins meet in one gap. The flow's clock tree
builder skips the table, and `syn/hlv_table_cts.tcl` builds a fixed tree of
buffers instead: a trunk from `clk_i` to the array centre, a driver per row,
one per group and one per macro, routed on M6 and M7, so every macro is
reached over the same number of stages. This tree has not been laid out to
a detailed route yet. The detailed routing of the table took 20 GB in the
layout of release 1.0, so `make pnr` needs a machine with more than 20 GB of
memory free for it.

The engine has 56,041 cells at `HlvReplayCfgLayout` (the synthesis step of
`make gls`), so `make pnr` lays out its units one at a time too, from the
same flow configuration, SDC and kind of budget. Only `hlv_replay_window`
has a routed layout of the current RTL, made against the engine budget
before its hold times, and checked against the current budgets. The other
four units have not been laid out against the current budgets.

| Unit | Cells | Area (um2) | Setup, WC | Hold, WC | Setup, BC | Hold, BC | Router DRC | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `hlv_replay_window` | 19,904 | 2,503 | +6.2 | -114.5 | +127.3 | -117.4 | 0 | fails hold |
| `hlv_replay_token`, `hlv_replay_select`, `hlv_replay_ctx`, `hlv_replay_rename` | | | | | | | | not laid out |

`hlv_replay_select`, `hlv_replay_token` and `hlv_replay_ctx` keep two tracks
between pins, because on one track the pin placer put `clk_i` and `rst_ni`
side by side and the router kept one spacing violation between them.

Paths between units are covered by the budgets at the layout
configurations, and timed by `make synth` at full size, where each block is
one netlist. The little logic of `hlv_top` and `hlv_train` outside these
units (port gating, lane wiring and table write selection) is in no unit
layout and takes its share of the budget of the signals through it. The gate-level simulation uses the synthesized netlist of
`hlv_top_layout`, not a routed one, because the routed clock tree needs
delays that a zero-delay simulation does not have.

## Known issues

- The second companion block, a memory-dependence predictor with
  store-to-load forwarding for a two-thread load-store queue, usable alone,
  is missing because it is not built yet.
- `make pnr` fails. Of the predictor's twelve layouts, five pass against
  the current budgets. The misses, each a layout with 0 router DRC:
  - `hlv_conf` misses BC hold by 65.4 ps on `counter_rd_row_o`, which its
    receiver `hlv_table` needs held until 380 ps, 90 ps past the 290 ps of
    a flop output.
  - `hlv_vpq` misses BC hold by 46.3 ps from `wb_i` into `outcome_q`, and
    WC setup by 10.5 ps into `outcome_q`, where the hold chain takes the
    setup slack.
  - `hlv_train_queue` misses BC hold by 17.4 ps (thread 0) and 30.8 ps
    (thread 1) into `stage_entry_q`. These layouts were made against an
    earlier budget, before the issue inputs behind logic outside the units
    were held, and have not been laid out again.
  - `hlv_train_lane` of thread 1 misses WC setup by 11.4 ps on
    `victim_req_o[5]` and BC hold by 2.4 ps on `counter_rd_en_o[1]`.
  - `hlv_lookup` misses BC hold by 2.9 ps into `lookup_rsp_o[72]`.
  - `hlv_table` has not been laid out to a detailed route against the
    current budgets, for lack of a machine with 20 GB free in the time.
  - Of the engine, `hlv_replay_window` misses BC hold by 117.4 ps and WC hold
    by 114.5 ps on flops that take late block-facing inputs (`free_o` of its
    verdict stage, `vector_q`), and the other four units have not been laid
    out against the current budgets.
- The layouts in the Layout tables ran with two or four router and timing
  threads and several units at once, and some of them were made against
  earlier budgets and checked against the current ones (see Layout). `make pnr` lays out
  every unit from scratch, one at a time with every core, so its figures
  can differ by a few picoseconds.
- A unit that passes a bit that a block input reaches straight through must
  delay it by 20 ps at BC beyond its synthesized delay, because the
  receiver's 20 ps spread is charged at every crossing rather than once per
  path (design review L14).
- An output that a block input reaches and that drives a block output port
  is timed for hold from its reference register with the tree taken at
  250 ps at both corners. Its paths from the unit's own flops are not
  compared with the 100 ps of the block port at the fast corner, which they
  clear unless the fast corner's tree up to the unit's flops is shorter
  than about 70 ps (design review L10).
- The reference register of `hlv_table` is the middle macro read clock in
  name order, not one chosen by clock arrival.
- The block's clock insertion is taken as 250 ps at both corners, so at BC,
  where the trees are about a third faster, an input that a block port can
  reach is padded for about 90 ps more than it needs, and the setup of a
  block input at BC is timed about 90 ps earlier than it arrives, which any
  path that meets setup at WC clears by far. The macro lag of 60 ps shrinks
  the same way, so a bit that `hlv_table` drives can change about 20 ps
  earlier against its receiver's flops than the 18 ps spread allows, which
  the macros' read delay of 218 ps clears (design review L18).
- The units are taken to abut, with a `BUFx2` on every input and 3 fF on
  every output. A longer wire between two units is in no check.
- The layout is signed off unit by unit only. The little logic of `hlv_top`
  and `hlv_train` outside the units, the flops of the walk wait counter
  included, is in no layout.
- The full-size block has 224 macros (about 52,800 um2 of the area in
  `make synth`), because each thread has its own copy of the meta and value
  arrays, and 305,029 cells. Most of the logic is the 64-bit datapath of
  three lookup, three writeback and two commit ports, and the two 64-bit
  values of each VPQ entry, which must stay in flops because a mispredict is
  reported one cycle after its writeback.
- No proof runs at the default size or at `hlv_top`. The training bound of
  183 cycles at `HlvCfgDefault` is checked only by the assertion
  `a_update_bound` in simulation. Two assumptions of the proofs are shown by
  no other proof: that no commit arrives in the first cycle after reset or
  during the sweep, which the interface specification rules out, and the
  arbiter harness's own statement of which halves a lookup reads.
- Six lines and six branches of `make coverage` count as missed although the
  tests take them. They are early `return` statements inside an `if`, whose
  counter Verilator 5.052 places after the `return`.
- The engine's proofs run at `HlvReplayCfgFormal` only. Two of them are
  bounded: the barrier task to depth 11, and the register-table task to
  depth 5, at which no dispatch reads a stale register, so its second rule
  is not exercised. The presentation bound of 12 cycles is proved at that
  configuration only, and the replay tests check the weaker oldest-entry
  form at `HlvReplayCfgDefault`.
- The engine's gate-level test drives no flush, no load without a token and
  no APB write, so those paths of the netlist are checked for unknown
  values only while idle.
- The engine's simulation runs at about 60 cycles per second at `-O0`, so
  its random tests are kept to 6,000 to 10,000 cycles each.
- The engine cannot see commits, so it cannot tell a verdict that breaks
  rule C2 (given after its load commits) from a legal one. Two such cases
  were found by reasoning and have no test. A mispredict of a load that
  commits in the same cycle, while the counted verdict of that cycle frees
  its token, still finds the token and raises the barrier to the id after
  the load, which can then lie more than 256 ids from the youngest
  instruction, so a pending entry can be requested under the wrong id. A
  late mispredict of a committed load that never had a token, whose entry
  is still valid, can take the refetch report of a load in flight in the
  same cycle.
- The engine test `unordered_barrier_kept_circle` fails and is listed in
  `dv/replay/known_issues.list`. Its core has 259 instructions of a thread
  in flight, past the limit of 256. Two loads with tokens mispredict in one
  cycle while the barrier is kept at 0x011 for the pending entry 0x011, and
  the barrier correctly becomes 0x111 by the port rule. The select then
  gives the pending entry the barrier's wrap bit and shows its request as
  0x111. A core within its limit cannot give this input.
- The engine's deliberate test bug M84 (`hlv_replay_select`, the count of
  entries below the barrier's offset) is caught by no test, the
  request-order tests of the barrier's group included, and is waived in
  `dv/mutants/waivers.tsv`. Whether it can change a request is not shown.
- `make benefit` is a timing model, not a core. Replay counts are upper
  bounds, recovery takes no time, branches are perfect and the repair of
  rule C6 is not charged. Its bench also shows that the predictor's model
  drops committed loads from training when one thread commits up to two
  loads in every cycle (45% of them on `stream`, 19% on `stencil` and 15%
  on `interp` at a latency of 8 cycles), because that bench commits four
  instructions per cycle and a thread trains one update per cycle. The
  paced runs of `make targets` commit two instructions per thread and
  cycle, so their figure of 0.00% dropped holds at that width only.
- Thread 0's coverage on `stencil` beside the streaming thread is 1.09
  points above its coverage alone in the paced partitioned run, over the
  target of 1 point (`paced_isolation.stencil.partitioned`, listed in
  `dv/trace/known_issues.list`). Alone, thread 0 commits two loads in one
  cycle in 5,810 cycles, and 968 of its lookups lose a bank conflict.
  Beside the stream, the figures are 3,881 and 377, because the stream's
  commits take ports and so change when thread 0's loads commit and train.
