=====================================
Livingston-FE Interface Specification
=====================================

.. sectnum::

Overview
========

Livingston-FE (``lv_fe_top``) fetches RV64GC instructions from an AXI4 read port, translates
instruction addresses through its own ITLB and a page-table walker on a request/response port,
predicts, decodes and renames them, and hands up to six renamed micro-ops a cycle to the back end
on the dispatch port. The back end reports branch resolutions, retirements and its own redirects
(traps, xRET, fences and translation changes) on three input ports. All ports are synchronous to
``clk``. Every port name begins with ``lv_`` except the clock and reset. Multi-slot fields are
flattened vectors in which slot *i* occupies bits ``[(i+1)*W-1 : i*W]``.

Widths and enumerations are defined in ``rtl/include/lv_params.vh`` and ``rtl/include/lv_uop.vh``.
The values used below are those of the shipped build.

Clock and reset
===============

The block has one clock and one active-low asynchronous reset.

==========  =========  ==============================================================
Port        Direction  Description
==========  =========  ==============================================================
clk         in         Clock, 400 MHz nominal
rst_n       in         Asynchronous reset, active low, released synchronously to clk
==========  =========  ==============================================================

While ``rst_n`` is low every valid and ready output is low, so no port accepts or offers a
transfer. The AXI slave and the page-table walker share ``rst_n`` with the block (the AXI
ARESETn convention), so no response issued before a reset can arrive after it. The back end
must not drive the resolution, retirement or redirect ports while ``rst_n`` is low, and it
resets its own state with the block.

After reset the block fetches nothing until the first back-end redirect, which supplies the
start PC, the privilege mode and satp. The block accepts that redirect in the first cycle after
``rst_n`` rises. Predictor, BTB and cache RAM contents are not reset and can hold any value.
This costs performance only.

The first cycle after ``rst_n`` rises follows the rules below. The block offers no transfer in
it, and because a reset leaves nothing outstanding, no partner may answer, resolve or retire in
it.

==============================================  ==============================================
Port                                            First cycle after reset
==============================================  ==============================================
Back-end redirect                               Accepted (the start redirect)
Control-register request                        Refused, ``lv_csr_req_ready`` is low
``lv_dis_ready``, ``lv_rgn_ready``,             May be high. Nothing transfers, because
``lv_axi_arready``, ``lv_ptw_req_ready``        ``lv_dis_valid``, ``lv_rgn_valid``,
                                                ``lv_axi_arvalid`` and ``lv_ptw_req_valid``
                                                are low
AXI R beat, walk response                       Not allowed, no burst or walk is outstanding
Resolution, retirement                          Not allowed, no micro-op has been dispatched
``lv_csr_resp_valid``                           Low
``lv_axi_rready``                               Low
==============================================  ==============================================

AXI4 read master
================

The instruction cache issues line fills on an AXI4 read-only master. Every fill is one
four-beat INCR burst of 128-bit beats for one 64-byte aligned line.

==============  =========  =====  ==========================================================
Port            Direction  Width  Description
==============  =========  =====  ==========================================================
lv_axi_arvalid  out        1      Read address valid
lv_axi_arready  in         1      Read address ready
lv_axi_arid     out        3      Fill buffer number, one ID for each of the eight buffers
lv_axi_araddr   out        56     Physical line address, bits 5:0 are zero
lv_axi_arlen    out        8      Always 3 (four beats)
lv_axi_arsize   out        3      Always 4 (16 bytes)
lv_axi_arburst  out        2      Always INCR (01)
lv_axi_arprot   out        3      Always 100 (instruction, secure, unprivileged)
lv_axi_rvalid   in         1      Read data valid
lv_axi_rready   out        1      Read data ready
lv_axi_rid      in         3      ID of the returning burst
lv_axi_rdata    in         128    Data beat, lowest address in bits 7:0
lv_axi_rresp    in         2      OKAY, SLVERR or DECERR
lv_axi_rlast    in         1      Last beat of the burst
==============  =========  =====  ==========================================================

At most one burst is outstanding on each ID, so at most eight in all. Bursts of different IDs
can return in any order and their beats can interleave. ``lv_axi_rready`` is low while ``rst_n`` is
low and in the first cycle after it rises, and high in every later cycle. A burst with
SLVERR or DECERR on any beat installs nothing. When the fill was demanded by fetch, the first
instruction that needs a byte of the line is delivered with an instruction access fault.

