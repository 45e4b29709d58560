=================================
Livingston-FE Top-Level Testbench
=================================

.. sectnum::

Structure
=========

The testbench (module ``tb`` in ``lv_tb.sv``) holds the block, a clock of 400 MHz and the
reset, and exchanges every port with a C++ harness through DPI-C once a cycle. At each rising
edge it passes the block's outputs of the cycle that ends to the harness, and writes the
partners' outputs for the next cycle with nonblocking assignments, so no partner output depends
on a block output of the same cycle. The checker ``lv_port_chk`` is bound into ``lv_fe_top`` and
holds the port rules of the interface specification as concurrent assertions. The other bound
checkers are listed in section Bound checkers. The port signals and the instance of the block are
in ``dv/tb/lv_fe_top_dut.svh``, which the X-reset testbench of the block netlist
(``dv/gl/lv_xreset_tb.sv``) includes as well.

The parameters of ``tb`` are listed below. They are set on the simulator command line, and the
sweep points of ``dv/sim.mk`` set them in the same way. ``tb`` passes both to ``lv_fe_top``,
and the checker of the critical table stops a run whose ``CRIT_N`` is not a power of two from 32
to 256. Every bound checker and model takes its parameters from the
module it is bound into, so it follows the build.

=========  =======  ====================================================
Parameter  Default  Meaning
=========  =======  ====================================================
CRIT_N     128      Entries of the critical-branch table (32 to 256)
TAGE_NUM   8        Tagged components of the direction predictor (2 to 8)
=========  =======  ====================================================

The harness in ``dv/harness/`` contains the partners of the block, which are listed in the
following table. They share one sparse memory into which the ELF program is loaded.

==================  ======================================================================
Model               Behaviour
==================  ======================================================================
L2 (AXI slave)      Four-beat INCR bursts of 128 bits, latency and jitter in cycles, bursts
                    returned out of order across IDs with interleaved beats, random arready
                    and gaps in R, SLVERR on every beat for a line outside RAM
Page-table walker   Sv39 and Sv48 walks from the root in req_satp. Returns the leaf as found.
                    Page fault for an invalid PTE, W without R, bits 63:54 set, a pointer
                    with D, A or U set, a pointer at level 0 or a non-canonical address.
                    Access fault for a PTE outside RAM
Back end            Executes the dispatched micro-ops and drives resolutions, retirements and
                    redirects, and stops the run at the store to ``tohost``. A load from
                    the slow range takes ``slow_latency`` cycles, or the latency of the
                    slow-load schedule, any other load 3
CSR requester       Set-up writes, an optional sweep of the register map and random
                    requests on the control-register port, each response checked against
                    a model of the register map
==================  ======================================================================

A slow-load schedule (``slow_schedule``) changes the latency of slow loads during the run, so
that a program can meet a memory whose speed changes between throttle epochs. Each step names a
count of retired true-path instructions and the latency from that count on. A load takes the
latency of the last step whose count has been reached at its own place in the retirement order,
which the back end estimates as the true-path instructions retired since reset plus the
micro-ops older than the load in its window. A load that runs ahead of retirement therefore
takes the latency of the step in which it will retire, not of the one in which it issues. The
throttle counts the same retirements, so a step at a multiple of the epoch length falls on an
epoch end, within the few retirements that each epoch end drops.

By default the back end resolves the two oldest executed micro-ops with a checkpoint in each
cycle and retires up to six micro-ops a cycle. Two options make it slower and less orderly. With
``be_res_mode=random`` it resolves one or two of them a cycle, the count and the micro-ops drawn
at random among all that have executed, and sends the older pick in slot 0. When the older pick
flushes, the younger one is flushed with it. With ``be_ret_mode=random`` it retires in order at
most *K* micro-ops a cycle, with *K* drawn uniformly from 1 to 6, and none in every tenth cycle,
which averages 3.15 a cycle. Both options draw from a generator of their own, seeded by ``seed``,
so the other random choices of a run stay the same. Neither changes ``lv_dis_ready`` or a region
rule.

A ``BACKEND`` line at the end of the run gives the two modes, the cycles with zero, one and two
resolutions, the resolutions that passed an older unresolved checkpoint, the mean retirement
limit, the cycles whose limit was zero, the true-path instructions retired per cycle and the
cycles with ``lv_dis_ready`` low.

Checks
======

A run passes when the program stores 1 to ``tohost``, every retired instruction up to that
store matches Spike's commit log, no model or assertion reports an error, and every enabled
measurement meets its limit. The testbench then prints ``PASS <test>``. Otherwise it prints
``FAIL <test>: <reason>`` and ends with an error exit.

The Spike comparison skips the boot ROM entries before the ELF entry and compares, in order,
the PC, the instruction word (a compressed instruction as its halfword or its expansion), the
integer and FP destination values and the memory accesses. Every CSR write of the run must be
among the CSR writes that Spike logs for the instruction, because Spike also logs aliases. The
comparison ends at the first store to ``tohost``, and the run must reach it in the same
position. A run that retires past the end of the log, or stops before that store, fails.

A run also fails when nothing retires for ``hang_cycles`` cycles or when it reaches
``max_cycles``.

Control-register requester
==========================

