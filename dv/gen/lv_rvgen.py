#!/usr/bin/env python3
# =============================================================================
# lv_rvgen.py : fixed-seed random RV64GC branch-rich program generator
# =============================================================================

import argparse
import random
import sys

# =============================================================================
# Register plan
# =============================================================================

# s0 data area base, s1 random-data cursor, s2 and s3 loop counters of the
# main body, s4 and s5 loop counters of functions, s6 recursion depth, tp
# the counter of data-dependent loops. gp, t5 and t6 belong to the boot
# code and the check macros.
POOL = ["a0", "a1", "a2", "a3", "a4", "a5", "a6", "a7",
        "t0", "t1", "t2", "t3", "t4",
        "s7", "s8", "s9", "s10", "s11"]
POOL_C = ["a0", "a1", "a2", "a3", "a4", "a5"]
FP_POOL = ["ft%d" % i for i in range(12)] + ["fa%d" % i for i in range(8)]

DATA_WORDS = 256
SCRATCH_OFFSET = 4096
SCRATCH_BYTES = 2048

MAIN_COUNTERS = ["s2", "s3"]
FUNC_COUNTERS = {"leaf": "s5", "mid": "s4"}


class Program:
    """Assembly text with a running size for the exact layout of straddles."""

    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.cold = []
        self.tables = []
        self.label_count = 0
        self.scratch = SCRATCH_OFFSET
        self.mode = "m"
        self.edges = False

    def label(self, stem):
        self.label_count += 1
        return ".L%s_%d" % (stem, self.label_count)

    def emit(self, text):
        self.lines.append("        " + text)

    def emit_c(self, text):
        self.lines.append("        .option rvc; %s; .option norvc" % text)

    def align(self, boundary):
        self.lines.append("        .option rvc; .balign %d; .option norvc" % boundary)

    def put_label(self, name):
        self.lines.append(name + ":")

    def comment(self, text):
        self.lines.append("")
        self.lines.append("# " + text)


# =============================================================================
# Privilege mode
# =============================================================================

def entry(name, mode):
    """test_main, which runs the body in S mode through lv_enter for mode s."""
    lines = ["        .globl  test_main", "test_main:"]
    if mode == "s":
        lines += [
            "        addi sp, sp, -16",
            "        sd ra, 8(sp)",
            "        la a0, %s" % name,
            "        li a1, 1",
            "        li a2, 0",
            "        li a3, 0",
            "        mv a4, sp",
            "        call lv_enter",
            "        bnez a0, lv_fail",
            "        ld ra, 8(sp)",
            "        addi sp, sp, 16",
            "        li a0, 0",
            "        ret",
            "%s:" % name,
        ]
    return lines


def leave(prog):
    """Return to the boot code, or end the S-mode run with an ECALL."""
    prog.emit("li a0, 0")
    prog.emit("ecall" if prog.mode == "s" else "ret")


# =============================================================================
# Instruction pools
# =============================================================================

ALU_RRR = ["add", "sub", "xor", "or", "and", "sll", "srl", "sra", "slt",
           "sltu", "addw", "subw", "sllw", "srlw", "sraw"]
MUL_RRR = ["mul", "mulh", "mulhu", "mulhsu", "mulw", "div", "divu", "rem",
           "remu", "divw", "divuw", "remw", "remuw"]
ALU_RRI = ["addi", "xori", "ori", "andi", "slti", "sltiu", "addiw"]
SHIFT_RRI = ["slli", "srli", "srai"]
SHIFTW_RRI = ["slliw", "srliw", "sraiw"]
LOADS = [("ld", 8), ("lw", 4), ("lwu", 4), ("lh", 2), ("lhu", 2),
         ("lb", 1), ("lbu", 1)]
STORES = [("sd", 8), ("sw", 4), ("sh", 2), ("sb", 1)]
BRANCHES = ["beq", "bne", "blt", "bge", "bltu", "bgeu"]


