=======================================
Livingston-FE Transaction-Level Model
=======================================

.. sectnum::

Design
======

The transaction-level model is a C++ reference of the direction predictor, the critical-branch
table, the convergence learner, the predication table, the throttle and the control fields,
written from their chapters. It runs inside the top-level testbench, takes the port streams of
the block in every cycle and compares its own state with the state of the design at the
observation points that the unit chapters name. The first difference fails the test with the
cycle, the entry, the field, the expected value and the seen value.

The model is built into the harness library (``dv/tlm``). Bound SystemVerilog modules sample the
ports and the observation points at every rising edge and pass them over DPI-C, and the model
steps once per cycle at the following falling edge, after every module has sampled. The harness
fails the run at its next cycle when a mismatch was found, prints the model's summary at the end
of the run, and fails a run in which the model was never attached.

The files are listed below.

=========================  ===================================================================
File                       Content
=========================  ===================================================================
``lv_tlm_mon.sv``          Port streams and the ports of ``lv_bpd``, bound into ``lv_fe_top``
``lv_tlm_bind_bim.sv``     Binding for the bimodal-only predictor, observation inputs tied off
``lv_tlm_bind_obs.sv``     Binding with the observation point and repair inputs of ``lv_bpd``
``lv_tlm_crit.sv``         Observation module of ``lv_crit``
``lv_tlm_conv.sv``         Observation module of ``lv_conv``
``lv_tlm_pred.sv``         Observation module of the predication table in ``lv_pred``
``lv_tlm_thr.sv``          Observation module of ``lv_thr``
``tlm_dpi.cpp``            DPI entry points, cycle step and the summary
``tlm_bpd.*``              Direction predictor
``tlm_crit.*``             Critical-branch table and the checkpoint table of the dispatch port
``tlm_conv.*``             Convergence learner
``tlm_pred.*``             Predication table
``tlm_thr.*``              Throttle
``tlm_ctl.*``              Control fields from the control-register port
``tlm_selftest.cpp``       Directed streams through every model
=========================  ===================================================================

Streams
=======

Every cycle the model receives the dispatch port, the region-status port, both resolution slots,
the six retirement slots, the back-end redirect and the control-register requests, as the block
sees them at the rising edge. A dispatch transfer is taken as the port rule defines it (valid and
ready, no back-end redirect and no flushing resolution in the same cycle). The model keeps its own
table of the 16 checkpoints from the dispatch transfers, holding the PC, whether the micro-op is a
conditional branch and whether it is a guard, and reads it for each resolution.

The control fields are computed from the control-register port. A write accepted in cycle *a* is
clamped to the legal range of the register map and is seen by the units from cycle *a* + 2. The
fields are compared with the ``lv_ctl_*`` inputs of each unit that is observed.

Direction predictor
===================

State
-----

The model holds the bimodal table (4,096 sets), the tagged components (1,024 sets of two entries
and the useful bits, for each component), the 32 loop entries with their allocation parities
(gen) but without their speculative counts and sequence numbers, the use-alternate counter, the
LFSR, the update counter and the useful sweep, and one write queue for each table. RAM contents
are not reset, so a set or entry is unknown until the model has written it. The first read of an unknown bimodal set or useful word takes the value that the
design read, and an unknown tagged entry leaves the hit of its slot unchecked.

Retirement stream
-----------------

For every training-queue entry the model collects, from the retirement port, the slots that
retired as true-path conditional branches with a branch slot, their directions and the PC of the
first micro-op. The block is complete at the micro-op with ``lv_ret_blk_end``, and a complete
block without such a slot expects no update. Each accepted update (``lv_bpd_upd_valid`` and
``lv_bpd_upd_ready``) must match the oldest complete block in its conditional slots, their
directions and its start PC, which is the first micro-op's PC or two bytes below it.

A block may be skipped only when a full flush came in the 66 cycles from its first dispatch, or
when a back-end redirect came after its retirement. A back-end redirect drops at once every
waiting block that retired less than three cycles before it, because such a block cannot have
reached the output register. Of the other waiting blocks only the one in the output register can
still train, so they are dropped after the first update that follows the redirect, or at the
first cycle without a hold in which the update port is idle. When a later block could equally
be in the output register, the model reports a mismatch instead of choosing. A full flush releases the entries whose copy
is still pending, and a copy pushed in r2 lands within 66 cycles because the copy queue holds 64
pairs and pops one a cycle. Skipped blocks are counted in the summary. Any other block that is
still untrained 4,096 cycles after its retirement is reported as a mismatch.

