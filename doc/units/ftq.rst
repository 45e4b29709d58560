=====================================
lv_ftq Fetch Target Queue Datasheet
=====================================

.. sectnum::

Design
======

The FTQ owns the PC register of the decoupled predictor. Every cycle in which it has room and no
table steals, it starts a block in p0, allocates an entry for it and computes the next PC from the
L0 BTB. The main BTB and the bimodal table answer in p1 and the final direction, return stack and
indirect target in p2. Each stage rewrites the entry and, when its next PC differs from the one
already used, squashes the younger blocks and restarts the PC register. A p2 change to a block
that fetch has already taken is applied by the aligner where the block is, so the block is not
fetched again. Fetch reads the entries in order,
or takes the p0 block directly when no entry waits. An entry is released when the last
micro-op of its block is renamed. Branch state needed after rename moves into the branch snapshot
table, and prediction meta-data into the training queue, which trains the tables at retirement.

The unit is split into the modules below. ``lv_ftq``, ``lv_ftq_core``, ``lv_ftq_front`` and
``lv_ftq_store`` hold only ports and connections, so that no file carries more than about 600
lines.

=============  =====================================================================
Module         Contents
=============  =====================================================================
lv_ftq         Ports, the core and the training side
lv_ftq_core    Prediction side and entry side
lv_ftq_front   Redirect arbitration, prediction pipeline, override event flops
lv_ftq_store   Entries, pointers, predecode rewrite, checkpoints and repair
lv_ftq_redir   Redirect arbitration, squash mask, flush outputs, holds after a
               full flush
lv_ftq_entry   Entry flops, information-taken and rewritten flags, read ports,
               block information for the aligner, snapshot request from rename
lv_ftq_ptr     Head, tail, fetch and prefetch pointers, room, release, fetch and
               prefetch requests
lv_ftq_tail    Second fetch of a block whose taken slot straddles its last
               halfword
lv_ftq_pred    PC register and the p0, p1 and p2 stages, overrides, history and
               return-stack update, L0 fill
lv_ftq_pd      Entry rewrite and repair values for a predecode redirect
lv_ftq_fix     Entry checkpoint tables, branch snapshot table, repair outputs
lv_ftq_tq      Training queue and training
lv_ftq_cq      Copy queue, meta-data table and the copy into the training queue
lv_ftq_cmt     Committed history and return-stack updates from retirement
=============  =====================================================================

The pointer arithmetic (increment, add, distance and the pointer of a live index) is shared
through ``rtl/include/lv_ftq_ptr.vh``.

Ports
=====

The ports are those of ``lv_ftq`` in ``lv_fe_top``. Widths are those of the shipped build, and
multi-slot fields are flattened with slot *i* in bits ``[(i+1)*W-1 : i*W]``.

