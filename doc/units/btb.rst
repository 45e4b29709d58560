=============================
lv_btb Target Prediction Unit
=============================

.. sectnum::

Structure
=========

``lv_btb`` holds the target structures of the predictor. Each of them answers the FTQ for the
block that starts at ``lv_bp_pc_p0``, in the stage given below.

=========================  ==================================  ============================  ======
Structure                  Organisation                        Storage                       Answer
=========================  ==================================  ============================  ======
L0 BTB                     16 entries, fully associative       Flops                         p0
Main BTB                   1,024 sets of four ways             Four single-port RAMs of      p1
                                                               1,024 x 78 bits
Indirect target predictor  512 entries, direct-mapped, tagged  One 1R1W RAM, 512 x 73 bits   p2
Return stack               32 entries, speculative and         Flops                         p2
                           committed copies
=========================  ==================================  ============================  ======

Valid bits, replacement state, queues and both return stacks are flops and are reset. RAM
contents are not reset. Every RAM entry is guarded by a valid bit in flops, so a RAM that holds
garbage never produces a hit. Nothing in the unit is invalidated by a flush or a fence, because a
stale prediction is corrected by predecode or resolution.

Ports
=====

The ports are listed below with the stage in which they are sampled or driven. Slot 0 of a
two-slot vector is in the low half.

======================  ====  =====  =====  ============================================================
Port                    Dir   Width  Stage  Description
======================  ====  =====  =====  ============================================================
clk                     in    1      any    Clock
rst_n                   in    1      any    Asynchronous reset, active low
lv_bp_valid_p0          in    1      p0     A block is predicted this cycle
lv_bp_pc_p0             in    64     p0     Block start PC
lv_bp_path_p0           in    16     p0     Path history of the block
lv_l0_hit_p0            out   1      p0     L0 hit
lv_l0_slot_p0           out   18     p0     Two slot descriptors (``LV_SI_*``)
lv_l0_taken_p0          out   2      p0     Taken flag of each slot
lv_l0_target_p0         out   64     p0     Target of the first taken slot
lv_btb_hit_p1           out   1      p1     Main BTB hit for the block of the previous p0
lv_btb_slot_p1          out   18     p1     Two slot descriptors, zero on a miss
lv_btb_target_p1        out   128    p1     Target of each slot
lv_btb_meta_p1          out   8      p1     Meta-data, returned with training
lv_ind_hit_p2           out   1      p2     Indirect predictor hit
lv_ind_target_p2        out   64     p2     Indirect target
lv_ras_top_p2           out   64     p2     Top entry of the speculative stack
lv_ras_ckpt_p2          out   69     p2     Speculative stack checkpoint
lv_ras_push_p2          in    1      p2     Push ``lv_ras_addr_p2``
lv_ras_pop_p2           in    1      p2     Pop
lv_ras_addr_p2          in    64     p2     Return address to push
lv_ras_fix_valid        in    1      any    Repair from ``lv_ras_fix_ckpt``
lv_ras_fix_ckpt         in    69     any    Checkpoint to restore
lv_ras_fix_push         in    1      any    Push ``lv_ras_fix_addr`` after the restore
lv_ras_fix_pop          in    1      any    Pop after the restore
lv_ras_fix_addr         in    64     any    Return address for the repair push, one cycle after
                                            ``lv_ras_fix_valid``
lv_ras_cmt_restore      in    1      any    Copy the committed stack into the speculative one in
                                            the next cycle
lv_ras_cmt_valid        in    6      any    Retiring call, return or swap in each slot
lv_ras_cmt_push         in    6      any    Push the slot's address
lv_ras_cmt_pop          in    6      any    Pop, before the push when both are set
lv_ras_cmt_addr         in    384    any    Return address pushed by each call
lv_l0_wr_valid          in    1      any    Write an L0 entry
lv_l0_wr_pc             in    64     any    Block start PC
lv_l0_wr_slot           in    18     any    Two slot descriptors
lv_l0_wr_taken          in    2      any    Taken flag of each slot
lv_l0_wr_target         in    64     any    Target of the first taken slot
lv_btb_upd_valid        in    1      any    Main BTB training update
lv_btb_upd_ready        out   1      any    Update accepted
lv_btb_upd_pc           in    64     any    Block start PC
lv_btb_upd_slot         in    18     any    Two slot descriptors
lv_btb_upd_target       in    128    any    Target of each slot
lv_btb_upd_meta         in    8      any    ``lv_btb_meta_p1`` of the block's prediction
lv_ind_upd_valid        in    1      any    Indirect predictor training write
lv_ind_upd_pc           in    64     any    PC of the block
lv_ind_upd_path         in    16     any    Path history the block was predicted with
lv_ind_upd_target       in    64     any    Resolved target
lv_btb_steal_p0         out   1      p0     Training write takes this cycle, p0 must be idle
======================  ====  =====  =====  ============================================================

L0 BTB
======

Lookup
------