The requester drives the control-register port from the harness (``csr_model.cpp``). After every
reset it first writes the control registers named by the ``ctl_`` plusargs, in address order, and
the harness holds the back end's start redirect until these writes have their responses. With
``csr_sweep`` it then reads every control register, writes it with 0, all ones, one above its limit,
a legal value, its highest legal value and a value above bit 8, reads it back after each write and
restores its set-up value, writes 0xFFFFFFF8 to every counter and reads it twice, and reads and
writes eight unmapped addresses. These are the first address past each map (0x008 and 0x121), 0x13F
and 0x140 at the ends of a 6-bit counter index, 0x0FF, 0x1FF, 0x800 and 0xFFF. Random requests
follow at ``csr_rate`` percent of the cycles. They read the control registers (and write them only
with ``csr_ctl_writes``), read and write the counters and reach random addresses.

The model follows the register map of the interface specification. It expects every response
exactly two cycles after its transfer, ``lv_csr_req_ready`` low in the first cycle after reset and
high in every later one, an error with read data zero for an unmapped address, zero read data for
a write, and for a control register its reset value or its last write after clamping. The
counters whose events the ports show are predicted exactly from the events that the harness sees
in each cycle, with the timing of the specification. These are CYCLES, DISPATCHED, RETIRED,
MIS_COND, MIS_IND, MIS_RET, RDR_BE, RDR_RES, FLUSH, IC_MISS, ITLB_MISS, STALL_BE, RGN_CLOSE,
RGN_DIV and FALSE_PATH. A dispatch group or region status counts only when it transfers, so not in
a cycle with a back-end redirect or a flushing resolution. A misprediction counts when it takes
effect and goes to the counter of the type that its checkpoint had at its dispatch transfer
(conditional branch, indirect jump or call, return or swap). The harness learns that type a cycle
after the resolution and adds the event with the next cycle's, which gives the specification's
timing.
The seven micro-op cache counters (UC_HIT to UC_INVAL) are also exact. ``lv_fe_top`` holds their
event inputs at zero while ``lv_uopc`` is not in the build, so at the top level they must read zero
after reset and the last written value after a write.
FLUSH_AVOID is predicted exactly from the flush-avoided pulses of the transaction-level model
(``doc/tlm.rst``). The model steps at the falling edge, so the harness adds the pulse of a cycle
in the next one, ahead of that cycle's requests. Every other counter must never read below its
last read or its last write. STALL_PREG must also never
read above its last write plus the cycles since then in which the back end's own count of free
registers (``dv/harness/be_model.cpp``) is below 24 in either class. A stall needs fewer free
registers in r2 than the group has destinations, at most six, and r2's count can trail the back
end's by three groups of six: the group in the dispatch register, a group in transfer and one
cycle of retirement pushes. A ``CSR`` line at the end of the run gives the number of reads,
writes, unmapped requests and exact checks, the groups and statuses that a flush kept from
transferring while the back end was ready (``dropped_groups``, ``dropped_statuses``), the
mispredicted swaps counted, and for each counter the exact reads made after an event had changed
it since the last write or reset (``event_checks``).

``make regs-check`` regenerates the register header from the tables of the interface
specification and compares it with ``sw/lv_fe_regs.h``, and compares the addresses, reset values
and limits of ``rtl/include/lv_csr.vh`` and ``lv_ctl.vh`` with the same tables. The regression
runs it as the test ``regs_check``.

Measurements
============

The harness measures the figures below at the ports and prints each in a ``METRIC`` line.

======================  ===========================================================================
Figure                  Definition
======================  ===========================================================================
redirect_latency        Cycles from a back-end redirect or flushing resolution on its port (cycle 0)
                        to the first cycle with a dispatch group valid, which must start at the
                        target. A sample is left out when, before that cycle, a walk is
                        requested, a walk for the target's page is answered, or a line under
                        the target's fetch block is requested or returned on AXI. For a target
                        at page offset 0xFFE the next page and its first line count as well.
                        Lines are matched by page offset. Bound 8, or 9 for a 32-bit target at
                        page offset 0xFFE. The back end's free lists, restored by the flush
                        and pushed by every retirement up to cycle *t*, first hold the
                        integer and FP destinations of that group in cycle *t*. When *t* + 2
                        lies past the bound, rename cannot take the group in time, so the
                        bound becomes *t* + 2 and the sample is counted as a register wait
redirect_classes        Samples and longest latency of redirect_latency in each class below.
                        A sample can fall in several classes
redirect_ftq            Samples and longest latency of redirect_latency by the FTQ entries in
                        use in cycle 0, in eighths of the queue, the last bucket being the
                        full queue of 48. Printed when the FTQ monitor is bound
dispatch_bandwidth      Micro-ops transferred per cycle in the window
taken_bubbles           Window cycles per dispatched predicted-taken control-flow micro-op, minus one
branch_resolution       Cycles from the dispatch of a conditional branch that is not a guard to its
                        resolution, resolved in the window, with the mean of the mispredicted ones
flush_penalty           Cycles from the dispatch of a mispredicted conditional branch to the first
                        group of its correct path, for every flush that gives a redirect_latency
                        sample in the window, split at the resolution into back end and front end
predecode_redirects     Predecode redirects in the window and in the whole run, counted by a
                        probe bound into ``lv_fe_top`` (``dv/harness/pd_monitor.sv``) on
                        ``lv_pd_valid_f2`` outside the cycles of a full flush, and of these the
                        ones whose reported instruction straddles two fetch blocks
training_queue          Blocks transferred in the window, counted at their ``lv_dis_blk_end``
                        micro-op, and of these the ones with ``lv_dis_tq_valid`` low, whose start
                        found the training queue full
