# Livingston-FE

Livingston-FE is the decoupled front end and rename subsystem of a six-wide out-of-order RV64GC
core. It predicts fetch blocks ahead of fetch with a TAGE-class predictor, reads 32 bytes a cycle
from a 64 KiB instruction cache, cuts and expands RV64GC instructions, decodes them and renames up
to six micro-ops a cycle onto 224 integer and 192 FP physical registers. Hard-to-predict
convergent branches are predicated in hardware: both paths are fetched up to the reconvergence
point and the back end turns the false path into moves. The back end and the L2 are testbench
models.

## Block diagram

```
            back-end redirect, resolutions, retirements
                 |                     |
                 v                     v
   +--------+  +----------------------------+  +--------+   +---------+
   | lv_btb |<>|  lv_ftq: PC, FTQ (48),     |<>| lv_bpd |   | lv_pred |
   |  L0,   |  |  redirects, snapshots (16),|  | TAGE,  |<->| table,  |
   |  BTB,  |  |  training queue (64)       |<>| loop   |   | regions |
   |  RAS   |  +----------------------------+  +--------+   +---------+
   +--------+        | f0 fetch, prefetch                     ^    ^
                     v                                        |    |
   +---------+   +-----------------------------+   +--------+ |    |
   | lv_itlb |<->| lv_icache: 64 KiB, 8 ways,  |<->|  L2    | |    |
   | 64 ent. |   | 8 fill buffers (AXI4 read)  |   | (AXI4) | |    |
   +---------+   +-----------------------------+   +--------+ |    |
       ^ PTW port        | 32 bytes a cycle                   |    |
       v                 v                                    |    |
   walker        +-----------------------------+              |    |
                 | lv_align: predecode, RVC,   |              |    |
                 | straddles, buffer           |              |    |
                 +-----------------------------+              |    |
                         | six instructions, region fields    |    |
                         v                                    |    |
                 +-----------------------------+   +--------+ |    |
                 | lv_dec: decode, checkpoints,|-->| lv_conv|-+    |
                 | region marking, guard tags  |   | learner|      |
                 +-----------------------------+   +--------+      |
                         |                             ^           |
                         v                        +--------+  +--------+
                 +-----------------------------+  | lv_crit|  | lv_thr |
                 | lv_ren: RATs, free lists,   |  | table  |  |throttle|
                 | 16 checkpoints              |  +--------+  +--------+
                 +-----------------------------+
                         |  six micro-ops, region status         lv_csr: control
                         v                                       registers, counters
                      back end
```

## Features

The shipped build has the units below. Each of them runs in the top-level regression against
Spike.

| Unit | Built |
|---|---|
| lv_ftq | PC generation, redirect arbitration, 48-entry FTQ with history and return-stack checkpoints, p1 and p2 overrides (a p2 change refetches a block already in fetch), 16-entry branch snapshot table, 64-entry training queue that trains only true-path branches, committed history and return stack, fetch-directed prefetch probes |
| lv_bpd | 4,096-set bimodal base and quick prediction, eight tagged components of 1,024 sets with two slots (`TAGE_NUM`, 2 to 8), use-alternate counter, LFSR allocation, periodic useful-bit reset, 32-entry loop predictor with speculative and committed counts, single-port RAM write queues, 2,048-bit global history with folded copies, path history, exact repair |
| lv_btb | 16-entry L0 BTB, 4,096-entry four-way main BTB with two slots per block, 512-entry tagged indirect predictor, 32-entry return stack with checkpoint repair and every link-register hint form of JALR (push, pop, pop then push) |
| lv_icache | 64 KiB, eight ways, even and odd set banks, eight fill buffers on AXI4, out-of-order fills, forwarding of complete lines, FENCE.I, AXI errors as access faults |
| lv_itlb | 64 entries, Sv39 and Sv48, ASIDs, global pages, four page sizes, one walk at a time, SFENCE.VMA |
| lv_align | Predecode, RVC expansion, straddles across blocks, lines and pages, predecode check with jumper substitution accepted, f2 adoption of a jumper the BTB missed, 48-entry instruction buffer carrying the region fields |
| lv_dec | Six-wide decode of RV64IMAFDC, Zicsr, Zifencei and the privileged instructions, checkpoint allocation, region marking (role, guard tag and path on every micro-op, exact guard, jumper and reconvergence checks, divergence), pool of 16 guard tags, region-status port |
| lv_ren | Six-wide rename over 224 integer and 192 FP registers, free lists, 16 checkpoints, retirement RAT, stall on exhaustion |
| lv_crit | Direct-mapped critical-branch table (`CRIT_N`, 32 to 256, shipped 128) with tag, utility and miss counters, oldest-quarter filter, clearing window, hand-off to the learner |
| lv_conv | Convergence learner, one candidate at a time over a programmable window of 8 to 32 instructions, types 1, 2 and 3 and the backward transform, rejection of calls, returns, CSR access, fences, AMOs, ECALL, EBREAK, xRET, nested candidates and indirect jumpers |
| lv_pred | 32-entry fully associative predication table with a six-bit probabilistic confidence counter that a diverged instance clears, p2 match, guard direction override, jumper selection and target substitution, region state for every FTQ entry |
| lv_thr | Five-state throttle for each predication-table entry, involvement counters, alternating off and on epochs of 4K to 64K retired instructions with a prescaled 18-bit cycle counter, periodic reset |
| lv_csr | Seven control registers and 26 performance counters of 64 bits on the control-register port, register header `sw/lv_fe_regs.h` generated by `sw/gen_regs.py` from the register map |

