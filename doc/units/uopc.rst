=================================
lv_uopc Micro-op Cache Datasheet
=================================

.. sectnum::

Design
======

The micro-op cache holds the decoded micro-ops of fetch blocks. A block that hits skips the
instruction cache, the aligner and the slot decoders, and reaches de one cycle earlier than on the
fetch path. The FTQ offers every block at f0 to both paths. ``lv_uopc`` compares its tags in f0
beside the ITLB lookup and, on a hit, takes the block itself. The line is read in u1, and in u2
the block is checked against its prediction with the same predecode check that the aligner uses.
u2 writes a micro-op queue, which is bypassed when empty, and decode takes groups of up to six
micro-ops from it. A miss goes down the fetch path unchanged.

Both paths deliver blocks in FTQ order. f0 records the path of every block in an order FIFO, and
decode takes each block from the source that the FIFO names. The cache is filled from the fetch
path. A build collector gathers the micro-ops of each fetch-path block as they leave de, and a
small build queue writes the finished block into the cache in a cycle in which u1 does not read.

Only static information is stored. The PC of a micro-op is formed from the block start and the
instruction's offset, and the prediction, region fields, checkpoint, guard tag, training-queue
index and physical registers are added downstream exactly as for a fetched block.

The unit is split into the modules below. The predecode check is shared with the aligner and is
placed in ``rtl/common``.

================  =================================================================
Module            Contents
================  =================================================================
lv_uopc           Ports, context registers, enable and events
lv_uopc_tag       Tag, valid and pseudo-LRU flops, f0 lookup, build-write select
lv_uopc_data      Data RAM through ``lv_ram_sp``, u1 read sequence
lv_uopc_u2        u2 register, predecode check, PC formation, p2 fix registers
lv_uopc_q         Micro-op queue, decode group select, fix of queued entries
lv_uopc_ord       Order FIFO
lv_uopc_bld       Build collector and build queue
lv_pd_check       Predecode check of one block (``rtl/common``)
================  =================================================================

Sizes, field positions and state codes are defined in ``rtl/include/lv_uopc.vh``.

Organization
============

The cache holds 2,048 micro-op slots in 32 sets of eight ways. A way holds one line of up to
eight micro-ops. A block of nine to 16 micro-ops takes two lines of its set, called part 0 and
part 1, which are read in consecutive cycles. A fetch block never holds more than 16
instructions, so no block needs a third line.

Tags, valid bits, the line information used in f0 and the pseudo-LRU state are flops. The
micro-op records are in one single-port RAM behind ``lv_ram_sp`` with 256 rows, one for each set
and way (row = set * 8 + way), of 900 bits. The RAM is not reset and is read only behind a valid
bit.

Set index
---------

Blocks of a short loop start in consecutive 32-byte chunks or at branch targets inside a chunk.
The set index spreads both over the sets:

    set = VA[9:5] XOR {0, VA[4:1]} XOR VA[14:10]

where VA is the block start. Up to 32 consecutive 32-byte chunks of a 1 KiB region map to 32
different sets, and blocks that start at different halfwords of one chunk map to different sets.
VA[9:5] follows from the set, VA[14:10] and VA[4:1], so the tag stores the remaining bits only.

Tag
---

Each way holds the key and the line information below in flops. A lookup hits a way when the way
is valid and every key field is equal.

============  =====  ========================================================================
Field         Width  Content
============  =====  ========================================================================
va_hi         54     Block start VA[63:10]
va_lo         4      Block start VA[4:1]
asid          16     ASID of the fetch (satp[59:44] current at the fetch)
priv          2      Privilege mode of the fetch (LV_PRIV_*)
tail          1      The block starts with the second half of the previous block's straddler
part          1      Part of the block held by this line (0 or 1)
two           1      The block has a part 1 line (part 0 lines only)
end           5      End of the block's byte range, halfwords from the start, 1 to 16
strad         1      The block's last instruction straddles past ``end``
============  =====  ========================================================================

The key is the first six fields. ``two``, ``end`` and ``strad`` describe the whole block and are
written into both lines of a two-line block, and f0 uses those of part 0.

Line range
----------

A line covers the instructions that start in its block, a straddling last instruction included.
``end`` is the end of the last instruction in halfwords, limited to the fall-through end L of the
block (16, or the halfwords left in the page when fewer). ``strad`` is set when the last
instruction is a 32-bit instruction at halfword L - 1, whose second half lies in the next 32
bytes or on the next page. A block that ends at halfword 17 with a taken straddler is stored with
``end`` 16 and ``strad`` set. The covered length of a line is ``end`` + ``strad`` halfwords.

Micro-op record
---------------

A row holds eight records of 112 bits, record *k* in bits ``[112k+111 : 112k]``, and the number
of valid records (1 to 8) in bits 899:896. Records are in program order. The static fields are
those of ``lv_dec_slot``, in the encodings of ``lv_uop.vh``.

