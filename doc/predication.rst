=================================
Livingston-FE Dynamic Predication
=================================

.. sectnum::

Design
======

A hard-to-predict conditional branch whose two paths meet again can be fetched down both paths
instead of being predicted. The branch becomes the guard of a predicated region, every micro-op
of both paths is dispatched, and the back end executes the micro-ops of the path that the guard
did not take as moves, so a misprediction of the guard costs no flush. ``lv_crit`` finds the
branches that mispredict near the ROB head, ``lv_conv`` learns where their paths meet, ``lv_pred``
holds the learned branches in a 32-entry predication table and steers fetch through both paths,
region marking in de labels every micro-op, and ``lv_thr`` withdraws entries that cost more than
they save. This chapter gives the rules of the fetch side exactly, and the rules of de and of the
back end as far as the fetch side depends on them. The lv_pred Predication Table Datasheet gives
the ports and the pipeline.

Normal operation
================

Convergence types
-----------------

A guard at PC *G* with taken target *T* has one of the convergence types below. *R* is the
reconvergence PC, *F* the fall-through of the guard (*G* plus its length), and a jumper is a
taken direct jump or conditional branch whose target is *R*.

==========  =========================================  ==========  ===========  ==============
Type        Shape                                      First path  Jumper       Other path
==========  =========================================  ==========  ===========  ==============
1           The not-taken path runs from *F* into      From *F*    None         Empty
            *T*, so *R* equals *T*
2           The not-taken path ends in a jumper past   From *F*    Target *R*,  From *T* to *R*
            *T*, so *R* lies above *T*                             becomes *T*
3           The taken path ends in a jumper back       From *T*    Target *R*,  From *F* to *R*
            below *T*                                              becomes *F*
Backward    *T* lies below *G*. The body is *T* up to  From *T*    None         Empty
            the next instance of the guard, which is
            fetched not-taken, and *R* equals *F*
==========  =========================================  ==========  ===========  ==============

Type 1
------

A block in p2 that holds a confident guard of type 1 opens a region. The guard's direction is
forced to not-taken, so the block continues past the guard and fetch follows the not-taken path.
The region closes on the fetch side in the first block, the guard's own block included, whose
fetched range contains *R*. Every block from the guard's block up to the closing block carries the
region's entry in its FTQ entry, and the aligner passes the entry, the guard flag and the jumper
flag with every instruction to de. Region marking finds the guard by its flag, marks every
instruction up to *R* as body, with path not-taken, and reports the region closed on the
region-status port once it has seen the micro-op at *R*. The guard is dispatched with a checkpoint
and waits in the back end for its status. When it resolves, the back end executes the body as
ordinary micro-ops if the guard was not taken, and as moves if it was taken. The guard resolves
without a misprediction either way.

Type 2
------

The guard is forced not-taken as for type 1. Fetch follows the not-taken path until a block in p2
ends in a predicted-taken direct jump or conditional branch whose predicted target is *R*. That
slot is the jumper. Its target is replaced by *T*, so the next block starts the other path, and
its FTQ entry records the jumper's offset. Predecode accepts the replaced target at the jumper's
offset. The region closes in the first block after the jumper's block whose range contains *R*.
Region marking gives the not-taken path and the jumper the path not-taken, and the other path
the path taken. The back end takes the jumper's encoded target as its architectural successor and
never reports the replaced target as a misprediction.

Type 3
------

The guard is forced taken with the entry's target *T*, so its block ends at the guard and the
next block starts at *T*. The jumper is found as for type 2, and its target is replaced by *F*.
The region closes in the first block after the jumper's block whose range contains *R*.

Backward guard
--------------

The guard is forced taken with target *T*. While the region is open, a block that holds the same
guard again is given the not-taken direction for it and opens no region. Because *R* is the
guard's fall-through, the block that holds the second instance normally contains *R* and closes
the region. There is no jumper.

Predication table
=================

Entry fields
------------

