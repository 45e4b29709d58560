===================================
lv_pred Predication Table Datasheet
===================================

.. sectnum::

Design
======

``lv_pred`` holds the 32 learned guards, finds them in the blocks of the prediction pipeline,
and steers fetch through both paths of a confident guard. It keeps the region state of every FTQ
entry, restores it on a predecode redirect, and hands each block's region fields to the aligner.
It also trains the confidence counters from the FTQ's training path and keeps the PC and role of
every checkpointed micro-op for the critical table. The rules it follows are those of the
Livingston-FE Dynamic Predication chapter. This datasheet gives the structure, the ports and the
timing.

The unit is split into five modules.

=================  ================================================================
Module             Contents
=================  ================================================================
lv_pred_table      Table flops, arrival registers of the learner write, the training
                   block and the divergence, entry choice, confidence training, LFSR,
                   observation point
lv_pred_match      Guard position in the p0 block, p1 and p2 registers, slot compare
lv_pred_rgn        Guard selection and steering in p2, region register and its
                   descriptor copies
lv_pred_rgn_ftq    Region fields of the FTQ entries, predecode replay, fields for the
                   aligner
lv_pred_snap       PC, type, guard role and training-queue flag of the 16 checkpointed
                   micro-ops
=================  ================================================================

The aligner side is ``lv_align_rgn`` in the aligner folder. It registers a block's region fields
with the block in f1, adopts a BTB-missed jump as the jumper in f2, and writes the fields of each
instruction into the instruction buffer.

Storage
=======

Every structure of the unit is in flops and reset, because several of them are read by several
ports in one cycle.

========================  ===========================  ======================================
Structure                 Size                         Read by
========================  ===========================  ======================================
Predication table         32 x 201 bits                p0 compare, learner compare, p2, f1,
                                                       de, training
In-block vectors          32 x 5 bits in p1, 32 x 7    p2 slot compare
                          bits in p2
Region register           20 bits and four 63-bit      p2
                          descriptor fields
FTQ region fields         48 x 31 bits                 f1, predecode replay
Checkpoint copies         16 x 67 bits                 Resolution slots
Divergence registers      64 + 32 bits                 Table search, counter write
Diverged-block marks      64 bits, one per training-   Training
                          queue entry
========================  ===========================  ======================================

Ports
=====

Multi-slot fields are flattened with slot *i* in bits ``[(i+1)*W-1 : i*W]``. The ports are listed
below.

========================  =========  =====  ==========================================================
Port                      Direction  Width  Description
========================  =========  =====  ==========================================================
clk                       in         1      Clock
rst_n                     in         1      Asynchronous reset, active low
lv_ctl_pred_en            in         1      Regions may open
lv_ctl_body_max           in         6      Largest body in micro-ops
lv_thr_allow              in         32     Entry may predicate in this epoch
lv_conv_wr_valid          in         1      Learner write
lv_conv_wr_pc             in         64     Guard PC
lv_conv_wr_type           in         2      Convergence type
lv_conv_wr_backward       in         1      Backward guard
lv_conv_wr_target         in         64     Guard's taken target
lv_conv_wr_reconv         in         64     Reconvergence PC
lv_conv_wr_size           in         2      Body-size code
lv_pred_new_valid         out        1      An entry was allocated, one cycle after the write
lv_pred_new_entry         out        5      Its index
lv_pred_inv_valid         out        1      A predicated guard was trained
lv_pred_inv_entry         out        5      Its entry
lv_pred_flush_avoid       out        1      That guard retired against its recorded direction and
                                            its block is not marked diverged