Lost branches
-------------

The model predicts ``lv_bpd_upd_lost`` of each accepted update from the same stream, by the rules
of the lv_ftq Fetch Target Queue Datasheet (section 10.4). A pending flag is set by every back-end redirect and by every true-path
conditional branch with a slot that retires with ``lv_ret_tq_valid`` low. The next block with a
conditional slot records the flag at the retirement of its ``lv_ret_blk_end`` micro-op and clears
it. A block with an entry but no conditional slot leaves the flag pending, which gives the same
result as the FTQ's recording and carrying past an entry that sends no direction update.

A block that the model skips under the full-flush rule must have lost its copy, and because it
holds a conditional slot it sets the flag of the update that skips it. Such a block released at
the end of its 4,096-cycle wait sets the flag of the next update in the same way. A block that a
back-end redirect dropped adds nothing, because the redirect already set the flag.

An update that matches the oldest waiting block can also belong to a later equal block when every
block before that one may have lost its copy. The two readings can give different flags, so the
model accepts the flag of either of them, takes the reading that the seen flag selects and drops
the blocks before it. A flag that no reading gives is reported. The loop entries are then trained
with the flag, as the lv_bpd Direction Predictor Datasheet gives it (section 6.4), and with bits 17
and 18 of each slot's meta-data, so a used loop direction that proved wrong invalidates its entry
whatever its sync.

Loop repairs
------------

With the observation point the model also takes the repair and restore inputs of ``lv_bpd``
(``lv_hist_fix_valid``, the loop field of ``lv_hist_fix_state``, ``lv_hist_fix_shift``,
``lv_hist_fix_bits`` and ``lv_hist_cmt_restore``) in every cycle. A repair that is not cancelled
by a committed restore in the same cycle clears conf of the tracked entry by the rule of the
lv_bpd Direction Predictor Datasheet (section 6.3). The check reads gen, trip, ``dir`` and conf
of the entry as the model held them at the start of the cycle, and the clear is applied after
the training update of that cycle. The model inverts gen at every allocation and at every pair of
exits in a row, so that it knows whether the checkpoint's bit 10 still names the entry. The other
effects of a repair change only the speculative counts and are not modelled.

Checks
------

The checks below are made in every cycle with ``rst_n`` high.

====================================  ===============================================================
Check                                 Rule
====================================  ===============================================================
Queue state                           ``lv_bpd_upd_ready`` is high exactly when no write queue holds
                                      four entries, and ``lv_bpd_steal_p0`` is high when one does or
                                      while the sweep that follows reset runs
p1 direction                          Upper bits of the bimodal counters read in p0
p2 meta-data                          Bimodal set from the block PC, counters as held by the model,
                                      tagged indices and tags from the PC and ``lv_bpd_hist_p2`` of
                                      the p0 cycle, useful bits where known, the provider and its
                                      counter when every entry from the highest component down to it
                                      is known, the alternate and the tagged direction when the
                                      entries down to the alternate are known as well, a used loop
                                      direction only where the model's entry has conf 3, zero
                                      fields
p2 direction                          Loop direction when the meta-data says confident, the tagged
                                      direction otherwise (bimodal direction without tagged
                                      components)
Update                                Matches the retirement stream, carries meta-data that p2 gave
                                      for the same PC, and a bimodal set index of its PC
Lost flag                             With the observation point, ``lv_bpd_upd_lost`` of every
                                      accepted update as predicted from the retirement stream
Table writes                          With the observation point, the head of each queue in every
                                      cycle without ``lv_bp_valid_p0``, with its set and words, and
                                      the sweep when every queue is empty
Flops                                 With the observation point, the use-alternate counter, the
                                      LFSR and every field of every valid loop entry, sync and gen
                                      included, except its speculative count and its sequence
                                      number
====================================  ===============================================================

