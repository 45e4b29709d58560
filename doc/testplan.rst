=============================
Livingston-FE Test Programs
=============================

.. sectnum::

Program set
===========

The top-level testbench runs RV64GC programs on the block and compares its retire stream with
Spike's commit log. The programs are hand-written directed tests and target kernels in
``dv/tests/cases/``, and random programs written by ``dv/gen/lv_rvgen.py`` on fixed seeds. Each
program is linked at 0x80000000 with a common boot file, runs in M mode after reset, and ends by
a store to the ``tohost`` symbol. ``make progs`` builds every program into ``build/progs/`` and
runs it under Spike, and a program whose Spike run does not end with ``tohost`` = 1 fails the
target.

The make variables below are read by the top-level runner.

==================  ========================================================================
Variable            Meaning
==================  ========================================================================
DIRECTED_TESTS      Directed programs (categories isa, fetch, flow, trap, vm and pred)
PRED_TESTS          Directed predication programs (category pred)
UCACHE_TESTS        Hot-code programs for the micro-op cache (category ucache)
SYNC_TESTS          Programs whose interrupts arrive at Spike's batch ends (category sync)
KERNEL_TESTS        Target kernels
RANDOM_SEEDS        Seeds of the random programs, 1 to RANDOM_COUNT (default 20)
RANDOM_TESTS        Random program names, ``rand_<seed>``
PRAND_SEEDS         Seeds of the random predication programs, 1 to PRAND_COUNT (default 30)
PRAND_TESTS         Random predication program names, ``prand_<seed>``
RANDOM_S_SEEDS      Seeds of the random programs run in S mode
RANDOM_S_TESTS      Their names, ``rand_s_<seed>``
PRAND_S_SEEDS       Seeds of the random predication programs run in S mode
PRAND_S_TESTS       Their names, ``prand_s_<seed>``
EDGE_RANDOM         Random programs with straddling back edges, ``rand_edge_[s_]<seed>``
EDGE_PRAND          The same for the predication profile, ``prand_edge_[s_]<seed>``
PROG_TESTS          Every program name
SPIKE_DIR           Spike package folder holding ``bin/spike`` and ``lib/``
PROGS_DIR           Output folder, default ``build/progs``
==================  ========================================================================

Each program gives ``<name>.elf``, ``<name>.dump`` (disassembly) and ``<name>.spike.log``.
``make progs-list`` prints every program with its category.

Running a program
=================

Spike runs as ``spike --isa=rv64gc --pmpregions=0 -m0x80000000:0x10000000 --log-commits``
with the commit log on standard error. Its boot ROM at 0x1000 commits five instructions before
the entry at 0x80000000, and the testbench skips them. The boot file clears every integer and
FP register, so the state at the entry does not depend on the boot ROM.

Spike checks ``tohost`` only at the end of each batch of 5,000 instructions, so its log goes on
past the ``tohost`` store with the final self-loop. The comparison ends at the first store to
``tohost``.

Memory map
----------

The testbench back end and Spike see the same map.

=========================  ===================================================================
Range                      Use
=========================  ===================================================================
0x80000000 - 0x803FFFFF    Program image, stack and trap stack
0x80400000 - 0x807FFFFF    Code copied by translated tests (2 MiB aligned)
0x80800000 - 0x809FFFFF    Page tables built by translated tests
0x80C00000                 Stack pointer handed to S- and U-mode runs
0x8F000000 - 0x8FFFFFFF    Slow range. Every load here is served by the testbench back end
                           with its long latency. Programs write this range before reading it
0x02000000                 CLINT msip
0x02004000                 CLINT mtimecmp
0x0200BFF8                 CLINT mtime, never read by a program
0x40000000                 Not memory, used for access faults
=========================  ===================================================================

Every address outside RAM and the CLINT is not memory. The testbench L2 answers a fill there
with an AXI error, and Spike raises an access fault. No program fetches from the boot ROM, the
CLINT or Spike's other devices, because the two models differ there.

Exit codes
----------

The boot file writes ``(code << 1) | 1`` to ``tohost``, so Spike exits with the code.

===========  ==============================================================================
Code         Meaning
===========  ==============================================================================
0            Pass (``tohost`` = 1)
1 - 125      Failing case number within the program (``gp`` for assembly, the return value
             of ``test_main`` for C)
0x7E         Page-table pool exhausted
0x7F         Failure with no case number
0x80 + n     Unexpected trap with cause n
===========  ==============================================================================

Determinism rules
-----------------

Spike and the testbench back end must agree on every retired value, so the programs obey these
rules:

* No cycle, time or instret counter is read, and neither is mtime.
* Interrupts are raised with MIE or the enable bit clear and are enabled by a CSR write, so they
  are taken right after that write. Spike looks for interrupts only after a CSR access, a trap or
  a batch end. The sync programs are the one exception (see the trap table).
* A timer interrupt is raised by writing 0 to mtimecmp and cleared by writing all ones.
* Every LR/SC sequence follows an ECALL, because Spike drops the reservation at each batch end
  and a trap starts a new batch.
* Self-modifying code is always followed by FENCE.I, and page-table changes by SFENCE.VMA.
* Memory that is read is written first, except the loaded ELF image.

Requirements
============

The requirement labels below are used in the tables that follow. They refer to the customer's
requirements, sections Requirements, Targets and Corner cases, and to the design review.

=====  ========================================================================================
Label  Requirement
=====  ========================================================================================
R1     Every retired PC and destination value matches Spike
R2     Zero bubbles on an L0 BTB hit, one on a main BTB hit, redirect within 9 cycles at any
       FTQ occupancy
R3     At least 4.5 micro-ops per cycle on the bandwidth loop
R4     Predication benefit and throttle protection
C1     Compressed jumper or branch at a fetch-block boundary
C2     Backward-going candidate closing a loop
C4     Instruction page fault on the false path, which must not trap
C3     Divergence flush while a younger predicated instance is in flight
C5     Interrupt taken inside a predicated region
PC-n   Planned predication case n (section Predication cases)
DR-n   Design review row n
UC-n   Micro-op cache review row n
=====  ========================================================================================

Directed tests
==============

The directed programs are self-checking. A program passes when it ends with ``tohost`` = 1
under Spike and, on the block, when its retire stream matches Spike's log up to that store.

ISA classes
-----------

The table lists the instruction-class programs.

=============  =======================================================================  ======
Program        Covers                                                                   Label
=============  =======================================================================  ======
isa_alu        RV64I arithmetic, logic, shifts, word forms, LUI, AUIPC, writes to x0,   R1
               a dependent chain through 25 registers
isa_muldiv     Every M instruction, division by zero, signed overflow, word forms       R1
isa_amo        Every AMO in both widths with ordering bits, LR/SC loops, SC without a   R1
               reservation, compare-and-swap
isa_ldst       Loads and stores of every size and sign, compressed and stack forms,     R1
               partial overlap, pointer chase
isa_csr        CSR register and immediate forms, misa, mtvec, fcsr, frm and fflags      R1
isa_fp_s       F arithmetic in all five rounding modes, ties, overflow, invalid, sqrt,  R1
               fused forms, sign injection, fmin and fmax with NaN and signed zero,
               compares, fclass of all ten classes, conversions, NaN boxing
isa_fp_d       As isa_fp_s for D, plus narrowing, dynamic rounding from frm and the     R1
               illegal reserved rounding modes
rvc_mix        Every RV64C instruction, mixed with 32-bit code across several blocks    R1, R3
=============  =======================================================================  ======

The FP expected values were computed by an exact rational model of IEEE 754 rounding.

Fetch and control flow
----------------------

The table lists the programs aimed at the fetch path and the predictors.

====================  =====================================================================  ==========
Program               Covers                                                                 Label
====================  =====================================================================  ==========
straddle_m            32-bit instructions across a 32-byte block end, a line end inside a    R1, DR-9
                      block, a block and line end together, a page end, a block cut short
                      by a page end, runs at odd halfwords, branch and indirect targets
                      that straddle a line or page end, a straddling jump and a straddling
                      loop branch
straddle_br           32-bit conditional branch on the last halfword of a block, once in     R1
                      the middle of a line and once across a line end, never, always and
                      every second time taken, three passes of which the last two must
                      raise no predecode redirect at a straddling instruction
                      (``+max_pd_straddle=0``)
page_straddle_jump    Redirects by mispredicted random branches into a return, an always-    R2
                      taken branch and a jump on the last halfword of a page, each first
                      reached through a jump so that the L0 BTB holds its block, and a loop
                      closed across a page end by a block that the page cuts short. Each
                      redirect sample must meet the bound of 9 cycles
page_straddle_cold    The same program without the jumps, so that the first redirects into   R2
                      each instruction find its block in the main BTB only
block_edge            Compressed jumper and compressed branch on the last halfword of a      C1
                      block, two slots in one block, a compressed jump to the next block,
                      loop exit on the last halfword of a page, random directions
branch_loops          Every branch condition both ways, counted, triangular and three-deep   R1, C2
                      nests, if-else hammocks, early exit, a data-dependent do-while
call_deep             Linear recursion 100 deep, depths 30 to 41 in turn, mutual recursion,  R1, DR-4
                      tree recursion, Ackermann, return-stack overflow and repair
indirect_calls        Function-pointer calls on random and cyclic targets, a dense switch    R1, DR-4
                      jump table, indirect tail calls
ras_hints             Every JAL and JALR return-stack hint form, each return reached from    R1
                      two call sites in turn, coroutine swaps through ``jalr x1, 0(x5)``,
                      ``jalr x5, 0(x1)`` and C.JALR inside a call. Run with
                      ``+max_ras_mispredicts=0``
flush_pair            24 runs in S mode of an ECALL after 0 to 23 dependent adds, with a     R1
                      taken branch behind it that has no BTB slot. The branch redirects
                      into a ring of calls to one shared return, which p2 corrects every
                      time, so the trap falls in the cycle after the branch's flush and
                      after a p2 override. Then 200 returns that p2 moves from the first
                      call's return address to the block 32 bytes further on, which
                      reuses the FTQ index of the dropped block and starts at its end.
                      Must reach CP34 RES>BE and P2>BE
edge_loop             48 counted loops of 1 to 8 trips, 12 passes, whose 32-bit back edge    R1
                      is the last halfword of the block that starts at the loop head. Heads
                      at every even offset of a line, and 16 loops whose exit jumps over
                      the next block. A random branch just before each head mispredicts
                      about half of the entries, and the loops are too many for the L0 BTB,
                      so p1 often turns the back edge taken after the fall-through block
                      was fetched and dropped, and the index of the dropped block is taken
                      again by the loop head
