=============================
lv_crit Critical-Branch Table
=============================

.. sectnum::

Structure
=========

``lv_crit`` finds the conditional branches whose mispredictions cost the most and offers them to
the learner ``lv_conv``. It holds a direct-mapped table of ``CRIT_N`` entries in flops
(``CRIT_N`` is a parameter of ``lv_fe_top``, a power of two from 32 to 256, shipped as 128), a
hold register for the entry that is offered to or being learned by ``lv_conv``, and a counter of
retired instructions for the clearing window. Each entry holds the fields below, and every field
is reset to zero.

=======  =====  ===============================================================
Field    Width  Content
=======  =====  ===============================================================
Valid    1      Entry in use
Tag      12     PC bits ``IW+12`` down to ``IW+1``
Utility  2      Saturating utility counter
Miss     4      Saturating miss counter, saturated at 15
=======  =====  ===============================================================

``IW`` is log2(``CRIT_N``). A PC selects the entry with its bits ``IW`` down to 1 and compares
its tag with PC bits ``IW+12`` down to ``IW+1``. The hold register holds a valid bit, a sent
bit, the entry index and the full 64-bit PC of the branch.

Ports
=====

The ports are listed below. Widths not given are in ``lv_pred.vh`` and ``lv_ctl.vh``.

======================  ====  ======  ====================================================
Port                    Dir   Width   Description
======================  ====  ======  ====================================================
clk                     in    1       Clock
rst_n                   in    1       Asynchronous reset, active low
lv_res_valid            in    2       Resolution port, slot valid
lv_res_mispredict       in    2       Resolution port, misprediction
lv_res_diverged         in    2       Resolution port, diverged guard
lv_res_oldq             in    2       Resolution port, within the oldest quarter of the ROB
lv_res_pc               in    2x64    PC of the resolved micro-op, from ``lv_pred``
lv_res_cond             in    2       It is a conditional branch, from ``lv_pred``
lv_res_guard            in    2       It is the guard of a predicated region, from ``lv_pred``
lv_bred_valid           in    1       Back-end redirect
lv_ret_valid            in    6       Retirement port, slot valid
lv_ret_false_path       in    6       Retirement port, false-path micro-op
lv_ctl_crit_win         in    5       Clearing window code
lv_crit_cand_valid      out   1       The held branch is offered
lv_crit_cand_pc         out   64      Its PC
lv_conv_cand_ready      in    1       The learner is idle and takes the offer
lv_conv_done_valid      in    1       The learner finished with the offered candidate
lv_conv_done_pc         in    64      The candidate's PC
lv_conv_done_ok         in    1       It was confirmed and written into ``lv_pred``
======================  ====  ======  ====================================================

Counting a misprediction
========================

A resolution slot counts when it is valid, mispredicted, a conditional branch, not a guard and
within the oldest quarter of the ROB, and no back-end redirect is on the port in the same cycle.
A diverged guard never counts. Slot 1 also needs slot 0 not to flush (slot 0 valid with
``lv_res_mispredict`` or ``lv_res_diverged``), because the older flush removes it. A counted slot
is mispredicted and therefore flushes, so at most one slot counts in a cycle.

The counted slot is registered, and its entry is read and written in the next cycle as follows.

==============================================  ============================================
Entry                                           Outcome
==============================================  ============================================
Held (its index is in the hold register)        Unchanged, the misprediction is dropped
Valid, tag equal                                Utility and miss counter incremented,
                                                each saturating
Valid, tag differs, utility above zero          Utility decremented
Valid, tag differs, utility zero                Replaced: new tag, utility 1, miss 1
Invalid                                         Allocated: tag, utility 1, miss 1
==============================================  ============================================

Offer to the learner
====================

The hold register is filled when a counted slot hits its entry (the entry is valid and its tag
equals the slot's), the update leaves the miss counter at 15 and the hold register is empty. It
takes the entry index and the slot's full PC, and the entry is held. A slot whose tag differs
never fills the hold register, even when its entry's miss counter stands at 15, because that count
belongs to the branch whose tag the entry holds. An entry that is saturated while the hold register
is busy stays saturated in the table and is offered at the next counted misprediction of its own
branch after the register is free, unless the window clears it first.

``lv_crit_cand_valid`` is high while the hold register is valid and not sent. The offer
transfers in a cycle with ``lv_crit_cand_valid`` and ``lv_conv_cand_ready`` both high, and the
sent bit is set. A held entry is never replaced, changed by a resolution or cleared by the
window. When ``lv_conv_done_valid`` arrives for a sent candidate, the hold register is freed and
the entry is changed as below. ``lv_conv_done_pc`` must equal the held PC, which a bound checker
asserts.

=================  ===================================================================
lv_conv_done_ok    Entry
=================  ===================================================================
1                  Invalidated and miss counter cleared, because the branch now lives in
                   ``lv_pred``. Tag and utility keep their values, which are never read
                   while the entry is invalid
0                  Miss counter cleared, tag and utility kept
=================  ===================================================================

The table does not know the contents of ``lv_pred``. A branch in ``lv_pred`` that is not
predicated can saturate an entry again and be offered again, and the learner and ``lv_pred``
handle the repeated PC.

Clearing window
===============

The true-path micro-ops of the retirement port (``lv_ret_valid`` without
``lv_ret_false_path``) are counted into a 21-bit window counter, through a register that delays
them by one cycle. When the counter reaches 2 to the power ``lv_ctl_crit_win`` (10 to 20), it
restarts at zero, dropping the excess, and every miss counter except the held entry's is
cleared in the same cycle. The entry spared is the one held at the start of the cycle. The
clear acts after the resolution updates of that cycle. The window code is read every cycle, so a
new code applies to the current window.

Same-cycle events
=================

The table lists the outcome wherever two events meet in one cycle of the table stage.

======================================================  ======================================
Events in one cycle                                     Outcome
======================================================  ======================================
Window clear and a counted slot on an entry             Update applied, then the miss counter
                                                        cleared. A slot that saturates the
                                                        entry still fills the hold register,
                                                        and the entry is held with a miss
                                                        counter of 0
``lv_conv_done_valid`` and a counted slot on the held   Slot dropped, done applied, the entry
entry                                                   is no longer held from the next cycle
``lv_conv_done_valid`` and a saturating slot            Hold register freed only, the saturated
                                                        entry offers on its next count
======================================================  ======================================

Observation points
==================

A bound checker or transaction-level model can follow every state change through the signals
below, all in ``lv_fe_top.u_crit``.

=========================  ============  =====================================================
Signal                     Width         Content
=========================  ============  =====================================================
lv_crit_valid_q            CRIT_N        Entry valid bits
lv_crit_tag_q              CRIT_N x 12   Entry tags, entry *i* in bits 12i+11 to 12i
lv_crit_util_q             CRIT_N x 2    Utility counters
lv_crit_miss_q             CRIT_N x 4    Miss counters
lv_crit_cnt_q              1             A slot is counted in the table stage
lv_crit_pc_q               64            Its PC
lv_crit_hold_valid_q       1             Hold register valid
lv_crit_hold_sent_q        1             Candidate transferred to the learner
lv_crit_hold_idx_q         log2 CRIT_N   Held entry
lv_crit_hold_pc_q          64            Held PC
lv_crit_win_q              21            Window counter
lv_crit_clear              1             Miss counters cleared at the end of this cycle
=========================  ============  =====================================================

Timing
======

The table stage reads one entry through a ``CRIT_N``-to-one multiplexer, compares the tag,
computes the update and decodes the write enables, all from flops. No output
depends combinationally on an input.