## Measured results

The figures below were measured by `make test` (the tests named) in the simulator, with the
back-end model never stalling dispatch unless a test says otherwise.

| Figure | Target | Measured | Test |
|---|---|---|---|
| Redirect latency, resolution to first correct-path micro-op on dispatch | at most 9 cycles at any FTQ occupancy | 8 cycles, 9 for a 32-bit target at page offset 0xFFE (worst over every top-level test) | every top-level test, `kern_redirect`, `kern_redirect_ftq` |
| Bubbles per taken branch, L0 BTB hit | 0 | 0.000 | `kern_taken` |
| Bubbles per taken branch, main BTB hit | 1 | 0.980 | `kern_taken_main` |
| Dispatch bandwidth, taken branch every eight instructions, 16 blocks | at least 4.5 micro-ops per cycle | 5.974 | `kern_bw16` |
| Dispatch bandwidth, same loop with 17 blocks | reported | 5.974 | `kern_bw17` |
| Mispredictions per thousand conditional branches, loops with trip counts 3 to 60 | under 10 | 3.9 | `kern_bp_loops` |
| Mispredictions per thousand conditional branches, periodic patterns up to 32 | under 10 | 72.0 (missed) | `kern_bp_periodic` |
| Mispredictions per thousand conditional branches, branch correlated with one 121 branches earlier | under 5.6 | 7.0 (missed) | `kern_bp_corr` |
| Shifted history bits between a checkpoint and its repair, every repair checked exactly | more than 384 | 412 | `hist_deep` |
| Predication benefit, flushes and cycles against predication disabled | at least 40% fewer flushes and fewer cycles | 45.9% fewer flushes (973 against 1,798) and 21.2% fewer cycles (26,186 against 33,229) | `kern_hammock_pred_on`, `kern_hammock_pred_off` of `make measure-pred` |
| Throttle protection, cycles against predication disabled | within 3% | +2.4% (1,334,448 against 1,303,049 cycles, 4,403 against 4,888 flushes) | `kern_throttle_pred_on`, `kern_throttle_pred_off` of `make measure-pred` |

In the last `make ci` run, 87 top-level runs opened 99,119 predicated regions, of which 55 ended
diverged. 272,594 false-path micro-ops retired as moves or invalidated accesses, and 63 interrupts
were taken inside a region, every run compared with Spike. A diverged instance clears its entry's
confidence, which keeps divergences rare.

## Verification

The top-level testbench (`dv/tb`, `dv/harness`) runs ELF programs built with
gcc-riscv64-unknown-elf on the block, with an AXI4 L2 model, a page-table walker model and a
back-end model that executes the renamed micro-ops from its own physical register files. The back
end holds every body micro-op until its guard resolves, executes false-path micro-ops as moves
from the old mapping, invalidates false-path loads and stores, and asserts these rules on every
issue. Every retired true-path instruction's PC, instruction word and destination value is
compared with Spike's commit log, and tests run against Spike stepped one instruction at a time
take interrupts at any instruction (`doc/testbench.rst`). The programs are directed tests, target
kernels, 20 fixed-seed random programs and 30 random programs built around predication
candidates (`doc/testplan.rst`). The same tests run with backpressure, reset in mid-traffic and a
random initial state, and the predication sweeps run the subset given below.

