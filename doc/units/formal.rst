===========================================================
Formal Proofs of Free Lists, FTQ Pointers and Guard Tags
===========================================================

.. sectnum::

Design
======

The free lists of rename, the pointers of the FTQ and the guard-tag pool of decode are proved by
SymbiYosys at small sizes. Each harness keeps its own accounting of what the unit has handed
out, written from the unit datasheets, and compares the RTL with it in every cycle. Inputs are
free variables, limited only by the interface rules listed with each unit. The proof properties
are immediate assertions, because the formal front end takes no implication or sequence. Every
property is also written as a concurrent assertion in a checker and run in the simulator on
random legal traffic, where the interface rules are asserted as well.

``make formal`` runs every task, two at a time, and fails unless each task ends PASS. A proof
must be proved, a bounded check must reach its depth without a failure and a cover task must
reach every cover point. A task fails when one of its processes passes 330 CPU-seconds, when
the task passes 1,200 s of wall time or on a tool error. Each task prints one line with its
result, whether it is unbounded or the depth it reached, and its CPU time. ``make formal-sim``
runs the simulator checks. Both targets are part of ``make ci``. Work files go to
``build/formal``.

The files in ``dv/formal`` are listed below.

=====================  ======================================================================
File                   Contents
=====================  ======================================================================
lv_fl_formal.sv        Free-list harness: the unit, the reference accounting, rules and proofs
lv_fl.sby              Free-list tasks at 6, 8 and 12 entries and the cover task
lv_fl_chk.sv           The free-list properties as concurrent assertions
lv_fl_tb.sv            Random legal traffic for the free-list harness in the simulator
lv_ftq_formal.sv       FTQ checker: fetched-entry accounting, rules and properties
lv_ftq_chk.sv          The FTQ rules and properties as concurrent assertions
lv_ftq_bind.sv         Binds the FTQ checker into ``lv_ftq_core``
lv_ftq.sby             Whole-unit FTQ tasks at four and six entries
lv_ftq_ptr_formal.sv   Harness of ``lv_ftq_ptr`` alone with the FTQ checker
lv_ftq_ptr.sby         Pointer-module proofs at four and six entries and the cover task
lv_tag_formal.sv       Guard-tag pool harness: the unit, region accounting, rules, proofs
lv_tag.sby             Guard-tag pool proof and cover task at four tags
lv_tag_chk.sv          The guard-tag rules and properties as concurrent assertions
lv_tag_tb.sv           Random legal traffic for the guard-tag harness in the simulator
formal.mk              The ``formal`` and ``formal-sim`` targets
=====================  ======================================================================

Free list
=========

Harness
-------

``lv_ren_freelist`` is parameterised by its size, so the harness instantiates the unit itself at
6, 8 and 12 entries with two architectural registers (``FIRST`` = 2). Six entries is the
smallest list that one rename group can empty, and 6 and 12 are not powers of two, so the
wrap of the pointers is exercised. The dispatch width (6) and the register width (8 bits) come
from the shipped parameter file and are not reduced.

The harness holds a committed head, a head, an in-flight count and the state of one tracked
register. The tracked register is an arbitrary number below ``FIRST`` + ``ENTRIES``, taken from a
free input during reset and held afterwards, so one proof covers every register. Its state is
free, in flight or architectural, with its position in the list. Positions are pointers read as
one number from 0 to 2 × ``ENTRIES`` − 1.

Interface rules
---------------

The rules below are assumed. They follow the rename datasheet (sections "Renaming rules" and
"Flush and restore").

=====================================================================  ==========================
Rule                                                                   Source
=====================================================================  ==========================
A pop takes at most six and at most the free count                     Stall on exhaustion
No pop in a restore cycle                                              r2 is empty after a flush
Back-end and checkpoint restores never coincide                        Checkpoint store
No retirement in a back-end restore cycle                              ``a_no_retire_in_restore``
Retirements are at most the registers in flight before the cycle       In-order retirement
A checkpoint head lies between the committed head after the cycle's    ``a_restore_head``
retirements and the current head, with an index below ``ENTRIES``
The tracked register is pushed at most once in a cycle, and only when  Old mapping of a retiring
it is architectural or was made architectural by an older slot of the  micro-op
same retirement group
=====================================================================  ==========================

