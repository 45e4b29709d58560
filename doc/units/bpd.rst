=========================================
lv_bpd Direction Predictor Datasheet
=========================================

.. sectnum::

Design
======

The direction predictor answers the FTQ for every block that starts in p0. It reads a bimodal table
with two 2-bit counters per set in p0 and gives their directions in p1 and again in p2. It keeps the
speculative global history, path history and folded copies of the global history for the tagged
components, and a committed copy of the global and path history. The tagged components and the
loop predictor are not built yet. They will take over the p2 direction and the upper meta-data
bits, and index their tables with the folded copies, which are already maintained and
checkpointed.

=============  ==================================================================
Module         Contents
=============  ==================================================================
lv_bpd         Bimodal table, training write queue, p1 and p2 outputs
lv_bpd_hist    Speculative and committed global history, path history, folded
               copies, checkpoint, repair and restore
lv_bpd_fold    One folded copy, incremental update and full fold
=============  ==================================================================

The parameter ``TAGE_NUM`` (2 to 8, default 8) sets the number of tagged components whose folded
copies are kept. Folded copies of unused components are zero.

Ports
=====

The ports are those of ``lv_bpd`` in ``lv_fe_top``. Widths are those of the shipped build.

======================  =========  =====  ==================================================================
Port                    Direction  Width  Description
======================  =========  =====  ==================================================================
clk                     in         1      Clock
rst_n                   in         1      Asynchronous reset, active low
lv_bp_valid_p0          in         1      A block starts in p0, the bimodal table is read
lv_bp_pc_p0             in         64     Start PC of the p0 block
lv_bp_path_p0           out        16     Current speculative path history
lv_bpd_taken_p1         out        2      Bimodal direction of each slot of the p1 block
lv_bpd_taken_p2         out        2      Final direction of each slot of the p2 block
lv_bpd_meta_p2          out        256    Meta-data of the p2 block
lv_bpd_hist_p2          out        290    Speculative history state, the checkpoint before the p2 block
lv_bpd_steal_p0         out        1      Write queue full, p0 must not issue
lv_hist_shift_p2        in         2      Bits shifted by the p2 block (0 to 2)
lv_hist_bits_p2         in         2      Shifted bits, bit 0 older
lv_hist_path_valid_p2   in         1      Path update by the p2 block
lv_hist_path_tgt_p2     in         64     Its target
lv_hist_fix_valid       in         1      Repair
lv_hist_fix_state       in         290    Checkpoint to restore
lv_hist_fix_shift       in         2      Bits shifted after the restore (0 to 3)
lv_hist_fix_bits        in         3      Shifted bits, bit 0 older
lv_hist_fix_path_valid  in         1      Path update after the restore
lv_hist_fix_path_tgt    in         64     Its target
lv_hist_cmt_restore     in         1      Copy the committed state into the speculative state
lv_hist_cmt_br          in         6      Retirement slot shifts the committed history
lv_hist_cmt_taken       in         6      Retirement slot is taken, giving the bit shifted and a path update
lv_hist_cmt_tgt         in         6x64   Target of each retirement slot
lv_bpd_upd_valid        in         1      Training update
lv_bpd_upd_ready        out        1      Write queue has room
lv_bpd_upd_pc           in         64     Block start PC (not used by the bimodal table)
lv_bpd_upd_meta         in         256    Meta-data captured in p2
lv_bpd_upd_cond         in         2      Slot retired as a conditional branch
lv_bpd_upd_taken        in         2      Its resolved direction
======================  =========  =====  ==================================================================


Bimodal table
=============

The table has 4,096 sets in one ``lv_ram_sp``. A set holds a 2-bit counter for slot 0 in bits 1:0
and one for slot 1 in bits 3:2, and a slot is predicted taken when the upper bit of its counter is
set. The set index is PC bits 12:1 XOR PC bits 24:13 of the block start. The RAM is read in every
cycle with ``lv_bp_valid_p0``, and the counters give ``lv_bpd_taken_p1`` in the next cycle and
``lv_bpd_taken_p2`` in the one after. Counters are not reset.

The meta-data of a block is laid out as below.

=========  =====================================================
Bits       Content
=========  =====================================================
11:0       Bimodal set index
15:12      Both counters as read (slot 0 in bits 13:12)
255:16     Reserved for the tagged components, zero
=========  =====================================================

Training
========

