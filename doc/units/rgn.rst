=================================
Region Marking (lv_dec) Datasheet
=================================

.. sectnum::

Design
======

Region marking is the part of the de stage that turns a predicated fetch stream into labelled
micro-ops. The fetch side (``lv_pred``) overrides the guard's direction, substitutes the jumper's
target and flags every instruction it fetched under an open region. Decode trusts none of these
flags for correctness. It keeps its own region state, labels every micro-op with a role, a guard
tag and a path, ends the region at the reconvergence PC or at a fixed limit, and compares the
guard, the jumper and the reconvergence point against exact instruction PCs. The outcome of every
region is reported once on the region-status port.

The logic sits in two modules inside ``lv_dec``.

=============  ===========================================================================
Module         Contents
=============  ===========================================================================
lv_dec_rgn     Descriptor read, region state, marking of role, tag and path, region ends,
               checks, end events
lv_dec_tag     Guard-tag pool, region sizes, checkpoint records, status queue and the
               region-status port
=============  ===========================================================================

In normal operation the guard's predication-table entry (the descriptor) is read in the ib cycle
in which decode takes the guard's group, and it is registered with the group. The group then
passes to rename like any other, with the guard marked and a tag taken from the pool. The next
micro-ops are marked as body, first on the path fetched first, then, after the jumper, on the
other path. The first micro-op at the reconvergence PC is not part of the region. It ends the
region, and the region's status (closed, or diverged when a check failed) is written into the
status queue one cycle later. After a region has ended diverged, decode holds every later group
until the region's guard resolves or is flushed. The status is offered on the port once the guard has transferred on
the dispatch port. The tag returns to the pool when every micro-op of the region has retired or
been flushed.

Ports
=====

The ports below are added to ``lv_dec`` for region marking. Every other port is as in the decode
chapter. Multi-slot fields are flattened with slot *i* in bits ``[(i+1)*W-1 : i*W]``.

=====================  =========  =====  ==========================================================
Port                   Direction  Width  Description
=====================  =========  =====  ==========================================================
lv_ctl_body_max        in         6      Largest body, 8 to 32 micro-ops, sampled with the
                                         descriptor
lv_ib_rgn_valid        in         6      Instruction was fetched under an open region
lv_ib_rgn_entry        in         6x5    Predication-table entry of that region
lv_ib_rgn_guard        in         6      Instruction is flagged as the guard
lv_ib_rgn_jumper       in         6      Instruction is flagged as the jumper
lv_pred_rd_entry_ib    in         5      Entry that the aligner reads, from its register
lv_pred_rd_type_ib     in         2      Its convergence type (LV_CONV_*)
lv_pred_rd_back_ib     in         1      Its backward flag
lv_pred_rd_target_ib   in         64     Its guard target
lv_pred_rd_reconv_ib   in         64     Its reconvergence PC
lv_dis_valid           in         1      Dispatch group valid (top-level output)
lv_dis_ready           in         1      Dispatch ready (top-level input)
lv_dis_slot_valid      in         6      Dispatch slot holds a micro-op (top-level output)
lv_dis_role            in         6x2    Role of each dispatched micro-op
lv_dis_gtag            in         6x4    Guard tag of each dispatched micro-op
lv_ret_valid           in         6      Retiring micro-op in each slot
lv_ret_role            in         6x2    Its role
lv_rgn_valid           out        1      Region status offered
lv_rgn_ready           in         1      Back end takes it
lv_rgn_gtag            out        4      Guard tag of the region
lv_rgn_diverged        out        1      The region ended diverged
lv_evt_stall_ckpt      out        1      A group waits in de for a checkpoint
lv_evt_stall_gtag      out        1      A group with a guard waits for a guard tag
lv_evt_rgn_open        out        1      A group with a guard leaves de, so a region opens
=====================  =========  =====  ==========================================================

``lv_ib_rgn_*`` are loaded into the decode register with the rest of the group. The three event
outputs are combinational, high for one cycle per event, and feed the performance counters of
``lv_csr``. ``lv_pred_rd_entry_ib`` comes from a register of the aligner, ``lv_pred`` answers it
combinationally in the same cycle, and decode registers the answer.

Constants
=========

