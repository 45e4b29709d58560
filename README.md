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
| lv_ftq | PC generation, redirect arbitration, 48-entry FTQ with history and return-stack checkpoints, p1 and p2 overrides with the p2 prediction applied to every block (a block already fetched is cut or retargeted in the instruction buffer, and predication steering or a slot straddling the block end refetches it), fetch of the rest of a block whose taken branch straddles its end, 16-entry branch snapshot table, 64-entry training queue that trains only true-path branches, fetch-directed prefetch probes, committed history and return stack updated from registered retirements |
| lv_bpd | 4,096-set bimodal base and quick prediction, eight tagged components of 1,024 sets with two slots (`TAGE_NUM`, 2 to 8), use-alternate counter, LFSR allocation of one or two entries, periodic useful-bit reset, 32-entry loop predictor with speculative and committed counts, whose direction is used only from a count known since an exit, and whose entry a wrong use invalidates or a repair retrains, single-port RAM write queues, 2,048-bit global history with folded copies, path history, exact repair |
| lv_btb | 16-entry L0 BTB, 4,096-entry four-way main BTB with two slots per block, 512-entry tagged indirect predictor, 32-entry return stack with checkpoint repair and every link-register hint form of JALR (push, pop, pop then push), restored from registered retirements |
| lv_icache | 64 KiB, eight ways, even and odd set banks, eight fill buffers on AXI4, out-of-order fills, forwarding of complete lines, FENCE.I, AXI errors as access faults |
| lv_itlb | 64 entries, Sv39 and Sv48, ASIDs, global pages, four page sizes, one walk at a time, SFENCE.VMA |
| lv_align | Predecode, RVC expansion, straddles across blocks, lines and pages, predecode check with jumper substitution accepted, f2 adoption of a jumper the BTB missed, taken straddling branches joined to the rest of their block, 48-entry instruction buffer carrying the region fields and applying p2 changes in place |
| lv_dec | Six-wide decode of RV64IMAFDC, Zicsr, Zifencei and the privileged instructions, checkpoint allocation, region marking (role, guard tag and path on every micro-op, exact guard, jumper and reconvergence checks, divergence), pool of 16 guard tags, region-status port |
| lv_ren | Six-wide rename over 224 integer and 192 FP registers, free lists, 16 checkpoints, retirement RAT, stall on exhaustion |
| lv_crit | Direct-mapped critical-branch table (`CRIT_N`, 32 to 256, shipped 128) with tag, utility and miss counters, oldest-quarter filter, clearing window, hand-off to the learner |
| lv_conv | Convergence learner, one candidate at a time over a programmable window of 8 to 32 instructions, types 1, 2 and 3 and the backward transform, rejection of calls, returns, CSR access, fences, AMOs, ECALL, EBREAK, xRET, nested candidates and indirect jumpers |
| lv_pred | 32-entry fully associative predication table with a six-bit probabilistic confidence counter that a diverged instance clears, p2 match (guards that straddle two fetch blocks included), guard direction override, jumper selection and target substitution, region state for every FTQ entry |
| lv_thr | Five-state throttle for each predication-table entry, involvement counters, alternating off and on epochs of 4K to 64K retired instructions with a prescaled 18-bit cycle counter, periodic reset |
| lv_csr | Eight control registers and 33 performance counters of 64 bits on the control-register port, register header `sw/lv_fe_regs.h` generated by `sw/gen_regs.py` from the register map. The micro-op cache enable and its seven counters are in the map ahead of the cache itself (section Release) |

## Release

This is release 1.0. Every unit of the shipped build runs in the top-level regression against
Spike, the four target figures of the specification are met in simulation (section Measured
results), and all fourteen units are laid out at full size on the current RTL (section Physical
design). Eleven of them are signed off. Timed together under the block constraints with balanced
unit clocks, the layouts meet 2.5 ns at both corners. `lv_icache` misses its own port budgets,
`lv_btb` leaves 31 router DRC violations and the equivalence check of `lv_align` gives no answer,
which the known-issues list carries. No item of that list is a data corruption or a hang.

The micro-op cache, the first item of the later work, is not part of release 1.0 and is not in the
shipped build. Its datasheet is `doc/units/uopc.rst`, and `doc/microarchitecture.rst` (section
Micro-op cache path) gives the changes that it needs in the other units. The unit itself
(`rtl/uopc`, with the predecode check `rtl/common/lv_pd_check.v`) is written and passes its own
unit testbench (`make unit-uopc`, 17 tests against a model written from the datasheet) and its
lint and elaboration checks, which CI runs. It is not yet wired into the top level, and it does not
yet meet the clock (section Known issues). Its enable bit (CTL_UOPC_EN) and its seven counters are
already in the register map. The enable bit can be written and read and has no effect, and the
counters read zero until software writes them, because their events are held at zero.

