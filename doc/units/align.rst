================================
lv_align Aligner Datasheet
================================

.. sectnum::

Design
======

The aligner takes one 32-byte fetch block a cycle from the instruction cache, finds the
instructions in it, expands compressed instructions, checks the block against its prediction and
writes up to 16 instructions into the instruction buffer. Decode reads up to six instructions a
cycle from the buffer. The block information that the FTQ presents for the cache's f1 block is
registered together with the bytes, so f2 works only from registered state.

The unit is split into six modules.

=============  ==================================================================
Module         Contents
=============  ==================================================================
lv_align       f2 block register, straddle and fault state, fetch handshake
lv_align_f2    Instruction starts, kept range, faults, predecode check, write data
lv_align_rvc   RV64C expansion of one halfword
lv_align_pd    Control-flow type and direct offset of one instruction
lv_align_ib    Instruction buffer, banked write and decode group select
lv_align_rgn   Region fields of each instruction and jumper adoption
=============  ==================================================================

Ports
=====

The ports are those of ``lv_align`` in ``lv_fe_top``. Widths are those of the shipped build.

======================  =========  =====  ===========================================================
Port                    Direction  Width  Description
======================  =========  =====  ===========================================================
clk                     in         1      Clock
rst_n                   in         1      Asynchronous reset, active low
lv_flush_all            in         1      Empties f2, the straddle state and the buffer at the edge
lv_flush_mask           in         48     Partial flush by FTQ index, drops the f1 block it names
lv_ic_valid_f1          in         1      The cache offers a block
lv_ic_ready_f1          out        1      Out of reset, room for the f2 block and one more block
lv_ic_pc_f1             in         64     Block start PC, halfword aligned
lv_ic_idx_f1            in         6      FTQ index of the block
lv_ic_data_f1           in         256    Byte *i* is the byte at PC + *i*
lv_ic_flt_f1            in         2      Fault of the block (LV_FLT_*)
lv_ic_flt_hw_f1         in         4      First halfword affected by the fault
lv_al_take_f1           out        1      The block moves into f2
lv_al_idx_f1            out        6      FTQ index whose block information is read
lv_fbi_end_f1           in         5      Predicted end, in halfwords from the block start
lv_fbi_taken_f1         in         1      The block ends in a predicted-taken slot
lv_fbi_tslot_f1         in         1      Slot that ends the block
lv_fbi_target_f1        in         64     Predicted target of that slot
lv_fbi_slot_f1          in         18     Two slot descriptors (LV_SI_*)
lv_drop_f2              in         1      Withdraw the f2 block of this cycle in the next cycle
lv_fix_valid_p2         in         1      p2 change of a block already taken from the cache
lv_fix_idx_p2           in         6      FTQ index of that block
lv_fix_end_p2           in         5      New end, halfwords from the block start
lv_fix_taken_p2         in         1      The block ends taken at its new end
lv_fix_target_p2        in         64     Next PC after the block
lv_rgn_valid_f1         in         1      The f1 block lies in a predicated region or opens one
lv_rgn_entry_f1         in         5      Predication-table entry of the region
lv_rgn_guard_f1         in         1      The block holds the guard
lv_rgn_goff_f1          in         4      Halfword offset of the guard
lv_rgn_jumper_f1        in         1      The block holds a jumper chosen in p2
lv_rgn_joff_f1          in         4      Halfword offset of the jumper
lv_rgn_adopt_f1         in         1      A jump to the reconvergence point may be adopted
lv_rgn_adopt_lo_f1      in         5      Lowest halfword offset of an adopted jump
lv_rgn_adopt_hi_f1      in         5      Halfword offset below which a jump can be adopted
lv_rgn_reconv_f1        in         64     Reconvergence PC of the region
lv_rgn_target_f1        in         64     Taken target of the guard
lv_rgn_gpc_f1           in         64     Guard PC
lv_rgn_type3_f1         in         1      The region is of type 3
lv_rgn_grvc_f1          in         1      The guard is 16 bits long
lv_pd_valid_f2          out        1      Predecode redirect, registered after the check
lv_pd_idx_f2            out        6      FTQ index of the last instruction kept
lv_pd_off_f2            out        4      Its halfword offset in that block
lv_pd_rvc_f2            out        1      Its length is one halfword
lv_pd_cfi_f2            out        3      Its control-flow type, NONE when fetch continues after it
lv_pd_target_f2         out        64     Next fetch PC
lv_pd_jumper_f2         out        1      The reported jump is adopted as the jumper
lv_ib_valid             out        6      Slot holds an instruction, contiguous from slot 0
lv_ib_ready             in         1      Decode takes the whole group
lv_ib_pc                out        6x64   PC of the instruction
lv_ib_insn              out        6x32   Instruction word, compressed forms expanded
lv_ib_rvc               out        6      The instruction is 16 bits long
lv_ib_ftq_idx           out        6x6    FTQ index of its block
lv_ib_blk_end           out        6      Last instruction of its block
lv_ib_pred_taken        out        6      Fetch went to lv_ib_pred_target after it
lv_ib_pred_target       out        6x64   Next PC used by fetch, zero when not taken
lv_ib_br_slot           out        6x2    Slot that predicted it, LV_SLOT_NONE when none
lv_ib_flt               out        6x2    Fetch fault of the instruction
lv_ib_tval              out        6x64   Faulting address, zero without a fault
lv_ib_rgn_valid         out        6      The instruction's block lies in a region
lv_ib_rgn_entry         out        6x5    Predication-table entry of the region
lv_ib_rgn_guard         out        6      The instruction is the guard
lv_ib_rgn_jumper        out        6      The instruction is the jumper
lv_pred_rd_entry_ib     out        5      Predication-table entry of the first guard in the buffer,
                                          registered (section Instruction buffer)
