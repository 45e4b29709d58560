================
Decode (lv_dec)
================

.. sectnum::

Design
======

``lv_dec`` is the de stage. It registers a group of up to six instructions from the instruction
buffer, turns each instruction into exactly one micro-op with six copies of a combinational
one-instruction decoder (``lv_dec_slot``), allocates a checkpoint index for the group's conditional
branch or JALR, and offers the decoded group to rename. Nothing is decoded twice and no instruction
is split, so the micro-op in slot *i* is the instruction in slot *i*.

A group enters the decode register at the end of the ib cycle in which ``lv_ib_ready`` is high and
leaves at the end of the de cycle in which rename takes it (``lv_de_ready``). A group that holds a
checkpointed micro-op waits in the register while the checkpoint pool is empty. A group that holds
a predication guard waits while the guard-tag pool is full. Every group waits while a region that
ended diverged holds decode, and a group that takes its open region past a limit waits one cycle
while the region is cut. Region marking, the guard-tag pool and the region-status port are
described in the region marking chapter.

Ports
=====

The ports toward the instruction buffer, the flush and the resolution port keep the names and
widths of the top level. Multi-slot fields are flattened with slot *i* in bits
``[(i+1)*W-1 : i*W]``.

====================  =========  =====  ======================================================
Port                  Direction  Width  Description
====================  =========  =====  ======================================================
clk                   in         1      Clock
rst_n                 in         1      Asynchronous reset, active low
lv_flush_all          in         1      Empty the decode register
lv_flush_be           in         1      Back-end redirect, release every checkpoint
lv_flush_ckpt_valid   in         1      Flushing resolution of checkpoint lv_flush_ckpt
lv_flush_ckpt         in         4      Checkpoint restored by the flushing resolution
lv_ib_valid           in         6      Instruction in each slot, contiguous from slot 0
lv_ib_ready           out        1      The decode register takes the group at this edge
lv_ib_pc ... tval     in         6x     PC, word, compressed flag, FTQ index, block end,
                                        prediction, branch slot, fault and tval of each slot
lv_res_valid          in         2      Resolution in each slot
lv_res_ckpt           in         2x4    Checkpoint released by each resolution
====================  =========  =====  ======================================================

The decoded group goes to rename on the interface below. Every field is combinational from the
decode register, and the fields of a slot whose ``lv_de_valid`` bit is low carry no meaning.

====================  =========  =====  ======================================================
Port                  Direction  Width  Description
====================  =========  =====  ======================================================
lv_de_valid           out        6      Slot holds a micro-op (all low while the group waits
                                        for a checkpoint)
lv_de_ready           in         1      Rename takes the group at this edge
lv_de_pc              out        6x64   PC
lv_de_insn            out        6x32   Instruction word as received
lv_de_rvc             out        6      Compressed flag as received
lv_de_ftq_idx         out        6x6    FTQ index as received
lv_de_blk_end         out        6      Last instruction of its fetch block
lv_de_pred_taken      out        6      Predicted taken, as received
lv_de_pred_target     out        6x64   Predicted target, as received
lv_de_br_slot         out        6x2    Branch slot, as received
lv_de_fu              out        6x4    Functional unit class
lv_de_op              out        6x6    Operation within the class
lv_de_imm             out        6x32   Immediate
lv_de_use_imm         out        6      Second operand is the immediate
lv_de_src1_valid      out        6      src1 is read
lv_de_src1_class      out        6      Register class of src1
lv_de_src1_lreg       out        6x5    Logical register of src1
lv_de_src2_valid      out        6      src2 is read
lv_de_src2_class      out        6      Register class of src2
lv_de_src2_lreg       out        6x5    Logical register of src2
lv_de_src3_valid      out        6      src3 is read
lv_de_src3_class      out        6      Register class of src3
lv_de_src3_lreg       out        6x5    Logical register of src3
lv_de_dst_valid       out        6      Micro-op writes a destination
lv_de_dst_class       out        6      Register class of the destination
lv_de_dst_lreg        out        6x5    Logical destination
lv_de_cfi             out        6x3    Control-flow type
lv_de_ckpt_valid      out        6      Slot holds the group's checkpoint
lv_de_ckpt            out        4      Checkpoint index of the group
lv_de_flt             out        6x2    Fault
lv_de_tval            out        6x64   Trap value
lv_de_role            out        6x2    Predication role (LV_ROLE_*)
lv_de_gtag            out        6x4    Guard tag
lv_de_path            out        6      Guard direction of the true path
====================  =========  =====  ======================================================

Handshake and timing
====================