The constants that bound a region are listed below. ``LV_GTAG_N`` is in ``lv_params.vh`` and the
others are in ``lv_pred.vh``.

==================  =====  =========================================================================
Constant            Value  Meaning
==================  =====  =========================================================================
LV_BODY_SLACK       8      Body micro-ops allowed past ``lv_ctl_body_max``
LV_RGN_BR_MAX       8      Body micro-ops with a checkpoint allowed in one region
LV_RGN_UOP_MAX      48     Largest region the back end must hold, guard included
LV_GTAG_N           16     Guard tags
==================  =====  =========================================================================

The body limit is ``lv_ctl_body_max`` clamped to 8 to 32, plus ``LV_BODY_SLACK``, so at most 40.
A region therefore holds at most 41 micro-ops, below ``LV_RGN_UOP_MAX``.

Opening a region
================

A micro-op opens a region when it is a conditional branch (``lv_de_cfi`` = BR) with
``lv_ib_rgn_guard`` set. A group holds at most one conditional branch, so at most one region
opens in a group. Section 4.1 lists what happens to every guard flag that cannot open its region
at once.

A guard that straddles two fetch blocks reaches decode as the joined instruction of the next
block, with its flag and with the region fields of that block, which name the same entry.
Decode treats it as any other guard.

The guard of a group is the lowest slot that holds a conditional branch with ``lv_ib_rgn_guard``
set. A slot holds a conditional branch when its word has opcode BRANCH with a funct3 other than
010 and 011 and the slot has no fetch fault, which is the rule by which the slot decoder sets BR.
The aligner reads the descriptor of the first such guard in its buffer, which is the guard of the
group whenever the group holds one, from a register (``lv_pred_rd_entry_ib``, aligner datasheet,
section Instruction buffer). Decode compares that entry with ``lv_ib_rgn_entry`` of the guard's
slot. When they differ, the descriptor is registered with type none, so the region fails K4. The
answer, the guard's own entry and the clamped ``lv_ctl_body_max`` are registered at the edge at
which decode takes the group, so the guard found in de always has its own descriptor, and it is
kept while the group waits.

The group is offered to rename in its first cycle in de. It leaves de only when a checkpoint is
free, the tag pool is not full and no diverged region holds decode (section 5.1). The guard takes
the checkpoint and the next tag.

Guard flags that wait or open no region
---------------------------------------

Fetch overrides the guard's direction and may substitute a jumper's target as soon as it flags a
guard. A jumper that is a direct jump holds no checkpoint, so it must never leave de with role
NONE while its substituted target is still in force. Decode therefore never drops a guard flag
on a conditional branch. Each case below either opens the region, possibly diverged, or stalls
the group in de.

================================  ==============================================================
Case                              Handling
================================  ==============================================================
Tag pool full                     The group waits in de (``lv_evt_stall_gtag``)
No free checkpoint                The group waits in de (``lv_evt_stall_ckpt``)
A region is already open          E2 ends the open region diverged and the guard opens its own
Descriptor fails K1, K2, K3, K4   The region opens and ends diverged
A diverged region holds decode    The group waits in de until the diverged guard resolves or is
                                  flushed, which also flushes this group
Flag on any other micro-op        No region opens and the micro-op is marked NONE. Decode must
                                  not wait here, because no flush is certain to follow
================================  ==============================================================

Every wait ends, for the reasons below.

- The pool holds at most one region that has not ended, the one open in de. The other 15
  regions have ended, and their guards have left de and reach dispatch through rename, which
  waits only for registers that older micro-ops free. Their statuses are sent in program order,
  their guards resolve, their micro-ops retire, and the head tag is released.
- The region open in de holds at most ``LV_RGN_BR_MAX`` + 1 = 9 of the 16 checkpoints. Every other
  checkpoint belongs to a micro-op older than the region, whose guard, if any, has its status.
  Those checkpoints resolve and are released.
- A diverged region that holds decode has ended, so its status needs only its guard's dispatch
  transfer. The guard then resolves with ``lv_res_diverged``, which is a flush of every younger
  micro-op, or an older flush removes the guard. Either releases the hold.

The fetch side must set the guard flag on conditional branches only, since p2 flags a conditional
slot and predecode redirects at a slot of another type. Should it flag another micro-op, it must
substitute no jumper until it is redirected. The same holds for a jumper flag while no region is
open and no diverged region holds decode. A bound checker asserts in every top-level test that no
guard flag reaches de on a micro-op other than a conditional branch (section 11).