==========  ========  =====  ==============================================================
Field       Bits      Width  Content
==========  ========  =====  ==============================================================
off         3:0       4      Halfword offset of the instruction from the block start
rvc         4         1      16-bit instruction
insn        36:5      32     Instruction word, compressed forms expanded
fu          40:37     4      Functional unit class
op          46:41     6      Operation
imm         78:47     32     Immediate, and for a JAL or branch its direct offset
use_imm     79        1      Second operand is the immediate
src1        86:80     7      valid, class, logical register (bits 80, 81, 86:82)
src2        93:87     7      As src1
src3        100:94    7      As src1
dst         107:101   7      valid, class, logical register (bits 101, 102, 107:103)
cfi         110:108   3      Control-flow type (LV_CFI_*)
ckpt        111       1      The micro-op needs a checkpoint
==========  ========  =====  ==============================================================

The predecode check needs the start, length, type and direct offset of every instruction. These
follow from ``off``, ``rvc``, ``cfi`` and ``imm``, so no separate predecode field is stored. The
instruction word is stored because the dispatch port carries it.

Lookup in f0
============

The FTQ presents each fetch on ``lv_fetch_*_f0`` to the cache and to ``lv_uopc`` in the same
cycle. ``lv_uopc`` looks the block up when all of the following hold.

* ``lv_fetch_uc_ok_f0`` is high. The FTQ sets it for a block that follows a back-end or
  resolution redirect, a block whose previous block ends predicted taken, and a block whose
  previous block hit and needs no rest (section Straddling instructions).
* The fetch is not a rest (``lv_fetch_base_f0`` zero and ``lv_fetch_join_f0`` low).
* ``lv_ctl_uopc_en`` is high.

The key is the block start, the ASID and privilege registered from the last back-end redirect,
``lv_fetch_drop_f0`` as the tail flag and part 0. The block hits when part 0 matches and, when its
``two`` bit is set, part 1 matches in the same set. The compare uses the tag flops only. A way
that the build writes in the same cycle (section Build write) counts as not matching, and so does
a block whose part 1 way is being written.

A fetch is accepted on one path only. ``lv_fetch_ready_f0`` is given in the table.

=========================  ==============================  ======================================
Lookup                     lv_fetch_ready_f0               Path
=========================  ==============================  ======================================
Hit                        Room in u1 and the queue, and   Cache. The instruction cache sees no
                           room in the order FIFO          fetch (``lv_ic_fetch_valid_f0`` low)
Miss, or no lookup         ``lv_ic_fetch_ready_f0`` and    Fetch
                           room in the order FIFO
=========================  ==============================  ======================================

u1 has room when it is idle or reads the last line of its block in this cycle, and the queue has
room when

    count + 8 * lines + 16 <= 48

where count is the number of queued micro-ops and lines is the number of lines in u1 and u2 in
this cycle. u1 holds one line while it reads. u2 holds one line, except in the second cycle of a
two-line block, when it holds both. A hit that finds no room waits in f0. It does not move to the fetch path. No hit is
accepted while u1 reads part 0 of a two-line block.

With the accepted hit, ``lv_uc_hit_f0`` is high and ``lv_uc_end_f0`` and ``lv_uc_strad_f0`` give
the line's ``end`` and ``strad``. The FTQ keeps the path, the end and the straddle bit in the
entry. The hit updates the pseudo-LRU state of the set for part 0 and part 1.

Read and check
==============

u1
--

In u1 the RAM row of part 0 is read, and for a two-line block part 1 is read in the next cycle.
In the first u1 cycle ``lv_uc_idx_u1`` reads the block information from the FTQ
(``lv_ubi_*_u1``) and the region fields from ``lv_pred`` (``lv_urgn_*_u1``), which are
registered for u2. The FTQ gives a p1 rewrite of the entry in the same cycle, as it does for the
aligner on ``lv_fbi_*_f1``. u1 never stalls.

u2
--

u2 holds the block for one cycle, or for two cycles when part 1 is read. It works from the RAM
outputs and registered state only. In the first cycle of a two-line block part 0 is registered,
and the whole block is checked and leaves u2 in the second cycle, so the micro-ops of a block
always leave u2 together.

The kept range is the first ``min(F, end + strad)`` halfwords, where F is the predicted end from
``lv_ubi_end_u1``. Records whose offset lies beyond the kept range are dropped. When F exceeds
``end + strad``, the micro-ops from ``end`` to F are missing and are fetched on the fetch path as
the rest of the block (section Rest of a block). The last micro-op of the cache part then has
its segment end set, but not its block end.

The predecode check (``lv_pd_check``, section Predecode check) runs over the kept records with the
block information and region fields of u1. It finds the same problems as in f2, and the first
one in program order is reported on ``lv_upd_*_u2``. Records after the reported one are dropped,
and the reported one becomes the last micro-op of its block with the reported direction and
target. Matched slots give each micro-op its branch slot, and the ending slot its predicted
direction and target, exactly as the aligner does.

