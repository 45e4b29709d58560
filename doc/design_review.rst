===========================
Livingston-FE Design Review
===========================

.. sectnum::

Method
======

The plan was reviewed before design work by reviewers who had only the requirements and the
plan, and a second review of the plan followed. Each finding below was shown with a concrete
failing case. The table gives the case, its severity, the fix that is now in the specification
and the test or run that covers it.

First review
============

The findings of the first review are listed below.

=====  ================================================  ============  ===========================================  =============================================
ID     Failing case                                      Severity      Fix                                          Covered by
=====  ================================================  ============  ===========================================  =============================================
DR-1   FTQ entries lived until retirement, so a          Missed        An FTQ entry ends when its last micro-op is  ``kern_redirect_full`` (latency check on
       mispredict behind a stalled ROB head left the     requirement   renamed. Branch state moves to a 16-entry    every redirect, at least 20 of them with
       FTQ full and the restart block waiting                          snapshot table, training data to a 64-entry  the FTQ full behind a long load),
                                                                       training queue that drops blocks when full   ``unit_ftq_full``
DR-2   A type 2 jumper's substituted target looked like  Data          Jumper flag and substituted target in the    ``pred_btb`` (type 2 and 3 regions with the
       a wrong direct target to predecode, which         corruption    FTQ entry, BTB-missed jumpers adopted,       jumper resident and missed in the BTB),
       skipped the other path                                          region closes only after the other path      ``pred_types``, ``unit_pred_rgn``,
                                                                       starts, failed checks end it as diverged     ``unit_predrgn_*``
DR-3   The guard's checkpoint index was chosen in r2,    Data          Checkpoint indices are allocated in de       ``pred_edges`` (guard and body in one group,
       after de had marked the body with it              corruption                                                 body over several groups, checkpoint
                                                                                                                    exhaustion at the guard), ``unit_ren_*``,
                                                                                                                    ``unit_rgn_*``
DR-4   Returns and indirect calls took no checkpoint,    Data          Every micro-op that can resolve as           ``call_deep``, ``indirect_calls`` against
       so their mispredicts left wrong-path mappings     corruption    mispredicted, every JALR form included,      Spike, with the rename conservation checker
                                                                       takes a checkpoint
DR-5   Repair from the block checkpoint plus the         Invariant     Each FTQ entry keeps a shifted flag per      ``unit_ftq_redir``, ``unit_ftq_s1`` (repair
       corrected outcome lost the shifts of older        violation     slot, repair replays the older shifts        commands against a model), and the history
       slots in the same block                                                                                      checker bound at the top level
DR-6   A resolution for a squashed micro-op named a      Data          Stale resolutions are forbidden at the       Port checker (``lv_port_chk``) and the back-end
       reused checkpoint index                           corruption    port, same-cycle pairs are ordered by age    model's own check, in every top-level test
DR-7   An interrupt after a guard that resolved taken    Data          False-path micro-ops never form a trap or    ``pred_intr``, ``pred_intr_pos``,
       saved a PC inside the false body                  corruption    interrupt boundary                           ``intr_step_stepped`` (interrupts inside
                                                                                                                    regions of each type against Spike)
DR-8   Reset with a fill outstanding let the old burst   Data          The AXI slave and the walker share rst_n     ``*_reset`` top-level tests, ``unit_icache_rst``
       fill a reused buffer                              corruption    with the block
DR-9   A target at page offset 0xFFE needed two blocks   Missed        The block in p0 goes straight to f0 when     Latency check of every top-level test (bound
       and reached dispatch in cycle 10                  requirement   the FTQ holds no unfetched entry             9 for such a target), ``kern_redirect``
DR-10  The 18-bit epoch counter saturated at low IPC,    Missed        Prescaled counter, saturated on-epoch        ``unit_thr_lowipc`` (loss rule at low IPC),
       and a threshold shift of 3 hid a 6% loss          requirement   counts as a loss, reset shift keeps the      ``unit_thr_*``, the throttle model in every
                                                                       hidden loss below 3%                         top-level test
DR-11  More than 16 taken blocks thrashed an LRU L0 BTB  Performance   L0 replacement that does not thrash, and     ``kern_bw16`` (target), ``kern_bw17``
                                                                       the bandwidth loop fits the L0               (measured and reported)