edge_jal              32 jumps on the last halfword of the block that starts at their site,  R1
                      each landing on the block after the one it straddles into, 24 passes.
                      Sites at 32 offsets of a line, eight to a main BTB set, so every pass
                      runs the jumps unpredicted and each predecode redirect drops the
                      block after the jump and fetches its target under the same FTQ index
pf_straight           256 lines of cold straight-line code, run once with every fill taking   R1
                      200 cycles (``+l2_latency=200``). A probe bound into the block
                      (``dv/scripts/prefetch_probe.sv``) reports CNT_IC_PREFETCH, the
                      fills in flight and the dispatch cycle of each line, and
                      ``require_prefetch.py`` needs a nonzero CNT_IC_PREFETCH, more than
                      three fills in flight at once and at most 200 / 3 cycles per line
flush_reuse           Six passes over eight counted loops whose 32-bit back edge lies on     R1
                      the last halfword of the block that starts at the loop head, then 32
                      cold jumps on the last halfword of a block whose target starts 32
                      bytes after the block that completes them. The p1 override of each
                      loop head and the predecode redirect of each jump drop a block
                      whose FTQ index the next block takes again
====================  =====================================================================  ==========

edge_jal also runs as edge_jal_cold, built with five passes and a FENCE.I before each, and run
with fills of 100 cycles (``+l2_latency=100``), so that the block after each target runs into a
line that is being filled.

Traps, interrupts and fences
----------------------------

The table lists the programs that leave the ordinary flow.

==============  =====================================================================  ==========
Program         Covers                                                                 Label
==============  =====================================================================  ==========
trap_basic      ECALL from M, S and U, EBREAK and C.EBREAK, illegal encodings with     R1
                tval, CSR write to a read-only register, misaligned load, store and
                AMO, load and store access faults, MRET to S and U, SRET to U,
                privileged instructions in U mode
trap_deleg      medeleg to S mode, S handler with SRET, delegation ignored in M mode,  R1
                an undelegated trap from U mode
fetch_fault     Fetch access fault outside memory, with bits 63:56 set, after a        R1
                compressed instruction at the end of memory, and for a 32-bit
                instruction straddling the end of memory (tval is the end of memory)
fence_i         New code, patched code that has run, new code on every loop pass,      R1
                the upper half of a straddling instruction patched alone, 16-bit
                code over 32-bit code
intr_soft       msip interrupts at two places in a loop with the saved PC checked,     R1
                inside a nested loop with calls, delegated SSIP taken on MRET to S,
                on a CSR write in S and on SRET to U
intr_timer      Timer interrupts in a loop with the saved PC checked, a pending timer  R1
                held by MIE
intr_region     Six msip interrupts raised with MIE set and no CSR access after, so    R1, C5
                they land inside hammock loops, some inside bodies
==============  =====================================================================  ==========

The program intr_region is in the sync category. Spike takes its interrupts at the end of its
own batch of 5,000 instructions (counted from the boot ROM, and restarted by every trap), so the
testbench back end must sample interrupts at the same batch ends. Every other program takes its
interrupts right after a CSR write.

Predication
-----------

The predication programs below hold candidates whose direction comes from xorshift words, and
they loop long enough (150 to 600 instances of each candidate) for the critical table to
saturate, the learner to confirm the candidate and the confidence counter to pass half its range.
They are plain RV64GC programs that pass against Spike with or without predication. Each also
runs with backpressure (``<name>_stress``) and with a reset inside its loops
(``<name>_reset``, at cycle 4,000, or 30,000 for pred_vm and 27,000 for pred_diverge_vm).

================  =====================================================================  ==========
Program           Covers                                                                 Label
================  =====================================================================  ==========
pred_types        Type 1, type 2 with a 32-bit and with a compressed jumper, type 3      R4, C2
                  with the taken path placed after the loop, a backward branch bounded
                  by a counter and a backward branch that closes its loop alone
pred_straddle     Random-data guards of type 1, type 2 with a 32-bit jumper, type 3 and  R4
                  a bounded backward loop, each a 32-bit branch on the last halfword of
                  a block that starts at a jump target, two of them across a line end.
                  Each guard must open a region (``+guard_syms``)
pred_edges        Compressed jumper and compressed guard on the last halfword of a       C1, DR-3
                  block, 32-bit jumper and 32-bit guard across a block end, guard and
                  a two-instruction body in one decode group, a 30-instruction body
                  over several groups, a guard and body branch behind 15 branches
                  that wait on a slow load
pred_btb          Type 2 and type 3 jumpers, each starting its own block, first          DR-2
                  resident in the BTB, then pushed out before every instance by six
                  returns placed 2 MiB apart on the same BTB set
pred_flush        A type 1 body with an inner loop of 0 to 15 passes (3 to 48            C3, PC3
                  instructions) followed at once by another candidate, then twenty
                  back-to-back guards whose bodies load from the slow range
pred_fencei       A trained type 1 candidate rewritten by stores and FENCE.I, first      PC2
                  with another reconvergence point, then with a jump at the guard PC
pred_indirect     Type 2 shapes whose not-taken path ends in JALR or C.JR to the         PC4
                  reconvergence point
pred_vm           Two address spaces with a different branch at the same guard PC,       PC1, C4
                  switched by satp writes, and a type 3 candidate whose taken path is
                  on the next page, which is unmapped while the guard is never taken
pred_intr         Forty msip interrupts landing at Spike's batch ends inside type 1, 2,  C5, DR-7
                  3 and backward candidates (category sync)
pred_intr_pos     msip raised by a body store at every position of a type 1, 2, 3 and    C5, DR-7
                  backward body, so that a Spike sampling interrupts before every
                  instruction takes each interrupt at that position (category sync)
pred_diverge      Five candidates on random bits. After 240 passes, six breaking         C3
                  stretches of 30 passes alternate with six convergent stretches of
                  120. In a breaking stretch a type 2 body goes into its taken path
                  and reaches the reconvergence point before the jumper (E1), a type
                  1 body goes to the halfword below the reconvergence point, which a
                  32-bit ``lui`` then covers, so the region runs into the next guard
                  (E2), and two type 1 bodies stop skipping a straight run of 40
                  instructions (E4) and a run of ten branches (E5)
pred_diverge_vm   Candidates on three pages in S mode. Each of four rounds trains a      C3, C4
                  type 1 candidate whose body jumps to the page below and a type 3
                  candidate whose taken path is on the page above, then unmaps both
                  pages and runs 300 passes in which both bodies are on the false
                  path (E3). The E2 shape of pred_diverge breaks in the same passes
pred_race         Six loops of 600 passes, one per shape (type 1, type 2 and type 3      PC5
                  each with a jump and with a branch as jumper, and a backward
                  branch), run three times. A random branch before each guard leaves
                  through an indirect jump, so half the instances of the guard follow
                  a predecode or resolution redirect and are not flagged. They
                  mispredict and the learner writes the entry again while other
                  instances open regions. The type 2 jumpers start the block behind
                  the guard's block
pred_intr_t3      800 passes of one type 3 hammock whose body stores raise msip at a     C5
                  random position of either path in five of sixteen passes. Runs only
                  under stepped Spike (``pred_intr_t3_stepped``), which takes each
                  interrupt next to the following body micro-op or the jumper, and must
                  reach CP26 3T and 3N
================  =====================================================================  ==========

The interrupts of pred_intr are taken 5,000 instructions after the previous trap, and the pass
length changes with the random bits, so they land at many retire positions. In Spike's log they
land in the bodies of every type as well as between candidates.

The type 3 candidates of pred_intr_pos never open a region. Each sits in a loop of about 15
instructions, so the learner's not-taken watch meets the next instance of the guard inside its
window of 32 and rejects the candidate (the lv_conv datasheet, rule W2). pred_intr_t3 keeps more
than 32 instructions between two instances for this reason.

A diverged instance clears its entry's confidence, so each divergence program trains its entries
again between two breaks. Both run with ``+ctl_epoch_len=0``, whose epochs of 4,096 instructions
let regions open from the first on epoch, and pred_diverge_vm also with ``+ctl_learn_win=8``,
so that the first watch of its type 3 candidate runs out before the loop returns to the guard.
After each run, including the stress and reset runs, ``dv/scripts/require_ends.py`` reads the
``COVER`` line and turns a pass into a failure when one of the counts below is zero.

===============  ===================================================
Program          Counts required
===============  ===================================================
pred_diverge     CP29 E1, E2, E4 and E5, and C3
pred_diverge_vm  CP29 E2 and E3, and C3
===============  ===================================================

pred_race runs with the same two settings, so that the short loops keep their type 3
candidates. After each of its runs, including the stress and reset runs,
``dv/scripts/require_cover.py`` fails a pass whose CP48 misses K, K1 or KJ (section Cover points).

In its run with the reset value of CTL_EPOCH_LEN, pred_flush opens no region (CP22 counts none),
so that run exercises neither C3 nor PC3. Its first loop ends inside the first off epoch of the
throttle. Run with ``+ctl_epoch_len=0`` (``make sim TEST=pred_flush``), it opened 319 regions,
two of which diverged by E5, and C3 counted none, because decode holds the candidate that
follows a limit cut.

Translation
-----------

The translated programs build their own tables, enter S or U mode, and return to M mode on the
first trap.

==============  =====================================================================  ==========
Program         Covers                                                                 Label
==============  =====================================================================  ==========
vm_sv39         Sv39 fetch through 1 GiB, 2 MiB and 4 KiB pages, a straddle across     R1
                two 4 KiB pages in swapped frames, U mode, the upper half of the
                address space
vm_sv48         As vm_sv39 under Sv48, plus a 512 GiB page for S and U mode            R1
vm_asid         Two ASIDs on one VA without a fence, SFENCE.VMA by address and ASID,   R1
                by ASID, by address, a global page, a PTE rewritten and fenced from
                S mode, a satp write from S mode
vm_fetch_fault  Page faults for X clear, V clear, no table, U set or clear against     R1, C4
                the mode, A clear, a misaligned superpage, a non-canonical address,
                a straddle whose second page is missing (tval is that page), an
                access fault through translation, and a loop at a page end whose next
                page is missing, which must not trap
vm_data_fault   A load from a missing page and a store to a read-only page from S      R1
                mode under Sv39
vm_page_jump    A loop closed by a taken 32-bit jump on the last halfword of a page,   R1, C4
                in a block that the page cuts short, trained with the next page
                mapped. With the next page removed, the jump is fetched on the false
                path of a slow exit branch, which must not trap, and then reached on
                the true path, which traps with the next page as tval