cond_mispredicts        Conditional branches that retire on the true path in the window, guards
                        left out, and of these the ones whose dispatched direction differs from
                        the retired one, with their count per thousand. Also the tracking errors,
                        a retired branch that is not the oldest dispatched one or a flushing
                        resolution whose checkpoint no dispatched branch holds
======================  ===========================================================================

The redirect classes are taken from the ports. The table lists them.

=======  ==========================================================================================
Class    Sample
=======  ==========================================================================================
res      Started by a flushing resolution
bred     Started by a back-end redirect
m, s, u  Privilege in force at the target, from the last back-end redirect
vm       Target fetched in S or U mode with translation on (satp mode not Bare)
region   A guard dispatched at or before the flushing micro-op had not resolved in cycle 0
held     The back end had held ``lv_dis_ready`` low on a valid group for 64 cycles or more up
         to cycle 0
rvc      First micro-op at the target is 16 bits long
wide     First micro-op is 32 bits long and lies in one line
line     First micro-op is 32 bits long and crosses a line end (target at line offset 62)
page     First micro-op is 32 bits long at page offset 0xFFE
=======  ==========================================================================================

The FTQ monitor (``dv/harness/ftq_monitor.sv``) is bound into ``lv_ftq_core`` beside the cover
monitor, in the same builds. In the middle of each cycle it passes the harness the entries from
the keep pointer to the tail (``lv_keep_ptr``, ``lv_tail``), which the room check of the FTQ
counts and which cover point CP10 reads.

The window starts when ``perf_warmup`` true-path instructions have retired and ends when
``perf_end`` have, by default at the ``tohost`` store. False-path micro-ops that retire as moves are
not counted, so a run with predication enabled covers the same instructions as one without. When a
limit is set on either window figure, a back end that stalls dispatch inside the window fails the
run, because both figures assume it never does. Micro-ops that a flush later removes are counted,
which matters only for loops that mispredict.

A second window, from ``perf2_warmup`` to ``perf2_end`` retired instructions, measures
taken_bubbles again with its own limit, so that one run checks two phases of a program. With it
set, each taken_bubbles line ends with the window it covers (``window=<start>-<end>``).

Predicated regions in the back end
==================================

The back-end model keeps one record for each guard tag, from the dispatch of its guard until
the tag is given to the next guard. It applies the rules below to every micro-op and fails the
run when one of them is broken.

=====================================  ==========================================================
Event                                  Model rule
=====================================  ==========================================================
Guard dispatched                       The tag must hold no micro-op of an earlier region that
                                       is still in the window. The guard must be a conditional
                                       branch with a checkpoint
Body or jumper dispatched              The tag must belong to a guard that has been dispatched
                                       and not flushed, and the micro-op must continue the run
                                       that follows its guard. The path holds the first body
                                       micro-op's value up to the first jumper and the other
                                       value after it. A region holds at most
                                       ``LV_RGN_UOP_MAX`` micro-ops and eight body micro-ops
                                       with a checkpoint
Region status accepted                 Must name a tag whose guard waits for its status. No
                                       status transfers in a cycle with a back-end redirect or a
                                       flushing resolution on the ports
Closed status and region end           The guard was predicted in the direction of the first
                                       path (taken only to its own target), there is at most
                                       one jumper, it is a JAL or conditional branch predicted
                                       taken to the start of the other path, and the first
                                       micro-op after the region lies at the reconvergence PC
                                       (the jumper's target, else the guard's target for a
                                       first path of 0 and its fall-through for 1). A diverged
                                       status excuses these
Guard issued                           Only after its status. Resolves with its real direction
                                       and next PC, mispredict low, and diverged as the status
                                       said. A diverged guard flushes every younger micro-op
Body or jumper issued                  Only from the cycle after the guard's resolution on the
                                       port. Checked again at every issue
True path                              Executes as an ordinary micro-op. A jumper mispredicts
                                       only on its direction, never on its substituted target
False path                             Copies the old mapping into the new one, reads no other
                                       source, never accesses memory or forwards store data,
                                       never traps, and resolves a checkpoint as fetched
                                       without a flush
False path at the head                 Retires with ``lv_ret_false_path`` high and no Spike
                                       record, is no trap or interrupt boundary and does not
                                       count as an instruction
=====================================  ==========================================================

At the ports, ``lv_port_chk`` checks that every status transfer names a guard that waits for
its status, that statuses arrive in the program order of their guards, and that no guard is
given a tag whose status is still owed. A flush clears what the flushed guards were owed.

``lv_rgn_ready`` is drawn apart from ``lv_dis_ready``. The mode ``hold`` keeps it low for
``be_rgn_hold`` cycles and then high for one to eight cycles. A ``REGIONS`` line at the end of
the run gives the guards, diverged guards, false-path and true-path body micro-ops retired,
interrupts taken at a region micro-op, the most micro-ops held behind a guard that waited for
its status, and the cycles with ``lv_rgn_ready`` low.

The self-test ``dv/harness/be_selftest.cpp`` drives the model from a small front end of its
own that predicates forward hammocks, either a guard fetched not taken with an optional jumper
(a JAL or a conditional branch) and an else-path, or a guard fetched taken to code that jumps
back between its fall-through and its target. Conditional branches inside a path may skip
forward within it. It sends statuses with a set share diverged and an optional lag,
and checks the resolution and retirement fields of every region micro-op. With a fault name it
breaks one rule once (``gtag`` gives a live tag, ``status`` sends a status twice, ``lose`` keeps
a freed register, ``mark`` flips a path, ``early`` ends a closed region before its
reconvergence PC) and passes only when the first error of the model names that rule. A fault
placed in a dispatch group counts once the group transfers, and an early end once the closed
status of its region transfers. When a flush removes the group or the guard first, the model
cannot see the fault, so the self-test places it again later. ``make test`` runs it as the tests
``unit_be_*`` (``dv/unit/be/unit.mk``) on the Spike logs of the programs named there.