======================  =========  =====  ===================================================================
Port                    Direction  Width  Description
======================  =========  =====  ===================================================================
clk                     in         1      Clock
rst_n                   in         1      Asynchronous reset, active low
lv_bp_valid_p0          out        1      A block starts in p0
lv_bp_pc_p0             out        64     Start PC of the p0 block (the PC register)
lv_bp_path_p0           in         16     Speculative path history, kept with the block for indirect training
lv_l0_hit_p0            in         1      L0 BTB hit for lv_bp_pc_p0
lv_l0_slot_p0           in         2x9    L0 slot descriptors
lv_l0_taken_p0          in         2      L0 taken flag for each slot
lv_l0_target_p0         in         64     L0 target of the first taken slot
lv_btb_hit_p1           in         1      Main BTB hit for the p1 block
lv_btb_slot_p1          in         2x9    Main BTB slot descriptors
lv_btb_target_p1        in         2x64   Main BTB target of each slot
lv_btb_meta_p1          in         8      BTB meta-data, returned with training
lv_ras_top_p2           in         64     Return-stack top before this cycle's operation
lv_ind_hit_p2           in         1      Indirect predictor hit for the p2 block
lv_ind_target_p2        in         64     Indirect target for the p2 block
lv_ras_push_p2          out        1      The p2 block ends in a call or swap
lv_ras_pop_p2           out        1      The p2 block ends in a return or swap
lv_ras_addr_p2          out        64     Return address pushed by the call
lv_ras_ckpt_p2          in         69     Return-stack checkpoint before the p2 block
lv_ras_fix_valid        out        1      Return-stack repair
lv_ras_fix_ckpt         out        69     Checkpoint restored by the repair
lv_ras_fix_push         out        1      Push after the restore
lv_ras_fix_pop          out        1      Pop after the restore
lv_ras_fix_addr         out        64     Address pushed after the restore, one cycle after the repair
lv_ras_cmt_restore      out        1      Copy the committed return stack into the speculative one
lv_ras_cmt_valid        out        6      Retiring call, return or swap, true path
lv_ras_cmt_push         out        6      The retiring micro-op is a call or swap (push)
lv_ras_cmt_pop          out        6      The retiring micro-op is a return or swap (pop, before the push)
lv_ras_cmt_addr         out        6x64   Return address of the retiring call
lv_l0_wr_valid          out        1      L0 fill, one cycle after p1
lv_l0_wr_pc             out        64     Block start PC
lv_l0_wr_slot           out        2x9    Main BTB slot descriptors of the block
lv_l0_wr_taken          out        2      p1 direction of each slot (jumps taken)
lv_l0_wr_target         out        64     Target of the first taken slot
lv_btb_upd_valid        out        1      BTB training update
lv_btb_upd_ready        in         1      BTB accepts the update
lv_btb_upd_pc           out        64     Block start PC
lv_btb_upd_slot         out        2x9    Slot descriptors, with a slotless taken branch inserted
lv_btb_upd_target       out        2x64   Target of each slot after training
lv_btb_upd_meta         out        8      BTB meta-data captured in p1
lv_ind_upd_valid        out        1      Indirect training, one cycle, no ready
lv_ind_upd_pc           out        64     Block start PC
lv_ind_upd_path         out        16     Path history that the block saw in p0
lv_ind_upd_target       out        64     Resolved target of the ending JALR or indirect call
lv_btb_steal_p0         in         1      BTB writes its RAM this cycle, p0 must not issue
lv_bpd_taken_p1         in         2      Bimodal direction of each slot
lv_bpd_taken_p2         in         2      Final direction of each slot
lv_bpd_meta_p2          in         256    Direction meta-data, returned with training
lv_bpd_hist_p2          in         343    History checkpoint before the p2 block
lv_pred_noshift_p2      in         2      Slot of the p2 block is a predicated guard and shifts nothing
lv_bpd_steal_p0         in         1      Direction predictor writes its RAM this cycle
lv_hist_shift_p2        out        2      Number of bits shifted by the p2 block (0 to 2)
lv_hist_bits_p2         out        2      Shifted bits, bit 0 older
lv_hist_path_valid_p2   out        1      The p2 block ends taken and updates the path history
lv_hist_path_tgt_p2     out        64     Its target
lv_hist_fix_valid       out        1      History repair
lv_hist_fix_state       out        343    Checkpoint restored by the repair
lv_hist_fix_shift       out        2      Number of bits shifted after the restore (0 to 3)
lv_hist_fix_bits        out        3      Shifted bits, bit 0 older
lv_hist_fix_path_valid  out        1      Path update after the restore
lv_hist_fix_path_tgt    out        64     Target for the path update
lv_hist_cmt_restore     out        1      Copy the committed history into the speculative one
lv_hist_cmt_br          out        6      Retiring branch shifts the committed history
lv_hist_cmt_taken       out        6      Retiring taken branch or jump, and the bit shifted
lv_hist_cmt_tgt         out        6x64   Target of the retiring micro-op
lv_bpd_upd_valid        out        1      Direction training update
lv_bpd_upd_ready        in         1      Direction predictor accepts the update
lv_bpd_upd_pc           out        64     Block start PC
lv_bpd_upd_meta         out        256    Direction meta-data captured in p2
lv_bpd_upd_cond         out        2      Slot retired as a conditional branch
lv_bpd_upd_taken        out        2      Its resolved direction
lv_bpd_upd_lost         out        1      Conditional branches older than the block never reached training
lv_fetch_valid_f0       out        1      Fetch request
lv_fetch_ready_f0       in         1      The cache accepts the fetch
lv_fetch_pc_f0          out        64     Block start PC
lv_fetch_idx_f0         out        6      FTQ index of the block
lv_pf_valid             out        1      Line probe
lv_pf_ready             in         1      The cache accepts the probe
lv_pf_vaddr             out        64     Virtual line address, bits 5:0 zero
lv_flush_all            out        1      Full flush (back-end redirect or flushing resolution)
lv_flush_mask           out        48     Fetches to drop, by FTQ index
lv_flush_be             out        1      Back-end redirect
lv_flush_ckpt_valid     out        1      Flushing resolution
lv_flush_ckpt           out        4      Its checkpoint index
lv_evt_rdr_p2           out        1      A p2 override won the previous cycle (flop)
lv_evt_rdr_p1           out        1      A p1 override won the previous cycle (flop)
lv_al_take_f1           in         1      The aligner takes the f1 block
lv_al_idx_f1            in         6      FTQ index whose information is read
lv_fbi_end_f1           out        5      Predicted end, halfwords from the block start
lv_fbi_taken_f1         out        1      The block ends in a predicted-taken slot
lv_fbi_tslot_f1         out        1      Slot that ends the block
lv_fbi_target_f1        out        64     Predicted target of that slot
lv_fbi_slot_f1          out        2x9    Slot descriptors
lv_drop_f2              out        1      The aligner drops the buffer write of its f2 block in the next cycle
lv_fix_valid_p2         out        1      p2 change of a fetched block, applied by the aligner
lv_fix_end_p2           out        5      New end, halfwords from the block start
lv_fix_taken_p2         out        1      The block ends taken
lv_fix_target_p2        out        64     Next PC after the block
lv_pd_valid_f2          in         1      Predecode redirect, one cycle after the check
lv_pd_idx_f2            in         6      FTQ index of the last kept instruction
lv_pd_off_f2            in         4      Its halfword offset
lv_pd_rvc_f2            in         1      Its length is one halfword
lv_pd_cfi_f2            in         3      Its control-flow type, NONE when fetch continues
lv_pd_target_f2         in         64     Next fetch PC
lv_r2_valid             in         6      Micro-op renamed in r2 (reported before its transfer), dropped with lv_flush_all
lv_r2_ftq_idx           in         6x6    FTQ index of its block
lv_r2_blk_end           in         6      Last micro-op of its block, releases the entry
lv_r2_tq_new            in         6      First micro-op of a block given a training-queue entry
lv_r2_tq_idx            in         6x6    That training-queue entry
lv_r2_ckpt_valid        in         6      Micro-op holds a checkpoint
lv_r2_ckpt              in         6x4    Checkpoint index
lv_r2_pc                in         6x64   PC of the micro-op
lv_r2_rvc               in         6      Micro-op is 16 bits long
lv_r2_cfi               in         6x3    Control-flow type
lv_r2_br_slot           in         6x2    Branch slot (not used)
lv_r2_pred_taken        in         6      Predicted direction (not used)
lv_r2_role              in         6x2    Predication role, a guard appends nothing on repair
lv_tq_head              out        7      Training-queue head with wrap bit
lv_res_valid            in         2      Resolution
lv_res_ckpt             in         2x4    Checkpoint index
lv_res_tq_idx           in         2x6    Training-queue index (not used)
lv_res_taken            in         2      Resolved direction
lv_res_target           in         2x64   Resolved next PC
lv_res_mispredict       in         2      Mispredicted, flushes
lv_res_diverged         in         2      Diverged guard, flushes
lv_ret_valid            in         6      Retirement
lv_ret_tq_valid         in         6      The block has a training-queue entry
lv_ret_tq_idx           in         6x6    Training-queue index
lv_ret_blk_end          in         6      Last retiring micro-op of its block
lv_ret_pc               in         6x64   PC
lv_ret_rvc              in         6      16 bits long
lv_ret_cfi              in         6x3    Control-flow type
lv_ret_br_slot          in         6x2    Branch slot
lv_ret_taken            in         6      Resolved direction
lv_ret_target           in         6x64   Resolved target
lv_ret_false_path       in         6      On a false path, ignored by the committed copies
lv_ret_role             in         6x2    Predication role, a guard is ignored by the committed history
lv_bred_valid           in         1      Back-end redirect
lv_bred_kind            in         3      Kind (not used, every kind restarts fetch alike)
lv_bred_target          in         64     Restart PC
lv_pred_force_p2        in         2      Slot direction overridden by predication
lv_pred_guard_dir_p2    in         2      Overriding direction
lv_pred_guard_tgt_p2    in         64     Target of a guard forced taken
lv_pred_jcand_p2        in         2      Slot is the jumper if it ends the block
lv_pred_jtarget_p2      in         64     Substituted target of the jumper
lv_pred_gmoved_p2       in         1      ``lv_pred_guard_tgt_p2`` differs from the p1 target
lv_pred_jmoved_p2       in         1      ``lv_pred_jtarget_p2`` differs from the p1 target
lv_pred_meta_p2         in         16     Predication match of each slot, stored with the block's meta-data
lv_blk_live_p1          out        1      A live block is in p1
lv_blk_idx_p1           out        6      Its FTQ index
lv_blk_live_p2          out        1      A live block is in p2
lv_blk_upd_p2           out        1      Its p2 update is not cancelled by a higher redirect
lv_blk_final_p2         out        1      Its information has not gone to the aligner
lv_blk_idx_p2           out        6      Its FTQ index, also the aligner's ``lv_fix_idx_p2``
lv_blk_slot_p1          out        2x9    Slot descriptors of the p1 block as p1 predicts them
lv_blk_tgts_p1          out        2x64   BTB target of each slot, registered for p2
lv_blk_target_p1        out        64     Target of the block's p1 prediction
lv_blk_taken_p2         out        1      Final p2 prediction ends taken
lv_blk_tslot_p2         out        1      Slot that ends it
lv_blk_end_p2           out        5      Predicted end, halfwords from the block start
lv_pred_trn_valid       out        1      Trained block with a true-path conditional slot, one pulse
lv_pred_trn_pc          out        64     Block start PC
lv_pred_trn_slot        out        2x9    Slot descriptors stored with the block
lv_pred_trn_cond        out        2      Slot retired as a true-path conditional branch
lv_pred_trn_taken       out        2      Its resolved direction
lv_pred_trn_meta        out        16     ``lv_pred_meta_p2`` stored with the block
======================  =========  =====  ===================================================================