``lv_ib_ready`` is high when the decode register is empty or its group leaves at this edge. It does
not depend on ``lv_ib_valid`` or on any flush. The rule holds through every wait of region marking,
so an empty register also takes a group while a diverged region holds decode, and that group then
waits. The region-marking ports are listed in the region marking chapter. In a cycle with ``lv_flush_all`` the decode register
is emptied and the group on the ib port is not taken, whatever ``lv_ib_ready`` shows. A group is
taken whole, and a register holding a group of fewer than six micro-ops takes a new group only
when the old one leaves.

With nothing stalled, a group taken at the end of cycle *t* is decoded in cycle *t* + 1 and is in
r1 in cycle *t* + 2. Decode adds no bubble, so one group a cycle passes through it.

Micro-op fields
===============

The decoder covers RV64I, M, A, F, D, Zicsr, Zifencei and the privileged instructions ECALL,
EBREAK, MRET, SRET, WFI and SFENCE.VMA. Compressed instructions arrive expanded and decode as their
32-bit forms. The table gives the fields of each legal class. An entry ``rs1``, ``rs2`` or ``rs3``
names the register field of the instruction, X is the integer class and F the FP class.

=====================================  =====  =========================  =====  =======  ========  ========  =========
Instructions                           fu     op                         imm    use_imm  src1      src2      src3/dst
=====================================  =====  =========================  =====  =======  ========  ========  =========
LUI, AUIPC                             ALU    LUI, AUIPC                 U      1        none      none      X rd
ADDI SLTI SLTIU XORI ORI ANDI, ADDIW   ALU    ADD SLT SLTU XOR OR AND    I      1        X rs1     none      X rd
                                              ADDW
SLLI SRLI SRAI, SLLIW SRLIW SRAIW      ALU    SLL SRL SRA and W forms    shamt  1        X rs1     none      X rd
ADD ... AND, ADDW SUBW SLLW SRLW SRAW  ALU    per mnemonic               0      0        X rs1     X rs2     X rd
MUL MULH MULHSU MULHU MULW             MUL    funct3, MULW 8             0      0        X rs1     X rs2     X rd
DIV DIVU REM REMU and W forms          DIV    funct3, W forms 12 to 15   0      0        X rs1     X rs2     X rd
JAL                                    BRU    JAL                        J      1        none      none      X rd
JALR                                   BRU    JALR                       I      1        X rs1     none      X rd
BEQ BNE BLT BGE BLTU BGEU              BRU    funct3                     B      0        X rs1     X rs2     none
LB LH LW LD LBU LHU LWU                LD     funct3                     I      1        X rs1     none      X rd
SB SH SW SD                            ST     funct3                     S      0        X rs1     X rs2     none
FLW FLD                                LD     FLW FLD                    I      1        X rs1     none      F rd
FSW FSD                                ST     FSW FSD                    S      0        X rs1     F rs2     none
LR.W LR.D                              AMO    funct5, +32 for D          0      0        X rs1     none      X rd
SC and AMO*.W, .D                      AMO    funct5, +32 for D          0      0        X rs1     X rs2     X rd
CSRRW CSRRS CSRRC                      CSR    funct3                     CSR    0        X rs1     none      X rd
CSRRWI CSRRSI CSRRCI                   CSR    funct3                     CSR    1        none      none      X rd
FADD FSUB FMUL FSGNJ* FMIN FMAX        FPU    per mnemonic               0      0        F rs1     F rs2     F rd
FEQ FLT FLE                            FPU    FEQ FLT FLE                0      0        F rs1     F rs2     X rd
FCLASS, FMV.X.W/D, FCVT.int.fmt        FPU    FCLASS FMV_X_F FCVT_I_F    0      0        F rs1     none      X rd
FMV.W/D.X, FCVT.fmt.int                FPU    FMV_F_X FCVT_F_I           0      0        X rs1     none      F rd
FCVT.S.D, FCVT.D.S                     FPU    FCVT_F_F                   0      0        F rs1     none      F rd
FDIV, FSQRT                            FDIV   FDIV FSQRT                 0      0        F rs1     F rs2 or  F rd
                                                                                                   none
FMADD FMSUB FNMSUB FNMADD              FMA    FMADD to FNMADD            0      0        F rs1     F rs2     F rs3,
                                                                                                             F rd
SFENCE.VMA                             SYS    SFENCE_VMA                 0      0        X rs1     X rs2     none
ECALL EBREAK MRET SRET WFI             SYS    per mnemonic               0      0        none      none      none
FENCE, FENCE.I                         SYS    FENCE, FENCE_I             0      0        none      none      none
=====================================  =====  =========================  =====  =======  ========  ========  =========