An entry holds the block start PC (bits 63:1), two slot descriptors, a taken flag for each slot
and one target. ``lv_l0_hit_p0`` is high when a valid entry holds bits 63:1 of ``lv_bp_pc_p0``,
and the other L0 outputs then show that entry. On a miss they are zero. The lookup is
combinational from ``lv_bp_pc_p0`` and the entry flops only, does not depend on
``lv_bp_valid_p0`` and changes no state.

Write and replacement
---------------------

``lv_l0_wr_valid`` writes every field of one entry at the clock edge. A lookup in the same cycle
sees the old contents. The entry is chosen in this order:

1. the valid entry that holds the same PC, which is overwritten in place;
2. otherwise the lowest-numbered invalid entry;
3. otherwise the entry numbered by bits 3:0 of a 16-bit LFSR, which then advances.

The LFSR resets to 0xACE1 and advances only in case 3, to
``{lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]}``. Entries are invalidated only by
reset.

Random replacement was chosen because LRU evicts every entry of a cyclic pattern of more than
16 taken blocks just before its reuse. With random replacement most of such a loop stays
resident. In the standalone simulation of the unit, a 17-block cycle in which each miss writes
its block hit in 448 of 510 lookups after warm-up.

Main BTB
========

Entry and hashing
-----------------

The main BTB is indexed and tagged from the block start PC as follows.

=====  ==============================  =====
Field  Value                           Width
=====  ==============================  =====
Set    PC[10:1] xor PC[20:11]          10
Tag    PC[26:11] xor PC[42:27]         16
=====  ==============================  =====

An entry holds the tag and, for each slot, the slot descriptor, target bits 20:1 and a two-bit
region code. The region code gives the target's upper bits (63:21) relative to the block PC's
upper bits, as listed below.

====  ==================================  ================================
Code  Target bits 63:21                   Stored when the target's bits are
====  ==================================  ================================
0     PC[63:21]                           Equal to PC[63:21], or none below
1     PC[63:21] + 1                       PC[63:21] + 1
2     PC[63:21] - 1                       PC[63:21] - 1
====  ==================================  ================================

A target more than one 2 MiB region away is stored with code 0 and is rebuilt wrongly. Predecode
or resolution corrects it. Bit 0 of a rebuilt target is zero. PC[63:21] + 1 and PC[63:21] - 1 are
formed in p0 and registered with the lookup, so that in p1 the target is only selected.

Lookup
------

When ``lv_bp_valid_p0`` is high, the four way RAMs are read at the set of ``lv_bp_pc_p0`` and
the set's four valid bits are captured. In p1 a way hits when its valid bit was set and its tag
matches. If several ways match, the lowest-numbered one is used. ``lv_btb_hit_p1`` is low in a
cycle that follows a p0 cycle without ``lv_bp_valid_p0``. On a miss ``lv_btb_slot_p1`` is zero
and ``lv_btb_target_p1`` has no meaning. A hit also updates the set's replacement state.

The meta-data in ``lv_btb_meta_p1`` has the fields below.

====  ==========================================
Bits  Content
====  ==========================================
0     Hit
2:1   Way that hit
7:3   Zero
====  ==========================================

Training
--------

Updates are accepted on ``lv_btb_upd_valid`` and ``lv_btb_upd_ready`` into a two-entry queue.
``lv_btb_upd_ready`` is high when the queue is not full. It is low in reset and in the first
cycle after reset. The oldest queued update is written in any cycle in which
``lv_bp_valid_p0`` is low, so an update accepted in cycle *t* is written no earlier than cycle
*t* + 1 and is seen by a lookup no earlier than cycle *t* + 2. ``lv_btb_steal_p0`` is high
exactly when the queue holds two updates. It is decoded from flops only, and the FTQ must keep
``lv_bp_valid_p0`` low while it is high.

The way written by an update is chosen in this order:

1. the way in the meta-data, when its hit bit is set;
2. the way of a matching entry (same set and tag) among the four most recent allocations;
3. the lowest-numbered invalid way of the set;
4. the pseudo-LRU victim of the set.

The second rule stops a block that is trained several times before a lookup has seen its first
allocation from taking a second way. Cases 3 and 4 are allocations and enter the
recent-allocation list, which has four entries replaced in round-robin order. An update in which
neither slot descriptor is valid clears the valid bit of the way found by rule 1 or 2, and
otherwise writes nothing. Every other update writes the whole entry and sets its valid bit. The
way named in the meta-data may have been given to another block since the prediction. That
block is then overwritten, which costs accuracy only.

Replacement
-----------

Each set has three pseudo-LRU bits, reset to zero. Bit 2 selects the pair of ways (0 for ways 0
and 1, 1 for ways 2 and 3), bit 0 the way within the low pair and bit 1 the way within the high
pair. Using way *w* sets bit 2 to the inverse of *w*\[1\] and the bit of the used pair to the
inverse of *w*\[0\], so the bits point away from *w*. A p1 hit and a write that sets a valid bit
both use the way. When both fall on one set in the same cycle, the write's update is kept.

Indirect target predictor
=========================

The predictor is a direct-mapped table of 512 entries, each with a 10-bit tag and target bits
63:1. Index and tag come from the block PC and the path history as follows.