## Measured results

The figures below were measured in the simulator by the make targets and tests named, with the
back-end model never stalling dispatch unless a test says otherwise.

| Figure | Target | Measured | Make target and test |
|---|---|---|---|
| Redirect latency, resolution to first correct-path micro-op on dispatch | at most 9 cycles at any FTQ occupancy | 9 at most in every top-level test. 9 in `kern_redirect` (362 of 1,261 samples), `kern_redirect_page` (534 of 1,233), `page_straddle_jump` (232 of 617), `page_straddle_cold` (221 of 513), `uc_straddle` (35 of 887), `uc_straddle_stress` (22 of 758), `isa_fp_d` (1 of 481) and `vm_page_jump` (1 of 106), 8 elsewhere | `make test`: every top-level test, `kern_redirect`, `kern_redirect_ftq`, `kern_redirect_page`, `kern_redirect_full` (at least 20 samples with the FTQ full, and in each of M, S and U mode) |
| Bubbles per taken branch, L0 BTB hit | 0 | 0.000 | `make test`: `kern_taken`, first window (2,000 to 15,000 retired instructions), and the first windows of `kern_taken_mix` and `kern_taken_vm` (0.000 each) |
| Bubbles per taken branch, main BTB hit | 1 | 0.979 | `make test`: `kern_taken`, second window (18,000 to 40,000 retired instructions), and the second windows of `kern_taken_mix` and `kern_taken_vm` (0.980 each) |
| Dispatch bandwidth, taken branch every eight instructions, 16 blocks | at least 4.5 micro-ops per cycle | 5.967 | `make test`: `kern_bw16` |
| Dispatch bandwidth, same loop with 17 blocks | reported | 5.967 | `make test`: `kern_bw17` |
| Mispredictions per thousand conditional branches, loops with trip counts 3 to 60 | under 10 | 0.2 in `kern_bp_loops`, `kern_loop_edge`, `kern_loop_nest` and `kern_loop_late`. 0.0 in `kern_loop_slow40` and 0.2 in `kern_loop_slow47`, whose back end resolves branches in random order and retires about 3.2 micro-ops a cycle, fewer than the loop dispatches, with predication off. 0.5 in `kern_loop_trap30` and 6.9 in `kern_loop_trap40`, whose nested loop changes its trip count and then traps in every visit, under the same back end. Missed by `kern_loop_trap40_seed2` (18.9), the 40-trip run on seed 2 (section Known issues) | `make test`: `kern_bp_loops`, `kern_loop_edge`, `kern_loop_nest`, `kern_loop_late`, `kern_loop_slow40`, `kern_loop_slow47`, `kern_loop_trap30`, `kern_loop_trap40`, `kern_loop_trap40_seed2` |
| Mispredictions per thousand conditional branches, periodic patterns up to 32 | under 10 | 45.7 (missed) | `make test`: `kern_bp_periodic` |
| Mispredictions per thousand conditional branches, branch correlated with one 121 branches earlier | under 5.6 | 3.8 | `make test`: `kern_bp_corr` |
| Predecode redirects at a straddling 32-bit conditional branch after training, block and line boundary, both directions | 0 | 0 (35 predecode redirects in the window in all, none at a straddling instruction) | `make test`: `straddle_br` |
| Shifted history bits between a checkpoint and its repair, every repair checked exactly | more than 384 | 412 | `make test`: `hist_deep` |
| Cold straight-line code with 200-cycle fills, cycles per 64-byte line | at most 66.7 (more than three fills in flight) | 36.2, with six fills in flight and 271 probes | `make test`: `pf_straight` |
| Predication benefit, flushes and cycles against predication disabled | at least 40% fewer flushes and fewer cycles | 42.3% fewer flushes (893 against 1,549) and 17.2% fewer cycles (25,523 against 30,829) | `make test`: `measure_pred_benefit` over `kern_hammock_pred_on` and `kern_hammock_pred_off` |
| Throttle protection, cycles against predication disabled | within 3% | +1.3% (1,325,986 against 1,308,634 cycles, 4,445 against 5,025 flushes) | `make test`: `measure_throttle` over `kern_throttle_pred_on` and `kern_throttle_pred_off` |