Region shape
------------

The descriptor gives the region's shape as follows. The guard's fall-through is its PC plus 2 or 4
(``lv_de_rvc``).

==========================  ==========  ==========================  =========================
Descriptor                  First path  Other path starts at        Reconvergence
==========================  ==========  ==========================  =========================
Type 1, backward low        0           none                        reconv
Type 2, backward low        0           target                      reconv
Type 3, backward low        1           guard fall-through          reconv
Backward high (any type)    1           none                        reconv
Type none, backward low     0           none                        reconv, and the region
                                                                    is diverged
==========================  ==========  ==========================  =========================

Marking
=======

Decode marks the micro-ops of a group in slot order, one at a time, by the rules below. Every rule
that ends a region acts before the micro-op it names, so that micro-op is never part of the ended
region. E4 and E5 act before the whole group, as described in section 5.1.

While no region is open, a micro-op that opens a region is marked role GUARD with the new tag and
path 0. Any other micro-op is marked role NONE, tag 0 and path 0. A jumper flag outside a region
is ignored. Such a jumper keeps its substituted target and, as a direct jump, holds no checkpoint,
so nothing would correct it. The fetch side must therefore flag the guard of every region in
which it substitutes a jumper. After a region has ended diverged this does not matter, because
decode holds the jumper's group until the diverged guard flushes it (section 5.1).

While a region is open, the first of the following that applies to micro-op *u* ends it:

=====  ======================================================================  ==============
Rule   Condition on *u*                                                        Region ends
=====  ======================================================================  ==============
E1     PC equals the region's reconvergence PC                                 Closed, or
                                                                               diverged when a
                                                                               check failed or
                                                                               a type 2 or 3
                                                                               region has not
                                                                               passed its jumper
E2     ``lv_ib_rgn_guard`` set on a conditional branch                         Diverged
E3     Fetch fault (``lv_de_flt`` = 1 or 2)                                    Diverged
E4     The body already holds the body limit of micro-ops                      Diverged, before
                                                                               the group
E5     *u* takes a checkpoint and the body already holds ``LV_RGN_BR_MAX``     Diverged, before
       micro-ops with a checkpoint                                             the group
=====  ======================================================================  ==============

After a region ends, *u* is marked as if no region were open, so it can open the next region
(E1 and E2). When no rule applies, *u* belongs to the region:

- its role is JUMPER when ``lv_ib_rgn_jumper`` is set, and BODY otherwise;
- its tag is the region's tag;
- its path is the first path while the region has not passed a jumper, and the other value
  after it. The first jumper-flagged micro-op of the region is itself on the first path.

An illegal-instruction micro-op is marked like any other and never ends a region, because a
false-path micro-op never traps. A region is still open when the group leaves de if no rule ended
it, and marking continues with the next group.

Limit cut and diverged hold
---------------------------

The fetch side keeps a region open for up to twice the body limit in halfwords, so a jumper can
follow the point where E4 or E5 ends the region. When E4 or E5 is the first rule that ends the
region open before the group, decode cuts the region in the group's first cycle in de, whatever
else the group waits for (a checkpoint, a guard tag or rename). In that cycle the group is held,
the end event is written with the size at the start of the group, and the open region is cleared.
Every micro-op of the group is then marked as if no region were open. E4 and E5 cannot end a
region opened in the same group, because the body limit is at least 16 and the guard is the
group's only checkpoint. E3 needs no cut, because fetch stops after a faulting instruction.

A flush in the cycle of the cut takes precedence. The open region is cleared as by any flush, no
end event is written and no hold starts, because every flush while a region is open removes its
guard (section 7).

Once a group leaves with a diverged end, or a cut is made, decode records the checkpoint of that
region's guard and holds every later group in de with ``lv_de_valid`` low. ``lv_ib_ready`` keeps
the rule of the decode handshake, so an empty decode register, which a flush younger than the
guard leaves behind, still takes the next group, and that group waits. The hold ends in the cycle
after any of the following:

- a resolution slot names the recorded checkpoint;
- ``lv_flush_ckpt_valid`` names it, or names a checkpoint taken before it;
- ``lv_flush_be`` is high.

