==================
Instruction Cache
==================

.. sectnum::

Organisation
============

``lv_icache`` is a 64 KiB, eight-way set-associative cache with 64-byte lines and 128 sets. It
is indexed with VA[12:6] and tagged with PA[55:12], so a lookup reads the arrays in f0 while the
ITLB translates, and compares tags in f1. Sets are split into an even bank and an odd bank by
VA[6]. Within a bank, each way keeps the lower and the upper 32 bytes of its lines in separate
single-port RAMs. A 32-byte block needs at most two 32-byte chunks, and these always lie in
different RAMs, so any block, including one that crosses into the next line, is read in one
access.

The arrays are listed below. All RAMs are instantiated through ``lv_ram_sp``.

=============  ================================  ===========  ===========================
Array          Organisation                      Count        Implementation
=============  ================================  ===========  ===========================
Data           64 rows x 256 bits                32           fakeram7_64x256 macros
Tags           64 rows x 44 bits                 16           Flops (2,816 bits each)
Valid bits     128 sets x 8 ways                 1            Flops, reset and FENCE.I clear
Replacement    128 sets x 7 bits (tree PLRU)     1            Flops, reset to zero
Fill buffers   8 x (512 data bits, tag, set)     1            Flops
=============  ================================  ===========  ===========================

The data and tag arrays are counted per bank and way, and the data arrays also per half line.
The contents of data and tag arrays are never reset. A tag or data row is used only when its
valid bit is set, and valid bits are only set by an install that writes tag and data in the
same cycle.

The cache is built from the five modules listed in the following table. The f1 registers and
their next-state logic are kept in ``lv_icache_f1``, and the decisions that drive them stay in
``lv_icache``.

=================  ==================================================================
Module             Contents
=================  ==================================================================
lv_icache          f0 slot and RAM addresses, f1 lookup, miss handling, delivery
lv_icache_f1       f1 head with its state machine, second entry, output register, probe
lv_icache_tag      Tag arrays, valid bits, pseudo-LRU and victim choice
lv_icache_data     Data macros, way select and byte rotate
lv_icache_fill     Line fill buffers and the AXI4 read master
=================  ==================================================================

Ports
=====

The ports are those connected in ``lv_fe_top``. Widths are given by ``lv_params.vh``.

======================  ===  =====  ========================================================
Port                    Dir  Width  Description
======================  ===  =====  ========================================================
clk                     in   1      Clock
rst_n                   in   1      Asynchronous reset, active low
lv_fetch_valid_f0       in   1      Fetch request from the FTQ
lv_fetch_ready_f0       out  1      Fetch accepted in this cycle
lv_fetch_pc_f0          in   64     Block start PC, halfword aligned
lv_fetch_idx_f0         in   6      FTQ index of the block
lv_pf_valid             in   1      Prefetch probe request
lv_pf_ready             out  1      Probe accepted in this cycle
lv_pf_vaddr             in   64     Virtual line address of the probe (bits 5:0 ignored)
lv_flush_all            in   1      Drop every fetch in f0 and f1
lv_flush_mask           in   48     Drop, in the next cycle, the f1 fetches whose FTQ index bit is set
lv_fencei               in   1      Invalidate the whole cache
lv_tlb_req_valid_f0     out  1      Lookup sent to the ITLB
lv_tlb_req_vaddr_f0     out  64     Address of the lookup
lv_tlb_req_pf_f0        out  1      The lookup is a probe
lv_tlb_kill_f1          out  1      The lookup the ITLB holds in f1 is no longer wanted
lv_tlb_resp_valid_f1    in   1      ITLB answer valid
lv_tlb_resp_ppn_f1      in   44     Physical page number
lv_tlb_resp_flt_f1      in   2      Fault of the lookup (``LV_FLT_*``)
lv_tlb_resp_miss_f1     in   1      Probe missed in the ITLB
lv_ic_valid_f1          out  1      Block offered to the aligner
lv_ic_ready_f1          in   1      Aligner takes the block
lv_ic_pc_f1             out  64     Block start PC
lv_ic_idx_f1            out  6      FTQ index
lv_ic_data_f1           out  256    Byte *i* is the byte at PC + *i*
lv_ic_flt_f1            out  2      Fault of the block (``LV_FLT_*``)
lv_ic_flt_hw_f1         out  4      First halfword to which the fault applies
lv_axi_*                i/o  var.   AXI4 read master, as in the interface specification
======================  ===  =====  ========================================================

Fetch pipeline
==============

Every cycle the f0 slot goes to at most one of four users. The table gives them in priority
order.

