================
Rename (lv_ren)
================

.. sectnum::

Design
======

``lv_ren`` renames one decoded group a cycle in two stages. In r1 it reads both register alias
tables (RATs) for every operand and compares the group's operands with the destinations of older
slots and of the group in r2. In r2 it pops new physical registers from the two free lists, picks
each physical source, writes the RATs, writes a checkpoint when the group holds a branch, assigns
training-queue entries, reports the group to the FTQ and loads the dispatch output register.

The integer RAT maps x1 to x31 onto 224 physical registers and the FP RAT maps f0 to f31 onto 192.
Each class has a circular free list, a retirement RAT written from the retirement port, and a
committed head. Sixteen checkpoints hold copies of both RATs, both free-list heads and the
training-queue tail. The dispatch output register has one skid entry behind it, so that
``lv_dis_ready`` reaches nothing but those two registers.

The unit is built from the modules in the following table.

=================  ==================================================================
Module             Contents
=================  ==================================================================
lv_ren             Ports, stage control, report to the FTQ, dispatch bundle
lv_ren_r1          Operand gathering, r1 register, RAT read
lv_ren_dep         Dependency check within the group and against the r2 group,
                   free-list pop positions
lv_ren_r2          r2 register, physical-register pop and source select, previous
                   group's destinations
lv_ren_map         Map and free-list writes, checkpoint data, both RATs, both free
                   lists and the checkpoint store
lv_ren_rat         Speculative and retirement RAT of one class
lv_ren_freelist    Free list of one class
lv_ren_ckpt        Checkpoint store and restore
lv_ren_tq          Training-queue tail and block entry assignment
lv_ren_out         Dispatch output register with its skid entry
=================  ==================================================================

Fields that neither stage reads (PC, instruction, immediate, control-flow and predication fields)
travel from decode to the output register as one bundle in the r1 and r2 registers. Port and
field widths are derived from the shared parameters in ``rtl/include``.

Ports
=====

The block-level ports keep the names and widths of the top level, and their fields are described
in the interface specification ("Dispatch port", "Retirement port"). The table lists every port of
the unit.

=====================  =========  =====  =====================================================
Port                   Direction  Width  Description
=====================  =========  =====  =====================================================
clk                    in         1      Clock
rst_n                  in         1      Asynchronous reset, active low
lv_flush_all           in         1      Empty r1, r2 and the output registers
lv_flush_be            in         1      Back-end redirect, restore from the retirement state
lv_flush_ckpt_valid    in         1      Flushing resolution, restore checkpoint lv_flush_ckpt
lv_flush_ckpt          in         4      Checkpoint to restore
lv_de_*                in         6x     Decoded group, see the decode unit's interface
lv_de_ready            out        1      r1 takes the decoded group at this edge
lv_r2_valid            out        6      Slot renamed in this cycle, or stopped in it by lv_flush_all
lv_r2_ftq_idx          out        6x6    FTQ index of each renamed micro-op
lv_r2_blk_end          out        6      Last micro-op of its fetch block
lv_r2_tq_new           out        6      First micro-op of a block given a training-queue entry
lv_r2_tq_idx           out        6x6    Training-queue index of the micro-op's block
lv_r2_ckpt_valid       out        6      Micro-op holds a checkpoint
lv_r2_ckpt             out        6x4    Its checkpoint index, 0 in other slots
lv_r2_pc               out        6x64   PC
lv_r2_rvc              out        6      Compressed flag
lv_r2_cfi              out        6x3    Control-flow type
lv_r2_br_slot          out        6x2    Branch slot
lv_r2_pred_taken       out        6      Predicted taken
lv_r2_role             out        6x2    Predication role
lv_tq_head             in         7      Training-queue head from the FTQ, with its wrap bit
lv_ret_valid           in         6      Retiring micro-op in each slot
lv_ret_dst_valid       in         6      It has a destination
lv_ret_dst_class       in         6      Destination class
lv_ret_dst_lreg        in         6x5    Logical destination
lv_ret_dst_preg        in         6x8    Its physical register, written to the retirement RAT
lv_ret_dst_old         in         6x8    Previous mapping, pushed onto the free list
lv_evt_stall_preg      out        1      r2 holds its group for free registers alone
lv_dis_valid           out        1      Dispatch group valid
lv_dis_ready           in         1      Back end takes the group
lv_dis_*               out        6x     Dispatch fields as in the interface specification
=====================  =========  =====  =====================================================

Reset state
===========

Reset leaves the maps and free lists in the state below. The back-end model must start its own
physical register file and mappings from the same state.