Every micro-op after a diverged end is flushed by its guard, so the hold costs no useful work.
A flush younger than the guard does not end the hold, because fetch can still be in the region
after it. A second diverged end cannot occur while the hold is in force, except in the group that
starts it, where the older guard is recorded.

Checks
======

The checks below never change the marking. Each one that fails makes the region's status
diverged. The guard's decoded taken target is its PC plus the B-type immediate. A jumper's encoded
target is its PC plus its J-type or B-type immediate.

=====  ======================================================================================
Check  Rule
=====  ======================================================================================
K1     Guard target: the decoded taken target equals the descriptor's reconv for type 1
       (backward low), and the descriptor's target for every other descriptor
K2     Guard direction: predicted not taken when the first path is 0. Predicted taken, with
       the predicted target equal to the decoded taken target, when the first path is 1
K3     Backward: the descriptor's reconv equals the guard's fall-through
K4     Type: the descriptor's type is not none
K5     Jumper: a jumper-flagged micro-op in the region is the region's first, the region is
       type 2 or 3 with backward low, the micro-op is a conditional branch or a direct jump
       (``lv_de_cfi`` = BR or JAL), it is predicted taken, its encoded target equals the
       reconvergence PC, and its predicted target equals the start of the other path
K6     Fetch region: every body or jumper micro-op has ``lv_ib_rgn_valid`` set and
       ``lv_ib_rgn_entry`` equal to the guard's
=====  ======================================================================================

K2 and K5 are exact because the decoded stream always continues at the predicted next PC of the
micro-op before it. K5 rules out an indirect jump or a call as the jumper.

Guard-tag pool
==============

The pool is a circular queue of 16 tags with a head, a tail and a status pointer, each of five
bits with a wrap bit. The tag of a queue position is its low four bits, so tags are handed out in
program order and freed in program order from the head, or from the tail by a flush. The pool is
full when tail minus head is 16.

Each queue position holds the state below.

==========  =====  =====================================================================
Field       Width  Meaning
==========  =====  =====================================================================
ended       1      The region has ended in de and its status is known
diverged    1      The status is diverged
dispatched  1      The guard has transferred on the dispatch port
size        6      Micro-ops of the region, guard included
==========  =====  =====================================================================

Every checkpoint index has a record written when the index is taken in de: the pool tail just
after the checkpointed micro-op, whether that micro-op belongs to a region (guard, body or
jumper), and its position in that region (1 for the guard).

The pool changes by the events below, in the order given within one cycle.

1. Retirement. The number of retiring micro-ops with a role other than NONE is registered and
   added to a retired count one cycle later.
2. Head release. When the head position is not the tail, has ended, and the retired count is at
   least its size, its size is subtracted from the retired count and the head advances. At most
   one position is released a cycle.
3. Flushing resolution of checkpoint *c*. The tail is set to the record's tail. When the record
   says *c* is in a region, the size of the position just below the new tail becomes the
   record's position. The status pointer is set to the new tail when it lies beyond it. Region
   end events still in their pipeline register are dropped.
4. Back-end redirect. The head and the status pointer are set to the tail, the retired count and
   the registered retirement count are cleared, and the pending end events are dropped.
5. Allocation. A group with a guard that leaves de takes the tail's tag and advances the tail.
   The new position's ended, diverged and dispatched fields are cleared.
6. End events. The ended, diverged and size fields of the positions whose region ended in the
   previous cycle are written.
7. Dispatch. A dispatch transfer (``lv_dis_valid`` and ``lv_dis_ready`` high, no flush) of a
   micro-op with role GUARD sets the dispatched field of its tag.

Micro-ops of a region are contiguous in program order and retire in order, so the retired count
always belongs to the head position first. The head is released at least one cycle after the
region's last micro-op retires, never earlier. A diverged guard flushes every younger micro-op
when it resolves, which truncates its region to the guard alone.

A flushing resolution can name a body micro-op only after its guard has resolved, and a guard only
after its status has transferred, so a flush never meets a region that is still open in de and
whose guard survives. Every flush therefore clears the open region in de without a status.

Region-status port
==================