A FENCE.I redirect invalidates the whole cache in one cycle. Bursts outstanding at that moment
complete on AXI but are not installed. A request still waiting for ``lv_axi_arready`` is issued,
and its line is not installed either. A flush or redirect never cancels a burst and never waits
for one. A fetch that a predecode redirect or a predictor override drops can still miss and
request its line in the cycle in which it is dropped. That line is installed like any other.

Page-table walker port
======================

The ITLB sends at most one walk request at a time and waits for its response. The response has
no ready and is accepted in the cycle it is valid.

==================  =========  =====  ===================================================
Port                Direction  Width  Description
==================  =========  =====  ===================================================
lv_ptw_req_valid    out        1      Walk request valid
lv_ptw_req_ready    in         1      Walker accepts the request
lv_ptw_req_vaddr    out        64     Virtual address to translate
lv_ptw_req_satp     out        64     satp in force for the fetch (mode, ASID, root PPN)
lv_ptw_req_priv     out        2      Privilege of the fetch
lv_ptw_resp_valid   in         1      Response valid, exactly once for each request
lv_ptw_resp_ppn     in         44     PPN of the leaf PTE
lv_ptw_resp_level   in         2      Leaf level: 0 4 KiB, 1 2 MiB, 2 1 GiB, 3 512 GiB
lv_ptw_resp_perm    in         8      Leaf PTE bits 7:0 (D A G U X W R V)
lv_ptw_resp_pf      in         1      Page fault, other response fields are ignored
lv_ptw_resp_af      in         1      Access fault, other response fields are ignored
==================  =========  =====  ===================================================

The walker returns the leaf as found in memory and does not check permissions. The ITLB checks
X, V, A and U against the privilege of the fetch (a U-mode fetch needs U set, an S-mode fetch
needs U clear), and also checks that a superpage PPN is aligned and that a writable leaf is
also readable. A failed check is a page fault.
A walk that answers a page or access fault, or a leaf with V clear, W without R or a misaligned
superpage, fills nothing. A valid leaf that fails the X, A or U check is cached and faults on each
hit until an SFENCE.VMA removes it. A non-canonical virtual address faults without a walk. In
M mode and in Bare mode addresses are not translated, and an address with any of bits 63:56 set
is an access fault.

An SFENCE.VMA redirect drops the response of a walk in flight, which is then neither cached nor
used, and the fetch that asked for it is looked up again. A redirect of any other kind lets the
walk complete and caches a successful response. A fault answered for a fetch that a redirect has
dropped never traps.

Dispatch port
=============

The dispatch port carries a group of up to six micro-ops in program order. The group transfers in
a cycle in which ``lv_dis_valid`` and ``lv_dis_ready`` are both high, except that no transfer
happens in a cycle in which a back-end redirect or a resolution with ``lv_res_mispredict`` or
``lv_res_diverged`` is on its port (such a group is younger than the flush and both sides drop
it). While ``lv_dis_valid`` is high and the group has not transferred, the group stays unchanged
unless such a flush occurs. ``lv_dis_ready`` can depend on nothing from the block in the same
cycle.

The handshake ports are listed below.

==============  =========  =====  ==========================================================
Port            Direction  Width  Description
==============  =========  =====  ==========================================================
lv_dis_valid    out        1      A dispatch group is offered
lv_dis_ready    in         1      The back end accepts the group
==============  =========  =====  ==========================================================

The slots that hold a micro-op are given by ``lv_dis_slot_valid`` and are contiguous from slot 0.
The table lists every field of a slot.