Registers other than the tracked one are pushed with any value, so the proof does not depend on
the rest of the register file being consistent.

Properties
----------

The free-list properties are listed below.

==============  ===========================================================================
Assertion       Property
==============  ===========================================================================
a_fl_unique     A popped slot holds the tracked register only if the register is free and
                sits at exactly that position, so it is never handed out twice
a_fl_kept       When the head passes a free tracked register, the slot pops that register
a_fl_slot       Walking the whole array from the committed head, an entry holds the tracked
                register exactly where the accounting places it while free or in flight, and
                nowhere while it is architectural
a_fl_count      Free count plus registers in flight equals ``ENTRIES``. With the ``FIRST``
                architectural registers this keeps free, in flight and architectural at
                ``FIRST`` + ``ENTRIES``
a_fl_bound      Free count at most ``ENTRIES``, head and tail indices below ``ENTRIES``
a_fl_order      The RTL head equals the accounting head, so pops are in order
a_fl_commit     Tail equals the committed head plus ``ENTRIES`` (the wrap bit inverted)
a_fl_restore    After a back-end restore the list is full
a_fl_model      The accounting stays consistent (positions in range, in-flight count equal to
                the distance from committed head to head)
==============  ===========================================================================

A restore to a checkpoint or to the committed head is one of the free inputs, so every
property holds across both restores. The cover task reaches an empty list, a pop of six
registers, six pushes in one cycle, a tracked register squashed by a checkpoint restore and the
same register handed out a second time.

The properties were checked for strength on two faults applied to a copy of the unit outside
the repository. A back-end restore that loaded the head plus one instead of the committed head
failed ``a_fl_count``, ``a_fl_order`` and ``a_fl_restore`` in the proof and a concurrent
assertion in the simulator. Retirement pushes written to unpacked tail positions failed
``a_fl_kept`` and ``a_fl_slot``.

FTQ
===

Harnesses
---------

``lv_ftq`` takes its size from the parameter file, and at 48 entries no engine reaches a useful
depth. ``make formal`` therefore writes copies of the shipped parameter file into
``build/formal`` with ``LV_FTQ_N`` = 4 or 6 and ``LV_FTQ_IDX_W`` = 3, and every other value
unchanged. The index width cannot go below 3 because the release count is three bits wide, and
six entries is not a power of two, like the shipped 48.

The checker ``lv_ftq_formal`` counts the entries that fetch has taken and that are neither
released nor flushed. A handshake on the fetch port adds one, a release subtracts its count, a
full flush clears the count, and a partial flush cuts it to the entries up to the redirecting
one. It is used in two harnesses.

- The pointer proof reads ``lv_ftq_ptr`` alone, which holds every pointer register and all
  pointer arithmetic. Its inputs from the rest of the FTQ are free, limited by the pointer-module
  rules of section 3.2.
- The whole-unit check reads the full unit with the checker bound into ``lv_ftq_core``, and
  nothing in it is cut. The pointer-module rules are asserted here, not assumed, so the check
  shows that the rest of the FTQ keeps them. The pairs of the copy queue (``lv_cq_ptr_q`` and
  ``lv_cq_tq_q`` in ``lv_ftq_cq``) are mapped to flops before the model is written. Each of the
  64 pairs can be written from any of the six rename slots, which as an array gives the solver
  384 write ports in every step, and the cover task then runs out of CPU time at step 6. The
  mapping keeps the behaviour exactly, and the script stops with an error when either memory
  is missing.

Rules
-----

The environment rules below describe the units that surround the FTQ and are assumed in both
harnesses.

=====================================================================  ==========================
Rule                                                                   Reason
=====================================================================  ==========================
Rename releases at most the fetched entries                            Only fetched blocks reach
                                                                       rename
Each renamed slot names the entry at the head plus the number of       Rename is in program
block ends in older slots of its group, below the fetched count        order
A predecode redirect names a fetched entry with a valid index          Predecode sees only
                                                                       fetched blocks
In a cycle with a partial flush, or with a live block in p1 or p2,     Such a block is still
rename releases only entries older than that block                     ahead of rename
=====================================================================  ==========================

The pointer-module rules below are assumed in the pointer proof and asserted in the whole-unit
check and in the simulator.