Storage
=======

Each entry holds the fields below. Fields read by several ports at once stay in flops. The
per-entry checkpoints and meta-data exceed 4,096 bits in total, so they are kept in RAMs behind
``lv_ram_1r1w``, which are written in p2 and read one cycle after their address is given.

=================  ======  =========================  ==========================================
Field              Bits    Place                      Written
=================  ======  =========================  ==========================================
Start PC           64      Flops                      p0
End                5       Flops                      p0, p1, p2, predecode
Taken, taken slot  2       Flops                      p0, p1, p2, predecode
Target             64      Flops                      p0, p1, p2, predecode
Slot descriptors   18      Flops                      p0, p1, predecode
Shifted flags      2       Flops                      p2, predecode
Guard flags        2       Flops                      Cleared in p0, p2 (``lv_pred_noshift_p2``),
                                                      predecode (kept slots only)
Information taken  1       Flops, reset               Cleared in p0, set by lv_al_take_f1
Slots rewritten    1       Flops, reset               Cleared in p0, set by predecode
History and RAS    412     Two RAMs of 48 words       p2 (``lv_bpd_hist_p2``, ``lv_ras_ckpt_p2``)
checkpoint
Meta-data          425     RAM of 48 words            p2 (direction meta-data, predication
                                                      match, main BTB hit, BTB meta-data, both
                                                      BTB targets, path history from p0)