===================  ==========================================================================
Structure            Reset value
===================  ==========================================================================
Integer RAT          x\ *i* maps to integer physical register *i* for *i* = 1 to 31
FP RAT               f\ *i* maps to FP physical register *i* for *i* = 0 to 31
Retirement RATs      Equal to the RATs
Integer free list    192 entries, physical registers 32 to 223 in increasing order from the head
FP free list         160 entries, physical registers 32 to 191 in increasing order from the head
Checkpoints          All free, contents undefined
Training-queue tail  0, and the next micro-op starts a block
Pipeline             r1, r2 and both output registers empty
===================  ==========================================================================

Integer physical register 0 is never allocated and never freed. It is the value of x0 in the
retirement RAT and in every checkpoint.

Pipeline and handshake
======================

Rename never splits a group. The conditions below move a group from one register to the next at a
clock edge:

- r1 takes the decoded group when r1 is empty or its own group moves to r2 (``lv_de_ready``);
- r2 takes the r1 group when r2 is empty or r2 renames its group;
- r2 renames its group when the skid entry is empty, the integer free list holds at least as many
  registers as the group has integer destinations, the FP free list likewise, and
  ``lv_flush_all`` is low;
- the dispatch output register loads the renamed group when it is empty or its group transfers,
  otherwise the skid entry loads it;
- the dispatch group transfers when ``lv_dis_valid``, ``lv_dis_ready`` and not ``lv_flush_all``.

The free-list counts used for the stall are those of the registered pointers, so registers freed
by retirement in cycle *t* can be allocated from cycle *t* + 1. Each count is held in a register of
its own, loaded from the next pointers, so that the stall starts from registers. ``lv_de_ready`` depends only on
registers of the unit. ``lv_dis_ready`` drives only the output and skid registers, and a cycle with
``lv_dis_ready`` low stops r2 only from the following cycle, when the skid entry is full. A group in
the output registers does not change until it transfers or a flush empties it.

The table gives the timing of one group with nothing stalled, counted from the edge at which decode
takes it from the instruction buffer (end of cycle *t*).

=========  =======================================================================
Cycle      Work
=========  =======================================================================
*t* + 1    de: decode, checkpoint index
*t* + 2    r1: RAT read, dependency check
*t* + 3    r2: pop, source select, RAT and checkpoint write, FTQ report
*t* + 4    Valid on the dispatch port
=========  =======================================================================

A group can be renamed every cycle, so six micro-ops a cycle reach dispatch without a bubble while
the back end is ready and registers are available.

Renaming rules
==============

Registers are popped from the head of each class list in slot order, one for each valid
destination of that class. Retirement pushes ``lv_ret_dst_old`` of every slot with
``lv_ret_valid`` and ``lv_ret_dst_valid`` onto the tail of its class list, in slot order, and
writes ``lv_ret_dst_preg`` into the retirement RAT entry ``lv_ret_dst_lreg`` (the youngest slot
wins). The committed head advances by the same count, so it is always the tail with its wrap bit
inverted and is not stored.

Each valid source and the old mapping of each valid destination take the first match below:

#. the new register of the youngest older slot of the same group that writes the same class and
   logical register;
#. the new register of the youngest slot of the previous renamed group that writes it;
#. the RAT entry read in r1.

An operand that is not valid has class 0 and register 0 on the dispatch port, and so does the
destination of a micro-op without one (``lv_dis_dst_lreg``, ``lv_dis_dst_preg`` and
``lv_dis_dst_old`` are 0).

Checkpoints
===========

A group that holds a checkpointed micro-op in slot *k* captures checkpoint ``lv_de_ckpt`` in the
cycle r2 renames it, and the RAM is written at the end of the next cycle. The micro-op cannot
transfer and resolve before then, so a restore always reads the new contents. The checkpoint holds
the state just after slot *k*, which covers slots 0 to *k* and none of the younger slots of the
group:

- both RATs with the destinations of slots 0 to *k* applied (a JALR's own destination included);
- each free-list head advanced past the registers popped by slots 0 to *k*;
- the training-queue tail advanced past the entries given to slots 0 to *k*.

The store is a 16-entry one-read one-write RAM, so its contents need no reset. Only an index that
has been written since it was last taken can be restored.

Flush and restore
=================

Every flush input acts at the end of the cycle in which it is high, and the restore of the maps and
pointers lands one cycle later, because the checkpoint is read from a RAM. No group can reach r1
before the restored maps are in place. The back-end restore copies the registered retirement state,
so no micro-op with a destination may retire in the cycle after a back-end redirect. Nothing is in
flight then, and ``a_no_retire_in_restore`` checks it. The table lists each case.

===========================================  ===============================================================
Input in cycle *t*                           Effect
===========================================  ===============================================================
lv_flush_all                                 End of *t*: r1, r2 and both output registers emptied, no rename
                                             or transfer in *t*, the next micro-op starts a block
lv_flush_ckpt_valid, lv_flush_be low         End of *t* + 1: RATs, free-list heads and training-queue tail
                                             take the values of checkpoint ``lv_flush_ckpt``
lv_flush_be                                  End of *t* + 1: each RAT takes its retirement RAT as it stands
                                             after the retirements of *t*, each head takes its committed
                                             head, and the training-queue tail is cleared
lv_flush_be with lv_flush_ckpt_valid         As lv_flush_be alone
Retirement with any flush                    Retirement takes effect at the end of its own cycle
===========================================  ===============================================================

Training-queue assignment
=========================

A micro-op starts a block when it is the first after reset or after a flush, or when the micro-op
before it in program order had ``lv_dis_blk_end`` set. In r2 each block start takes the entry at
the tail if the queue holds fewer than 64 entries counting those taken earlier in the same group,
with occupancy computed as tail minus ``lv_tq_head`` of the same cycle (7-bit pointers). A block
start that finds the queue full gets no entry. The room for each start of a group is prepared a
cycle ahead from the next tail, once for a head that holds and once for a head that advances by
one, and the head of the cycle picks between them. This relies on ``lv_tq_head`` moving by at
most one entry a cycle, except when a back-end redirect clears it, after which r2 is empty for a
cycle. Every micro-op carries the entry of its own block
(``lv_dis_tq_valid``, ``lv_dis_tq_idx``), also when the block started in an earlier group.
``lv_r2_tq_new`` marks each block start that was given an entry. ``lv_dis_tq_idx`` and
``lv_r2_tq_idx`` carry no meaning when the block has no entry.

Report to the FTQ
=================

``lv_r2_valid`` and the other ``lv_r2_*`` fields describe the group in the cycle r2 renames it,
which is no later than its dispatch transfer. A renamed group that a flush empties from the output
registers before its transfer has therefore been reported, and the FTQ sees its report before the
flush that removes it. The report leaves out ``lv_flush_all``, which reaches the unit late in the
cycle, and depends only on registers of the unit. In a cycle with ``lv_flush_all`` the report
names the group that r2 would have renamed, and the FTQ drops it.

Stall summary
=============

The table lists every reason the unit holds a group and which stage holds it.

=========================================  ======  ============================================
Condition                                  Stage   Released by
=========================================  ======  ============================================
Skid entry full                            r2      A dispatch transfer
Too few integer or FP registers            r2      Retirement pushes (visible a cycle later),
                                                   counted by ``lv_evt_stall_preg``
r2 held                                    r1      r2 renaming
r1 held                                    de      r1 moving
Checkpoint pool empty                      de      Any checkpoint release (decode unit)
=========================================  ======  ============================================

Assertions
==========

The bound checker ``lv_ren_chk`` holds the properties below. Every one is a concurrent assertion
disabled in reset.

========================  ==========================================================================
Assertion                 Property
========================  ==========================================================================
a_int_owned               Every integer physical register 1 to 223 is held exactly once by the
                          retirement RAT or the list array, and register 0 by neither
a_fp_owned                Every FP physical register is held exactly once by the retirement RAT or
                          the list array
a_int_spec                The integer RAT holds distinct registers, none in the free region between
                          head and tail, and entry 0 is 0
a_fp_spec                 The FP RAT holds distinct registers, none in the free region
a_pointers                Head and tail indices are in range and the free count is at most the list
                          size
a_free_count              Each registered free count equals the distance from head to tail
a_tq_room                 With a group in r2, the training-queue room bits equal those of the tail
                          and ``lv_tq_head`` of the cycle
a_restore_head            A restored head lies between the committed head and the current head
a_no_retire_in_restore    No retirement with a destination in the cycle after a back-end redirect
a_dis_hold                A dispatch group not taken stays unchanged unless a flush occurs
a_dis_contiguous          Dispatch slots are contiguous from slot 0 and at least one is valid
a_dis_one_ckpt            A dispatch group holds at most one checkpoint
a_de_one_ckpt             A decoded group holds at most one checkpoint
a_ckpt_type               Only BR, JALR, ICALL, RET and SWAP micro-ops hold a checkpoint
a_dst_range               A new destination is in range and never integer register 0
a_de_hold                 A decoded group not taken stays offered unless a flush occurs
========================  ==========================================================================

The ownership checks rest on the committed region of each list being the whole list array. A
retirement overwrites exactly the entries that its own micro-ops popped, so the retirement RAT and
the array together always hold every register once.