The table has 32 entries held in flops. Each entry holds the fields below.

===============  ====  ==================================================================
Field            Bits  Content
===============  ====  ==================================================================
Valid            1     The entry holds a learned guard
Guard PC         63    Bits 63 to 1 of the guard's PC
Target           63    Bits 63 to 1 of the guard's taken target *T*
Reconvergence    63    Bits 63 to 1 of *R*
Type             2     ``LV_CONV_TYPE1``, ``LV_CONV_TYPE2`` or ``LV_CONV_TYPE3``
Backward         1     Backward guard, learned in the transformed view
Size code        2     Body-size code (section 3.4)
Confidence       6     Saturating counter, 0 to 63
===============  ====  ==================================================================

No two valid entries hold the same guard PC. Every field is reset to zero by ``rst_n``.

Writes from the learner
-----------------------

A learner write (``lv_conv_wr_valid``) picks its entry in the order below. The replacement
pointer is a five-bit register, reset to 0.

=====  =======================================  ============================================
Order  Condition                                Entry and effect
=====  =======================================  ============================================
1      A valid entry holds ``lv_conv_wr_pc``    That entry. Target, reconvergence, type,
                                                backward flag and size code are written. The
                                                confidence is kept
2      Some entry is invalid                    The invalid entry with the lowest index
3      Some entry has a confidence below 32     The first such entry at or after the
                                                replacement pointer, counting upwards modulo
                                                32
4      Otherwise                                The entry at the replacement pointer
=====  =======================================  ============================================

In orders 2 to 4 every field is written, the valid bit is set and the confidence becomes 0. In
orders 3 and 4 the replacement pointer becomes the chosen index plus one, modulo 32. In orders 2
to 4 ``lv_pred_new_valid`` is raised for one cycle with the index in ``lv_pred_new_entry``, in the
cycle after the write, so that ``lv_thr`` returns that entry to neutral. An in-place write (order
1) raises nothing and keeps the throttle state. The learner writes at most one entry a cycle and
the write has no ready. The write is registered when it arrives and applied in the next cycle,
and every rule of this chapter refers to the cycle in which it is applied.

Confidence training
-------------------

The counter is trained from the training queue in retirement order, one block a cycle. A block is
registered when it arrives on ``lv_pred_trn_valid``. Its events are found and drawn in the next
cycle (the training cycle), and the counters are written at the end of the cycle after that. Each
block carries, for each of its two slots, the match stored in p2: the hit flag and entry index, the
direction that the direction predictor gave the slot (``lv_bpd_taken_p2``) and the guard flag. For
a guard whose direction was forced, the direction is the one the predictor would have used. The
guard flag is set only for the slot that opened a region, which needs a block whose p2 update is
not cancelled (section 4.2). A block whose p2 cycle is taken by a predecode redirect, a flushing
resolution or a back-end redirect therefore records no guard. A slot of the trained block is a
training event when all of the following hold.

* The slot retired as a conditional branch that was not on a false path.
* The slot's p2 hit flag is set.
* The entry named by the slot is valid and holds the slot's PC (the block's start PC plus twice the
  slot offset) in the cycle of the training.

An event with a predicted direction different from the retired direction is a misprediction and
increments the counter, saturating at 63. An event with the same direction is a correct
prediction. It decrements the counter, saturating at 0, when the draw below succeeds. The rule is
the same for predicated and non-predicated instances.

Every event makes one draw from a 16-bit Fibonacci LFSR, mispredictions included. The LFSR is
``x^16 + x^14 + x^13 + x^11 + 1``. The next state is ``{s[14:0], s[15] ^ s[13] ^ s[12] ^ s[10]}``,
and the reset state is ``16'hACE1``. A draw succeeds when ``s[7:0]`` is below the threshold *K*
of the entry's size code (section 3.4), read before the draw. The state advances once after each
draw. When both slots of a block are events, slot 0 draws first with the current state and slot 1
draws with the next one, and the LFSR ends two steps further. The LFSR does not advance in a cycle
without an event.