=====  ================================================  ============  ===========================================  =============================================

Second review
=============

The findings of the second review are listed below.

=====  ================================================  ============  ===========================================  =============================================
ID     Failing case                                      Severity      Fix                                          Covered by
=====  ================================================  ============  ===========================================  =============================================
R2-1   A predication entry trained in one address space  Data          de compares the guard's decoded target with  ``pred_vm`` (a satp switch to another branch
       matched another branch at the same PC after a     corruption    the reconvergence PC or the other path's     at a trained PC), ``unit_rgn_err``
       satp write, and the region closed at a wrong                    start and ends the region as diverged on a
       reconvergence point                                             mismatch
R2-2   A guard tag was reused while body micro-ops of    Hang or data  Guard tags are a pool of their own, freed    ``pred_flush`` (tag reuse while a body
       the old region still named it                     corruption    when the region's last micro-op retires or   micro-op waits on a missing load),
                                                                       is flushed                                   ``unit_rgn_*``, guard-tag checks of the port
                                                                                                                    checker
R2-3   An indirect jump became the jumper, and its       Data          Only direct jumps and conditional branches   ``pred_indirect`` (an indirect jump as
       wrong target was never detected                   corruption    can be jumpers                               would-be jumper), ``unit_conv_*``
R2-4   A trap redirect names no checkpoint, and the      Invariant     Committed copies of global history, path     ``unit_ftq_*`` (committed copies and restore),
       snapshots of younger branches may be released,    violation     history and return stack, advanced at        the history checker on back-end redirects,
       so history and return stack could not be                        retirement and restored on every back-end    trap and interrupt programs against Spike
       restored                                                        redirect
R2-5   A line install or a training write took the       Missed        The cache holds completed lines and the      ``unit_icache_*`` (assertion on the two slots
       second fetch or prediction slot after a           requirement   tables hold training writes during the two   after a flush), ``unit_ftq_*`` (training hold),
       redirect, so a page-end target reached                          cycles after a full flush                    latency check of every top-level test
       dispatch in cycle 10
=====  ================================================  ============  ===========================================  =============================================

Code review
===========

The RTL of the fetch path and rename was read against the house rules and timed as a whole
block. The findings are listed in the following table.

=====  ================================================  ============  ===========================================  =============================================
ID     Failing case                                      Severity      Fix                                          Covered by
=====  ================================================  ============  ===========================================  =============================================
CR-1   The f2 path had no margin. The instruction        Missed        The starts are computed per group of four    ``make synth``: the buffer write and the
       starts were a chain over the 16 halfwords,        requirement   halfwords for both states of the group's     region fields are off the worst paths, but
       followed by the slot check, the predecode                       first position. Clean, kept-up-to and        the predecode redirect into the FTQ pointers
       redirect and the buffer write. The block                        later vectors are ORs, the redirect fields   leaves +0.3 and the 125 ps target is not met
       estimate left +1.3 ps, and the predecode                        an OR of the causing position. Buffer ranks  (open). An equivalence proof of the old and
       redirect into the PC register read -269 ps                      and bank selects come from the cut vector,   new ``lv_align_f2``, every top-level test
       before buffering                                                and only the write count from the valids.    against Spike with the redirect latency check
                                                                       The f2 payload loads on the ready, not the
                                                                       take, and jumpers are adopted by position
CR-2   ``lv_ftq`` (1,012 lines) and ``lv_ren`` (798      Rule          Split along their functions:                 ``unit_ftq_*``, ``unit_ren_*``, ``formal-sim``,
       lines) were over the module-size rule                           ``lv_ftq_redir``, ``lv_ftq_entry``,          the FTQ and rename mutants, top-level tests
                                                                       ``lv_ftq_ptr``, ``lv_ren_r1``,
                                                                       ``lv_ren_r2``. ``lv_icache`` holds about
                                                                       460 lines of logic and stays whole
CR-3   ``lv_ren_dep`` (and the other rename modules)     Rule          Port widths and group counts derived from    ``make lint``, ``unit_ren_*``
       declared ports with literal widths and counts                   the shared parameters
       with literal sizes
CR-4   The p2 override path into the 48-entry squash     Missed        None needed yet. The tagged predictor        ``make synth`` with the tagged predictor
       mask failed by 309 ps in the unit run. It         requirement   still drives ``lv_bpd_taken_p2`` from a      merged: the path is not among those listed,
       passed in the block only because its input                      register. A predictor that computes it in    so it keeps more than +12.3. To be timed
       (``lv_bpd_taken_p2``) was a register, and the                   p2 needs the override decision split from    again if the input moves off a register
       tagged predictor drives it                                      the mask
CR-5   The committed history and path advanced on        Invariant     ``lv_ret_role`` reaches the committed        ``unit_ftq_guard`` against its model
       retiring guards, because ``lv_ret_role`` did      violation     copies, and guards are skipped
       not reach the FTQ
CR-6   A block sent to fetch before its p2 cycle keeps   Performance   A p2 change refetches a block already sent.  ``ras_hints`` (return-stack mispredicts after
       its p1 prediction, so a return or swap in it                    Only the first block after a full flush      warm-up), the direction predictor's accuracy
       takes its main BTB target and the p2 direction                  keeps its p1 prediction, and the second too  kernels (known issues)
       of the tagged predictor is rarely used                          after a redirect to the last halfword of a
                                                                       page, to hold the redirect-latency bound
CR-7   ``lv_ren`` (734 lines) and ``lv_icache`` (683     Rule          Split along their functions. ``lv_ren_map``  ``make lint elab``, ``unit_ren_*``,
       lines) were over the module-size rule                           holds the map and free-list writes, the      ``unit_icache_*``, mutants M04, M09, M10 and
                                                                       checkpoint data, both RATs, both free lists  M11 at their new lines (all killed),
                                                                       and the checkpoint store. ``lv_icache_f1``   top-level tests
                                                                       holds the f1 head with its state machine,
                                                                       the second entry and the output register,
                                                                       and the head states moved to
                                                                       ``lv_icache.vh``. ``lv_ren`` keeps 624
                                                                       lines, 245 of them ports, and ``lv_icache``
                                                                       586
CR-8   The retirement port reached committed state in    Missed        ``lv_btb_ras`` and ``lv_bpd_hist`` register  ``lv_hist_chk`` and the new ``lv_ras_chk``
       the cycle it arrived. ``lv_ret_valid`` into       requirement   the retirement inputs and the restore on     compare both committed copies every cycle and
       ``u_btb.u_ras.lv_spec_q`` left +0.1 ps in the                   entry. The restore is applied a cycle after  every restore. Planted restores that skipped
       block estimate, through the committed stack and                 the redirect, from the committed copy with   the registered retirements failed
       the restore that copies it, and the committed                   the registered retirements applied, so it    ``pred_intr`` and ``pred_vm`` (history) and
       history was built the same way                                  includes the retirements of the redirect     ``intr_soft`` (return stack)
                                                                       cycle and of the cycle before
CR-9   ``lv_bred_valid`` into                            Missed        Both next states are built and the repair    ``make synth``: worst +12.5 ps (was +0.1), no
       ``u_bpd.u_hist.lv_spec_fold_q`` left +1.8 ps.     requirement   valid selects at the register, in each       port path into the stacks or histories among
       The repair valid, which the back-end redirect                   folded copy and in the speculative return    those listed, and the repair read of the
       gates, chose the base pointer in front of the                   stack. The folded copies are built for       leaving bits at the checkpoint pointer is now
       2,048-bit history reads and the fold steps, and                 every shift count and the count picks one,   the worst path. The 125 ps target is not met
       it steered the speculative return stack the same                and the bits that leave the window on a p2   (open). ``hist_deep``, ``kern_redirect`` and
       way                                                             shift come from the rotated buffer of the    ``kern_redirect_ftq`` with the latency check
                                                                       full fold                                    (9 and 8 cycles, as before)
CR-10  A predicted-taken 32-bit conditional branch that  Performance   The aligner holds a taken 32-bit slot on     ``straddle_br`` (no predecode redirect at a
       straddles two fetch blocks was cut by predecode                 the last halfword with its direction. Its    straddling instruction after the first pass,
       at the straddle on every instance, kept no slot                 block ends at halfword 17, and the FTQ       ``+max_pd_straddle=0``), ``straddle_m``,
       in its FTQ entry, never trained and cost a                      fetches the rest of the block under the      ``unit_ftq_*`` (rest fetch in the model)
       predecode redirect each time                                    same index (``lv_ftq_tail``), so the slot
                                                                       stays in the entry of the block in which
                                                                       the branch starts and trains
CR-11  A guard that straddles two fetch blocks was       Performance   p2 chooses a straddling guard in a block of  ``pred_straddle`` and its ``_stress`` and
       never predicated                                                16 halfwords, and the aligner carries its    ``_reset`` runs (every guard must open a
                                                                       flag over the join, for every type and the   region, ``+guard_syms``), ``unit_pred_rgn``,
                                                                       backward transform                           ``unit_predrgn_*``
CR-12  ``lv_pred_rgn`` (682 lines) was over the          Rule          The FTQ region fields, the predecode replay  ``make lint``, ``make elab``,
       module-size rule                                                and the aligner fields moved to              ``unit_pred_*``, ``unit_predrgn_*``
                                                                       ``lv_pred_rgn_ftq``
CR-13  The first block after every full flush kept its   Missed        Every block takes its p2 prediction. A p2    ``kern_bp_periodic``, ``kern_bp_corr``
       p1 (bimodal) direction in p2, and so did the      requirement   change of a block already fetched is         (figures in the lv_bpd datasheet, section
       second after a redirect to offset 0xFFE. After a                applied by the aligner where the block is,   Accuracy, from ``make measure-bp``),
       misprediction the next hard branch was predicted                so the first micro-ops at a redirect target  ``unit_ftq_*`` (first block after a full
       by the bimodal table, so one misprediction bred                 are not delayed                              flush changed by p2), ``kern_redirect`` and
       the next (72.0 and 7.0 against bounds of 10 and                                                              ``kern_redirect_ftq`` (latency bound)
       5.6)
CR-14  A p2 change of a block already in fetch           Performance   The aligner cuts the block in the buffer or  ``unit_ftq_*`` (p2 change sent for exactly
       refetched the block and cost three cycles                       changes the direction and target of its      the fetched blocks that are not refetched,
                                                                       last instruction, in the cycle after the     block ended not taken at its p1 slot), every
                                                                       block's write. A block that p2 no longer     top-level test against Spike
                                                                       ends at its p1 slot ends there not taken.
                                                                       The change costs the two cycles of the
                                                                       younger blocks. Predication steering and a
                                                                       slot straddling the block end still refetch
CR-15  ``lv_ftq`` (869 lines), ``lv_bpd`` (693) and      Rule          Split along their functions:                 ``make lint``, ``make elab``, ``unit_ftq_*``,
       ``lv_ftq_tq`` (660) were over the module-size                   ``lv_ftq_core``, ``lv_ftq_front``,           ``formal-sim``, the equivalence proof of M16,
       rule                                                            ``lv_ftq_store``, ``lv_ftq_cq``,             ``rand_1``, ``kern_redirect``
                                                                       ``lv_ftq_cmt``, ``lv_bpd_bim``,
                                                                       ``lv_bpd_sel``
CR-16  The path from the f2 block register into the FTQ  Timing        The repair register takes the older          ``unit_ftq_*`` (repair commands against the
       repair register (``u_align.lv_data_f2`` to                      conditional slots and the branch flag of a   model), history checker of every top-level
       ``u_ftq.u_fix.lv_fix_bits_q``) kept +5.6 ps at                  predecode redirect. The shift count and the  test. Synthesis was not run again
       2.5 ns                                                          bits are formed after the register
CR-17  A block that crosses a line end and misses in     Data          The rest must also follow a part of 16       ``isa_fp_d`` (block at 0x80001ffe split at
       the cache on its second line is fetched in two    corruption    halfwords (PC bits 4:1 equal), which a       0x80002000), ``straddle_br``,
       parts with one FTQ index. The rest detection of                 split part never is                          ``pred_straddle`` and its ``_stress`` and
       CR-10 took the second part for an unexpected                                                                 ``_reset`` runs
       rest and dropped it, so its instructions never
       reached decode
CR-18  ``pred_vm_reset`` failed in the Verilator build   Testbench     The model releases a block that retired      ``tlm_selftest`` (three cases of a redirect
       (cycle 52,833) and passed in the simulator. A                   less than three cycles before a back-end     behind retired blocks), ``pred_vm_reset`` in
       back-end redirect came one cycle after a loop                   redirect at once. The others leave after     the simulator and in Verilator with the seeds
       block retired and dropped it, as the training                   the first update, or at the first cycle      1 to 8 and in ``make coverage``
       queue must. The predictor model matched the                     without a hold in which the update port is
       update of the same block, retired again 370                     idle. A case that the ports cannot decide
       cycles later, against the dropped one and stayed                is reported. The RTL is unchanged
       one block behind until a different block
       trained. The RAM models start from random
       contents drawn from the simulator's seed, so the
       redirect fell there in one simulator only
CR-19  ``lv_pred_rgn_ftq`` read its 48-entry region      Rule          An index past the last entry reads row 0     ``make pnr UNIT=lv_pred``: the routed netlist
       fields with 6-bit FTQ indices, which gives an                                                                was proved equal to the RTL in 2.5 minutes.
       undefined value for 48 to 63. The equivalence                                                                ``unit_pred_*``, ``unit_predrgn_*``,
       check of the unit found no relation between                                                                  ``pred_*`` with their ``_stress`` and
       the registers and gave no answer                                                                             ``_reset`` runs
CR-20  The p2 guard choice of ``lv_pred`` came before    Timing        The entry vector of each slot reads the      ``make pnr UNIT=lv_pred``: no register path
       the reads of the chosen entry's target and                      target, reconvergence PC, type, guard PC,    from the p2 slot copy misses in the
       reconvergence PC, their compares and the region                 other-path start and region step of its      synthesis estimate. ``unit_pred_*``,
       step. The unit's synthesis estimate missed by                   entry side by side, and the guard choice     ``unit_predrgn_*``, ``pred_*`` with their
       532 ps on ``lv_pred_jcand_p2`` and, with that                   picks one set. Slot 1's target is compared   ``_stress`` and ``_reset`` runs, ``prand_1``
       mended, by 426 ps from ``lv_blk_slot_p2`` into                  with every entry's reconvergence PC, and     to ``prand_10``, ``kern_hammock``
       the region register                                             slot 0's vector picks the result
CR-21  The BTB lookup read the valid bits of its set     Timing        The valid bits and the p1 set are read with  ``make pnr UNIT=lv_btb``: the set-valid
       through the RAM address select, so the read of                  the lookup set straight from the PC. Both    registers are not among the 200 worst ends
       1,024 sets waited for ``lv_bp_valid_p0``                        are loaded only when ``lv_bp_valid_p0`` is   of the synthesis estimate. ``unit_btb_*``,
       (-2,147 ps before buffering in the unit's                       set                                          ``pred_*`` with their ``_stress`` and
       synthesis estimate)                                                                                          ``_reset`` runs, ``prand_1`` to ``prand_10``,
                                                                                                                    ``kern_hammock``
CR-22  The PC incrementers of ``lv_pred`` (block         Timing        A parallel-prefix incrementer of six rounds  ``make pnr UNIT=lv_pred``: the other-path
       window, guard fall-through, slot PCs) carried                   in ``lv_pred_match``, ``lv_pred_rgn`` and    start and ``lv_blk_hi1_p1`` meet, and
       per byte, but the carry between the bytes                       ``lv_pred_table``                            ``lv_trn_spc_q`` misses by 3.1 (open).
       rippled over seven of them. In the first layout                                                              ``unit_pred_*``, ``unit_predrgn_*``,
       of the unit the double increment of                                                                          ``pred_*`` with their ``_stress`` and
       ``lv_blk_pc_p2`` into the other-path start                                                                   ``_reset`` runs, ``prand_1`` to ``prand_10``,
       missed by 27.5 ps at WC, and the increments of                                                               ``kern_hammock``
       ``lv_bp_pc_p0`` and ``lv_pred_trn_pc`` by 4.0
       and 12.4
CR-23  The f2 block register kept +5.5 ps into the FTQ   Timing        The rest address and index wait in one of    ``unit_ftq_*`` (rest fetch and repair address
       rest-fetch address (``u_align.lv_data_f2`` to                   two registers loaded by the request alone,   against the model), ``kern_redirect`` (9
       ``u_ftq.u_tail.lv_rest_pc_q``) and +8.2 ps into                 and the flush sets only the valid bit and    cycles) and ``kern_redirect_ftq`` (8), as
       the repair return address (``lv_fix_addr_q``)                   the select. The repair register holds the    before, and 34 more top-level tests against
       at 2.5 ns. The partial flush of a predecode                     index and the new end, and the start PC is   Spike (fetch, straddles, predication, random).
       redirect chose the load of 70 address bits and                  read and added in cycle 1. The flush mask    Yosys proved ``lv_ftq_redir`` and
       fed a 64-bit entry read and add                                 of each source and the target compare of     ``lv_ftq_pred`` equal to their old RTL and
                                                                       each p2 slot are built ahead of the late     checked ``lv_ftq_tail`` against it for 30
                                                                       selects                                      cycles from reset. ``make synth``: worst
                                                                                                                    +10.3, no f2 path into the FTQ among the
                                                                                                                    worst
CR-24  The FTQ flush mask arrives 1,885 ps into the      Timing        The cache registers the mask and drops the   ``make pnr UNIT=lv_icache``: no path from the
       cycle and fed the f1 kill selects of                            f1 entries that it names one cycle later.    mask beyond ``lv_flush_mask_q``, WC setup
       ``lv_icache``, and through them                                 An entry dropped this way frees its f0 slot  +31.2, proved equal to the RTL (BC hold -29.4
       ``lv_tlb_kill_f1``, the PLRU state, the f1                      at once, so the new path is fetched as       on the port-to-port path ``lv_pf_valid`` to
       registers and ``lv_ic_valid_f1``, which                         before. A block taken in the cycle of its    ``lv_tlb_req_valid_f0``, open).
       ``lv_align`` turns into ``lv_al_take_f1``. The                  mask is taken as usual, and the aligner      ``unit_icache_*`` (blocks taken in the cycle
       first layout of ``lv_icache`` missed setup by                   keeps it out of f2 by one mask bit read      of their mask), ``kern_redirect`` (9 cycles),
       251.6 ps at WC and hold by 115.7 ps at BC, and                  with ``lv_ic_idx_f1``                        ``kern_redirect_ftq`` (8), ``vm_*``,
       ``lv_align`` missed by 68.1 ps on the handshake                                                              ``pred_vm``, the straddle tests and
                                                                                                                    ``prand_1`` to ``prand_8`` against Spike
CR-25  Under the block budget of 1000 ps on every        Timing        The block start and the two slot offsets     ``make pnr UNIT=lv_pred`` with the derived
       input, the training register                                    are registered on arrival, and the slot PCs  budgets: no register path misses (worst
       ``u_table.lv_trn_spc_q`` of ``lv_pred`` missed                  are formed in the training cycle beside the  register end ``u_match.lv_blk_hi1_p1`` +171.3
       by 3.1 ps at WC in the unit's layout, on the                    table read of each slot's entry. Events,     at WC), equivalence proved. ``unit_pred_*``,
       path from ``lv_pred_trn_pc`` through the slot PC                draws and counter writes keep their cycles   ``unit_predrgn_*``, ``pred_*`` with their
       increment                                                                                                    ``_stress`` and ``_reset`` runs, ``prand_1``
                                                                                                                    to ``prand_30``, ``kern_hammock``,
                                                                                                                    ``kern_throttle``, ``make measure-pred``
CR-26  The sent state of the p2 block (fetch pointer     Timing        The state is a flop in ``lv_ftq_store``,     ``make pnr UNIT=lv_ftq``: ``lv_blk_final_p2``
       past its entry) came from a pointer compare in                  set in p1 from the fetch pointer and the     is no longer among the misses of the estimate
       the p2 cycle, which fed ``lv_blk_final_p2``                     fetch handshake. ``r_ftq_sent`` requires it  and misses by 7.9 at WC after routing.
       late. The unit's synthesis estimate missed by                   to equal the compare for a live p2 block     ``unit_ftq_*``, ``make formal-sim`` (FTQ
       25.8 ps on that output, and the routed unit                                                                  runs), ``lv_ftq.n4_bmc``, ``kern_redirect``,
       missed by 153.4 at WC                                                                                        ``kern_redirect_ftq``, ``kern_taken``, six
                                                                                                                    straddle tests, ``prand_1`` to ``prand_30``.
                                                                                                                    A copy without the handshake term fails
                                                                                                                    ``r_ftq_sent``