lv_pred_trn_valid         in         1      Trained block, one pulse
lv_pred_trn_pc            in         64     Block start PC
lv_pred_trn_slot          in         2x9    Slot descriptors stored with the block
lv_pred_trn_cond          in         2      Slot retired as a true-path conditional branch
lv_pred_trn_taken         in         2      Its direction
lv_pred_trn_meta          in         16     Match of each slot in p2 (``LV_PRED_SM_*``)
lv_tq_head                in         7      Training-queue head with wrap bit
lv_r2_tq_new              in         6      Rename allocates a training-queue entry
lv_r2_tq_idx              in         6x6    Index of each allocated entry
lv_bp_pc_p0               in         64     Start PC of the p0 block
lv_blk_live_p1            in         1      A live block is in p1
lv_blk_idx_p1             in         6      Its FTQ index
lv_blk_slot_p1            in         2x9    Its slot descriptors as p1 predicts them
lv_blk_tgts_p1            in         2x64   BTB target of each slot, as the FTQ registers it for p2
lv_blk_target_p1          in         64     Target of the block's p1 prediction
lv_blk_live_p2            in         1      A live block is in p2
lv_blk_upd_p2             in         1      Its p2 update is not cancelled by a higher redirect
lv_blk_final_p2           in         1      Its information has not gone to the aligner
lv_bpd_taken_p2           in         2      Direction predictor's direction of each slot
lv_blk_taken_p2           in         1      Final prediction ends taken
lv_blk_tslot_p2           in         1      Slot that ends it
lv_blk_end_p2             in         5      Predicted end in halfwords
lv_pred_force_p2          out        2      Slot direction overridden
lv_pred_guard_dir_p2      out        2      Overriding direction
lv_pred_guard_tgt_p2      out        64     Target of a guard forced taken
lv_pred_jcand_p2          out        2      Slot is the jumper if it ends the block
lv_pred_jtarget_p2        out        64     Substituted target of the jumper
lv_pred_gmoved_p2         out        1      ``lv_pred_guard_tgt_p2`` differs from the p1 target
lv_pred_jmoved_p2         out        1      ``lv_pred_jtarget_p2`` differs from the p1 target
lv_pred_noshift_p2        out        2      Slot is a predicated guard and shifts no history
lv_pred_meta_p2           out        16     Match of each slot, stored for training
lv_flush_all              in         1      Back-end redirect or flushing resolution
lv_pd_valid_f2            in         1      Predecode redirect
lv_pd_idx_f2              in         6      Its FTQ index
lv_pd_off_f2              in         4      Halfword offset of the reported instruction
lv_pd_rvc_f2              in         1      The instruction is one halfword long
lv_pd_jumper_f2           in         1      The reported jump is adopted as the jumper
lv_al_idx_f1              in         6      FTQ index of the block the aligner reads
lv_rgn_valid_f1           out        1      Block fetched in a region or opening one
lv_rgn_entry_f1           out        5      Entry of the region
lv_rgn_guard_f1           out        1      Block holds the guard
lv_rgn_goff_f1            out        4      Guard offset
lv_rgn_jumper_f1          out        1      Block holds a flagged jumper
lv_rgn_joff_f1            out        4      Jumper offset
lv_rgn_adopt_f1           out        1      A jump to the reconvergence point may be adopted
lv_rgn_adopt_lo_f1        out        5      Lowest offset for the adoption
lv_rgn_adopt_hi_f1        out        5      Offset below which the adoption is allowed
lv_rgn_reconv_f1          out        64     Reconvergence PC of the region
lv_rgn_target_f1          out        64     Guard target of the region
lv_rgn_gpc_f1             out        64     Guard PC of the region
lv_rgn_type3_f1           out        1      The region is of type 3
lv_rgn_grvc_f1            out        1      The guard is 16 bits long
lv_pred_rd_entry_ib       in         5      Entry read for region marking, registered
lv_pred_rd_type_ib        out        2      Its type
lv_pred_rd_back_ib        out        1      Its backward flag
lv_pred_rd_target_ib      out        64     Its target
lv_pred_rd_reconv_ib      out        64     Its reconvergence PC
lv_dis_*                  in         6 x    Dispatch transfer (valid, ready, slot valid, PC, type,
                                            checkpoint valid and index, role, training-queue
                                            flag)
lv_bred_valid             in         1      Back-end redirect
lv_res_valid              in         2      Resolution slot valid
lv_res_ckpt               in         2x4    Checkpoint of each resolution slot
lv_res_tq_idx             in         2x6    Training-queue index of its block
lv_res_mispredict         in         2      Resolution flushes as a misprediction
lv_res_diverged           in         2      Resolution of a diverged guard
lv_res_pc                 out        2x64   PC of the resolved micro-op
lv_res_cond               out        2      It is a conditional branch
lv_res_guard              out        2      It is a guard
========================  =========  =====  ==========================================================

Pipeline
========

The stages of the unit are given below.

=====  ===================================================================================
Stage  Work
=====  ===================================================================================
p0     Every valid entry compares bits 63 to 5 of its PC with the block's and with the
       block's plus one, and computes its halfword offset from the block start
p1     Registered in-block bit and offset of every entry. Learner writes clear their entry.
       Each slot compares its offset with every entry's offset. The block's start PC, FTQ
       index, slots, targets and p1 target are registered for p2 with the page cut, the slot lengths and
       the block window's upper halves