=================  ======  =========================  ==========================================

One checkpoint RAM serves the snapshot copy at r2 and the other the predecode repair, so that
both can read in the same cycle. Outside the entries, the branch snapshot table (16 words of 484
bits) and the training queue (64 words of 510 bits) are also ``lv_ram_1r1w`` RAMs. The queue
pointers (head, tail, fetch and prefetch) are an index from 0 to 47 and a wrap bit.

Prediction
==========

Next PC
-------

In p0 the fall-through end is 16 halfwords, or the number of halfwords left in the 4 KiB page when
fewer. The fall-through PC is the block start plus twice that end. Slot descriptors from a table
are cleaned first. A slot is ignored when its type is NONE, when its offset is at or beyond the
fall-through end, or when it is slot 1 at an offset not above a valid slot 0. A slot ends the block
when it is a jump, or a conditional branch predicted taken, and the first such slot (slot 0
before slot 1) wins. The end is then the slot offset plus its length in halfwords, and the next
PC is the slot target.

The three stages use these sources.

=====  ==============================================  =======================================
Stage  Slots and direction                             Target of the ending slot
=====  ==============================================  =======================================
p0     L0 slots and L0 taken flags, only on an L0 hit  ``lv_l0_target_p0``
p1     Main BTB slots and ``lv_bpd_taken_p1`` on a     ``lv_btb_target_p1`` of the slot
       main BTB hit, otherwise the p0 prediction
p2     p1 slots and ``lv_bpd_taken_p2``                ``lv_ras_top_p2`` for a return or swap,
                                                       ``lv_ind_target_p2`` on a hit for a JALR
                                                       or indirect call, otherwise the p1 target
=====  ==============================================  =======================================

Overrides
---------

p1 overrides when the main BTB hits and the p1 prediction differs from p0 in direction, or in end
or target when taken. p2 overrides when its prediction differs from p1 in direction, or in taken
slot or target when taken. An override rewrites the entry, squashes every younger block (p0 for p1,
p0 and p1 for p2), sets the partial flush mask, moves the tail to the entry after it and loads
its next PC into the PC register. A taken block found in L0 therefore costs no bubble, one found
only in the main BTB costs one and a p2 change costs two.

Every block takes its p2 prediction, the first block after a full flush included. A block that
fetch has already accepted (the fetch pointer is past its entry at the start of its p2 cycle) was
read with its p1 prediction, but its bytes do not depend on the direction. This state is held in
a flop that is set in p1 from the fetch pointer and the fetch handshake, so p2 reads it at the
start of its cycle. Its p2 change is
therefore applied by the aligner to the block where it is, in f2 or in the instruction buffer.
The override squashes only the younger blocks and their fetches, so the change costs the same
two cycles as for a block not yet fetched, and the first micro-ops at a redirect target are not
delayed. The FTQ sends the change on ``lv_fix_*_p2`` in the p2 cycle, and the aligner applies it
as the lv_align Aligner Datasheet describes (section p2 change of a fetched block).