CR-27  The router left spacing faults at the pin edges   Layout        The macros are placed by                     ``make pnr UNIT=lv_btb``: routed with no
       of the BTB macros: 537 with the macro placer's                  ``syn/units/lv_btb_macros.tcl`` in columns,  violation, WC setup +51.5 and hold +10.4, BC
       10 um halo, where two register-file pin edges                   every pin edge facing west into a channel    setup +193.4 and hold +11.2, routed netlist
       faced another macro within 11 to 20 um, and                     that placement keeps free of cells (20 um    proved equal to the RTL
       1,027 with 30 um on the pin side, about half of                 for the way RAMs, 32 um for the register
       them where pin edges faced the pins of the die                  files), at least 40 um from the die edge,
       edge. The register files have a pin on every M4                 at a core utilization of 20%
       track of one edge
CR-28  After p1 turned a straddling back edge taken,     Data          The tail records a fetch only when the       ``edge_loop``, ``rand_edge_*``,
       the partial flush dropped the fall-through fetch  corruption    flush keeps it, and drops the record when a  ``prand_edge_*``, ``unit_ftq_redir``,
       in the cycle in which the FTQ tail recorded it                  partial flush drops its index                ``lv_rec_chk`` (planted fault F14)
       as the last fetch. The loop head took its index
       again, matched the stale record, and a rest was
       fetched at the dropped block's next address