flush_walk      20 jumps at the end of a page, none predicted, each waiting for its    R1, C4
                target for 0 to 19 moves, and 20 ECALLs at the end of a page after 0
                to 19 dependent adds. The page after each is unmapped, so fetch walks
                it and gets a page fault, and the flush of the jump or the trap falls
                before, in and after the cycle of that fault. Four more jumps, none
                predicted, at the end of a page whose next page is readable, not
                executable and held by the ITLB, so that the predecode redirect
                meets the page fault of the fetch behind it. Must reach CP33
                RES.walk, RES.wpf, RES.latepf, BE.walk, BE.wpf, BE.latepf and PD.flt
==============  =====================================================================  ==========

Hot code
--------

The programs below run code until it is hot and then rewrite it, remap it, switch its address
space or crowd it out, which are the events that a micro-op cache of decoded fetch blocks must
follow. They are ordinary RV64GC programs and pass on the design without such a cache. Each
checks a checksum against a value that it computes without the code under test: the same
template run in place, a model loop on the same random words, or a C reference. uc_remap,
uc_straddle and uc_sets also run with backpressure (``<name>_stress``, the settings of the other
``_stress`` runs), uc_fencei and uc_remap with a reset in cycle 12,000 (``<name>_reset``, cycle
30,000 for uc_remap), and uc_lengthen from a random initial state of the block
(``<name>_rinit``). The other variants are left out to hold the CPU time of the regression.

============  =======================================================================  ======
Program       Covers                                                                   Label
============  =======================================================================  ======
uc_fencei     48 rounds, each copying one of seven templates over a 64-byte aligned    R1
              buffer and calling it 12 times after FENCE.I. The templates hold
              compressed and 32-bit loops, an alternating branch, forward jumps, an
              inner call through t0, a 32-bit instruction across the first block end
              and 32-bit code where another template has compressed pairs. The
              template is drawn at random, so the buffer is also rewritten with the
              code it holds
uc_remap      A hot non-global page remapped to another frame by a PTE store in S      R1
              mode and SFENCE.VMA by address, by ASID, with no operands and with
              both, run again, then mapped back. Six rounds of satp switches between
              two spaces that map one VA to different frames, with distinct ASIDs
              without a fence, with a fence by ASID and with a full fence, and with
              a shared ASID and a fence at every switch. A global page and the
              identity gigapage are the same in every space. Last, an S-only page run
              hot in S mode and then entered in U mode. The page fault is delegated,
              the S-mode handler checks scause 12, stval and sepc and resumes the
              same frame through its user alias
uc_straddle   32-bit instructions across a 32-byte block end, a line end and a page    R1, DR-9
              end, each with a branch right before it whose direction follows the
              pass count, a taken branch and a jump whose target is the straddling
              instruction, and a run at odd halfwords left early on alternate passes.
              120 passes in M mode, in S mode through an identity gigapage, twice in
              S mode through 4 KiB pages at another address, and in M mode again
uc_lengthen   Four blocks cut short by a random, an alternating, a one-in-three and a  R1
              one-in-four taken branch and run to their end otherwise (260 passes).
              A direct jump in the middle of a block whose BTB entry is pushed out on
              random passes by six returns 2 MiB apart (200 passes). Three templates
              in rotation whose compressed jump, 32-bit jump and always-taken branch
              become additions of the same length and back under FENCE.I
uc_sets       Seven chains of 6 to 12 short blocks. Two groups start at multiples of   R1
              1 KiB and 4 KiB, so their block starts differ only in bits 10 and up,
              and a third group has bits 9:5 equal to bits 14:10. A fixed schedule
              runs a chain twice (hit) and then after another chain of the same set
              (miss), 10 times, then 80 chains drawn at random
uc_target     40 rounds over three images whose hot block ends with a 32-bit JAL to    R1
              a new target each time. The new target block holds a 32-bit ADDI or
              XORI where the previous image had compressed code, once across a line
              end, and the instruction is rewritten halfword by halfword every round
============  =======================================================================  ======

A template with a 32-bit instruction across the first block end, copied over one with a taken
32-bit branch at the start of the second block, gives uc_fencei predecode reports on the joined
straddler whose checked block p2 fetches again in the check cycle.
``dv/scripts/require_withdrawn.py`` fails the run when lv_report_chk counts fewer than 5 such
reports. Whether the reports come depends on the back end's random draws, so the run uses seed 5,
with which the current RTL gives 27 (seeds 1 to 4 give none).

Two more programs are specified and not written, because they need the cache's enable bit and
a testbench hook for a reset of the cache alone.

==========  ===========================================================================
Program     Stimulus and pass criterion
==========  ===========================================================================
uc_reset    Reset of the block while hot loops are served from the cache, and again
            from a random initial state. No block cached before the reset may be
            delivered after it, and the restarted program must match Spike
uc_toggle   The enable bit cleared and set through the control registers while hot
            loops run, with FENCE.I, SFENCE.VMA and a satp write while it is clear.
            No block filled before one of these may hit after the bit is set again
==========  ===========================================================================

Target kernels
==============

The kernels are long enough to measure, and the testbench reports their cycles and micro-ops.
Their pass criterion on the block is the Spike comparison plus the target in the last column.

==================  ================================================================  =========================
Program             Work                                                              Measured against
==================  ================================================================  =========================
kern_bw16           400 passes of 16 blocks, eight instructions each ending in a      R3, 4.5 micro-ops a cycle
                    taken branch (jumps and always-taken branches, both lengths),
                    heads at mixed halfword offsets. 51,300 micro-ops
kern_bw17           The same loop with 17 blocks, 376 passes                          R3, reported only (DR-11)
kern_redirect       1,000 passes of three xorshift branches. Taken targets straddle   R2, 9 cycles (DR-9)
                    a page, a line and a block end, two fall-throughs straddle a
                    line and a page end
kern_redirect_ftq   20 passes of a slow-range load followed by 80 passes of a short-  R2, 9 cycles (DR-1)
                    block loop with a random branch. The back end never holds
                    dispatch, and 719 of the 769 redirect samples find fewer than
                    8 FTQ entries in use and none finds more than 39
kern_redirect_page  1,500 passes of two xorshift branches whose taken targets are     R2, 9 cycles
                    the 32-bit taken branch at 0x80007ffe and the return at
                    0x80009ffe, each across a page end, with both lines warm and the
                    jumps trained. At least 100 redirects to each target
kern_redirect_full  24 passes in M mode, then in S and U mode under Sv39, of two      R2, 9 cycles at any FTQ
                    branches on slow-range loads, each followed by a 200-trip loop    occupancy
                    that fills the FTQ before the branch resolves. The targets are
                    16-bit instructions and 32-bit ones across a line end
kern_bp_loops       40 rounds of eighteen counted loops with constant trip counts     Loop figure, under 10
                    from 3 to 60. Window from 16,600 retired instructions to the end  mispredictions per
                                                                                      thousand conditional
                                                                                      branches
kern_bp_periodic    Three rounds of sixteen sections, each running six periods of     Periodic figure, under 10
                    a fixed pattern of period 2 to 32 on one branch. Window from      mispredictions per
                    10,400 retired instructions to the end                            thousand conditional
                                                                                      branches
kern_bp_corr        400 iterations of a random branch, a counted loop of 120 trips    Correlation figure, under
                    and a second branch on the same bit, 121 conditional branches     5.6 mispredictions per
                    after the first. Window from 18,900 retired instructions to the   thousand conditional
                    end                                                               branches
kern_loop_edge      40 rounds of eight counted loops of 16, 32, 7, 32, 5, 6, 52 and   Loop figure, under 10
                    13 trips, predication off. The last inner back edge, the outer    mispredictions per
                    back edge and the program's final jump, which never retires,      thousand conditional
                    share one fetch block                                             branches
kern_loop_nest      400 rounds of a 13-trip inner loop whose back edge shares one     Loop figure, under 10
                    fetch block with the outer back edge and the final jump           mispredictions per
                                                                                      thousand conditional
                                                                                      branches
kern_loop_slow40    400 rounds of a 40-trip inner loop whose back edge shares one     Loop figure, under 10
                    fetch block with the outer back edge and the final store, with    mispredictions per
                    predication off. The back end resolves branches in random order   thousand conditional
                    and retires about 3.2 micro-ops a cycle, fewer than the loop      branches
                    dispatches. Window from 20,000 to 60,000 retired instructions
kern_loop_slow47    The same loop with 47 trips, 341 rounds                           Loop figure, under 10
                                                                                      mispredictions per
                                                                                      thousand conditional
                                                                                      branches
kern_loop_trap30    300 visits of a 30-trip inner loop, then visits of a 40-trip      Loop figure, under 10
                    loop with an ECALL at the outer head of each, predication off,    mispredictions per
                    under the back end of kern_loop_slow40. Window from 80,000 to     thousand conditional
                    120,000 retired instructions                                      branches
kern_loop_trap40    The same with 40 trips first and 30 after                         Loop figure, under 10
                                                                                      mispredictions per
                                                                                      thousand conditional
                                                                                      branches
kern_taken          A chain of 8 jumps (1,000 passes) and a chain of 64 jumps (200    R2, bubbles per jump
                    passes), one add and one jump per block. One run measures the
                    first chain (L0 hits, bound 0) and the second (main BTB hits,
                    bound 1), each in its own window
kern_taken_mix      Chains of a compressed jump, always-taken branches of both        R2, bubbles per taken
                    lengths, a call, its return, a block with a never-taken branch    block
                    before its jump and a jump to a 32-bit target across a line end.
                    One group of nine blocks (1,000 passes, L0 hits, bound 0), then
                    eight groups (200 passes, main BTB hits, bound 1)
kern_taken_vm       The groups of kern_taken_mix in U mode under Sv39, with every     R2, bubbles per taken
                    fetch translated by an ITLB hit                                   block
kern_hammock        1,024 random words (256 new ones each pass), each with an         R4, benefit
                    if-then (6), an if-else (7, the jump and 4), an out-of-line
                    taken path (6 and 4) and a backward branch repeating a
                    4-instruction body
kern_throttle       1,000 steps of a pointer chase in the slow range whose hammock    R4, throttle protection
                    picks the next pointer on the node's flag mixed with a fresh
                    random word
kern_throttle_flip  2,450 steps of a pointer chase in a ring of 16 nodes in the       CP31, LG>N and LB>N
                    slow range, whose guard reads the node's flag and whose arms
                    each load one of the two next pointers