The aligner registers its predecode report, so a predecode redirect reaches the FTQ one cycle after
the check, and always after the p2 cycle of the reported block. When the aligner holds the block in
f2 in its p2 cycle, p2 therefore acts first. An override that fetches the block again drops the
report together with the block, also a report on a joined straddler that names the older block. A
change in place that ends the block at a slot before the reported offset stands, because the
reported instruction lies past the p2 end, and the aligner drops the report. After any other change
in place the redirect follows in the next cycle and rewrites the entry again as described under
Repair, and the aligner does not apply the change (lv_align Aligner Datasheet, section Predecode
check). A block that the aligner takes in its p2 cycle is checked against the p2 end, so a
predecode redirect that it raises lies before that end (lv_align Aligner Datasheet, section p2
change of a fetched block).

A predecode report must never name the block that is in its p2 cycle (``lv_pd_valid_f2`` with
``lv_pd_idx_f2`` equal to the live p2 index). This is an input rule of the FTQ, which has no logic
for such a report. The aligner's report register guarantees it, and the bound checker
``lv_report_chk`` asserts it in every top-level run.

The aligner can cut a fetched block at an earlier end, or change the direction and target of
its last instruction, but it does not hold the bytes past the p1 end. A fetched block that p2
no longer ends at its p1 taken slot (the slot is not taken, or p2 takes the later slot) is
therefore ended at that slot as a not-taken block. The entry keeps the p1 end with the taken
flag clear, the slot after it shifts no history bit, and the next PC is the address after the
slot. The remaining bytes are predicted and fetched as the next block, which is the block that
the override squashed in any case.

Three cases still refetch a block already fetched. The flush mask then also holds the block's
own index, and the fetch pointer returns to the entry, which is fetched again in the next cycle.

* Predication forces a guard or gives a jumper candidate in p2 (``lv_pred_force_p2``,
  ``lv_pred_jcand_p2``), even with the prediction unchanged, because the aligner read the
  block's region fields before predication decided on it.
* p2 ends the block at a 32-bit slot in its last halfword, which the aligner holds as a
  straddling instruction for the next block.
* p1 ended the block at such a slot and p2 changes it.

When the aligner took the block in the cycle before p2, the block is in f2 and writes the
instruction buffer at the end of the p2 cycle. ``lv_drop_f2`` then asks the aligner to withdraw
that write in the next cycle. A refetch costs three cycles. The first block after a full flush,
and the second when the first starts at the last halfword of a page (offset 0xFFE), are never
refetched, because that would break the redirect-latency bound. Predication does not steer
them, and in the two straddling cases they keep their p1 prediction in p2 and update history
and return stack with it.

The L0 is written whenever a live p1 block differs from its p0 prediction, even when a higher
redirect takes the cycle. The write holds the main BTB slots, the p1 direction of each slot and
the p1 target. It leaves from registers in the cycle after p1, so a p0 lookup in that cycle still
finds the old entry. A live p1 block always rewrites its entry, also when nothing is overridden.

History update
--------------

A live p2 block updates the history in its p2 cycle unless a back-end redirect, flushing
resolution or predecode redirect is taken in that cycle. It shifts one bit for each valid
conditional slot up to and including the ending slot, or for every conditional slot when it falls
through. Only the bit of a taken ending slot is 1, and bit 0 is the older. The entry's shifted
flags record which slots shifted. A taken block updates the path history with its target. A block
that ends in a call pushes the address after the call, one that ends in a return pops, and one
that ends in a swap pops, then pushes the address after it.

A slot whose bit of ``lv_pred_noshift_p2`` is set is a guard that predication has chosen to
predicate, and it must leave no trace in the history. Its bit is removed from the shift and from
the entry's shifted flags, and the path history is not updated when the block ends at that slot.
The input is stored with the entry as its guard flags, so that a later repair replays only the
slots that shifted. The predication unit drives the input.

Fetch and prefetch
==================

``lv_fetch_valid_f0`` is high when an entry between the fetch pointer and the tail waits, with that
entry's start PC and index, or otherwise when p0 issues, with ``lv_bp_pc_p0`` and the tail index.
The second case is the bypass that puts the first block after a redirect in f0 in cycle 1. The
fetch pointer advances on ``lv_fetch_ready_f0``.

A block whose end lies one halfword past its fall-through end holds a taken 32-bit slot on its
last halfword, and the instruction ends in the bytes that follow. The fall-through end is 16
halfwords, or the halfwords left before the page end when the page cuts the block short, so the
straddling end is 17 or that count plus one. ``lv_ftq_tail`` fetches the 32 bytes that follow
right after the block, at the block start plus 32 or at the page end, with the block's own index,
before any other fetch. A block fetched through the bypass straddles when the L0 slot that ends it
is a 32-bit slot on the last halfword before the fall-through end, which is found from the slots
without forming the end, because the L0 answer arrives late in the cycle. For any other block
the end is taken as the aligner will read it one cycle later, which is the p2 or p1 end when the
entry is in that stage and otherwise the stored end. The rest is asked for when the block is
fetched. A partial flush in the same cycle keeps it only for a block older than the redirecting
one, or for the redirecting block itself when the redirect is a p1 or p2 rewrite of that block and
not a refetch. A rest that waits is dropped by a full flush and by a partial flush that does not
keep its block. The fetch pointer does not move for a rest.