In the last `make ci` run, 118 top-level runs opened 159,713 predicated regions, of which 233
ended diverged. 378,710 false-path micro-ops retired as moves or invalidated accesses, and 101
interrupts were taken inside a region, every run compared with Spike. A diverged instance clears
its entry's confidence, which keeps divergences rare outside the divergence programs, which break
trained entries on purpose.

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
random initial state, and the predication sweep points run a subset of them. Two divergence
programs retrain their candidates between breaks, so that every end rule of region marking
(reconvergence with a failed check, another guard, a fetch fault on a false body path, which must
not trap, the body limit and checkpoint exhaustion) and divergence flushes with a younger region in
flight occur several times in each run, and a run that misses a rule it names fails. A stepped
run takes interrupts next to type 3 body micro-ops on both guard directions, and a kernel whose
load latency the back-end model changes between epochs drives the throttle from both verdicts
back to neutral.

A C++ transaction-level model of the direction predictor, the learner, the critical table, the
predication table and the throttle, written from the specification, checks the state that the design
writes through documented observation points in every top-level test run from the RTL
(`doc/tlm.rst`). Bound checkers hold the port and reset rules, register conservation, guard-tag
ownership, the training delay, the history-repair invariant and the committed and restored return
stack, the order and occupancy of the instruction buffer, the predictor write queues, the FTQ copy
and training queues and the cache fill buffers, the records of fetched blocks that a partial flush
must clear, the uniqueness of loop-predictor entries, and the ITLB walk, training-update and
control-register handshakes. Each queue and handshake checker of the shipped build, and the loop
checker, has a planted fault, applied to a copy of the RTL, that `make checker-faults` runs and that
must fail by that checker's assertion. The checker of the micro-op cache unit (`lv_uopc_chk`) runs
in its unit testbench and has none yet. Every bound file refuses implicit nets, so a bind that names
a missing signal fails the build. The cache, the FTQ, the target buffers, the direction predictor,
the loop predictor, decode with rename, region marking, the learner, the predication table, the
critical table, the throttle, the control registers and the micro-op cache unit have unit
testbenches with models written from their documents, and lv_pred and region marking also have an
independent testbench (`doc/units/unit_tests.rst`). The control-register requester checks every
response against a model of the register map, and `make regs-check` holds the register header and
the RTL to the map.

Closure checks run in `make ci` (figures from its last run):

| Check | Result |
|---|---|
| `coverage` | Verilator build of the same testbench on 39 top-level and 2 unit tests: 98.8% of lines and 98.0% of branches of the shipped RTL (minimum 90% each), exclusions in `dv/coverage/exclusions.tsv` with their reasons, and all 35 cover points of the test plan that the shipped build can reach, every end rule of divergence and every throttle move included (`doc/testplan.rst`, Coverage). The 13 points of the micro-op cache (CP35 to CP47) are not collected, because the cache is not built, and stand in the known-issues list |
| `formal` | SymbiYosys proves, without a bound, the free-list properties at 6, 8 and 12 entries, the FTQ pointer properties on `lv_ftq_ptr` at 4 and 6 entries and guard-tag ownership and release at 4 tags. The whole FTQ unit is checked to depth 12 at 4 entries (`doc/units/formal.rst`) |
| `formal-sim` | The same properties as concurrent assertions in the simulator |
| `mutants` | 30 deliberate one-line RTL faults, each applied to a copy: 26 killed, 2 proved equivalent (M03, M16), 2 waived with their reasons (M15, M30), all listed in the Livingston-FE Mutant Table |
| `checker-faults` | 20 planted checker faults, each caught by its named assertion |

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
reads the whole design and refuses latches, combinational loops, undriven and multiply driven nets),
`lint-uopc` and `elab-uopc` (the same two checks of the micro-op cache unit), `coverage`, `formal`,
`formal-sim`, `mutants`, `checker-faults` and `test` (unit and top-level tests in the simulator,
with the closing line `N passed, N failed`). These share one pool of jobs, the longest tests first,
and a check that fails is listed above the closing count. `.ci/run` installs what these need and
calls it. One top-level test runs with `make sim TEST=<program>`, `make synth` synthesizes the whole
block, `make pnr` lays out the units and `make pnr-block` times their layouts together (section
Physical design), `make measure-pred` runs the two predication targets alone, `make measure-bp`
sorts the direction mispredictions by branch and cause, and `make mutant-proofs` runs the
equivalence proofs of the mutants.