Register conservation at the ports
==================================

The back-end model keeps both free lists as the rename chapter defines them: circular lists
reset to registers 32 and up in increasing order, popped from the head in slot order by every
dispatched destination, pushed at the tail with ``lv_ret_dst_old`` in slot order by every
retirement, with the head saved after each checkpointed micro-op. A flushing resolution
(misprediction or divergence) restores the head saved at its checkpoint, and a back-end
redirect sets the head to the committed head, one list length behind the tail. Every dispatched
``lv_dis_dst_preg`` must equal the register at the head of its class list, so a register that
is lost, duplicated or restored wrongly fails the run at the first destination that uses it.
False-path micro-ops free their old mapping like any other. The bound checker ``lv_ren_chk``
checks the same ownership inside rename every cycle.

The history checker ``lv_hist_chk`` leaves guards out of the global and path history at dispatch and
at every repair, whatever their forced direction, and leaves guards and false-path micro-ops out of
both committed copies. It checks the repair of every flushing resolution, diverged guards included,
and counts the repairs at diverged guards in its closing lines. Its repair model starts from a
speculative base that every retirement advances with the retired micro-op as it was dispatched or
last repaired, so false-path body branches and a jumper's substituted target stay in it. A back-end
redirect loads the base from the committed model. The committed copy of the design is compared every
cycle with its registered retirements applied, which is the value a restore reads. The speculative
buffer is observed with the bits of the last update written, which the design writes one cycle late.
After a back-end redirect the history and path are compared two cycles later and the folded copies
three cycles later.

The return-stack checker ``lv_ras_chk`` keeps its own committed return stack from the retirement
port (every true-path call, return and swap, in slot order) and compares the design's committed
stack and pointer with it every cycle, with the registered retirements applied. Two cycles after
a back-end redirect it compares the speculative stack and pointer with the model as it stood after
the retirements of the redirect cycle. It also fails a run when a block is in p2 in the cycle
after a repair that pushes, because the pushed entry is written only at the end of that cycle.

The flag checker ``lv_flag_chk`` is bound into region marking. It fails a run when a guard flag
reaches decode on a slot that is not a conditional branch (a slot with a fetch fault excepted),
when the registered descriptor is not the guard's own entry, or when the aligner's register read
the descriptor of another entry.

Bound checkers
==============

Every checker below is bound by module (``bind lv_xxx lv_xxx_chk``) and connected through the
ports and signals of the module it is bound into, so it follows that module wherever the block
instantiates it. All of them are compiled into every top-level test run from the RTL (``TB_SV``
in ``dv/sim.mk``), and a failed property stops the run with the message of its action block. A
checker that keeps a reference model of its queue prints its counts in a closing line, so a log
shows whether the queue was used. The unit testbenches of the cache, the FTQ and region marking
bind ``lv_fb_chk``, ``lv_cq_chk`` with ``lv_tq_chk`` and ``lv_rest_chk``, and ``lv_tag_chk`` as
well.

The queue checkers model the queue from its own push and pop events and compare the module's
count and popped data with the model. Their properties use implication and ``$stable`` only,
because the Verilator build of the testbench does not check the sequence operators ``or``,
``within`` and goto repetition. The table lists the checkers and their properties.

=============  ================  ===============================================================
Checker        Bound to          Properties
=============  ================  ===============================================================
lv_port_chk    lv_fe_top         Port rules of the interface specification
lv_rst_chk     lv_fe_top         In the first cycle after reset the block offers nothing and
                                 refuses a control-register request, and no partner sends an R
                                 beat, a walk response, a resolution or a retirement. Prints the
                                 traffic at each reset during a run (section Reset during a run)
lv_hist_chk    lv_fe_top         History repair at every flushing resolution (section Register
                                 conservation at the ports)
lv_ib_chk      lv_align_ib       No write past 48 instructions. The written instructions are the
                                 first ones of the cut vector, and no block is written in the
                                 cycle of a withdrawal. The count equals the instructions written
                                 minus those read and withdrawn. Slot 0 is offered whenever an
                                 instruction is readable, and every offered slot holds the next
                                 oldest instruction with its PC, word, FTQ index, block end,
                                 prediction, branch slot, fault and region fields. A p2 change
                                 keeps part of the block written in the cycle before, and its
                                 last kept instruction is offered with the new block end and
                                 direction in that cycle already, unless it faulted
lv_btb_chk     lv_btb_main       Update ready low in the first cycle after reset. An update
                                 offered and not taken keeps its payload. Steal high exactly
                                 when the write queue holds two updates, and no lookup in a
                                 steal cycle. Write queue as lv_fifo_chk with set, entry, way,
                                 live and hit bits, a full queue written in the same cycle
lv_fifo_chk    lv_bpd_tage,      No push when full, no pop when empty, count equal to pushes
               lv_bpd_bim        minus pops, popped data equal to the oldest pushed, and a full
                                 queue popped within three cycles, as the two cycles after a full
                                 flush do not steal p0 (binds in ``lv_bpd_chk.sv``)
