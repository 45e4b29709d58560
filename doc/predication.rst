===============================
Livingston-FE Predication Rules
===============================

.. sectnum::

Scope
=====

Dynamic predication is carried out by lv_crit, lv_conv, lv_pred and lv_thr, which are not part of
the shipped build yet. The dispatch fields for roles, guard tags and paths and the region-status
port are already defined in the interface specification and are driven idle. The rules below are
settled now because they constrain the units that are built, and each has a planned test in the
test plan.

Guard target check
==================

A predication-table entry is found by PC alone, so after a change of address space (a satp write)
or after code is rewritten (FENCE.I) it can match a different branch at the same address. In de
the guard's decoded taken target is therefore compared with the reconvergence PC of a type 1
entry, or with the start of the taken path for the other types and for backward candidates. A
mismatch ends the region as diverged, so the guard is resolved like an ordinary branch and the
region's micro-ops are flushed.

Guard tags
==========

Guard tags are a pool of 16 (``lv_dis_gtag``), separate from the checkpoint indices. A checkpoint
is released when its branch resolves, but body micro-ops of the region can still wait in the back
end and name the guard as a source. A tag is therefore freed only when the last micro-op of its
region has retired or has been flushed. The back end looks a guard up by tag, so a tag is never
shared by two live regions. A region that cannot get a tag is not opened.

Jumpers
=======

Only a direct jump (JAL, C.J) or a conditional branch can be a jumper, because decode can check
its target against the reconvergence point. The learner rejects a candidate whose jumper would be
an indirect jump, p2 never marks an indirect jump as a jumper, and de ends the region as diverged
when a micro-op marked as the jumper is not a direct jump or conditional branch.

Redirect budget
===============

A redirect to a 32-bit instruction in the last two bytes of a page needs two fetch blocks, in
cycles 1 and 2 after the redirect. Neither a completed line fill nor a training write may take
the fetch or prediction slot in those cycles. The cache holds a completed line in its fill
buffer, and the predictor tables hold their training writes, during the two cycles after every
full flush.

Committed branch state
======================

Traps, interrupts and fences redirect from the back end without naming a checkpoint, and the
snapshots of younger branches may already be released. The front end therefore keeps committed
copies of the global history, the path history and the return stack, advanced from the
retirement port, and restores them on every back-end redirect.
