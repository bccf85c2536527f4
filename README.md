# Houilles-LVP

Houilles-LVP is a load value predictor for a two-thread RV64 core. It keeps
the last four 64-bit values of 1,024 loads, with a 10-bit outcome history per
value and per-thread SAg confidence counters, and it isolates the two
hardware threads and 64 software domains from each other. Rename sends three
lookups per cycle and gets a predicted value or a reason three cycles later.
The load pipes send three writebacks per cycle, and the block reports the
oldest mispredicted load of each thread one cycle later. The ROB commits two
loads per cycle, and only committed loads train the table. No port has
backpressure. The block runs on one clock at 400 MHz on ASAP7.

```
   lookups x3          writebacks x3         commits x2   flushes x2      APB4
       |                     |                    |           |             |
 +-----v------+  alloc  +----v-------+  view  +---v-----------v---+   +-----v-----+
 | hlv_lookup |-------->|  hlv_vpq   |<-------|   hlv_validate    |   |  hlv_ctx  |
 |  arbiter,  | result  | 64 entries |        | compares, oldest  |   | registers,|
 |  snapshot  |-------->|            |        | mispredict        |   | counters, |
 +--+------+--+         +-----+------+        +-------------------+   | walk, init|
    |      | C1/C2            | commits                                +-----+-----+
    |  +---v------+     +-----v------+  victim  +-----------+               |
    |  | hlv_conf |     | hlv_train  |<-------->| hlv_alloc |     modes, walk, init
    |  +---+------+     | 3 lanes    |          | NRU, caps |               |
    |      |            +-----+------+          +-----------+               |
 +--v------v------------------v-------------------------------------------v--+
 |  hlv_table: 192 fakeregfile_64x64 (meta, values) and 32 fakeregfile_128x64 |
 |  (counters), one read copy of meta and values per thread                  |
 +---------------------------------------------------------------------------+
```

## Features

- Tagged SAg last-four-value prediction with the insertion rule, both
  counter profiles (4-bit, threshold 9, penalty 3; 5-bit, threshold 16,
  penalty 16) and last-value mode, selected at run time.
- Three lookups, three writebacks and two commits per cycle. The response
  comes exactly three cycles after the request, and a mispredict report one
  cycle after the writeback.
- Per-thread read copies of the meta and value arrays, so neither thread can
  take a read port from the other.
- A 64-entry VPQ split 32 and 32, writeback and commit checks by ROB id, and
  per-thread flushes that also kill lookups in flight.
- Training through two 16-entry queues and a five-stage read-modify-write
  pipeline with forwarding, a generation check and urgency rules.
- Static way partition or shared ways with per-set occupancy caps.
- Domain invalidation by a walk that runs while lookups continue.
- APB4 registers, 19 event counters per thread, and the C header
  `sw/hlv_regs.h`.

The port and register specification is `doc/interface.rst`. The
microarchitecture is described in `doc/architecture.rst`, and the findings of
the design review and the tests that cover them in `doc/design_review.rst`.

## Running

| Command | What it does |
| --- | --- |
| `make ci` | `lint`, `test`, `elab`, `formal` and `mutants`, the checks that CI runs through `.ci/run` (about 40 minutes on 8 cores) |
| `make lint` | Verilator `-Wall` and slang on the full-size and layout builds |
| `make test` | Unit testbenches and the top-level tests against the reference model |
| `make elab` | Yosys reads the design and checks for latches, loops and bad drivers |
| `make synth` | ASAP7 synthesis of the full-size block at 400 MHz and its timing |
| `make pnr` | Layout of each unit at `HlvCfgLayout` with the stock OpenROAD flow, then the routing, DRC and two-corner timing check of `syn/pnr_check.sh` |
| `make gls` | The directed test on the RTL, then the X check and the directed test on the synthesized netlist of `hlv_top_layout` in Icarus Verilog |
| `make targets` | Trace-driven runs that measure the performance targets |
| `make workloads` | Rebuilds the load traces from the RISC-V programs |
| `make formal` | SymbiYosys proofs of the required properties at the formal configuration |
| `make mutants` | Applies the 30 deliberate test bugs of `dv/mutants/mutants.tsv` to copies of the RTL and runs their tests |

