=========================================
lv_bpd Direction Predictor Datasheet
=========================================

.. sectnum::

Design
======

The direction predictor gives the direction of both branch slots of every block that the FTQ
starts in p0. It is a TAGE predictor with a bimodal base table, ``TAGE_NUM`` tagged components and
a 32-entry loop predictor. The bimodal table answers in p1 (the quick direction) and the full
predictor answers in p2 from a register, where it can override the quick direction. Training
arrives from the FTQ training queue after retirement and is written through single-port RAM write
queues, using only the meta-data captured in p2.

The predictor also keeps the speculative and committed global history, the path history and the
folded copies of the global history that the tagged components hash with. Its modules are listed
in the following table.

=============  ==================================================================
Module         Contents
=============  ==================================================================
lv_bpd         Training decode, use-alternate counter, allocation LFSR, periodic
               useful-bit reset, tagged-component hashes, meta-data
lv_bpd_bim     Bimodal table and its write queue
lv_bpd_sel     Provider and alternate selection in p1, final direction register
lv_bpd_tage    One tagged component, its RAMs and write queue
lv_bpd_loop    Loop predictor
lv_bpd_hist    Speculative and committed global history, path history, folded
               copies, checkpoint, repair and restore
lv_bpd_fold    One folded copy, incremental update and full fold
=============  ==================================================================

The parameter ``TAGE_NUM`` (2 to 8, shipped 8) of ``lv_fe_top`` sets the number of tagged
components. Components are numbered from 0 (shortest history). Fields of unused components are
zero in the meta-data and the checkpoint.

Ports
=====

The ports of ``lv_bpd`` are listed below with the widths of the shipped build.

======================  =========  =====  ==================================================================
Port                    Direction  Width  Description
======================  =========  =====  ==================================================================
clk                     in         1      Clock
rst_n                   in         1      Asynchronous reset, active low
lv_bp_valid_p0          in         1      A block starts in p0, the tables are read
lv_bp_pc_p0             in         64     Start PC of the p0 block
lv_bp_path_p0           out        16     Current speculative path history
lv_bpd_taken_p1         out        2      Bimodal direction of each slot of the p1 block
lv_bpd_taken_p2         out        2      Final direction of each slot of the p2 block
lv_bpd_meta_p2          out        256    Meta-data of the p2 block
lv_bpd_hist_p2          out        343    Speculative checkpoint, the state before the p2 block
lv_bpd_steal_p0         out        1      A write queue is full, p0 must not issue
lv_flush_all            in         1      Full flush (resolution or back-end redirect) in this cycle
lv_hist_shift_p2        in         2      Bits shifted by the p2 block (0 to 2)
lv_hist_bits_p2         in         2      Shifted bits, bit 0 older
lv_hist_path_valid_p2   in         1      Path update by the p2 block
lv_hist_path_tgt_p2     in         64     Its target
lv_hist_fix_valid       in         1      Repair
lv_hist_fix_state       in         343    Checkpoint to restore
lv_hist_fix_shift       in         2      Bits shifted after the restore (0 to 3)
lv_hist_fix_bits        in         3      Shifted bits, bit 0 older
lv_hist_fix_path_valid  in         1      Path update after the restore
lv_hist_fix_path_tgt    in         64     Its target
lv_hist_cmt_restore     in         1      Back-end redirect, copy the committed state into the speculative state in the next cycle
lv_hist_cmt_br          in         6      Retirement slot shifts the committed history
lv_hist_cmt_taken       in         6      Retirement slot is taken, giving the bit shifted and a path update
lv_hist_cmt_tgt         in         6x64   Target of each retirement slot
lv_bpd_upd_valid        in         1      Training update
lv_bpd_upd_ready        out        1      No write queue is full
lv_bpd_upd_pc           in         64     Block start PC
lv_bpd_upd_meta         in         256    Meta-data captured in p2
lv_bpd_upd_cond         in         2      Slot retired on the true path as a conditional branch
lv_bpd_upd_taken        in         2      Its resolved direction
lv_bpd_upd_lost         in         1      Conditional branches older than the block never reached training
======================  =========  =====  ==================================================================

Pipeline
========

A block is predicted over three cycles, as shown below. Nothing in the pipeline stalls. A block
in p1 or p2 is dropped by the FTQ on a redirect, and its state in the predictor is simply
overwritten by the next block.

=====  ========================================================================================
Stage  Work
=====  ========================================================================================
p0     Bimodal and tagged indices and tags are hashed from ``lv_bp_pc_p0`` and the registered
       speculative history, and every RAM is read