CR-29  A predecode redirect for an unpredicted           Data          A dropped f2 block leaves the record         ``edge_jal``, ``edge_jal_cold``,
       straddling JAL dropped the f2 block while the     corruption    invalid, and a flush mask that names the     ``flush_reuse``, ``lv_rec_chk`` (planted
       aligner recorded it as the block before. The                    recorded index clears it                     fault F15)
       target block took its index and next address
       again and was dropped as a rest
CR-30  A taken 32-bit slot straddling the end of a       Missed        The FTQ fetches the rest at the page end     ``kern_redirect_page``,
       block that the page cuts short was cut with a     requirement   under the same index, and a fall-through     ``page_straddle_jump``,
       predecode redirect, so a redirect to 0x80009ffe                 fetch of the same bytes becomes that rest    ``page_straddle_cold``, ``vm_page_jump``
       reached dispatch in 11 cycles
CR-31  The cache took a prefetch probe only when no      Missed        Probes have an f1 register of their own,     ``pf_straight`` (more than three fills in
       fetch was requested, and the FTQ offered one      requirement   are taken beside a fetch held behind a       flight), ``unit_icache_*``
       only while a fetch was requested, so no probe                   miss, wait in the FTQ while no buffer is
       was sent and cold code took one fill latency per                free and leave two fill buffers free
       line