The model computes each update's writes from the meta-data and the outcomes by the training
rules of the chapter and applies them to its own tables in the cycle in which the specification
writes them. Without the observation point a write is therefore checked when the set is next read
in p0, so a wrong counter, a lost write or a write in the wrong cycle shows as a wrong p2
meta-data.

Critical-branch table
=====================

The model holds every entry, the hold register, the counted slot of the table stage, the
registered true-path retirement count and the window counter. A resolution slot counts from the
resolution port and the model's checkpoint table, so the PC, the branch kind and the guard flag
come from the dispatch port, not from ``lv_ftq``. Every cycle the model compares the valid bit of
each entry, the tag and both counters of each valid entry, the counted slots with their PCs, the hold register, the window counter, ``lv_crit_clear``, the
offer (``lv_crit_cand_valid`` and ``lv_crit_cand_pc``) and the window code. The learner's
handshake and results are taken from the ports of ``lv_crit``.

Convergence learner
===================

The model runs the stages of the learner on the decoded groups at the ports of ``lv_conv``
(``lv_de_*``), with the flush, the window code and the offer from ``lv_crit``. It compares the
stage and the watch flag in every cycle, and the position, the candidate, the target, the
reconvergence PC, the body part, the window and the lifetime count while they hold a value.
``lv_conv_cand_ready`` is compared against the idle stage. The stage returns to IDLE at the end of
the cycle that processes the deciding group, and the done and write pulses are compared with every
field in the next cycle, which already reads IDLE. INIT sends a candidate to NT1 when the
immediate of its instance is positive and to BK otherwise.

Predication table
=================

The model holds the 32 entries, the LFSR and the replacement pointer. A training block
(``lv_pred_trn_*``) and a learner write (``lv_conv_wr_*``) are applied in the cycle after they
arrive, the training events first, by the rules of the predication chapter. The model compares
every field of every entry, the written mask (``lv_obs_mask_q``), the learner-write mask, the LFSR
and the pointer in the cycle after they are applied, except that a trained confidence is
compared a cycle later, when its counter is written. Order 3 of a learner write compares the
counters as their flops hold them at the start of the write's cycle. A resolution with
``lv_res_diverged`` that takes effect is registered with its guard's PC from the model's
checkpoint table and clears the counter of the entry that holds the PC in the next cycle, after
that cycle's training events and before its learner write. ``lv_pred_new_valid`` and
its entry are checked in the cycle after an allocation, and ``lv_pred_inv_valid`` with its entry
and ``lv_pred_flush_avoid`` in the cycle in which the block is applied. The model raises the
flush-avoided pulse for the slot with the guard flag when it retired as a true-path conditional
branch against the direction recorded in its match and the block is not marked diverged. The
marks follow the ports of ``lv_pred`` as the predication chapter gives them (section Confidence
training). Each ``lv_r2_tq_new`` clears its entry, a divergence that takes effect marks the
``lv_res_tq_idx`` of its slot when its checkpoint was dispatched with ``lv_dis_tq_valid``, and the
arriving block reads the entry below ``lv_tq_head``. The harness counts the pulses for the exact
check of CNT_FLUSH_AVOID.

Throttle
========

The model holds the state and involvement counter of each entry and every epoch register of the
observation point (phase, code, instruction count, prescaler, registered retirements, cycle
count, saved counts, margin, pair pipeline and pair count). It counts true-path retirements from the
retirement port and takes the allocation and involvement pulses from the ports of ``lv_thr``.
Every cycle it compares all of these, ``lv_thr_end`` and ``lv_thr_allow``, and
``lv_thr_moves`` three cycles after each epoch pair ends. The move count leaves out an entry that
a new-entry write sets to NEUTRAL at the edge of the pair update.

Report
======

A mismatch prints a line of the form below and fails the run with the first one.

::

   TLM MISMATCH <unit> cycle <n>: <entry> field <field> expected <value> seen <value> (<context>)

At the end of a run the harness prints one ``TLM`` line for each unit, with its counts or the
reason it is disabled, and one ``METRIC tlm_updates_checked`` line with the updates checked for
each unit. An update is an accepted training update for ``lv_bpd``, a counted slot applied by the
table stage for ``lv_crit``, a confirmed or rejected candidate for ``lv_conv``, a training event
for ``lv_pred`` and a pair update for ``lv_thr``. A disabled unit is printed as ``disabled`` and
never as a count.

