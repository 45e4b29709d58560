===============================
Livingston-FE Microarchitecture
===============================

.. sectnum::

Pipeline
========

A decoupled predictor writes fetch blocks into the fetch target queue (FTQ). Fetch reads one block
a cycle from the instruction cache, the aligner cuts the bytes into instructions, and decode and
rename hand up to six micro-ops a cycle to the back end. The stage names below are used as signal
suffixes.

=====  ===================  ====================================================================
Stage  Units                Work
=====  ===================  ====================================================================
p0     lv_ftq lv_btb        PC register, L0 BTB lookup and next-PC select, RAM addresses
       lv_bpd
p1     lv_btb lv_bpd        Main BTB and bimodal read out. Quick override of p0
p2     lv_bpd lv_btb        Final direction, indirect target, return stack. Final override of p1.
                            History and return-stack update
f0     lv_ftq lv_itlb       FTQ read or bypass from p0, ITLB lookup, cache RAM address,
       lv_icache lv_uopc    micro-op cache tag compare and path choice
f1     lv_icache            Tag compare, way select, 32 bytes out, miss handling
f2     lv_align             Predecode, RVC expansion, straddle merge, predecode check, buffer write
ib     lv_align             Group of up to six selected from the buffer (bypassed when empty)
u1     lv_uopc              Micro-op cache line read, block information read (cache path)
u2     lv_uopc              Predecode check, PCs, micro-op queue write (bypassed when empty)
de     lv_dec               Decode, checkpoint allocation
r1     lv_ren               RAT read, intra-group dependency check
r2     lv_ren               Free-list pop, RAT write, checkpoint write, dispatch output register
=====  ===================  ====================================================================

Redirect latency is counted from a resolution or back-end redirect on its port in cycle 0. The
winning target is written into the PC register at the end of cycle 0, so in cycle 1 the block is
in p0 and, through the bypass, in f0. It is in f1 in cycle 2, f2 in 3, ib in 4, de in 5, r1 in 6
and r2 in 7, and valid on the dispatch port in cycle 8. No stage may be added on this path.

When the block hits in the micro-op cache, it is in f0 in cycle 1, u1 in 2, u2 in 3 (with p2),
de in 4, r1 in 5 and r2 in 6, and valid on the dispatch port in cycle 7. Section Micro-op cache
path describes the cache path.

Fetch blocks
============

A fetch block starts at any halfword-aligned PC and covers up to 32 bytes (16 halfwords). It may
cross a 64-byte line but never a 4 KiB page. Its fall-through length is 16 halfwords, or fewer
when the page ends first. A predicted-taken branch ends it after the branch's last byte. An
instruction belongs to the block in which its first halfword lies, so a 32-bit instruction in the
last halfword of a fall-through block straddles into the next block, which then starts exactly 32
bytes (or at the page boundary) after it. A taken 32-bit branch on that halfword ends its block
one halfword past its fall-through length, and the FTQ fetches the 32 bytes that start where the
fall-through length ends as a second fetch under the same index, so that the aligner can complete
the branch without a redirect.

A block has two branch slots. A slot descriptor (``LV_SI_*`` in ``lv_params.vh``) holds a valid
bit, the halfword offset of the branch from the block start, its control-flow type and a
compressed flag. Slots are ordered by offset. The slot that ends the block is the first valid
slot that is a jump, or a conditional branch predicted taken. The history shifts one bit for each
conditional slot up to and including the ending slot (all conditional slots when the block falls
through). A conditional branch without a slot is predicted not taken and shifts nothing.

Predictor interface
===================

``lv_ftq`` owns the PC register and the FTQ. ``lv_btb`` and ``lv_bpd`` are tables that answer it.

Pipeline protocol
-----------------

When ``lv_bp_valid_p0`` is high a block starts in p0 at ``lv_bp_pc_p0``. The p1 outputs of the
tables describe the block that was in p0 in the previous cycle and the p2 outputs the block of two
cycles before. p1 and p2 always advance, and the FTQ tracks which of them hold a live block. When
either table raises its steal output, ``lv_bp_valid_p0`` must be low in that cycle, because the
table writes a training update into its single-port RAM instead. A steal output never depends on
``lv_bp_valid_p0`` in the same cycle.

