=====================================
lv_conv Convergence Learner Datasheet
=====================================

.. sectnum::

Design
======

``lv_conv`` learns how a hard-to-predict conditional branch reconverges. It takes one candidate
PC at a time from ``lv_crit``, watches the decoded instruction stream that leaves de, and after a
few instances of the branch either writes a predication-table entry through ``lv_pred`` or gives
the candidate up. It works on the stream as fetched, so it sees the direction that was predicted
for each instance and the predicted next PC of every instruction. A wrong classification costs
only performance, because region marking checks every region against exact PCs.

A candidate is first seen once to learn its taken target *T* and its length. A forward candidate
(a positive B-type immediate, so *T* above its PC *G*) is then tried as type 1 or 2 on a
not-taken instance, confirmed as type 2 on a taken instance, and tried as type 3 on a taken
instance and confirmed on a not-taken one. A backward candidate (an immediate of zero or below)
is learned in the transformed view on a taken instance.
Every watch covers at most the window of *W* instructions after the instance.

Ports
=====

The learner has the ports below.

=====================  =========  =====  ===========================================================
Port                   Direction  Width  Description
=====================  =========  =====  ===========================================================
clk                    in         1      Clock
rst_n                  in         1      Asynchronous reset, active low
lv_flush_all           in         1      Any flush or redirect
lv_ctl_learn_win       in         6      Window *W*, 8 to 32, sampled when a candidate is taken
lv_crit_cand_valid     in         1      ``lv_crit`` offers a candidate
lv_crit_cand_pc        in         64     Its PC
lv_conv_cand_ready     out        1      The learner is idle and takes the offer
lv_de_valid            in         6      Decoded group toward rename
lv_de_ready            in         1      Rename takes it
lv_de_pc               in         6x64   PC
lv_de_rvc              in         6      Compressed flag
lv_de_imm              in         6x32   Immediate
lv_de_fu               in         6x4    Functional unit class
lv_de_op               in         6x6    Operation
lv_de_cfi              in         6x3    Control-flow type
lv_de_pred_taken       in         6      Predicted taken
lv_de_pred_target      in         6x64   Predicted target
lv_de_role             in         6x2    Predication role
lv_conv_done_valid     out        1      The learner has finished with its candidate
lv_conv_done_pc        out        64     The candidate's PC
lv_conv_done_ok        out        1      It was confirmed and written
lv_conv_wr_valid       out        1      Write a confirmed entry into ``lv_pred``
lv_conv_wr_pc          out        64     Guard PC
lv_conv_wr_type        out        2      Convergence type (LV_CONV_*)
lv_conv_wr_backward    out        1      Backward candidate
lv_conv_wr_target      out        64     Guard's taken target
lv_conv_wr_reconv      out        64     Reconvergence PC
lv_conv_wr_size        out        2      Body-size code
=====================  =========  =====  ===========================================================

The outputs come from flops. ``lv_conv_done_valid`` and ``lv_conv_wr_valid`` are one-cycle pulses
and have no ready. ``lv_crit`` frees the candidate's entry when ``lv_conv_done_ok`` is high, and
``lv_pred`` writes the entry in the same cycle.

Operation
=========

The learner has the stages below. A candidate is taken in IDLE when ``lv_crit_cand_valid`` is
high, which sets *G*, samples *W* (clamped to 8 to 32) and enters INIT.

=======  ===================  ====================================================================
Stage    Watches an instance  Looks for
=======  ===================  ====================================================================
IDLE     none                 A candidate from ``lv_crit``
INIT     any                  Nothing. The instance gives *T* (PC plus B-type immediate) and the
                              length *L* (2 or 4). Forward candidates go to NT1, backward to BK
NT1      not taken            *T* (type 1), or a taken jumper beyond *T* (type 2 candidate)
T2       taken                The recorded reconvergence PC *R* (type 2 confirmed)
T3       taken                A taken jumper with target between *G* and *T* (type 3 candidate)
NT3      not taken            *R* (type 3 confirmed)
BK       taken                The next instance of *G* (backward confirmed)
=======  ===================  ====================================================================

Stream
------

The learner registers every group that transfers from de to rename (``lv_de_valid`` slots with
``lv_de_ready`` high and no flush) and processes it in the next cycle, slot by slot in order. A
flush in the cycle of processing discards the group. A watch can start and finish in the same
group, because the slots after the instance are watched at once. Processing stops at the slot
where a watch ends by any rule of the watch table, where an instance rejects the candidate, or
where INIT takes its instance, and the slots after it are ignored. At most one watch therefore
starts and at most one ends in a group.

An instance is a micro-op whose PC equals *G*. A candidate that straddles two fetch blocks is
learned like any other, because the learner sees only the decoded stream. When an instance is
not a conditional branch the candidate is rejected. An instance with a role other than NONE is skipped, so a predicated instance is
never watched. Otherwise an instance starts a watch when its predicted direction is the one the
stage watches, with a position count of zero. Instances of the other direction are skipped.

Watch
-----

Each micro-op after the instance raises the position count by one, and the first rule below that
applies to it is taken. *M* is *T* in NT1, *R* in T2 and NT3, and *G* in BK. T3 has no *M*, so
W1 never applies in T3, even when a micro-op reaches the *R* that T2 or an earlier candidate
recorded.