kern_loop_late      300 rounds of a 13-trip loop whose block also holds the round's   Loop figure, under 10
                    exit branch and a jump that never retires, entered by a 32-bit    mispredictions per
                    jump on the last halfword of a block. The back edge shares its    thousand conditional
                    bimodal set with a block whose branches fall through              branches
==================  ================================================================  =========================

kern_throttle_flip runs with epochs of 4,096 instructions (``+ctl_epoch_len=0``) and a slow-load
schedule (``doc/testbench.rst``, section Structure) that gives slow loads 20 cycles in the first
epoch pair, 3 cycles in the second and third and 20 cycles again from the fourth on. Predicated,
a step costs the flag load and then the pointer load, and predicted, the pointer load runs
beside the flag load and only a misprediction adds the second load and the redirect. Predication
of the hammock therefore costs at 20 cycles and pays at 3, and the entry moves N>LB, LB>N, N>LG
and LG>N. The run fails unless CP31 holds LG>N and LB>N (``dv/scripts/require_cover.py``).
Run with ``make sim`` and slow loads of 20 cycles throughout, the entry moves N>LB and LB>B, and
with 3 cycles throughout N>LG and LG>G.

kern_redirect_page runs with the port trace on, and ``dv/scripts/require_redirects.py`` follows
every flush to either page-end target to the first dispatch group. A sample is left out when an AXI
transfer, a walk or another flush comes first. The run fails when a group starts elsewhere or later
than 9 cycles, or when a target has fewer than 100 samples.

kern_redirect_full runs with predication off, so that its branches stay predicted, and with
slow loads of 400 cycles. The loop behind each branch uses up the free registers, rename stops
and the FTQ fills while the branch waits for its load. The FTQ monitor (``doc/testbench.rst``,
section Measurements) gives the occupancy of each redirect sample, and
``dv/scripts/require_redirect_classes.py`` fails the run unless it has at least 20 samples in
each of the classes m, s, u, rvc and line, 40 in vm and 20 with all 48 FTQ entries in use.
Every sample must meet the bound of 8 cycles, as in every other test. The last run gave 872
samples, all of 8 cycles, 79 of them with the queue full and 4 with 40 to 47 entries in use.

kern_taken_mix measures taken_bubbles in two windows like kern_taken, from 2,000 to 15,000
retired instructions (bound 0.01) and from 21,000 to 43,000 (bound 1.01). The last run gave
0.000 and 0.980. kern_taken_vm sets up its page table first, so its windows run from 4,000 to
17,000 and from 23,000 to 44,000. It gave 0.000 and 0.980 as well.

Every top-level run checks each redirect sample against the bound and prints its classes
(``doc/testbench.rst``, section Measurements). The table gives the classes summed over 219 top-level
runs of one ``make test``, every top-level run of that time except kern_loop_slow40 and kern_loop_slow47,
with the longest latency and the runs that had samples in the class. The samples of 9 cycles are all
in class page, and no back end held dispatch for 64 cycles before a flush, so class held is empty.

==================  =========  =======  ====  =============================================
Class               Samples    Longest  Runs  Most samples
==================  =========  =======  ====  =============================================
res                 251,672    9        219   pred_race, pred_btb and their variants
bred                3,056      8        217   intr_step_stepped, pred_intr_t3_stepped
m                   232,016    9        219   pred_race, pred_btb and their variants
s                   22,519     9        32    uc_remap, pred_vm and their variants
u                   193        8        13    kern_redirect_full (60), kern_taken_vm (45)
vm                  17,428     9        22    uc_remap, pred_vm and their variants
region              6,686      8        87    csr_counts_bursty, csr_counts,
                                              intr_step_stepped
rvc                 91,875     8        219   kern_throttle_pred_off, kern_throttle_pred_on,
                                              csr_counts_bursty, csr_counts
wide                159,515    8        219   pred_btb, pred_intr and their variants
line                1,872      8        77    kern_redirect, prand_9, prand_21
page                1,466      9        8     kern_redirect_page, kern_redirect,
                                              page_straddle_jump, page_straddle_cold
FTQ 0 to 39         234,383    9        219   pred_race, pred_btb and their variants
FTQ 40 to 47        11,819     9        129   kern_throttle_pred_off, kern_throttle_pred_on
FTQ full (48)       8,526      9        108   kern_throttle_pred_off, kern_throttle_pred_on,
                                              sweep_epoch64k_prand_1
==================  =========  =======  ====  =============================================

kern_loop_slow40 and kern_loop_slow47 are one program (``kern_loop_slow.S``) built with two trip
counts. The outer head lies at offset 0x240 from a 1 KiB boundary and each run retires about
65,600 instructions. The back end runs with ``+be_res_mode=random`` and ``+be_ret_mode=random``
(``doc/testbench.rst``, section Structure) and keeps ``lv_dis_ready`` high. Whenever the front
end delivers the loop faster than the back end retires it, the window and the training queue
fill. The log counts the blocks of the window that found the training queue full
(``training_queue``), because those blocks never train. kern_loop_slow40 runs on seed 7, because
on seed 1 no block of its window finds the training queue full.

kern_loop_trap30 and kern_loop_trap40 are one program (``kern_loop_trap.S``) built with the trip
count of its first phase, and run under the back end of kern_loop_slow40. The program's own
handler reads mcause, takes four branches that are never taken, steps mepc over the ECALL and
returns with MRET. The second phase starts near 38,000 retired instructions with 30 trips first
and near 50,000 with 40 first, so the window lies in the phase with a trap in every visit.
kern_loop_trap40_seed2 runs kern_loop_trap40 on seed 2.

kern_loop_late runs with the probe ``dv/scripts/late_p2_probe.sv``. The rest fetch behind the
entering jump puts fetch one cycle behind the predictor, so the loop block reaches the aligner in
its own p2 cycle with the not-taken quick direction of its back edge, and p2 takes the back edge.
``dv/scripts/require_late_p2.py`` fails the run when p2 cut fewer than 100 blocks that the
aligner took in their p2 cycle.

Micro-op cache
==============

The micro-op cache is tested by a unit testbench, by the directed programs and runs below and by
the whole program set, which runs with the cache enabled because ``CTL_UOPC_EN`` is set at reset.
The models are written from the lv_uopc Micro-op Cache Datasheet. Every program passes on the
Spike comparison, and the counter reads of every run check ``CNT_UC_HIT`` + ``CNT_UC_MISS``
against the lookups seen at the observation points.

Unit testbench
--------------

The unit testbench instantiates ``lv_uopc`` alone and plays the FTQ, the instruction cache,
``lv_pred`` and decode. Its model holds the tags and lines as the datasheet gives them, fills
them through the build port and checks in every cycle the f0 answer, the u2 redirect, the group
on ``lv_uq_*``, the order FIFO outputs and the events. The cases are listed below.

=====================  ============================================================================
Case                   Stimulus and check
=====================  ============================================================================
unit_uopc_basic        Builds and hits of one- and two-line blocks, with and without the tail flag.
                       Every delivered micro-op equals the built one at its PC
unit_uopc_set          Starts that share a set (16 live blocks for 8 ways), alternating hits and
                       builds. Victim choice, pseudo-LRU and the same-cycle write-way miss
unit_uopc_set2         As unit_uopc_set with two-line blocks (12 starts for 8 ways)
unit_uopc_range        Builds of a shorter, equal and longer range of one start. No rewrite for an
                       equal or shorter range, replacement for a longer one, part 1 written first
unit_uopc_check        Random block information against the stored records. The u2 redirect and
                       the kept micro-ops equal those of a model of ``lv_pd_check``
unit_uopc_order        Random paths at f0 with random delays on both paths. Decode groups never
                       mix sources and take segments in FIFO order, rests included
unit_uopc_fix          p2 changes in the u1 and u2 cycles of a block, applied in the queue and
                       through ``lv_uq_fix_*``, and dropped by a u2 redirect of the same block
unit_uopc_flush        Partial flushes of every age against blocks in u1, u2 and the queue, and
                       full flushes. The FIFO, the queue and the fix registers lose only younger
                       blocks, and an index reused after the mask is kept
unit_uopc_inval        FENCE.I, SFENCE.VMA and satp redirects with builds in the collector and the
                       queue and a write in the same cycle. No line is valid after them
unit_uopc_bq           Builds offered faster than they can be written and while u1 reads in every
                       cycle. Drops counted, writes only in cycles without a read
unit_uopc_qfull        Slow decode behind a run of hits. Hits wait in f0 for queue room and the
                       queue never overflows
unit_uopc_en           Enable cleared and set at random. No hit is accepted and no build written
                       while it is clear, and blocks in flight are delivered
unit_uopc_rst          Resets of 1 to 5 cycles every 100 to 1,500 cycles under traffic, with the
                       outputs low during reset and no hit before a build after it
unit_uopc_rinit        Random initial RAM contents. No hit before a build, no micro-op from an
                       unwritten row
unit_uopc_rand1,       Every kind of traffic above on two fixed seeds, with decode groups that
unit_uopc_rand2        complete several blocks
=====================  ============================================================================

Directed programs
-----------------

The programs below are in the category uc. Each runs at least three passes so that the later
passes hit.

==============  =====================================================================  ==========
Program         Covers                                                                 Label
==============  =====================================================================  ==========
uc_fencei       A loop that hits, rewritten in place and fenced with FENCE.I, then     R1, UC-3
                run again. A FENCE.I right after a fetch-path block whose build is
                in the collector or the build queue
uc_sfence       An S-mode loop at one VA, cached, remapped to a frame with other code  R1
                and fenced by address, by ASID and in full
uc_asid         Two ASIDs on one VA with different code, switched by satp writes       R1
                from S mode, each switch followed by passes that hit
uc_priv         A page executable in S mode only, run in S mode until it hits, then    R1, C4
                fetched from U mode through SRET. The fetch must fault with an
                instruction page fault
uc_straddle     Mixed RVC with 32-bit instructions across block, line and page ends,   R1, UC-2
                taken branches before the straddler in the same block, and p2
                changes of the block's end from data-dependent branches. Each block
                is reached alternately on both paths by evicting its line
uc_lengthen     Cache-path blocks whose range grows after f0 by a p1 override (L0      R1, UC-1
                taken, main BTB not taken), whose p2 result differs from p1, and
                whose predecode check reports a 32-bit instruction at the predicted
                end. Lines built with a short range and later hit with a long one