======================  =========  =====  ===========================================================

Timing
======

A block moves from f1 into f2 when ``lv_al_take_f1`` is high, which is
``lv_ic_valid_f1 && lv_ic_ready_f1 && !lv_flush_all``. In f2 the block is predecoded, checked and
written into the buffer at the end of the cycle.

Only the f2 valid bit, the FTQ index and the join flag wait for ``lv_al_take_f1``. The bytes, the
block information and the region fields are loaded in every cycle in which ``lv_ic_ready_f1`` is
high. The take depends on the squash of the f1 block by the redirect of the f2 block, which
arrives late in the cycle, while the ready is registered state. A block loaded without a take
is never used, because f2 is then not valid, and the redirect fields are zero while f2 is not
valid. In the next cycle (ib) its first instructions can
already be in the decode group, because the group is a multiplexer of registered buffer entries.
The redirect budget therefore sees f2 in cycle 3 and ib in cycle 4, with no bypass around the
buffer.

``lv_ic_ready_f1`` is computed from registered state only and never from ``lv_ic_valid_f1``. It is
high when

    count + bound + 16 <= 48

where count is the number of buffered instructions and bound is the predicted end of the f2 block
(at most 16), or 0 when f2 holds no live block. The buffer therefore can never overflow. f2 never
stalls, so a block in f2 always leaves it after one cycle.

When the f2 block fails the predecode check, the block that is in f1 in the same cycle is
younger, and the aligner does not register it, even if ``lv_al_take_f1`` is high. The report
leaves on ``lv_pd_*_f2`` from registers in the next cycle, in which f2 is empty and the FTQ's
partial flush drops the younger block then in f1 (section Predecode check).

The cache drops the entries of a partial flush one cycle after ``lv_flush_mask``, so it can still
offer a block whose index bit is set in the cycle of the mask. Such a block is taken as usual
(``lv_al_take_f1`` stays independent of the mask) but f2 does not become valid. Only the f2
valid bit and the valid bit of the record of the block before (section Rest of a block with a
taken straddler) see the mask, each through a read of one bit by ``lv_ic_idx_f1``, ``lv_idx_f2``
or the recorded index. The FTQ can therefore see a take of an entry that it drops in the same
cycle, which only sets the entry's information flag until the entry is allocated again.

Instruction boundaries
======================

Halfword positions 0 to 15 of the block are predecoded in parallel. The first instruction starts
at halfword 0, or at halfword 1 when a straddling instruction of the previous block is joined
(section 5). Each later start follows from the length of the instruction before it, given by its
low two bits. To keep this chain short, each group of four positions computes its starts for
both states of its first position (a start or the second half of an instruction), and the group
entries then select among them, one select per group.

An instruction is kept when its first halfword lies below both the predicted end
(``lv_fbi_end_f1``, or the p2 end for a block taken in its p2 cycle as section p2 change of a
fetched block gives) and the end of the page. The page limit is 16 halfwords, or fewer when the
page ends inside the block. Halfwords at or beyond the page limit are never used, because the
cache returns bytes of the wrong page there.