lv_hs_chk      lv_ftq_tq         BTB and direction-predictor updates, one instance each. An
                                 update offered and not taken keeps its payload, and falls
                                 without a transfer only in the cycle of a full flush and the
                                 next cycle
lv_cq_chk      lv_ftq_cq         Copy queue: at most 64 pairs, count equal to pushes minus pops
                                 with a full flush emptying it, one pop in every cycle that holds
                                 a pair outside a full flush, pairs popped in push order with
                                 their FTQ pointer and training-queue index, and the training
                                 queue written with that index in the next cycle. The keep
                                 pointer of the room check is the oldest pending copy, or the
                                 head, of the cycle before, absent after a full flush, and never
                                 past the oldest pending copy or the head
lv_tq_chk      lv_ftq_tq         Blocks end at retirement in training-queue order, at most 64
                                 retired entries wait, the head loads only a retired entry, and
                                 the head pointer counts the loads
lv_trn_chk     lv_ftq_tq         Training update offered within 256 counted cycles after its
                                 block retires (``doc/units/ftq.rst``)
lv_rec_chk     lv_ftq_core,      The record of the block fetched last and the waiting rest in
               lv_align          ``lv_ftq_tail``, the aligner's record of the block before and
                                 its registered predecode report never name an FTQ index that
                                 the flush mask of the cycle before set, one instance each
lv_report_chk  lv_fe_top         In the cycle after a failed predecode check the aligner writes
                                 nothing, and in the cycle after a predecode redirect it writes
                                 only the redirecting block's index. A report never names the
                                 block in p2 and never meets an applied p2 change. A straddler
                                 still held after a predecode redirect waits for its rest at the
                                 redirect target
lv_rest_chk    lv_ftq_core       The p0 straddle flag equals a p0 end one halfword past the
                                 fall-through end. Rest register 1 holds the block request of
                                 the cycle before when its rest starts to wait, and keeps it
                                 while the rest waits
lv_copy_chk    lv_fe_top         The predication unit's copy of the FTQ index, start PC, slots,
                                 targets and p1 target of a live p2 block equals the FTQ's p2
                                 registers, and no p2 change reaches the aligner in a cycle in
                                 which one waits for its block in f2
lv_loop_chk    lv_bpd_loop       No two valid loop entries share a tag and slot. The fields of
                                 the loop checkpoint fill its width exactly (checked when the
                                 simulation starts)
lv_fb_chk      lv_icache_fill    Allocation only of a free buffer and never for a line that a
                                 live buffer fetches. Buffers in use equal allocations not yet
                                 ended. One address per fill, holding the buffer's line address.
                                 Data beats only for a sent burst and at most four. The installed
                                 line carries its buffer's tag, set and four beats in order
lv_icache_chk  lv_icache         Burst shape, one burst for each ID, ``rready`` duty, f1 block
                                 held until taken, one ITLB request for each accepted fetch or
                                 probe, fetch ready after a flush (``dv/unit/icache``)
lv_itlb_chk    lv_itlb           Walk request held with its payload until ready, no request
                                 while a response is owed, a missed lookup requests its walk in
                                 the next cycle, a walk starts only when none is outstanding,
                                 busy flag equal to a request or an owed response, and no
                                 response without a request
lv_tag_chk     lv_dec_tag        No allocation from a full pool or of a tag still held. The pool
                                 count equals allocations minus releases and checkpoint
                                 restores. Tags are released in allocation order and only after
                                 their region ended
lv_rgn_chk     lv_dec_tag        At most 16 tags held, status pointer among them, a status
                                 offered only after its region ended and its guard transferred,
                                 and held until it transfers or a flush removes it
lv_flag_chk    lv_dec_rgn        Guard flags only on conditional branches, descriptor of the
                                 guard's own entry, read by the guard's own entry
lv_csr_chk     lv_csr            Request ready low in reset and in the first cycle after it and
                                 high in every later cycle. The request stage holds exactly the
                                 transfers. A response exactly two cycles after each request,
                                 with the error bit set exactly for an unmapped address and zero
                                 read data for a write or an error
lv_crit_chk    lv_crit           Learner hand-off of the critical table
lv_thr_chk     lv_thr            Throttle states and verdicts
=============  ================  ===============================================================

Planted faults of the checkers
------------------------------

Each checker added for the queues and handshakes above, and the loop checker, has a planted-fault
run. The faults are deliberate test bugs, listed in ``dv/checkers/faults.tsv`` with the file, line
and text they change. ``make checker-faults`` (``dv/checkers/faults.py``) applies each fault to
its own copy of ``rtl/`` under ``build/faults/`` and runs one short top-level test on that copy. A
fault counts as caught only when the test fails and the first error of the run comes from the
action block of the assertion named in its row, with the message of the right checker instance. A
test that passes, fails by another check (the Spike comparison, a partner model or another
checker), does not build or runs out of time is reported as a miss, and the target then fails.
``make ci`` runs the target, one run at a time, beside the regression. Its cost in the last clean
CI run is given in section CI run (Cost).

The faults and the results of the last run are listed below.

=====  ==================  ===============  ==============================  ==============  ======
Fault  Checker             Assertion        Fault in the copy               Test            Result
=====  ==================  ===============  ==============================  ==============  ======
F01    lv_ib_chk           a_occupancy      Buffer count not lowered by     isa_alu         Caught
                                            reads
F02    lv_btb_chk (queue)  a_no_overflow    Update ready ignores a full     rand_1          Caught
                                            queue