================  =========  ===============================================================
Signal            Driver     Meaning
================  =========  ===============================================================
lv_l0_*_p0        lv_btb     L0 lookup of lv_bp_pc_p0, combinational. Slot descriptors, a
                             taken flag for each slot and the target of the first taken slot
lv_btb_*_p1       lv_btb     Main BTB hit, slot descriptors, one target for each slot, and
                             opaque meta-data returned with training
lv_bpd_taken_p1   lv_bpd     Bimodal direction for each slot
lv_bpd_taken_p2   lv_bpd     Final direction for each slot
lv_bpd_meta_p2    lv_bpd     Opaque meta-data returned with training
lv_bpd_hist_p2    lv_bpd     Speculative history state before the p2 block (its checkpoint)
lv_ras_top_p2     lv_btb     Top of the speculative return stack before this cycle's operation
lv_ras_ckpt_p2    lv_btb     Return-stack checkpoint (pointer and top entry) before this cycle's
                             operation
lv_ind_*_p2       lv_btb     Indirect target for the p2 block, indexed with PC and the path
                             history that was current when the block was in p0
lv_bp_path_p0     lv_bpd     Current speculative path history
================  =========  ===============================================================

Speculative update
------------------

The global history, path history and return stack change only in p2, and only for the block that
leaves p2 with its final prediction. A p1 override squashes the block in p0, and a p2 override
squashes the blocks in p0 and p1. Those blocks have not reached p2, so an override never repairs
history. In p2 the FTQ drives ``lv_hist_shift_p2`` (0 to 2 bits), ``lv_hist_bits_p2`` (bit 0 is
the older), ``lv_hist_path_valid_p2`` and ``lv_hist_path_tgt_p2`` (the target of the ending jump
or taken branch), and ``lv_ras_push_p2`` or ``lv_ras_pop_p2`` for a call or a return that ends
the block. A call pushes the address of the instruction after it. A p2 change to a block that was sent to f0 in an earlier cycle is
applied by the aligner to the block where it is, so fetch and history always agree. The FTQ
datasheet (section Overrides) lists the few cases that fetch the block again.

Repair
------

A repair restores the history to a checkpoint, shifts ``lv_hist_fix_shift`` bits and updates the
path history with ``lv_hist_fix_path_tgt`` when ``lv_hist_fix_path_valid`` is high, all in one
cycle. The return stack is repaired the same way from its checkpoint, followed by an optional
push or pop. The address of that push reaches the return stack in the next cycle, in which no
block is in p2. A repair takes priority over a p2 update in the same cycle, which is squashed.

The FTQ repairs from one of two sources. For a predecode redirect it uses the block's own
checkpoint in its FTQ entry. For a resolution it uses the branch snapshot table, whose entry for
each checkpoint holds the block's checkpoint, the number of older conditional slots of the block
that shifted (their bits are all zero), the return-stack checkpoint and the branch's PC and type.
The shift then replays the older bits and appends the resolved direction of a conditional branch.
A guard appends nothing.

Committed copies
----------------

``lv_bpd`` keeps a committed copy of the global and path history, and ``lv_btb`` a committed
copy of the whole return stack. The FTQ advances them from the retirement port in program order.
A retiring conditional branch that is not on a false path and is not a guard shifts its direction
into the committed history when it had a slot or was taken (a slotless branch that was taken was
mispredicted and appended its bit on repair). Every taken jump or branch updates the committed
path history with its target. A call pushes and a return pops the committed return stack. A
back-end redirect copies the committed state into the speculative state (``lv_hist_cmt_restore``,
``lv_ras_cmt_restore``).

Both units register the retirement inputs and the restore on entry, so that no retirement port
reaches committed state in the cycle it arrives. A committed copy takes a cycle's retirements at
the end of the next cycle, and the restore is applied one cycle after the redirect from the
committed copy with the registered retirements applied. The restore therefore still includes the
retirements of the redirect cycle.