When p1 rewrites the block fetched last to its straddling end and no rest waits for it, the
rest is asked for after the fetch. The block offered in that cycle is, however, taken as the
rest when it starts at the rest address, which is the case for the fall-through block of the
old prediction. It is then offered with the index of the rewritten block and no rest is asked
for. The override's partial flush keeps that index, and every redirect that wins over the
override drops it. The first block after a redirect to a taken 32-bit instruction on the last
halfword of a page therefore has its rest in f0 in cycle 2, also when only the main BTB holds
the slot.

The block fetched last is recorded with its index and its start PC plus 32 only when a partial
flush in the same cycle keeps its fetch, by the rule above for a block fetched in that cycle. A
partial flush that drops the recorded index clears the record, and so does a full flush. A p0
block that takes a dropped index again therefore never finds the next address of the dropped
block in the record.

The address and index of a rest are kept in one of two registers. Without a waiting rest, a rest
asked for after a p1 rewrite is loaded into the first and a rest asked for at a fetch into the
second. A p1 request behind a waiting rest is loaded into the register that the waiting rest
does not use. The first register is loaded by the request alone, whether or not a partial flush
in the same cycle keeps the rest. The second register takes the address and index of the block
offered to f0 in every cycle without a waiting rest, so that neither the fetch handshake nor the
block end enters its enable. The partial flush of a predecode redirect arrives late in the
cycle, so it sets only the valid bit and the register select.

The prefetch pointer stays ahead of the fetch pointer and below the tail. For each entry it
probes the line of the start PC, and also the next line when the block reaches past byte 63 of its
first line. A line equal to the previous probe is skipped. A probe is loaded into an output
register when the register is free and offered from there until ``lv_pf_ready``, and a partial
flush drops it. ``lv_pf_valid`` is low in the cycle of a full flush and the two cycles after it,
so that the fetches of cycles 1 and 2 after a redirect never lose the f0 slot.

The cache takes a probe in a cycle in which no fetch reads its arrays, which includes the cycles
in which a fetch waits behind a held miss, and holds it off while the fill buffers open to probes
are busy (``lv_icache`` datasheet, section Fetch pipeline). Probes therefore run ahead of fetch
while a demand miss waits. While a probe waits, the prefetch pointer moves only to stay ahead of
the fetch pointer.

Block information
=================

The outputs ``lv_fbi_*_f1`` give the entry named by ``lv_al_idx_f1``. When that entry is in p1 in
the same cycle, they give the p1 rewrite instead, so the aligner never registers a stale quick
prediction. A block fetched through the bypass is taken at the earliest in its p1 cycle.

Redirects and flush
===================

Priority
--------

Redirects are taken in this order, highest first. Only the winner acts.

=====  ========================================  ===========================================
Order  Source                                    Effect on the FTQ
=====  ========================================  ===========================================
1      Back-end redirect (``lv_bred_valid``)     Every entry released, training queue and
                                                 copy queue cleared, committed copies restored
2      Flushing resolution, slot 0 before 1      Every entry released, copy queue cleared,
       (``lv_res_mispredict`` or                 repair from the snapshot table
       ``lv_res_diverged``)
3      Predecode redirect (``lv_pd_valid_f2``)   Entry rewritten, younger entries dropped,
                                                 repair from the entry checkpoint
4      p2 override                               Entry rewritten, younger entries dropped
5      p1 override                               Entry rewritten, younger entries dropped
=====  ========================================  ===========================================

The winning target is loaded into the PC register at the end of the redirect cycle (cycle 0). The
PC register idles after reset until the first back-end redirect.

Flush outputs
-------------

The flush outputs are combinational from the ports in cycle 0. Their values are given in the
following table.

===================  ======================================================================
Output               Value
===================  ======================================================================
lv_flush_all         ``lv_bred_valid``, or a flushing resolution
lv_flush_be          ``lv_bred_valid``
lv_flush_ckpt_valid  A flushing resolution wins (never with ``lv_bred_valid``)
lv_flush_ckpt        ``lv_res_ckpt`` of the winning slot
lv_flush_mask        All ones with ``lv_flush_all``. For a predecode redirect or an
                     override, every index except those from the FTQ head up to and
                     including the redirecting entry. For a p2 override that refetches
                     its block, the redirecting entry is also set. Zero otherwise
===================  ======================================================================

A full flush sets head, fetch and prefetch pointers to the tail, so no entry is left and the
first block after it is bypassed into f0 in cycle 1. Rename reports in a full-flush cycle are
ignored, because no dispatch transfer happens then. A partial flush sets the tail to the entry
after the redirecting one and pulls the fetch and prefetch pointers back to it when they are
beyond. A p2 override that refetches its block sets the fetch pointer to the redirecting entry.

Repair
======