F03    lv_fifo_chk         a_no_underflow   Tagged queue pops when empty    isa_alu         Caught
F04    lv_itlb_chk         a_req_stable     Walk request dropped without    vm_sv39_stress  Caught
                                            ready
F05    lv_tag_chk          a_release_order  Tag released before its region  kern_hammock    Caught
                                            ended
F06    lv_csr_chk          a_req_stage      Request stage set without       isa_alu         Caught
                                            ready
F07    lv_fifo_chk         a_no_underflow   Bimodal queue pops when empty   isa_alu         Caught
F08    lv_cq_chk           a_order          Copy queue stores the index of  isa_alu         Caught
                                            slot 0 for every slot
F09    lv_tq_chk           a_load_retired   Head loaded before its block    isa_alu         Caught
                                            retired
F10    lv_fb_chk           a_install        Every beat written to the       isa_alu         Caught
                                            first quarter of the line
F11    lv_icache_chk       a_tlb_req_fetch  Fetch sent to the ITLB with     isa_alu         Caught
                                            the probe address
F12    lv_rgn_chk          a_stat_ready     Status offered before its       kern_hammock    Caught
                                            region ended
F13    lv_hs_chk           a_stable         Training register reloaded      kern_loop_nest  Caught
                                            while a direction update waits
F14    lv_rec_chk          a_rec_dropped    Every fetch recorded as the     flush_reuse     Caught
                                            last, kept or dropped
F15    lv_rec_chk          a_rec_dropped    Every f2 block recorded as the  flush_reuse     Caught
                                            block before, kept or dropped
F16    lv_rest_chk         a_p0_straddle    Slot 0 of the L0 checked for a  straddle_br     Caught
                                            straddle with the offset and
                                            length of slot 1
F17    lv_rest_chk         a_rest1_held     Rest register 1 reloaded while  straddle_br     Caught
                                            its rest waits for fetch
F18    lv_flag_chk         a_read_entry     Descriptor entry register       pred_types      Caught
                                            loaded from the second guard
F19    lv_report_chk       a_report_rest    Report kept although the FTQ    uc_fencei       Caught
                                            withdrew the checked block
F20    lv_loop_chk         a_unique         A slot that hits a loop entry   kern_loop_nest  Caught
                                            asks for another
=====  ==================  ===============  ==============================  ==============  ======

``lv_rst_chk`` has no planted fault. The outputs that its first-cycle properties cover are
flops under the asynchronous reset or decoded from them, and they still hold their reset values
in that cycle. A one-line fault in them therefore breaks the reset rules while ``rst_n`` is low
as well, where ``lv_port_chk`` fails the run first. Its traffic report is held to each reset
test by the check after the run (section Reset during a run).

Interrupts at any instruction
=============================

Spike run in batches samples interrupts only at a batch start and around CSR instructions. Run
in its interactive mode (``-d``) with the single command ``rs`` from a command file, it steps
one instruction per call and samples interrupts before every instruction, so an interrupt
raised by a store to ``msip`` is taken before the next instruction. Timer and HTIF still
advance every 5,000 steps, and a trap or an interrupt counts as one step without a record.
With ``+spike_stepped=1`` the model samples interrupts before every true-path instruction and
counts steps the same way. ``make`` builds the log of such a test as
``<program>.step.spike.log``.

A false-path micro-op never forms a boundary, so an interrupt raised inside a region is taken
before the next true-path micro-op, and the saved PC is the one Spike saves. The test
``intr_step_stepped`` raises ``msip`` in one arm of a hammock, which places the interrupt
inside the region when the hammock is predicated. ``intr_region_stepped`` runs ``intr_region``
the same way. ``pred_intr_t3_stepped`` raises ``msip`` from stores at every body position
but the last of both paths of a type 3 hammock, so the interrupt is taken next to a body
micro-op or the jumper, under either direction of the guard.

Cover points
============

A ``COVER`` line at the end of the run gives the test-plan cover points that are visible at the
ports. Counted points show the number of hits, and the others list the values seen.

=====  ==================================================================================
Point  Taken from
=====  ==================================================================================
CP1-4  Retired 32-bit instruction at a block, line or page end (CP3 untranslated, CP4
       translated, from the privilege and satp of the last redirect)
CP5    First micro-op after a redirect is a 32-bit instruction at a line end
CP6    Dispatched compressed control-flow instruction on the last halfword of an aligned
       32-byte block
CP7    Retired taken transfers eight instructions apart whose PCs repeat with a period of
       16 or 17
CP8    Retired call depth above 32
CP9    Mispredicted resolution of a JALR or indirect call, from the dispatched type
CP11   Trap causes, read from mcause or scause at each trap redirect
CP12   Back-end redirect kinds, after the start redirect
CP13   SFENCE.VMA forms (1 ASID, 2 address, 3 both, 0 neither)
CP14   Leaf levels of successful walks
CP15   Privilege modes given by redirects
CP16   Instruction page fault dispatched and then removed by a flushing resolution
CP17   Interrupt causes
CP19   Retired backward conditional branch seen both taken and not taken
CP20   Static rounding modes 0 to 4 and dynamic (7) of dispatched FP operations
CP21   Interrupt taken inside the body of a forward branch that fell through
=====  ==================================================================================