===================  =====  ========================================================================
Field                Width  Description
===================  =====  ========================================================================
lv_dis_slot_valid    1      Slot holds a micro-op
lv_dis_pc            64     PC of the instruction
lv_dis_insn          32     Instruction word, 16-bit instructions expanded to their 32-bit form
lv_dis_rvc           1      Instruction is 16 bits long
lv_dis_fu            4      Functional unit class (LV_FU_*)
lv_dis_op            6      Operation within the class (LV_OP_*)
lv_dis_imm           32     Immediate, sign-extended by the back end (see below)
lv_dis_use_imm       1      The second operand is the immediate, not src2
lv_dis_src1_valid    1      src1 is read; when low the operand is zero
lv_dis_src1_class    1      Register class of src1 (0 integer, 1 FP)
lv_dis_src1_preg     8      Physical register of src1
lv_dis_src2_*        1/1/8  Second source, as src1
lv_dis_src3_*        1/1/8  Third source (FP fused multiply-add only), as src1
lv_dis_dst_valid     1      Micro-op writes a destination (never for integer x0)
lv_dis_dst_class     1      Register class of the destination
lv_dis_dst_lreg      5      Logical destination
lv_dis_dst_preg      8      New physical destination
lv_dis_dst_old       8      Previous mapping of the logical destination
lv_dis_cfi           3      Control-flow type (LV_CFI_*)
lv_dis_br_slot       2      Branch slot of the fetch block that predicted it, 3 when none
lv_dis_pred_taken    1      Predicted taken
lv_dis_pred_target   64     Predicted next PC when predicted taken
lv_dis_ckpt_valid    1      Micro-op holds a checkpoint and will be resolved
lv_dis_ckpt          4      Checkpoint index
lv_dis_tq_valid      1      The fetch block has a training-queue entry
lv_dis_tq_idx        6      Training-queue index of the fetch block
lv_dis_blk_end       1      Last micro-op of its fetch block
lv_dis_flt           2      Fault: 0 none, 1 instruction access, 2 instruction page, 3 illegal
lv_dis_tval          64     Trap value for a fault (address, or instruction word when illegal)
lv_dis_role          2      Predication role: 0 none, 1 guard, 2 body, 3 jumper
lv_dis_gtag          4      Guard tag of the region (guard, body and jumper micro-ops), else 0
lv_dis_path          1      Guard direction under which a body or jumper micro-op is on the true
                            path, else 0
===================  =====  ========================================================================

The immediate holds the instruction's immediate already assembled and shifted (I, S, B, U and J
forms; for LUI and AUIPC the upper 20 bits with zeros below). For CSR micro-ops bits 11:0 hold the
CSR address and bits 16:12 the 5-bit zimm. FP format, rounding mode and AMO ordering bits are
taken from ``lv_dis_insn``.

Every instruction becomes exactly one micro-op. An instruction with a fetch fault carries
``lv_dis_fu`` = LV_FU_EXC and the fault in ``lv_dis_flt``. Its tval is the faulting address, which
for an instruction that straddles two pages is the address of the first byte on the faulting
page. An invalid encoding becomes LV_FU_EXC with fault 3 and the instruction word (the original
16 bits for a compressed instruction) in tval. Privilege and CSR permission checks are the back
end's.

The control-flow type in ``lv_dis_cfi`` follows the return-stack hints of the JALR section of the
unprivileged ISA, with x1 and x5 as the link registers. Its codes are given in the following
table.

====  ============  ====================================================================
Code  Name          Instruction
====  ============  ====================================================================
0     LV_CFI_NONE   Not a jump or branch
1     LV_CFI_BR     Conditional branch
2     LV_CFI_JAL    JAL, rd not a link register
3     LV_CFI_CALL   JAL, rd a link register (push)
4     LV_CFI_JALR   JALR, neither rd nor rs1 a link register
5     LV_CFI_ICALL  JALR, rd a link register and rs1 not, or both the same link register
                    (push)
6     LV_CFI_RET    JALR, rs1 a link register and rd not (pop)
7     LV_CFI_SWAP   JALR, rd and rs1 different link registers (pop, then push)
====  ============  ====================================================================

Every conditional branch, every JALR form and every predication guard holds a checkpoint. A group
holds at most one micro-op with a checkpoint. The back end must resolve every dispatched
micro-op with a checkpoint exactly once on the resolution port, unless a flush removes it first.

Region-status port
==================

This port reports how each predicated region ended. It has its own handshake, and
``lv_rgn_ready`` must not depend on ``lv_dis_ready``.

================  =========  =====  =====================================================
Port              Direction  Width  Description
================  =========  =====  =====================================================
lv_rgn_valid      out        1      A region status is offered
lv_rgn_ready      in         1      The back end accepts it
lv_rgn_gtag       out        4      Guard tag of the region
lv_rgn_diverged   out        1      The region ended diverged rather than closed
================  =========  =====  =====================================================