=====  ==============================================  =====
Field  Value                                           Width
=====  ==============================================  =====
Index  PC[9:1] xor path[8:0]                           9
Tag    PC[19:10] xor {000, path[15:9]}                 10
=====  ==============================================  =====

The table is read in p0 when ``lv_bp_valid_p0`` is high, from ``lv_bp_pc_p0`` and
``lv_bp_path_p0``. The tag is compared in p1, and ``lv_ind_hit_p2`` and ``lv_ind_target_p2``
are registered for p2. A hit needs the entry's valid bit, which is a flop. The target output has
no meaning without a hit.

``lv_ind_upd_valid`` writes the entry at the index of ``lv_ind_upd_pc`` and ``lv_ind_upd_path``
in the same cycle, with its tag and ``lv_ind_upd_target``, and sets its valid bit. There is no
ready, because the table has its own write port. A write is seen by a p0 read in the next cycle.
A p0 read of the entry being written in the same cycle is reported as a miss in p2, because the
RAM does not define which data such a read returns.

Return stack
============

Speculative stack
-----------------

The speculative stack has 32 entries and a five-bit pointer to the top entry. ``lv_ras_top_p2``
is the entry at the pointer. ``lv_ras_ckpt_p2`` holds the pointer in bits 68:64 and the top
entry in bits 63:0. Both show the state before this cycle's operation. The stack changes at the
clock edge by the first of the rules below that applies:

1. ``lv_ras_cmt_restore`` in the cycle before: the stack and pointer become the committed stack
   and pointer, including the retirement operations of the restore cycle;
2. ``lv_ras_fix_valid``: the pointer becomes the checkpoint's pointer and the entry there
   becomes the checkpoint's top entry, then ``lv_ras_fix_push`` or ``lv_ras_fix_pop`` is
   applied, and the p2 operation is ignored;
3. otherwise ``lv_ras_push_p2`` or ``lv_ras_pop_p2`` is applied.

A repair can come in the cycle of ``lv_ras_cmt_restore`` itself, and rule 1 then overwrites it
in the next cycle.

The address of a repair push is written one cycle after the repair, when the FTQ presents it on
``lv_ras_fix_addr``. The pointer already counts the push, and the entry is written unless rule
1 applies in that cycle. A repair in that cycle restores its own top entry over the late write,
and a p2 push at the same entry wins over it. The FTQ never has a block in p2 in the cycle after
a repair, so the stack is not read before the write, and ``lv_ras_chk`` asserts this.

A push increments the pointer and writes the address at the new pointer. A pop decrements the
pointer. When both are high the operation is a swap (a JALR between the two link registers):
the pop comes first, so the address overwrites the top entry and the pointer stays. The
checkpoint keeps the old top entry, so a repair restores it. Pointer arithmetic wraps modulo 32,
so an overflow overwrites the oldest entry and a pop of an empty stack returns whatever entry it
reaches.

The next state after a repair and the next state after the p2 operation are both built for
every entry, and ``lv_ras_fix_valid`` selects between them at the register. The repair valid
depends on the back-end redirect port, so it is kept off the pointer arithmetic and the entry
decode.

The FTQ asks for these operations by control-flow type, as the following table shows.

============  ===========================  ============================================
Type          Operation                    Predicted target
============  ===========================  ============================================
CALL, ICALL   Push the address after it    Main BTB or indirect predictor
RET           Pop                          Top entry
SWAP          Pop, then push               Top entry
============  ===========================  ============================================

Committed stack
---------------

The committed stack has the same form. The retirement inputs (``lv_ras_cmt_valid``,
``lv_ras_cmt_push``, ``lv_ras_cmt_pop`` and ``lv_ras_cmt_addr``) and ``lv_ras_cmt_restore`` pass
through a register stage on entry, so the committed stack takes the operations of a cycle at the
end of the next cycle. In that cycle the six registered slots are applied in order from slot 0.
In each slot a pop comes first, then a push of the slot's address. A later push in the same cycle
overwrites an earlier one at the same position.

A restore copies the committed stack with the registered slots already applied. Because the
restore is delayed by the same cycle, it includes every retirement up to and including the cycle
of the back-end redirect. The FTQ has no p2 operation and no repair in the two cycles after a
back-end redirect, because the redirect empties p1 and p2, so the delayed restore overwrites
nothing.

Reset
-----

Reset sets both pointers and every entry of both stacks to zero and clears the registered
restore and slot valids. The registered operations and addresses are not reset.

Status
======

Lint with Verilator (``-Wall``) and slang is clean. The only waivers are in the source, each
with its reason: unused constants of the shared include files, and unused address bits (bit 0
of halfword-aligned addresses, PC bits outside the hashes). The unit was simulated standalone
in the simulator and in Verilator with the RAM wrappers and the macro models, against reference
models of the L0 replacement and of both return stacks and directed checks of the main BTB and
the indirect predictor. That testbench is not part of the regression, and the unit's behaviour
in the regression is covered by the top-level tests.