A block whose training-queue entry was dropped because the queue was full trains nothing. A block
holds at most one guard. When the slot with the guard flag retired as a true-path conditional
branch, the pulses below are raised in the training cycle. Neither needs a training event, so they
do not depend on the entry still holding the guard.

* ``lv_pred_inv_valid``, with the guard's entry in ``lv_pred_inv_entry``, so that ``lv_thr``
  counts the involvement of that entry.
* ``lv_pred_flush_avoid``, when the slot's retired direction also differs from its recorded
  direction and the block is not marked diverged (below). The predictor would have mispredicted
  the guard, so predication avoided a flush. CNT_FLUSH_AVOID counts these pulses.

A diverged instance still raises ``lv_pred_inv_valid``. It was predicated and cost the allocation
of both paths, and the throttle weighs that cost against the cycles of its epochs. It raises no
``lv_pred_flush_avoid``, because its guard flushed.

``lv_pred`` marks diverged blocks with one bit for each of the 64 training-queue entries. The
bits are reset to 0 by ``rst_n`` and written at the end of each cycle by the rules below.

* Every ``lv_r2_tq_new`` clears the bit of its ``lv_r2_tq_idx``.
* A divergence that takes effect (section 3.5) sets the bit of the ``lv_res_tq_idx`` of its
  resolution slot, in the cycle of the resolution. It sets nothing when the guard's block has no
  training-queue entry, that is when ``lv_dis_tq_valid`` was clear on the dispatch transfer that
  wrote the resolved checkpoint.

A set never meets a clear of the same entry, because rename allocates only free entries and a
guard resolves after its block was allocated. The trained block's entry is the one below the
training-queue head (``lv_tq_head`` minus 1, modulo 64) in the cycle of ``lv_pred_trn_valid``,
because the head advances when the block is sent. Its bit is read in that cycle and registered
with the block, so the training cycle sees it. A block is marked diverged when that bit is set.

Decrement probability
---------------------

Predicating an instance costs the allocation of the path that would not have been fetched, and
saves the redirect penalty when the guard would have mispredicted. With a six-wide allocation, a
body of *S* instructions on both paths and taken and not-taken equally likely, predication pays
when the misprediction rate *m* is at least *S* / (2 x 6 x *P*), where *P* is the misprediction
penalty in cycles. *P* is taken as 12.6 cycles, the mean penalty per flush of ``kern_hammock``
with predication disabled. It is counted from the dispatch of the mispredicted branch to the
first group of its correct path on dispatch. The ``flush_penalty`` line of
``kern_hammock_pred_off`` in ``make measure-pred`` gives it, and on the current RTL it reads 12.8
cycles, 4.8 from dispatch to resolution in the back-end model and 8.0 of redirect latency, within
2% of the figure that the thresholds use. Its ``branch_resolution`` line gives the distribution
of the back-end part. A back end that resolves
branches later raises *P*, and the thresholds must then be derived again from its figure.

The counter drifts upwards when mispredictions outnumber the successful draws, that is when *m*
exceeds (1 - *m*) x *K* / 256. Each size code sets *K* so that the break-even rate equals the
required rate of the code's largest body, rounded to the nearest integer. The learner encodes the
body size *S* (instructions of both paths, jumper included, guard excluded) as (*S* - 1) / 8,
saturated at 3.

The table below gives the thresholds for each size code.

=========  ===========  ===============  =====  ==============
Size code  Body *S*     Required *m*     *K*    *M* = 256 / *K*
=========  ===========  ===============  =====  ==============
0          1 to 8       5.3 %            14     18.3
1          9 to 16      10.6 %           30     8.5
2          17 to 24     15.9 %           48     5.3
3          25 to 32     21.2 %           69     3.7
=========  ===========  ===============  =====  ==============

The thresholds are ``LV_PRED_DRAW_K0`` to ``LV_PRED_DRAW_K3`` in ``lv_pred.vh``.