A C++ transaction-level model of the direction predictor, the learner, the critical table, the
predication table and the throttle, written from the specification, checks the state that the
design writes through documented observation points in every top-level test (`doc/tlm.rst`).
Bound checkers hold the port rules, register conservation, guard-tag ownership, the training
delay and the history-repair invariant. The cache, the FTQ, decode with rename, region marking,
the learner, the predication table, the critical table, the throttle and the control registers
have unit testbenches with models written from their documents, and lv_pred and region marking
also have an independent testbench (`doc/units/unit_tests.rst`). The control-register requester
checks every response against a model of the register map, and `make regs-check` holds the
register header and the RTL to the map. Planted faults (mutants, see `doc/mutants.rst`) are
applied to copies of the RTL by `make mutants`.

## Documents

The specification is in `doc/` (reStructuredText): `doc/interface.rst` for the ports, the region
rules of the back end and the register map, `doc/microarchitecture.rst` for the pipeline and unit
interfaces, `doc/predication.rst` for the predication scheme, one chapter per unit in
`doc/units/`, `doc/testplan.rst` for the tests, `doc/tlm.rst` for the transaction-level model and
`doc/design_review.rst` for the review findings. The team's tool commands and versions are in
`tools/` (see `tools/README.rst`).

## Building and testing

The test command is:

```
make ci
```

It runs `lint` (Verilator -Wall and slang on the shipped build), `elab` (the synthesis front end
reads the whole design and refuses latches, combinational loops, undriven and multiply driven
nets), `mutants`, `formal-sim` (the proof properties as assertions in simulation) and `test`
(unit and top-level tests in the simulator, with the closing line `N passed, N failed`).
These share one pool of jobs, the longest tests first, and a check that fails is listed above the
closing count. `.ci/run` installs what these need and calls it. One top-level test runs with
`make sim TEST=<program>`, `make synth` synthesizes the whole block, `make measure-pred` measures
the two predication targets, and `make mutant-proofs` runs the equivalence proofs of the mutants.

The predication sweep points run inside `make test`, and `make sweep` runs them alone. Each
point runs the subset below with `+ctl_pred_en=1` and must match Spike and open at least one
region.

| Points | Setting | Subset |
|---|---|---|
| `crit32`, `crit128`, `crit256` | Parameter CRIT_N = 32, 128, 256 | `kern_hammock`, `prand_1` |
| `tage2`, `tage5`, `tage8` | Parameter TAGE_NUM = 2, 5, 8 | `kern_hammock`, `prand_1` |
| `body8`, `body20`, `body32` | `+ctl_body_max` = 8, 20, 32 | `kern_hammock`, `prand_1` |
| `epoch4k` | `+ctl_epoch_len` = 0 (epochs of 4,096 instructions) | `kern_hammock`, `prand_1` |
| `epoch64k` | `+ctl_epoch_len` = 4 (epochs of 65,536 instructions) | `kern_hammock_long`, `prand_1_x4` (longer builds of the same programs, about 150,000 instructions each) |

Synthesis of the whole block (`make synth`, outside CI) met 2.5 ns at the slow corner by the
synthesis layout estimate with +0.1 ps of slack on the current RTL (`doc/synthesis.rst`). Place
and route, equivalence of the netlists and hold timing have not been run.

## Known issues

The tests listed in `dv/known_issues.txt` fail and stay in the suite. The items below are those
failures grouped, features and targets not met, and weaknesses found by review or by the tests'
authors.

