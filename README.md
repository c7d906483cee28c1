# Bisect-LDPC

Bisect-LDPC is the soft-decision read-recovery path of an enterprise SSD controller. It decodes 4 KiB codewords of a rate-0.889 QC-LDPC code (Z = 256, 16 x 144 base matrix) with a 256-lane layered offset min-sum decoder, escalating from a hard retry to 2-bit and 3-bit soft reads and a last decode that erases the codeword's learned stuck cells. It targets ASAP7 at a single 480 MHz clock.

```
        APB4             sense req          sense data (AXI4-Stream)
         |                   ^                     |
  +------v------+ jobs  +----+-------------+  arm  +----v--------+
  | bs_apb_regs |<----->| bs_job_scheduler |<----->| bs_sense_rx |
  +--+-------+--+       +--+-----+----+--+-+  done +------+------+
     | cfg   | matrix      |     |    |  |                | H S1 S2 D
     v       v     dispatch|  drain   |  | learn          v
  +--+-------+------+      |     |    |  |        +----------------+
  | bs_ldpc_decoder |<-----+     |    |  |        | bs_slot_buffer |
  | bs_llr_mapper   |<--- H S1 S2 M, X ---------->| 3 slots x 6    |
  +-----------------+            |    |  |        | planes         |
                                 v    |  |        +---+------+-----+
  +---------------------+<-- X -------|--|------------+      |
  | bs_output_formatter |             |  |   M plane  |      | H S1 S2 D X
  | CRC-32, status      |      lookup |  |  +---------+      v
  +----------+----------+             v  |  |      +------------------+
             |                +----------+--+---+  | bs_stuck_learner |
             v                | bs_defect_cache  |<-+ entry access    |
        data out              | mask expander    |  +------------------+
     (AXI4-Stream)            +--------+---------+
                                       | AXI4 master
                                       v
                               DRAM defect table
```

## Features

- APB4 register block with matrix load and a validated commit (layer sizes, column range, no column twice in a layer, every column used, at most four layers a column), LLR tables per page type and read mode, 16-deep job and completion queues, statistics and a level interrupt.
- Job scheduler with three slots, generation-tagged sense requests that pass over the identifiers of timed-out reads until their late packets arrive, a reset flush handshake with the channel controller, escalation from hard retry to 2-bit and 3-bit soft and the mask-assisted step, defect lookups and prefetches, and the hand-off of cleanly decoded jobs to the learner.
- Sense receiver with read-disagreement plane, erased-page detection, and truncation, overrun, timeout and identifier checks.
- Layered self-corrected offset min-sum decoder, one circulant per cycle across 256 lanes, with companded channel values, compressed check-node memory, a hazard scoreboard and early termination on a zero syndrome.
- Output formatter with the outer CRC-32 check and a status beat per job.
- Defect-map cache of 4 ways by 16 sets with eight outstanding DRAM reads, an AXI4 master to the DRAM table, CRC-16 and entry checks, lookups that join fills and write-backs, write-back and the mask expander.
- Stuck-cell learner that updates a codeword's defect entry from its reads and its decoded word, with the 64-slot overflow order and an atomic commit through the cache.

The list of what is missing or failing is in [doc/known_issues.rst](doc/known_issues.rst).

## Documents

- [doc/specification.rst](doc/specification.rst): behaviour, formats and the decoder's arithmetic
- [doc/interface.rst](doc/interface.rst): ports, registers, packets and what happens when requests meet
- [doc/design_review.rst](doc/design_review.rst): faults found in the plan and the tests that cover them
- [doc/protocol_model.rst](doc/protocol_model.rst): the model checks of the defect-map cache protocol
- [doc/channel_model.rst](doc/channel_model.rst): the channel model, the FER studies and the operating points
- [doc/test_plan.rst](doc/test_plan.rst): testbenches, tests, cover points, formal proofs and their purposes
- [doc/layout.rst](doc/layout.rst): the layout builds, their checks and the port timing
- [doc/known_issues.rst](doc/known_issues.rst)
- [sw/bs_ldpc_regs.h](sw/bs_ldpc_regs.h): register header for firmware

## Build and test

The test command is `make lint elab test coverage formal mutants mutants-equiv`. CI (`.ci/run`) runs it as two chains side by side, `make lint elab formal` on a quarter of the cores and `make test coverage mutants mutants-equiv` on all of them, and fails if either fails. On fewer than four cores the first chain starts only after `make test`, to leave the Verilator builds both cores. It needs Verilator, slang, Verible, Yosys with eqy and SymbiYosys, Python 3 with NumPy, and the EDA tools described in [tools/README.rst](tools/README.rst), which also says which tool runs each step.