The halfwords below the line's ``end`` are open to the check, and every kept record there is a
start. A straddler held at ``end`` - 1 does not lie wholly in the block, so its halfword is
neither open nor a start, as for a straddler at a page end on the fetch path, and it is kept
when ``lv_pdc_keep`` is set at its halfword. A slot whose offset, type and length match the
straddler is its branch slot (slot 0 first), and when that slot is the ending slot of a block
that ends predicted taken, the straddler is predicted taken with the predicted target. The
encoded target of a record is its PC plus the sign-extended 32-bit ``imm``, and
``lv_pdc_subst`` is set for a block that holds a flagged jumper (region valid and ``jumper``), as
in the aligner, so the target of its ending slot is not compared.

Each micro-op leaves u2 with its PC (block start + 2 * ``off``), its FTQ index, block end and
segment end, prediction fields, region fields and the record fields. In the same cycle
``lv_uc_done_u2`` reports that the cache part of the block has left u2. u2 raises neither a
redirect nor ``lv_uc_done_u2`` for a block that the registered flush mask drops in this cycle.

The region fields of each micro-op follow those of the aligner. ``rgn_valid`` and ``rgn_entry``
come from the region fields of the block. The micro-op at ``goff`` is the guard when it is a
conditional branch and not the reported one, and otherwise that micro-op has ``rgn_valid`` low.
The micro-op at ``joff`` is the jumper unless it is the reported one, and a reported jump that
the check adopts is the jumper.

Redirect order
--------------

A redirect from u2 and one from f2 can fall in the same cycle. The FTQ takes the one whose FTQ
index is older, and the other block is younger and is squashed by the flush mask. When the u2
redirect wins over a block in f2, the FTQ also raises ``lv_drop_f2`` so that the aligner
withdraws the buffer write of that block in the next cycle. A younger block in u2 normally
follows the f2 block by at least one stage, so the u2 block is the younger one unless u2 holds a
two-line block for its second cycle. Both orders are possible and must be handled.

Micro-op queue
==============

The queue holds 48 micro-ops in flops, in order, with the fields that leave u2. It is bypassed
when empty. When the queue is empty, the decode group is formed from the micro-ops of u2 and
those not taken are written into the queue. Otherwise u2 writes the queue and the group is formed
from the queue head.

The group on ``lv_uq_*`` is contiguous from slot 0 and follows the rules of the instruction
buffer. Slot *k* is valid when a micro-op is available for it and slot *k* - 1 is valid, unless
slot *k* is a second micro-op with ``ckpt`` set or a segment end in slots 0 to *k* - 1 is the
last segment of the run of cache-path segments at the head of the order FIFO. The run is taken
after the registered flush mask has removed its entries, and ``lv_uq_valid`` is low while the
head is not a cache-path entry. Decode takes the whole group when ``lv_uq_ready`` is high.

p2 result
---------

A block on the cache path is in u1 or u2 in its p2 cycle at the latest, because f0 is never
earlier than p0. Its p2 change therefore arrives after it has been taken, and the FTQ sends it on
``lv_ufix_*_p2`` with the region fields of the block as p2 left them. p2 never lengthens such a
block (the FTQ datasheet, section Overrides). Two fix registers hold a change from the end of the
p2 cycle until it has been applied.

A change is applied in the first cycle after it is registered in which the block is no longer in
u1 or u2, one change in a cycle and in the order of arrival. It is applied to queued micro-ops of
that FTQ index, and ``lv_uq_fix_*`` gives it to decode, which applies it to the micro-ops of that
index in the decode register. In that cycle the micro-ops at or beyond the new end are dropped,
the last kept micro-op becomes the block end with the new direction and target, and the guard,
jumper and region fields are replaced. The group on ``lv_uq_*`` already shows the change, and the
queue entries are rewritten at the end of the cycle. A redirect from u2 for the block drops its
change, because the redirect rewrites the entry again, and so do the flush mask and a full flush.

The last kept micro-op becomes the block end only when it reaches the new end (``off`` plus its
length in halfwords at least the new end). Otherwise the rest of the block is still to come, and
only the region fields change. The guard and jumper flags are given to the micro-ops at ``goff``
and ``joff``, and ``rgn_valid`` and ``rgn_entry`` to every micro-op of the index.

The dropped micro-ops must be the youngest in the queue, which holds because a change that
shortens a block is sent with a flush mask that removes every younger block. The queue removes
the dropped entries from its tail.

Order FIFO
==========

The FIFO has 16 entries, each an FTQ index and a path bit (``LV_UC_PATH_*``). f0 writes one entry
for every accepted fetch except the second fetch of a block with a taken straddler
(``lv_fetch_join_f0``), which only completes the fetch-path segment before it. A rest of a
cache-path block is written as a fetch-path entry. f0 accepts nothing while the FIFO is full.

Each entry stands for one segment: a whole block, the cache part of a block or the rest of a
block. Decode takes the group of the source that the head entry names, and never mixes the two
sources in one group. ``lv_uo_pop`` gives the number of segment ends in the group that decode
takes, and the FIFO head advances by it.