===============  ==========================================================================
Rule             Input of ``lv_ftq_ptr``
===============  ==========================================================================
r_ftq_room       p0 issues a block only while ``lv_room_p0`` is high
r_ftq_copy       The copy pointer, while the copy queue is busy, has a valid index and lies
                 between the previous cycle's copy pointer and the head, so it never moves
                 back and never passes the head
r_ftq_part_tail  A partial flush names a held entry with a valid index, and the new tail is
                 the entry after it
r_ftq_self       A refetch from p2 comes with the partial flush of the p2 block, the block
                 has been sent to fetch, and it is one of the two youngest entries (only the
                 p1 block can be younger)
===============  ==========================================================================

The predictor reads the sent state of its p2 block from a flop in ``lv_ftq_store`` and not from
the pointer compare that ``r_ftq_self`` names. ``r_ftq_sent``, asserted in the whole-unit check
and in the simulator, requires the two to agree whenever a live block is in p2.

Properties
----------

The FTQ properties are listed below. At the pointer level ``a_ftq_full`` is implied by the rule
``r_ftq_room``, so it has its full weight only in the whole-unit check and in the simulator.

===================  =======================================================================
Assertion            Property
===================  =======================================================================
a_ftq_range          Head, tail, fetch, prefetch and copy pointers have indices below N
a_ftq_occupancy      The copy pointer is at or behind the head, and the tail is at most N
                     entries ahead of it
a_ftq_fetch_tail     The fetch pointer never passes the tail
a_ftq_prefetch       A probe is made only for an entry after the fetch pointer and before
                     the tail
a_ftq_fetched        The fetch pointer is the head plus the fetched count, so entries are
                     fetched once and in order, and the head never passes the fetch pointer
a_ftq_full           A full FTQ (N entries from the copy pointer) issues no p0 block
a_ftq_alloc          Without a redirect the tail moves by exactly one for each p0 block
a_ftq_squash         A redirect never moves the tail forward
a_ftq_release        Without a redirect the head moves by exactly the release count, so an
                     entry is released once and in order
===================  =======================================================================

The pointer cover task at six entries reaches a partial flush with two fetched entries in step
3, a full queue and a refetch from p2 with the queue full (``c_ftq_self``) in step 7 and a
wrapped head with fetched entries in step 8.

The pointer proof at six entries found the prefetch fault described in section 3.4 on a copy of
``lv_ftq_ptr`` with the earlier comparison: ``a_ftq_prefetch`` failed in step 17, past the depth
of the bounded check. At four entries the same copy passes, as the fault needs the distance to
wrap below N. A copy whose fetch pointer stepped without a handshake failed ``a_ftq_fetched`` in
step 2 at both sizes.

Early runs of the pointer proof found two rules that the first rule set lacked, and each was
then added and holds on the whole unit. A partial-flush tail with index 4 at four entries
aliased a valid pointer, and a refetch of an entry two places behind the tail of a full queue
left the prefetch pointer past the tail (the p2 block is always one of the two youngest).

Simulation
----------

``lv_ftq_chk`` holds the rules and properties as concurrent assertions. It is instantiated by
``lv_ftq_formal`` when the formal define is absent, so ``make formal-sim`` binds both into
``lv_ftq_core`` in the FTQ unit testbench at the shipped size of 48 entries and runs the modes
``s1``, ``full``, ``redir`` and ``rst`` (seeds 1 to 4, 20,000 cycles). The environment and
pointer-module rules hold in every mode. A copy of the unit whose fetch pointer stepped without
a handshake failed ``a_ftq_fetched``.

``a_ftq_prefetch`` found a fault in mode ``full``, which has been fixed in the RTL. With the
queue full, every entry fetched and the head at index 47, the prefetch candidate was the entry
after the tail, which carries the head's wrap bit and index 0. Its distance from the head was
taken in six bits as 17, below the occupancy of 48, so the entry after the head (already
fetched) was probed. The FTQ now compares the fetch distance when the candidate follows the fetch
pointer, and every mode passes.

Guard-tag pool
==============

Harness
-------