CR-32  Training wrote a jump that predecode had          Missed        A slot without a predicted or resolved       ``kern_loop_edge``, ``kern_loop_nest``,
       inserted and that never retires into the BTB      target        target is not written. A predecode redirect  ``kern_loop_late``
       with a target of 0. The predecode redirect at                   behind the p2 end keeps the p2 prediction,
       every later fetch of the block dropped the p2                   because the aligner drops a report past the
       direction of the loop back edge before it, 33                   p2 end of its block
       mispredictions per thousand
CR-33  CNT_DISPATCHED, CNT_RGN_CLOSE and CNT_RGN_DIV     Counter       The three events are gated with the flush,   ``unit_csr_evt``, ``csr_counts``,
       counted handshakes in flush cycles, in which                    and swaps count in CNT_MIS_RET               ``csr_counts_bursty`` and the counter model
       nothing transfers, and a mispredicted swap                                                                   of every run
       counted in no misprediction counter
CR-34  The port budgets of ``make budgets`` gave each    Layout        The budgets split the slack of each net      ``make pnr-block`` (the synthesis datasheet,
       side of a net between units the whole slack of                  between its two units, and the routed        section Assembled timing), which meets
       the block, so two signed-off units could                        units are timed together with their          2.5 ns at WC and BC with balanced unit
       together use more than a cycle. The paths                       parasitics under the block constraints at    clocks
       between units, the port loads and the reset tree                WC and BC
       were never timed
