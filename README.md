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
| `make ci` | `lint`, `test` and `elab`, the checks that CI runs through `.ci/run` |
| `make lint` | Verilator `-Wall` and slang on the full-size and layout builds |
| `make test` | Unit testbenches and the top-level tests against the reference model |
| `make elab` | Yosys reads the design and checks for latches, loops and bad drivers |
| `make synth` | ASAP7 synthesis of the full-size block at 400 MHz and its timing |
| `make targets` | Trace-driven runs that measure the performance targets |
| `make workloads` | Rebuilds the load traces from the RISC-V programs |

| `make formal` | SymbiYosys proofs of the required properties at the formal configuration |
| `make mutants` | Applies the 30 deliberate test bugs of `dv/mutants/mutants.tsv` to copies of the RTL and runs their tests |

`make ci` runs `lint`, `test`, `elab`, `formal` and `mutants`. It is the test
command of the repository, and `.ci/run` calls it. The tools are Verilator 5.052,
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