def full_alu(prog):
    """One 32-bit integer instruction on pool registers."""
    rng = prog.rng
    rd = rng.choice(POOL)
    rs1 = rng.choice(POOL)
    rs2 = rng.choice(POOL)
    kind = rng.random()
    if kind < 0.35:
        prog.emit("%s %s, %s, %s" % (rng.choice(ALU_RRR), rd, rs1, rs2))
    elif kind < 0.45:
        prog.emit("%s %s, %s, %s" % (rng.choice(MUL_RRR), rd, rs1, rs2))
    elif kind < 0.75:
        prog.emit("%s %s, %s, %d" % (rng.choice(ALU_RRI), rd, rs1,
                                     rng.randint(-2048, 2047)))
    elif kind < 0.85:
        prog.emit("%s %s, %s, %d" % (rng.choice(SHIFT_RRI), rd, rs1,
                                     rng.randint(0, 63)))
    elif kind < 0.92:
        prog.emit("%s %s, %s, %d" % (rng.choice(SHIFTW_RRI), rd, rs1,
                                     rng.randint(0, 31)))
    else:
        prog.emit("lui %s, %d" % (rd, rng.randint(1, 0xfffff)))
    return 4


def compressed_alu(prog):
    """One 16-bit integer instruction, respecting the RVC register limits."""
    rng = prog.rng
    kind = rng.randint(0, 9)
    rd = rng.choice(POOL)
    rs = rng.choice(POOL)
    cd = rng.choice(POOL_C)
    cs = rng.choice(POOL_C)
    if kind == 0:
        prog.emit_c("c.add %s, %s" % (rd, rs))
    elif kind == 1:
        prog.emit_c("c.mv %s, %s" % (rd, rs))
    elif kind == 2:
        imm = rng.choice([i for i in range(-32, 32) if i != 0])
        prog.emit_c("c.addi %s, %d" % (rd, imm))
    elif kind == 3:
        prog.emit_c("c.li %s, %d" % (rd, rng.randint(-32, 31)))
    elif kind == 4:
        prog.emit_c("c.slli %s, %d" % (rd, rng.randint(1, 63)))
    elif kind == 5:
        op = rng.choice(["c.srli", "c.srai"])
        prog.emit_c("%s %s, %d" % (op, cd, rng.randint(1, 63)))
    elif kind == 6:
        prog.emit_c("c.andi %s, %d" % (cd, rng.randint(-32, 31)))
    elif kind == 7:
        op = rng.choice(["c.and", "c.or", "c.xor", "c.sub", "c.addw",
                         "c.subw"])
        prog.emit_c("%s %s, %s" % (op, cd, cs))
    elif kind == 8:
        prog.emit_c("c.addiw %s, %d" % (rd, rng.randint(-32, 31)))
    else:
        imm = rng.choice([i for i in range(1, 32)] + [i for i in range(0xfffe0, 0x100000)])
        prog.emit_c("c.lui %s, %d" % (rd, imm))
    return 2


def memory_op(prog):
    """A load or store inside the data area, full or compressed."""
    rng = prog.rng
    if rng.random() < 0.15:
        offset = rng.randrange(0, 256, 8)
        prog.emit_c("c.ld %s, %d(s0)" % (rng.choice(POOL_C), offset))
        return 2
    if rng.random() < 0.6:
        op, size = rng.choice(LOADS)
        if rng.random() < 0.7:
            prog.emit("%s %s, %d(s0)" % (op, rng.choice(POOL),
                                         rng.randrange(0, 2048, size)))
            return 4
        prog.emit("lui t4, %d" % (prog.scratch >> 12))
        prog.emit("add t4, t4, s0")
        prog.emit("%s %s, %d(t4)" % (op, rng.choice(POOL),
                                     rng.randrange(0, SCRATCH_BYTES, size)))
        return 12
    op, size = rng.choice(STORES)
    prog.emit("lui t4, %d" % (prog.scratch >> 12))
    prog.emit("add t4, t4, s0")
    prog.emit("%s %s, %d(t4)" % (op, rng.choice(POOL),
                                 rng.randrange(0, SCRATCH_BYTES, size)))
    return 12


def fp_op(prog):
    """A double-precision operation fed from and back to integer registers."""
    rng = prog.rng
    fd = rng.choice(FP_POOL)
    fs1 = rng.choice(FP_POOL)
    fs2 = rng.choice(FP_POOL)
    kind = rng.randint(0, 5)
    if kind == 0:
        prog.emit("fcvt.d.l %s, %s" % (fd, rng.choice(POOL)))
    elif kind == 1:
        op = rng.choice(["fadd.d", "fsub.d", "fmul.d", "fmin.d", "fmax.d",
                         "fsgnjx.d"])
        prog.emit("%s %s, %s, %s" % (op, fd, fs1, fs2))
    elif kind == 2:
        prog.emit("fcvt.l.d %s, %s, rtz" % (rng.choice(POOL), fs1))
    elif kind == 3:
        op = rng.choice(["feq.d", "flt.d", "fle.d"])
        prog.emit("%s %s, %s, %s" % (op, rng.choice(POOL), fs1, fs2))
    elif kind == 4:
        prog.emit("fmadd.d %s, %s, %s, %s" % (fd, fs1, fs2, rng.choice(FP_POOL)))
    else:
        prog.emit("fmv.x.d %s, %s" % (rng.choice(POOL), fs1))
    return 4