CR-35  With retirement slower than dispatch, blocks      Missed        Lost branches set a flag on the next         ``kern_loop_slow40``, ``kern_loop_slow47``
       that found the training queue full never          target        direction update, which takes every loop     (random resolution order, about 3.2
       trained the loop counts. A confident entry was                  entry out of sync until its next exit. Two   retirements a cycle), ``unit_ftq_*``,
       dropped at the next exit, and the entry                         exits in a row invert ``dir``, and a         ``unit_bpd_*``, the model's loop checks in
       allocated again took the body direction as its                  per-entry allocation parity keeps repairs    every run
       exit, 12 to 14 mispredictions per thousand                      from loading a reallocated entry
=====  ================================================  ============  ===========================================  =============================================

Micro-op cache review
=====================

The plan of the micro-op cache was reviewed before design work. Its findings, the fixes now in
the lv_uopc Micro-op Cache Datasheet and the tests that cover them are listed below.

=====  ================================================  ============  ===========================================  =============================================
ID     Failing case                                      Severity      Fix                                          Covered by
=====  ================================================  ============  ===========================================  =============================================
UC-1   A line covers [S, S+10) because its branch at     Data          A hit is decided on the tag alone and the    ``uc_lengthen`` (p1 overrides and predecode
       S+6 was taken. f0 hits with the L0 prediction,    corruption    line's end travels with the block. The rest  corrections of cache-path blocks, against
       then a later stage predicts the branch not        or hang       of a range past the line's end is fetched    Spike), CP40, ``unit_uopc_order``
       taken and the block becomes [S, S+32). Neither                  on the fetch path under the block's index
       path fetches S+10 to S+31                                       before any younger block, and the build
                                                                       lengthens the line
UC-2   A's line ends with a straddler at S+30, but A is  Data          The tail lookup and the drop flag are set    ``uc_straddle`` (straddlers at block, line
       cut at a taken branch at S+10. B at the target    corruption    only when A was delivered wholly by the      and page ends, taken branches before them,
       is looked up as a tail and drops its first                      cache path, does not end taken and ends at   p2 changes of the end, both paths), CP38,
       halfword. A p2 change that lengthens A into its                 its line's end with a straddler. Every       CP39
       straddler restarts at S+32 without the drop                     front-end redirect that moves A's end
       flag                                                            derives them again