``lv_uo_src`` gives the path of the head entry and ``lv_uo_fetch_run`` the number of fetch-path
entries at the head before the first cache-path entry (0 when the head is a cache entry). It is 7
when none of the first seven entries is a cache-path entry, which includes a FIFO of fewer
entries and an empty FIFO. The run is read from the entries before the registered flush mask
removes any, so a cache-path entry that the mask removes in this cycle still ends it. The aligner
uses the run to end its group (section Changes at the other units). ``lv_uo_src`` is the fetch
path while the FIFO is empty.

The oldest block is always in its own path, and each path delivers in order, so the head can
always drain. A cache-path block that is ahead of an older fetch-path block waits in the queue.

Rest of a block
===============

When the final range of a cache-path block reaches past ``end + strad`` of its line, the micro-ops
from ``end`` on come from the fetch path. The FTQ sends the rest as a fetch at block start +
2 * ``end`` with the block's own index and ``lv_fetch_base_f0`` = ``end``, after the block has left
u2 without a predecode redirect and its p2 cycle has passed, and before any younger block. Until
then f0 issues nothing younger than the block.

A range can grow past the line only by a p1 override, which also squashes every younger block, or
be known to be longer when the block enters f0. p2 and the predecode check of u2 never lengthen a
cache-path block, so the rest, once fetched, is final. The aligner checks the rest, and a
predecode redirect of the rest reports the offset from the block start.

A block with a rest is delivered in two segments and is not a cache-path block for the rules of
section Straddling instructions. The build collects both parts and lengthens the line.

Straddling instructions
=======================

A line holds its straddling last instruction whole, so the next block must not deliver the
second half again. The FTQ derives ``lv_fetch_drop_f0`` for the block B that follows block A in
sequence. It is set exactly when all of the following hold.

* A hit and needs no rest, so it is delivered wholly by the cache path.
* A does not end predicted taken.
* A's final end equals its line's ``end`` and the line has ``strad`` set.

On the cache path B is looked up with the tail flag set. On the fetch path the flag travels with
the fetch through the cache, and the aligner drops B's first halfword and scans B from halfword
1. A block whose end lies elsewhere starts at an instruction boundary, and the flag is clear.

The flag is derived from A's state when B enters f0. Every front-end redirect that moves A's end
(p1, p2, or a predecode redirect from f2 or u2) squashes B, and the FTQ derives the flag again for
the block it restarts. The two halves of one straddler therefore always come from one path.

Build
=====

Collector
---------

The collector watches the micro-ops that leave de (``lv_de_valid`` with ``lv_de_ready`` and no
full flush). It gathers the micro-ops of the open block, keyed by FTQ index, with the static
fields of each micro-op and the block start (``lv_de_pc`` - 2 * ``lv_de_off``), ``lv_de_tail``,
the source of each group (``lv_de_src``) and the ASID and privilege current in that cycle. A
back-end redirect flushes de, so these are the ASID and privilege of the block's fetch.

When the micro-op with ``lv_de_blk_end`` leaves de, the block is complete. It is offered to the
build queue when all of the following hold.

* The enable bit is set.
* At least one micro-op of the block came from the fetch path. A block delivered wholly by the
  cache path is already present.
* No micro-op of the block carries a fault (``lv_de_flt`` not ``LV_FLT_NONE``). An illegal
  instruction counts as a fault.