Straddling instructions
=======================

A 32-bit instruction whose first halfword is the last halfword before the page limit has its
second half in the next block. It is held in the straddle register with its PC, first halfword,
FTQ index and offset instead of being written. The next processed block joins it when its start
PC is exactly the held PC plus 2. The joined instruction is written first, with the FTQ index,
offset and block end of its own (older) block, and the new block is then scanned from halfword 1.
A held instruction that meets a block at any other PC is dropped.

A slot on a straddling instruction can not be checked in its own block. A 32-bit slot is kept
with the held instruction and checked against its type after the join, whether it is predicted
taken or not. A compressed slot is cut at once, as the table shows, so that the FTQ fetches the
sequential block next.

=============================================  ===========================================
Straddling instruction in block A              Action in A's f2 cycle
=============================================  ===========================================
No slot on it, A not predicted taken           Held
Not-taken slot marked 32 bits                  Held, slot checked after the join
Taken slot marked 32 bits                      Held with its slot and direction, joined
                                               with the rest of A (below)
Slot marked compressed                         Redirect, instruction held
=============================================  ===========================================

The redirect for a held instruction reports its offset with ``lv_pd_rvc_f2`` high, type NONE and
target PC + 2. The block then ends at the page or block limit and the next fetch starts at the
second half.

Rest of a block with a taken straddler
--------------------------------------

A taken 32-bit slot on the last halfword before the page limit ends the block one halfword past
the bytes that the cache returns, at halfword 17 for a block of 16 halfwords or at the page limit
plus one for a block that the page cuts short. The FTQ therefore fetches the 32 bytes that start
at the page limit (the block start plus 32, or the page end) under the same FTQ index, right
after the block (the FTQ datasheet, section Fetch and prefetch). The aligner recognises this
rest because it repeats the FTQ index of the block before it, starts at that block's end, and
follows either a part of 16 halfwords (PC bits 4:1 equal) or a block that ends at the page end
(PC bits 4:1 zero). The last rule is needed because the second part of a block that a cache miss
splits at a line end also repeats the index and starts where the first part ends, and that part
must never be dropped.

The block before is recorded from every f2 block with its FTQ index, its end and the PC bits 4:1
that its rest must have. An
f2 block whose index bit is set in ``lv_flush_mask`` in its f2 cycle is dropped and leaves the
record invalid, which covers a redirect that the block raises for an older joined instruction
and a withdrawal. A mask that names the recorded index clears the record, because the FTQ
allocates that index again to another block.

The rest is joined with the held instruction and keeps nothing else. Its own block information,
which is that of the older block, is replaced by an end of 1 and no slots. The joined instruction
keeps its FTQ index, offset and slot, and it is written as predicted taken with the older
block's target when it still has the slot's type. A direct jump or branch whose encoded target
differs is reported as in section 8, with the FTQ index and offset of the older block. The rest
is translated like any fetch, so a fault on the next page applies to the joined instruction as
section 9 gives, and the trap is taken only when that instruction is on the true path.

A straddling guard that predication forced is held with its guard flag, taken from the block's
region fields when the held offset equals the guard offset. The flag is set on the joined
instruction unless the join reports a problem at it, and the joined instruction keeps the region
fields of the block that completes it, which name the same entry. A cut for a held taken
straddler clears the flag.

The FTQ decides on the rest when it fetches the block, from the prediction that p1 may still
rewrite. Two cases therefore need the aligner's own check.

=============================================  ===========================================
Case                                           Action
=============================================  ===========================================
A rest follows a block that holds no taken     The rest is dropped before f2
straddler
A held taken straddler meets any other block   Redirect for the held instruction as for a
                                               cut, the block is dropped and the
                                               instruction stays held without its slot
=============================================  ===========================================

RVC expansion
=============

Every compressed form of RV64C is expanded to its 32-bit equivalent, including the floating-point
loads and stores, C.ADDIW, C.ADDI16SP, C.LUI, C.ADDI4SPN, C.JR, C.JALR, C.EBREAK and the hint
encodings (for example C.NOP with a non-zero immediate, C.LI with rd = x0, and shifts by zero,
which expand with a shift amount of 0). The encodings below are reserved. They are passed on as
the halfword zero-extended to 32 bits with the compressed flag set, so decode makes them illegal
with the original bits as tval.