uc_thrash       Twelve and then sixteen live blocks in one set, alternating hits and   R1, UC-3
                misses in every pass
uc_pd_order     A two-line cache-path block ending in a JAL whose BTB target is        R1, UC-4
                stale after a rewrite and FENCE.I, whose predicted target is a
                block that misses and holds a JAL without a slot. u2 and f2 raise
                their redirects in one cycle
uc_pred         Type 1, 2, 3 and backward regions whose guard, body and jumper         R1, R4
                blocks hit, including guards forced in p2 and jumpers adopted in u2
uc_latency      Mispredicting branches whose targets hit, with the table write         R2, UC-5
                queues full at each resolution (a block with a changed BTB entry
                retires every cycle before it)
==============  =====================================================================  ==========

Runs
----

The runs below reuse programs with other settings.

=================  ==========  ================================================================
Run                Program     Settings and check
=================  ==========  ================================================================
uc_toggle          kern_bw16   ``CTL_UOPC_EN`` written alternately 0 and 1 every 1,000 to
                               3,000 cycles through the requester. Spike comparison, no hit
                               counted while the bit reads 0
uc_reset           kern_bw16   Reset after the 5,000th dispatch transfer, with most blocks on
                               the cache path. ``CTL_UOPC_EN`` reads 1 and every cache counter
                               0 after the reset
uc_off             every       The whole set with ``+ctl_uopc_en=0``, which gives the earlier
                   program     targets without the cache
=================  ==========  ================================================================

Targets
-------

The targets of the cache are measured as follows.

==============================================  ========================================  ========
Target                                          Measured by                               Label
==============================================  ========================================  ========
Redirect latency at most 7 cycles when the      Latency checker on every redirect whose   R2, UC-5
restart block hits, at any FTQ occupancy and    restart block hits, in kern_redirect,
with full table write queues                    kern_redirect_ftq and uc_latency
Redirect latency at most 9 cycles with the      The same programs in uc_off               R2
cache disabled
At least 90% of blocks from the cache path      CNT_UC_BLK_CACHE over the sum of          R3
after warm-up, in kern_bw16 and kern_hammock    CNT_UC_BLK_CACHE and CNT_UC_BLK_FETCH,
                                                from pass 10 to the end
kern_bw16 bandwidth with the cache no lower     Micro-ops a cycle of kern_bw16 against    R3
than without it                                 the same program in uc_off
Every earlier target                            The whole set with the cache on, and      R1 to R4
                                                uc_off
==============================================  ========================================  ========

Cover points
------------

The points below are collected in builds that contain ``lv_uopc``, from its ports and the
order FIFO, in the format of section Cover points.

=====  ==========================================================  ==============================
Point  Event                                                       Programs
=====  ==========================================================  ==============================
CP35   Lookup that hits                                            kern_bw16, every uc program
CP36   Lookup that misses                                          every uc program
CP37   Two-line block delivered                                    uc_pd_order, uc_lengthen
CP38   Hit with the tail flag set                                  uc_straddle
CP39   Drop flag on a fetch-path block                             uc_straddle
CP40   Block lengthened past its line's end, per cause (known at   uc_lengthen
       f0, p1 override)
CP41   Build dropped at a full build queue                         uc_thrash, kern_bw16
CP42   Lookup of the set and way written in the same cycle         uc_thrash
CP43   Invalidation with a build in flight, per kind (FENCE.I,     uc_fencei, uc_sfence, uc_asid
       SFENCE.VMA, satp)
CP44   Micro-op queue full                                         kern_bw16, uc_toggle
CP45   f2 and u2 predecode redirects in one cycle, per winner      uc_pd_order
CP46   p2 result applied, in de and in the queue                   uc_lengthen, uc_pred,
                                                                   uc_straddle
CP47   Switch between paths in decode, fetch to cache and cache    uc_thrash, uc_straddle
       to fetch
=====  ==========================================================  ==============================

Random programs
===============

Branch-rich profile
-------------------

``dv/gen/lv_rvgen.py --seed N --output FILE`` writes one assembly program. The same seed always
gives the same program, and seeds 1 to 200 have been seen to pass under Spike. Each program
holds an outer counted loop over 10 to 18 random segments and three levels of functions. The
segments are:

* convergent hammocks (if-then, if-else with a 16- or 32-bit jumper, and out-of-line taken
  paths that jump back), with bodies of 1 to 12 instructions and nested hammocks, on random
  data;
* inner counted loops and data-dependent backward branches bounded by a counter;
* direct calls, calls through a table, and recursion to a random depth up to 40;
* jumps through a four-entry table;
* 32-bit instructions placed across a 32-byte block or a 64-byte line end, and in half of the
  programs across a page end.

Instructions are RV64IM, RV64C and a few D operations, about a third of them compressed. Loads
read a 2 KiB random table and stores write a 2 KiB scratch area behind it. Every loop counter
sits in a register that random instructions never write, so every program ends.

Predication profile
-------------------

``lv_rvgen.py --profile pred`` writes the ``prand_<seed>`` programs. An outer loop of 120 to 200
passes runs 6 to 10 segments, and every branch reads a new word of an 8 KiB random array, a
quarter of the time from its copy in the slow range so that the branch resolves near the head
of the ROB. Each static candidate thus meets 120 or more instances. The segments are:

* type 1, type 2 (16- or 32-bit jumper) and type 3 candidates (taken path placed behind a jump
  and jumping back below the target), with bodies of 1 to 8 or 9 to 30 instructions that mix
  integer, compressed, load, store and D operations;
* bodies holding a nested candidate, or an instruction that makes the candidate unfit (a call,
  FENCE, FENCE.I, a CSR read or an AMO);
* backward branches on random data bounded by a counter;
* two forward candidates whose regions overlap without nesting;
* straight runs and 32-bit instructions across block and line ends.

Seeds 1 to 30 pass under Spike. The generator has no paging, so page faults on a false path
are left to pred_diverge_vm and pred_vm.

S mode and straddling back edges
--------------------------------

With ``--mode s`` either profile runs its body in S mode without translation. ``test_main``
enters the body through ``lv_enter``, the body ends with an ECALL whose a0 must be 0, and the
CSR read of the predication profile reads sscratch.

With ``--edges`` about three in ten segments of the main body are counted loops of 1 to 8
trips whose 32-bit back edge is halfword 15 of the block that starts at the loop head. The
head lies at a random halfword of a line behind a jump, a branch on random data just before it
jumps to the head or falls into a jump to it, and half of the loops exit with a jump over the
next block. The body is random 16- and 32-bit integer code and the counter is tp.

Without either option the output is unchanged. The names and seeds in the set are listed
below.

========================  ======================================  ======
Programs                  Options                                 Seeds
========================  ======================================  ======
``rand_s_<seed>``         ``--mode s``                            1, 2
``prand_s_<seed>``        ``--profile pred --mode s``             1, 2
``rand_edge_<seed>``      ``--edges``                             5, 6
``rand_edge_s_<seed>``    ``--edges --mode s``                    5
``prand_edge_<seed>``     ``--profile pred --edges``              2, 4
``prand_edge_s_<seed>``   ``--profile pred --edges --mode s``     4, 5
========================  ======================================  ======

Slow fills
----------

The runs rand_2_slowfill and prand_2_slowfill take their programs with fills of 100 to 150
cycles (``+l2_latency=100 +l2_jitter=50``), so that taken branches often meet a line that is
still being filled.

Cover points
============

The testbench collects the cover points below from its retire stream and its observation of the
ports. Each point lists the programs that are expected to hit it.

=====  ==========================================================  ==============================
Point  Event                                                       Programs
=====  ==========================================================  ==============================
CP1    32-bit instruction across a 32-byte boundary                straddle_m, kern_redirect,
                                                                   random
CP2    32-bit instruction across a 64-byte line                    straddle_m, kern_redirect,
                                                                   random
CP3    32-bit instruction across a 4 KiB page, M mode              straddle_m, random
CP4    32-bit instruction across a 4 KiB page, translated          vm_sv39, vm_sv48
CP5    Redirect target is a straddling instruction                 straddle_m, kern_redirect
CP6    Compressed branch or jump on the last halfword of a block   block_edge
CP7    Taken branch every eight instructions, 16 and 17 per loop   kern_bw16, kern_bw17
CP8    Return-stack overflow (depth above 32)                      call_deep, random
CP9    Mispredicted indirect call or jump                          indirect_calls, random
CP10   Flushing resolution with the FTQ full                       call_deep, hist_deep, prand
CP11   Each exception cause 0 to 15 that RV64GC can raise          trap_basic, trap_deleg,
                                                                   fetch_fault, vm_fetch_fault,
                                                                   vm_data_fault
CP12   Back-end redirect of each kind (trap, xRET, FENCE.I,        trap_basic, fence_i, vm_asid
       SFENCE.VMA, satp)
CP13   SFENCE.VMA with and without address and ASID                vm_asid
CP14   ITLB leaf at each level 0 to 3                              vm_sv39, vm_sv48
CP15   Fetch in each privilege mode                                trap_basic, vm_sv39
CP16   Instruction page fault on a path that is not retired        vm_fetch_fault
CP17   Machine software, machine timer and supervisor software     intr_soft, intr_timer
       interrupt
CP18   Hammock of each convergence type with random direction      kern_hammock, random
CP19   Backward data-dependent branch                              kern_hammock, branch_loops,
                                                                   random
CP20   FP operation in each rounding mode                          isa_fp_s, isa_fp_d
CP21   Interrupt taken between a guard and its reconvergence       intr_region
       point
CP22   Region opened, per type (1, 2, 3 and backward)              pred_types, kern_hammock,
                                                                   prand
CP23   Region closed (region status)                               pred_types, prand
CP24   Region diverged (region status)                             pred_flush, pred_vm,
                                                                   pred_fencei, pred_diverge
CP25   Diverged guard resolution (flush)                           pred_flush, pred_vm,
                                                                   pred_diverge
CP26   Interrupt taken with a body or jumper micro-op next to      pred_intr, pred_intr_t3
       retire, per type, and for type 3 per guard direction
CP27   Jumper micro-op dispatched                                  pred_types, pred_btb
CP28   False-path micro-op retired                                 every pred program
CP29   Divergence, per cause                                       pred_diverge,
                                                                   pred_diverge_vm, pred_flush,
                                                                   pred_vm, pred_fencei
CP30   Jumper adopted in f2 after a BTB miss                       kern_hammock, pred_intr
CP31   Throttle state transition                                   kern_throttle, prand,
                                                                   kern_throttle_flip