History and return stack are repaired one cycle after the redirect (cycle 1), from a RAM read in
cycle 0. The block of cycle 1 is then in p0 and reaches p2 in cycle 3, so it sees the repaired
state. A back-end redirect in cycle 1 does not hold the repair back, so that the repair valid
comes straight from a register, and the committed restore in cycle 2 overwrites everything the
repair changed. A snapshot written in cycle 0 at the address being read is caught and its write
data used. The entry checkpoint needs no such bypass, because p2 writes it only for a block that
no predecode report names in that cycle.

For a predecode redirect the state is the entry's own checkpoint. The shift replays a zero for each
valid conditional slot before ``lv_pd_off_f2`` that is not a guard and appends a one when
``lv_pd_cfi_f2`` is a conditional branch. The report arrives after the block's p2 cycle, so the
guard flags are those that p2 stored with the entry. The path is updated with ``lv_pd_target_f2``
when the type is not NONE. The return stack pushes the address after the instruction for a call,
pops for a return and does both, pop first, for a swap. That address lies the new end, in
halfwords, past the entry's start PC. Cycle 0 registers only the index and the new end, and the
start PC is read and added in cycle 1. The sum is registered and presented in cycle 2, when the
return stack writes the pushed entry, and so is the return address of a resolution. The start PC
of a live entry never changes, so both cycles read the same value.

The entry is rewritten as follows. The end is ``lv_pd_off_f2`` plus the length (one halfword when
``lv_pd_rvc_f2`` is high). Slots before the offset stay. When the type is not NONE the instruction
takes the slot at its offset, or the first free slot that keeps the offset order. Without such a
slot it stays slotless, and the entry is not taken. The target is ``lv_pd_target_f2``.