Builds and runs
===============

Every top-level test runs the model. The make variables below select the bound modules, because
a hierarchical name of a unit that is not in the build stops elaboration. By default they follow
the RTL that is present.

=============  ==================================  ==============================================
Variable       Default                             Meaning
=============  ==================================  ==============================================
TLM_BIND       ``obs`` when ``lv_bpd_loop.v``      ``bim`` checks ``lv_bpd`` at its ports only,
               exists, ``bim`` otherwise           ``obs`` also through its observation point
TLM_UNITS      Each of ``thr``, ``conv`` and       Observation modules bound in addition
               ``pred`` whose unit exists, and
               ``crit`` once ``lv_pred`` exists
=============  ==================================  ==============================================

``lv_crit`` waits for ``lv_pred`` because ``lv_pred`` drives the resolution PC, branch kind and
guard flag of the critical table, which are tied to zero before. The model takes them from the
dispatch port, so it would count a misprediction that the table cannot see. The bound modules of
``lv_bpd`` and ``lv_crit`` assume the shipped ``TAGE_NUM`` (8) and ``CRIT_N`` (128).

The ``bim`` binding ties ``lv_bpd_upd_lost`` to zero and does not compare it. The unit testbench
of ``lv_bpd`` drives the flag from its own record of dropped retirements and passes it to the
model with each update. Neither passes the repair inputs, so there the model clears no conf at a
repair.

``make tlm-selftest`` builds the models without the simulator and runs directed streams through
each of them, including streams in which the observed state differs from the model's and a
mismatch must be reported. It is part of ``make test``.

In the shipped build every unit is attached. ``make sim TEST=branch_loops`` checks 2,788 predictor
updates, 9,590 p2 predictions, 251 counted slots of ``lv_crit``, 9 learner results and 1,257
training events of ``lv_pred``, and sees no epoch end of ``lv_thr`` because the program retires
fewer micro-ops than one epoch. Only the first update after the reset of that run carries
``lv_bpd_upd_lost``. Branches that find the training queue full are frequent in
``kern_redirect_full``, where 2,764 retire without an entry and 2,719 of the 27,252 updates carry
the flag.

Limits
======

The model cannot see the items below.

* Table contents before their first write. They are taken from the first read, so an error in a
  set that is read once and never written is not found. A tagged prediction is checked only when
  the entries above its provider have been written by training, which with eight components is
  rare in a short test, while every training write is checked.
* The speculative loop counts, which depend on the FTQ's speculative shifts and repairs. The
  loop direction is used only with conf 3 and a known count, and the model cannot tell whether
  the count that a lookup saw was known. A use (meta-data bit 17) is therefore refused only where
  the entry's conf is not 3, and an entry with conf 3 whose direction was not used is accepted.
  The loop direction in the meta-data is taken as given, and so is the count in the loop field
  of a repair's checkpoint. The sequence numbers serve only these counts and are not compared.
* The association of a training update with its prediction inside the FTQ. An update's
  meta-data is accepted when p2 gave exactly that meta-data for the same PC within the last
  100,000 cycles.
* The history that indexes the tagged components. It is taken from ``lv_bpd_hist_p2``, which the
  history checker covers.
* Training-queue entries that a flush releases untrained. The model does not follow the copy
  queue, so any block with a full flush in the 66 cycles from its first dispatch may be skipped.
  When such a block is followed by an equal one, the lost flag of the update is accepted for
  either of them.
* The learner's input stream. It is taken from the ports of ``lv_conv``, not derived from the
  dispatch port.

Specification gaps
==================

The rules below were not settled by the chapters when the model was written, or are not settled
now. The model follows the reading given, which for a settled rule is the rule of its chapter.

====  ==========  ===================================================================================
No.   Unit        Question and the reading of the model
====  ==========  ===================================================================================
1     lv_bpd      Whether a false-path conditional branch or a guard trains the direction
                  predictor. The model trains guards and not false-path branches
2     lv_bpd      Loop allocation names "the lower conditional slot that did not hit and whose tagged
                  direction differs". The model takes the lowest slot that meets all three conditions,
                  and chooses the victim after the update's own training