CP32   Guard dispatched while a body micro-op of a region whose    pred_flush
       guard has resolved still waits
CP33   Flush that meets a fetch in flight, per flush kind and      flush_walk, pred_vm,
       what it meets                                               pred_diverge_vm, vm_fetch_fault
CP34   Flushes in two consecutive cycles, per pair of kinds        flush_pair, indirect_calls,
                                                                   kern_redirect
CP48   Learner write that ends an open region, in the cycle after  pred_race
       its open, and with a jumper flag dropped
=====  ==========================================================  ==============================

The predication points CP22 to CP29 and CP32 are taken at the ports, CP29 with two fields from
inside the block (below). A region's type follows from its guard and the micro-ops after it: a guard
with a negative offset is backward, a first body micro-op at the guard's taken target is type 3, and
otherwise a jumper makes it type 2. CP26 follows the dispatched micro-ops to their retirement in
order and looks at the oldest one left when an interrupt redirect arrives. It counts by the region's
type and, in the keys 1N to BT, by the guard direction under which that micro-op is on the true path
(``lv_dis_path``). A false-path micro-op is never an interrupt boundary, so the oldest micro-op left
is always on the true path. For type 3, 3T means that the taken path, which is fetched first, is the
true path and the not-taken path behind it is flushed by the interrupt, and 3N means that the taken
path has retired as moves and the interrupt lands in the not-taken path.

CP29 counts the regions with a diverged status by the end rule of region marking that ended
them. E1, E2 and E3 let the micro-op that ends the region leave de, so the rules are applied in
their order to the first micro-op after the region. Its PC is the reconvergence PC (E1, reached
with a failed check or before the jumper), it is a guard (E2) or it carries a fetch fault (E3).
E4 and E5 cut the region before a group that then waits for the guard's divergence flush, so no
micro-op after the region is dispatched, and the region is told at that flush from its body. A
body that holds the body limit, or that comes within five micro-ops of it with fewer than eight
checkpoints, counts as E4. A body that holds eight checkpoints and stays more than five
micro-ops below the limit counts as E5. Any other region counts as unknown. A guard needs only
its status to issue, so the last micro-ops of a region can still be in rename when its
divergence flush arrives. Such a region also counts as unknown, more often with dispatch
backpressure.

The reconvergence PC is the one that the learner wrote for the guard's PC (``lv_conv_wr_reconv``
at ``lv_conv_wr_valid``), and the body limit is ``lv_ctl_body_max`` at the ports of region
marking, clamped to 8 to 32, plus 8. Both are sent by ``dv/harness/cover_monitor.sv``. In builds
without it the reconvergence PC is inferred from the guard and the jumper as for the region
types, which misses E1 at a descriptor that no longer fits its guard.

The ``COVER`` line also gives C3, the divergence flushes that take effect while a guard younger
than the diverged one has been dispatched and not yet flushed. Decode holds every group after a
diverged end, so a younger guard can only be dispatched in the group of the micro-op that ended
the diverged region. This needs E2, or E1 with the next guard in the same group.

The type 3 candidate of pred_vm is never confirmed. Its not-taken path returns to the guard
within the learner's window of 32, so the learner rejects it (rule W2), and CP22 counts no type
3 region in that program. Its unmapped page is therefore fetched only after an ordinary
misprediction, and the type 3 case of C4 is reached by pred_diverge_vm.

CP7 and CP21 are taken from the retire stream. CP7 counts the taken transfers that retire
exactly eight instructions after the previous one, when the taken PCs of such a run repeat with a
period of 16 or of 17 and no PC occurs twice within the period. CP21 counts the interrupts taken
while retirement stays between a forward conditional branch that fell through and its target,
with the next instruction still short of the target. The target of a branch that fell through is
decoded from the instruction word seen at dispatch.

CP10, CP18, CP30 and CP31 are taken inside the block by ``dv/harness/cover_monitor.sv``, which is
bound into the block in builds that contain ``rtl/thr/lv_thr.v``. In other builds they read
``uncollected``. CP10 counts the flushing resolutions (``lv_res_mispredict`` or
``lv_res_diverged``) at the ports of ``lv_ftq`` in cycles where the entries from the keep pointer
to the tail (``lv_keep_ptr``, ``lv_tail``) number ``LV_FTQ_N``. CP18 counts the candidates that
the learner confirms (``lv_conv_wr_valid``) by ``lv_conv_wr_type``, with a ``B`` before the type
for the backward transform. The learner is offered only branches that the critical table holds
as hard to predict, which is what makes the direction random.
CP30 counts the predecode redirects at the ports of ``lv_pred`` that adopt the jump as the jumper
(``lv_pd_valid_f2`` with ``lv_pd_jumper_f2``), in cycles without ``lv_flush_all``, because a
redirect in a flush cycle is dropped. CP31 is taken from ``lv_thr_state_q`` of the throttle. No
region opens in pred_btb, so its BTB-missed jumpers are never adopted there.

CP48 is taken in the same monitor from ``u_pred.u_rgn``. It counts the cycles in which a learner
write ends the open region of its entry on the fetch side (``lv_open_kill``), without a predecode
replay or a flush in the cycle. The keys are listed below.

=====  =========================================================================================
Key    Kill counted
=====  =========================================================================================
K      Every such kill
K1     The region was opened by the p2 block of the previous cycle (``lv_open_now``)
KJ     A jumper flag is dropped. The p2 block of that edge chose a jumper, or an FTQ entry without
       a guard flag that names the entry holds one
K1J2   K1, and the p2 block of that edge chose the jumper of a type 2 region
K1J3   The same for a type 3 region
=====  =========================================================================================

The KJ count also takes FTQ entries of older regions of the same entry whose blocks have already
gone to the aligner, because the monitor does not follow the FTQ pointers.

pred_race, pred_race_stress and pred_race_reset, and the stress run on seeds 2 to 4, counted 14 to
18 kills each, 2 to 9 of them in the cycle after the open (K1) and 5 to 11 with a dropped jumper
flag (KJ). None of them reached K1J2 or K1J3. In every K1 cycle that was traced the p2 stage held
no live block, so the jumper block of the new region was not yet in p2. In the traced KJ kills
with the jumper block in p2 at the edge of the kill, predecode redirected at the jumper 3 cycles
later without adopting it, region marking ended the region diverged 7 cycles after that, and the
guard's divergence flush followed in the next cycle.

Flushes against fetch in flight
-------------------------------

CP33 and CP34 are taken by ``dv/harness/flush_monitor.sv``, which is bound into ``lv_fe_top``
and reads the flush outputs of the FTQ, the fetch and delivery handshakes of the cache, the ITLB
answer and the AXI, walker and dispatch ports. It keeps its own list of the fetches in the cache,
from their acceptance in f0 to their take by the aligner or their flush, with the translation of
each, and the set of lines whose fills ended without an error. Replacement is not modelled, so a
line counts as present from its fill until the next FENCE.I.

Every cycle with ``lv_flush_all`` or a bit of ``lv_flush_mask`` set is counted once for each
event below that holds for a fetch it drops. A partial flush without a predecode redirect is
told from its override event flop in the next cycle. CP33 keys are the kind and the event
(``PD.hit``), and CP34 keys the kinds of two flushes in consecutive cycles (``RES>BE``).

The flush kinds are listed below.

======  ======================================================================
Kind    Flush
======  ======================================================================
BE      Back-end redirect
RES     Flushing resolution
PD      Predecode redirect
P2      p2 override (``lv_evt_rdr_p2`` in the next cycle)
P1      p1 override (``lv_evt_rdr_p1`` in the next cycle)
OT      Partial flush with neither event flop set, never seen
======  ======================================================================

The events are given below.

======  =========================================================================
Event   A fetch that the flush drops
======  =========================================================================
hit     Is in its first f1 cycle, answered by the ITLB, and every line it needs
        was filled before its array read. It would be delivered in this cycle
offer   Was offered to the aligner in the cycle before and not taken
miss    Has its translation and lacks a line, and is not a hit
fill    Needs a line whose last beat came in the flush cycle or the three before
        it, before the earliest install
walk    Has no translation while a walk is requested or outstanding
wresp   Meets the walk response in the flush cycle, or the answer after a walk
        is registered in it
wpf     As wresp, with a page fault
late    Leaves its walk outstanding, and the walk is answered after the flush
latepf  As late, with a page fault
dis     Any fetch, in a flush cycle with dispatch backpressure (``lv_dis_valid``
        without ``lv_dis_ready``)
f0      Is accepted in f0 in the flush cycle
flt     Is in its first f1 cycle with a fault that the ITLB answered without a
        walk. Its faulting block would be delivered in this cycle
take    Is taken by the aligner (``lv_al_take_f1``) in the cycle of a partial
        flush that names it. A cache that drops a masked block before it
        offers it never reaches this event
======  =========================================================================

Before flush_walk and flush_pair were written, the monitor was run with ``make sim`` on 24
programs and variants of the set: vm_fetch_fault, isa_alu, vm_sv39, vm_sv39_stress, vm_sv48,
vm_asid, vm_data_fault, kern_redirect, kern_redirect_ftq, pred_diverge_vm, pred_vm, straddle_m,
block_edge, fetch_fault, fence_i, trap_basic, branch_loops, indirect_calls, call_deep,
rand_4_bursty, rand_1_stress, rvc_mix_stress, pred_flush_stress and prand_1. The events that
they reached are given below. The events flt and take were added later and were not counted
in these runs.

=====  ====================================================  ==========================
Kind   Reached                                               Not reached
=====  ====================================================  ==========================
BE     hit, offer, miss, fill, walk, wresp (2), late,        wpf
       latepf, dis, f0
RES    hit, offer, miss, fill, walk, wresp, wpf (3, only     (none)
       pred_vm), late, latepf, dis, f0
PD     hit, miss, walk, late, latepf, dis, f0                offer, fill, wresp, wpf
P2     hit, offer (1, prand_1), miss (3, fence_i), walk,     fill, wresp, wpf
       late, latepf, dis, f0
P1     dis, f0                                               Every other event
=====  ====================================================  ==========================

All eleven pairs of CP34 that can occur were reached (RES>BE, RES>RES, PD>BE, PD>RES, P2>BE,
P2>PD, P2>RES, P1>BE, P1>PD, P1>P2 and P1>RES), P1>BE once (fence_i) and RES>BE and P2>BE at
most once in a run. The other pairs cannot occur, because each flush removes the blocks that
would raise the next. A full flush leaves only an older resolution or a back-end redirect for
the next cycle, and a partial flush leaves only flushes of older blocks.

