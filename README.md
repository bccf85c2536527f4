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
- Thread-private copies of the meta and value arrays. Each copy is read by
  its own thread and the walk and written only by its own thread's
  training, and the valid and owner bits of every line are flops, so the two
  threads share no array port in either sharing mode.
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
| `make ci` | `lint`, `test`, `elab`, `formal`, `mutants` and `coverage`, the checks that CI runs through `.ci/run` as `make -k -j 6 -O ci` (24 minutes on 8 cores, with a layout run beside it) |
| `make lint` | Verilator `-Wall` and slang on the full-size and layout builds |
| `make test` | Unit testbenches, the top-level tests against the reference model, and the trace runs of `make targets` |
| `make elab` | Yosys reads the design and checks for latches, loops and bad drivers |
| `make synth` | ASAP7 synthesis of the full-size block at 400 MHz and its timing |
| `make pnr` | Layout of each unit at `HlvCfgLayout` with the stock OpenROAD flow, then the routing, DRC and two-corner timing check of `syn/pnr_check.sh` |
| `make gls` | The directed test on the RTL, then the X check and the directed test on the synthesized netlist of `hlv_top_layout` in Icarus Verilog |
| `make targets` | Trace-driven runs that measure the performance targets |
| `make workloads` | Rebuilds the load traces from the RISC-V programs |
| `make formal` | SymbiYosys proofs of the required properties at the formal configuration |
| `make coverage` | Runs `make test` with coverage on and checks line, branch and cover-point coverage of the RTL |
| `make mutants` | Applies the 30 deliberate test bugs of `dv/mutants/mutants.tsv` to copies of the RTL and runs their tests |

`make ci` is the test command of the repository, and `.ci/run` calls it. The
tools are Verilator 5.052,
slang, Yosys with `read_slang`, and OpenROAD-flow-scripts in `$FLOW_HOME` for
`make synth`.

Load traces come from the team's own RISC-V programs in `dv/tests/cases/`,
built with gcc-riscv64-unknown-elf. The commit log comes from Debian's qemu-user
(`qemu-riscv64 -one-insn-per-tb -d cpu,nochain`), which logs the registers
before every instruction; `dv/workloads/commit_loads.py` takes each load's
PC, value and distance from the previous load from that log. The traces are
committed with their generator, and `make workloads` rebuilds them (it needs
the packages gcc-riscv64-unknown-elf and qemu-user).

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Worst setup slack, full size, slow corner, before placement | 0 ps or more at 2.5 ns | -2,662 ps (missed) | `make synth` |
| Standard cells and macros, full size | | 303,552 cells, 224 macros, 88,892 um2 | `make synth` |
| Lookups, validations and trains per cycle, partitioned | 3, 3, 2 | 3.00, 3.00, 2.00 | `make targets` |
| Lookups, validations and trains per cycle, shared | 3, 3, 2 | 3.00, 3.00, 2.00 | `make targets` |
| Committed loads dropped, both modes, saturated commits, six traces | below 1% | 0.00% on all | `make targets` |
| Committed loads dropped, both modes, paced commits, six trace pairs | below 1% | 0.00% on all | `make targets` |
| Thread 0 coverage and accuracy beside the stream, partitioned, saturated and paced | within 1 point | 0.00 and 0.00 on all traces | `make targets` |
| The same, shared with caps of 2, saturated and paced | within 5 points | 0.00 and 0.00 on all traces | `make targets` |
| Top-level tests checked exactly against the model | every response | every response of all 61 runs | `make test` |
| Line and branch coverage of the RTL | 90% and 90% | 99.6% and 98.1% | `make coverage` |
| Cover points of the test plan hit | all | 123 of 123 | `make coverage` |
| Formal proofs | all pass | 19 of 19 | `make formal` |
| Synthesized netlist of `hlv_top_layout` in Icarus from X: control outputs known after reset, directed test | all known, passes | 0 unknown in 764 cycles, 30 loads with 0 errors | `make gls` |
| Deliberate test bugs caught | 30 of 30, at most 2 waived | 29 caught, 1 waived (M37, equivalent) | `make mutants` |

The trace runs drive both threads from the load traces, each thread paired
with a different program. The saturated runs commit one load per thread
every cycle, which is exactly the training rate of one thread. The paced runs
commit each load after the instructions before it, at two instructions per
thread per cycle, which gives 0.39 to 0.91 loads per cycle. The synthesis
figure comes from hierarchical synthesis with the stock flow, timed with no
wire load and with reset recovery not yet timed.

The largest units of the full-size synthesis (`make synth`) are:

| Unit | Cells | Area (um2) |
| --- | --- | --- |
| `hlv_lookup` with `hlv_lookup_arb` | 81,498 | 7,778 |
| `hlv_vpq` | 69,022 | 10,589 |
| `hlv_alloc` (line flops, NRU bits, victim choice) | 52,475 | 5,739 |
| `hlv_train_lane`, each of two | 21,383 | 2,298 |
| `hlv_ctx_counters` | 11,772 | 1,693 |
| `hlv_train_queue`, each of two | 8,446 | 1,341 |
| `hlv_train_walk` | 8,294 | 774 |
| `hlv_conf` | 6,712 | 747 |

## Known issues

- The block has 224 macros (about 52,800 um2) instead of the 128 of the
  original storage plan, because each thread has its own copy of the meta and
  value arrays, and 303,552 cells instead of roughly 100,000. Most of the
  logic is the 64-bit datapath of three lookup, three writeback and two
  commit ports, and the VPQ's two 64-bit values per entry, which must stay in
  flops because a mispredict is reported one cycle after its writeback.
- `make synth` misses 400 MHz by 2,662 ps at the slow corner. The worst
  path runs in the first training stage from a landing write's way bit (an
  unbuffered net with a fanout of 69, which alone takes 2.7 ns before
  placement) through the line flop forwarding, the tag match of one lane,
  the victim choice of both threads in one set and the other lane's NRU
  touch. The victim choice of the second thread and the NRU update wait for
  the first thread's match, and they must be computed in parallel and
  selected late.
- `make pnr` has not passed, so the block is not released. It lays out the
  units one at a time at `HlvCfgLayout`, because the whole block has about
  132,000 cells even at that configuration, past the 40,000 cells of one
  whole-block layout (the 64-bit datapath of every port does not shrink with
  the table). Six units of the design before the VPQ cut and the line-copy
  change, `hlv_validate`, `hlv_conf`, `hlv_ctx`, `hlv_vpq`, `hlv_alloc` and
  `hlv_train_queue` (1,320 to 15,414 cells), were routed with no DRC
  violation and no negative setup or hold slack at either corner. None of
  the revised units and neither `hlv_lookup`, `hlv_table` nor the training
  lanes have been laid out.
- No proof runs at the default size or at `hlv_top`. Two assumptions of
  the proofs are shown by no other proof: that no commit arrives in the
  first cycle after reset or during the sweep, which the interface
  specification rules out, and the arbiter harness's own statement of which
  halves a lookup reads.
- Six lines and six branches of `make coverage` count as missed although
  their cover points are hit: early `return` statements inside an `if`,
  whose counter Verilator 5.052 places after the `return`.