3     lv_ftq      How long a retired block may wait for its training update. The FTQ chapter now
                  bounds the offer at 256 counted cycles, which the training checker enforces. The
                  model bounds the acceptance at 4,096 cycles, because an offered update can wait
                  for ``lv_bpd_upd_ready``
4     lv_crit     Whether the window clear spares an entry held in the same cycle. The model spares
                  only the entry held at the start of the cycle
5     lv_thr      Whether ``lv_thr_moves`` counts the entries returned to NEUTRAL by a periodic reset,
                  or an entry that a new-entry write sets at the edge of the pair update. The model
                  counts neither
6     lv_pred     Whether a learner write of order 3 compares the confidences before or after the
                  training applied in the same cycle. The model uses them after it
7     lv_pred     Whether a training event that leaves a saturated counter unchanged sets
                  ``lv_obs_mask_q``. The model compares only ``lv_obs_learn_q``
8     lv_conv     The cycle in which the stage returns to IDLE. The model is IDLE from the cycle
                  after the deciding group is processed, which is the cycle of the done pulse
9     lv_conv     Whether a watch can start and finish in the same group. The model lets it
10    lv_pred     Which value an entry keeps when a learner write of orders 2 to 4 is applied in the
                  cycle in which a counter trained in the cycle before is written. The model keeps
                  the learner's zero
11    lv_crit     What an entry invalidated by a confirmed candidate keeps in its tag and counters.
                  The model compares them only while the entry is valid, because an allocation
                  rewrites every field
12    lv_crit     Whether a counted slot whose tag differs from its entry's can fill the hold
                  register when the entry is left with a miss count of 15 by another branch. The
                  model holds only a slot whose tag equals, so that the offered PC is the branch
                  that saturated the entry
13    lv_bpd      Whether loop training can invalidate a confident entry whose sync is clear. The
                  model invalidates such an entry only when the slot's meta-data says that the
                  loop direction was used (bit 17) and that direction (bit 18) differs from the
                  outcome. Otherwise it applies the out-of-sync rule, which keeps trip, conf and
                  ``dir``
14    lv_ftq      Whether an entry whose copy a full flush dropped passes on a lost flag recorded
                  at its retirement. The model passes it on, as for any entry that sends no
                  direction update
15    lv_bpd      Whether an entry that one update inverts at two exits in a row in one slot and
                  then allocates for the other slot has gen inverted once or twice. The model
                  inverted it twice, once by each rule
====  ==========  ===================================================================================

Each rule is settled in the section of its chapter listed below, or remains open where its
chapter has not yet been changed.

====  ========================================================================================
No.   Status
====  ========================================================================================
1     Settled in the lv_bpd Direction Predictor Datasheet, section 8.1
2     Settled in the lv_bpd Direction Predictor Datasheet, section 6.4
3     Open, for the lv_ftq Fetch Target Queue Datasheet (section Training)
4     Settled in the lv_crit Critical-Branch Table chapter, sections 5 and 6
5     Settled in the lv_thr Throttle chapter, section 5
6     Settled in the Livingston-FE Dynamic Predication chapter, section 3.6. Order 3 compares
      the counters held at the start of the write's cycle, so the model's reading differs
7     Settled in the Livingston-FE Dynamic Predication chapter, section 3.7. Every event sets
      the bit, whether or not the counter changed
8     Settled in the lv_conv Convergence Learner Datasheet, section 3.5
9     Settled in the lv_conv Convergence Learner Datasheet, section 3.1
10    Settled in the Livingston-FE Dynamic Predication chapter, section 3.6. The learner's zero
      is kept, as the model reads it
11    Settled in the lv_crit Critical-Branch Table chapter, section 4
12    Settled in the lv_crit Critical-Branch Table chapter, section 4
13    Settled in the lv_bpd Direction Predictor Datasheet, section 6.4
14    Settled in the lv_ftq Fetch Target Queue Datasheet, section 10.4, as the model reads it
15    Settled in the lv_bpd Direction Predictor Datasheet, section 6.4. An allocation inverts
      gen as it stood at the start of the cycle, so such an entry is inverted once, and the model
      now reads it so
====  ========================================================================================