UC-3   f0 misses in cycle t-1, so u1 is idle in t and    Data          f0 treats the set and way written in the     ``unit_uopc_set``, ``uc_thrash`` (sets with
       the build writes block Y into set s, way w. f0    corruption    same cycle as a miss, and the tag and valid  more than eight live blocks), CP42
       hits block X in (s, w) on the old tag in t, and                 bit change with the data write
       u1 delivers Y's micro-ops under X's PCs
UC-4   u2 finds a wrong BTB target on the last JAL of a  Data          Predecode redirects from f2 and u2 in one    ``uc_pd_order`` (both redirects in one
       cache-path block in the cycle in which f2 finds   corruption    cycle are ordered by FTQ age and the older   cycle), CP45, ``unit_uopc_check``
       a fault in the younger fetch-path block. Ranking                wins. A winning u2 redirect withdraws the
       f2 first loses the older redirect, and the JAL                  f2 block's buffer write (``lv_drop_f2``)
       reaches the back end with a wrong target
UC-5   u2 waited for the block's p2 result in the p2     Missed        u2 checks against the prediction as it       ``uc_latency`` and ``kern_redirect`` (7
       cycle, so p2, the range mask and the predecode    target (7     stands, and the registered p2 result is      cycles on a hit with full table write
       check fell into one 2.5 ns cycle. A training      cycles),      applied in de or in the queue. No table      queues), CP46, synthesis timing of de and u2
       write that stole p0 after the redirect moved the  timing        steals p0 in the cycle after a back-end or
       first micro-op to cycle 8                                       resolution redirect
=====  ================================================  ============  ===========================================  =============================================