Some of the events missed cannot occur. A block that was offered and not taken leaves f2 empty
in the next cycle, so no predecode redirect follows it. An override drops only blocks fetched
through the bypass in the two cycles before it, and a p1 override only the p0 block in f0, so no
override meets the answer of a walk, which takes longer. The event fill needs no miss of the
dropped fetch itself, only a line that was just filled for an older block, and PD.fill and
P2.fill were not reached by these runs. BE.wpf was left to flush_walk, which reaches it together
with RES.wpf.

On the RTL whose cache registers the flush mask, the whole top-level set with flush_walk,
flush_pair, the stepped runs and the control-register runs (168 runs, without the runs of
``make measure-pred`` and ``make flush-causes``) reached
every event of CP33 that the table above gives as reached, and also BE.wpf and PD.flt (flush_walk
only), RES.wpf (flush_walk and the pred_vm runs), PD.fill (166 times in 46 runs), P2.fill (38),
BE.flt (12) and PD.take and P2.take, which that cache reaches in most runs. It did not reach
RES.flt or P2.flt, for which no program is written, and reached all eleven pairs of CP34.

Control-register runs
=====================

The runs below reuse programs of the set with the control-register requester of the testbench
(``dv/unit/csr/unit.mk``). Each writes all seven control registers from ``ctl_`` plusargs, several
of them outside their legal range, sweeps the register map and then sends random requests. They
pass on the Spike comparison and on the requester's model of the register map.

================  ========  ===================================================================
Run               Program   Plusargs beyond the set-up writes and the sweep
================  ========  ===================================================================
csr_map           isa_alu   20% request rate, random writes to the control registers
csr_map_stress    rand_1    50% request rate, the stress settings of the ``_stress`` runs
csr_map_reset     isa_ldst  30% request rate, control writes, reset in cycle 400
regs_check                  No program. The register header and the RTL include files against
                            the register map
================  ========  ===================================================================

Two more runs check the counters whose events meet a flush. Their program, csr_counts, makes
4,000 turns between two coroutines, entering the one picked by a random bit through
``jalr ra, 0(t0)`` and returning through ``jalr t0, 0(ra)``. Both are swaps, and the return-stack
entry that the entry swap pops points into the alignment padding after the last return swap, so
every entry swap mispredicts. A five-instruction hammock on another random bit precedes each
swap, and epochs of 4,096 instructions let its regions open early. Neither run writes the
control registers or sweeps the map. Each reads the counters at a 40% request rate and must
pass ``dv/scripts/require_csr.py``: groups valid with ``lv_dis_ready`` high and statuses valid with
``lv_rgn_ready`` high in flush cycles must both have occurred, swaps must have been counted as
mispredicted, and DISPATCHED, MIS_RET and RGN_CLOSE must each have been read exactly after an event
had changed it.

=================  ==========  ===================================================================
Run                Program     Back-end settings
=================  ==========  ===================================================================
csr_counts         csr_counts  Dispatch never stalls, the region-status port stalls in bursts
                               (50%)
csr_counts_bursty  csr_counts  Dispatch stalls in bursts, the region-status port holds for 20
                               cycles at a time
=================  ==========  ===================================================================

Performance counters
--------------------

Every top-level run reads the counters at random through the requester, and the table gives the
check that each counter gets. A counter whose events are not visible at the ports or at a
documented observation point is only required never to go backwards. RDR_P2 and RDR_P1 are of
this kind, because an override and its place in the redirect arbitration stay inside ``lv_ftq``.
Their pulses are compared with a model in the FTQ unit testbench. The counting of every event
input, the micro-op cache events included, is checked in the ``lv_csr`` unit testbench
(``unit_csr_cnt``), which drives all 32 event inputs at random and reads every counter through the
control-register port against a model of the register map.

==========================================  =====================================================
Counters                                    Check at the top level
==========================================  =====================================================
CYCLES, DISPATCHED, RETIRED, RDR_BE,        Exact, from the events at the ports. A group or
RDR_RES, FLUSH, IC_MISS, ITLB_MISS,         status offered in a flush cycle does not transfer
STALL_BE, RGN_CLOSE, RGN_DIV, FALSE_PATH    and is not counted
MIS_COND, MIS_IND, MIS_RET                  Exact, from the mispredictions that take effect,
                                            classed by the type that the checkpoint had at its
                                            dispatch transfer. Returns and swaps count in
                                            MIS_RET
UC_HIT, UC_MISS, UC_BLK_CACHE,              Exact. Zero apart from writes while the event
UC_BLK_FETCH, UC_BUILD, UC_DROP, UC_INVAL   inputs are held at zero
STALL_PREG                                  At most the cycles in which the back end's free
                                            registers allow a stall (``doc/testbench.rst``)
FLUSH_AVOID                                 Exact, from the flush-avoided pulses of the
                                            predication-table model
FETCH, RDR_PD, RDR_P2, RDR_P1,              Never below its last read or write
IC_PREFETCH, STALL_CKPT, STALL_GTAG,
RGN_OPEN, THR_MOVE
==========================================  =====================================================

Reset runs
==========

The runs below reuse programs of the set with a reset in the middle of the program
(``doc/testbench.rst``, section Reset during a run). Each asserts the reset right after an event
on one port, so that this port, dispatch and retirement carry traffic when the reset falls. A
run passes on the Spike comparison of the restarted program and on the check of the ports named
in the table, which ``require_reset.py`` reads from the reset checker's ``RESET_TRAFFIC`` line.
Together the five runs reset the block in mid-traffic on dispatch, AXI4, the page-table walker,
resolution, retirement, the back-end redirect and the control registers. All of them run with
``+l2_backpressure=1``.

===============  ========  ==========================================  ===========================
Run              Program   Reset after                                 Ports in traffic
===============  ========  ==========================================  ===========================
isa_ldst_reset   isa_ldst  600th accepted control-register request,    Dispatch, retirement,
                           at a 30% request rate                       control registers
rvc_mix_reset    rvc_mix   40th cycle with a resolution                Dispatch, retirement,
                                                                       resolution
fence_i_reset    fence_i   Third back-end redirect                     Dispatch, retirement,
                                                                       back-end redirect
vm_sv39_reset    vm_sv39   Second accepted walk request                Dispatch, retirement,
                                                                       walker
rand_5_reset     rand_5    20th accepted AXI read address              Dispatch, retirement, AXI4
===============  ========  ==========================================  ===========================

``isa_ldst_reset`` also checks the first cycle after its reset, under the rules of the interface
chapter. The start redirect is sent and accepted in it, a control-register request is offered
and refused, and the back end holds ``lv_dis_ready`` and ``lv_rgn_ready`` high while the block
offers nothing. The reset checker holds the block to these rules after every reset of every
run, the reset at the start included.

A reset in the first 1,100 cycles after the start falls into the sweep of the useful bits that
follows every reset, while the front end fetches nothing. ``csr_map_reset`` resets in cycle 400,
inside that sweep, where only the control-register port carries traffic. The predication
programs reset in cycle 4,000 (pred_vm in cycle 30,000, pred_diverge_vm in cycle 27,000) and name
no ports.

Checker faults
==============

``make checker-faults`` runs the planted faults of the bound checkers, one short run each on the
test named in its row of ``dv/checkers/faults.tsv``. The faults, the assertion that must
catch each and the last results are listed in ``doc/testbench.rst``, section Bound checkers.

Predication cases
=================

The cases below test rules of the predication chapter. Each runs as a program (pred_vm,
pred_fencei, pred_flush, pred_indirect and pred_race in that order), which passes against
Spike.

=====  ==============================================================================================
Case   Stimulus and pass criterion
=====  ==============================================================================================
PC1    A type 1 entry is trained in one address space, then a satp write switches to a process with
       a different branch at the same PC. The region must end as diverged and retire as Spike does
PC2    The same entry is met after FENCE.I rewrites the branch at the entry's PC, with the same
       criterion
PC3    A region closes and its guard resolves while a body micro-op waits on a missing load, and a
       new guard follows at once. The new guard must get another tag, and the run must neither hang
       nor turn the waiting micro-op into a move
PC4    The not-taken path of a type 2 candidate ends in an indirect jump whose target is the
       reconvergence point. The learner must reject it, and a forced jumper mark on an indirect jump
       must end the region as diverged
PC5    A learner write reaches the entry of a region that is open on the fetch side, also in the
       cycle after the region opened and while a jumper block of the region is cleared (pred_race).
       Every instance must retire as Spike does, and the run must reach CP48 K, K1 and KJ
=====  ==============================================================================================

Predication measurements and sweeps
===================================

Four runs measure the predication targets. kern_hammock and kern_throttle_long (kern_throttle
with 12,000 steps) each run with ``+ctl_pred_en=1`` (``kern_hammock_pred_on``,
``kern_throttle_pred_on``) and with ``+ctl_pred_en=0`` (``_pred_off``), and the flushes and cycles
of their measured windows are compared by a test of its own for each target
(``dv/scripts/pred_measure.py``). A check runs once both runs of its pair have passed, so a failed
run leaves the check without a result, which counts as a failure. The check also fails when the
enabled run opens no region or the disabled run opens one, because the control field then did
not take effect, and when the bound is missed. The runs and the checks are part of ``make test``
and ``make ci``, and ``make measure-pred`` runs them alone.

=====================  ===============================  =======================================
Check                  Window (retired instructions)    Pass criterion
=====================  ===============================  =======================================
measure_pred_benefit   kern_hammock, 15,000 to the end  At least 40% fewer flushes and fewer
                                                        cycles than the disabled run
measure_throttle       kern_throttle_long, 40,000 to    Cycles at most 3% above the disabled run
                       196,000 (the hammock walk)
=====================  ===============================  =======================================

``make flush-causes`` runs the kern_hammock pair again with the port trace and a probe of the p2
guard conditions bound into the block. It traces every flush of the benefit window back to the
p2 cycle of its branch and prints the reason why that branch was not predicated, with the
flushes of each throttle epoch. It checks no target, and fails when a run failed, a log lacks
the probe or the trace, or the traced flushes differ from the count of the window.

The sweep points below run in ``make test`` and alone in ``make sweep``. Each runs kern_hammock
and prand_1 with ``+ctl_pred_en=1``, and a point passes when both match Spike and open at least
one region. Sizes are parameters of the testbench top, and control fields are plusargs that
write the raw register value after reset.