| Item | Reason |
|---|---|
| Direction accuracy | `kern_bp_periodic` 72.0 and `kern_bp_corr` 7.0 mispredictions per thousand conditional branches after warm-up, against 10 and 5.6. The first block after a full flush keeps its p1 (bimodal) direction, because refetching it would break the redirect-latency bound |
| Cost of a p2 change | A p2 change of direction or target for a block already in fetch refetches the block and costs three cycles, two for a block not yet fetched |
| Speculative and committed history after a region | The speculative copies follow fetch order and the committed copies the retired true path, so they differ after a region until the next back-end redirect. This costs prediction accuracy only (`doc/predication.rst`) |
| Predication limits | A guard that straddles two fetch blocks is never predicated. A 32-bit conditional branch that straddles two blocks and is predicted taken is cut by predecode at the straddle on every instance and keeps no slot in its FTQ entry, so its not-taken outcomes never train it and it costs a predecode redirect each time. A guard in the block in which an open region closes opens no region, because an FTQ entry holds one region. In off epochs only good entries predicate, and at the default epoch length no entry reaches good within the first 65,536 instructions, so `kern_hammock` keeps most of its flushes in its first off epoch |
| Confidence thresholds | The allocation-versus-flush table uses the penalty per flush of `kern_hammock` measured with the back-end model, 12.6 cycles, of which 4.6 lie between dispatch and resolution (`make measure-pred`). A back end that resolves branches later needs the thresholds derived again |
| Whole-block timing margin | +0.1 ps by the synthesis estimate (`make synth`) on the current RTL, against a target of 125 ps on every path. The worst paths run from the retirement and back-end redirect ports, at their 40% input budget, into the speculative return stack and the folded histories, and the worst register path (+5.6) from the f2 block register into the FTQ. Paths of unchanged RTL moved by about 20 ps between two runs |
| Return stack after a flush | With its padding removed, `ras_hints` sees 8 return mispredictions, against 9 when the second block after a full flush also kept its p1 prediction. The first block after a full flush still keeps it, so a return there takes its main-BTB target |
| `kern_throttle` back edges | The back edges at 0x80000492 and 0x800004F8 are mispredicted on 83 and 36 of their 1,500 instances, almost all in the first iterations of their loops. This follows from the specified training at retirement. Behind the slow pointer chase a training step lands only after the older iterations retire, at about 100 cycles each, a slotless taken branch first only gets its BTB slot, and the bimodal counter is written from its value at prediction (lv_bpd datasheet, Limitations) |
| Coverage and proofs in CI | Line and branch coverage is not measured by `make ci` yet. `make formal` (outside CI) proves the free-list properties at 6, 8 and 12 entries and checks the FTQ properties to depth 12 only. `make ci` runs the same properties as concurrent assertions (`formal-sim`) |
| CI run time | `make -j6 ci` took 7.8 minutes on this eight-core machine while a synthesis run shared it, and used 54 CPU-minutes, of which the 160 top-level simulations took 53.5 (3,210 s by the summary line). The simulator runs the block at 1,500 to 4,500 cycles a second. On a two-core machine a run would take about half an hour, against the ten-minute aim, which needs shorter programs. `dv/scripts/test_times.py` lists the runs by CPU time |
| Back-end model limits | PMP is not modelled and writes to misa are ignored. Interrupts arrive at any instruction only in the tests run against stepped Spike (`+spike_stepped=1`); the other tests take them where Spike run in batches takes them |
| Spike comparison of fences | Spike flushes its whole TLB on every SFENCE.VMA, so the comparison cannot catch a design that flushes more entries than a fence names |
| Cover points CP7, CP10, CP18, CP21 | Not visible at the ports and not collected. Divergence causes (CP29) are inferred at the ports from the micro-op that ends a region |
| Open specification points | `doc/tlm.rst` lists the rules the transaction-level model found loose. One is still open: how long a retired block may wait for its training update |
| Unit testbenches in Verilator | The throttle and critical-table unit testbenches draw with `$urandom` and run only in the simulator, so they give no coverage figures |
| Mutants M12, M13, M15 | Survive their top-level tests (run outside CI, see `doc/mutants.rst`). M12 and M13 change only BTB replacement, and M15 is believed equivalent without a proof |
| Mutant M30 | Waived in `make mutants`. Its equivalence proof passed on the learner before the fix of its T3 stage, and on the current learner `make mutant-proofs` reached its 20-minute limit without an answer (`doc/mutants.rst`) |

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL, one folder per unit, `rtl/include` with the shared definitions, `rtl/lv_fe_top.f` |
| `dv/` | Testbench, harness, transaction-level model, bound checkers, unit testbenches, test programs, generator, mutants |
| `doc/` | Specification, unit chapters, test plan, design review, synthesis results |
| `syn/` | Constraints, synthesis targets and the open-flow settings |
| `sw/` | Register header and its generator |
| `tools/` | Commands and versions of the team tools |

The cross compiler comes from Debian's gcc-riscv64-unknown-elf and picolibc-riscv64-unknown-elf
packages, and Spike from the PyPI package `spike`, both installed by `.ci/run`.