An update is accepted when ``lv_bpd_upd_ready`` is high, which is whenever the four-entry write
queue is not full. For each slot with ``lv_bpd_upd_cond`` set, the counter from the meta-data is
incremented when ``lv_bpd_upd_taken`` is set and decremented otherwise, saturating at 0 and 3.
The other counter is written back as read. An update that leaves both counters unchanged is
accepted and dropped, so a saturated branch costs no p0 cycle. The queue writes one set in every
cycle without ``lv_bp_valid_p0``. ``lv_bpd_steal_p0`` is high while the queue is full, from registered state
only, which forces a cycle without p0 in which the queue drains.

Global history
==============

The global history is a circular buffer of 1,024 bits with a 10-bit pointer. A shift writes the
new bit at the pointer minus one and then decrements the pointer, so the bit of age *a* (0 for the
newest) is at the pointer plus *a*. Bits shifted in one cycle are taken in order from bit 0.

Each tagged component *k* has a history length *L(k)* and three folded copies of widths 10 (index),
12 and 11 (tags). Bit *i* of a copy of width *W* is the XOR of every history bit of age *a* below
*L(k)* with *a* mod *W* = *i*. A shift rotates the copy left by one, XORs the new bit into bit 0
and XORs the bit that leaves the window (age *L(k)* - 1 before the shift) into bit *L(k)* mod *W*.

The history lengths are geometric from 4 to 640, rounded to the nearest integer, and are given by
``lv_tage_hist.vh``, which ``gen_tage_hist.py`` writes.

==========  ==========================================
Components  Lengths, component 0 first
==========  ==========================================
2           4 640
3           4 51 640
4           4 22 118 640
5           4 14 51 180 640
6           4 11 30 84 232 640
7           4 9 22 51 118 275 640
8           4 8 17 35 73 150 310 640
==========  ==========================================

The path history is 16 bits. A taken block with target *T* rotates it left by one and XORs in
*T* bits 16:1.

Checkpoint
==========

``lv_bpd_hist_p2`` is the current speculative state, which is the state before the block in p2
because p2 updates it at the end of the cycle. Its 290 bits are laid out as below.

==========  ====================================================================
Bits        Content
==========  ====================================================================
289:280     Pointer
279:264     Path history
263:0       Folded copies. Component *k* takes 33 bits from bit 33 *k*, with the
            index copy in the low 10 bits, then the 12-bit and the 11-bit tag copies
==========  ====================================================================

The history bits themselves are not in the checkpoint. A restore is exact as long as the bits at
the restored pointer and older have not been overwritten, which holds while fewer than 384 bits
(1,024 minus 640) have been shifted since the checkpoint was taken.

Update, repair and restore
==========================

Every cycle applies exactly one of the cases below, in priority order.

=============================  ==================================================================
Case                           Effect at the clock edge
=============================  ==================================================================
``lv_hist_cmt_restore``        Buffer, pointer and path history are loaded from the committed
                               copy, including the retirements of the same cycle. The folded
                               copies are recomputed from the buffer in the next cycle
Cycle after a restore          Folded copies are recomputed in full, nothing else changes
``lv_hist_fix_valid``          Pointer, path and folded copies are loaded from
                               ``lv_hist_fix_state``, then ``lv_hist_fix_shift`` bits and the
                               path update are applied
Otherwise                      ``lv_hist_shift_p2`` bits and the path update are applied
=============================  ==================================================================

The FTQ never shifts in the cycle after a restore, because the restore empties p1, p2 and f2.

The committed copy has its own 1,024-bit buffer, pointer and path history. In each cycle the six
retirement slots are applied in order. A slot with ``lv_hist_cmt_br`` shifts in
``lv_hist_cmt_taken``, and a slot with ``lv_hist_cmt_taken`` updates the path with
``lv_hist_cmt_tgt``.

Reset
=====

``rst_n`` clears both buffers, pointers, path histories and folded copies, the write queue
pointers and the refold flag. The bimodal table and the write queue data are not reset.

Limitations
===========

The 1,024-bit buffer keeps repairs exact only while fewer than 384 bits are shifted between a
checkpoint and its use. With 320 micro-ops in the back end and 48 blocks of two slots in the FTQ
the worst case exceeds this, so a repair after more than 384 younger conditional branches can
corrupt the folded copies and the history bits older than age 384. Prediction accuracy suffers,
and the history-repair invariant then holds only for the newest 384 bits. A buffer of 2,048 bits
would remove the limit.