For a resolution the state is the snapshot of ``lv_res_ckpt``. The shift replays a zero for each
older shifted slot of the block and appends ``lv_res_taken`` for a conditional branch. The path
is updated with ``lv_res_target`` when taken. A guard (``lv_r2_role`` of the snapshot's micro-op)
appends nothing and leaves the path alone. The return stack pushes the address after the
micro-op for a call (direct or indirect), pops for a return and does both, pop first, for a
swap.

The shift of a repair can reach three bits (two older slots and a slotless branch after them), so
``lv_hist_fix_bits`` is three bits wide.

Branch snapshot table
=====================

The table has one entry for each of the 16 checkpoints. In r2 the first micro-op with
``lv_r2_ckpt_valid`` reads its block's checkpoint RAM, and in the next cycle the entry
``lv_r2_ckpt`` is written with the fields below. The repair fields are decoded from the type,
the guard role and the count of older shifted slots (the slots of the block at an offset below
the micro-op's offset that shifted) before the write, so that the repair cycle only selects them.

===============  ====  ======================================================================
Field            Bits  Content
===============  ====  ======================================================================
History          343   Block checkpoint (``lv_bpd_hist_p2`` of the block)
Return stack     69    Block return-stack checkpoint
Return address   64    ``lv_r2_pc`` plus 2 when ``lv_r2_rvc`` is set, else plus 4
Shift            2     Older shifted slots, plus one for a conditional branch that is not a
                       guard
Appended bit     3     For a conditional branch that is not a guard, the one-hot position of
                       its bit (the count of older shifted slots), else zero
Push             1     Call, indirect call or swap
Pop              1     Return or swap
Guard            1     The micro-op is a guard
===============  ====  ======================================================================

The offset of the micro-op is ``lv_r2_pc[5:1]`` minus the start PC bits 5:1, taken modulo 32. The PC
is registered in r2 and the return address is added in the write cycle, so that the add lies on no
path from rename. When the block is in p2 in the same cycle, its checkpoint and shifted flags are
taken from the p2 write, so a testbench may rename a block as early as its p2 cycle.

Training
========

Copy into the training queue
----------------------------

Every ``lv_r2_tq_new`` pushes the pair of FTQ index and training-queue index into a 64-entry copy
queue, up to six a cycle. A report in a cycle with ``lv_flush_all`` writes its pairs past the write
pointer without moving it, which leaves the flush out of the entry enables. One pair a cycle is
popped. It reads the meta-data RAM and, one cycle later, writes the training-queue RAM with the
start PC, the slot descriptors, the meta-data, the flag that predecode rewrote the slots and the
entry's taken slot. When predecode rewrote the slots or the main BTB missed, the meta-data holds no
target for the taken slot, so the entry target is written there instead. An FTQ entry with a pending
copy is not reused, because the room check counts from the oldest pending copy rather than from the
head. The copy queue gives that pointer from a register, as the oldest pending copy, or the head
when none is pending, at the start of the cycle before. The pointer only moves forward between full
flushes, so the late value can free an entry a cycle late but never early. A full flush empties the
copy queue, and in the next cycle the room check counts from the head. The training-queue entries
that were still waiting are released untrained.

Outcomes
--------

Retirement records, for each training-queue entry, which slots retired as conditional branches
on the true path with their directions, and the micro-op with ``lv_ret_blk_end``: its slot,
type, direction, length, low PC bits and target. The entry is then ready. A conditional slot
retired with ``lv_ret_false_path`` is not recorded, so a branch on a false path never trains
the direction predictor or the predication table, while a guard trains with its resolved
direction.

Updates
-------

The head entry is read when it is ready and its copy has landed (or was dropped), and the read data
is combined with its outcome into one output register of three updates. Each has its own valid, and
the head advances (``lv_tq_head``) when the register is loaded. A read whose register is still busy
is repeated, so one block a cycle can be trained. The register is loaded three cycles after the
retirement of the block's ``lv_ret_blk_end`` micro-op at the earliest. The three updates are given
in the following table.

===========  =========================================================================================
Update       Content
===========  =========================================================================================
BTB          Sent when the main BTB entry would change: the block has a slot and missed in the
             main BTB, predecode rewrote its slots, a slot must be inserted, or a taken slot other
             than a return resolved to a target that differs from the predicted one. A slot is
             written only with a target that was predicted or resolved for it: the main BTB target
             on a hit, the entry target for the entry's taken slot, and the resolved target for the
             retired taken slot, which wins. A slot with none of these is left out. A taken branch
             or jump
             without a slot is inserted with its offset, type and length, after slot 0 when slot 0
             lies below it, before a valid slot 0 that lies above it, and otherwise after or before
             slot 1 by the same rule. A hit whose slots predecode removed is sent with no valid slot
Direction    Sent when a slot retired as a conditional branch. ``lv_bpd_upd_cond`` and
             ``lv_bpd_upd_taken`` give the slots and their directions
Indirect     Sent when the block ends in a taken JALR or indirect call, with the path history of p0
===========  =========================================================================================

Lost branches
-------------

``lv_bpd_upd_lost`` is set on a direction update when a conditional branch older than its block
retired on the true path and will never be trained. The events below lose branches, and each
sets the flag of the first direction update of a younger block.

* A conditional branch with a slot retires on the true path with ``lv_ret_tq_valid`` low,
  because its block found the training queue full.
* An entry whose copy a full flush dropped is read with a conditional slot recorded.
* A back-end redirect releases the entries still waiting. Every back-end redirect sets the flag of
  the first direction update loaded after it, also when no entry was waiting.

The flag is recorded at the retirement of the ``lv_ret_blk_end`` micro-op of the next block that
has an entry, and is carried past entries that send no direction update, an entry whose copy was
dropped among them. It is never set otherwise.

The training update of a retired block is offered within 256 cycles after the retirement of its
``lv_ret_blk_end`` micro-op. The cycle of each full flush and the three cycles after it are not
counted. A block whose entry a full flush released, or that a back-end redirect dropped, is
never offered. The checker ``lv_trn_chk`` enforces the bound in every top-level test, counting a
block as offered when its entry is loaded into the output register.

A block that hit in the main BTB and was predicted as stored is not sent again, because each
write into the main BTB takes a cycle without p0. Sending every block would make the BTB steal
every other cycle from a loop that predicts one block a cycle.

All three valids are held low in the cycle of a full flush and the next cycle, and raised again
afterwards for a pending update. These are the only cycles in which a valid falls without a
transfer. No table queue can therefore fill up in those cycles, and no
table steals p0 in cycles 1 and 2 after a redirect, which the redirect to a 32-bit instruction at
the last halfword of a page needs for its two blocks. A back-end redirect clears the head, every
entry state and the pending reads. An update already in the output register is still offered.

Committed copies
================

The committed copies are driven combinationally from the retirement port, in slot order, for
micro-ops that are not on a false path. A micro-op whose ``lv_ret_role`` is guard sets neither
history output. The outputs are given in the following table.

==================  ========================================================================
Output              Set for slot *i* when
==================  ========================================================================
lv_hist_cmt_br      Conditional branch with a slot, or taken
lv_hist_cmt_taken   Taken branch or jump (also the direction shifted by lv_hist_cmt_br)
lv_ras_cmt_valid    Call, return or swap
lv_ras_cmt_push     Call or swap, with the address after it in lv_ras_cmt_addr
lv_ras_cmt_pop      Return or swap
==================  ========================================================================

``lv_hist_cmt_restore`` and ``lv_ras_cmt_restore`` equal ``lv_bred_valid``. Retirements of the
same cycle are applied before the restore.

Reset
=====

``rst_n`` clears the pointers, the live bits of p1 and p2, the information-taken flags, the
training-queue state, the copy queue and the pending repair. Entry fields and RAM contents are
not reset and are read only behind these.

Limitations
===========

The stored history stays exact only while fewer than 1,408 bits are shifted between a
checkpoint and its repair, which every repair meets (lv_bpd Direction Predictor Datasheet, section
Checkpoint).