Divergence
----------

A region that ends diverged has cost the allocation of both paths and still ends in the flush
that predication was meant to avoid. The entry's confidence is therefore cleared to 0 when the
guard of a diverged instance resolves, so the guard is predicated again only after its counter
has climbed back to 32.

The event is a resolution with ``lv_res_diverged`` that takes effect. ``lv_res_valid`` must be
set, no back-end redirect (``lv_bred_valid``) may be in the same cycle, and for slot 1, slot 0
must not hold a resolution with ``lv_res_mispredict`` or ``lv_res_diverged``. At most one
divergence takes effect in a cycle. The guard's PC is the PC that the resolved checkpoint
received on its dispatch transfer. A guard that a later flush removes still counts once its
resolution has taken effect.

The resolution is registered in the cycle in which it arrives. In the next cycle (the divergence
cycle) the valid entry whose guard PC equals bits 63 to 1 of the guard's PC is found, and its
counter is written to 0 at the end of the cycle after that, at the same edge as the counters of a
training cycle that coincides with the divergence cycle. When no valid entry holds the PC, nothing
changes. A divergence makes no draw and leaves the LFSR alone. The guard's own block retires later and is
trained by section 3.3 like any other, except that its mark suppresses ``lv_pred_flush_avoid``.

Order within a cycle
--------------------

The table takes the training events of one block, one divergence and one learner write in a
cycle. They are applied in that order: slot 0, slot 1, the divergence, then the learner write.
Because a counter is written a cycle after its training or divergence cycle, the order gives the
rules below, where the write is applied in cycle *W*.

* A training event and a divergence check the entry's valid bit, guard PC and size code as they
  stand at the start of their cycle, before that cycle's learner write.
* A divergence leaves the counter at 0 even when a training event of the same cycle named the
  entry.
* An in-place write (order 1) keeps the counter. The updates of cycles *W* - 1 and *W* still
  reach it, at the ends of *W* and *W* + 1.
* A write of orders 2 to 4 leaves the counter at 0. The updates of cycle *W* - 1, which would be
  written at the end of *W*, and of cycle *W*, which would be written at the end of *W* + 1, are
  discarded for that entry. Their draws still advance the LFSR.
* Order 3 compares the counters held at the start of *W*. These include every update of the
  training and divergence cycles up to *W* - 2 and none of *W* - 1 or *W*.

Observation point
-----------------

A checker bound into ``lv_pred`` sees every table write through the signals below. In the cycle
after a write, ``u_table.lv_obs_mask_q`` has a bit set for every entry written in the previous
cycle, and the entry flops hold the fields after the write. A counter update is seen there two
cycles after its training or divergence cycle, and a learner write in the cycle after it is
applied. Every training event and every divergence that finds its entry sets the entry's bit,
whether or not the counter changed (a failed draw, a saturated counter or a cleared counter
already at 0). An update of cycle *W* that an allocation applied in *W* discards (section 3.6)
sets no bit.

=================================  ======  ===================================================
Signal                             Width   Content
=================================  ======  ===================================================
u_table.lv_obs_mask_q              32      Entries written in the previous cycle
u_table.lv_obs_learn_q             32      Of those, entries written by the learner
u_table.lv_tab_valid_q             32      Valid bits
u_table.lv_tab_pc_q[e]             63      Guard PC of entry e
u_table.lv_tab_target_q[e]         63      Target of entry e
u_table.lv_tab_reconv_q[e]         63      Reconvergence PC of entry e
u_table.lv_tab_type_q[e]           2       Type of entry e
u_table.lv_tab_back_q[e]           1       Backward flag of entry e
u_table.lv_tab_size_q[e]           2       Size code of entry e
u_table.lv_tab_conf_q[e]           6       Confidence of entry e
u_table.lv_lfsr_q                  16      LFSR state after the cycle's draws
u_table.lv_repl_q                  5       Replacement pointer
=================================  ======  ===================================================