The predication sweep points run inside `make test`, and `make sweep` runs them alone. Each point
but the shipped one changes one table size or control field, and every point runs a subset of the
programs, which must match Spike and open at least one region (Livingston-FE Test Programs, section
Predication measurements and sweeps).

## Physical design

The physical checks run outside CI, and the team's tool commands are in `tools/`
(`tools/README.rst`). `make synth` synthesizes the whole block, `make pnr` lays out each unit at
full size on the asap7 platform at 2.5 ns and checks its routed netlist against the RTL, and
`make pnr-block` times the unit layouts together at the slow (WC) and fast (BC) corners. A unit is
signed off when every net is routed, the router reports no DRC violation, setup and hold slack are
not negative at both corners and the routed netlist is proved equal to its RTL. The flow, the
constraints and every figure are in Synthesis and Layout (sections Unit layouts and Assembled
timing).

Eleven of the fourteen units are signed off: `lv_bpd`, `lv_ftq`, `lv_ren`, `lv_pred`, `lv_itlb`,
`lv_dec`, `lv_conv`, `lv_crit`, `lv_csr`, `lv_thr` and `lv_csr_evt`. The other three miss as
follows (Synthesis and Layout, section Misses).

- `lv_icache` misses its own port budgets (setup by 84.8 ps at WC, hold by 3.7 ps at WC and 3.5 ps
  at BC) on paths from its inputs to the ITLB request and kill outputs, although every path through
  it meets in the assembled timing.
- `lv_btb` meets timing but leaves 31 router DRC violations on the pin edge of a macro column.
- `lv_align` meets timing and DRC, but its equivalence check gives no answer.

## Known issues

The tests listed in `dv/known_issues.txt` fail and stay in the suite. The items below are those
failures grouped, features and targets not met, and weaknesses found by analysis.