================================  ===============================
Reserved encoding                 Condition
================================  ===============================
All-zero halfword, C.ADDI4SPN     Immediate zero
Quadrant 0, funct3 100            Always
C.ADDIW                           rd = x0
C.ADDI16SP, C.LUI                 Immediate zero
C.SUBW, C.ADDW group              Bit 12 set, bits 6:5 = 10 or 11
C.LWSP, C.LDSP                    rd = x0
C.JR                              rs1 = x0
================================  ===============================

Control-flow types
==================

The type of each instruction is taken from its 32-bit form. x1 and x5 are the link registers.

================  ==================================================
Type              Instruction
================  ==================================================
LV_CFI_BR         Conditional branch
LV_CFI_JAL        JAL, rd not a link register
LV_CFI_CALL       JAL, rd a link register
LV_CFI_ICALL      JALR, rd a link register, rs1 not or the same
LV_CFI_RET        JALR, rs1 a link register, rd not
LV_CFI_SWAP       JALR, rd and rs1 different link registers
LV_CFI_JALR       Any other JALR
================  ==================================================

A conditional branch and every JALR form need a checkpoint in decode. The buffer marks them for
the group rule of section 10.

Predecode check
===============

A slot is checked when it is valid, its offset lies below the predicted end and the page limit,
and it lies before the first faulting instruction. It matches an instruction when an instruction
of the block starts at its offset with the same type and the same length. Matching slots give the
instruction its ``lv_ib_br_slot``, and the slot that ends a predicted-taken block gives it
``lv_ib_pred_taken`` and ``lv_ib_pred_target``.

Each kept instruction before the first fault is checked for the problems below.

================================================  =========================================
Problem                                           Instruction reported
================================================  =========================================
JAL not matched by the slot that ends the block   The jump
Taken slot on a JAL or branch with wrong target   That instruction
Checked slot that matches no instruction          The one starting at or covering the slot
32-bit instruction ending past the predicted end  That instruction
Joined instruction, held slot of another type     The joined instruction
Joined instruction, new block keeps none          The joined instruction
Straddling instruction cut (section 5)            The straddling instruction
================================================  =========================================

The 32-bit case applies only when both halves lie in the block.

The first instruction with a problem, in program order, is found in the f2 cycle. Only one
redirect is raised for a block. Instructions after the reported one are dropped, and those before
it and the reported one are written. The reported fields follow from the instruction alone.

The report is registered at the end of the f2 cycle and presented on ``lv_pd_*_f2`` in the next
cycle, which keeps the predecode check and the FTQ's entry rewrite, flush and repair in separate
cycles. The payload registers load in every cycle and only the valid flop sees the check result.
The FTQ may act in the check cycle without knowing of the report, so the flush mask of that cycle
is registered with it, and the report is dropped in the next cycle when

* a full flush is taken in the check cycle, or the flush mask of that cycle names the reported
  block (a p2 override that fetches the block again), or
* the FTQ withdrew the checked block in the check cycle (section Withdrawn block), or
* a p2 change of the reported block arrived in the check cycle, taken, with a new end at or
  before the reported offset. The reported instruction then lies past the p2 end, so the change
  stands and is applied as in section p2 change of a fetched block.

The withdrawal matters for a report on a joined or cut straddler, which names the older block and
is therefore not dropped by the mask. The straddler is held again for its rest and is checked
again with the block when it is fetched again.

A report that is not dropped wins over a p2 change of its block that arrived in the check cycle.
That change is not applied, because the FTQ rewrites the block again.

==========================================  ==================  =============================
Reported instruction                        lv_pd_cfi_f2        lv_pd_target_f2
==========================================  ==================  =============================
JAL                                         JAL or CALL         Encoded target
Matched taken conditional branch            BR                  Encoded target
Matched taken JALR form                     Its type            Predicted target
Straddling instruction held in f2           NONE                PC + 2
Any other                                   NONE                PC + length
==========================================  ==================  =============================

The written instruction gets ``lv_ib_pred_taken`` high exactly when the reported type is not NONE,
with the reported target. A redirect for a joined instruction carries the FTQ index and offset of
the older block, so the FTQ rewrites that entry and squashes the new block. A block that
contributes no instruction of its own would never release its FTQ entry, which is why the empty
case is reported.