def straight(prog, count, allow_mem=True):
    """A run of count random instructions, mixing 16- and 32-bit forms."""
    for _ in range(count):
        roll = prog.rng.random()
        if roll < 0.45:
            compressed_alu(prog)
        elif roll < 0.8 or not allow_mem:
            full_alu(prog)
        elif roll < 0.93:
            memory_op(prog)
        else:
            fp_op(prog)


def next_random(prog, reg):
    """Load the next random data word into reg and advance the cursor."""
    prog.emit("add t4, s0, s1")
    prog.emit("ld %s, 0(t4)" % reg)
    prog.emit("addi s1, s1, 8")
    prog.emit("andi s1, s1, %d" % ((DATA_WORDS - 1) * 8))


def condition(prog, target, near=False):
    """A data-dependent conditional branch to target."""
    rng = prog.rng
    reg = rng.choice(["t0", "t1", "t2", "a4", "a5"])
    next_random(prog, reg)
    kind = rng.random()
    if kind < 0.5:
        bit = rng.randint(0, 62)
        prog.emit("srli %s, %s, %d" % (reg, reg, bit))
        prog.emit("andi %s, %s, 1" % (reg, reg))
        prog.emit("%s %s, %s" % (rng.choice(["beqz", "bnez"]), reg, target))
    elif kind < 0.75:
        other = rng.choice(["a0", "a1", "a2", "a3"])
        prog.emit("%s %s, %s, %s" % (rng.choice(BRANCHES), reg, other, target))
    else:
        prog.emit("andi %s, %s, 3" % (reg, reg))
        if near and reg in POOL_C:
            prog.emit_c("c.beqz %s, %s" % (reg, target))
        else:
            prog.emit("beqz %s, %s" % (reg, target))


# =============================================================================
# Structures
# =============================================================================

