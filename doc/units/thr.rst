=====================
lv_thr Throttle
=====================

.. sectnum::

Structure
=========

``lv_thr`` measures whether predication pays and allows or forbids each entry of the
predication table. It keeps, for each of the 32 entries of ``lv_pred``, a five-state machine and
a four-bit saturating involvement counter, and for the whole table an epoch instruction counter,
a cycle prescaler, an 18-bit saturating epoch cycle counter, the saved count of the last off
epoch, the epoch phase and a counter of epoch pairs. Every flop is reset, the states to neutral.

Epochs alternate between off and on, starting with off after reset. In an off epoch only good
entries may predicate, so the off epoch measures the program with the confirmed entries only. In
an on epoch every entry except the bad ones may predicate. After each pair the two cycle counts
are compared, and the entries that took part move one step.

Ports
=====

The ports are listed below.

======================  ====  =====  ========================================================
Port                    Dir   Width  Description
======================  ====  =====  ========================================================
clk                     in    1      Clock
rst_n                   in    1      Asynchronous reset, active low
lv_ret_valid            in    6      Retirement port, slot valid
lv_ret_false_path       in    6      Retirement port, false-path micro-op
lv_pred_new_valid       in    1      An entry was written by the learner
lv_pred_new_entry       in    5      Its index
lv_pred_inv_valid       in    1      A guard of a predicated instance retired
lv_pred_inv_entry       in    5      Its entry
lv_ctl_epoch_len        in    3      Epoch length code
lv_ctl_thr_shift        in    3      Threshold shift
lv_ctl_thr_period       in    4      Reset period code
lv_thr_allow            out   32     Entry may predicate in the current epoch
lv_thr_moves            out   6      Entries that changed state in the pair update, one
                                     cycle, for the performance counter
======================  ====  =====  ========================================================

States
======

The states are encoded as in ``lv_pred.vh`` (``LV_THR_*``). An entry in a final state keeps it
until the periodic reset.

============  ===========  ===========  =====================  =====================
State         Off epoch    On epoch     Step toward bad        Step toward good
============  ===========  ===========  =====================  =====================
NEUTRAL       forbidden    allowed      LBAD                   LGOOD
LGOOD         forbidden    allowed      NEUTRAL                GOOD
GOOD          allowed      allowed      GOOD                   GOOD
LBAD          forbidden    allowed      BAD                    NEUTRAL
BAD           forbidden    forbidden    BAD                    BAD
============  ===========  ===========  =====================  =====================

No entry moves from NEUTRAL to GOOD or BAD in one step, so a final state needs two consecutive
pairs with the same verdict. ``lv_thr_allow`` is registered from the state and phase of the
next cycle, so it changes in the cycle after the state or the phase changes.

Epochs
======

An epoch lasts 4,096 times 2 to the power of its length code retired true-path micro-ops
(``lv_ret_valid`` without ``lv_ret_false_path``), from 4K to 64K. The retirements of a cycle are
registered and added to the instruction counter one cycle later. The epoch ends in the cycle in
which the counter reaches the length, the excess is dropped, and the next epoch starts in the
following cycle. The code is sampled from ``lv_ctl_epoch_len`` (0 to 4, larger values count as 4)
in the last cycle of an epoch and in every cycle in which the instruction counter is still zero,
and is held from the first counted micro-op to the end of the epoch. A write after reset, before
anything retires, therefore sets the first epoch too.

The cycle counter counts the cycles of the epoch, from its first cycle through the cycle in
which it ends, divided by 2 to the power of the code. A prescaler of the same width runs from
zero at the start of the epoch, and every cycle in which it wraps to zero adds one to the cycle
counter, which saturates at 262,143. An epoch of 4,096 x 2^code micro-ops therefore saturates
only below an IPC of 4096 / 262143 (about 1/64) at every length, which keeps slow code
measurable (the epoch-counter finding of the design review).

Pair update
===========

When an off epoch ends its cycle count is saved. When an on epoch ends (cycle *E*) its count is
saved too, and the two are compared in cycle *E* + 1 (``on`` for the on epoch, ``off`` for the
saved one, ``s`` the sampled ``lv_ctl_thr_shift``).

