=====================================
lv_csr Control Registers and Counters
=====================================

.. sectnum::

Structure
=========

``lv_csr`` answers the control-register port (``doc/interface.rst``, section Control-register
port) with the eight control registers and 33 performance counters of the register map. It
drives the ``lv_ctl_*`` fields from its registers and counts events that the other units and
``lv_csr_evt`` present to it. ``lv_csr_evt`` sits in ``lv_fe_top`` and derives the events that
are visible on the top-level ports and the wires between units.

Each counter is a low and a high 32-bit half with a carry flop between them. The low half adds
the registered event count, and a carry out is added to the high half in the next cycle. A read
takes the high half plus the pending carry, so it always returns the full sum of the events so
far.

Request pipeline
================

The request is registered in the cycle of its transfer (cycle *a*). In cycle *a* + 1 the address
is decoded, a write updates the register at the end of the cycle, and a read selects the register
and adds the pending carry into the response register. The response leaves the response
register in cycle *a* + 2. ``lv_csr_req_ready`` is a flop that is reset low and set by the first
clock edge with ``rst_n`` high.

Events
======

Every event input is registered in ``lv_csr`` before its counter adds it. The inputs that no unit
drives yet are tied to zero in ``lv_fe_top``, and their counters read zero. ``lv_ftq`` presents
its two override events one cycle after the override, from a flop of its own.

===================  =====  ============  =====================================================
Input                Width  Counter       Source
===================  =====  ============  =====================================================
lv_evt_dispatch      3      DISPATCHED    ``lv_csr_evt``, valid slots when ``lv_dis_valid`` and
                                          ``lv_dis_ready`` and no flush in the cycle
lv_evt_retire        3      RETIRED       ``lv_csr_evt``, valid slots of the retirement port
lv_evt_fetch         1      FETCH         ``lv_csr_evt``, ``lv_ic_fetch_valid_f0`` and
                                          ``lv_ic_fetch_ready_f0``
lv_evt_mis_cond      1      MIS_COND      ``lv_csr_evt``, counted misprediction of a branch
lv_evt_mis_ind       1      MIS_IND       ``lv_csr_evt``, of a JALR or indirect call
lv_evt_mis_ret       1      MIS_RET       ``lv_csr_evt``, of a return or a swap
lv_evt_rdr_be        1      RDR_BE        ``lv_csr_evt``, ``lv_bred_valid``
lv_evt_rdr_res       1      RDR_RES       ``lv_csr_evt``, a flushing resolution without a
                                          back-end redirect
lv_evt_rdr_pd        1      RDR_PD        ``lv_csr_evt``, ``lv_pd_valid_f2`` without either
lv_evt_rdr_p2        1      RDR_P2        ``lv_ftq``, p2 override wins (below)
lv_evt_rdr_p1        1      RDR_P1        ``lv_ftq``, p1 override wins (below)
lv_evt_flush         1      FLUSH         ``lv_csr_evt``, ``lv_flush_all``
lv_evt_ic_miss       1      IC_MISS       ``lv_csr_evt``, ``lv_axi_arvalid`` and
                                          ``lv_axi_arready``
lv_evt_ic_pf         1      IC_PREFETCH   ``lv_csr_evt``, ``lv_pf_valid`` and ``lv_pf_ready``
lv_evt_itlb_miss     1      ITLB_MISS     ``lv_csr_evt``, ``lv_ptw_req_valid`` and
                                          ``lv_ptw_req_ready``
lv_evt_stall_be      1      STALL_BE      ``lv_csr_evt``, ``lv_dis_valid`` without
                                          ``lv_dis_ready``
lv_evt_stall_preg    1      STALL_PREG    ``lv_ren``, group held in r2 for free registers
                                          (below)
lv_evt_stall_ckpt    1      STALL_CKPT    ``lv_dec``, group held in de for a checkpoint
lv_evt_stall_gtag    1      STALL_GTAG    ``lv_dec``, group held in de for a guard tag
lv_evt_rgn_open      1      RGN_OPEN      ``lv_dec``, group with a guard leaves de
lv_evt_rgn_close     1      RGN_CLOSE     ``lv_csr_evt``, region-status transfer, closed,
                                          and no flush in the cycle
lv_evt_rgn_div       1      RGN_DIV       ``lv_csr_evt``, region-status transfer, diverged,
                                          and no flush in the cycle
lv_evt_false_path    3      FALSE_PATH    ``lv_csr_evt``, valid retirement slots with
                                          ``lv_ret_false_path``
lv_evt_flush_avoid   1      FLUSH_AVOID   ``lv_pred_flush_avoid``, trained guard of a
                                          predicated instance that did not diverge and
                                          retired on the true path against the direction the
                                          predictor gave it in p2