The names are relative to the ``lv_pred`` instance (``u_pred`` in ``lv_fe_top``).

Application in p2
=================

Match
-----

The match is pipelined over p0 to p2 so that p2 compares only short offsets. In p0 every entry
compares its guard PC with the block's start PC (``lv_bp_pc_p0``). An entry is in the block when
its PC lies from the start PC up to 15 halfwords above it, and the difference in halfwords is its
offset. In p1 the entries in the block are registered with their offsets. In p2 an entry matches
a slot when it is in the block, its offset equals the slot's offset and the slot is a valid
conditional branch. A block never matches an entry that a learner write changed while the block
was in p0 or p1, so the descriptor read in p2 always belongs to the PC that was matched.

Apply condition
---------------

A slot that matches entry *e* is a guard when all of the following hold. The confidence, the
allow bit and the enable are sampled in the block's p1 cycle, the rest in its p2 cycle.

* The block is live, its p2 update is not cancelled by a higher redirect, and its information has
  not yet gone to the aligner (the condition under which p2 may override).
* The confidence of *e* is 32 or more.
* ``lv_thr_allow[e]`` and ``lv_ctl_pred_en`` are high.
* No region is open before the slot, counting a region opened by slot 0 of the same block.
* The slot is reached. Slot 0 always is, and slot 1 when slot 0 does not end the block.
* The slot does not straddle the end of a block that the page cuts short. A 32-bit slot on the
  last halfword of a block of 16 halfwords may be the guard (section Straddling guards), but one
  before the end of a shorter block continues on the next page and is never flagged.

Slot 0 is considered first. A block holds at most one guard.

Override
--------

The guard's direction is forced to not-taken for types 1 and 2, and to taken for type 3 and
backward guards. A forced taken guard ends the block with the entry's target *T*. The guard's slot
sets ``lv_pred_noshift_p2``, so it shifts no global history bit and the entry's shifted flag for
the slot stays clear. When the forced prediction differs from the p1 prediction, p2 overrides as
for any other change.

Inside an open backward region, a slot of a live block that matches the region's own entry is
forced not-taken and shifts history as an ordinary conditional branch.

Jumper selection
----------------

While a type 2 or 3 region is open and has no jumper, the ending slot of a live p2 block that can
still override is the jumper when it is a direct jump (``LV_CFI_JAL``) or a conditional branch,
it is predicted taken, its predicted target equals *R*, it does not straddle, and, in the guard's
own block, it lies after the guard. Its target is replaced by the start of the other path (*T*
for type 2, *F* for type 3), the region enters its other path, and the FTQ entry records the
jumper and its offset. Calls, returns and JALR forms are never jumpers.

The choice does not depend on where *R* lies in the block or on the region's count. A jumper is
therefore also chosen in a block whose fetched range contains *R*, and in a block in which the
count passes its limit. Section 5.2 gives the close in both cases.

Predecode checks a flagged jumper like any taken slot, except that it does not compare the
predicted target with the encoded one. Region marking in de checks that the jumper is a direct
jump or conditional branch whose encoded target is *R*.

Adoption in f2
--------------