==================================================================  ====================
Condition                                                           Verdict
==================================================================  ====================
``on`` saturated and ``off`` not saturated                          Toward bad
Both saturated                                                      None
``on > off + (off >> s)``                                           Toward bad
``on < off - (off >> s)``                                           Toward good
Otherwise                                                           None
==================================================================  ====================

The rows are tried in order. The margin ``off >> s`` is registered every cycle, so the verdict
uses the shift read in cycle *E*. The period code is read in cycle *E* + 1. A shift or a period
code of 0 counts as 1. At the end of cycle *E* + 2 every entry whose involvement
counter is saturated (15) takes one step in the direction of the verdict, and every involvement
counter is cleared. ``lv_thr_moves`` gives the number of entries that the verdict moved, in cycle
*E* + 3, and is zero in every other cycle. It counts steps of a verdict only. A pair that resets
instead (section Periodic reset) gives zero, whatever the entries it returns to NEUTRAL, and an
entry that a new-entry write sets to NEUTRAL at the same clock edge is not counted.

The involvement counter of an entry counts the cycles in which ``lv_pred_inv_valid`` names it, at
the end of the cycle after the port, and saturates at 15. An increment in the cycle of the clear
counts for the new pair.

Periodic reset
==============

Completed pairs are counted. The pair that brings the count to 2 to the power of
``lv_ctl_thr_period`` (1 to 15) takes no verdict. Instead every state returns to NEUTRAL, every
involvement counter is cleared and the pair count restarts at zero. The period code is read at
each pair end.

New entries
===========

``lv_pred_new_valid`` sets the named entry to NEUTRAL and clears its involvement counter at the end
of the cycle after the port. This takes precedence over a pair update, a reset or an increment of
the same entry in that cycle.

Protection
==========

The throttle cannot see an on epoch that is slower than its off epoch by less than
``off >> s``, a fraction of 2^-s. Entries that stay NEUTRAL or LBAD predicate in on epochs only,
which are half of the retired micro-ops, so such a hidden loss costs at most 2^-(s+1) of the run.
The reset value of the shift is 5, which gives 3.125% / 2 = 1.56%. The cycle counter resolves
one count in at least 4096 / 6 = 683 at full width, adding 0.15%. After each periodic reset a
harmful entry needs two pairs to reach BAD and predicates in their two on epochs. With the reset
period of 256 pairs that is 2 of 512 epochs, 0.4% of the run at an on-epoch loss of 100%. The
sum, 2.1%, stays below the 3% protection target. A shift of 4 would hide 3.1% by itself.

Observation points
==================

A bound checker or transaction-level model can follow every state change through the signals
below, all in ``lv_fe_top.u_thr``.

=========================  ======  ==========================================================
Signal                     Width   Content
=========================  ======  ==========================================================
lv_thr_state_q             32x3    State of entry *i* in bits 3i+2 to 3i
lv_thr_inv_q               32x4    Involvement counters
lv_thr_phase_q             1       0 off epoch, 1 on epoch
lv_thr_code_q              3       Length code of the current epoch
lv_thr_inst_q              17      Retired true-path micro-ops in the epoch
lv_thr_pre_q               4       Prescaler
lv_thr_ret_q               3       Registered true-path retirements of the port
lv_thr_end                 1       The epoch ends in this cycle
lv_thr_cyc_q               18      Cycle counter of the epoch
lv_thr_off_q               18      Saved off-epoch count
lv_thr_margin_q            18      Saved count shifted right by the threshold shift
lv_thr_on_q                18      Saved on-epoch count
lv_thr_go_q                1       An on epoch ended in the previous cycle (*E* + 1)
lv_thr_pairs_q             15      Completed pairs since the last reset
lv_thr_cmp_q               1       Update applied at the end of this cycle (*E* + 2)
lv_thr_bad_q               1       Verdict toward bad
lv_thr_good_q              1       Verdict toward good
lv_thr_reset_q             1       This pair resets instead
=========================  ======  ==========================================================