Every guard gets exactly one status, never before the guard's own dispatch transfer, unless a
flush removes the guard first, in which case it gets none. Statuses are offered in the program
order of their guards. An offered status stays on the port until it transfers or a flush removes
its guard. No status transfers in a cycle with a flushing resolution or a back-end redirect, and
a status whose guard survives that flush is offered again. The back end must not issue a guard
before its status has arrived, and must be able to hold a whole region of the largest size
without issuing the guard.

Predicated regions
==================

A predicated region is a guard, a conditional branch whose both paths are fetched, followed by
the micro-ops of both paths up to the reconvergence point. Every micro-op of the region carries
the region's guard tag in ``lv_dis_gtag``, the guard included. Body and jumper micro-ops carry in
``lv_dis_path`` the guard direction under which they are on the true path. The back end treats
the region by the rules below.

=====================================  ==========================================================
Micro-op                               Back-end rule
=====================================  ==========================================================
Guard (role 1)                         Holds a checkpoint. Is not issued before its region status
                                       has arrived. Resolves with ``lv_res_taken`` and
                                       ``lv_res_target`` giving its real direction and next PC,
                                       ``lv_res_mispredict`` low, and ``lv_res_diverged`` high when
                                       the status said diverged. A diverged guard flushes every
                                       younger micro-op and redirects like a misprediction