Faults
======

A fault applies to every instruction that needs a halfword at or after ``lv_ic_flt_hw_f1``. Only
the first such kept instruction is written. It carries the fault, type NONE, no slot and no
predicted direction, and it is the last instruction of its block. The aligner then drops every
block until ``lv_flush_all``, and raises no redirect for the instructions it drops.

The trap value is given in the table.

==================================================  ===========================
Faulting instruction                                tval
==================================================  ===========================
First halfword at or after the faulting halfword    Its PC
32-bit, second half is the first faulting halfword  Its PC + 2
Joined, the new block faults at halfword 0          Start of the new block
==================================================  ===========================

Predecode problems are looked for only before the first faulting instruction, and slots at or
after it are ignored.

Instruction buffer
==================

The buffer is a circular queue of 48 entries in flops, with a tail pointer, six registered read
pointers (head plus 0 to 5) and a count. At the end of f2 the written instructions of the block
are stored in order from the tail, up to 16 in one cycle. The entries form 16 banks of three, and
entry *e* belongs to bank *e* mod 16. Each bank selects the one instruction it can receive from
the block, so an entry only decodes its write enable. The written instructions are always the
first ones of the kept range up to the first fault (the cut vector), because the first predecode
problem and a held straddler only remove its tail. The rank of each instruction and the bank
selects are therefore taken from the cut vector, and only the number written, which sets the
write enables and the tail, waits for the predecode check. Each entry holds the fields below.

==============  =====  =====================================================
Field           Width  Content
==============  =====  =====================================================
pc              64     Instruction PC
insn            32     Expanded instruction word
rvc             1      16-bit instruction
ftq_idx         6      FTQ index
blk_end         1      Last instruction of its block
pred_taken      1      Fetch continued at the predicted target
target          64     Predicted target, or tval for a faulting instruction
br_slot         2      Predicting slot
flt             2      Fault
ckpt            1      Conditional branch or JALR form, not faulting
==============  =====  =====================================================

The decode group is formed from the six entries at the head. Slot *k* is valid when the buffer
holds more than *k* instructions, slot *k* - 1 is valid, and slot *k* is not a second entry with
``ckpt`` set. When ``lv_ib_ready`` is high the whole group is removed. The group never waits for
more instructions, so a partial group is offered whenever the buffer is not empty.

The aligner also gives region marking the entry whose descriptor it reads in the ib cycle, from a
register, so that the read does not wait for the group. The register holds the entry of the
first guard at or after the head, a guard being an entry with its guard flag whose word decode
takes for a conditional branch (opcode BRANCH, funct3 other than 010 and 011, no fault). The next
group starts at most six entries past the head, so at the end of each cycle the register is
loaded from the first two guards among the twelve buffered entries from the head, as the table
below gives. The entry of a block that is written in the same cycle is the block's own region
entry, which every instruction of the block carries. The register is cleared by ``lv_flush_all``.

================================  ===================================================
Case at the end of the cycle      Entry loaded
================================  ===================================================
Decode takes the first guard      That of the second guard, or of the block written
                                  now when there is none
Otherwise, a guard is buffered    That of the first guard
Otherwise                         That of the block written now
================================  ===================================================

A group holds at most one conditional branch, so the guard of a group is always the first guard
in the buffer. A withdrawn or cut block can leave the register on a guard that is no longer
buffered, but then the next group holds no guard.

p2 change of a fetched block
============================

A block is taken from the cache with the prediction that the FTQ holds when the block is in f1,
which for the first blocks after a redirect is the p1 prediction. When p2 changes the
prediction of such a block, the FTQ raises ``lv_fix_valid_p2`` in the p2 cycle with the new end,
direction and target. The change is registered and applied in the cycle after the block's
buffer write, from registered state only. Its registers load in every cycle in which no change
waits for its block, so the late valid gates only the valid flop. A change never arrives while
one waits, because the waiting change squashed every younger block in the cycle before.

* The instructions that start at or after the new end are dropped. The buffer count seen by the
  decode group and the tail return to the values they would have had with only the kept
  instructions written.
* The last kept instruction becomes the last of its block, with ``lv_ib_pred_taken`` set to the
  new direction and ``lv_ib_pred_target`` to the new target (zero when not taken). The decode
  group sees these fields already in that cycle, and the buffer entry is rewritten at its end.
  A faulting last instruction keeps its fields.