CP10, CP18, CP30 and CP31 are taken inside the block by the bound cover monitors
(``doc/testplan.rst``, Cover points). The same monitor sends the descriptors that the learner
writes and the body limit, from which CP29 tells the end rule of each diverged region. The line
also gives ``C3``, the divergence flushes that found a younger guard dispatched.

Reset during a run
==================

With ``reset_at`` set, ``rst_n`` is asserted at the falling edge of that cycle and released at a
rising edge ``reset_length`` cycles later. With ``reset_event`` set instead, the reset is
asserted at the falling edge that follows the ``reset_event_n``-th event of that kind on the
ports, given in the table below. The reset then meets that port in mid-traffic, wherever the
timing of the block puts the event.

=====  =======================================================================
Event  Port event that starts the reset
=====  =======================================================================
walk   Walk request accepted by the walker
bred   Back-end redirect, the start redirect after reset counted as the first
fill   AXI read address accepted
res    Cycle with at least one resolution
csr    Control-register request accepted
=====  =======================================================================

The L2, the walker, the back end and the CSR requester are reset with the block. The memory is
loaded again from the ELF file, the back end restarts the program from its entry with the start
redirect in the first cycle after reset, and the Spike comparison starts again from its first
entry. The CSR requester also offers a request in that first cycle, which must not transfer.
The L2 and walker models keep their ready low in that cycle.

The reset checker ``lv_rst_chk`` prints a ``RESET_TRAFFIC`` line at each reset during a run. A
port counts as in traffic when a burst or walk is outstanding or requested, a control-register
request is in flight or offered, a back-end redirect has not yet been followed by a dispatch
transfer, or, for dispatch, resolution and retirement, when the port was valid in one of the
last eight cycles. A ``RESET_FIRST`` line gives the redirect, the control-register request and
ready, and the partner readies of the first cycle after that reset. The reset tests run
``dv/scripts/require_reset.py`` after the run, which fails a passed run when a port that the
test names was idle at the reset, or, for a test that checks the first cycle, when that cycle
lacked the start redirect, the refused control-register request, or ``lv_dis_ready`` and
``lv_rgn_ready`` high.

Plusargs
========

Every option is a plusarg of the form ``+name=value``.

=====================  ==========  ========================================================
Plusarg                Default     Meaning
=====================  ==========  ========================================================
test                   unnamed     Name printed in the verdict line
elf                                Program, required
spike_log                          Spike commit log, required (``none`` turns it off)
seed                   1           Seed of every random choice in the harness
max_cycles             2000000     Cycle limit
hang_cycles            20000       Cycles without a retirement before the run fails
reset_cycles           5           Length of the reset at the start
reset_at               0           Cycle of a reset during the run (0 for none)
reset_length           3           Cycles of that reset
reset_event            (none)      Port event that starts that reset instead (walk, bred,
                                   fill, res or csr)
reset_event_n          1           Number of the event that starts it
ram_base, ram_size     0x80000000  RAM region (256 MiB), as given to Spike
l2_latency             12          Cycles from AR to the first beat
l2_jitter              0           Extra random latency, 0 to this value
l2_backpressure        0           Random arready (70%) and R gaps (20%)
l2_in_order            0           Bursts in request order without interleaving
ptw_latency            4           Cycles per PTE read
ptw_backpressure       0           Random req_ready (60%) and extra latency
be_stall_mode          none        Dispatch backpressure: none, random or bursty
be_stall_percent       30          Share of stalled cycles
be_issue_jitter        0           Percent of micro-ops issued late
be_res_mode            oldest      Resolution order: oldest, or random (one or two
                                   executed branches a cycle, picked at random)
be_ret_mode            full        Retirement rate: full (six a cycle), or random (at
                                   most 1 to 6 a cycle, none in every tenth cycle)
be_rgn_mode            none        Region-status backpressure: none, random, bursty or hold
be_rgn_percent         30          Share of cycles with ``lv_rgn_ready`` low
be_rgn_hold            400         Cycles low in the hold mode
slow_base, slow_size   0x8F000000  Slow range (16 MiB) of the memory map
slow_latency           100         Cycles of a load from the slow range
slow_schedule          (none)      Slow-load schedule, comma-separated ``retired:latency``
                                   steps in rising order of the count (section Structure).
                                   A malformed list fails the run before the first clock
spike_stepped          0           The Spike log comes from stepped Spike
csr_rate               1           Percent of cycles that start a CSR request
csr_sweep              0           Sweep the register map after the set-up writes
csr_ctl_writes         0           Let random requests write the control registers
ctl_pred_en            (none)      Set-up write of CTL_PRED_EN, and likewise
ctl_body_max                       CTL_BODY_MAX, CTL_LEARN_WIN, CTL_CRIT_WIN,
ctl_learn_win                      CTL_EPOCH_LEN, CTL_THR_SHIFT and CTL_THR_PERIOD.
ctl_crit_win                       A register without its plusarg keeps its reset
ctl_epoch_len                      value
ctl_thr_shift
ctl_thr_period
spike_csr, spike_mem   1           Compare CSR writes and memory accesses
perf_warmup            0           Retired instructions before the window
perf_end               0           Retired instructions at the end of the window
max_redirect_latency   9           Bound for a straddling target, one less for any other
                                   (0 turns the check off)
min_dispatch_bw        -1          Minimum micro-ops per cycle (negative turns it off)
max_cond_mpki          -1          Maximum mispredictions per thousand conditional branches
                                   in the window (negative turns it off). With a limit, a
                                   tracking error or a window without a conditional branch
                                   also fails the run