def body(prog, length, depth, allow_nested):
    """A hammock body of length instructions, sometimes with a nested hammock."""
    if allow_nested and depth < 2 and length >= 6 and prog.rng.random() < 0.2:
        straight(prog, length // 3)
        hammock(prog, depth + 1)
        straight(prog, length - length // 3 - 3)
    else:
        straight(prog, length)


def hammock(prog, depth=0):
    """A convergent branch: if-then, if-else, or a taken path placed out of line."""
    rng = prog.rng
    kind = rng.random()
    join = prog.label("join")
    if kind < 0.4:
        length = rng.randint(1, 12)
        condition(prog, join, near=depth > 0 or length < 6)
        body(prog, length, depth, depth == 0)
        prog.put_label(join)
    elif kind < 0.8:
        other = prog.label("else")
        condition(prog, other)
        body(prog, rng.randint(1, 12), depth, True)
        if rng.random() < 0.5:
            prog.emit_c("c.j %s" % join)
        else:
            prog.emit("j %s" % join)
        prog.put_label(other)
        body(prog, rng.randint(1, 12), depth, True)
        prog.put_label(join)
    else:
        taken = prog.label("cold")
        condition(prog, taken)
        body(prog, rng.randint(1, 12), depth, False)
        prog.put_label(join)
        saved = prog.lines
        prog.lines = []
        prog.put_label(taken)
        straight(prog, rng.randint(1, 12))
        prog.emit("j %s" % join)
        prog.cold.extend(prog.lines)
        prog.lines = saved


def counted_loop(prog, counter, depth, inner):
    """A loop closed by a backward branch on a bounded counter."""
    rng = prog.rng
    head = prog.label("loop")
    prog.emit("li %s, %d" % (counter, rng.randint(2, 6)))
    if rng.random() < 0.3:
        prog.align(4)
        prog.emit_c("c.nop")
    prog.put_label(head)
    inner()
    prog.emit("addi %s, %s, -1" % (counter, counter))
    if rng.random() < 0.5:
        prog.emit("bnez %s, %s" % (counter, head))
    else:
        prog.emit("bgtz %s, %s" % (counter, head))


def data_loop(prog, counter):
    """A backward branch on random data, bounded by a counter."""
    rng = prog.rng
    head = prog.label("dloop")
    out = prog.label("dexit")
    prog.emit("li %s, %d" % (counter, rng.randint(2, 16)))
    prog.put_label(head)
    straight(prog, rng.randint(1, 10))
    prog.emit("addi %s, %s, -1" % (counter, counter))
    prog.emit("beqz %s, %s" % (counter, out))
    reg = rng.choice(["t0", "t1", "t2"])
    next_random(prog, reg)
    prog.emit("andi %s, %s, %d" % (reg, reg, rng.choice([1, 3, 7])))
    prog.emit("bnez %s, %s" % (reg, head))
    prog.put_label(out)


def straddle(prog):
    """A 32-bit instruction across a 32-byte block or a 64-byte line."""
    rng = prog.rng
    span = rng.choice([32, 64])
    prog.align(span)
    size = 0
    while size < span - 2:
        if span - 2 - size >= 4 and rng.random() < 0.4:
            size += full_alu(prog)
        else:
            size += compressed_alu(prog)
    full_alu(prog)


def edge_loop(prog, next_word):
    """A counted loop whose 32-bit back edge is halfword 15 of the head block."""
    rng = prog.rng
    head = prog.label("edge")
    over = prog.label("eover")
    reg = rng.choice(["t0", "t1", "t2"])
    prog.emit("li tp, %d" % rng.randint(1, 8))
    next_word(prog, reg)
    prog.emit("andi %s, %s, 1" % (reg, reg))
    prog.emit("bnez %s, %s" % (reg, head))
    compressed_alu(prog)
    prog.emit("j %s" % head)

    # Head at a random halfword of a line, behind the jump
    prog.align(64)
    pad = rng.randrange(0, 64, 2)
    if pad:
        prog.emit(".fill %d, 2, 0x0001" % (pad // 2))
    prog.put_label(head)
    prog.emit_c("c.addi tp, -1")
    size = 2
    while size < 30:
        if 30 - size >= 4 and rng.random() < 0.3:
            size += full_alu(prog)
        else:
            size += compressed_alu(prog)
    prog.emit("bnez tp, %s" % head)

    # Exit over the next block half of the time
    if rng.random() < 0.5:
        prog.emit("j %s" % over)
        prog.emit(".fill 16, 2, 0x0001")
        prog.put_label(over)


def page_straddle(prog):
    """Jump over a pad to a 32-bit instruction across a 4 KiB page."""
    rng = prog.rng
    entry = prog.label("page")
    back = rng.choice([2, 6, 10])
    prog.emit("j %s" % entry)
    prog.emit(".balign 4096")
    prog.emit(".fill %d, 2, 0x0001" % ((4096 - back) // 2))
    prog.put_label(entry)
    size = 0
    while size < back - 2:
        size += compressed_alu(prog)
    full_alu(prog)
    straight(prog, rng.randint(2, 6))


def indirect_jump(prog):
    """A jump through a table of four targets chosen by random data."""
    rng = prog.rng
    table = prog.label("jtab")
    join = prog.label("jjoin")
    targets = [prog.label("jcase") for _ in range(4)]
    next_random(prog, "t0")
    prog.emit("andi t0, t0, 3")
    prog.emit("slli t0, t0, 3")
    prog.emit("la t1, %s" % table)
    prog.emit("add t1, t1, t0")
    prog.emit("ld t1, 0(t1)")
    prog.emit_c("c.jr t1") if rng.random() < 0.5 else prog.emit("jr t1")
    for target in targets:
        prog.put_label(target)
        straight(prog, rng.randint(1, 6))
        prog.emit("j %s" % join)
    prog.put_label(join)
    prog.tables.append((table, targets))


def call_site(prog, functions):
    """A direct or table-driven call to a generated function."""
    rng = prog.rng
    if rng.random() < 0.6:
        name = rng.choice(functions)
        if rng.random() < 0.5:
            prog.emit("jal ra, %s" % name)
        else:
            prog.emit("call %s" % name)
    else:
        table = prog.label("ftab")
        next_random(prog, "t0")
        prog.emit("andi t0, t0, 3")
        prog.emit("slli t0, t0, 3")
        prog.emit("la t1, %s" % table)
        prog.emit("add t1, t1, t0")
        prog.emit("ld t1, 0(t1)")
        prog.emit_c("c.jalr t1") if rng.random() < 0.5 else prog.emit("jalr ra, 0(t1)")
        prog.tables.append((table, [rng.choice(functions) for _ in range(4)]))


def recursion(prog):
    """A call to the recursive function with a random depth."""
    prog.emit("li s6, %d" % prog.rng.randint(1, 40))
    prog.emit("call rec_down")


def segment(prog, functions, depth):
    """One random piece of the main body."""
    rng = prog.rng
    roll = rng.random()
    if roll < 0.40:
        hammock(prog)
    elif roll < 0.50:
        straight(prog, rng.randint(3, 12))
    elif roll < 0.58 and depth < 1:
        counted_loop(prog, MAIN_COUNTERS[depth + 1], depth + 1,
                     lambda: [segment(prog, functions, depth + 1)
                              for _ in range(rng.randint(1, 3))])
    elif roll < 0.66:
        data_loop(prog, "tp")
    elif roll < 0.74:
        call_site(prog, functions)
    elif roll < 0.80:
        indirect_jump(prog)
    elif roll < 0.88:
        straddle(prog)
    elif roll < 0.90:
        recursion(prog)
    else:
        hammock(prog)


# =============================================================================
# Functions
# =============================================================================

def function(prog, name, role, callees):
    """A function body with hammocks, sometimes a loop, and calls for mid level."""
    rng = prog.rng
    prog.comment("Function %s" % name)
    if rng.random() < 0.5:
        prog.emit_c("c.nop")
    prog.put_label(name)
    if role == "mid":
        prog.emit("addi sp, sp, -16")
        prog.emit("sd ra, 8(sp)")
    for _ in range(rng.randint(1, 3)):
        pick = rng.random()
        if pick < 0.5:
            hammock(prog)
        elif pick < 0.7:
            counted_loop(prog, FUNC_COUNTERS[role], 0,
                         lambda: hammock(prog))
        elif pick < 0.85 and role == "mid":
            prog.emit("jal ra, %s" % rng.choice(callees))
        else:
            straight(prog, rng.randint(2, 8))
    if role == "mid":
        prog.emit("ld ra, 8(sp)")
        prog.emit("addi sp, sp, 16")
    prog.emit_c("c.jr ra") if rng.random() < 0.5 else prog.emit("ret")


def recursive_function(prog):
    """Recursion that goes deeper than the return stack."""
    prog.comment("Recursion on s6")
    prog.put_label("rec_down")
    prog.emit("beqz s6, .Lrec_leaf")
    prog.emit("addi sp, sp, -16")
    prog.emit("sd ra, 8(sp)")
    prog.emit("addi s6, s6, -1")
    straight(prog, 2, allow_mem=False)
    prog.emit("call rec_down")
    straight(prog, 2, allow_mem=False)
    prog.emit("ld ra, 8(sp)")
    prog.emit("addi sp, sp, 16")
    prog.put_label(".Lrec_leaf")
    prog.emit("ret")


# =============================================================================
# Predication profile
# =============================================================================

# The pred profile loops many times over a larger random array, so that every
# static candidate meets enough instances to be learned and predicated. Part
# of the data is copied to the slow range, so branches on it resolve late,
# close to the head of the ROB.
PRED_DATA_WORDS = 1024
PRED_DATA_BITS = 13
SLOW_BASE = 0x8F000000
SLOW_WORDS = 256
PRED_BODY_MAX = 30
PRED_SCRATCH = PRED_DATA_WORDS * 8


def pred_next(prog, reg, slow=False):
    """Next random word, from the array or its copy in the slow range."""
    if slow:
        prog.emit("li t4, %d" % SLOW_BASE)
        prog.emit("andi t3, s1, %d" % ((SLOW_WORDS - 1) * 8))
        prog.emit("add t4, t4, t3")
    else:
        prog.emit("add t4, s0, s1")
    prog.emit("ld %s, 0(t4)" % reg)
    prog.emit("addi s1, s1, 8")
    prog.emit("slli s1, s1, %d" % (64 - PRED_DATA_BITS))
    prog.emit("srli s1, s1, %d" % (64 - PRED_DATA_BITS))


def pred_condition(prog, target, compressed=False):
    """A branch on one random bit or on a compare of random words."""
    rng = prog.rng
    reg = rng.choice(["t0", "t1", "t2", "a4", "a5"])
    pred_next(prog, reg, slow=rng.random() < 0.3)
    kind = rng.random()
    if kind < 0.55:
        prog.emit("srli %s, %s, %d" % (reg, reg, rng.randint(0, 62)))
        prog.emit("andi %s, %s, 1" % (reg, reg))
        if compressed and reg in POOL_C:
            prog.emit_c("%s %s, %s" % (rng.choice(["c.beqz", "c.bnez"]), reg, target))
        else:
            prog.emit("%s %s, %s" % (rng.choice(["beqz", "bnez"]), reg, target))
    elif kind < 0.8:
        other = rng.choice(["a0", "a1", "a2", "a3"])
        prog.emit("%s %s, %s, %s" % (rng.choice(BRANCHES), reg, other, target))
    else:
        prog.emit("andi %s, %s, %d" % (reg, reg, rng.choice([3, 7])))
        prog.emit("%s %s, %s" % (rng.choice(["beqz", "bnez"]), reg, target))


def pred_fill(prog, count):
    """A body run with loads, stores and FP, never writing the data cursor."""
    for _ in range(count):
        roll = prog.rng.random()
        if roll < 0.35:
            compressed_alu(prog)
        elif roll < 0.6:
            full_alu(prog)
        elif roll < 0.8:
            memory_op(prog)
        else:
            fp_op(prog)


def pred_blocker(prog, functions):
    """An instruction that makes a would-be body unfit for predication."""
    rng = prog.rng
    kind = rng.randint(0, 4)
    if kind == 0:
        prog.emit("call %s" % rng.choice(functions))
    elif kind == 1:
        prog.emit(rng.choice(["fence", "fence rw, rw", "fence.i"]))
    elif kind == 2:
        prog.emit("csrr %s, %sscratch" % (rng.choice(POOL), prog.mode))
    elif kind == 3:
        prog.emit("lui t4, %d" % (prog.scratch >> 12))
        prog.emit("add t4, t4, s0")
        prog.emit("%s %s, %s, (t4)" % (rng.choice(["amoadd.d", "amoxor.d", "amoor.d"]),
                                       rng.choice(POOL), rng.choice(POOL)))
    else:
        prog.emit("jal ra, %s" % rng.choice(functions))


def pred_body(prog, length, depth, functions):
    """A body that may hold a nested candidate or an unfit instruction."""
    rng = prog.rng
    roll = rng.random()
    if depth < 2 and length >= 6 and roll < 0.2:
        pred_fill(prog, length // 3)
        pred_hammock(prog, depth + 1, functions)
        pred_fill(prog, max(1, length - length // 3 - 4))
    elif roll < 0.3:
        pred_fill(prog, length // 2)
        pred_blocker(prog, functions)
        pred_fill(prog, max(1, length - length // 2 - 1))
    else:
        pred_fill(prog, length)


def pred_length(prog):
    rng = prog.rng
    return rng.randint(1, 8) if rng.random() < 0.6 else rng.randint(9, PRED_BODY_MAX)


def pred_hammock(prog, depth, functions):
    """A forward candidate of type 1, 2 or 3."""
    rng = prog.rng
    kind = rng.random()
    join = prog.label("join")
    if kind < 0.35:
        length = pred_length(prog)
        pred_condition(prog, join, compressed=length < 6)
        pred_body(prog, length, depth, functions)
        prog.put_label(join)
    elif kind < 0.7:
        other = prog.label("else")
        pred_condition(prog, other)
        pred_body(prog, pred_length(prog), depth, functions)
        if rng.random() < 0.5:
            prog.emit_c("c.j %s" % join)
        else:
            prog.emit("j %s" % join)
        prog.put_label(other)
        pred_body(prog, pred_length(prog), depth, functions)
        prog.put_label(join)
    else:
        taken = prog.label("cold")
        pred_condition(prog, taken)
        pred_body(prog, pred_length(prog), depth, functions)
        prog.put_label(join)
        saved = prog.lines
        prog.lines = []
        prog.put_label(taken)
        pred_fill(prog, pred_length(prog))
        if rng.random() < 0.3:
            prog.emit_c("c.j %s" % join)
        else:
            prog.emit("j %s" % join)
        prog.cold.extend(prog.lines)
        prog.lines = saved


def pred_backward(prog):
    """A backward branch on random data, bounded by the tp counter."""
    rng = prog.rng
    head = prog.label("back")
    out = prog.label("bexit")
    prog.emit("li tp, %d" % rng.randint(3, 12))
    prog.put_label(head)
    pred_fill(prog, rng.randint(1, 10))
    prog.emit("addi tp, tp, -1")
    prog.emit("beqz tp, %s" % out)
    reg = rng.choice(["t0", "t1", "t2"])
    pred_next(prog, reg, slow=rng.random() < 0.3)
    prog.emit("andi %s, %s, %d" % (reg, reg, rng.choice([1, 2, 3])))
    prog.emit("bnez %s, %s" % (reg, head))
    prog.put_label(out)


def pred_overlap(prog):
    """Two forward branches whose regions overlap without nesting."""
    rng = prog.rng
    first = prog.label("ovone")
    second = prog.label("ovtwo")
    pred_condition(prog, first)
    pred_fill(prog, rng.randint(1, 6))
    pred_condition(prog, second)
    pred_fill(prog, rng.randint(1, 6))
    prog.put_label(first)
    pred_fill(prog, rng.randint(1, 6))
    prog.put_label(second)


def pred_segment(prog, functions):
    rng = prog.rng
    roll = rng.random()
    if roll < 0.6:
        pred_hammock(prog, 0, functions)
    elif roll < 0.75:
        pred_backward(prog)
    elif roll < 0.85:
        pred_overlap(prog)
    elif roll < 0.92:
        pred_fill(prog, rng.randint(2, 10))
    else:
        straddle(prog)


def pred_generate(seed, scale=1, mode="m", edges=False):
    rng = random.Random(seed)
    prog = Program(rng)
    prog.scratch = PRED_SCRATCH
    prog.mode = mode
    prog.edges = edges

    leaves = ["leaf_%d" % i for i in range(3)]

    head = [
        "# " + "=" * 77,
        "# prand_%s%d%s.S : random predication candidates, seed %d"
        % ("s_" if mode == "s" else "", seed, "" if scale == 1 else "_x%d" % scale, seed),
        "# " + "=" * 77,
        "",
        "        .option norvc",
        "        .text",
    ] + entry("pred_body_main", mode) + [
        "        addi sp, sp, -16",
        "        sd ra, 8(sp)",
        "        la s0, rand_data",
        "        li s1, 0",
    ]
    prog.lines = []

    # Slow-range copy
    prog.emit("li t4, %d" % SLOW_BASE)
    prog.emit("li t3, %d" % SLOW_WORDS)
    prog.emit("mv t2, s0")
    copy = prog.label("copy")
    prog.put_label(copy)
    prog.emit("ld t1, 0(t2)")
    prog.emit("sd t1, 0(t4)")
    prog.emit("addi t2, t2, 8")
    prog.emit("addi t4, t4, 8")
    prog.emit("addi t3, t3, -1")
    prog.emit("bnez t3, %s" % copy)

    # Register seeds
    for reg in POOL:
        prog.emit("li %s, %d" % (reg, rng.randint(-(1 << 40), 1 << 40)))
    for index, reg in enumerate(FP_POOL[:8]):
        prog.emit("fcvt.d.l %s, %s" % (reg, POOL[index]))

    prog.comment("Main body")
    segments = rng.randint(6, 10)
    prog.emit("li s2, %d" % (rng.randint(120, 200) * scale))
    top = prog.label("outer")
    prog.put_label(top)
    for _ in range(segments):
        if prog.edges and rng.random() < 0.3:
            edge_loop(prog, pred_next)
        pred_segment(prog, leaves)
        if prog.cold:
            over = prog.label("over")
            prog.emit("j %s" % over)
            prog.lines.extend(prog.cold)
            prog.cold = []
            prog.put_label(over)
    prog.emit("addi s2, s2, -1")
    prog.emit("beqz s2, .Ldone")
    prog.emit("j %s" % top)
    prog.put_label(".Ldone")

    prog.comment("Exit")
    prog.emit("ld ra, 8(sp)")
    prog.emit("addi sp, sp, 16")
    leave(prog)
    main_lines = prog.lines + prog.cold
    prog.cold = []

    prog.lines = []
    for name in leaves:
        prog.comment("Function %s" % name)
        prog.put_label(name)
        pred_fill(prog, rng.randint(1, 6))
        prog.emit_c("c.jr ra") if rng.random() < 0.5 else prog.emit("ret")
    func_lines = prog.lines

    data = ["", "# Random data", "        .data", "        .balign 4096", "rand_data:"]
    for _ in range(PRED_DATA_WORDS):
        data.append("        .dword 0x%016x" % rng.getrandbits(64))
    data.append("        .space %d" % SCRATCH_BYTES)

    return "\n".join(head + main_lines + func_lines + data) + "\n"


# =============================================================================
# Program
# =============================================================================

def generate(seed, mode="m", edges=False):
    rng = random.Random(seed)
    prog = Program(rng)
    prog.mode = mode
    prog.edges = edges

    leaves = ["leaf_%d" % i for i in range(3)]
    mids = ["mid_%d" % i for i in range(2)]

    head = [
        "# " + "=" * 77,
        "# rand_%s%d.S : random branch-rich program, seed %d"
        % ("s_" if mode == "s" else "", seed, seed),
        "# " + "=" * 77,
        "",
        "        .option norvc",
        "        .text",
    ] + entry("body_main", mode) + [
        "        addi sp, sp, -16",
        "        sd ra, 8(sp)",
        "        la s0, rand_data",
        "        li s1, 0",
    ]
    prog.lines = []

    # Register seeds
    for reg in POOL:
        prog.emit("li %s, %d" % (reg, rng.randint(-(1 << 40), 1 << 40)))
    for index, reg in enumerate(FP_POOL[:8]):
        prog.emit("fcvt.d.l %s, %s" % (reg, POOL[index]))

    # Main body inside an outer loop
    prog.comment("Main body")
    outer = rng.randint(20, 40)
    counted = lambda: [edge_loop(prog, next_random)
                       if prog.edges and rng.random() < 0.3
                       else segment(prog, leaves + mids, 0)
                       for _ in range(rng.randint(10, 18))]
    prog.emit("li s2, %d" % outer)
    top = prog.label("outer")
    prog.put_label(top)
    counted()
    prog.emit("addi s2, s2, -1")
    prog.emit("bnez s2, %s" % top)

    if rng.random() < 0.5:
        page_straddle(prog)

    prog.comment("Exit")
    prog.emit("ld ra, 8(sp)")
    prog.emit("addi sp, sp, 16")
    leave(prog)
    main_lines = prog.lines + prog.cold
    prog.cold = []

    # Functions
    prog.lines = []
    for name in leaves:
        function(prog, name, "leaf", [])
    for name in mids:
        function(prog, name, "mid", leaves)
    recursive_function(prog)
    func_lines = prog.lines + prog.cold

    # Data
    data = ["", "# Jump tables and random data", "        .data",
            "        .balign 8"]
    for table, targets in prog.tables:
        data.append(table + ":")
        for target in targets:
            data.append("        .dword %s" % target)
    data.append("        .balign 4096")
    data.append("rand_data:")
    for _ in range(DATA_WORDS):
        data.append("        .dword 0x%016x" % rng.getrandbits(64))
    data.append("        .space %d" % (SCRATCH_OFFSET + SCRATCH_BYTES - DATA_WORDS * 8))

    return "\n".join(head + main_lines + func_lines + data) + "\n"


def main():
    parser = argparse.ArgumentParser(
        description="Write one random RV64GC test program.")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--output", default="-")
    parser.add_argument("--profile", choices=["base", "pred"], default="base")
    parser.add_argument("--pass-scale", type=int, default=1,
                        help="multiply the outer passes of the pred profile")
    parser.add_argument("--mode", choices=["m", "s"], default="m",
                        help="privilege mode of the program body")
    parser.add_argument("--edges", action="store_true",
                        help="add counted loops whose back edge straddles the head block")
    args = parser.parse_args()
    if args.profile == "pred":
        text = pred_generate(args.seed, args.pass_scale, args.mode, args.edges)
    else:
        text = generate(args.seed, args.mode, args.edges)
    if args.output == "-":
        sys.stdout.write(text)
    else:
        with open(args.output, "w") as handle:
            handle.write(text)


if __name__ == "__main__":
    main()