* The straddle register is cleared, because the block now ends before its page or block limit.
  When instructions were dropped, the fault stop returns to its value from before the block.

A block in f2 in its own p2 cycle writes the buffer at the end of that cycle, and the change is
applied in the next, unless a predecode report of the block wins over it (section Predecode
check). A block taken in its p2 cycle still reads its p1 prediction. It registers
``lv_fix_end_p2`` as its end in place of ``lv_fbi_end_f1``, so f2 keeps, checks and writes only the
instructions before the new end, and the instructions that the change drops raise no predecode
redirect. Its direction and target wait one more cycle and are applied after the write. A block
taken later reads the rewritten prediction and gets no change. A predecode redirect raised by the
block in f2, which then lies before the new end, drops a waiting change, because the redirect
rewrites the block again. The FTQ squashes the younger fetches in the p2 cycle, so f2 never writes
the buffer in the cycle of a change, and a block taken in that cycle does not join the cleared
straddler.

The new end comes from the FTQ and is never past the p1 end of a block already written, so the
buffer holds every instruction that the change keeps. The change is applied after the write
rather than in f2, because the f2 path keeps only a few picoseconds of slack and the p2 result
arrives late in its cycle. Only a count of the kept positions and the pointer select are added
in front of the decode group, both from flops.

Withdrawn block
===============

The FTQ raises ``lv_drop_f2`` in the p2 cycle of a block that is in f2 and that it fetches again
(the FTQ datasheet lists the cases). The block writes the buffer as usual at the end of that
cycle, and in the next cycle the write is taken back from registered state. The buffer count
seen by the decode group and the tail return to the values they would have had without the
write, so none of the block's instructions reach decode. The fault stop, the straddle valid bit
and, when the block replaced it, the straddle payload return to their values from before the
block. A straddling instruction of the older block that the withdrawn block joined is therefore
held again and joins the block when it is fetched again. The FTQ squashes the younger fetches in
the same p2 cycle, so f2 is always empty in the cycle of the withdrawal.

Region fields
=============

The region fields of the f1 block are read from ``lv_pred`` by ``lv_al_idx_f1`` and loaded with
the block. Every instruction written from the block gets its region valid bit and entry. The guard
and jumper flags are set for the instruction at the recorded offset. A joined straddling
instruction belongs to the older block and gets neither flag.

The guard flag needs a conditional branch at the guard offset on which the block raises no
predecode redirect. Otherwise the instruction at that offset is written with its guard flag and
region valid bit clear. This happens when code has been rewritten under FENCE.I and a stale BTB
slot still matches the predication-table entry. The predecode check then reports the instruction
as a slot mismatch, and the replay of that redirect opens no region (lv_pred Predication Table
Datasheet, Front-end redirects), so neither side keeps a region for it.

A direct jump that the predecode check reports is adopted as the jumper when all of the
following hold.

* ``lv_rgn_adopt_f1`` was set for the block.
* The jump is a JAL that does not link and lies in the block, not joined.
* Its halfword offset is at least ``lv_rgn_adopt_lo_f1`` and below ``lv_rgn_adopt_hi_f1``.
* Its encoded target equals the reconvergence PC.

The redirect then raises ``lv_pd_jumper_f2`` and carries the start of the other path as its
target, which is the guard's taken target for type 2 and its fall-through for type 3. The jump
is written with that target and the jumper flag. Every position compares its own encoded target
with the reconvergence PC in parallel with the predecode check, so the redirect cause alone
selects the adoption.

Flush and reset
===============

``lv_flush_all`` and ``rst_n`` clear the f2 valid bit, the straddle register, the record of the
block before, the fault stop and the buffer pointers. ``rst_n`` clears the report valid bit, and a
full flush in the check cycle keeps the report from being registered. The block in f1 in a flush
cycle is not taken. A predecode redirect from the f2 block never flushes the buffer, so older
instructions stay. Block data, the straddle payload and buffer entries are not reset, and are only
read behind a valid bit or the buffer count.

Limitations
===========

A held straddling instruction that meets a block at another PC is dropped together with the
block end of its own block. With predictions that keep to the fetch block rules this can not
happen, because a held instruction is either followed by the sequential block or cut by a
redirect. The ``lv_pd_rvc_f2`` of a held straddling instruction is set although the instruction
is 32 bits long, because it reports the part of the instruction that lies in the block.