max_taken_bubbles      -1          Maximum bubbles per taken branch (negative turns it off)
perf2_warmup           0           Retired instructions before the second window
perf2_end              0           Retired instructions at the end of the second window
                                   (0 turns the window off)
max_taken_bubbles2     -1          Maximum bubbles per taken branch in the second window
                                   (negative turns it off)
max_ras_mispredicts    -1          Maximum mispredicted returns and swaps, leaving out each
                                   PC's first four resolutions (negative turns it off)
guard_syms             (none)      Comma-separated program symbols of guards, each of which
                                   must open at least one region. A ``GUARD`` line gives the
                                   count of each
max_pd_straddle        -1          Maximum predecode redirects at straddling instructions in
                                   the window (negative turns it off). The run fails when the
                                   probe is not bound or the window never starts
trace_start            0           First cycle of the port trace
trace_end              0           Last cycle of the port trace (0 turns it off)
=====================  ==========  ========================================================

Running
=======

``make test`` runs the tests of the unit make files (``dv/unit/*/unit.mk``, the stepped and
control-register runs among them), the model self-test of ``dv/tlm/tlm.mk`` and every top-level test
in the list of ``dv/sim.mk``, the four predication measurement runs and the two checks of their
targets included (Test Programs, section Predication measurements and sweeps). A single program runs
with ``make sim TEST=<program> SEED=<n> PLUSARGS="..." NAME=<name>``, and ``make vl-sim`` runs it
with the Verilator build of the same testbench. Each run leaves ``build/tests/<name>/`` with the
simulator log, a ``result`` file holding the verdict line and a ``time`` file with the start and end
of the run and its CPU time.

The tests start in the order of their CPU times in ``dv/scripts/test_cost.txt``, longest first,
so that a run on two cores does not end on one long test. A test missing from that file starts
before all others. ``dv/scripts/test_times.py table build/tests dv/scripts/test_cost.txt`` lists
the times of the last run and brings the file up to date.

With ``trace_end`` set, the log holds a ``TRACE`` line for every cycle of the trace. It gives the
back end's window, its held checkpoints and its free integer and FP registers, then the
dispatch group (first PC, size, each checkpoint with its predicted direction and training-queue
index, ``(held)`` without ``lv_dis_ready``), the resolutions (``!`` for a misprediction, ``~`` for
a divergence, then the next PC), a back-end redirect, the retirement count, the AXI address and
data transfers, and the walk requests and answers.

CI run
======

``make ci`` first builds the programs, their Spike logs, the harness library and the self-tests
(``test-build``). It then starts the checks (``coverage``, ``formal``, ``mutants``,
``checker-faults``, ``lint-verilator``, ``lint-slang``, ``elab``, ``formal-sim``, ``lint-uopc`` and
``elab-uopc``) and every run of ``make test`` in one pool of make jobs, the runs in the order of
their CPU times. The closing line is the count of passed and failed tests, and the target fails when
a test fails outside ``dv/known_issues.txt`` or a check fails.

Each top-level run compiles the design in the simulator and then runs it, and its time file counts
both. The compile cannot be shared among runs, because the simulator shares a compiled model only
among runs that load no foreign code, and every run loads the harness library
(``tools/README.rst``). It is also a small share, because a run stopped after its first cycle takes
1.0 to 1.6 CPU-seconds, against 5 to 594 for whole runs in the run of section Cost. A mutant or a
planted checker fault runs one or two tests on its own copy of the RTL, so it has no compile to
share either.

Above the closing line the summary gives the CPU time of the timed runs, of ``test-build`` and
of each check, and of the whole run. These come from ``times`` of the shells that start each
make call, written to ``build/ci/<name>.time`` and ``build/ci/time`` in the format of a test's
time file, so every process of the run is counted once.

Cost
----

The last run of ``.ci/run`` (``make -j8 ci``) on a clean clone, with an empty ``HOME`` and no
other work on the machine, ran on a machine whose ``nproc`` gives 8 and whose ``/proc/cpuinfo``
names an Intel Xeon at 2.6 GHz. It used 4,706 CPU-seconds (78.4 CPU-minutes) by its summary line,
and ``make ci`` took 12.1 minutes of wall time after the installation steps. The aim of 70
CPU-minutes is missed. Its summary divides the time as below, and
``dv/scripts/test_times.py table`` divides the timed runs by kind.

================================================  =====  =======
Part                                              Runs   CPU s
================================================  =====  =======
Directed programs and kernels                     86     1,501
Random predication programs (prand)               37     538
Backpressure variants (``_stress``)               26     432
Reset variants (``_reset``)                       21     425
Sweep points                                      18     294
Random programs (rand)                            26     183
Stepped-interrupt, bursty and random-start runs   10     128
All top-level runs with a time file               224    3,500
``coverage``                                             509
``formal``                                               284
``mutants``                                              95
``checker-faults``                                       77
``test-build``                                           66
Lints, elaborations and ``formal-sim``                   29
Unit tests without a time file, make itself              146
Whole run                                                4,706
================================================  =====  =======

By this figure a two-core machine of the same speed would need about 40 minutes for ``make ci``,
which misses the half-hour aim and stays within the two-hour limit.

The simulated cycles take the time, not the compile. To keep the cost per cycle down, the
predication-table observer passes an entry to the model only in a cycle in which it changed,
because the model keeps the values it was given last. The history checker builds its age mask and
its folded copies a word at a time, and the cover monitor scans the 32 throttle states only in a
cycle in which one of them moved.