========  ============================================================  ======================
Priority  User                                                          Arrays
========  ============================================================  ======================
1         Install of a completed fill                                   Write data, tag, valid
2         Replay of the fetch at the head of f1                         Read data and tags
3         Demand fetch (``lv_fetch_valid_f0``)                          Read data and tags
4         Prefetch probe (``lv_pf_valid``)                              Read tags
========  ============================================================  ======================

A fetch is accepted (``lv_fetch_ready_f0`` high) when no install or replay takes the slot, the
second f1 entry is empty, and the head of f1 does not wait for an ITLB answer. An entry that the
registered flush mask drops in this cycle counts as empty and neither replays nor waits.

A probe reads only the tag arrays. It is accepted (``lv_pf_ready`` high) when all of the following
hold:

* No install or replay takes the slot.
* No fetch reads the arrays, because ``lv_fetch_valid_f0`` is low or the second f1 entry is full.
* Neither the head nor the second entry waits for an ITLB answer.
* More than two fill buffers are free (section Misses and fill buffers), counting one more as
  taken when the head or a probe is looked up in this cycle.

A probe can therefore be accepted while a fetch waits in the second entry behind a held miss,
and it waits in the FTQ while the buffers that it may use are busy. Both ready outputs
are low while ``rst_n`` is low and in the first cycle after it rises. Every accepted fetch or
probe, and nothing else, is sent to the ITLB in the same cycle. A replay is never sent to the
ITLB, because the answer is kept in f1.

f1 has four places: the head, a second entry, an output register and a probe register. The head
is looked up in the cycle after its own array read. In that cycle the cache compares the tags of
the line that holds the PC and, when the block runs into the next line of the same page, of that
line too.
A line hits when it is valid in the arrays or complete in a fill buffer (next section). When
the ITLB has answered and every needed line hits, the block is delivered. It is offered
to the aligner at once, or, when the aligner is not ready, moved into the output register,
which offers it from the next cycle. A block that has been offered stays offered, unchanged,
until the aligner takes it or a flush drops it. A fetch accepted while the head misses, or
while the head cannot deliver because the output register is full, waits in the second entry
and reads the arrays again when it becomes the head.

With every lookup hitting and the aligner always ready, one block is delivered per cycle, in
the cycle after the fetch was accepted. Blocks are always delivered in the order the fetches
were accepted.

A probe is looked up in the cycle after its tag read, with the ITLB answer of that cycle, and then
leaves f1. The head is never looked up in that cycle, because a head lookup follows a fetch or
replay read in the cycle before, and such a read keeps the probe out. The tag compare and the
buffer match therefore serve one lookup per cycle.

Misses and fill buffers
=======================

A buffer is complete when all four beats of its burst have arrived with OKAY and it has not
been cancelled by FENCE.I. A complete line is visible to lookups before it is installed, and
the bytes of the block are then taken from the buffer. A lookup finds the line in its buffer
when the following hold:

* The buffer is complete in the cycle of the lookup's array read (f0), so the read must come
  at least one cycle after the last beat.
* The buffer's set equals the set of the line, and its physical tag equals the ITLB answer,
  as in the tag compare.
* ``lv_fencei`` is low in the f0 cycle and in the f1 cycle of the lookup.

The install of the line may fall in the f1 cycle of such a lookup, and the line is still
forwarded, because a buffer keeps its key and data until it is next allocated and written.
From the cycle after the install the line is found in the arrays. A line is therefore visible
without a gap from the first f0 cycle after its last beat until it is replaced or cleared by
FENCE.I. A line is never both valid in a set of the arrays and complete in a buffer for that set, so
the two sources are simply ORed. A block whose line comes from a buffer does not update the pseudo-LRU.

A line found neither in the arrays nor in a complete buffer is looked up among the live fill
buffers (allocated and not cancelled by FENCE.I) by its physical tag and its set. If a live buffer that is not yet
complete holds it, the fetch waits for that buffer. Otherwise the lowest free buffer is
allocated. At most one buffer is allocated per lookup, so a block that misses in both lines
allocates the first line, reads the arrays again and allocates the second. When every buffer it
waits for has become complete or has ended, the head reads the arrays again and is looked up
anew, and then finds a complete line by forwarding. While the head holds a miss, no later fetch
is delivered.