lv_evt_thr_move      6      THR_MOVE      ``lv_thr``, ``lv_thr_moves``
lv_evt_uc_hit        1      UC_HIT        ``lv_uopc``, hit accepted in f0
lv_evt_uc_miss       1      UC_MISS       ``lv_uopc``, lookup accepted on the fetch path
lv_evt_uc_blk_cache  3      UC_BLK_CACHE  ``lv_uopc``, blocks ended from the cache path
lv_evt_uc_blk_fetch  3      UC_BLK_FETCH  ``lv_uopc``, blocks ended from the fetch path
lv_evt_uc_build      1      UC_BUILD      ``lv_uopc``, block written
lv_evt_uc_drop       1      UC_DROP       ``lv_uopc``, block dropped at a full build queue
lv_evt_uc_inval      1      UC_INVAL      ``lv_uopc``, invalidation
===================  =====  ============  =====================================================

Overrides and register stalls
-----------------------------

RDR_P2 adds one for every cycle in which a p2 override wins the redirect arbitration of
``lv_ftq``. This covers a p2 direction, taken slot or target that differs from p1, and also
the refetch of a block already fetched that predication forces or gives a jumper candidate with
an unchanged prediction. A p2 difference is not counted when a back-end redirect, a flushing
resolution or a predecode redirect takes the same cycle, nor for a block that keeps its p1
prediction after a full flush (the FTQ datasheet, section Overrides).

RDR_P1 adds one for every cycle in which a p1 override wins. A p1 difference in a cycle that a p2
override or a higher redirect takes is not counted, because the p1 block is squashed in that
cycle. An override that has won is counted once and stays counted when a later redirect squashes
its block, so a p1 override followed by a p2 override of the same block adds one to each counter.

STALL_PREG adds one for every cycle in which r2 of ``lv_ren`` holds a group, the skid entry of
the dispatch output is free, ``lv_flush_all`` is low and the integer or the FP free list holds
fewer registers than the group has destinations of that class. A cycle in which the skid entry is
full is not counted, even when registers are short too, because the group would wait for the
back end in any case.

Resolution classes
------------------

``lv_csr_evt`` classes a mispredicted resolution with a table of 16 control-flow types, one for
each checkpoint, written from ``lv_dis_cfi`` of every dispatched slot with
``lv_dis_ckpt_valid``. The resolution is registered and the table read in the next cycle, which
is safe because a checkpoint freed by a resolution cannot reach the dispatch port again within
two cycles.

CNT_FLUSH_AVOID counts the guards of predicated instances whose outcome the direction predictor
would have mispredicted. ``lv_pred`` raises the event in the training cycle of the guard's block,
when the guard flag is set in the block's stored match and the slot retired as a true-path
conditional branch in the direction opposite to its recorded one (Livingston-FE Dynamic
Predication chapter, section Confidence training). A diverged instance is not counted. Its guard's
divergence marks the block's training-queue entry when the resolution takes effect, and the mark
suppresses the event. The event comes with the training of the guard's block, which follows its
retirement by the delay of the training queue.

Ports
=====

The ports of ``lv_csr`` are the control-register port of ``doc/interface.rst``, the event inputs
above, and the clock, reset and control fields below.

=================  ====  =====  ===========================================================
Port               Dir   Width  Description
=================  ====  =====  ===========================================================
clk                in    1      Clock
rst_n              in    1      Asynchronous reset, active low
lv_ctl_pred_en     out   1      CTL_PRED_EN
lv_ctl_body_max    out   6      CTL_BODY_MAX
lv_ctl_learn_win   out   6      CTL_LEARN_WIN
lv_ctl_crit_win    out   5      CTL_CRIT_WIN
lv_ctl_epoch_len   out   3      CTL_EPOCH_LEN
lv_ctl_thr_shift   out   3      CTL_THR_SHIFT
lv_ctl_thr_period  out   4      CTL_THR_PERIOD
lv_ctl_uopc_en     out   1      CTL_UOPC_EN
=================  ====  =====  ===========================================================

The addresses, reset values and limits are in ``rtl/include/lv_csr.vh`` and ``lv_ctl.vh``.

Observation points
==================

A bound checker can follow the unit through the signals below, in ``lv_fe_top.u_csr``.

=====================  =======  ==============================================================
Signal                 Width    Content
=====================  =======  ==============================================================
lv_csr_req_q           1        Request in the decode stage
lv_csr_addr_q          12       Its address
lv_csr_write_q         1        It is a write
lv_csr_cnt_lo_q        33x32    Low halves of the counters, counter *i* at 32i
lv_csr_cnt_hi_q        33x32    High halves
lv_csr_cnt_cy_q        33       Pending carries
=====================  =======  ==============================================================