* The collector saw every micro-op of the block from its first one, which it takes to be so when
  the first micro-op of the block has ``lv_de_off`` equal to ``lv_de_tail`` (0, or 1 for a block
  that starts with a straddler's second half).
* The block holds at most 16 micro-ops.

A micro-op opens a new block after a block end, when its FTQ index differs from that of the
micro-op before it, and when its offset is not above that of the micro-op before it. A block
left open by such a micro-op is discarded, so the records of a line are always in program order.

Every block that completes in a group is offered, in program order. The build queue takes as
many as it has free entries at the start of the cycle, and the rest are dropped, which counts
one event in the cycle.

The line's ``end`` and ``strad`` follow from the last micro-op as in section Line range. The block
left open at the end of a cycle is discarded when the registered flush mask names it, and
``lv_flush_all`` and an invalidation discard it in any case. A block that completes in the cycle
of the mask is still offered, because its micro-ops have left de.

Build queue
-----------

The build queue holds two blocks. A block offered while both entries are full is dropped and
counted. Blocks are written in order, one line per cycle, in cycles in which u1 does not read.
The head entry passes through the states of ``LV_UC_WR_*``. In SELECT the set, the ways and the
key are registered and the table below is applied, and PART1 (two-line blocks only) and PART0
each write one line. A state that writes waits while u1 reads. u1 itself is IDLE, PART0 or
PART1 (``LV_UC_U1_*``).

========================================  ================================================
State of the key in the set               Write
========================================  ================================================
Valid part 0 with ``end + strad`` at      None. The entry is discarded without counting
least that of the block
Valid part 0 with a shorter range         Into the same way, and part 1 into the way of
                                          the old part 1 when present
Not present                               Into the lowest invalid way, otherwise the way
                                          the pseudo-LRU names
========================================  ================================================

A two-line block writes part 1 first and part 0 last, and the way of part 0 is never chosen for
part 1. A lookup between the two writes finds the old part 0, whose ``end`` limits the micro-ops
taken from the new part 1. The tag, valid bit and information of a line change at the end of its
data write, and the write updates the pseudo-LRU state.

A valid part 1 line with the key of the block is reused for part 1 in every row of the table,
also when part 0 is not present, so that a set never holds two part 1 lines of one key. Part 1
is otherwise placed in the lowest invalid way other than the way of part 0, or else in the way
that the pseudo-LRU names. A new part 0 never takes the way of such a part 1 line. When the
pseudo-LRU names a way that a part may not take, the other way of its pair (way XOR 1) is used.

SELECT lasts one cycle and is entered in the cycle after an entry reaches the head. PART1 and
PART0 each last until their write is done. The state is IDLE exactly while the queue is empty.

Replacement
-----------

Each set has a tree pseudo-LRU of seven bits. The root chooses between ways 0 to 3 and 4 to 7,
and each bit points away from the most recent use. A hit marks its ways, and a write marks its
way. When a hit and a write mark the same set in one cycle, only the write is applied.

The bits are numbered as in the table. A set bit points to the upper half of its ways. The
victim follows the bits from the root, and marking a way sets every bit on its path to point to
the other half. A hit of a two-line block marks part 1 first and part 0 second. The state is
zero after reset, so way 0 is the first victim.

=====  ==================================
Bit    Chooses between
=====  ==================================
0      Ways 0 to 3 and ways 4 to 7
1      Ways 0 and 1 and ways 2 and 3
2      Ways 4 and 5 and ways 6 and 7
3      Way 0 and way 1
4      Way 2 and way 3
5      Way 4 and way 5
6      Way 6 and way 7
=====  ==================================

Invalidation and enable
=======================

A back-end redirect of kind FENCE.I, SFENCE.VMA (with any operands) or satp clears every valid
bit at the end of the redirect cycle, and drops the build queue, the collector and the write of
that cycle. The redirect also flushes every stage, so no lookup sees the old lines. The
invalidation is counted once.

A line is keyed by ASID and privilege, and page tables change only under SFENCE.VMA, so a hit
needs no ITLB lookup. A block with a fetch fault is never built.

``lv_ctl_uopc_en`` enables the cache. It is set at reset. While it is clear, every lookup misses,
the collector takes no block and the build queue writes nothing and is emptied. Blocks already
on the cache path are delivered. Invalidations still clear the valid bits while the cache is
disabled, so lines that remain valid are correct when it is enabled again.

Flush
=====

The flush signals act as follows.

=====================  ========================================================================
Event                  Effect
=====================  ========================================================================
lv_flush_all           u1, u2, the queue, the fix registers, the order FIFO and the collector's
                       open block are emptied at the edge. The f0 block is not accepted
lv_flush_mask          Registered. In the next cycle the blocks in u1, u2 and the queue, the
                       fix registers and the FIFO entries whose index bit is set are dropped.
                       A hit accepted in the cycle of the mask enters u1 and is dropped there
=====================  ========================================================================

A block in de is never younger than a block in f2 or u2, because decode takes blocks in FIFO
order. A partial flush therefore never reaches the decode register, which keeps only
``lv_flush_all``. The build queue keeps its entries through every flush except an invalidation.

Reset
=====

``rst_n`` clears the valid bits, the pseudo-LRU state, u1, u2, the queue and FIFO pointers, the
fix registers, the collector and the build queue, and the ASID and privilege registers (which
are loaded by the first back-end redirect). While ``rst_n`` is low ``lv_fetch_ready_f0``,
``lv_ic_fetch_valid_f0``, ``lv_uc_hit_f0``, ``lv_upd_valid_u2``, ``lv_uq_valid`` and every event
output are low.

Events
======

The unit presents the events below to ``lv_csr``, which counts them in the counters of the
register map (Livingston-FE Interface Specification, section Performance counters).

=====================  =====  ==================  ===============================================
Output                 Width  Counter             Event
=====================  =====  ==================  ===============================================
lv_evt_uc_hit          1      CNT_UC_HIT          Hit accepted in f0
lv_evt_uc_miss         1      CNT_UC_MISS         Lookup accepted in f0 on the fetch path
lv_evt_uc_blk_cache    3      CNT_UC_BLK_CACHE    Blocks whose last micro-op decode took from
                                                  the cache path
lv_evt_uc_blk_fetch    3      CNT_UC_BLK_FETCH    Blocks whose last micro-op decode took from
                                                  the fetch path
lv_evt_uc_build        1      CNT_UC_BUILD        Block written (once for a two-line block)
lv_evt_uc_drop         1      CNT_UC_DROP         Block dropped at a full build queue
lv_evt_uc_inval        1      CNT_UC_INVAL        Invalidation
=====================  =====  ==================  ===============================================

A lookup counts only when it is made, so blocks that are not eligible are neither hits nor
misses. A miss is counted when the instruction cache accepts the looked-up fetch.
``lv_evt_uc_blk_cache`` counts the block ends in the group that decode takes from the queue, and
``lv_evt_uc_blk_fetch`` is ``lv_uo_pop`` while the FIFO head is a fetch-path entry and no full
flush is raised. A block with a rest is counted on the fetch path.

Ports
=====

Widths are those of the shipped build. Multi-slot fields are flattened with slot *i* in bits
``[(i+1)*W-1 : i*W]``. The stage column gives the cycle in which a signal is valid.

The clock, context and flush ports are listed below.

========================  =====  =====  =====  ====================================================
Port                      Dir    Width  Stage  Description
========================  =====  =====  =====  ====================================================
clk                       in     1             Clock
rst_n                     in     1             Asynchronous reset, active low
lv_ctl_uopc_en            in     1             Cache enable (CTL_UOPC_EN)
lv_bred_valid             in     1             Back-end redirect
lv_bred_kind              in     3             Its kind, FENCE.I, SFENCE.VMA and satp invalidate
lv_bred_priv              in     2             Privilege from the target on
lv_bred_satp              in     64            satp from the target on, ASID in bits 59:44
lv_flush_all              in     1             Full flush
lv_flush_mask             in     48            Partial flush by FTQ index, registered
========================  =====  =====  =====  ====================================================

The f0 ports connect the FTQ, the instruction cache and the unit.

========================  =====  =====  =====  ====================================================
Port                      Dir    Width  Stage  Description
========================  =====  =====  =====  ====================================================
lv_fetch_valid_f0         in     1      f0     Fetch request from the FTQ
lv_fetch_pc_f0            in     64     f0     Fetch PC (block start, or start + 2 * base)
lv_fetch_idx_f0           in     6      f0     FTQ index
lv_fetch_uc_ok_f0         in     1      f0     The block may take the cache path
lv_fetch_drop_f0          in     1      f0     Tail flag of the lookup, drop flag on the fetch
                                               path
lv_fetch_base_f0          in     5      f0     Rest of a cache-path block from this halfword, 0
                                               otherwise
lv_fetch_join_f0          in     1      f0     Second fetch of a block with a taken straddler
lv_fetch_ready_f0         out    1      f0     The fetch is accepted on one of the paths
lv_ic_fetch_valid_f0      out    1      f0     Fetch request to the instruction cache (miss)
lv_ic_fetch_ready_f0      in     1      f0     The instruction cache accepts it
lv_uc_hit_f0              out    1      f0     The accepted fetch takes the cache path
lv_uc_end_f0              out    5      f0     ``end`` of the hit line
lv_uc_strad_f0            out    1      f0     ``strad`` of the hit line
========================  =====  =====  =====  ====================================================

The u1 and u2 ports read the block's prediction and report the predecode check.

========================  =====  =====  =====  ====================================================
Port                      Dir    Width  Stage  Description
========================  =====  =====  =====  ====================================================
lv_uc_idx_u1              out    6      u1     FTQ index whose block information is read
lv_ubi_end_u1             in     5      u1     Predicted end, halfwords from the block start
lv_ubi_taken_u1           in     1      u1     The block ends in a predicted-taken slot
lv_ubi_tslot_u1           in     1      u1     Slot that ends the block
lv_ubi_target_u1          in     64     u1     Predicted target of that slot
lv_ubi_slot_u1            in     18     u1     Two slot descriptors (LV_SI_*)
lv_urgn_*_u1              in     \-     u1     Region fields of the block, each with the name
                                               and width of its ``lv_rgn_*_f1`` field
lv_upd_valid_u2           out    1      u2     Predecode redirect
lv_upd_idx_u2             out    6      u2     FTQ index of the block
lv_upd_off_u2             out    4      u2     Halfword offset of the last kept instruction
lv_upd_rvc_u2             out    1      u2     Its length is one halfword
lv_upd_cfi_u2             out    3      u2     Its type, NONE when fetch continues after it
lv_upd_target_u2          out    64     u2     Next fetch PC
lv_upd_jumper_u2          out    1      u2     The reported jump is adopted as the jumper
lv_uc_done_u2             out    1      u2     The cache part of a block leaves u2
lv_uc_done_idx_u2         out    6      u2     Its FTQ index
========================  =====  =====  =====  ====================================================

The p2 result enters on the ports below, from the FTQ and ``lv_pred``.

========================  =====  =====  =====  ====================================================
Port                      Dir    Width  Stage  Description
========================  =====  =====  =====  ====================================================
lv_ufix_valid_p2          in     1      p2     p2 change of a cache-path block
lv_ufix_idx_p2            in     6      p2     Its FTQ index
lv_ufix_end_p2            in     5      p2     New end
lv_ufix_taken_p2          in     1      p2     The block ends taken at its new end
lv_ufix_target_p2         in     64     p2     Next PC after the block, the substituted target
                                               for a jumper
lv_rgn_valid_p2           in     1      p2     The block lies in a region or opens one
lv_rgn_entry_p2           in     5      p2     Predication-table entry of the region
lv_rgn_guard_p2           in     1      p2     The block holds the guard
lv_rgn_goff_p2            in     4      p2     Halfword offset of the guard
lv_rgn_jumper_p2          in     1      p2     The block holds a jumper
lv_rgn_joff_p2            in     4      p2     Halfword offset of the jumper
========================  =====  =====  =====  ====================================================

Decode takes groups and the order FIFO state on the ports below. Every ``lv_uq_*`` field of a
slot has the meaning and width of the ``lv_ib_*`` or ``lv_de_*`` field of the same name.

========================  =====  =====  =====  ====================================================
Port                      Dir    Width  Stage  Description
========================  =====  =====  =====  ====================================================
lv_uq_valid               out    6      u2/q   Slot holds a micro-op, contiguous from slot 0
lv_uq_ready               in     1      u2/q   Decode takes the whole group
lv_uq_pc                  out    6x64   u2/q   PC
lv_uq_insn                out    6x32   u2/q   Instruction word
lv_uq_rvc                 out    6      u2/q   16-bit instruction
lv_uq_off                 out    6x4    u2/q   Halfword offset in its block
lv_uq_ftq_idx             out    6x6    u2/q   FTQ index
lv_uq_blk_end             out    6      u2/q   Last micro-op of its block
lv_uq_seg_end             out    6      u2/q   Last micro-op of its segment
lv_uq_pred_taken          out    6      u2/q   Predicted taken
lv_uq_pred_target         out    6x64   u2/q   Predicted target, zero when not taken
lv_uq_br_slot             out    6x2    u2/q   Predicting slot
lv_uq_fu ... lv_uq_cfi    out    6x     u2/q   Record fields fu, op, imm, use_imm, src1 to src3,
                                               dst, cfi
lv_uq_ckpt                out    6      u2/q   Micro-op needs a checkpoint
lv_uq_rgn_valid           out    6      u2/q   Region valid
lv_uq_rgn_entry           out    6x5    u2/q   Region entry
lv_uq_rgn_guard           out    6      u2/q   Guard
lv_uq_rgn_jumper          out    6      u2/q   Jumper
lv_uq_fix_valid           out    1      de     Apply a p2 change to the decode register
lv_uq_fix_idx             out    6      de     FTQ index of the change
lv_uq_fix_end             out    5      de     New end
lv_uq_fix_taken           out    1      de     The block ends taken at its new end
lv_uq_fix_target          out    64     de     Next PC after the block
lv_uq_fix_rgn_valid       out    1      de     Region valid (``lv_rgn_valid_p2``)
lv_uq_fix_rgn_entry       out    5      de     Region entry
lv_uq_fix_rgn_guard       out    1      de     The block holds the guard
lv_uq_fix_rgn_goff        out    4      de     Guard offset
lv_uq_fix_rgn_jumper      out    1      de     The block holds a jumper
lv_uq_fix_rgn_joff        out    4      de     Jumper offset
lv_uo_src                 out    1      de     Path of the order FIFO head (LV_UC_PATH_*)
lv_uo_fetch_run           out    3      ib     Fetch-path entries at the FIFO head, 0 to 7
lv_uo_pop                 in     3      de     Segment ends taken into the decode register
========================  =====  =====  =====  ====================================================

The build port is the decode output bus toward rename, which the unit samples. Its fields are
listed below.

========================  =====  =====  =====  ====================================================
Port                      Dir    Width  Stage  Description
========================  =====  =====  =====  ====================================================
lv_de_valid               in     6      de     Micro-op in the decode register
lv_de_ready               in     1      de     Rename takes the group
lv_de_src                 in     1      de     Source of the group (LV_UC_PATH_*)
lv_de_pc                  in     6x64   de     PC
lv_de_off                 in     6x4    de     Halfword offset in its block
lv_de_tail                in     6      de     Its block starts with a straddler's second half
lv_de_insn, lv_de_rvc     in     6x     de     Word and length
lv_de_ftq_idx             in     6x6    de     FTQ index
lv_de_blk_end             in     6      de     Last micro-op of its block
lv_de_fu ... lv_de_cfi    in     6x     de     Static fields
lv_de_ckpt_valid          in     6      de     Checkpoint, stored as ``ckpt``
lv_de_flt                 in     6x2    de     Fault
========================  =====  =====  =====  ====================================================

The event outputs are those of section Events.

Same-cycle events
-----------------

The table lists the outcome wherever two requests meet on one resource in one cycle.

===============================================  ===============================================
Events in one cycle                              Outcome
===============================================  ===============================================
f0 hit on the set and way that the build writes  Miss, the block takes the fetch path
u1 read and a build write                        Read. The write waits for a cycle without a read
Hit and write marking one set's pseudo-LRU       Write applied
Invalidation and a build write                   Write dropped, valid bits cleared
Invalidation and a lookup                        No lookup accepted (full flush)
Redirects from f2 and u2                         Older FTQ index wins, ``lv_drop_f2`` when the
                                                 u2 block wins over the f2 block
u2 redirect and a p2 change of the same block    Redirect wins, the change is dropped
p2 change and the block in u2                    Registered, applied after the block leaves u2
Registered mask and an f0 hit reusing an index   Hit kept, only older entries are dropped
Enable cleared and a hit in flight               Hit delivered
Collector complete and build queue full          Block dropped and counted
===============================================  ===============================================

Predecode check
===============

``lv_pd_check`` in ``rtl/common`` is the predecode check of one block. ``lv_align_f2`` and
``lv_uopc_u2`` each instantiate it. It is combinational and holds the slot match, the four
problems of an instruction that lies wholly in the block, the selection of the first problem, the
reported fields and jumper adoption. The aligner keeps its straddle cases (joined and held
instructions) outside the module and merges them in program order.

=======================  =====  =====  ============================================================
Port                     Dir    Width  Description
=======================  =====  =====  ============================================================
lv_pdc_pc                in     64     Block start PC
lv_pdc_start             in     16     An instruction that lies wholly in the block starts at
                                       halfword *h*
lv_pdc_open              in     16     Instructions and slots at *h* are checked (below the page
                                       limit and the first fault, inside the line)
lv_pdc_rvc               in     16     The instruction at *h* is 16 bits long
lv_pdc_cfi               in     16x3   Its control-flow type
lv_pdc_enc               in     16x64  Its encoded target (JAL and branches)
lv_pdc_end               in     5      Predicted end
lv_pdc_taken             in     1      The block ends predicted taken
lv_pdc_tslot             in     1      Ending slot
lv_pdc_target            in     64     Predicted target
lv_pdc_slot              in     18     Slot descriptors
lv_pdc_subst             in     1      The ending slot is a flagged jumper's, with the substituted
                                       target
lv_pdc_adopt             in     1      A jump to the reconvergence point may be adopted
lv_pdc_adopt_lo          in     5      Lowest offset of an adopted jump
lv_pdc_adopt_hi          in     5      Offset below which a jump can be adopted
lv_pdc_reconv            in     64     Reconvergence PC
lv_pdc_other             in     64     Start of the other path, the adopted jumper's target
lv_pdc_valid             out    1      A problem is found
lv_pdc_report            out    16     The reported instruction starts at *h*
lv_pdc_keep              out    16     No problem is found below *h*
lv_pdc_off               out    4      Offset of the reported instruction
lv_pdc_rep_rvc           out    1      It is 16 bits long
lv_pdc_rep_cfi           out    3      Reported type
lv_pdc_rep_target        out    64     Reported next PC
lv_pdc_jumper            out    16     The reported instruction at *h* is an adopted jump
lv_pdc_br_slot           out    16x2   Matching slot of each start, LV_SLOT_NONE when none
lv_pdc_pred_taken        out    16     The ending slot matches the instruction at *h*
lv_pdc_redirect_taken    out    16     The type reported for *h* is not NONE
lv_pdc_redirect_target   out    16x64  The next PC reported for *h*
lv_pdc_bad_target        out    1      The encoded target at the ending slot differs from
                                       ``lv_pdc_target``
=======================  =====  =====  ============================================================

The instruction at *h* is written with ``lv_pdc_redirect_taken`` and ``lv_pdc_redirect_target``
when it is the reported one, and with ``lv_pdc_pred_taken`` and ``lv_pdc_target`` otherwise.
``lv_pdc_bad_target`` serves the aligner's check of a joined instruction that ended its own block
taken.

Timing
======

Redirect latency on a hit is counted from a resolution or back-end redirect on its port in cycle 0.
The block is in f0 in cycle 1, u1 in 2, u2 and p2 in 3, de in 4, r1 in 5 and r2 in 6, and its
first micro-op is valid on the dispatch port in cycle 7. The training queue holds its update
valids low in the cycle of a full flush and the next, so no table steals p0 in cycle 1 and the
bypass into f0 is never delayed. The requirement is at most 7 cycles at any FTQ occupancy.

The f0 tag compare is 78 bits wide in eight ways and starts from the FTQ's PC register or
entry flops. It gates ``lv_ic_fetch_valid_f0``, and through it the cache's ITLB request. u2 starts from the RAM output and runs the
predecode check, the PC adders and the group select into the decode register. The synthesis run
must time both paths. p2 reaches u2 too late to be used there, which is why the change is applied
from a register.

Limitations
===========

A block that follows a predecode redirect of type NONE, or a not-taken fetch-path block, is
never looked up, so its micro-ops always come from the fetch path. Each switch between the paths
ends a decode group, so the bandwidth with the cache enabled depends on every block of a loop
hitting.