The port offers the position at the status pointer when that position is not the tail and its
ended and dispatched fields are set. ``lv_rgn_valid``, ``lv_rgn_gtag`` and ``lv_rgn_diverged`` come
from flops through a 16-to-1 selection and depend on no input in the same cycle. A transfer is
``lv_rgn_valid`` and ``lv_rgn_ready`` high in a cycle without ``lv_flush_all``, and it advances
the status pointer. Statuses are therefore offered in program order, each exactly once, and at
the earliest in the cycle after the guard's dispatch transfer.

An offered status stays on the port until it transfers, unless a flush removes its guard, in which
case the status is never sent. In a flush cycle no status transfers, and when the guard survives
the flush the same status is offered again. ``lv_rgn_ready`` is never used by any logic that
drives the dispatch port.

Same-cycle and interacting events
=================================

The table lists the outcome wherever two events meet.

===================================================  =============================================
Events                                               Outcome
===================================================  =============================================
Flush while a region is open in de                   The region and its guard are flushed. No
                                                     status is sent and the tag returns by the
                                                     tail restore
Flushing resolution of a guard (diverged)            The region keeps only the guard, its status
                                                     has already transferred, and the tag is
                                                     released when the guard retires
Flush between region end and status transfer         The status is dropped with its guard, or
                                                     offered again when the guard survives
Second guard while a region is open                  The open region ends diverged (E2) and the
                                                     new guard opens its own region
Back-end redirect                                    Every region state, status and tag is cleared
Reset in mid-region                                  Every flop returns to its reset value. The
                                                     pool is empty and no status is offered
Status backpressure with every tag held              A group with a guard waits in de. Statuses
                                                     do not depend on de, so the waiting guard
                                                     never holds up the ones that free tags
Guard flag with the pool full or no checkpoint       The group waits in de
Body or checkpoint limit in a group                  Cut, then the group waits behind the
                                                     diverged guard
Flush in the cycle of a cut                          No end event and no hold. The region is
                                                     cleared with the flush
Jumper after a diverged end                          Its group waits until the guard's flush
Flush younger than a diverged guard                  The hold stays in force
Region end in the same group as the next guard       Two end events are written in one cycle
Retirement and flush in one cycle                    Retirements are counted first
Dispatch transfer of a guard and a flush             No transfer, dispatched stays clear
===================================================  =============================================

Resource limits
===============

A region holds some resources until its guard resolves, and its guard cannot issue before its
status, which is sent only when the region ends. Each such resource therefore has a limit per
region below its capacity, so a region can never wait for itself.

====================  ========  =================================  ==============================
Resource              Capacity  Limit per region                   Reached
====================  ========  =================================  ==============================
Checkpoints           16        Guard plus ``LV_RGN_BR_MAX`` (9)   E5 ends the region diverged
Back-end entries      320       ``LV_RGN_UOP_MAX`` (48)            E4 ends the region at 41
Integer registers     192 free  40 destinations                    Never, by E4
FP registers          160 free  40 destinations                    Never, by E4
Guard tags            16        1                                  Never
====================  ========  =================================  ==============================

Rename stalls only for registers and decode only for checkpoints, tags and a diverged guard.
Every stall waits for micro-ops older than the waiting group, which can all resolve and retire.

Observation points
==================

The signals below can be observed by hierarchical name under ``lv_fe_top``. End events are the
statuses as they are written into the queue.

=============================================  ======  ===============================================
Signal                                         Width   Meaning
=============================================  ======  ===============================================
u_dec.u_rgn.lv_open_q                          1       A region is open in de
u_dec.u_rgn.lv_tag_q                           4       Its tag
u_dec.u_rgn.lv_phase_q                         1       It has passed a jumper
u_dec.u_rgn.lv_count_q                         6       Body micro-ops so far
u_dec.u_rgn.lv_div_q                           1       A check has failed so far
u_dec.lv_shadow_q                              1       A diverged region holds decode
u_dec.u_tag.lv_end_valid_q                     2       End events written this cycle
u_dec.u_tag.lv_end_tag_q                       2x4     Their tags
u_dec.u_tag.lv_end_div_q                       2       Their statuses
u_dec.u_tag.lv_end_size_q                      2x6     Their sizes
u_dec.u_tag.lv_head_q                          5       Pool head
u_dec.u_tag.lv_tail_q                          5       Pool tail
u_dec.u_tag.lv_stat_q                          5       Status pointer
=============================================  ======  ===============================================