p1     RAM read-out, tag compares and loop predictor search. The bimodal direction leaves as
       ``lv_bpd_taken_p1``. Provider and alternate selection, the use-alternate decision and
       the loop override form the final direction and the meta-data, which are registered
p2     The final direction leaves as ``lv_bpd_taken_p2``, and the meta-data and the checkpoint
       leave for the FTQ
=====  ========================================================================================

The history used in p0 is the speculative state registered in that cycle, which is
``lv_bpd_hist_p2`` of the same cycle. It does not yet contain the blocks in p1 and p2.

``lv_bpd_taken_p2`` and ``lv_bpd_meta_p2`` come straight from registers. The FTQ's override
decision, its squash of younger entries and the history update all start from
``lv_bpd_taken_p2`` in the same cycle, so no predictor logic is placed in front of them. The
selection runs behind the RAM read-out in p1 instead, where it has the rest of the cycle.

Bimodal table
=============

The table has 4,096 sets in one ``lv_ram_sp``. A set holds a 2-bit counter for slot 0 in bits 1:0
and one for slot 1 in bits 3:2. A slot is predicted taken when the upper bit of its counter is
set. The set index is PC bits 12:1 XOR PC bits 24:13 of the block start.

Tagged components
=================

Organisation
------------

Every component has 1,024 sets of two slots. A slot entry holds a 12-bit partial tag, a 3-bit
signed counter (taken when not negative) and a useful bit. Each component uses three
``lv_ram_sp`` instances, all indexed by the same set, as listed below.

===========  ===========  ==========================================================
RAM          Rows x bits  Word
===========  ===========  ==========================================================
Entry 0      1024 x 15    Slot 0, tag in bits 14:3, counter in bits 2:0
Entry 1      1024 x 15    Slot 1, same layout
Useful       1024 x 2     Useful bit of slot 0 in bit 0, of slot 1 in bit 1
===========  ===========  ==========================================================

Keeping the useful bits apart lets training clear them without the tag and counter, which the
meta-data does not carry. RAM contents are not reset, and a garbage entry can hit until it is
overwritten.

Component *k* has history length *L(k)* from ``lv_tage_hist.vh``, which ``gen_tage_hist.py``
writes. The lengths are geometric from 4 to 640, rounded to the nearest integer, and are given
for each number of components in the following table.

==========  ==========================================
Components  Lengths, component 0 first
==========  ==========================================
2           4 640
3           4 51 640
4           4 22 118 640
5           4 14 51 180 640
6           4 11 30 84 232 640
7           4 9 22 51 118 275 640
8           4 8 17 35 73 150 310 640
==========  ==========================================

Index and tag
-------------

Let *PC* be the block start, and *I(k)* the 10-bit index copy, *T1(k)* the 12-bit and *T2(k)* the
11-bit tag copy of component *k*, all from the registered speculative state in p0. The set index
and tag are:

* index(k) = PC[10:1] ^ PC[20:11] ^ I(k)
* tag(k) = PC[12:1] ^ T1(k) ^ {T2(k), 1'b0}

Both slots of a block share the index and the tag. The path history is not hashed in. It rotates
and XORs every taken target without ever dropping one, so it depends on the whole past of the
program, and a branch that is reached by different paths, or after a random branch, would find a
different set each time.

Prediction
----------

For each slot *s*, component *k* hits when the tag read from entry RAM *s* equals tag(k). At the
end of p1 the direction is formed as follows.

* The provider is the hitting component with the highest number. The alternate is the hitting
  component with the next highest number.
* The provider direction is the sign of its counter (taken when bit 2 is clear). The alternate
  direction is the sign of the alternate counter, or the bimodal direction of slot *s* when there
  is no alternate.
* The provider is new when its counter is 0 or -1 (3'b000 or 3'b111) and its useful bit is clear.
* The tagged direction is the bimodal direction without a provider. With a provider it is the
  alternate direction when the provider is new and bit 3 of the use-alternate counter is set,
  and the provider direction otherwise.
* The final direction, ``lv_bpd_taken_p2[s]`` in the next cycle, is the loop direction when the
  loop predictor is confident for slot *s*, and the tagged direction otherwise.

The use-alternate counter is a single 4-bit unsigned counter, reset to 8, read as it stands in p1.

Loop predictor
==============

Entry
-----

The loop predictor has 32 entries in flops, all reset to invalid. An entry has the fields below.

=========  =====  ===============================================================
Field      Bits   Meaning
=========  =====  ===============================================================
valid      1      Entry in use
tag        14     PC bits 14:1 of the block start
slot       1      Branch slot within the block
dir        1      Direction that leaves the loop
trip       10     Executions of the branch in one visit, exit included (0 unknown)
spec       10     Speculative count of executions since the last exit (1,023 unknown)
cmt        10     Committed count of executions since the last exit
conf       2      Confidence, 0 to 3
age        3      Replacement age, 0 to 7
sync       1      cmt counts every execution since the last exit
gen        1      Allocation parity, inverted by every allocation of the entry
=========  =====  ===============================================================

Prediction
----------

In p1 the block start PC bits 14:1 are compared with the tag of every valid entry. Entry *e*
hits slot *s* when it is valid and its tag and slot match. Training never creates two valid
entries with the same tag and slot, so at most one entry hits a slot. For a hit the loop
direction is ``dir`` when spec + 1 equals trip, computed in 11 bits so that a spec of 1,023
never equals a trip of 0, and the opposite of ``dir`` otherwise. The loop predictor is
confident, and its direction is used, when conf is 3 and the count that the lookup sees is known
(not 1,023).

The lookup sees the speculative count after the update by the block in p2 in the same cycle, so
every block sees the counts left by all older blocks. It sees valid, tag, slot, ``dir``, trip and
conf as they stand at the start of the cycle, before the training, allocation, repair or restore
of that cycle.

Speculative count
-----------------

At the end of p2, each slot *s* of the p2 block that hits entry *e* and lies within the shifted
bits (``lv_hist_shift_p2`` above *s*) updates spec with bit *s* of ``lv_hist_bits_p2``. A bit
equal to ``dir`` sets spec to 0, and any other bit increments spec, saturating at 1,023.
A hit whose entry was allocated again after the lookup (its gen differs from the one the lookup
saw) steps nothing. An allocation at the end of the p2 cycle itself leaves spec at 1,023 and seq as
the step set it.

A count of 1,023 is unknown. An unknown count stays unknown when it is incremented, so a count
becomes known only from an exit, applied at p2 or by a repair. spec is never loaded from cmt,
because cmt lacks the executions of older blocks that have not been trained yet and, out of
sync, the executions lost to training. A count that saturates reads as unknown as well, and an
entry whose loop runs more than 1,023 executions is invalidated by training.

A 10-bit block sequence number, reset to 0, increments at the end of every cycle in which
``lv_hist_shift_p2`` is not 0. Every entry keeps the sequence number of its last speculative
step (``seq``, reset to 0), which a step at p2 sets to the sequence number before the increment.

The checkpoint carries one loop field of 28 bits, laid out below. The tracked entry is the entry
hit by the p2 block (its lower hitting slot) or, without a hit, the entry that the tracking
register names. Its spec and gen are those that the lookup saw, in p1 for a hit and in p2
otherwise, so the field restores the tracked entry as it stood before the p2 block.

=======  =====================================================================
Bits     Content
=======  =====================================================================
27:23    Tracked entry
22       The p2 block hits the tracked entry
21       Its slot
20:11    spec of the tracked entry before the p2 block
10       gen of the tracked entry
9:0      Sequence number before the p2 block (*S*)
=======  =====================================================================

The tracking register names the most recently hit entry. It is set by every p2 block with a
hitting slot within the shifted bits and loaded from the checkpoint by a repair, and a committed
restore leaves it as it is. It resets to entry 0.

A repair (``lv_hist_fix_valid``) makes the changes below, in this order.

* Every entry whose seq minus *S*, modulo 1,024, is below 512 was stepped by the repaired block
  or a younger one. It sets spec to 1,023 and seq to *S* - 1. An entry whose seq equals *S* was
  last stepped by the repaired block itself. When ``lv_hist_fix_shift`` is above its slot and the
  bit of ``lv_hist_fix_bits`` at its slot equals its ``dir`` (an exit), it sets spec to 0 and seq
  to *S* instead. Slot and ``dir`` are taken as they stand at the start of the cycle.
* When bit 10 equals the tracked entry's gen at the start of the cycle, the tracked entry loads
  spec from bits 20:11 and sets seq to *S* - 1. A field whose gen differs was taken before the
  entry was allocated again, and the entry keeps the result of the first rule. When bit 22 is set
  and ``lv_hist_fix_shift`` is above the slot in bit 21, the bit of ``lv_hist_fix_bits`` at that
  slot position is then applied as at p2, with ``dir`` as it stood at the start of the cycle, and
  seq is set to *S*.
* The sequence number becomes *S*, plus one when ``lv_hist_fix_shift`` is not 0.

The repair also checks the loop direction of the tracked entry. When bit 10 equals its gen, bit
22 is set, ``lv_hist_fix_shift`` is above the slot in bit 21, the entry has conf 3 at the start
of the cycle and bits 20:11 hold a known count, the loop direction is computed from that count
with trip and ``dir`` as they stand at the start of the cycle. When it differs from the repaired
bit, conf is set to 0, after the training update of the same cycle. The entry is then retrained,
even where the training of the mispredicted execution is lost.

An allocation in the cycle of a repair sets spec of the new entry to 1,023 after these changes.

A committed restore (``lv_hist_cmt_restore``) sets spec of every entry to 1,023 and leaves the
sequence numbers as they are. A repair in the cycle of a committed restore is not applied, so it
changes neither the sequence numbers nor the tracking register.

Training
--------

Every accepted update trains the loop predictor in the same cycle. When ``lv_bpd_upd_lost`` is
set, every entry first clears sync, because executions older than the block were lost to
training. The entry search is repeated on ``lv_bpd_upd_pc``, before any change of this update.
Slot 0 is trained before slot 1, each with outcome *t* and hitting entry *e*, and with n = cmt + 1.

* When the slot's meta-data says that the loop direction was used (bit 17) and that direction
  (bit 18) differs from *t*, the entry is invalidated, whatever its sync.
* Otherwise, when sync is clear, an exit (*t* equals ``dir``) sets cmt to 0 and sets sync. An
  iteration sets cmt to n, unless n is 1,023, which invalidates the entry. Trip, conf and ``dir``
  are kept.
* Otherwise, when conf is 3 and the loop direction computed from cmt (``dir`` when n equals trip,
  its opposite otherwise) differs from *t*, the entry is invalidated.
* Otherwise, when *t* equals ``dir`` (an exit), cmt is set to 0. If n is 1, two exits came in a
  row, which means that the entry was allocated with the body direction: ``dir`` is inverted,
  cmt is set to 1 (this execution is the first iteration in the new direction), trip and conf
  are set to 0, and, as at an allocation, gen is inverted and spec set to 1,023 after any step or
  repair of the same cycle, so that no count taken under the old ``dir`` is loaded again.
  Otherwise, if n equals trip, conf increments (saturating at 3) and age is set to 7, and if not,
  trip is set to n and conf to 0.
* Otherwise (an iteration), cmt is set to n, unless n is 1,023, which invalidates the entry.

Then at most one entry is allocated. A slot asks for an entry when it is conditional in the
update, no entry hit it in the search before this update's changes, and its tagged direction
(meta-data bit 16 of the slot) differs from *t*. Only the lowest such slot is allocated. The
victim is taken from the entries as the training of this update left them, as the lowest
invalid entry, or else the lowest entry with age 0. An entry that this update has just
invalidated can therefore be the victim, but the slot that hit it does not ask for an entry.
Without a victim the age of every valid entry, again after the training, decrements by one
(saturating at 0) and nothing is allocated. A new entry is valid, takes tag PC bits 14:1 and the
slot, sets dir to *t*, trip, conf and cmt to 0, spec to 1,023, age to 7 and sync to 1, and
sets gen to the inverse of its value at the start of the cycle, so that an entry inverted and
allocated by one update has gen inverted once. Its seq keeps its value.

Module ports
------------

The loop predictor is the module ``lv_bpd_loop``. Its ports are listed below with the
``lv_bpd`` signals that drive them, and each port has the meaning of that signal in this
chapter. The block in p2 is always the block that was in p1 in the cycle before. A block that
the FTQ drops shifts no bits, so the module needs no valid of its own.

===================  =========  =====  ============================================================
Port                 Direction  Width  Description
===================  =========  =====  ============================================================
lv_tag_p1            in         14     PC bits 14:1 of the p1 block
lv_use_p1            out        2      The slot hits an entry with conf 3 and a known count
lv_pdir_p1           out        2      Loop direction of the slot, valid where the slot hits
lv_ckpt_p2           out        28     Loop field of the checkpoint of the p2 block
lv_hist_shift_p2     in         2      ``lv_hist_shift_p2``
lv_hist_bits_p2      in         2      ``lv_hist_bits_p2``
lv_fix_valid         in         1      ``lv_hist_fix_valid``
lv_fix_ckpt          in         28     Loop field of ``lv_hist_fix_state``
lv_fix_shift         in         2      ``lv_hist_fix_shift``
lv_fix_bits          in         3      ``lv_hist_fix_bits``
lv_cmt_restore       in         1      ``lv_hist_cmt_restore``
lv_upd_valid         in         1      ``lv_bpd_upd_valid`` with ``lv_bpd_upd_ready`` (an accepted
                                       update)
lv_upd_tag           in         14     Bits 14:1 of ``lv_bpd_upd_pc``
lv_upd_cond          in         2      ``lv_bpd_upd_cond``
lv_upd_taken         in         2      ``lv_bpd_upd_taken``
lv_upd_tage_dir      in         2      Tagged direction of each slot (meta-data bit 16 of the slot)
lv_upd_loop_use      in         2      Loop direction used for the slot (meta-data bit 17 of the slot)
lv_upd_loop_dir      in         2      Loop direction of the slot (meta-data bit 18 of the slot)
lv_upd_lost          in         1      ``lv_bpd_upd_lost``
===================  =========  =====  ============================================================

In a cycle with ``lv_fix_valid`` or ``lv_cmt_restore`` the repair or restore takes the place of
the p2 step, and the p1 outputs are not used, because the FTQ drops the p1 and p2 blocks of
that cycle.

Meta-data
=========

The meta-data of a block is laid out as below. Slot fields are 32 bits wide.

=========  ==============================================================
Bits       Content
=========  ==============================================================
11:0       Bimodal set index
15:12      Both bimodal counters as read (slot 0 in bits 13:12)
95:16      index(k) of component *k* at bit 16 + 10 *k*
191:96     tag(k) of component *k* at bit 96 + 12 *k*
223:192    Slot 0 field
255:224    Slot 1 field
=========  ==============================================================

A slot field holds the fields below.

======  ================================================================
Bits    Content
======  ================================================================
3:0     Provider, 0 for none, *k* + 1 for component *k*
6:4     Provider counter as read
7       Alternate direction
15:8    Useful bit of component *k* for this slot at bit 8 + *k*, as read
16      Tagged direction
17      Loop predictor confident, its direction was used
18      Loop direction
31:19   Zero
======  ================================================================

Training
========

Update rules
------------

Only conditional slots that retired on the true path are trained. A guard trains like any other
conditional branch, with its resolved direction, because its meta-data holds the direction that
the predictor gave it in p2 before predication overrode it. A conditional branch on the false
path of a region trains nothing, because its retired direction is not an outcome of the program.
Its bit of ``lv_bpd_upd_cond`` is clear, and a block whose conditional slots all retired on the
false path gets no update.

An update is accepted when ``lv_bpd_upd_ready`` is high. Each conditional slot *s*
(``lv_bpd_upd_cond[s]``) with outcome *t* is handled from its meta-data field, slot 0 first, with
provider *p* (-1 for none), counter *c*, alternate direction *a*, provider direction *d* and
tagged direction *g*.

* With a provider, its counter becomes c + 1 when *t* is taken and c - 1 otherwise, saturating at
  3 and -4. When *d* differs from *a*, its useful bit is set if *d* equals *t* and cleared otherwise.
* With a provider that is new (counter 0 or -1 and useful bit clear) and *d* different from *a*,
  the use-alternate counter increments when *a* equals *t* and decrements otherwise, saturating
  at 15 and 0.
* Bimodal counter *s* increments when *t* is taken and decrements otherwise, saturating at 3 and
  0. It is updated with or without a provider, because the bimodal direction is also the quick
  prediction of p1, with which fetch reads a block before p2 has decided on it.
* When *g* differs from *t* and *p* is below ``TAGE_NUM`` - 1, an entry is allocated.

Allocation
----------

The candidates are the components above *p* whose useful bit for slot *s* in the meta-data is
clear. With at least one candidate, the lowest candidate is chosen, and when bit *s* of the LFSR is
set and a second candidate exists, the second lowest is chosen as well. Each chosen component *j*
writes slot *s* of set index(j) with tag(j) and a counter of 0 when *t* is taken and -1
otherwise. Its useful bit is already clear and is not written.

Without a candidate, the useful bit of slot *s* of every component above *p* is cleared.

The LFSR is 16 bits wide with polynomial x\ :sup:`16` + x\ :sup:`14` + x\ :sup:`13` + x\ :sup:`11`
+ 1, shifting left with the feedback bit 15 ^ 13 ^ 12 ^ 10 entering bit 0. It is reset to 16'hACE1
and advances once with every accepted update. An update uses the value before its own advance.

Writes
------

The writes of one update are gathered by RAM. A RAM is written only if the new word differs from
the word in the meta-data, which for a useful RAM is the bits of both slots. The bimodal word
keeps the counter of a slot that is not updated as read.

* Bimodal: set index, both counters.
* Entry RAM *s* of component *k*: set index(k), tag(k) and the new counter. It is written for a
  provider whose counter changes and for an allocation.
* Useful RAM of component *k*: set index(k), both bits from the meta-data with the changes of
  both slots applied.

A write is based on the state captured in p2, so a second update of the same set in flight can
undo the first. This is accepted.

Write queues
------------

The bimodal table and every tagged component have a write queue of four entries. A tagged queue
entry holds the set, one write enable for each of the three RAMs and their words, so the three
RAMs of a component are written in the same cycle. Every queue with a pending write writes its
oldest entry in each cycle without ``lv_bp_valid_p0``. ``lv_bpd_upd_ready`` is low while any
queue is full. ``lv_bpd_steal_p0`` is high while any queue is full, except in the two cycles
after a cycle with ``lv_flush_all``, which belong to the redirect target, and during the sweep
that follows reset. Both come from registered state only. The FTQ holds training in the cycle of
a full flush and the next cycle.

Periodic reset of the useful bits
---------------------------------

An 18-bit counter, reset to 0, increments with every accepted update that has a conditional slot.
When it wraps to 0 a sweep starts unless one is running. The sweep writes 0 to the useful RAM of
every component at one set per cycle, from set 0 to set 1023, in every cycle without
``lv_bp_valid_p0`` in which no write queue holds an entry.

A sweep also starts at reset. ``lv_bpd_steal_p0`` stays high until it ends, which takes 1,024
cycles, so that no lookup reads a useful bit that was never written. The useful RAMs are
small enough to be built from flops, which hold no defined value at power-up.

Use-alternate counter and LFSR
------------------------------

Both are flops, changed only by accepted updates as given above.

Histories
=========

Global history
--------------

The global history is a circular buffer of 2,048 bits with an 11-bit pointer. A shift writes the
new bit at the pointer minus one and then decrements the pointer, so the bit of age *a* (0 for
the newest) is at the pointer plus *a*. Bits shifted in one cycle are taken in order from bit 0.

The pointer moves at the end of the update cycle, but its bits are written into the buffer at the
end of the next cycle, from a register that holds their count, position and values. This keeps
the late shift count and repair out of the write decode of the 2,048 bits. Until the write, the
registered bits are the newest of the state (ages 0 to the count minus one) and every read of
the newest bits takes them from the register.

Each tagged component *k* keeps three folded copies of widths 10 (index), 12 and 11 (tags). Bit
*i* of a copy of width *W* is the XOR of every history bit of age *a* below *L(k)* with
*a* mod *W* = *i*. A shift rotates the copy left by one, XORs the new bit into bit 0 and XORs the
bit that leaves the window (age *L(k)* - 1 before the shift) into bit *L(k)* mod *W*.

The shifted copy is computed twice, from the speculative copy with the p2 shift and from the
checkpointed copy with the repair shift, and ``lv_hist_fix_valid`` selects between them at the
register. Each computes the copies for zero to three shifts and the shift count picks one, so
neither the repair valid nor a shift count lies in front of the XOR steps or the buffer reads.
For the p2 shift the bits that leave the window are read from the rotated buffer of the full
fold. For a repair they come with the checkpoint, which holds the three bits at ages *L(k)* - 1
to *L(k)* - 3 of every component, so a repair reads no buffer bit.

The path history is 16 bits. A taken block with target *T* rotates it left by one and XORs in
*T* bits 16:1.

Checkpoint
----------

``lv_bpd_hist_p2`` is the current speculative state, which is the state before the block in p2
because p2 updates it at the end of the cycle. Its 343 bits are laid out as below.

==========  ====================================================================
Bits        Content
==========  ====================================================================
342:319     Leaving bits. Component *k* takes bits 319 + 3 *k* to 321 + 3 *k*,
            the bit of age *L(k)* - 1 - *s* in bit 319 + 3 *k* + *s*
318:291     Loop field
290:280     Pointer
279:264     Path history
263:0       Folded copies. Component *k* takes 33 bits from bit 33 *k*, with the
            index copy in the low 10 bits, then the 12-bit and the 11-bit tag copies
==========  ====================================================================

The other history bits are not in the checkpoint. A restore is exact while fewer than
1,408 bits (2,048 minus 640) have been shifted since the checkpoint was taken. With 320
micro-ops in the back end and 48 blocks of two slots in the FTQ at most about 416 bits can be
shifted, so every repair is exact.

Update, repair and restore
--------------------------

Every cycle applies exactly one of the cases below, in priority order.

=============================  ==================================================================
Case                           Effect at the clock edge
=============================  ==================================================================
Cycle after                    Buffer, pointer and path history are loaded from the committed
``lv_hist_cmt_restore``        copy, including the retirements of the restore cycle. The folded
                               copies are recomputed from the buffer in the next cycle
Second cycle after             Folded copies are recomputed in full, nothing else changes
``lv_hist_cmt_restore``
``lv_hist_fix_valid``          Pointer, path and folded copies are loaded from
                               ``lv_hist_fix_state``, then ``lv_hist_fix_shift`` bits and the
                               path update are applied
Otherwise                      ``lv_hist_shift_p2`` bits and the path update are applied
=============================  ==================================================================

The FTQ neither shifts nor repairs in the two cycles after a back-end redirect, because the
redirect empties p1, p2 and f2 and the back end holds no micro-op to resolve. A repair can come
in the cycle of ``lv_hist_cmt_restore`` itself, and the restore in the next cycle overwrites it.

The committed copy has its own 2,048-bit buffer, pointer and path history. The retirement inputs
(``lv_hist_cmt_br``, ``lv_hist_cmt_taken`` and bits 16:1 of each ``lv_hist_cmt_tgt``) and
``lv_hist_cmt_restore`` pass through a register stage on entry. In each cycle the six registered
slots are applied in order. A slot with ``lv_hist_cmt_br`` shifts in ``lv_hist_cmt_taken``, and
a slot with ``lv_hist_cmt_taken`` updates the path with its target bits. The committed copy
therefore takes the retirements of a cycle at the end of the next cycle. A restore reads it with
the registered slots applied, and is delayed by the same cycle, so it includes every retirement
up to and including the cycle of the back-end redirect.

Observation point
=================

The signals below are internal to ``lv_bpd`` (``u_bpd`` in ``lv_fe_top``) and show every table
write in the cycle it reaches the RAM, so that a bound module can compare them with a reference
model. Vectors are indexed by component *k* and slot *s*.

=========================  ===========  ====================================================
Signal                     Width        Content
=========================  ===========  ====================================================
lv_obs_bim_we              1            Bimodal write this cycle
lv_obs_bim_set             12           Its set
lv_obs_bim_data            4            Both counters
lv_obs_tage_we             16           Entry RAM write, bit 2 *k* + *s*
lv_obs_tage_set            80           Set of component *k* at bit 10 *k*
lv_obs_tage_data           240          Word of entry RAM (*k*, *s*) at bit 15 (2 *k* + *s*)
lv_obs_u_we                8            Useful RAM write of component *k*
lv_obs_u_data              16           Its word at bit 2 *k*
lv_obs_sweep               1            The useful writes of this cycle belong to the sweep
lv_use_alt_q               4            Use-alternate counter
lv_lfsr_q                  16           LFSR
=========================  ===========  ====================================================

The loop predictor is in flops and is observed whole in ``u_bpd.u_loop``. Its fields are packed
vectors with entry *e* at the field width times *e*: ``lv_loop_valid_q``, ``lv_loop_tag_q``,
``lv_loop_slot_q``, ``lv_loop_dir_q``, ``lv_loop_trip_q``, ``lv_loop_spec_q``,
``lv_loop_cmt_q``, ``lv_loop_conf_q``, ``lv_loop_age_q``, ``lv_loop_sync_q``,
``lv_loop_gen_q`` and ``lv_loop_seq_q``, with the block
sequence number in ``lv_seq_q``. Training changes the committed fields at the clock edge that
accepts the update.

Accuracy
========

The accuracy targets of the test plan are measured by the testbench over the conditional
branches that retire after the warm-up window of each kernel (Livingston-FE Test Programs,
section Target kernels). ``kern_bp_corr`` meets its bound, and ``kern_bp_periodic`` does not. The
figures are listed with the other measured results in the README, section Measured results.

``make measure-bp`` runs both kernels again with a probe bound into the top level
(``dv/scripts/bp_probe.sv``) and sorts their mispredictions by branch and by cause with
``dv/scripts/bp_causes.py``. The probe sees only the blocks that are trained, takes the direction
of each slot as the block left p2 and counts a slot as mispredicted when that direction differs
from the retired one. Branches without a BTB slot, blocks without a training-queue entry and
later predecode rewrites are not seen, so its totals differ from the measured figures, and the
split by cause is an estimate. Each mispredicted slot is given the first cause below that
applies.

==========  ===========================================================================
Cause       Condition
==========  ===========================================================================
p1 kept     The block kept its p1 direction after a full flush, and the final one was
            right
Training    An older instance of the branch that resolved the same way read the same
            table entry, and its update was written only after this instance's p2 cycle
Loop        The loop predictor gave the direction
Warm-up     No tagged component hit, or the provider was a new entry (weak counter,
            useful bit clear)
History     The provider was the longest component in use
Aliasing    Any other wrong provider
==========  ===========================================================================

The following table gives the mispredicted slots that the probe counts in the measured windows.

==========  =====  =======  ========  ====  =======  ======
Kernel      Slots  p1 kept  Training  Loop  Warm-up  Others
==========  =====  =======  ========  ====  =======  ======
Periodic    317    0        8         0     230      79
Correlated  279    0        0         4     138      137
==========  =====  =======  ========  ====  =======  ======

In ``kern_bp_periodic`` no branch gives more than 19 slots, and 230 of the 317 slots are warm-up
(no tagged hit, or a new provider). In ``kern_bp_corr`` the random branch (0x80000408) gives about
two thirds, which the bound allows for, and the correlated branch (0x8000041A) most of the rest.

``kern_bp_periodic`` stays above its bound with the measures of the shipped build, which are the p2
direction applied to every block (lv_ftq Fetch Target Queue Datasheet, section Overrides) and the
second allocation on half of the allocating updates. A build that allocates a second entry on every
allocating update gives 45.3 for ``kern_bp_periodic`` and 4.8 for ``kern_bp_corr``, more than the
shipped build, and leaves the LFSR without a use. Training at retirement from the counter values
read at prediction, and the history and index hashing behind the aliasing, are not changed.

Reset
=====

``rst_n`` clears both history buffers, pointers, path histories and folded copies, the
registered restore and retirement valids (the registered targets are not reset), the refold
flag, the write queue pointers, every loop entry, the tracked-entry register, the block sequence
number and the update counter. It sets the use-alternate counter to 8 and the LFSR to 16'hACE1,
and starts the sweep at set 0. RAM contents and write queue data are not reset.

Limitations
===========

The index of a block is hashed from a history that does not contain the blocks in p1 and p2, so
after a redirect the same branch can be looked up with up to three different histories.

The blocks that start in p0 in the two cycles after a back-end redirect are indexed with the
folded copies and path history from before the restore. Their checkpoints in p2 are taken after
the refold and are exact.

Only the tracked loop entry is repaired exactly. Every other entry that a repair or a committed
restore reaches loses its count, unless the repaired block itself exits its loop, so its loop is
predicted by the tagged components until the next exit, which can cost one misprediction there.
An entry allocated twice while a checkpoint that names it is in flight has its first gen again,
and a repair to that checkpoint loads it. The meta-data of an update names no entry, so a wrong
use of an entry that was replaced by one with the same tag and slot before the update arrived
invalidates the new entry.

A lost branch clears sync of every entry, because the flag does not say which loop lost it.
While branches are lost in every visit of a loop, its entry learns no trip count. A confident
entry still predicts from a known count, and a wrong use of its direction invalidates it, or,
where the training of that execution is lost, the repair clears its conf. A back-end redirect in
every visit of a loop leaves its count unknown from the redirect to its next exit, and the
redirect drops the training of the blocks that retired just before it. Such a loop is predicted
by the tagged components alone, which can miss a trip count that changed (``kern_loop_trap40``,
README known issues).

The loop predictor takes bit *s* of ``lv_hist_bits_p2`` and ``lv_hist_fix_bits`` as the
direction of slot *s*. A predicated guard in slot 0 shifts no bit, so the bit of slot 1 arrives
as bit 0, and a loop entry of either slot in such a block is stepped wrongly. Its wrong use then
invalidates it.

A loop of trip 1 is never learned. A visit of one execution inverts ``dir`` of an entry that is
not yet confident, which costs two more visits of learning.

A branch behind slow loads can take many instances to learn, because each step of its training
waits for the retirement of an instance that was fetched after the previous step. A taken branch
without a slot is first only inserted into the main BTB, and its direction is trained from the
next retired instance that had the slot. The bimodal counter is written from the value read at
prediction, so all instances fetched before a write carry the same count and together move it by
one step. The start of the block that holds a branch depends on the redirect before it, so the
same branch is learned separately in each such block.

In ``kern_throttle`` the loop back edge at 0x80000492 is mispredicted on 83 of its 1,500
instances, 81 of them between cycles 2,771 and 4,323, and the back edge at 0x800004F8 on 36
instances between cycles 224,301 and 227,341. The counts are taken from the resolutions that
``make sim TEST=kern_throttle PLUSARGS="+trace_start=1 +trace_end=500000"`` prints. Both loops
run once, so this is a cost of warm-up only. Each back edge resolves a few cycles after dispatch
and flushes, while the pointer chase retires about one iteration every 100 cycles.