Each buffer issues one read burst on its own ID (``arid`` equals the buffer number) with
``arlen`` 3, ``arsize`` 4, INCR, ``arprot`` 100 and the 64-byte aligned physical line address.
The address channel is registered, so ``arvalid`` and the address stay stable until
``arready``. Buffers that wait for the address channel are served lowest number first. Beats
are matched to buffers by ``rid`` and written in arrival order, beat *k* holding bytes 16\ *k*
to 16\ *k* + 15. ``lv_axi_rready`` is low while ``rst_n`` is low and in the first cycle after it rises, and
high in every later cycle.

The buffer rules are listed below.

=============================================  ===================================================
Event                                          Outcome
=============================================  ===================================================
Demand miss, no live buffer for the line       Lowest free buffer allocated
Demand miss, no free buffer                    Fetch reads again until a buffer is free
Probe miss, no live buffer for the line        Buffer allocated only when three or more are free
Probe hit, probe matching a live buffer        Nothing
Probe missing in the ITLB or with a fault      Dropped, nothing allocated
SLVERR or DECERR on any beat                   Nothing installed, buffer freed after the last beat
All beats OKAY                                 Line installed (next section)
=============================================  ===================================================

A probe never takes either of the last two free buffers. One is kept for a demand miss and one
for a fetch that a partial flush drops in the cycle of its lookup (section Flush, FENCE.I and
reset), so that such a fetch does not leave the demand miss after the flush without a buffer.
With cold straight-line code, six fills therefore run ahead of fetch. A demand fetch that
waits for a buffer that ends with an error is delivered with ``LV_FLT_IAF``, whichever lookup
allocated the buffer. A buffer that ends with an error is freed in the cycle of its last beat and
never becomes complete, so its line is never forwarded. A fetch that matched it before the last
beat takes the fault exactly as above, and a later lookup allocates a new buffer.

Install and replacement
=======================

A completed line is written into the data RAMs of both halves, the tag RAM and the valid bit of
the victim way in one cycle, which takes the f0 slot. Completed lines are installed lowest
buffer first. A line is chosen in the first cycle after its last beat in which no other line is
chosen, its victim is found in the next cycle, and it is installed in the cycle after that or
in the first later cycle that is allowed. Installs are therefore at least two cycles apart, and
the earliest install is in the third cycle after the last beat.

No install takes place in the two cycles that follow a cycle with ``lv_flush_all`` high. A
completed line waits in its buffer during those cycles, so the first two fetches after a
redirect keep their f0 slots. Those fetches find the line by forwarding.

The victim is the lowest-numbered invalid way of the set, or, when all eight are valid, the
way named by the set's tree pseudo-LRU. The tree has a root bit that chooses between ways 0 to 3
and 4 to 7 and two further levels, and each bit points away from the most recent use. An
install and the delivery of a block mark the ways they used. When an install and a delivery
mark the same set in one cycle, only the install is applied.

Flush, FENCE.I and reset
========================

``lv_flush_all`` acts at the end of the cycle in which it is high, and no block is offered in
that cycle. ``lv_flush_mask`` arrives too late in the cycle for the f1 selects, so the cache
registers it and drops the entries that it names one cycle later, from the register. Every
entry in f1 at that point was accepted before the mask, so a fetch that reuses a dropped index
in the cycle after the mask is kept. The effects are listed below.

================================  ==========================================================
Event                             Effect
================================  ==========================================================
``lv_flush_all``                  Fetch and probe in f0, head, second entry, output
                                  register and probe in f1 dropped. Fills continue and
                                  are installed
``lv_flush_mask``                 In the next cycle, the head, second entry and output
                                  register whose index bit was set are dropped. A fetch
                                  accepted in f0 in the cycle of the mask enters f1 and is
                                  dropped there. Probes are kept
Held demand miss flushed          Fetch dropped, its fills continue and are installed
``lv_fencei``                     All valid bits cleared in one cycle. Every buffer that is
                                  not free is cancelled and installs nothing
Reset                             Valid bits, replacement state and all buffers cleared
================================  ==========================================================

A cancelled buffer whose address was on ``arvalid`` before the FENCE.I cycle completes its burst
and is then freed. A cancelled buffer whose address had not yet been presented sends no burst.
A lookup after the FENCE.I never waits for a cancelled buffer and allocates a new one, so a
line can be in two buffers, one cancelled. ``lv_fencei`` is expected with ``lv_flush_all``.

A block whose index bit is set can still be offered and taken in the cycle of the mask. The
aligner drops such a block (``lv_align`` datasheet, section Timing). In that cycle the entry
also behaves as if it were live otherwise: its lookup can allocate a fill buffer, its ITLB
answer can arrive and a delivery marks the replacement state. A fill allocated this way is
installed like a prefetch. A fault in that cycle reaches no instruction, because the block is
either dropped by the aligner or dropped in f1 before it is offered again.

