=====================================
Formal Proofs of Free Lists and FTQ
=====================================

.. sectnum::

Design
======

The free lists of rename and the pointers of the FTQ are checked by SymbiYosys at small sizes.
Each harness keeps its own accounting of what the unit has handed out, written from the unit
datasheets, and compares the RTL with it in every cycle. Inputs are free variables, limited only
by the interface rules listed below. The proof properties are immediate assertions, because the
formal front end takes no implication or sequence. The free-list properties are also written as
concurrent assertions in a bound checker and run in the simulator on random legal traffic.

``make formal`` runs every task and fails unless each proof passes, each bounded check reaches
its depth and each cover point is reached. It takes about 7 minutes on one core. ``make formal-sim`` runs the simulator checks. Work
files go to ``build/formal``. The files in ``dv/formal`` are listed below.

==================  ========================================================================
File                Contents
==================  ========================================================================
lv_fl_formal.sv     Free-list harness: the unit, the reference accounting, rules and proofs
lv_fl.sby           Free-list tasks at 6, 8 and 12 entries and the cover task
lv_fl_chk.sv        The free-list properties as concurrent assertions
lv_fl_tb.sv         Random legal traffic for the free-list harness in the simulator
lv_ftq_formal.sv    FTQ checker: fetched-entry accounting, rules and properties
lv_ftq_chk.sv       The FTQ rules and properties as concurrent assertions
lv_ftq_bind.sv      Binds the FTQ checker into ``lv_ftq``
lv_ftq.sby          FTQ tasks at four and six entries
formal.mk           The ``formal`` and ``formal-sim`` targets
==================  ========================================================================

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
property holds across both restores.

Results
-------

Each proof is k-induction by the ``smtbmc`` engine with Bitwuzla, with a base case and induction
length of 4. The cover task (Yices, depth 16) reaches an empty list, a pop of six registers, six
pushes in one cycle, a tracked register squashed by a checkpoint restore and the same register
handed out a second time. Times are wall clock on one core.

=======  =====  =========================  ===========  ============
Entries  IDX_W  Engine                     Result       Time
=======  =====  =========================  ===========  ============
6        3      smtbmc bitwuzla, k = 4     Proved       11 s
8        3      smtbmc bitwuzla, k = 4     Proved       18 s
12       4      smtbmc bitwuzla, k = 4     Proved       102 s
6        3      smtbmc yices, cover 16     All reached  1 s
=======  =====  =========================  ===========  ============

The properties were checked for strength on two faults applied to a copy of the unit outside
the repository. A back-end restore that loaded the head plus one instead of the committed head
failed ``a_fl_count``,
``a_fl_order`` and ``a_fl_restore`` in the proof and a concurrent assertion in the simulator.
Retirement pushes written to unpacked tail positions failed ``a_fl_kept`` and ``a_fl_slot``.

Simulation
----------

``lv_fl_chk`` holds the same properties as concurrent assertions and is bound into the harness.
``lv_fl_tb`` drives the six-entry list with legal random traffic. It keeps its own register file
model, so every pushed register is a real old mapping, and resets the list once under traffic.
``make formal-sim`` runs seeds 1 to 8, one for each tracked register, for 20,000 cycles each,
and every seed passes.

FTQ
===

Harness
-------

``lv_ftq`` takes its size from the parameter file, and at 48 entries no engine reaches a useful
depth. ``make formal`` therefore writes copies of the shipped parameter file into
``build/formal`` with ``LV_FTQ_N`` = 4 or 6 and ``LV_FTQ_IDX_W`` = 3, and every other value
unchanged. The index width cannot go below 3 because the release count is three bits wide, and
six entries is not a power of two, like the shipped 48. The whole unit
is read at that size, with ``lv_ftq_formal`` bound into it.

The entry rewrite of a predecode redirect (``u_pd``) and the checkpoint and snapshot tables
(``u_fix``) are cut, so their outputs are free values in every cycle. They carry repair data
only and no pointer reads them, so the cut adds behaviour and cannot hide a failure. The copy
queue, the training queue, the prediction pipeline and all pointer logic are kept.

The checker counts the entries that fetch has taken and that are neither released nor flushed.
A handshake on the fetch port adds one, a release subtracts its count, a full flush clears the
count, and a partial flush cuts it to the entries up to the redirecting one.

Environment rules
-----------------

The rules below describe the units that surround the FTQ and are assumed.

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

Properties
----------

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

Results
-------

The FTQ check is bounded. The engine is ``abc bmc3``, and the depth counts clock cycles from
reset. Because the PC register idles until the first back-end redirect, four entries are full
from cycle 6 and six entries from cycle 8. The cover task at four entries (Yices, depth 10)
reaches a partial flush with two fetched entries
in cycle 4, a full queue in cycle 6 and a wrapped head with fetched entries in cycle 8, so the
bound covers a full queue, releases and a wrap of the pointers.

=======  =====================  ===================================  ============
Entries  Engine                 Result                               Time
=======  =====================  ===================================  ============
4        abc bmc3               No failure to depth 12               123 s
4        smtbmc yices, cover    All three points reached             14 s
6        abc bmc3               No failure to depth 12               135 s
=======  =====================  ===================================  ============

Earlier bounded runs found three environment gaps, and each became one of the rules above: a
rename report naming an entry that was never fetched, a release of the entry in p1 one cycle
after its fetch through the bypass, and a predecode redirect to index 4 of a four-entry queue.

Simulation
----------

``lv_ftq_chk`` holds the rules and properties as concurrent assertions. It is instantiated by
``lv_ftq_formal`` when the formal define is absent, so ``make formal-sim`` binds both into the
FTQ unit testbench at the shipped size of 48 entries and runs the modes ``s1``, ``full``,
``redir`` and ``rst`` (seeds 1 to 4, 20,000 cycles). The environment rules hold in every mode.
A copy of the unit whose fetch pointer stepped without a handshake failed ``a_ftq_fetched``.

``a_ftq_prefetch`` found a fault in mode ``full``, which has been fixed in the RTL. With the
queue full, every entry fetched and the head at index 47, the prefetch candidate was the entry
after the tail, which carries the head's wrap bit and index 0. Its distance from the head was
taken in six bits as 17, below the occupancy of 48, so the entry after the head (already
fetched) was probed. The FTQ now compares the fetch distance when the candidate follows the fetch
pointer, and every mode passes. At four entries the same distance is 5 in three bits, which is
not below 4, so the bounded check could not show this fault at that size.

What is not covered
===================

- The FTQ properties are bounded and not proved. Neither k-induction nor PDR closes on the full
  unit, and the SMT engines slow down after cycle 6.
- At six entries the prefetch fault above was possible (the distance is 3 in three bits,
  below 6), but it needed the head at index 5 with the queue full, which lies beyond depth 12,
  so the bounded check does not cover such sequences. No cover task was run at six entries, because Yices passed cycle 8 only after
  several minutes.
- The free-list proofs use two architectural registers rather than 32, and the FTQ proof uses
  four entries rather than 48. The logic does not depend on these values beyond the pointer
  arithmetic, which is exercised at sizes that are and are not powers of two.
- Progress within a bound (for example, that a stalled rename group proceeds once registers
  are freed) is not checked.
- Register 0 of the integer class, which is never allocated, is not modelled apart.