p2     Registered in-block bit, offset compare, apply bit (confidence, allow, enable sampled
       in p1) and taken-first bit. Each slot masks the compare, selects the guard, drives the
       direction override, the jumper candidates and their targets, then updates the region
       register and writes the block's region fields from the FTQ's final prediction
f1     The region fields of ``lv_al_idx_f1`` are read (those of entry 0 for an index past
       the last FTQ entry, which the FTQ never sends). A block in p2 or p1 in the same
       cycle gets the region register instead, and no adoption when it is in p1
f2     ``lv_align_rgn`` computes the other path's start from registered fields and adopts a
       jump. The aligner registers its predecode report
f2+1   The FTQ takes the predecode redirect, and the unit registers it
f2+2   The replay rewrites the region register and the entry's fields, and reloads the
       descriptor. The other path's start follows a cycle later
=====  ===================================================================================

A diverged guard's resolution is selected in ``lv_pred`` from the two resolution slots by the
rule of the predication chapter, and its PC is read from the checkpoint copies in the same cycle.
The table registers both, searches its guard PCs in the next cycle and clears the counter with
the training write of the cycle after. In the resolution cycle the same selection also marks the
block's training-queue entry, when the checkpoint copy shows that the block had one. The mark of
the trained block is read from the entry below ``lv_tq_head`` when ``lv_pred_trn_valid`` arrives
and is registered with the block.

A learner write is masked in the match a cycle after it is applied, from a registered copy of
the written entry. In that cycle the copy is also compared with the entry of the region
register, or with the entry that a predecode replay restores. When that region is open, it
closes and the FTQ region fields that name the entry are cleared at the end of the cycle. The
clear is applied before the p2 and replay writes of that edge, so it never removes the fields
of another entry's block. The fields of a block with a guard flag are kept. Its guard was forced
in p2 and left out of the history, so it must reach decode as a guard even when the block is
fetched again after the clear, and decode checks its descriptor in any case.

After the slot compare, p2 works out a guard in each slot side by side. The target,
reconvergence PC, type, guard PC, other-path start and region step of each slot's entry are formed
from that slot's entry vector, and the guard choice selects one set at the end. The jumper
candidate of a type 2 guard in slot 0 compares slot 1's BTB target with the reconvergence PC of
every entry, and slot 0's entry vector picks the result. Both rely on guard PCs being unique in
the table, so that each slot's entry vector is one-hot or zero. Every carry longer than five bits (block window, guard
fall-through, slot PCs) is built as a prefix incrementer from registered values, because a
ripple carry over 59 bits does not fit the cycle. The trained block's start PC and slot offsets
are registered as they arrive, and the slot PCs are formed in the training cycle beside the table
read of each slot's entry.

Connections
===========

``lv_ftq`` drives the ``lv_blk_*`` ports from its prediction pipeline and takes the steering
outputs into its p2 direction and target. The unit keeps its own p2 copy of the block from
``lv_bp_pc_p0`` and the p1 ports, so the steering outputs start at flops of this unit. It
compares the guard target of each slot's entry and the other-path start with the p1 target
beside the guard choice, and the FTQ takes those results in place of comparing the substituted
targets itself. ``lv_blk_upd_p2`` and ``lv_blk_final_p2`` are used only
together with ``lv_blk_live_p2``, so a block that is not live forces no slot, flags no jumper and
leaves the region register unchanged, whatever the other two inputs carry. It stores ``lv_pred_meta_p2`` with the block's
meta-data, carries it through the training queue, and sends one ``lv_pred_trn_*`` pulse for every
trained block that retired a true-path conditional slot. ``lv_ftq`` also gives ``lv_tq_head`` and ``lv_ren`` gives ``lv_r2_tq_new`` and
``lv_r2_tq_idx``, which keep the diverged-block marks. ``lv_align`` reads the region fields in
f1, accepts the substituted target of a flagged jumper in the predecode check, and carries
``lv_ib_rgn_valid``, ``lv_ib_rgn_entry``, ``lv_ib_rgn_guard`` and ``lv_ib_rgn_jumper`` through the
instruction buffer.

Limitations
===========

A jumper that straddles two fetch blocks would be written without its flag, because the
aligner joins it into the next block, so p2 never chooses one. A straddling guard is chosen in a
block of 16 halfwords, where the aligner carries its flag over the join, but not at the end of a
block that the page cuts short. Such a guard is predicted as an ordinary branch.

A block that reaches the aligner before its p2 cycle keeps its p1 prediction, so no region opens
in it and no jumper is substituted in it.