``lv_tlb_kill_f1`` is high in a cycle in which the ITLB holds a lookup that has been dropped:
in the cycle after a fetch or probe was dropped in f0 by ``lv_flush_all``, and in the cycle in
which a flush drops an f1 fetch that has no ITLB answer yet. For ``lv_flush_mask`` that is the
cycle after the mask. The ITLB must also accept a new request in a cycle in
which ``lv_tlb_kill_f1`` is high, because the kill refers to the older lookup.

While ``rst_n`` is low, ``lv_axi_arvalid``, ``lv_axi_rready``, both ready outputs, ``lv_ic_valid_f1``
and ``lv_tlb_req_valid_f0`` are low.

Faults
======

A block is delivered with a fault as follows.

===========================================  ============  ================================
Condition                                    lv_ic_flt_f1  lv_ic_flt_hw_f1
===========================================  ============  ================================
ITLB answer with a fault                     ITLB's code   0
Fill of the line holding the PC failed       LV_FLT_IAF    0
Only the fill of the next line failed        LV_FLT_IAF    (64 - PC[5:0]) / 2
===========================================  ============  ================================

An ITLB fault takes precedence and the cache then does not look at its arrays for the block.
Bytes at and after the first faulting halfword are undefined. Bytes after the end of the page
are undefined, and the line after the last line of a page is never read or filled.

Timing
======

Signals on the f0 address path come from registers and from ``lv_fetch_valid_f0``,
``lv_fetch_pc_f0`` and ``lv_pf_vaddr`` only. The address select for a probe beside a waiting
fetch comes from registers and is applied ahead of the two selects driven by
``lv_fetch_valid_f0``. ``lv_fetch_ready_f0`` and ``lv_pf_ready`` depend on
``lv_tlb_resp_valid_f1`` in the same cycle, and ``lv_pf_ready`` also on ``lv_fetch_valid_f0``.
The longest path runs from ``lv_tlb_resp_ppn_f1`` through the tag compare, the way select and
the byte rotate to ``lv_ic_data_f1``. The compare takes either the head's kept ITLB answer or the
answer of the cycle, by a select from a flop of its own (``lv_ppn_held_q``) that is loaded a cycle
ahead, so the probe adds no gate to that path.

Forwarding is split over the two stages to keep it off that path. In f0 each buffer registers
whether it is complete and whether its set equals the set of the first line and of the next
line, which gives two 8-bit candidate vectors. f1 adds one 44-bit tag compare per buffer, shared
by both lines and by the miss match, and ANDs it with the candidates to form one-hot selects.
The selects pick 32-byte chunks rather than whole lines. Chunk A is the half of the first line
that holds the PC. Chunk B is the upper half of the first line, or the lower half of the next
line when the PC lies in the upper half. The half is chosen by PC[5], which comes from a
register. Each chunk is an 8-input AND-OR of 256 bits, as wide and as deep as the way select, and
is ORed into the way select's chunk ahead of the rotate. The forwarding path therefore runs
beside the way path and adds one OR level to it. Selecting a 512-bit line and then its chunks
would double the select width and put a second multiplexer in series. Line data is not registered in
f0, because the set alone does not identify the buffer and the chunks of every candidate would
have to be held.

The flush mask comes from the FTQ about 1,885 ps into the cycle and goes only to
``lv_flush_mask_q`` (section Flush, FENCE.I and reset), so no f1 select, ITLB kill or
replacement update waits for it. The slack of the laid-out unit under the current port budgets
is given in its row of Synthesis and Layout, section Unit layouts.

Verification status
===================

A throwaway random testbench was run in the simulator and in Verilator. It models the FTQ,
the ITLB (walk delays, page faults, probe misses), the aligner's ready, and an AXI slave with
random ``arready``, interleaved beats of different IDs and SLVERR on chosen lines. It checks
every delivered block against a memory model (data, order, fault and faulting halfword), that
no flushed block is delivered and none is lost, that no line is filled twice between FENCE.I
redirects, that no install falls in the two cycles after a flush, and that outputs are low in
reset. It passed over several seeds with rare and frequent flushes and FENCE.I, with repeated
resets under traffic, and with a random initial state. A hot loop delivered one block per cycle
after warm-up. The committed unit testbench is written separately from this document.

After forwarding was added, the committed unit testbench passed in all five of its modes. In those
runs, blocks were delivered with the first line, the next line and both lines taken from buffers,
forwards fell in the cycle of an install, and complete lines met a FENCE.I and were not
forwarded.