Training
--------

Tables are trained from the training queue at retirement in program order. Training uses the
opaque meta-data captured at prediction and the outcomes from the retirement port. Each table
accepts an update on a valid/ready handshake and holds it in a small write queue until a cycle in
which p0 does not read, raising its steal output when the queue is full.

Fetch interface
===============

The FTQ issues a fetch on ``lv_fetch_valid_f0``/``lv_fetch_ready_f0`` with the block start PC and
its FTQ index. When the FTQ holds no unfetched entry, the block in p0 is sent to f0 in the same
cycle. ``lv_uopc`` answers the handshake and passes a fetch that misses in the micro-op cache to
the cache on ``lv_ic_fetch_valid_f0``/``lv_ic_fetch_ready_f0``. The cache owns the f0 multiplexer between fetches and prefetch probes (``lv_pf_*``, line
addresses from the FTQ's prefetch pointer), and sends every lookup it starts to the ITLB with
``lv_tlb_req_valid_f0``. The ITLB answers in f1 with ``lv_tlb_resp_valid_f1`` and keeps the
answer until the next request. A demand lookup that misses in the ITLB waits in f1 for the walk.
A prefetch lookup that misses is answered with ``lv_tlb_resp_miss_f1`` and is dropped.
``lv_tlb_kill_f1`` tells the ITLB that the f1 lookup was flushed.

The cache returns each fetch in order on ``lv_ic_valid_f1``/``lv_ic_ready_f1`` with 32 bytes in
which byte *i* is the byte at block PC + *i*. A fault is returned with ``lv_ic_flt_f1`` and
``lv_ic_flt_hw_f1``, the first halfword of the block affected by it (0 for an ITLB fault, the line
boundary when only the second line failed on AXI). A demand miss holds the fetch in f1 until its
line is complete in its fill buffer, from which it is forwarded until it is installed, and later fetches wait behind it.

Flush
=====

``lv_ftq`` arbitrates every redirect and drives the flush signals in the same cycle as the
redirect, combinationally from the ports. Units act on them at the clock edge.

===================  ===================================================================
Signal               Effect
===================  ===================================================================
lv_flush_all         Every fetch, aligner, decode and rename stage, the instruction
                     buffer, and the micro-op cache path, queue and order FIFO are emptied. Asserted for back-end redirects, flushing
                     resolutions and (later) decode-stage redirects
lv_flush_be          Back-end redirect. Rename restores the retirement RAT and free-list
                     heads, checkpoints and training-queue pointers are cleared
lv_flush_ckpt_valid  Flushing resolution. Rename restores checkpoint lv_flush_ckpt
lv_flush_mask        Partial flush for p1, p2 and predecode redirects. The cache and the
                     micro-op cache drop every block whose FTQ index bit is set one cycle
                     later, and the aligner drops such a block taken in the cycle of the
                     mask
===================  ===================================================================

Aligner interface
=================

When the cache's f1 block moves into f2 (``lv_al_take_f1``), the aligner registers the block
information (``lv_fbi_*_f1``) that the FTQ presents combinationally for ``lv_al_idx_f1``,
including a p1 override written in the same cycle. The information gives the predicted end in
halfwords, whether the block ends in a predicted-taken slot, which slot, its target and both slot
descriptors. Instructions that start at or after the end are dropped.

The predecode check in f2 compares the block with its prediction. A direct jump that was not
predicted, a direct jump or taken conditional branch predicted with a wrong target, or a
predicted slot that is not the start of a control-flow instruction of that type, is reported on
``lv_pd_*_f2``: the FTQ index, the halfword offset and length of the last instruction kept, its
control-flow type (NONE when the block just continues) and the next fetch PC. The aligner also reports
a 32-bit instruction that ends past the predicted end, a straddling instruction whose slot is
compressed, a held taken straddler that the rest of its block does not follow, and a joined instruction whose block keeps no instruction of its own. The aligner keeps
the block up to that instruction, and the FTQ rewrites the entry, squashes younger entries and
fetches, and repairs history and return stack from the entry's checkpoint. Fetch stops after a
block with a fault until the next flush.

The report is registered at the end of f2 and reaches the FTQ in the next cycle, so the FTQ
acts on a predecode redirect one cycle after the check. The aligner squashes the f1 block of the
check cycle itself, f2 is empty in the next cycle, and the partial flush of that cycle drops the
younger blocks still in fetch. A redirect that the FTQ takes in the check cycle acts first. The
aligner drops the report when the flush mask of the check cycle named its block, when the FTQ
withdrew the checked block in that cycle, and when a p2 change of the block in that cycle ends it
before the reported instruction, which then keeps the p2 prediction. A straddler reported with a
withdrawn block is checked again when that block is fetched again. A report that reaches the FTQ
wins over a p2 change of its block received in the check cycle, and the aligner does not apply
that change.

The instruction buffer hands decode up to six instructions a cycle in ``lv_ib_*`` slots,
contiguous from slot 0. A group holds at most one conditional branch or JALR, so that a second
one starts the next group. Decode takes the whole group when ``lv_ib_ready`` is high. Each slot
carries its PC, the expanded instruction word, the compressed flag, the FTQ index, whether it is
the last instruction of its block, the predicted direction and target, its branch slot, and any
fault with its tval.

Micro-op cache path
===================

The micro-op cache (``lv_uopc``) sits beside the fetch path. The FTQ offers every block in f0 to
both, and a block that hits is read in u1, checked in u2 and handed to decode from a micro-op
queue, skipping the instruction cache, the aligner and the slot decoders. A block that misses is
fetched as before. The lv_uopc Micro-op Cache Datasheet specifies the unit. The cache path is
not yet in the shipped build, whose FTQ sends every block to the instruction cache. This section gives
the rules that the other units share with it and the changes at their interfaces.

Order of delivery
-----------------

Both paths deliver in FTQ order. f0 records one entry for each segment in the order FIFO of
``lv_uopc``: a whole block, the cache part of a block or the rest of a block. Decode takes each
group from the source that the FIFO head names and never mixes the two sources in one group. The
cache path can run ahead, and its blocks then wait in the queue, so the oldest segment is always
in its own path and can drain. Every flush removes the younger blocks from both paths, the queue
and the FIFO.

Straddling instructions
-----------------------

A line holds a straddling last instruction whole. The block B that follows a block A in sequence
is looked up with the tail flag set and, on the fetch path, has its first halfword dropped by the
aligner, exactly when A was delivered wholly by the cache path, A does not end predicted taken,
and A's final end equals its line's end with the line's straddle bit set. A block may be looked
up at all only after a back-end or resolution redirect, after a block that ends predicted taken,
or after a block delivered wholly by the cache path. The aligner's straddle register therefore
only ever meets a block on the fetch path. Every front-end redirect that moves A's end restarts
B, and the flags are derived again for the restarted block.

lv_ftq
------

The FTQ changes as follows.

* Each entry keeps its path, its line end and its line straddle bit, loaded from
  ``lv_uc_hit_f0``, ``lv_uc_end_f0`` and ``lv_uc_strad_f0`` when the fetch is accepted. A rest
  or second fetch leaves them unchanged.
* ``lv_fetch_uc_ok_f0`` and ``lv_fetch_drop_f0`` are derived for each fetch from the entry
  before it, as above. The bypass block after a back-end redirect or a flushing resolution has
  ``lv_fetch_uc_ok_f0`` high and ``lv_fetch_drop_f0`` low.
* When the final range of a cache-path block passes its line's end plus the straddle bit, the
  rest is fetched at the block start plus twice the line end, with the block's index and
  ``lv_fetch_base_f0`` equal to the line end. It is sent in the first cycle after
  ``lv_uc_done_u2`` for the block and after the block's p2 cycle, and no younger fetch is
  issued before it. The second fetch of a block with a taken straddler raises
  ``lv_fetch_join_f0``.
* ``lv_uc_idx_u1`` reads the block information (``lv_ubi_*_u1``) as ``lv_al_idx_f1`` does,
  including a p1 rewrite in the same cycle.
* A p2 change of a cache-path block is sent on ``lv_ufix_*_p2`` instead of ``lv_fix_*_p2``. Such a
  block is never fetched again. Forced guards, jumper candidates and taken straddlers are applied
  in de from the registered change.
* A predecode redirect from u2 (``lv_upd_*_u2``) takes the priority of a predecode redirect from
  f2. When both are raised in one cycle the older FTQ index wins, and when the u2 redirect wins
  over a live f2 block, ``lv_drop_f2`` withdraws that block's buffer write. The entry rewrite and
  the repair are those of an f2 redirect.
* A table never steals p0 in the cycle after a back-end or resolution redirect. The training
  queue already holds its update valids low in the cycle of a full flush and the next. The hit
  budget of 7 cycles now depends on this rule in cycle 1.

lv_icache
---------

The cache takes fetches on ``lv_ic_fetch_valid_f0``/``lv_ic_fetch_ready_f0`` from ``lv_uopc``
instead of the FTQ, so it never sees a block that hits. It carries ``lv_fetch_drop_f0`` and
``lv_fetch_base_f0`` with the fetch and returns them with the block as ``lv_ic_drop_f1`` and
``lv_ic_base_f1``.

lv_align
--------

The aligner changes as follows.

* With ``lv_ic_drop_f1`` the first halfword of the block is dropped, and the block is scanned
  from halfword 1 without a join.
* With ``lv_ic_base_f1`` = *b*, the block is the rest of a cache-path block. Halfword *h* of the
  fetch is offset *b* + *h* of the block, slots and the predicted end are taken relative to *b*,
  slots below *b* are ignored, and ``lv_pd_off_f2`` gives the offset from the block start.
* The slot match, the four problems of an instruction that lies in the block, the first-problem
  select and jumper adoption move into ``lv_pd_check`` in ``rtl/common``, which ``lv_align_f2``
  and ``lv_uopc`` both instantiate. The straddle cases stay in ``lv_align_f2``.
* The decode group ends after the segment end that completes the run of fetch-path entries at
  the FIFO head (``lv_uo_fetch_run``). The run comes from flops.
* Each buffer entry also holds its halfword offset in its block and whether the block started
  with a straddler's second half, presented as ``lv_ib_off`` and ``lv_ib_tail``.

lv_dec
------

Decode changes as follows.

* ``lv_ib_ready`` is high only while the FIFO head names the fetch path, and ``lv_uq_ready``
  only while it names the cache path. Both still follow the rule that the register is empty or
  its group leaves. The decode register loads one group from one source.
* A cache-path group bypasses ``lv_dec_slot``, and its static fields come from ``lv_uq_*``. The
  region fields, prediction, checkpoint allocation and region marking are those of a fetched
  group, and ``lv_pred_rd_entry_ib`` reads the guard of the selected group.
* ``lv_uq_fix_*`` is applied to the micro-ops of its index in the decode register, in the way the
  aligner applies a p2 change. Partial flushes never reach the decode register, because decode
  never holds a block younger than one in f2 or u2.
* ``lv_uo_pop`` gives the number of segment ends (``lv_ib_blk_end`` or ``lv_uq_seg_end``) in the
  group taken.
* The decode output bus to rename is also the build port of ``lv_uopc``. It adds ``lv_de_off``,
  ``lv_de_tail`` and ``lv_de_src``.

lv_pred and lv_csr
------------------

``lv_pred`` gives the region fields of a second index (``lv_uc_idx_u1``) on ``lv_urgn_*_u1``, and
the region fields of the p2 block as p2 leaves them on ``lv_rgn_*_p2``. ``lv_csr`` drives
``lv_ctl_uopc_en`` from CTL_UOPC_EN and counts the seven ``lv_evt_uc_*`` events. CNT_FETCH now
counts ``lv_ic_fetch_valid_f0`` with ``lv_ic_fetch_ready_f0``, so it still counts only blocks sent
to the instruction cache.

Signals
-------

The signals that cross between ``lv_uopc`` and the other units are listed below. The ``lv_uq_*``
group fields, the ``lv_urgn_*_u1`` region fields and the ``lv_uq_fix_*`` fields are listed in full
in the unit's datasheet.

=====================  ============  =====  ==================================================
Signal                 Driver        Width  Meaning
=====================  ============  =====  ==================================================
lv_fetch_uc_ok_f0      lv_ftq        1      The block may take the cache path
lv_fetch_drop_f0       lv_ftq        1      Tail flag of the lookup, drop flag on the fetch
                                            path
lv_fetch_base_f0       lv_ftq        5      Rest of a cache-path block from this halfword
lv_fetch_join_f0       lv_ftq        1      Second fetch of a block with a taken straddler
lv_fetch_ready_f0      lv_uopc       1      The fetch is accepted on one path
lv_ic_fetch_valid_f0   lv_uopc       1      Fetch to the instruction cache
lv_ic_fetch_ready_f0   lv_icache     1      The instruction cache accepts it
lv_uc_hit_f0           lv_uopc       1      The accepted fetch takes the cache path
lv_uc_end_f0           lv_uopc       5      End of the hit line in halfwords
lv_uc_strad_f0         lv_uopc       1      The hit line ends with a straddler
lv_ic_drop_f1          lv_icache     1      Drop the first halfword of the block
lv_ic_base_f1          lv_icache     5      Block offset of the first halfword of a rest
lv_uc_idx_u1           lv_uopc       6      FTQ index of the u1 block
lv_ubi_end_u1          lv_ftq        5      Its predicted end
lv_ubi_taken_u1        lv_ftq        1      It ends in a predicted-taken slot
lv_ubi_tslot_u1        lv_ftq        1      The slot that ends it
lv_ubi_target_u1       lv_ftq        64     Predicted target of that slot
lv_ubi_slot_u1         lv_ftq        18     Slot descriptors
lv_upd_valid_u2        lv_uopc       1      Predecode redirect from u2
lv_upd_idx_u2          lv_uopc       6      FTQ index of the last kept instruction
lv_upd_off_u2          lv_uopc       4      Its halfword offset
lv_upd_rvc_u2          lv_uopc       1      Its length is one halfword
lv_upd_cfi_u2          lv_uopc       3      Its control-flow type, NONE when fetch continues
lv_upd_target_u2       lv_uopc       64     Next fetch PC
lv_upd_jumper_u2       lv_uopc       1      The reported jump is adopted as the jumper
lv_uc_done_u2          lv_uopc       1      The cache part of a block left u2
lv_uc_done_idx_u2      lv_uopc       6      Its FTQ index
lv_ufix_valid_p2       lv_ftq        1      p2 change of a cache-path block
lv_ufix_idx_p2         lv_ftq        6      Its FTQ index
lv_ufix_end_p2         lv_ftq        5      New end
lv_ufix_taken_p2       lv_ftq        1      The block ends taken
lv_ufix_target_p2      lv_ftq        64     Next PC after the block
lv_rgn_valid_p2        lv_pred       1      The p2 block lies in a region or opens one
lv_rgn_entry_p2        lv_pred       5      Its predication-table entry
lv_rgn_guard_p2        lv_pred       1      The p2 block holds the guard
lv_rgn_goff_p2         lv_pred       4      Guard offset
lv_rgn_jumper_p2       lv_pred       1      The p2 block holds a jumper
lv_rgn_joff_p2         lv_pred       4      Jumper offset
lv_uq_valid            lv_uopc       6      Cache-path group slots
lv_uq_ready            lv_dec        1      Decode takes the cache-path group
lv_uq_seg_end          lv_uopc       6      Last micro-op of its segment
lv_uo_src              lv_uopc       1      Path of the order FIFO head
lv_uo_fetch_run        lv_uopc       3      Fetch-path entries at the FIFO head, 0 to 7
lv_uo_pop              lv_dec        3      Segment ends taken by decode
lv_ib_off              lv_align      6x4    Halfword offset of the instruction in its block
lv_ib_tail             lv_align      6      Its block started with a straddler's second half
lv_de_off              lv_dec        6x4    As lv_ib_off, in de
lv_de_tail             lv_dec        6      As lv_ib_tail, in de
lv_de_src              lv_dec        1      Source of the group in de
lv_ctl_uopc_en         lv_csr        1      Micro-op cache enable
lv_evt_uc_*            lv_uopc       1, 3   Events of the seven micro-op cache counters
=====================  ============  =====  ==================================================

Rename and the FTQ
==================

In r2, every micro-op is reported to the FTQ on ``lv_r2_*`` in the cycle it is renamed, which can be before its dispatch transfer. A group that is flushed while it waits in the dispatch register has already been reported, which is harmless because the flush also empties the FTQ entries, snapshots and training-queue entries that it named.
The report depends only on registers of ``lv_ren``, so it is also made in a cycle with ``lv_flush_all``, in which r2 renames nothing. The FTQ drops a report made in such a cycle, and ``lv_pred`` only clears the predication flag of a free training-queue entry.
A set ``lv_r2_blk_end`` releases the FTQ entry. ``lv_r2_tq_new`` marks the first micro-op of a
block that was given a training-queue entry, and the FTQ copies the block's prediction data into
that entry. ``lv_r2_ckpt_valid`` writes the branch snapshot table entry ``lv_r2_ckpt``.

Rename owns the training-queue tail and assigns one entry to each block, in program order, while
the queue has room (``lv_tq_head`` from the FTQ, with a wrap bit). A block that finds the queue
full is not trained. The tail is saved in every checkpoint and restored with it. A back-end
redirect clears both pointers. The FTQ releases an entry when a micro-op with ``lv_ret_blk_end``
of that entry retires, after training the tables from it.

Checkpoints
===========

Decode allocates checkpoint indices in de from a pool of 16, so that predication marking can know
a guard's index. A group with a checkpointed micro-op waits in de when the pool is empty. Rename
writes the RAT copy, the free-list heads and the training-queue tail in r2. A resolution releases
its index. A flushing resolution restores its checkpoint and also releases every younger one. A
back-end redirect releases all of them.

Predication interfaces
======================

Predication is split over five units. ``lv_crit`` finds branches that mispredict often near the
ROB head, ``lv_conv`` learns their convergence, ``lv_pred`` holds the learned entries and steers
fetch through both paths, region marking in de (``lv_dec``) labels the micro-ops and reports how
each region ended, and ``lv_thr`` decides per epoch which entries may predicate. ``lv_csr`` holds
their control fields. The signals that cross between them are listed below. Widths are in
``lv_ctl.vh`` and ``lv_pred.vh``.

Control fields
--------------

``lv_csr`` drives the fields below from flops. A unit samples them every cycle, and a change takes
effect for the next region, candidate or epoch that starts.

===================  ====================  ==============================================
Signal               Width                 Meaning
===================  ====================  ==============================================
lv_ctl_pred_en       1                     Predication may open regions
lv_ctl_body_max      LV_CTL_BODY_MAX_W     Largest body in micro-ops, 8 to 32
lv_ctl_learn_win     LV_CTL_LEARN_WIN_W    Learner window in instructions, 8 to 32
lv_ctl_crit_win      LV_CTL_CRIT_WIN_W     Critical-table clearing window, log2 of retired
                                           instructions
lv_ctl_epoch_len     LV_CTL_EPOCH_W        Epoch of 4,096 shifted left by this code, in
                                           retired true-path instructions
lv_ctl_thr_shift     LV_CTL_THR_SHIFT_W    Throttle threshold shift
lv_ctl_thr_period    LV_CTL_THR_PERIOD_W   Throttle reset period code
===================  ====================  ==============================================

Learning
--------

``lv_pred`` keeps the PC, the type and the guard role of every checkpointed micro-op, written
at its dispatch transfer and indexed by checkpoint, and reads them for each resolution slot in the
cycle of the resolution, so that ``lv_crit`` can count a misprediction by PC.

=====================  ================  =====  ============================================
Signal                 Driver            Width  Meaning
=====================  ================  =====  ============================================
lv_res_pc              lv_pred           2x64   PC of the resolved micro-op
lv_res_cond            lv_pred           2      It is a conditional branch
lv_res_guard           lv_pred           2      It is the guard of a predicated region
lv_crit_cand_valid     lv_crit           1      A saturated entry offers its PC
lv_crit_cand_pc        lv_crit           64     That PC
lv_conv_cand_ready     lv_conv           1      The learner is idle and takes the offer
lv_conv_done_valid     lv_conv           1      The learner finished with a candidate
lv_conv_done_pc        lv_conv           64     The candidate's PC
lv_conv_done_ok        lv_conv           1      It was confirmed and written into lv_pred
lv_conv_wr_valid       lv_conv           1      Write a confirmed entry into lv_pred
lv_conv_wr_pc          lv_conv           64     Guard PC
lv_conv_wr_type        lv_conv           2      Convergence type (LV_CONV_*)
lv_conv_wr_backward    lv_conv           1      Backward candidate, learned in the
                                                transformed view
lv_conv_wr_target      lv_conv           64     Guard's taken target
lv_conv_wr_reconv      lv_conv           64     Reconvergence PC
lv_conv_wr_size        lv_conv           2      Body-size code
=====================  ================  =====  ============================================

A crit offer transfers when ``lv_crit_cand_valid`` and ``lv_conv_cand_ready`` are both high. The
learner watches the decoded stream that region marking in de presents to it.

Application
-----------

``lv_pred`` matches the p2 block, overrides the guard direction, selects and substitutes the
jumper, and keeps the region state of every FTQ entry. The aligner carries the fields below with
every instruction from the FTQ entry of its block through the instruction buffer into de. Region
marking reads the entry's descriptor for the guard of a group in the ib cycle in which decode
takes the group. The aligner drives the entry from a register that holds the entry of the first
guard in the instruction buffer, which is the guard of any group that holds one, and decode
checks it against the guard's own entry.

=====================  ================  =====  ============================================
Signal                 Driver            Width  Meaning
=====================  ================  =====  ============================================
lv_ib_rgn_valid        lv_align          6      The block was fetched under an open region
                                                or opens one
lv_ib_rgn_entry        lv_align          6x5    Predication-table entry of that region
lv_ib_rgn_guard        lv_align          6      The instruction is the region's guard
lv_ib_rgn_jumper       lv_align          6      The instruction is the region's jumper
lv_pred_rd_entry_ib    lv_align          5      Entry of the first guard in the buffer,
                                                registered
lv_pred_rd_type_ib     lv_pred           2      Its convergence type
lv_pred_rd_back_ib     lv_pred           1      Its backward flag
lv_pred_rd_target_ib   lv_pred           64     Its guard target
lv_pred_rd_reconv_ib   lv_pred           64     Its reconvergence PC
=====================  ================  =====  ============================================

Region marking trusts none of these fields for correctness. It checks the guard, the jumper and
the reconvergence point against exact instruction PCs, and any failed check ends the region as
diverged, so a stale or replaced entry costs only a flush.

Throttle
--------

``lv_thr`` keeps one state machine for each predication-table entry.

=====================  ================  =====  ============================================
Signal                 Driver            Width  Meaning
=====================  ================  =====  ============================================
lv_thr_allow           lv_thr            32     Entry may predicate in the current epoch
lv_pred_new_valid      lv_pred           1      An entry was written by the learner
lv_pred_new_entry      lv_pred           5      Its index
lv_pred_inv_valid      lv_pred           1      A guard of a predicated instance retired
lv_pred_inv_entry      lv_pred           5      Its entry
=====================  ================  =====  ============================================

The throttle counts retired true-path instructions and cycles from the retirement port itself.
Performance events reach ``lv_csr`` from the units that see them, as ``lv_csr`` specifies.