``lv_dec_tag`` takes its sizes from the parameter file. ``make formal`` writes a copy with
``LV_GTAG_N`` = 4, ``LV_GTAG_W`` = 2, ``LV_CKPT_N`` = 4 and ``LV_CKPT_IDX_W`` = 2, and every
other value unchanged. Regions are allowed up to ``LV_RGN_UOP_MAX`` (48) micro-ops, the size
field keeps its six bits and the dispatch and retirement width stays 6.

The harness drives the pool from a description of each group that leaves de: the micro-ops it
adds to the open region, whether that region ends, whether a guard opens a new region, the
micro-ops of the new region and whether it ends in the same group, and the group's checkpoint.
From these it builds the end events, the allocation and the checkpoint record that region
marking would give, as the region-marking datasheet describes them. Dispatch, retirement and
status-ready are free inputs.

The accounting numbers regions in allocation order. For each held region it keeps the tag that
the pool gave it, its micro-ops so far (the final size once it has ended), its retired
micro-ops and whether its guard has been dispatched and its status sent. Retirements are given
to the oldest region first, and a region counts as done when it has ended and all of its
micro-ops have retired. For each checkpoint it keeps the region boundary, whether the
checkpointed micro-op is in a region and its position there. A flush to a checkpoint drops every
younger region and cuts the checkpoint's own region to the checkpoint's position. A back-end
redirect drops every region. The accounting takes the pool's release (``lv_release``) as an
event and checks it, and it reads the observation points ``lv_head_q`` and ``lv_tail_q``.

Interface rules
---------------

The rules below are assumed. They follow the region-marking and decode datasheets.

=====================================================================  ==========================
Rule                                                                   Source
=====================================================================  ==========================
A group holds at most six micro-ops, one checkpoint and one guard,     Decode, marking
and adds to the open region only while one is open
A guard leaves de only while ``lv_tag_full`` is low, and a second      Guard flags that wait
guard ends the open region (E2)
A region holds at most ``LV_RGN_UOP_MAX`` micro-ops                    Resource limits
The group's checkpoint is the guard's when it has one, otherwise a     Marking, one checkpoint
micro-op of the open region or one outside any region, and its index   per group
is not in use
A limit cut happens only while a region is open, and no group leaves   Limit cut
de in a flush cycle
Retired region micro-ops are at most those that have left de, oldest   In-order retirement
region first, and a region's micro-ops retire only after its status
has been sent
A flush names a live checkpoint taken at least two cycles earlier      A micro-op reaches the
whose micro-op has not retired                                         back end after r1 and r2
A flush inside a region comes only after the region's status has       The guard resolves after
been sent, and every flush removes the region open in de               its status
A dispatched guard belongs to a held region and is dispatched once     Dispatch port
=====================================================================  ==========================

A checkpoint may also be released by a resolution without a flush at any time (``ck_drop``).
The checkpoint, cut and status choices are free within these rules.

Properties
----------

The guard-tag properties are listed below. ``a_tag_alloc`` and ``a_tag_owned`` state that a tag
is owned by at most one region, ``a_tag_release`` and ``a_tag_owned`` that it is freed exactly
once, at the region's last retirement or by a flush, and ``a_tag_owned`` and ``a_tag_prompt``
that none is lost.

=============  ============================================================================
Assertion      Property
=============  ============================================================================
a_tag_alloc    A guard that leaves de takes a tag that no held region owns
a_tag_owned    The tags between the pool's head and tail are exactly the tags of the held
               regions, and the pool holds at most ``LV_GTAG_N``. After a flush this means
               that the tags of the dropped regions are free at once
a_tag_release  The pool frees a tag only from the oldest held region, with the same tag,
               once that region has ended and all its micro-ops have retired
a_tag_prompt   Once the oldest region is done, its tag is freed within two cycles
a_tag_status   A status transfer names the oldest region whose status has not been sent,
               after its end and its guard's dispatch transfer, so each status is sent once
               and in order
=============  ============================================================================

The proof is k-induction, and the harness holds helper invariants (``h_tag_*``) that tie each
held region to the pool's per-tag state, the pending end events, the status pointer, the
retired count and the checkpoint records. They are proved together with the properties.

The cover task reaches a truncating flush with two regions held (step 4), a full pool that
frees a tag (step 6), a release with the next region also done (step 6) and an allocation of a
reused tag after the head has wrapped (step 9).