A direct jump that the BTB missed is found by predecode, which normally redirects to its encoded
target. When the block was fetched in the first path of an open type 2 or 3 region without a
jumper, the jump lies after the guard (in the guard's own block) and before any point where the
region closed, and its encoded target equals *R*, predecode adopts it as the jumper. The redirect
then carries the other path's start as its target, the instruction is written with
``lv_ib_pred_target`` equal to that start and with the jumper flag, and the FTQ entry records the
jumper. The region state is restored for the redirect (section 6) with the jumper taken.

Region state
============

Region register
---------------

The region state used in p2 is one set of registers, updated by every live p2 block whose update
is not cancelled. It holds the fields below.

================  ====  =============================================================
Field             Bits  Content
================  ====  =============================================================
Open              1     A region is open
Entry             5     Its predication-table entry
Other             1     The jumper has been found and fetch is in the other path
Guard length      1     The guard is 16 bits long
Count             7     Halfwords fetched in the region, saturating at 127
Type              3     Type 2 or 3, type 3, backward flag of the entry
Guard PC          63    *G*, from the block start and the guard's slot offset
Target            63    *T* of the entry
Reconvergence     63    *R* of the entry
Other start       63    *T* for type 2, *F* for type 3
================  ====  =============================================================

The descriptor fields (type to other start) are copied when the region opens.

A block's halfwords are counted from its start, or from the halfword after the guard in the
guard's own block, up to its predicted end.

Close
-----

A block's fetched range runs from its start PC (or its guard's fall-through in the guard's own
block) up to its predicted end, after every override, and stops at the block's fall-through end
(16 halfwords, or the end of the page). The region closes in p2 at the end of the first block
whose fetched range contains *R*, whatever the type and whether or not a jumper has been found.
For type 2 and 3 the usual cases are listed below.

* The jumper was found in an older block (a normal close).
* No jumper has been found (early reconvergence).
* *R* lies in the fetched range of the jumper's own block, which ends with the jumper. The jumper
  is still flagged and its target replaced. Region marking reaches *R* first and ends the region
  as diverged, so the guard flushes the jumper and the other path when it resolves.

A reconvergence PC in the second half of a straddling taken slot lies past the fall-through end,
so it does not close the region in that block. The halfword is still counted.

Straddling guards
-----------------

A guard on the last halfword of a block of 16 halfwords ends in the next 32 bytes. The region
opens in the guard's block as for any other guard, with the guard offset 15 in the block's FTQ
entry, and the body starts in the block that follows. The guard's block holds no body halfword.
A guard forced not-taken (types 1 and 2) lets the block fall through, and the next block starts
with the guard's second half, which is counted as one halfword of the region. A guard forced
taken (type 3 and backward guards) ends its block at halfword 17, and the FTQ fetches the rest of
the block before the target. In both cases the aligner holds the guard's first half with its
flag and sets the flag on the joined instruction, unless predecode then finds the guard changed
(the aligner datasheet, section Straddling instructions). A predecode redirect that cuts the
guard at the straddle replays the block without the guard, so no region opens.

The region also closes at the end of a block after which the count exceeds twice the sum of
``lv_ctl_body_max`` and ``LV_BODY_SLACK``. A jumper chosen in that block is flagged and its target
replaced, but the blocks of the other path carry no region fields. Because no instruction is
longer than two halfwords, the jumper is then at least the (*L* + 1)-th instruction after the
guard, where *L* is the sum above. With ``lv_ctl_body_max`` from 8 to 32, *L* is also the body
limit of region marking, which has therefore ended the region as diverged before the jumper.

The fetch side does not report how a region ended. Region marking decides that from the exact
PCs. A block in which a region closes still carries the region's entry.

State in the FTQ entry
----------------------

Every FTQ entry holds the region state from before its block (open, entry, other, guard length,
count) and what its block did, in the fields below. They are written in the block's p2 cycle. A
block whose p2 update is cancelled records neither a guard nor a jumper, so a predecode replay of
that block does not open the region.

===============  ====  ============================================================
Field            Bits  Content
===============  ====  ============================================================
Region           1     The block was fetched in an open region or opened one
Guard            5     Valid bit and offset of the guard
Jumper           5     Valid bit and offset of the jumper
Close            5     Valid bit and halfword offset of *R* where the region closed
===============  ====  ============================================================

The aligner reads the region, entry, guard and jumper fields with the block information in f1
and writes ``lv_ib_rgn_valid``, ``lv_ib_rgn_entry``, ``lv_ib_rgn_guard`` and ``lv_ib_rgn_jumper``
for every instruction. The guard and jumper flags are set for the instruction at the recorded
offset.