====  ==================================================================  ===========================
Rule  Micro-op                                                            Result
====  ==================================================================  ===========================
W1    PC equals *M*                                                       Success of the stage
W2    A call, return or indirect call (``lv_de_cfi``), a CSR access, an    Candidate rejected
      AMO, ECALL, EBREAK, MRET, SRET, FENCE, FENCE.I or SFENCE.VMA, a
      micro-op with role GUARD, or another instance of *G*
W3    A predicted-taken indirect jump (``lv_de_cfi`` = JALR)               Candidate rejected
W4    NT1: a predicted-taken conditional branch or direct jump whose      *R* = its target, body
      predicted target is above *T*                                       part = position, go to T2
W5    T3: as W4 with a predicted target above *G* and below *T*           *R* = its target, body
                                                                          part = position, go to NT3
W6    The position equals *W*                                             Watch failed
====  ==================================================================  ===========================

Every comparison of PCs is unsigned over 64 bits. A predicted-taken branch that matches neither W4
nor W5 is followed and the watch goes on at its target.

Success and failure of each stage give the results below. *P* is the position at success and
*B* the body part recorded by W4 or W5.

=====  ====================================  =======================  ==================
Stage  Success                               Reconvergence            Body size
=====  ====================================  =======================  ==================
NT1    Type 1 confirmed                      *T*                      *P* - 1
T2     Type 2 confirmed                      *R*                      *B* + *P* - 1
NT3    Type 3 confirmed                      *R*                      *B* + *P* - 1
BK     Type 1, backward, confirmed           *G* + *L*                *P*
=====  ====================================  =======================  ==================

A failed watch moves NT1 and T2 to T3, and rejects the candidate in T3, NT3 and BK.

Body-size code
--------------

The body size *S* is the value in the last column of the success table. It counts the
instructions of both paths, the jumper included and the guard excluded. The code written is
(*S* - 1) / 8 saturated at 3, as the predication chapter requires, so bodies of 1 to 8, 9 to 16,
17 to 24 and 25 or more instructions take codes 0 to 3. An empty body (*S* = 0, a type 1 branch
to its own fall-through) takes code 0. The learner does not check the body against the body
limit. A region whose body passes it ends diverged (E4), which clears the entry's confidence.

Redirects and lifetime
----------------------

A flush abandons the watch in progress. The stage and everything recorded (*T*, *L*, *R*, *B*)
are kept, and the next instance of the watched direction starts a new watch. The learner counts
the micro-ops it examines while it holds a candidate (every slot up to the one where processing
of a group stops), and a candidate still held after a group in which the count reaches 16,384 is
rejected, so a branch that stops executing cannot block learning.

Hand-off
--------

The stage returns to IDLE at the end of the cycle that processes the deciding group. The
results leave in the next cycle, which already finds the stage in IDLE and
``lv_conv_cand_ready`` high. On a confirmation the learner drives ``lv_conv_wr_valid`` with *G*,
the type, the backward flag, *T*, the reconvergence PC and the body-size code, and
``lv_conv_done_valid`` with ``lv_conv_done_ok`` high, in that cycle. On a rejection it drives
``lv_conv_done_valid`` alone. No candidate can be taken in the cycle of the pulses, because
``lv_crit`` keeps ``lv_crit_cand_valid`` low until the done has freed its hold register.

Observation points
==================

A bound checker observes the signals below by hierarchical name under ``lv_fe_top``.

=============================  =====  ======================================================
Signal                         Width  Meaning
=============================  =====  ======================================================
u_conv.lv_stage_q              3      Stage (IDLE 0, INIT 1, NT1 2, T2 3, T3 4, NT3 5, BK 6)
u_conv.lv_watch_q              1      A watch is in progress
u_conv.lv_pos_q                6      Position count of the watch
u_conv.lv_cand_pc_q            64     *G*
u_conv.lv_target_q             64     *T*
u_conv.lv_reconv_q             64     *R*
u_conv.lv_part_q               6      *B*
u_conv.lv_win_q                6      *W*
u_conv.lv_life_q               15     Micro-ops processed for the candidate
=============================  =====  ======================================================

Unit testbench
==============

The testbench in ``dv/unit/conv`` drives ``lv_conv`` alone with a decoded stream. For every
candidate it builds a small program of one shape (type 1, with or without a taken jump straight to
the target, type 2, type 3, backward, or a branch that does not reconverge) and emits instances of
the candidate with random directions and filler between them. A share of the watched bodies holds
an instruction that must reject the candidate (a call, a return, an indirect jump, a CSR access,
an AMO, a system or fence micro-op, or a guard). Flushes arrive at random to abandon watches, and
rename takes the groups with random backpressure.

A reference model written from this chapter processes the same groups. The testbench compares
``lv_conv_cand_ready`` and the stage (``u_conv.lv_stage_q``) every cycle, and every result and
write field when a candidate finishes. The model computes the body-size code as (*S* - 1) / 8
saturated at 3. A run fails unless every type has been confirmed at least five times, at least 20
candidates have been rejected, at least five watches abandoned, and codes 0 to 2 written (code 3
as well when the window is 32).

The runs below are registered in the unit test list (``make unit-conv``).

=================  =====  ==============================================================
Test               Seed   Emphasis
=================  =====  ==============================================================
unit_conv_mix      1      All shapes, window 32 with some out-of-range window codes
unit_conv_mix2     2      The same with another seed
unit_conv_flush    3      Frequent flushes
unit_conv_win      4      A window drawn from 8 to 32
unit_conv_stale    5      Half the candidates record *R* in T2, fail it and then reach that
                          *R* in a T3 watch, which must confirm nothing. At least five such
                          T3 watches are required
=================  =====  ==============================================================