Two bound checkers hold the properties below. ``lv_rgn_chk`` is bound into ``lv_dec_tag`` in the
unit testbench, and ``lv_flag_chk`` into ``lv_dec_rgn`` in every top-level test.

===========  =====================================================================================
Checker      Property
===========  =====================================================================================
lv_rgn_chk   The pool never holds more than 16 positions, and the status pointer never leaves the
             held positions
lv_rgn_chk   A status is offered only when its region has ended and its guard has transferred, it
             stays unchanged until it transfers or a flush meets it, and nothing is offered in reset
lv_flag_chk  A guard flag reaches de only on a conditional branch. A slot with a fetch fault is
             exempt, because its trap or an older flush always follows
lv_flag_chk  The descriptor registered in ib is that of the lowest guard found in de
lv_flag_chk  The entry read for a group whose guard reaches de is the guard's own entry, so the
             aligner's register never forces K4 in a top-level test
===========  =====================================================================================

Unit testbench
==============

The testbench in ``dv/unit/rgn`` drives ``lv_dec`` alone. It generates a fetched stream of plain
code and of predicated regions of every shape, writes each region's descriptor into a table that
answers ``lv_pred_rd_entry_ib``, which it drives by the rule of the aligner for the offered group, and injects one fault into a share of the regions (a wrong
descriptor target, reconvergence PC or type, a guard predicted the wrong way, a jumper of the
wrong kind, target or predicted target, a missing or extra jumper flag, a fetch fault, a body over
the limit, too many body branches, a nested guard, a missing fetch-region flag, a guard flag on a
non-branch, and a stream that never reaches the reconvergence PC). A back-end model dispatches,
resolves and retires the micro-ops by the rules of the interface, with random mispredictions,
diverged guards, back-end redirects, status backpressure and resets. For half of the groups with a
guard, the testbench rewrites the guard's descriptor at the edge at which decode takes the group,
so a design that read the descriptor later would check the guard against other values. The RTL
that read the descriptor in the group's first de cycle failed on the marking of seed 1 in mode
``mix`` in cycle 43.

A reference model written from this chapter computes the role, tag and path of every micro-op and
the status of every region. The testbench compares them with the design at every transfer out of
de and at every status transfer, and checks that a status is never offered before its guard's
dispatch transfer, never withdrawn or changed before its transfer except by a flush, that no tag
leaves the pool while a micro-op still holds it, and that the oldest tag returns within eight
cycles once its last micro-op has gone. The model makes the limit cut in the cycle in which the
group sits in de, and fails the run when a group leaves de past a region limit or while a
diverged guard that has not resolved or been flushed holds decode. During that hold it also
requires ``lv_de_valid`` low and ``lv_ib_ready`` high exactly when the decode register is empty.
A copy of the RTL that kept ``lv_ib_ready`` low during the hold failed this check with seed 1 in
mode ``mix`` (cycle 27,418) and in mode ``flush`` (cycle 213). At the end it drains the back end and requires every
surviving region to have been reported and the pool to be empty. The checker ``lv_rgn_chk`` is
bound into ``lv_dec_tag`` in every run. ``lv_flag_chk`` is not bound, because the testbench
injects guard flags on non-branches.

The runs below are registered in the unit test list (``make unit-rgn``).

==================  =====  ============================================================
Test                Seed   Emphasis
==================  =====  ============================================================
unit_rgn_mix        1      Mixed regions, faults, flushes and backpressure
unit_rgn_mix2       2      The same with another seed
unit_rgn_err        3      A fault in most regions
unit_rgn_flush      4      Frequent mispredictions and back-end redirects
unit_rgn_bp         5      Long status backpressure until the tag pool is full
unit_rgn_rst        6      Resets in the middle of regions
==================  =====  ============================================================

Each run fails unless it has seen at least 20 closed regions, 10 diverged regions and
20 statuses, and the emphasis of its mode (a full pool, a dropped status, a reset). The mixed and
fault runs must also make a limit cut and hold a group with a jumper flag behind a diverged guard.
The log gives the number of cuts, of held cycles and of cycles in which a guard waits for a
checkpoint.