The guard flag is set only when predecode finds a conditional branch at the guard's offset and
raises no predecode redirect there. A guard slot that fails either test (for example a stale BTB
slot on a branch that FENCE.I has rewritten into a jump) is written with its guard flag and
region valid bit clear. Predecode redirects at that offset in this case, and the replay opens no
region for a guard at the redirect offset (section 6), so the fetch side keeps no region that
de never sees.

Learner write
-------------

A learner write applied to entry *e* in cycle *W* acts on the region state at the end of cycle
*W* + 1. It meets the region register as it stands at the start of *W* + 1, or, when a predecode
redirect is replayed in *W* + 1, the state that the replay restores. When that state is an open
region of *e*, the following happens at the end of *W* + 1.

* The region register is closed.
* Every FTQ entry whose region fields name *e* loses its region, guard, jumper and close fields,
  unless it holds a guard flag. This includes the entry that the block in p2 writes at the same
  edge, and any entry written earlier that names *e* from an older region.

A guard's own block keeps its fields because p2 has already forced the guard and shifted no
history bit for it. Without its flag the guard would reach de as an ordinary branch that is
missing from the speculative history. Region marking checks the region against the new
descriptor as below.

A body block that holds a jumper loses its jumper flag with the rest, although p2 has replaced
the jumper's target. The block in p2 at the end of *W* + 1 is written this way too. Such a block
reaches predecode without the flag and without adoption, so predecode finds a taken slot whose
target differs from the encoded one and redirects to *R*. The replay restores the cleared state,
in which no region is open. The guard still opens its region in de. The first body micro-op
from a cleared block carries no region fields, so the fetch-region check (K6 in the region
marking datasheet) fails and the region ends diverged, unless region marking has already ended it
at the new reconvergence PC with every check passed. A diverged guard flushes every younger
micro-op when it resolves. A body without a jumper ends the same way.

When that state is not an open region of *e*, the write changes no region state. This is the case
for a region of *e* that closed in a block in p2 in cycle *W* or earlier. Its blocks keep their
fields and reach de with the new descriptor of *e*. Region marking checks every region against
the descriptor it reads (guard target, jumper target and the reconvergence PC), so such a region
ends diverged if the descriptor no longer fits it and is kept if it still does. Clearing the
fields would lose a region that still fits, and a forced guard or a substituted jumper without its
flag would then be corrected as an ordinary branch.

An f1 read in cycle *W* + 1 sees the fields before the clear. No region of *e* can open in *W* + 1,
because the blocks in p1 and p2 then do not match *e* (section 4.1).

Front-end redirects
===================

A predecode redirect of the FTQ entry at offset *o* is registered and replayed in the next cycle.
The replay restores the region register to the entry's state from before the block and then
replays the block's events that lie at or before *o*. A guard
before *o* opens the region. A guard at *o* does not, because the redirect replaces the prediction
of the instruction at *o*, which predecode found to differ from the guard the block was predicted
with. A jumper before *o*, or an adopted jumper at *o*, moves it to the other path. A close at a halfword offset not above *o* closes it. The count is advanced by the
halfwords up to the end of the instruction at *o*. The descriptor fields are reloaded from the
table in the replay cycle and the other-path start in the cycle after it, which is before the
first block after the redirect reaches p2 (three cycles after the redirect). The entry's own
fields are rewritten to the same replayed values.

A p1 or p2 override needs no restore, because the region register is updated only by blocks that
reach p2, and the overriding block's own update stands.

A back-end redirect or a flushing resolution closes the region and clears every FTQ entry's
region fields, because every entry is released. Fetch restarts unpredicated.

Special cases
=============

The cases below are handled as stated.

=============================================  ====================================================
Case                                           Handling
=============================================  ====================================================
Learner write to the entry of the open region  The region closes on the fetch side, and every
                                               FTQ entry that names the entry loses its region
                                               fields, except a guard's own block (section 5.4)