The Verilator half of `make test` builds each testbench once, with coverage points in the RTL and the cover modules only ([dv/coverage_scope.vlt](dv/coverage_scope.vlt)), because `make coverage` counts nothing else. The builds skip Verilator's lifetime passes. Their C++ is compiled at `-O1` (`VERILATOR_MAKE_OPTIONS`), except the units that hold only test bodies, which run once a test and are compiled at `-O0` (`VERILATOR_BODY_MAKE_OPTIONS`). This includes a file of test bodies that Verilator compiles as a unit of its own because it is too large for a group, and the units of a testbench class named `tests` or with a name ending in `_tests`, whose static tasks hold test bodies. The decoder testbench keeps its tests and their helpers in such classes, so that they are compiled once and apart from the top's evaluation. A unit holding an initial block that loops forever, such as a BFM or a monitor, runs every cycle and keeps `-O1`. The test runner builds them one at a time, the largest first, holds back the runs while a build compiles so that the compile has every job, and prints the Verilation and compile times of each build on its `BUILD` line. `BUILD_TIMEOUT` (1,800 s) covers both parts of a build and `TEST_TIMEOUT` (300 s) each run.

CI time has these measured figures. A clean-clone `.ci/run` of this release's RTL and tests on this 8-core machine, with nothing beside it, passed in 941 s: `make test` 464 runs, `make coverage`, `make mutants` and `make mutants-equiv` on one side and the 20 proofs of `make formal` on the other, whose longest was the scheduler's lookup proof at 155 s. The Verilator builds took 380 s for the Z = 256 top level (20 s of Verilation) and 195 s for the cache testbench. On two CPUs under `taskset`, shared with other work, a clean-clone `.ci/run` of a later commit (the decoder testbench's tests in classes and the ownership proof by k-induction, before the stress, meeting and mask-wait tests) built its eight Verilator testbenches in 1,298 s one after another, the Z = 256 top level in 465 s (33 s of Verilation), and passed `make test` (414 runs) and `make coverage` in about 63 minutes. It was stopped in `make mutants`, so the whole two-core run was not timed (see the known issues). The decoder testbench's Verilator build took 836 s (6 s of Verilation, 830 s of compile) with its tests inlined into the main block and 275 s (5 s and 269 s) with them in classes, each measured by `make test ONLY='^dec_' JOBS=2` from a clean build folder while other work held the load average between 13 and 26 on this machine. The whole command took 19 min 50 s and 11 min 22 s, and the build's compile alone, run again by make on one job in a copy of each build folder, took 898 s and 274 s of CPU. The scheduler's ownership proof, which was the longest of `make formal`, took 1,009 s with pdr in the last CI and passes in 15 s with k-induction (`make formal`, that proof's result target run alone).

Verilator inlines a module task or function at every call, and the top-level tests reach the same helpers from hundreds of places. A testbench task that waits on the clock and is called that often goes in a class, as the APB master's transfer does, and a function that reads nothing outside itself is marked `/*verilator no_inline_task*/`.

| target | what it does |
| --- | --- |
| `make lint` | Verilator and slang lint of every shipped file list, Verible parse and format check, and the register header against the interface note and the register model |
| `make elab` | synthesis lint of the whole design: no latch, loop, undriven or multiply driven net |
| `make test` | every unit and top-level test in the simulator and in Verilator, the Verilator builds instrumented for coverage |
| `make formal` | the formal proofs of [doc/test_plan.rst](doc/test_plan.rst) at small sizes |
| `make mutants` | the mutation table, each fault applied to a copy and run against its test |
| `make mutants-equiv` | the equivalence proofs of the mutants that no test can kill |
| `make coverage` | line, branch and cover-point figures from the data of `make test`, at least 90% and 90% and every cover point hit |
| `make patch-faults` | deliberate test bugs in the defect-map cache's tag-stage bypasses, each against its test (not in CI) |
| `make synth` | synthesis for ASAP7 at the slow corner (not in CI) |
| `make pnr` | synthesis, layout at both corners, layout checks and equivalence proofs of each layout build, then `make gate-sim` (not in CI), see [doc/layout.rst](doc/layout.rst) |
| `make gate-sim` | the synthesized netlist of the whole block at Z = 16 in the simulator: the smoke test and a reset from unknown state (not in CI) |
| `make fer` | the FER target run (not in CI, about 10 minutes) |
| `make model` | model checks of the defect-map cache protocol with rumur (not in CI), see [doc/protocol_model.rst](doc/protocol_model.rst) |
| `make mask-fer` | the mask-assisted FER target through the whole block (not in CI, about 10 minutes on three cores and 15 minutes on two) |
| `make mask-fer-sweep` | the unmasked sweep over wear that sets the operating point of `make mask-fer` (not in CI) |

## Measured results

Each figure names the make target that measured it. The targets are the customer's figures.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| decoder cycles a codeword at 10 iterations, early termination off, back to back | at most 6,547 (300 MB/s) | 5,760, no hazard stall (341 MB/s) | `make test` (`dec_throughput`) |
| block cycles a codeword, hard jobs back to back, same settings | at most 6,547 | 5,760 | `make test` (`throughput_top`) |
| frame failures of 1,000 fixed-seed 3-bit frames at 20 iterations, RTL against floating-point BP | at most 1.5 times | 59 against 63, 0.94 times, no success on another word | `make fer` |
| frame failures of 1,000 fixed-seed frames with 32 learned stuck cells, through the whole block, mask-assisted against unmasked | at most 0.5 times | 60 against 363 at w = 3.45, 0.17 times | `make mask-fer` |
| cycles from the last sense beat to the first output beat of a mask-step decode, on a defect-map hit with the mask against the same planes without it, early termination off | no added cycle | 3,784 and 3,784 | `make test` (`defect_hit_no_cycle`) |
| worst setup slack, whole block at 480 MHz, slow corner, after synthesis and before layout | at least 0 ps | -379.3 ps in synthesis's own report (total -32,143.5 ps), every failing end an output port, worst from the defect cache's read ID register to `m_axi_araddr`; synthesis puts each output's 100.9 fF load on the cell that drives it and builds for the buffer that the layout adds, and its estimate of the layout with those buffers leaves 153 ps, worst in the sense receiver's word queue; 322,774 cells, 149 macros (missed in the report, see the known issues) | `make synth SYNTH_TOP=bs_ldpc_top` |
| worst setup slack, decoder alone at Z = 256, same conditions | at least 0 ps | -75.0 ps in synthesis's own report (total -2,022.9 ps), from the issue stage's valid register, which also drives the `start_ready` output and its port load, to the fetch stage; its estimate of the layout leaves 219 ps; 193,487 cells, 113 macros (missed in the report, see the known issues) | `make synth SYNTH_TOP=bs_ldpc_decoder` |
| slot buffer alone at Z = 256 with its 18 plane macros, after layout: worst setup and hold slack at the slow (WC) and fast (BC) corners, DRC, unrouted nets, transition and capacitance limits, equivalence | at least 0 ps, clean, proved | WC +896.2 / +44.9 ps, BC +1,216.4 / +9.2 ps, 0 DRC, 0 unrouted, no transition or capacitance violation, 52,068 cells (4,980 hold buffers) and 18 macros, routed netlist proved equal to the RTL | `make pnr` (build `slot_buffer_z256`) |
| whole block at Z = 16 after layout, same checks | at least 0 ps, clean, proved | WC +379.2 / +45.4 ps, BC +561.9 / +9.5 ps, 0 DRC, 0 unrouted, no transition or capacitance violation, 272,376 cells (2,925 hold buffers) and 33 macros in 49,057 um2; the synthesized netlist proved against the RTL unit by unit and the routed netlist against the synthesized one | `make pnr` (build `top_z16`) |
| one 1R1W RAM on four register-file macros (the APP RAM at Z = 16) after layout, same checks | at least 0 ps, clean, proved | WC +1,147.1 / +27.6 ps, BC +1,275.4 / +6.3 ps, 0 DRC, 0 unrouted, no transition or capacitance violation, routed netlist proved equal to the RTL | `make pnr` (build `ram_app_z16`) |
| line and branch coverage of the RTL, Verilator half of the whole test list | at least 90% and 90%, every cover point hit | 100.0% and 99.8%, 72 of 72 cover points | `make test` then `make coverage` |
| synthesized whole block at Z = 16: smoke test (hard job, 3-bit job, mask step on a miss and on a hit) and reset from unknown state with every control output known | pass | pass, on the netlist that was laid out, and on its routed netlist | `make gate-sim` |
| formal proofs at small sizes | every listed proof passes | 20 of 20 pass, 15 full proofs, 4 bounded and 1 cover run (see the test plan); the learner's list proofs decide at 4 slots only (missed, see the known issues) | `make formal` |
| mutants of the RTL | every row killed or proved equivalent | 27 killed, 3 proved equivalent, 1 row whose line is gone | `make mutants`, `make mutants-equiv` |
| register header against the interface note and the register model | no difference | 24 registers, 52 fields, 15 reset values and 30 codes, no difference | `make lint` |

The channel model note gives the FER study and the cause of the miscorrections that the check-node limit of 7 removed. The layout note gives the builds and their checks. Every synthesis and layout figure above is taken with the ports of the layout note: each input driven by a small buffer, each output loaded with a receiving pin and a wire across the full-size die (100.9 fF) and held to 320 ps of transition. This is release 1.0. On its RTL every layout build closes at both corners with no DRC fault, unrouted net or transition or capacitance violation and is proved equal to its RTL, the gate-level runs pass, and the FER, mask-assisted FER and protocol model targets are met, each by the make target named above. The whole block is laid out at Z = 16 only. At Z = 256 synthesis's own report misses 480 MHz on the output ports, whose loads it puts on the cells that drive them, while its estimate of the layout, with the port buffers, leaves 153 ps (see the known issues).