Body or jumper (role 2 or 3), before   Is not issued before the guard with the same tag has
the guard resolves                     resolved. The guard tag is an extra source operand
True path (``lv_dis_path`` equal to    Executes as an ordinary micro-op. A jumper's architectural
the guard's resolved direction)        next PC is its encoded target, and the substituted target
                                       it was fetched with is never reported as a misprediction
False path (``lv_dis_path`` not        With a destination, executes as a move from
equal to the guard's direction)        ``lv_dis_dst_old`` to ``lv_dis_dst_preg``. A load or store
                                       is invalidated and never accesses memory. It never traps,
                                       whatever its fault field or encoding. A false-path micro-op
                                       with a checkpoint is resolved with ``lv_res_mispredict``
                                       and ``lv_res_diverged`` low. It retires with
                                       ``lv_ret_false_path`` high
=====================================  ==========================================================

A false-path micro-op never forms a trap or interrupt boundary, so a trap or interrupt is taken
only before a true-path micro-op and saves the next true-path PC. A back-end redirect clears all
region state in the block. A guard tag is not reused until every micro-op of its region has
retired or been flushed. The largest region holds ``LV_RGN_UOP_MAX`` micro-ops (guard included),
which the back end must be able to hold without issuing the guard.

Resolution port
===============

The back end reports up to two resolutions a cycle. Slot 0 is older than slot 1 whenever both are
valid.

===================  =====  ===================================================================
Field                Width  Description
===================  =====  ===================================================================
lv_res_valid         1      Slot holds a resolution
lv_res_ckpt          4      Checkpoint index of the resolved micro-op
lv_res_tq_idx        6      Training-queue index of its block
lv_res_taken         1      Resolved direction (1 for every jump)
lv_res_target        64     Resolved next PC (target when taken, fall-through when not)
lv_res_mispredict    1      Direction or target differs from the prediction
lv_res_diverged      1      Guard whose region ended diverged
lv_res_oldq          1      The micro-op was within the oldest quarter of the ROB (80 entries)
===================  =====  ===================================================================

A resolution releases its checkpoint. A resolution with ``lv_res_mispredict`` or
``lv_res_diverged`` redirects fetch to ``lv_res_target`` and flushes every micro-op younger than
the resolved one, in the block and in the back end. When both slots flush in one cycle, slot 0
(the older) wins and slot 1 is ignored. The back end sends no resolution for a micro-op after the
cycle of the flush that removed it, so a resolution never names a checkpoint index that has been
reused. A resolution and a back-end redirect in the same cycle: the redirect wins and the
resolutions are ignored. A micro-op with a checkpoint retires no earlier than the cycle after its
resolution. A jumper's substituted target is never reported as a mispredict.

Retirement port
===============

The back end retires up to six micro-ops a cycle in program order, slot 0 oldest, in contiguous
slots from 0. Retirements in the same cycle as a back-end redirect or a resolution are older than
it and take effect.

===================  =====  ===================================================================
Field                Width  Description
===================  =====  ===================================================================
lv_ret_valid         1      Slot retires a micro-op
lv_ret_tq_valid      1      Copy of lv_dis_tq_valid
lv_ret_tq_idx        6      Copy of lv_dis_tq_idx
lv_ret_blk_end       1      Copy of lv_dis_blk_end, also set when the micro-op's resolution
                            flushed the younger ones
lv_ret_pc            64     PC of the instruction
lv_ret_rvc           1      Instruction is 16 bits long
lv_ret_cfi           3      Copy of lv_dis_cfi
lv_ret_br_slot       2      Copy of lv_dis_br_slot
lv_ret_taken         1      Resolved direction (0 for a non-branch)
lv_ret_target        64     Resolved target of a taken branch or jump
lv_ret_dst_valid     1      Copy of lv_dis_dst_valid
lv_ret_dst_class     1      Copy of lv_dis_dst_class
lv_ret_dst_lreg      5      Copy of lv_dis_dst_lreg
lv_ret_dst_preg      8      Copy of lv_dis_dst_preg
lv_ret_dst_old       8      Copy of lv_dis_dst_old, freed by this retirement
lv_ret_false_path    1      The micro-op was on the false path of a predicated region
lv_ret_role          2      Copy of lv_dis_role
===================  =====  ===================================================================

A micro-op that takes a trap does not retire. A micro-op that causes a back-end redirect without a trap (xRET, FENCE.I, SFENCE.VMA, a satp write) retires in the same cycle as its redirect. The front end trains its predictors from the
retirement port and keeps committed copies of the global history, path history and return stack
from it. A false-path micro-op with a destination retires as a move from the old mapping to the
new one and frees the old mapping like any other.

Back-end redirect port
======================

The back end redirects fetch for a trap or interrupt, for MRET or SRET, after FENCE.I, after
SFENCE.VMA, after any write to satp or to a status field that changes fetch translation, and for
any other full pipeline flush. The redirect is sent when the causing micro-op is the oldest in
the back end, after every older micro-op has retired.

======================  =====  ==============================================================
Port                    Width  Description
======================  =====  ==============================================================
lv_bred_valid           1      Redirect
lv_bred_kind            3      0 trap, 1 xRET, 2 FENCE.I, 3 SFENCE.VMA, 4 satp, 5 flush
lv_bred_target          64     PC to fetch from
lv_bred_priv            2      Privilege mode from the target on (0 U, 1 S, 3 M)
lv_bred_satp            64     satp from the target on
lv_bred_sf_vaddr_valid  1      SFENCE.VMA names an address (rs1 is not x0)
lv_bred_sf_vaddr        64     That address
lv_bred_sf_asid_valid   1      SFENCE.VMA names an ASID (rs2 is not x0)
lv_bred_sf_asid         16     That ASID
======================  =====  ==============================================================

A redirect flushes every micro-op and fetch in the block, releases every checkpoint, restores the
rename tables from the retirement copy, restores the global history, path history and return
stack from their committed copies, and restarts fetch at the target in the next cycle. FENCE.I
also invalidates the instruction cache, and SFENCE.VMA invalidates the matching ITLB entries
(global entries survive an ASID-only fence). The back end must send a redirect after every write
to satp. An interrupt is taken only before a true-path micro-op, so the saved PC is always the
next true-path PC, and a false-path micro-op never forms a trap or interrupt boundary.

Control-register port
=====================

The control-register port reaches the control registers of the predication units and the
micro-op cache and the performance counters in ``lv_csr``. Every register is 64 bits wide and has a 12-bit address.

===================  =========  =====  ===========================================
Port                 Direction  Width  Description
===================  =========  =====  ===========================================
lv_csr_req_valid     in         1      Request valid
lv_csr_req_ready     out        1      Request accepted
lv_csr_req_addr      in         12     Register address
lv_csr_req_write     in         1      Write when high, read when low
lv_csr_req_wdata     in         64     Write data
lv_csr_resp_valid    out        1      Response valid, one cycle, no ready
lv_csr_resp_rdata    out        64     Read data
lv_csr_resp_err      out        1      No such register
===================  =========  =====  ===========================================

Handshake
---------

A request transfers in a cycle with ``lv_csr_req_valid`` and ``lv_csr_req_ready`` both high.
``lv_csr_req_ready`` is low while ``rst_n`` is low and in the first cycle after it rises, and
high in every later cycle, so a request can transfer in every cycle. The response to a request
accepted in cycle *a* is valid in cycle *a* + 2, and responses come in request order.

A write accepted in cycle *a* takes effect at the end of cycle *a* + 1. A read accepted in cycle
*a* returns the value held during cycle *a* + 1, so it sees every earlier write. A request to an
address not in the tables below is answered with ``lv_csr_resp_err`` high and read data zero,
and a write to it changes nothing. Every other response has ``lv_csr_resp_err`` low, and a write
returns read data zero.

Control registers
-----------------

The control registers hold the fields ``lv_ctl_*`` of the predication units and the micro-op
cache. A written value is
taken as a 64-bit unsigned number. A value outside the legal range is clamped to the nearest
legal value, and a read returns the clamped value. Bits above a field read as zero. The
hardware never writes a control register.

=======  ===============  ======  =====  ============  ======================================
Address  Name             Access  Reset  Legal values  Field
=======  ===============  ======  =====  ============  ======================================
0x000    CTL_PRED_EN      RW      1      0, 1          Bit 0, predication may open regions.
                                                       Bits 63:1 are ignored, not clamped
0x001    CTL_BODY_MAX     RW      32     8 to 32       Largest body in micro-ops
0x002    CTL_LEARN_WIN    RW      32     8 to 32       Learner window in instructions
0x003    CTL_CRIT_WIN     RW      14     10 to 20      Critical-table clearing window, log2
                                                       of retired true-path micro-ops
0x004    CTL_EPOCH_LEN    RW      2      0 to 4        Epoch of 4,096 << code retired
                                                       true-path micro-ops
0x005    CTL_THR_SHIFT    RW      5      1 to 7        Throttle threshold shift
0x006    CTL_THR_PERIOD   RW      8      1 to 15       Throttle reset every 2^code epoch pairs
0x007    CTL_UOPC_EN      RW      1      0, 1          Bit 0, the micro-op cache is enabled.
                                                       Bits 63:1 are ignored, not clamped
=======  ===============  ======  =====  ============  ======================================

Performance counters
--------------------

Every counter is 64 bits, resets to zero, wraps at 2^64 and can be written by software. An
event in cycle *t* is counted at the end of cycle *t* + 1, so a read accepted in cycle *a*
includes the events of every cycle up to *a* - 1. A write accepted in cycle *a* sets the counter
to the written value and the counter goes on with the events of cycle *a* + 1. The events of
cycle *a* are dropped, so the software write wins over the hardware update. For the three
misprediction counters these are the resolutions of cycle *a* − 1. The counters run
whatever the values of ``CTL_PRED_EN`` and ``CTL_UOPC_EN``.

=======  ================  ======  ==============================================================
Address  Name              Access  Counts
=======  ================  ======  ==============================================================
0x100    CNT_CYCLES        RW      Cycles with ``rst_n`` high
0x101    CNT_DISPATCHED    RW      Micro-ops on the dispatch port, valid slots of every transfer
0x102    CNT_RETIRED       RW      Micro-ops on the retirement port, false-path ones included
0x103    CNT_FETCH         RW      Fetch blocks sent to the instruction cache
0x104    CNT_MIS_COND      RW      Mispredicted conditional branches (counted resolutions)
0x105    CNT_MIS_IND       RW      Mispredicted indirect jumps and indirect calls
0x106    CNT_MIS_RET       RW      Mispredicted returns and swaps (LV_CFI_SWAP)
0x107    CNT_RDR_BE        RW      Back-end redirects
0x108    CNT_RDR_RES       RW      Redirects by a flushing resolution
0x109    CNT_RDR_PD        RW      Redirects by the predecode check
0x10A    CNT_RDR_P2        RW      Overrides of the predictor in p2
0x10B    CNT_RDR_P1        RW      Overrides of the predictor in p1
0x10C    CNT_FLUSH         RW      Flushes of the back end, by a redirect or a resolution
0x10D    CNT_IC_MISS       RW      Instruction-cache line fills requested on AXI
0x10E    CNT_IC_PREFETCH   RW      Prefetch probes accepted by the instruction cache
0x10F    CNT_ITLB_MISS     RW      Walks requested on the page-table walker port
0x110    CNT_STALL_BE      RW      Cycles with a dispatch group waiting for ``lv_dis_ready``
0x111    CNT_STALL_PREG    RW      Cycles rename waits for free physical registers
0x112    CNT_STALL_CKPT    RW      Cycles decode waits for a free checkpoint
0x113    CNT_STALL_GTAG    RW      Cycles decode waits for a free guard tag
0x114    CNT_RGN_OPEN      RW      Regions opened
0x115    CNT_RGN_CLOSE     RW      Regions closed, on the region-status port
0x116    CNT_RGN_DIV       RW      Regions diverged, on the region-status port
0x117    CNT_FALSE_PATH    RW      False-path micro-ops retired
0x118    CNT_FLUSH_AVOID   RW      Guards of predicated instances that would have mispredicted
0x119    CNT_THR_MOVE      RW      Throttle state changes by pair updates
0x11A    CNT_UC_HIT        RW      Fetch blocks that hit in the micro-op cache
0x11B    CNT_UC_MISS       RW      Fetch blocks looked up in the micro-op cache that missed
0x11C    CNT_UC_BLK_CACHE  RW      Fetch blocks delivered to decode by the micro-op cache path
0x11D    CNT_UC_BLK_FETCH  RW      Fetch blocks delivered to decode by the fetch path
0x11E    CNT_UC_BUILD      RW      Fetch blocks written into the micro-op cache
0x11F    CNT_UC_DROP       RW      Fetch blocks not written because the build queue was full
0x120    CNT_UC_INVAL      RW      Invalidations of the micro-op cache
=======  ================  ======  ==============================================================

The micro-op cache is not yet in the shipped build. Until it is, ``CTL_UOPC_EN`` has no effect and
the counters 0x11A to 0x120 count no events, so they hold the last written value.

A mispredicted resolution counts when it takes effect: no back-end redirect in its cycle, and
for slot 1, no flush by slot 0. It is classed by the control-flow type that its checkpoint
received on dispatch, which takes one more cycle, so the three misprediction counters count an
event of cycle *t* at the end of cycle *t* + 2. ``doc/units/csr.rst`` gives the source signal of every event.

Same-cycle outcomes
-------------------

The table lists the outcome wherever a software access meets another update.

=====================================================  =========================================
Events                                                 Outcome
=====================================================  =========================================
Write to a counter and its event in the same cycle     Write wins, the events of the write's
(cycle *a* as above)                                   acceptance cycle are dropped
Write and read of one register accepted in             The read returns the written value
consecutive cycles
Write to a control register and a unit sampling it     The unit sees the old value up to cycle
                                                       *a* + 1 and the new one from *a* + 2
Request during reset                                   Not accepted (``lv_csr_req_ready`` low)
=====================================================  =========================================

The C header ``sw/lv_fe_regs.h`` holds the addresses, reset values and legal ranges above.
It is generated from these tables by ``sw/gen_regs.py``, and ``make regs-check`` fails when the
header, the RTL register include or the tables differ.

Timing
======

The figures below are measured with instruction-cache and ITLB hits.

====================================================  ==========================================
Event                                                 Latency
====================================================  ==========================================
Resolution or redirect on its port (cycle 0) to the   At most 9 cycles (8 when the target's first
first correct-path micro-op valid on dispatch         instruction lies in one fetch block), at
                                                      any FTQ occupancy
The same, when the target's block hits in the         At most 7 cycles, at any FTQ occupancy
micro-op cache
Taken branch found in the L0 BTB                      No fetch bubble
Taken branch found in the main BTB only               One fetch bubble
====================================================  ==========================================

Same-cycle events
=================

The table lists the outcome wherever two requests meet on one resource.

===========================================================  ===============================================
Events in one cycle                                          Outcome
===========================================================  ===============================================
Back-end redirect and resolutions                            Redirect wins, resolutions ignored
Two flushing resolutions                                     Slot 0 wins
Flushing resolution and a dispatch transfer                  No transfer
Flush and a region-status transfer                           No transfer, offered again when
                                                             the guard survives
Back-end redirect and a dispatch transfer                    No transfer
Retirements and any flush                                    Retirements take effect first
FENCE.I redirect with fills outstanding                      Fills complete on AXI, nothing installed
SFENCE.VMA redirect with a walk outstanding                  Response dropped, fetch looks up again
Redirect with a demand miss outstanding                      Fetch restarts at once, the fill completes and
                                                             is installed (unless FENCE.I)
Predecode redirect or predictor override and the miss of a   Fill requested and installed, no fault
fetch that it drops                                          reported for the dropped fetch
===========================================================  ===============================================