Two faults were applied to a copy of ``lv_dec_tag`` outside the repository. A release one
micro-op early failed the induction on ``a_tag_release``, and failed ``a_tag_release`` in the
simulator at 1,125 ns. A flush that never cut the size of its region failed the induction on
``h_tag_size``, and failed ``a_tag_prompt`` in the simulator at 745 ns, because the tag was never
freed.

Simulation
----------

``lv_tag_chk`` holds the rules and properties as concurrent assertions, and ``lv_tag_formal``
instantiates it when the formal define is absent. ``lv_tag_tb`` drives the pool at the shipped
size (16 tags, 16 checkpoints) with random groups, dispatch, retirement, status backpressure,
flushes to any checkpoint the rules allow and back-end redirects, in phases of 2,000 cycles
with fast or stalled retirement. It resets the pool once under traffic. ``make formal-sim``
runs seeds 1 to 4 for 40,000 cycles each. A run fails unless it saw at least 1,000
allocations, 500 releases, 20 truncating flushes, 20 cycles with the pool full and 500
statuses.

Results
=======

The tasks of ``make formal`` are listed below with their engine and result. Times are CPU
seconds from one run of the whole target, two tasks at a time, on the eight-core machine with a
load average of about 5 from other work.

===================  ===============  =========================  ======================  =====
Task                 Size             Engine                     Result                  CPU
===================  ===============  =========================  ======================  =====
lv_fl e6_prove       6 entries        smtbmc bitwuzla, k = 4     Proved, unbounded       8 s
lv_fl e8_prove       8 entries        smtbmc bitwuzla, k = 4     Proved, unbounded       10 s
lv_fl e12_prove      12 entries       smtbmc bitwuzla, k = 4     Proved, unbounded       75 s
lv_fl e6_cover       6 entries        smtbmc yices, depth 16     All points reached      0 s
lv_ftq_ptr n4_pdr    4 entries        abc pdr                    Proved, unbounded       2 s
lv_ftq_ptr n6_pdr    6 entries        abc pdr                    Proved, unbounded       13 s
lv_ftq_ptr n6_cover  6 entries        smtbmc yices, depth 20     All points reached      0 s
lv_ftq n4_bmc        4 entries        abc bmc3                   No failure to depth 12  48 s
lv_ftq n4_cover      4 entries        smtbmc yices, depth 10     All points reached      22 s
lv_tag t4_prove      4 tags, 4 ckpts  smtbmc bitwuzla, k = 2     Proved, unbounded       57 s
lv_tag t4_cover      4 tags, 4 ckpts  smtbmc bitwuzla, depth 12  All points reached      21 s
===================  ===============  =========================  ======================  =====

The tasks used 256 CPU-seconds together (4.3 CPU-minutes) and the target took 139 s of wall
time. The whole-unit cover task reaches a partial flush in step 4, a full queue and a refetch
from p2 with the queue full in step 6 and a wrapped head in step 8.

What is not covered
===================

- The whole-unit FTQ check is bounded to depth 12 at four entries. It and the simulator are
  the only checks that the rest of the FTQ keeps the pointer-module rules, and that p0 respects
  ``lv_room_p0`` (``a_ftq_full``). The six-entry whole-unit task (``lv_ftq.sby n6_bmc``) is kept in the file
  but left out of ``make formal`` to stay within ten CPU-minutes, and it was not run on the
  split FTQ.
- The pointer proofs assume the pointer-module rules. In the simulator they are asserted at 48
  entries on the traffic of the FTQ unit testbench.
- The guard-tag proof drives the pool from its own model of region marking, not from
  ``lv_dec_rgn``. That region marking gives the pool such groups is checked by the
  region-marking unit testbench and its reference model, not by a proof.
- The free-list proofs use two architectural registers rather than 32, the FTQ proofs four and
  six entries rather than 48, and the guard-tag proof four tags and four checkpoints rather than
  16 each. The logic does not depend on these values beyond the pointer arithmetic, which is
  exercised at sizes that are and are not powers of two for the free list and the FTQ. The
  guard-tag pool's size must be a power of two.
- The helper invariants of the guard-tag proof are not run in the simulator.
- Register 0 of the integer class, which is never allocated, is not modelled apart.