The first epoch after reset is an off epoch, so a point with epochs of 65,536 instructions needs
programs that retire more than two epochs. The epoch64k point therefore runs kern_hammock_long
(kern_hammock built with ten passes) and prand_1_x4 (seed 1 with four times its outer passes,
written by ``lv_rvgen.py --pass-scale 4``). Both retire about 150,000 instructions, which covers the
first on epoch and the pair update at its end. The tage2 and tage5 points also run prand_2 as
``sweep_tage2_prand_2`` and ``sweep_tage5_prand_2``, because with few tagged components prand_1
can open no region (with two, a known issue).

==========  =========================  =========================================
Points      Setting                    Tests
==========  =========================  =========================================
crit32,     CRIT_N = 32, 256           ``sweep_crit<n>_kern_hammock``,
crit256                                ``sweep_crit<n>_prand_1``
tage2,      TAGE_NUM = 2, 5            ``sweep_tage<n>_kern_hammock``,
tage5                                  ``sweep_tage<n>_prand_1``
body8,      ``+ctl_body_max`` = 8, 20  ``sweep_body<n>_kern_hammock``,
body20                                 ``sweep_body<n>_prand_1``
epoch4k,    ``+ctl_epoch_len`` = 0     ``sweep_epoch<n>_kern_hammock``,
epoch64k    and 4 (4,096 and 65,536    ``sweep_epoch<n>_prand_1``
            instructions)
shipped     CRIT_N = 128,              ``kern_hammock``, ``prand_1``
            TAGE_NUM = 8, body limit
            32, epochs of 16,384
==========  =========================  =========================================

The shipped point, in which predication is on from reset, has no runs of its own. The plain runs
of kern_hammock and prand_1 stand for it, and they also fail when they open no region.

Coverage
========

``make coverage`` measures the line and branch coverage of the shipped RTL (``rtl/``) and checks
the cover points above. It runs in ``make ci``. Verilator 5.052 builds the top-level testbench and
the throttle and critical-table unit testbenches with ``--coverage-line``, which places a point on
every block of statements and on each arm of every ``if``, ``case`` item and conditional operator.
Each run writes its own coverage file, ``verilator_coverage`` merges them, and
``dv/coverage/coverage.py`` gives the verdict. The rules and scripts are in ``dv/coverage/``.

Measurement
-----------

Points are merged over the instances and the parameter sets of a module, so a module is counted
once whatever file holds it. A source line counts once per module and is covered when a point that
holds it was hit, and each arm is one branch. The testbench, the checkers and the macro models are
not measured.

The target passes when every check below passes.

==============  ===================================================================================
Check           Pass criterion
==============  ===================================================================================
Lines           At least 90% of the lines of the RTL, all units together
Branches        At least 90% of the branches of the RTL, all units together
Cover points    Every point reaches its goal in ``dv/coverage/cover_points.txt``, and every point
                of the table above has a goal
Runs            Every run left its result, its coverage file and, at the top level, its ``COVER``
                line, and a run that failed is listed in ``dv/known_issues.txt``
Exclusions      Every row of ``dv/coverage/exclusions.tsv`` gives a reason and matches a point
==============  ===================================================================================

A counted point must be above zero, and a point that lists values must hold every value named in
its goal. CP11 needs causes 1 to 9, 11, 12, 13 and 15, because cause 0 cannot arise with compressed
instructions and 10 and 14 are reserved. CP20 needs the five static rounding modes, CP26 the four
types and both guard directions of type 3 (3T and 3N), CP29 the five end rules E1 to E5 and CP31
the six moves of the throttle state table.

Exclusions
----------

An exclusion names a module, the kind of point, and a pattern of the source text or the function
that holds the point, never a file or a line number. Only code that no run can reach by
construction is excluded. The rows are listed below.

=============  ================================  ================================================
Module         Points                            Reason
=============  ================================  ================================================
lv_ram_1r1w,   Functions ``shape_*`` and         Constant functions that choose the macro shape,
lv_ram_sp      ``best_shape``                    evaluated only during elaboration
lv_bpd_hist    Function ``hist_len``             Constant function of the history lengths for
                                                 ``TAGE_NUM``, evaluated only during elaboration
lv_ftq_redir   Functions ``ptr_add`` and         Functions of ``lv_ftq_ptr.vh`` that the module
               ``ptr_dist``                      includes and never calls
lv_ftq_tail    Functions ``ptr_inc`` and         Functions of ``lv_ftq_ptr.vh`` that the module
               ``ptr_add``                       includes and never calls
=============  ================================  ================================================

Test set
--------

Verilator runs the top-level tests at 3,200 to 5,200 cycles per CPU-second with coverage, against
1,500 to 4,500 for the simulator, so the whole regression would cost about 32 CPU-minutes. The CI
therefore runs the set below, which ``dv/coverage/select_tests.py`` picked from a run of the whole
set as the cheapest set that reaches every line, branch and cover-point value that the whole set
reached. Five runs written for one cover point each, pred_intr_t3_stepped for CP26,
kern_throttle_flip for CP31, flush_walk for CP33, flush_pair for CP34 and pred_race for CP48, were
added after the pick. ``make coverage COV_SET=all`` runs every top-level test except those listed in
``dv/known_issues.txt``, which leave no coverage file, and those that need an option of the
simulator or a probe (the parameter sweep points, the random start state, pf_straight and
kern_loop_late), together with the stepped runs and every throttle and critical-table unit test. A
stepped run takes its program, Spike log and plusargs from ``dv/unit/be/unit.mk``.

The CI set is given below.

===========  ==========================================================================================
Testbench    Tests
===========  ==========================================================================================
Top level    ras_hints, pred_intr, pred_btb, pred_vm, pred_edges, sweep_body8_kern_hammock,
             sweep_epoch4k_kern_hammock, rand_15, pred_fencei, call_deep, rand_4_bursty, kern_bw17,
             kern_bw16, vm_fetch_fault, isa_fp_s, vm_asid, intr_soft, vm_sv48, vm_data_fault,
             rand_12, trap_basic, rvc_mix_stress, fetch_fault, intr_timer, fence_i, isa_ldst,
             isa_amo, pred_diverge, pred_diverge_vm, straddle_br, pred_straddle,
             pred_straddle_stress, pred_straddle_reset, pred_vm_reset, pred_intr_t3_stepped,
             kern_throttle_flip, flush_walk, flush_pair, pred_race
Unit         unit_thr_lowipc, unit_thr_rand1
===========  ==========================================================================================

pred_diverge and pred_diverge_vm were added to the picked set, which did not reach every end
rule of CP29, and the straddle programs and pred_vm_reset, so that the rest fetch of a taken
straddling branch and the training queue after a reset inside a loop are measured by the programs
written for them. The set must be picked again when tests or the RTL change much. The
critical-table unit tests pass in Verilator but reach nothing that the top level misses, so they
run only with ``COV_SET=all``.

Results
-------

The figures below were measured by ``make coverage`` on the CI set of the current RTL, after six
exclusion rows that remove 73 line points and 16 branch points.

========  ==================  ==============  ==========  ==============  ==========
Unit      Modules             Lines           Lines (%)   Branches        Branches (%)
========  ==================  ==============  ==========  ==============  ==========
align     6                   597 of 602      99.2        189 of 194      97.4
bpd       7                   489 of 495      98.8        159 of 162      98.1
btb       4                   255 of 261      97.7        88 of 88        100.0
common    2                   29 of 29        100.0       20 of 20        100.0
conv      1                   171 of 175      97.7        49 of 50        98.0
crit      1                   69 of 69        100.0       30 of 30        100.0
csr       3                   156 of 159      98.1        20 of 20        100.0
dec       4                   649 of 662      98.0        157 of 162      96.9
ftq       12                  767 of 777      98.7        301 of 304      99.0
icache    5                   343 of 345      99.4        166 of 168      98.8
itlb      2                   147 of 153      96.1        37 of 40        92.5
pred      6                   500 of 503      99.4        171 of 180      95.0
ren       10                  354 of 354      100.0       84 of 84        100.0
thr       1                   122 of 122      100.0       42 of 42        100.0
Total     64                  4,648 of 4,706  98.8        1,513 of 1,544  98.0
========  ==================  ==============  ==========  ==============  ==========

Every unit is above 90%. Three modules have a group of branches under 90%, listed below.

=============  ==========================  ====================================================
Module         Reached                     Reason
=============  ==========================  ====================================================
lv_ftq_pd      Lines 10 of 14              Placement of the ending instruction of a predecode
               Branches 7 of 8             redirect in the second slot. In the CI set, every
                                           redirect behind a kept slot found both slots in
                                           use. The four lines missed are that arm
lv_itlb_array  Branches 10 of 12           Replacement by the fill pointer when all 64 entries
                                           are valid. No program touches more than 64 pages
                                           between two fences
lv_pred_table  Branches 38 of 44           Allocation into a full table (low-confidence entry,
                                           then the replacement pointer). No run trains more
                                           than 32 candidates
=============  ==========================  ====================================================

The 35 cover points that the shipped build can reach (CP1 to CP34 and CP48) reach their goals.
The points of the micro-op cache, CP35 to CP47, have goals in ``dv/coverage/cover_points.txt``
and stand in ``dv/known_issues.txt`` as not collected, because the cache is not yet in the
shipped build. The target fails when a point misses a value that the list does not name, or is
not collected without a line that names it so.

CP26 reaches type 3 in pred_intr_t3_stepped only (35 interrupts under 3T and 22 under 3N), and
types 1, 2 and backward in pred_intr. CP31 reaches LB>N in kern_throttle_flip only, once, and
LG>N there and in pred_diverge.

CP10 is reached by call_deep, hist_deep, kern_hammock, kern_throttle, kern_redirect_full and
most prand programs, but not by kern_redirect_ftq, whose FTQ never holds 48 entries at a flushing
resolution.

CPU cost
--------

On a loaded eight-core machine the Verilator build of the top-level testbench took 6.4 CPU-minutes
with ``-O1``, against 13.3 with ``-O2``, whose model runs only about 10% faster, so the build uses
``-O1``. The CPU time of ``coverage`` in ``make ci`` is given in Livingston-FE Top-Level Testbench,
section Cost.

Not covered
===========

Outside the stepped runs, interrupts arrive only after a CSR write or, in the sync programs, at
Spike's batch ends, so the place inside a predicated region where C5 is hit follows from Spike's
batch length and the path lengths, and is not chosen exactly by the program. Reset under traffic and
AXI or walker errors are stimulus of the testbench, not of these programs. The random programs have
no paging, so a page fault on a false path is only in pred_diverge_vm, pred_vm and vm_fetch_fault.