`make ci` is the test command of the repository, and `.ci/run` calls it. The
tools are Verilator 5.052,
slang, Yosys with `read_slang`, and OpenROAD-flow-scripts in `$FLOW_HOME` for
`make synth`.

Load traces come from the team's own RISC-V programs in `dv/tests/cases/`,
built with gcc-riscv64-unknown-elf. Spike is not served by any package
registry reachable here, so the commit log comes from Debian's qemu-user
(`qemu-riscv64 -one-insn-per-tb -d cpu,nochain`), which logs the registers
before every instruction; `dv/workloads/commit_loads.py` takes each load's
PC, value and distance from the previous load from that log. The traces are
committed with their generator, and `make workloads` rebuilds them (it needs
the packages gcc-riscv64-unknown-elf and qemu-user).

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Worst setup slack, full size, slow corner, before placement | 0 ps or more at 2.5 ns | +242 ps | `make synth` |
| Standard cells and macros, full size | | 388,707 instances, 224 macros, 96,477 um2 | `make synth` |
| Lookups, validations and trains per cycle, partitioned | 3, 3, 2 | 3.00, 3.00, 2.00 | `make targets` |
| Lookups, validations and trains per cycle, shared | 3, 3, 2 | 3.00, 3.00, 1.87 | `make targets` |
| Committed loads dropped from training, partitioned, six trace pairs | below 1% | 0.00% on all | `make targets` |
| Committed loads dropped, shared, saturated commits | below 1% | 3.1% to 9.0% | `make targets` |
| Committed loads dropped, both modes, paced commits | below 1% | 0.00% on all | `make targets` |
| Thread 0 coverage and accuracy beside the stream, partitioned | within 1 point | 0.00 and 0.00 on all traces | `make targets` |
| The same, shared with caps of 2, saturated commits | within 5 points | up to 8.43 and 28.87 | `make targets` |
| The same, shared with caps of 2, paced commits | within 5 points | up to 0.10 and 1.23 | `make targets` |
| Top-level, unit and formal checks | all pass | all pass | `make ci` |
| Deliberate test bugs caught | 30 of 30, at most 2 waived | 29 caught, 1 waived (M21) | `make mutants` |

The trace runs drive both threads from the load traces, each thread paired
with a different program. The saturated runs commit one load per thread
every cycle, which is exactly the training rate of one thread. The paced runs
commit each load after the instructions before it, at two instructions per
thread per cycle, which gives 0.39 to 0.91 loads per cycle. The synthesis
figure comes from hierarchical synthesis with the stock flow, timed with no
wire load and with reset recovery not yet timed.

## Known issues

- Shared mode misses three targets when both threads commit a load every
  cycle: 1.87 trains per cycle, 3.1% to 9.0% of committed loads dropped, and
  isolation beside the stream on list_walk (8.43 and 28.87 points), strings
  (accuracy 9.53) and table_lookup (6.50 and 8.51). The two threads then
  share only the write port of each half-bank, and the loser of a contest
  cannot catch up because commits arrive at the full training rate. Two
  changes were made against it (one-half updates for matched lines, and
  updates that share a lookup's reads). The paced runs meet every target, and
  below about 0.8 committed loads per cycle per thread no update is dropped.
- The block has 224 macros (about 52,800 um2) instead of the 128 of the original
  storage plan, because each thread has its own read copy of the meta and value
  arrays, and about 389,000 cells instead of roughly 100,000.
- Line, branch and cover-point coverage is not collected, and no coverage
  target exists yet.
- `make pnr` (layout at `HlvCfgLayout`) and the gate-level simulation of the
  synthesized netlist in Icarus have not been run.
- The isolation proof covers `hlv_lookup` with `hlv_conf` and assumes at most
  one matching line per set. No proof runs at the default size.
- The random shared-mode tests check about an eighth of their responses
  exactly, because the model widens its window whenever both threads train
  one set. The walk tests check the table loosely after each invalidation.
- Mutant M21 survives and is waived: no test makes an urgent walk operation
  and an urgent update meet on one read port in the same cycle.
- In shared mode and during a walk, the model's upper bound on queue-full
  drops comes from a conservative drain estimate that can miss a drop the
  specification allows, which would show as a false failure, not a missed
  bug.