| Item | Reason |
|---|---|
| Direction accuracy | `kern_bp_periodic` misses its bound of 10 mispredictions per thousand conditional branches (section Measured results). Most of its mispredicted slots have no tagged hit or a new provider, and no branch stands out (lv_bpd Direction Predictor Datasheet, section Accuracy) |
| Cost of a p2 change | A p2 change of a fetched block costs the two cycles of the younger blocks it squashes. Predication steering and a slot that straddles the block end still refetch the block (three cycles), and in the straddling case the first block after a full flush keeps its p1 prediction |
| History after a back-end redirect | The restore is applied from registered retirements one cycle after the redirect, so the first two blocks after it are predicted with the folded and path history from before the restore. Their checkpoints are exact, so this costs prediction accuracy only |
| Speculative and committed history after a region | The speculative copies follow fetch order and the committed copies the retired true path, so they differ after a region until the next back-end redirect. This costs prediction accuracy only (`doc/predication.rst`) |
| Predication limits | A guard in the block in which an open region closes opens no region, because an FTQ entry holds one region. A straddling guard at the end of a block that a page cuts short, and a straddling jumper, are never predicated. In off epochs only good entries predicate, and at the default epoch length no entry reaches good within the first 65,536 instructions |
| Confidence thresholds | The allocation-versus-flush table uses a penalty per flush of `kern_hammock` of 12.6 cycles, and the back-end model gives 12.8 on the current RTL, of which 4.8 lie between dispatch and resolution (`make measure-pred`). A back end that resolves branches later needs the thresholds derived again |
| Assembled timing | `make pnr-block` meets 2.5 ns only with the unit clock roots balanced, as a block clock tree would balance them. The block has no floorplan and no clock tree, so the wires between units and from the block ports are not timed, and the least setup slack at WC, +108.2 ps, is all that is left for them (Synthesis and Layout, section Assembled timing) |
| Unit layouts not signed off | Three of the fourteen unit layouts are not signed off, each for the miss given in section Physical design |
| Cost of a predecode redirect | The aligner registers its predecode report, so that the check and the FTQ's rewrite, flush and repair lie in separate cycles, and each predecode redirect costs one cycle more than a redirect in the check cycle would. This costs bandwidth on code whose blocks the BTB does not yet hold |
| Sweep point `tage2` with `prand_1` | With two tagged components `prand_1` opens no region. Its two allocated entries are mispredicted too rarely to reach the confidence that opens a region, and the transaction-level model agrees with every update. The point also runs `prand_2`, which opens regions. With five tagged components `prand_1` opens regions again |
| Timing margin | The team's margin target of 125 ps on every path is not met. By the synthesis estimate the block meets 2.5 ns with +3.2 ps, and the assembled layouts with +108.2 ps at WC (Synthesis and Layout, sections Block synthesis and Assembled timing) |
| Loop with a trap in every visit | `kern_loop_trap40` misses the loop bound on seeds 2 to 10 (16.1 to 22.9, and 18.9 in `kern_loop_trap40_seed2`) and meets it on seed 1 (6.9). A back-end redirect leaves every loop count unknown until that loop's next exit and drops the training of the blocks that retired just before it, so a loop with a trap in every visit is predicted by the tagged components alone, and in this program their longest component shares one entry between the exit and the 20th execution. A mend would keep the retired blocks' training through a back-end redirect, which involves the rename unit's training-queue allocation (lv_bpd Direction Predictor Datasheet, section Limitations) |
| Loop predictor beside a predicated guard | A predicated guard in slot 0 shifts no history bit, so the loop predictor takes the direction of slot 1 as that of slot 0 and steps a loop entry of such a block wrongly until a wrong use invalidates it. Found by review, not measured (lv_bpd datasheet, Limitations) |
| Fill buffers after a partial flush | The cache drops the entries of a partial flush one cycle late, so a fetch that the flush names can still allocate a fill buffer in that cycle. Prefetch probes leave two buffers free, one for such a fetch and one for the demand miss after the flush, so the fetch takes the last free buffer only when a demand miss has already taken one of those two. This costs performance only and was found by reasoning, not measured |
| `kern_throttle` back edges | The back edges at 0x80000492 and 0x800004F8 are mispredicted in the first iterations of their loops. This follows from the specified training at retirement behind the slow pointer chase (lv_bpd datasheet, Limitations) |
| Formal scope | The whole FTQ unit, which must keep the input rules assumed by the unbounded proof of `lv_ftq_ptr`, is checked only to depth 12 at four entries. The guard-tag proof feeds the pool from its own model of region marking |
| Mutants M15 and M30 | Waived in `make mutants` (`doc/mutants.rst`). M15 is equivalent only under the history rules of the lv_bpd datasheet. M30 is believed equivalent, and no eqy proof on the current learner answered within 25 minutes |
| Unit testbenches not measured by coverage | The BTB, direction-predictor and several other unit testbenches run only in the simulator, so coverage of those units comes from the top-level tests |
| CI run time | `make ci` misses the team's aim of 70 CPU-minutes, and on a two-core machine also the half-hour aim (Livingston-FE Top-Level Testbench, section Cost) |
| Back-end model limits | PMP is not modelled and writes to misa are ignored. Interrupts arrive at any instruction only in the tests run against stepped Spike (`+spike_stepped=1`). The other tests take them where Spike run in batches takes them |
| Spike comparison of fences | Spike flushes its whole TLB on every SFENCE.VMA, so the comparison cannot catch a design that flushes more entries than a fence names |
| Open specification points | `doc/tlm.rst` lists the rules the transaction-level model found loose. One is still open: how long a retired block may wait for its training update |
| Micro-op cache not integrated | `lv_uopc` is not in the shipped build. The FTQ, cache, aligner, decode and predication changes of `doc/microarchitecture.rst` (section Micro-op cache path) are not built, no top-level test runs the cache path, its cover points CP35 to CP47 are not collected, and the cache targets (7-cycle hit redirect, 90% of blocks from the cache) are not measured |
| Micro-op cache timing | `make synth-unit UNIT=lv_uopc` misses 2.5 ns by 1,250 ps by the synthesis estimate. The worst paths run from the line RAM through the predecode check of u2 and the group select of the bypassed queue, and the f0 tag compare is about 1.3 ns of logic. u2 as specified does not fit one cycle, so its pipeline must change before the unit is integrated |
| Shared predecode check | `lv_pd_check` was factored from the aligner's f2 check, but the shipped aligner still holds its own copy of that logic, because the aligner with the shared module was not proved equivalent to the signed-off one. The two must be kept equal until the aligner instantiates the module with the cache path |
| Micro-op cache datasheet | Points found loose by the unit testbench: the substitution rule that spares a flagged jumper's target is not tied to the jumper's offset, a straddler at a line end is not checked on the cache path as it is on the fetch path, one drop event per cycle undercounts CNT_UC_DROP when two blocks are dropped together, and the guard flag of a p2 change and the u2 rule for a non-branch at the guard offset disagree |

## Layout

The repository is laid out as follows.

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