The immediate forms are the assembled, shifted values of the ISA (U holds bits 31:12 with zeros
below). For a shift by an immediate, ``imm`` is the shift amount alone (6 bits, or 5 for the W
forms). The CSR form holds the CSR address in bits 11:0 and instruction bits 19:15 in bits 16:12,
which is the zimm of the immediate forms. The AMO op is the funct5 field, plus 32 for a doubleword,
and the ordering bits stay in the instruction word. FP format and rounding mode also stay in the
word.

The register rules below hold for every micro-op:

- An integer source x0 is not valid. An FP source f0 is valid.
- An integer destination x0 is no destination. An FP destination f0 is a destination.
- A source or destination that is not valid has class 0 and logical register 0.

FENCE and FENCE.I ignore rd, rs1 and their unused immediate bits, as the base ISA requires, so
every word with funct3 000 or 001 under MISC-MEM decodes as a fence.

Illegal instructions and faults
===============================

A word that matches none of the classes above becomes one micro-op with fu ``LV_FU_EXC``, fault
``LV_FLT_ILL``, tval equal to the word (zero-extended), op, imm and use_imm zero, no source, no
destination and control-flow type NONE. The cases that are illegal although their opcode exists
are listed below:

- low two bits not 11 (a 16-bit encoding the aligner could not expand, delivered as received);
- a funct3, funct5, funct7 or rs2 field outside the defined values of its opcode, including LR with
  rs2 not zero, the reserved shift-amount bits, and JALR with funct3 not zero;
- an FP format other than S or D;
- a static rounding mode 101 or 110 on an instruction that has an rm field (FADD, FSUB, FMUL,
  FDIV, FSQRT, the fused forms and every FCVT);
- a SYSTEM word with funct3 000 other than the five exact encodings above and SFENCE.VMA with
  rd zero, and every SYSTEM word with funct3 100.

A slot that arrives with a fetch fault becomes an ``LV_FU_EXC`` micro-op with the fault and tval as
received, whatever its word holds. It has no operands and control-flow type NONE. Prediction
fields pass through unchanged for every micro-op.

Control-flow type
=================

The control-flow type follows the link-register hints of the ISA, with x1 and x5 as link
registers. The table lists every case.

=====================================  ===========  ==========
Instruction                            lv_de_cfi    Checkpoint
=====================================  ===========  ==========
Conditional branch                     BR           yes
JAL, rd is x1 or x5                    CALL         no
JAL, any other rd                      JAL          no
JALR, rd and rs1 are x1 and x5         SWAP         yes
JALR, rd is x1 or x5, rs1 is not or    ICALL        yes
is the same register
JALR, rs1 is x1 or x5, rd is not       RET          yes
JALR, any other case                   JALR         yes
Anything else                          NONE         no
=====================================  ===========  ==========

Checkpoint pool
===============

The pool holds the 16 checkpoint indices as a free mask and an age matrix. The instruction buffer
puts at most one conditional branch or JALR in a group, so a group needs at most one index.

A group that needs an index leaves de only while the mask shows a free index (and, for a guard,
while a guard tag is free). No group leaves de while a diverged region holds decode. It then takes
the lowest-numbered free index, which appears on ``lv_de_ckpt`` with ``lv_de_ckpt_valid`` set on its
slot. While the mask is empty ``lv_de_valid`` is all low and ``lv_ib_ready`` is low. No index is
taken in a cycle with ``lv_flush_all``.

An index is released at the end of the cycle in which any of the events below occurs, and can be
taken again in the next cycle:

- a valid resolution slot names it (both slots release, also when slot 1 is ignored because slot 0
  flushes);
- ``lv_flush_ckpt_valid`` names it, or it was taken after the index that ``lv_flush_ckpt_valid``
  names and is still held;
- ``lv_flush_be`` is high, which releases every index and takes precedence over everything else in
  that cycle.

The age matrix records, for each held index, the indices taken after it. An index taken while
another is held is marked younger than it, and the row of an index is cleared when the index is
taken again. Reset leaves every index free.

Predication marking
===================

Every micro-op leaves decode with a role, a guard tag and a path set by region marking
(``lv_dec_rgn``), and rename carries these fields unchanged to the dispatch port. Region marking
registers the guard's descriptor with the group, read in the ib cycle by an entry that the aligner
holds in a register.
Without a guard flag from the instruction buffer no region opens, and every micro-op has role
``LV_ROLE_NONE``, guard tag 0 and path 0. The checkpoint record of every taken index also feeds the guard-tag pool
(``lv_dec_tag``), so that a flushing resolution restores the pool with the checkpoint.