Learner write to the entry of a closed region  No region state changes (section 5.4). Region
                                               marking ends the region as diverged if the new
                                               descriptor no longer fits it
Learner write to an entry in the match         Blocks in p0 and p1 in the cycle the write is
pipeline                                       applied do not match the entry
Redirect in the cycle a region opens           A back-end redirect, flushing resolution or
                                               predecode redirect cancels the p2 update, so the
                                               region does not open. A p1 override does not
Guard found while a region is open             Predicted as an ordinary branch, except the
                                               backward case of section 4.3
Guard in a block already sent to the aligner   Predicted as an ordinary branch, no region opens
Back-end redirect                              Region closed, FTQ region fields cleared
Reset                                          Table, region register, FTQ region fields,
                                               replacement pointer and LFSR reset
``lv_ctl_pred_en`` cleared                     No region opens. An open region runs to its close
=============================================  ====================================================

Rules of de and the back end
============================

Guard target check
------------------

A predication-table entry is found by PC alone, so after a change of address space (a satp write)
or after code is rewritten (FENCE.I) it can match a different branch at the same address. In de
the guard's decoded taken target is therefore compared with the reconvergence PC of a type 1
entry, or with the start of the taken path for the other types and for backward candidates. A
mismatch ends the region as diverged, so the guard is resolved like an ordinary branch and the
region's micro-ops are flushed.

Guard tags
----------

Guard tags are a pool of 16 (``lv_dis_gtag``), separate from the checkpoint indices. A checkpoint
is released when its branch resolves, but body micro-ops of the region can still wait in the back
end and name the guard as a source. A tag is therefore freed only when the last micro-op of its
region has retired or has been flushed. The back end looks a guard up by tag, so a tag is never
shared by two live regions. A region that cannot get a tag is not opened.

Jumpers
-------

Only a direct jump (JAL, C.J) or a conditional branch can be a jumper, because decode can check
its target against the reconvergence point. The learner rejects a candidate whose jumper would be
an indirect jump, p2 never marks an indirect jump as a jumper, and de ends the region as diverged
when a micro-op marked as the jumper is not a direct jump or conditional branch.

Redirect budget
---------------

A redirect to a 32-bit instruction in the last two bytes of a page needs two fetch blocks, in
cycles 1 and 2 after the redirect. Neither a completed line fill nor a training write may take
the fetch or prediction slot in those cycles. The cache holds a completed line in its fill
buffer, and the predictor tables hold their training writes, during the two cycles after every
full flush.

Committed branch state
----------------------

Traps, interrupts and fences redirect from the back end without naming a checkpoint, and the
snapshots of younger branches may already be released. The front end therefore keeps committed
copies of the global history, the path history and the return stack, advanced from the
retirement port, and restores them on every back-end redirect.

Branch history in a region
--------------------------

The speculative global history, path history and loop state follow the blocks in fetch order,
and a repair restores them to the history of every older micro-op that stays in the machine. The
committed copies follow the retired true path. The table below gives the update made by each
kind of region instance.

=================================  ===========================================  ==========================
Instance                           Speculative copies                           Committed copies
=================================  ===========================================  ==========================
Guard, any type or direction       No bit, no path update, no loop update       None
Guard copy in its backward body    Shifts its predicted direction (not taken)   As a body branch
Body branch, either path           Shifts its predicted direction, and a taken  True path: retired
                                   branch updates the path with its target      outcome. False path: none
Jumper                             Shifts as a body branch, and updates the     True path: encoded
                                   path with the substituted target             target. False path: none
=================================  ===========================================  ==========================

A flushing resolution of a body branch or jumper restores the snapshot of its block, replays the
older slots that shifted and appends its resolved direction and target. A diverged guard restores
the same way and appends nothing, and the path history is left as it was before the guard. The
speculative copies keep false-path body branches and the substituted target of a jumper, which
the committed copies leave out. The two therefore differ after a region until the next back-end
redirect loads the committed copies. This costs prediction accuracy only.
