=================
Unit Testbenches
=================

.. sectnum::

Design
======

``lv_icache`` and ``lv_ftq`` have testbenches of their own in ``dv/unit/icache`` and
``dv/unit/ftq``. Each is a SystemVerilog module ``tb`` that instantiates the unit alone, plays
every unit around it and checks the outputs in every cycle against a reference model. The models
are written from the unit datasheets, the microarchitecture and the interface specification,
never from the RTL. Where the RTL and these documents disagree, the documents decide.

Stimulus comes from a xorshift generator seeded by ``+seed``, so the simulator and Verilator
run the same cycles for a seed, and a failing case can be replayed in either. A run ends with a
line of cover counts and a verdict line, ``PASS <test>`` or ``FAIL <test>: <reason>``. Each mode
has a list of required cover points, and a point that is not reached fails the run. A crash, a
time-out (``UNIT_TIMEOUT``, 300 s) or a missing verdict also fails.

The make targets are listed below. Results go to ``$(TEST_OUT)/<test>/result`` with the log
``sim.log`` beside it.

=====================  ====================================================================
Target                 Action
=====================  ====================================================================
``unit-icache``        The six cache tests in the simulator
``unit-ftq``           The six FTQ tests in the simulator
``unit-icache-cov``    The cache tests in Verilator with line coverage (``build/unit/vl_icache``)
``unit-ftq-cov``       The FTQ tests in Verilator with line coverage (``build/unit/vl_ftq``)
``unit-loop``          The five loop predictor tests in the simulator
``unit-uopc``          The micro-op cache tests in the simulator
``unit-uopc-cov``      The micro-op cache tests in Verilator with line coverage
                       (``build/unit/vl_uopc``)
``test``               Every unit and top-level test, with the known-issue summary
=====================  ====================================================================

Both testbenches take ``+mode``, ``+seed``, ``+cycles`` and ``+trace=1``, which prints the ports
in every cycle (and, for the FTQ, the p2 block and its prediction) for a failing case. A run
stops after 200 errors, and its verdict line names the first.

Instruction cache testbench
===========================

Models
------

The testbench holds the following models around ``lv_icache``.

=================  =============================================================================
Model              Behaviour
=================  =============================================================================
Memory             Every byte is a hash of its physical address and a generation number, which
                   moves on at every FENCE.I, so a stale line never matches by chance
Page pool          24 virtual pages on random VPNs and PPNs. Pages 1 and 3 are synonyms in the
                   two sets of VA bit 12, pages 4 and 5 synonyms in one set. Page 22 gives an
                   instruction page fault and page 23 an access fault
ITLB               Answers in f1 as the ITLB datasheet gives (Lookup). A demand miss walks for 2
                   to 24 cycles, a probe miss gets the miss answer, a fault comes at once or
                   after a walk. Kill and new requests follow the datasheet. Resident pages are
                   evicted at random
AXI slave          Random ``arready``, 4 to 40 cycles of latency (20 to 120 in ``s2``), each beat
                   drawn from any ready burst so bursts interleave and complete out of order,
                   gaps in R. Data is taken at AR acceptance. Lines chosen by a hash (25 or 60
                   per thousand) answer SLVERR or DECERR on a random beat of every burst.
                   Directed cases add one-shot and persistent errors on named lines and can
                   hold a burst's beats until a chosen cycle. The slave resets with the block
FTQ and aligner    Fetches continue sequentially (60 %) or jump within the phase's working set
                   (3 pages of 8 lines, 8 pages, or all 24 pages), one in twelve near a page
                   end. Indices run in order modulo 48 and are reused after a partial flush.
                   Idle runs let probes in. The aligner stalls at random and for up to 30 cycles
=================  =============================================================================

Flushes are drawn at random. ``lv_flush_all`` comes with FENCE.I one time in four. A flush mask
covers the younger end of the fetches in flight, from a random position, plus up to two indices
that are not in flight. No flush falls in the two cycles after another.

Checks
------

The reference model keeps the accepted fetches in order and drops those that a flush removes in
the cycle of acceptance or later. A block that the flush mask names can still be taken in the
cycle of the mask. The model checks it as a delivery and then drops it, as the aligner does.
The checks are listed below.

==============================================================  ================================
Check                                                           Rule
==============================================================  ================================
Every delivered block is the oldest expected fetch (PC and      Fetch pipeline, Flush
index), and nothing flushed is delivered
Bytes 0 to *n* - 1 equal memory at PC + *i* of the current      Faults
generation, *n* ending at the page end or at the first
faulting halfword
Fault code and first faulting halfword                          Faults
A fetch that waits more than 4,000 cycles (300 in mode          Fetch pipeline
``err``), or one not accepted for as long, fails the run
Every AR address is a line allowed by an ITLB answer            Fetch pipeline
No line is in two live fill buffers of one VA set (a buffer     Misses and fill buffers, Flush,
is cancelled by a FENCE.I in or after the cycle in which its    FENCE.I and reset
request was first on ``arvalid``)
A fetch offered from the first cycle after reset is taken in    Fetch pipeline, interface Clock
the second                                                      and reset
==============================================================  ================================

The bound checker ``lv_icache_chk`` holds these concurrent assertions.

====================  ==================================================================
Assertion             Rule
====================  ==================================================================
a_reset_quiet         AXI valid and ready, both ready outputs, f1 valid and the ITLB
                      request low while ``rst_n`` is low
a_reset_first         Both ready outputs low in the first cycle after reset
a_known_ctrl          Control outputs never unknown out of reset
a_ar_shape            ``arlen`` 3, ``arsize`` 4, INCR, ``arprot`` 100, 64-byte aligned
a_ar_hold             ``arvalid`` and the address held until ``arready``
a_ar_one_per_id       No AR on an ID with a burst outstanding
a_r_known_id          No R beat on an idle ID (checks the slave model)
a_rready_duty         ``rready`` low for at most one cycle in four
a_f1_hold             An offered block stays unchanged until taken or flushed
a_f1_no_flushed       No block offered with ``lv_flush_all`` or in the cycle after a flush
                      mask that names it
a_tlb_req_*           Every accepted fetch or probe, and nothing else, goes to the ITLB
a_flush_slot1         A fetch in the first cycle after ``lv_flush_all`` is accepted
a_flush_slot2         A fetch in the second cycle is accepted when the first fetch has
                      its ITLB answer (no install in the two cycles after the flush)
a_probe_alone         No probe is looked up in the cycle of a head lookup
a_ppn_held            A head lookup compares with its kept ITLB answer exactly when it
                      holds one
====================  ==================================================================

Directed cases
--------------

Mode ``dir`` keeps translations resident and every line clean unless a case names it. It runs a
miss followed by hits, a line-crossing block, both translation faults, a probe that misses in
the ITLB (no burst may follow), a demand miss held in f1 and flushed by ``lv_flush_all`` (its
line must then hit), a held miss flushed by the mask with its index reused, six probes and a
block across two lines (all eight buffers busy) followed by three probes that wait for free
buffers, a failed probe fill (the demand fetch must send a new
burst), a failed demand fill on the first and on the second line of a block, and FENCE.I with
five fills in flight followed by fetches of the same lines and of a synonym, which must return
the new memory generation.

Mode ``err`` sweeps the timing of a failed demand fill against lookups of the same line. Every
case uses a fresh line whose burst answers SLVERR or DECERR on one beat, either once or on every
burst. The slave holds the beats and then returns all four back to back, timed so that the f1
lookup of a probe fetch falls from 8 cycles before to 8 cycles after the last beat. Three kinds
of case are run for both error types, each at all 17 offsets:

* A demand miss held on the line, with a second fetch of the line.
* A demand miss dropped by ``lv_flush_all``, with a refetch of the line.
* A block from a resident line into the failing line, whose burst was started by a probe or
  by a flushed demand miss.

For this mode the reference tracks the end of every burst. A lookup waits for the first burst
of its line that has not ended before the lookup cycle, so a lookup in the cycle of the last
beat still takes the fault, and that burst decides whether the line faults. A fetch accepted
in f0 with f1 empty is looked up in the next cycle. A fetch accepted behind another is looked
up no earlier than the cycle after that one is delivered.

Tests
-----

The tests below run from ``dv/unit/icache/unit.mk``.

=====================  =====  ====  =======  ================================================
Test                   Mode   Seed  Cycles   Content
=====================  =====  ====  =======  ================================================
unit_icache_s1         s1     1     100,000  Random traffic, moderate latency and errors
unit_icache_s2         s2     2     100,000  Long latency, heavy backpressure, many probes
                                             and flushes, 60 error lines per thousand
unit_icache_dir        dir    3     1,600    Directed cases above
unit_icache_rst        rst    4     60,000   Resets of 1 to 5 cycles every 100 to 1,500
                                             cycles under traffic, a fetch presented in the
                                             first cycle after each
unit_icache_rinit      rinit  5     30,000   Random start state of the cache, no probes
unit_icache_err        err    6     5,000    Error timing sweep above
=====================  =====  ====  =======  ================================================

Cover points
------------

Every mode needs hits, demand misses, line-crossing blocks, ITLB walks and faults, and aligner
backpressure. The random modes also need blocks at a page end, out-of-order completion, interleaved
beats, R gaps, AR backpressure, an AXI error on a demand fetch, a flush mask on the oldest fetch and
a block taken in the cycle of the mask that names it. ``s1`` and ``s2`` add errors on the second
line and on probes, FENCE.I with fills in flight and the refetch of those lines, and flushes of both
kinds with a miss held. ``s2`` and ``dir`` need all eight buffers busy, ``s1`` and ``dir`` a probe
that misses in the ITLB, ``rst`` a reset with bursts and fetches outstanding.

``err`` has a list of its own. It needs every kind, error type and offset of its sweep, a one-shot
error taken by a lookup in the cycle of the last beat, and an error on the second line. The held
miss cannot reach an offset of 2 cycles, because the replay of the head takes the f0 slot in the
cycle after the last beat.

FTQ testbench
=============

Models
------

``lv_ftq`` is tested without ``lv_bpd`` and ``lv_btb``, whose roles the testbench plays.

===============  ==================================================================================
Model            Behaviour
===============  ==================================================================================
Main BTB         Slots, types, lengths and targets are a hash of the block PC. Some descriptors
                 need cleaning (type NONE, slot 1 not above slot 0, offset past the end). Targets
                 come from a pool of 64 block starts, one in eight in the last 32 bytes of a page
                 and one in sixteen at its last halfword
L0 BTB           Combinational on ``lv_bp_pc_p0``. Hits on three quarters of BTB hits with its
                 own taken flags, and one time in sixteen with a wrong target
Direction        ``lv_bpd_taken_p1`` follows the L0 flags 70 % of the time. ``lv_bpd_taken_p2``
                 flips each p1 bit with 15 % probability
History          Each speculative and committed state (bits, length, path) is kept in the
                 testbench and handed to the FTQ as a token, an index with a check word, in
                 ``lv_bpd_hist_p2``. p2 updates, repairs and restores are applied to it. A repair
                 naming a token that was never handed out fails
Return stack     Kept as stacks in the same way, with ``lv_ras_top_p2`` from the current stack
Steals           Random, never in the two cycles after a full flush
Cache            Random ``lv_fetch_ready_f0`` and ``lv_pf_ready``
Aligner          Takes the oldest fetched block at the earliest in the cycle after its fetch,
                 and sends predecode redirects (random offset, length, type and target) for
                 a block it took in the previous cycle, never for a block in its p2 cycle
Rename           Three cycles after f2, up to six micro-ops a group with at most one checkpoint,
                 16 checkpoints, at most 320 micro-ops in the back end, training-queue tail with
                 room taken from ``lv_tq_head``. A block renamed while the training queue is
                 full gets no entry
Back end         Resolves checkpointed micro-ops two or more cycles after dispatch in random
                 order, two a cycle ordered by age, with mispredictions and divergence. Retires
                 in order up to six a cycle, with 3 % of the non-branches and of the conditional
                 branches that are not guards on a false path. In about one run of blocks
                 without an entry in three, every branch of the run retires on a false path.
                 Back-end redirects at random and always in the first cycle after reset
Training         ``lv_btb_upd_ready`` and ``lv_bpd_upd_ready`` are high 80 % of the time
Phases           Runs of normal traffic of 1,000 to 3,000 cycles alternate with a stall phase,
                 chosen at random from the three below
Retire stall     No retirement for 150 to 300 cycles, which fills the training queue
Training stall   Both update readies high 10 % of the time for 300 to 600 cycles, which keeps
                 the training queue full
Rename stall     No rename for 60 to 150 cycles, which fills the FTQ, then six micro-ops a
                 cycle for up to 100 cycles until the FTQ has drained. Copies queue up during
                 the burst, so a flushing resolution drops some of them
===============  ==================================================================================

The reference model holds the entries with their start PC, prediction, shifted flags and
checkpoint tokens, the head, tail and fetch pointers, the p1 and p2 blocks and the branch
snapshot table. It predicts each stage with the rules of the FTQ datasheet (Prediction), picks
the winning redirect and applies its effect on the entries and pointers.

The training side of the model follows the training queue and the copy queue. A pair pushed
at rename is copied in a later cycle, one pair a cycle, and a full flush drops every pair still
queued, which marks its entry as dropped. The lost flag is predicted as the FTQ datasheet gives
it (Training, Lost branches). Each entry records the causes that were waiting when its block
ended, and an entry without a direction update hands its causes, and for a dropped copy with a
conditional slot its own loss, on to the next entry. A back-end redirect adds its cause to the
first entry loaded after it.

Checks
------

Every check below runs in every cycle unless the table says otherwise.

==========================================================  ======================================
Check                                                       Rule
==========================================================  ======================================
The PC of every p0 block equals the model's next PC         Prediction, Redirects
(stage predictions, overrides, priority, targets)
No p0 block before the first back-end redirect, in a        Design, Pipeline protocol
steal cycle or with 48 entries live
p0 block and fetch bypass in the cycle after a full flush   Fetch and prefetch, Redirects
Flush outputs, including the partial mask from the head to  Flush outputs
the redirecting entry
p2 history shift, bits and path, return-stack push, pop     History update
and address
Repair in the cycle after a predecode or resolution         Repair, Branch snapshot table
redirect, absent otherwise and after a back-end redirect
in that cycle. The restored state plus the shift must
equal the checkpoint of the block (or of the snapshot)
plus the replayed older bits and the resolved bit
Committed history and return-stack outputs, and both        Committed copies
restores equal to ``lv_bred_valid``
Fetch request: the oldest waiting entry, or the p0 block    Fetch and prefetch
with the tail index when none waits
Block information at every take, with the p1 rewrite of     Block information
the same cycle
Each probe is the first or next line of a queued block,     Fetch and prefetch
and none is offered in a full-flush cycle or the two after
Training-queue head never passes an entry whose block has   Training
not retired or the tail, is 0 after a back-end redirect
and is not stuck on a ready entry for 600 cycles
Each direction update equals the retired conditional slots  Training, Updates
and the start PC of the next trained entry whose copy
landed and which has a true-path conditional slot
``lv_bpd_upd_lost`` of each direction update is set         Training, Lost branches
exactly when one of these came after the previous
direction update: a true-path conditional branch with a
slot retired without an entry, an entry whose copy was
dropped was read with a conditional slot, or a back-end
redirect was taken
p2 change sent to the aligner for exactly the overrides of  Overrides
fetched blocks that are not refetched, with the model's
new end, direction and target
Every valid output low while ``rst_n`` is low               Reset
``lv_evt_rdr_p2`` and ``lv_evt_rdr_p1`` high exactly in     Ports, csr datasheet (Events)
the cycle after the model's winner is a p2 or a p1
override, and low while ``rst_n`` is low
==========================================================  ======================================

Tests
-----

The tests below run from ``dv/unit/ftq/unit.mk``.

=================  =====  ====  =======  ===========================================================
Test               Mode   Seed  Cycles   Content
=================  =====  ====  =======  ===========================================================
unit_ftq_s1        s1     1     60,000   Mixed traffic
unit_ftq_full      full   2     150,000  Slow rename, so the FTQ stays full
unit_ftq_redir     redir  3     60,000   Frequent predecode redirects, mispredictions, divergence
                                         and back-end redirects, two flushing resolutions a cycle
unit_ftq_rst       rst    4     40,000   Resets of 1 to 4 cycles every 200 to 3,000 cycles
unit_ftq_rinit     s1     5     30,000   Random start state of the FTQ
unit_ftq_guard     guard  6     60,000   Redirect traffic as in redir, with random guard flags in p2
                                         and guard roles at rename and retirement
=================  =====  ====  =======  ===========================================================

Cover points
------------

Every mode needs p1 and p2 overrides, predecode redirects, flushing resolutions, back-end
redirects, repairs from an entry checkpoint and from a snapshot, block information with a p1
rewrite, training-queue head moves, direction updates, events of both overrides, p2 changes of
fetched blocks sent to the aligner, a fetched block ended not taken at its p1 slot, a first
block after a full flush changed by p2 and a second fetch of the rest of a block with a taken
straddling slot. The model expects that second fetch right after the block, by the rules of the
FTQ datasheet, and its aligner takes no rest. Modes other than ``full`` need a resolution repair
that replays an older slot. ``full`` and ``redir`` need a second block changed by p2 after a
redirect to the last halfword of a page.
``full`` needs cycles with 48 live entries.
``redir`` needs two flushing resolutions in one cycle, a flushing resolution in slot 1, a
back-end redirect with a resolution and a predecode redirect under a resolution.
``guard`` needs a guard slot removed from a p2 shift and from a p2 path update, a resolution
repair of a guard, resolution and predecode repairs past a guard slot and a retiring guard
removed from the committed history.

Every mode also needs a conditional branch retired on a false path, a lost branch retired
without an entry, a run of blocks without an entry whose branches all retired on a false path
and set no flag, an entry read with a dropped copy and a conditional slot, a direction update
flagged for each of the three causes and a direction update not flagged. A run prints these
counts in two ``cover`` lines, and the following table gives them for the tests of
``dv/unit/ftq/unit.mk`` by mode. Several causes can flag the same update, so fewer updates are
flagged than causes occur.

===========================================  ======  ======  ======  ======  ======  ======
Count                                        s1      full    redir   rst     rinit   guard
===========================================  ======  ======  ======  ======  ======  ======
Blocks renamed without an entry              567     150     64      557     261     213
Lost branches retired without an entry       149     21      5       85      34      55
Entries read with a dropped copy and a slot  38      64      9       11      6       9
Back-end redirects                           126     162     590     123     61      123
Updates flagged by a lost retirement         16      6       2       14      1       18
Updates flagged by a dropped copy            13      40      7       3       4       7
Updates flagged by a back-end redirect       122     154     470     95      57      114
Updates not flagged                          9,259   13,162  4,649   5,832   4,907   5,904
===========================================  ======  ======  ======  ======  ======  ======

Decode and rename testbench
===========================

Models
------

``dv/unit/ren/tb_ren.sv`` instantiates ``lv_dec`` and ``lv_ren`` joined by the decoded-group
interface, as in the top level, and plays the instruction buffer, the FTQ and the back end. The
bound checker ``lv_ren_chk`` is compiled in. Stimulus is drawn with ``$urandom`` from ``+seed``,
so the simulator and Verilator run different cycles for one seed.

The models around the two units are listed below.

==================  ===============================================================================
Model               Behaviour
==================  ===============================================================================
Instruction buffer  A stream of 32-bit words of 60 forms: RV64I, M, A, Zicsr, F and D arithmetic,
                    loads and stores, conditional branches, JAL and JALR with and without link
                    registers, system instructions, fences and four illegal patterns. Registers
                    are drawn from x0 to x7 and f0 to f7 six times in ten, so dependencies are
                    frequent. One word in four is marked compressed, five in a thousand carry a
                    fetch fault. A block ends after every predicted-taken jump or branch and at
                    random, and the FTQ index moves on with each block. The offered group only
                    grows until decode takes it, holds at most one conditional branch or JALR,
                    and is dropped by a flush
Back end            Holds up to 512 micro-ops and drives ``lv_dis_ready`` from its own state only.
                    It resolves checkpointed micro-ops from the cycle after their transfer in
                    random order, up to two a cycle with the older in slot 0, sometimes both
                    mispredicted. It retires in order up to six a cycle, a checkpointed micro-op
                    only after its resolution cycle, and copies the dispatched fields onto the
                    retirement port. Back-end redirects come at random, also with retirements and
                    resolutions in the same cycle
FTQ                 Drives the flush outputs as the FTQ datasheet gives them. The training-queue
                    head moves one entry at a time, after a random delay, once the block end of an
                    entry (or a micro-op whose resolution flushed) has retired, and returns to 0
                    on a back-end redirect
==================  ===============================================================================

The reference model is written from the decode and rename datasheets and the interface
specification. It keeps both RATs and retirement RATs, the free lists in their documented order
with the committed heads, the checkpoint pool, the training-queue tail, and the dispatched
micro-ops with their new and old mappings and the list heads and tail after each. A flushing
resolution undoes every younger micro-op, and a back-end redirect copies the retirement RATs and
moves each head to its committed head.

Checks
------

The checks below run on every dispatch transfer, every group leaving decode and every cycle. The
Rule column names the datasheet (Decode, Rename or the interface specification) and its section.

=======================================  ==========================================================
Rule                                     Check
=======================================  ==========================================================
Decode, Design                           Each dispatched micro-op is the next one taken by decode,
                                         with PC, word, compressed flag, block end, prediction,
                                         branch slot and fetch fault unchanged, and role 0
Decode, Micro-op fields                  fu, op, imm, use_imm and control-flow type of every
                                         generated form
Decode, Illegal instructions and faults  Fault and tval of faulting and illegal words, which have
                                         no operand, no destination and no checkpoint
Rename, Renaming rules                   Each source is valid exactly when the form reads it (never
                                         x0) and names the latest mapping of its logical register,
                                         also when the producer is earlier in the same group or in
                                         the previous group. Unused operands and a missing
                                         destination are all zero
Rename, Reset state                      The new destination is the register at the head of its
                                         class list and is free, and the old mapping is the model's
                                         mapping. Integer x0 is never renamed and integer register
                                         0 never allocated. After reset every logical register *i*
                                         maps to register *i* and both lists restart at 32
Decode, Checkpoint pool                  A checkpoint is held exactly by conditional branches and
                                         JALR forms. The index leaving decode is the lowest free
                                         one, is not held by an older micro-op, and is the one
                                         dispatched and reported. A group holds at most one
Rename, Training-queue assignment        A block start gets the tail entry exactly when tail minus
                                         ``lv_tq_head`` of its report cycle is below 64. Every
                                         micro-op carries the entry of its block
Rename, Report to the FTQ                One ``lv_r2_*`` report per transferred micro-op, in order,
                                         no later than the transfer, none in a flush cycle, at most
                                         two groups ahead, with the fields of the micro-op
Interface, Dispatch port                 Slots contiguous from slot 0, a group unchanged until its
                                         transfer or a flush, nothing offered while ``rst_n`` is
                                         low
Rename, Stall summary                    The oldest waiting group leaves rename within 12 cycles
                                         once the model holds enough free registers of each class
                                         and a free checkpoint for it
Rename, Renaming rules                   After every flush each physical register is free, mapped
                                         or the old mapping of an in-flight micro-op, exactly once
Rename, Stall summary                    ``lv_evt_stall_preg`` is high exactly in the cycles in
                                         which the model places a group in r2 with the skid entry
                                         free, no flush, and fewer free registers of a class than
                                         the group needs. Free counts are the model's lists less
                                         the groups renamed and not yet dispatched
=======================================  ==========================================================

A lost register shows as a stall that the progress check catches once the lists run low, and a
duplicated one as a destination that is not free.

Tests
-----

The tests below run from ``dv/unit/ren/unit.mk`` (target ``unit-ren``). ``unit-ren-cov`` runs
the same tests except ``rinit`` in Verilator with line coverage (``build/unit_ren/verilator``).

===============  =====  ====  ======  ===============================================================
Test             Mode   Seed  Cycles  Content
===============  =====  ====  ======  ===============================================================
unit_ren_s1      s1     1     40,000  Mixed integer and FP traffic, flushes of both kinds
unit_ren_s2      s2     2     40,000  Phases of 600 cycles without retirement, without resolution
                                      and FP-heavy without retirement, so integer registers, FP
                                      registers, checkpoints and training-queue entries run out
unit_ren_bp      bp     3     30,000  Dispatch ready 35 %, frequent mispredictions and redirects
unit_ren_rst     rst    4     30,000  Resets of 1 to 4 cycles every 600 to 1,800 cycles under
                                      traffic, with a group offered in the first cycle after each
unit_ren_rinit   s1     5     20,000  Random start state of every flop in ``lv_dec`` and ``lv_ren``
unit_ren_tq      tq     6     30,000  Short blocks and a slow head, so the queue stays at its limit
===============  =====  ====  ======  ===============================================================

``+trace`` (or ``+trace_from`` and ``+trace_to``) prints the ports in every cycle.
``+r2_at_transfer`` demands the ``lv_r2_*`` report in the transfer cycle, as the FTQ datasheet
and the microarchitecture word it, instead of in the rename cycle.

Cover points
------------

Every mode needs dependencies inside a group and on the previous group, two writers of one register
in a group, two retirements of one register in a cycle, a flushing resolution of a JALR with a
destination, two flushing resolutions in a cycle and back-end redirects. ``s2`` needs integer, FP
and checkpoint shortage, a full training queue and a free-register stall. ``rst`` needs a reset
under traffic and a group taken in the first cycle after it. The counts of a run also show six-wide
groups, six retirements in a cycle, dispatch backpressure, redirects with retirements and with
resolutions, and block starts that fill the queue after an earlier start of the same group.

Results
-------

The six tests pass in the simulator, and the five of ``unit-ren-cov`` pass in Verilator. Modes
``s1``, ``s2``, ``rst``, ``bp`` and ``tq`` also passed at 40,000 cycles on seeds 31 to 36. In
Verilator the five tests reach every line of ``rtl/ren`` and 294 of its 297 branches, and 369 of
387 lines and 85 of 91 branches of ``rtl/dec``. With ``+r2_at_transfer`` every test fails, because
the report comes in the rename cycle, as the rename datasheet specifies.

To gauge the checks, one-line faults were applied blind to copies of the RTL (an operator or a
constant changed on a random line) and modes ``s1``, ``s2``, ``tq`` and ``rst`` rerun for 6,000
cycles without the bound checker. 12 of 16 rename faults and 12 of 12 decode faults were caught.
The four survivors are not analysed, and these runs are not part of the suite.

Limitations
-----------

``lv_dis_ckpt`` of a slot without a checkpoint, the restore timing inside rename and the
instruction forms that are not generated (other rounding modes and formats, most illegal
encodings) are not checked. Guards, bodies and jumpers do not occur, so only their zero fields
are checked. ``lv_ib_ready`` is high in reset, because the decode register is empty, and the
testbench accepts that on this internal port. The random start state runs only in the simulator.

Critical-table testbench
========================

``dv/unit/crit/tb_crit.sv`` drives three instances of ``lv_crit`` (32, 128 and 256 entries) with
the same resolutions and retirements, each with its own learner stub, and compares every entry,
the hold register, the offer and the window counter with a model of the critical-table chapter
after every clock edge. The resolution PCs come from a pool of 16 (4 in mode ``hot``) whose index
and tag bits collide in every size. Slot fields, back-end redirects and the window code are
drawn at random. A learner stub takes an offer one time in three and answers 4 to 59 cycles
later with a random verdict. Each size must reach a hit, an allocation, a replacement, a utility
decrement, a counted slot 1, a dropped resolution on a held entry, an offer, both verdicts, a
window clear and a saturation while the hold register is busy.

Throttle testbench
==================

``dv/unit/thr/tb_thr.sv`` drives ``lv_thr`` and compares every state, involvement counter, allow
bit, the move count, the phase, the epoch counters, the saved counts and the pair count with a
model of the throttle chapter after every clock edge. A bound assertion forbids any step from
NEUTRAL to a final state. The modes are listed below.

=======  ==================================================================================
Mode     Stimulus and required outcome
=======  ==================================================================================
fsm      Eight-pair reset period with the verdicts bad, good, good, bad, bad, none, good and
         the reset. One group of entries takes part in the bad pairs, one in the good pairs,
         one in every pair and one in none. Every step of the state table must occur
lowipc   16K epochs, one micro-op every 10 to 80 cycles. A saturated on epoch against an
         unsaturated off epoch, two saturated epochs and a gain must occur
reset    Reset period of four pairs. Two resets must return moved entries to NEUTRAL
rand     Random retirement rates, involvement, new entries and control fields
=======  ==================================================================================

Both testbenches draw from their own xorshift64 generator seeded by ``+seed``, so a seed gives
the same stimulus in the simulator and in Verilator, and both stop after ten errors. In the hot mode
two of the four hot PCs share an index in every table size, so entries are replaced whatever the
seed. ``make coverage`` runs them in Verilator (``doc/testplan.rst``, Coverage).

Independent predication testbench
=================================

``dv/unit/predrgn`` tests ``lv_pred`` and region marking in ``lv_dec`` against models written
from the Dynamic Predication chapter, the lv_pred datasheet and the region marking datasheet,
separately from the testbenches in ``dv/unit/pred`` and ``dv/unit/rgn``. The two units cannot
be joined without the FTQ and the aligner, so each is driven at its own documented ports and
the instruction stream of the decode testbench carries the fields that the fetch side would
write. Both testbenches draw from a xorshift generator seeded by ``+seed`` and stop after 200
errors.

Predication table and steering
------------------------------

``tb_predrgn_tab.sv`` plays the learner, the FTQ (p0 to p2 block stream with slot descriptors,
BTB targets, direction-predictor bits, the final prediction, flushes and the training stream),
the throttle's allow bits and the aligner's f1 index. The model holds the table, the
replacement pointer, the LFSR, the match pipeline, the region register and the region fields
of the 48 FTQ entries. The thresholds, the LFSR seed and the limits are taken from the chapter,
not from ``lv_pred.vh``.

Learner writes come from a pool of 48 guard PCs clustered four to a block, so two guards can
share a block. Their shapes follow the convergence types, with one in twenty targets or
reconvergence points unrelated. Phases of 1,500 cycles alternate training with 65 %, 97 % and
5 % mispredictions, and the 97 % phases write only in place, so every entry saturates and the
fourth replacement order is reached. p0 blocks start around a learned guard, around the open
region's reconvergence point or in the pool, one in twenty near a page end.

The checks are listed below.

=================================================================  =========================
Check                                                              Rule
=================================================================  =========================
Every field of every valid entry, the valid bits, the LFSR, the    Predication table
replacement pointer and both written masks at the observation
point, in every cycle
``lv_pred_new_*`` in the cycle after the write is applied, and     Writes from the learner,
``lv_pred_inv_*`` in the training cycle                            Confidence training
The descriptor read ``lv_pred_rd_*_de`` of a random entry          lv_pred datasheet, Ports
Match, entry, stored direction and guard flag of both slots in     Match, Apply condition
``lv_pred_meta_p2``
Forced slots, forced direction, the guard's target and the         Override
no-shift bits
The jumper candidate of the ending slot and its substituted        Jumper selection
target
Region, entry, guard and jumper fields read on ``lv_al_idx_f1``    State in the FTQ entry,
for a block that left p2 one to six blocks earlier                 Close
No slot forced in a p2 block that is not live, mode ``dead``       Apply condition
Valid bits, LFSR, replacement pointer and both pulses at reset     Special cases
while ``rst_n`` is low
=================================================================  =========================

The checks of p2 apply to live blocks whose update is not cancelled, because the FTQ uses no p2
output of another block. A jumper needs a block whose information has not gone to the aligner,
as the datasheet's Limitations give it. The count of a block is added before the limit is
compared. A learner write closes the open region of its entry at the end of the cycle after it
is applied, which is how the Special cases table words it. Four points that the chapter leaves
open are skipped rather than modelled:

* the reconvergence point before the jumper in the jumper's own block;
* the reconvergence point in the second half of a straddling taken slot;
* a jumper in the block in which the count passes its limit;
* a learner write that meets the region fields written by the p2 block of the same edge, or a
  region that closed between the write and its effect.

In the first three the testbench flushes in the next cycle, and in all four it does not read the
fields of the blocks concerned.

Region marking
--------------

``tb_predrgn_de.sv`` drives ``lv_dec`` alone. It plays the instruction buffer, the predication
table (answering ``lv_pred_rd_entry_ib`` from 32 descriptors written per region), rename and the
dispatch port, and a back end that resolves, flushes and retires. The stream holds plain code
(additions, branches and JALR, with a few stray jumper and fetch-region flags and fetch faults)
and regions of type 1, 2, 3 and backward, laid out at exact addresses with encoded branch and
jump targets. One region in four (three in four in mode ``err``) carries one fault: a wrong
descriptor target, reconvergence point or type, a guard predicted the wrong way, a jumper that is
a JALR or has a wrong encoded or predicted target, a missing or extra jumper flag, a fetch
fault, a body of 30 to 49 micro-ops, up to ten body branches, a nested guard, a missing
fetch-region flag, a guard flag on an addition, or no instruction at the reconvergence point.

The back end resolves a guard only after its status has transferred, a body or jumper only
after its guard has resolved, and flushes on a diverged guard and at random on other micro-ops.
It retires in order up to six a cycle. Back-end redirects, status backpressure, rename
backpressure and dispatch backpressure are drawn at random.

The model applies rules E1 to E5, K1 to K6, the descriptor table of the Opening a region
section and the marking rules to every micro-op in program order, and allocates tags from the
pool tail, restored by a flushing resolution to the tail after the flushed micro-op. In the
first cycle in which a group sits in decode without a flush, the model runs the end rules over
the whole group against the region open before it. When E4 or E5 is the first rule to apply,
the region ends diverged before the group (the limit cut). The first diverged end of a group
that leaves, or a cut, records the guard's checkpoint, and the model holds decode from the next
cycle. The hold ends at the edge of a cycle with a resolution slot or ``lv_flush_ckpt_valid``
naming that checkpoint, a flushing resolution of an older micro-op, or ``lv_flush_be``. The
checks are listed below.

=================================================================  =========================
Check                                                              Rule
=================================================================  =========================
PC, role, tag and path of every micro-op leaving decode            Marking, Checks
``lv_de_ckpt_valid`` on exactly the conditional branches and       Checkpoint pool
JALRs without a fetch fault
``lv_evt_rgn_open`` exactly in the cycles a guard leaves decode    Ports
``lv_de_valid`` and ``lv_ib_ready`` low in the cycle of a limit    Limit cut and diverged
cut                                                                hold
``u_dec.lv_shadow_q`` equal to the model's hold in every cycle     Limit cut and diverged
                                                                   hold, Observation points
``lv_de_valid`` low during the hold, and ``lv_ib_ready`` high      Limit cut and diverged
only while the decode register is empty                            hold, Handshake and timing
No micro-op leaves decode past the body or checkpoint limit        Limit cut and diverged
                                                                   hold
The pool tail ``u_tag.lv_tail_q`` in every cycle                   Guard-tag pool
No tag given to a guard while an older micro-op holds it           Guard-tag pool
Every offered status is the oldest unreported region in program    Region-status port
order with its status, after the region ended and after the
guard's dispatch transfer, and is held until it transfers
Decode takes a group within 3,000 cycles                           Resource limits
After the drain every surviving region has been reported and the   Unit testbench
pool is empty
Nothing offered while ``rst_n`` is low                             Same-cycle events
=================================================================  =========================

Tests
-----

The tests below run from ``dv/unit/predrgn/unit.mk`` (target ``unit-predrgn``).

=====================  =====  ====  ======  ==========================================================
Test                   Mode   Seed  Cycles  Content
=====================  =====  ====  ======  ==========================================================
unit_predrgn_tab       tab    1     20,000  Table writes and training only, no block stream
unit_predrgn_dir       dir    1     600     A confident type 1 guard followed by one-halfword blocks,
                                            twice, so the count closes the region at its exact limit
unit_predrgn_mix       mix    1     20,000  Writes, training, block stream, flushes one cycle in 100
unit_predrgn_mix2      mix    2     20,000  The same with another seed
unit_predrgn_wr        wr     3     20,000  Learner writes in half of the cycles
unit_predrgn_redir     redir  4     20,000  Flushes in four cycles in 100
unit_predrgn_rst       rst    5     20,000  Resets of 1 to 3 cycles every 1,500 to 5,500 cycles, with a
                                            learner write in the first cycle after each
unit_predrgn_dead      dead   6     20,000  Blocks that are not live keep ``lv_blk_upd_p2`` high
unit_predrgn_de_mix    mix    1     20,000  Regions of every shape, faults, flushes, backpressure
unit_predrgn_de_mix2   mix    2     20,000  The same with another seed
unit_predrgn_de_err    err    3     20,000  A fault in three regions in four
unit_predrgn_de_flush  flush  4     40,000  Frequent mispredictions and back-end redirects
unit_predrgn_de_bp     bp     5     20,000  Phases without status transfers and without retirement
unit_predrgn_de_rst    rst    6     20,000  Resets in the middle of regions, a group offered in the
                                            first cycle after each
unit_predrgn_de_bmax   bmax   7     20,000  ``lv_ctl_body_max`` of 4 or 45, clamped to 8 or 32
unit_predrgn_de_dir    dir    8     8,000   Every fault on every shape in turn, each region followed
                                            by 60 plain instructions, no random flush
=====================  =====  ====  ======  ==========================================================

Every decode run ends with a drain of 3,000 cycles and needs 20 closed regions, 10 diverged regions,
20 statuses, a limit cut and a cycle in which a group with a jumper flag is held. ``err`` and
``dir`` need every end rule E2 to E5 and every check K1 to K6, ``bp`` a cycle with a full tag pool,
``flush`` an ended region dropped by a flush, a hold ended by an older flush, a hold ended by a
redirect and a hold kept through a younger flush, and ``rst`` a reset. The table runs need every
replacement order (the fourth except in ``rst``), a decrement, a kept count, two events in one
block, both saturations, an involvement pulse and a stale match. The block-stream runs also need
every region type opened, a close at *R* and by count, a jumper, a repeated backward guard, a
learner write and a flush into an open region, a straddling guard and f1 reads.

Results
-------

Every run of ``make unit-predrgn`` passes, the six block-stream runs of ``lv_pred`` and the
eight decode runs included. The decode runs make 17 to 98 limit cuts each and hold decode for
900 to 6,500 cycles. The model's cut and the model's hold end on an older flush were each
removed in a copy of the testbench, and ``unit_predrgn_de_mix`` then failed on the hold
comparison within 300 cycles.

The model follows the Limit cut and diverged hold section of the region marking chapter. During
the hold ``lv_ib_ready`` keeps the rule of the decode handshake, so an empty decode register takes
the next group and holds it. The cut is made in the group's first cycle in decode, whatever else
the group waits for, and no cut is made in a flush cycle. The model took these readings before the
chapter stated them, so it did not change.

The descriptor is read in ib, in the cycle before the guard's group enters decode. The model still
reads the descriptor table when the guard leaves decode. It did not change, because the stimulus
never rewrites a descriptor between the cycle its guard is offered to decode and the cycle the
guard leaves. ``unit_predrgn_de_flush`` runs 40,000 cycles, because at 20,000 cycles its seed
no longer reaches a hold kept through a younger flush once guard groups leave decode a cycle
earlier.

A resolution slot that names the held guard's checkpoint without a flush is never driven,
because a diverged guard always resolves with ``lv_res_diverged``.

To gauge the checks, faults were applied to copies of the RTL without reading it and the tests
rerun, on the RTL before the descriptor read moved to ib. Changing ``LV_PRED_DRAW_K2`` or the LFSR
seed in ``lv_pred.vh`` was caught by the confidence and LFSR checks of ``unit_predrgn_tab``,
``LV_BODY_SLACK`` by ``unit_predrgn_dir`` (f1 region field) and ``unit_predrgn_de_mix`` (marking),
and ``LV_RGN_BR_MAX`` by ``unit_predrgn_de_err`` (marking). A changed ``LV_PRED_CONF_HALF`` was not
caught by the two passing table runs. Of eleven one-line operator changes in ``lv_dec_rgn.v`` and
``lv_dec_tag.v`` that compiled and changed logic, six were caught (marking, status order and
content, progress) and five survived every decode run. Of five in ``lv_pred_table.v``, three were
caught (valid bits, LFSR) and two survived. Of four in ``lv_pred_rgn.v`` and ``lv_pred_match.v``,
three changed the first error of ``unit_predrgn_mix`` (match, jumper candidate and jumper target)
and one did not. The survivors are not analysed, and these runs are not part of the suite.

Limitations
-----------

The predecode replay (``lv_pd_*_f2``), the adoption fields, the descriptor outputs of f1
(``lv_rgn_adopt*``, ``lv_rgn_reconv_f1`` and the others after the jumper offset) and the
checkpoint copies (``lv_dis_*`` and ``lv_res_*`` of ``lv_pred``) are not driven or not checked.
In decode, the head and status pointers, the release timing of a tag, the size written at a cut
and the two stall events are not compared with the model, the descriptor and ``lv_ctl_body_max``
are held steady from the cycle a guard is offered to decode until it leaves, and every instruction
is an addition, a branch, a jump or a JALR.

Target buffer testbench
=======================

``dv/unit/btb/tb_btb.sv`` drives ``lv_btb`` at its ports and compares the L0 and main BTB with a
model of the lv_btb datasheet in every cycle. The indirect predictor and the return stacks are
held idle. The model holds the 16 L0 entries with their LFSR, and for each main BTB set the valid
bits, tags, slot descriptors, target bits, region codes and pseudo-LRU bits, with the
recent-allocation list and the two-entry update queue. The checks are listed below.

==================================  ==========================================================
Check                               Rule
==================================  ==========================================================
L0 lookup in every cycle            Hit, slots, taken flags and target of the entry that holds
                                    PC bits 63:1, or all zero on a miss
Main BTB lookup in p1               Hit, slots, meta-data (hit, way, zero bits 7:3) and the
                                    target of every valid slot rebuilt from its region code
Update port                         ``lv_btb_upd_ready`` while the queue holds fewer than two
                                    updates, ``lv_btb_steal_p0`` when it holds two
==================================  ==========================================================

The model writes the oldest queued update in each cycle without ``lv_bp_valid_p0``, choosing the
way by the four rules of the datasheet, and a p1 hit and a write update the pseudo-LRU bits with
the write last. The datasheet leaves open which pseudo-LRU bits a victim choice reads when a hit
on the same set lands in the same cycle, so a lookup is never issued to the set of a queued or
offered update. Main BTB blocks come from a pool of 22 PCs, 18 of them in three sets, and L0
blocks from a pool of 24 PCs. Targets lie near the block, one 2 MiB region above or below it, or
anywhere, so that every region code is written. Updates carry the meta-data of the last lookup
of their block, a miss, or a random way, and about one update in twelve clears an entry.

The tests are listed below. The directed test fills one set with eight blocks twice, looking
blocks up between the allocations, and writes 20 blocks into the L0 and then 16 of them again.

===============  =====  ====  ======  ===========================================================
Test             Mode   Seed  Cycles  Required cover
===============  =====  ====  ======  ===========================================================
unit_btb_dir     dir    1     2,000   L0 hits and random replacements, main hits, allocations
                                      to an invalid way and to the pseudo-LRU victim, region
                                      codes 1 and 2
unit_btb_rand1   rand   2     20,000  As above, and writes by meta-data way and by the
                                      recent-allocation list, cleared entries and steal cycles
unit_btb_burst   burst  3     20,000  As ``unit_btb_rand1``, with more updates and fewer lookups
===============  =====  ====  ======  ===========================================================

Direction predictor testbench
=============================

``dv/unit/bpd/tb_bpd.sv`` drives ``lv_bpd`` at its ports and checks it with the predictor part
of the transaction-level model (``tlm_bpd``), attached with ports only through
``dv/unit/bpd/bpd_unit.cpp``. The model therefore checks the queue state, the p1 direction, the
p2 meta-data and direction and every update, and a table write when its set is read again.
The testbench plays the FTQ and the back end as listed below.

===============  ===========================================================================
Part             Behaviour
===============  ===========================================================================
Program          48 blocks on four 64 KiB pages, each with a fixed successor, shift count
                 (0 to 2) and directions. One lookup in ten and one block in ten leave the
                 program, so that the history repeats without being fixed
Pipeline         A lookup whenever ``lv_bpd_steal_p0`` is low, four cycles in five. Each block
                 shifts the history in p2 and keeps its meta-data and checkpoint
Repair           A random live block is restored from its checkpoint with a new shift count and
                 directions, and the younger blocks are dropped
Restore          Back-end redirect with ``lv_hist_cmt_restore``, which drops every live block
Retirement       The oldest live block retires with one committed shift per shifted bit and
                 one conditional slot per shift on the model's retirement port. One block with
                 a conditional slot in eight retires without a training-queue entry
Training         Each retired block with a conditional slot and an entry is sent on the update
                 port with its p2 meta-data and held until it is accepted
Lost flag        ``lv_bpd_upd_lost`` is set as the FTQ sets it (lv_ftq Fetch Target Queue
                 Datasheet, section Lost branches), on the first update after a block that
                 retired without an entry and on the first update loaded after a restore.
                 About one update in eight carries it
===============  ===========================================================================

The flag also goes to the model through its cycle record, which trains the loop entries with it.
The repair inputs do not reach the model in this testbench, so the model does not clear the conf
of a loop entry at a repair, and a test can pass with its model keeping a conf that the design
cleared. The loop-unit testbench checks that rule. The tests are listed below. Every test must check 1,000 updates and 5,000 p2 predictions and make 50
repairs, 5 restores and 50 accepted updates with ``lv_bpd_upd_lost``. With two components the
providers are known often enough to require 100 provider checks. With eight they are rarely known
(``doc/tlm.rst``, Limits).

================  ======  ====  ======  ==========  ==============================
Test              Mode    Seed  Cycles  Components  Repairs and restores per 1,000
================  ======  ====  ======  ==========  ==============================
unit_bpd_rand1    rand    1     30,000  8           15 and 2
unit_bpd_repair   repair  2     30,000  8           60 and 8
unit_bpd_tage2    rand    3     30,000  2           15 and 2
================  ======  ====  ======  ==========  ==============================

Both testbenches draw with ``$urandom`` from the simulator seed and run only in the simulator.
The update handshake has a cycle watchdog that fails a test whose update waits more than 64
(BTB) or 256 (predictor) cycles.

Loop predictor testbench
========================

``dv/unit/loop/tb_loop.sv`` drives ``lv_bpd_loop`` at the ports given in the lv_bpd Direction
Predictor Datasheet (section Loop predictor, Module ports), with the bound checker
``lv_loop_chk``. Its model, the class ``loop_model`` in the same file, is written from that
section and holds the 32 entries with every field, the block sequence number, the tracking
register and the lookup of the block in p2. A count of 1,023 is unknown, and the model uses the
loop direction only with conf 3 and a known count. The loop direction compares spec + 1 with
trip in 11 bits. The lookup and every check of a repair read the entries as they stood at the
start of the cycle, and a repair is applied after the training update of its cycle.

A repair gives spec 0 and seq *S* to an entry whose seq equals *S* when the repaired bit at its
slot is an exit, and clears conf of the tracked entry when the loop direction from the
checkpoint's known count differs from the repaired bit. Two exits in a row invert gen and leave
the count unknown after any step or repair of the same cycle. An entry that one update inverts
in one slot and allocates for the other has gen inverted once, because the allocation inverts gen
as it stood at the start of the cycle.

In every cycle the testbench compares ``lv_use_p1``, ``lv_pdir_p1`` where the model finds a hit,
and ``lv_ckpt_p2`` with the model. The p1 outputs are not compared in a cycle with a repair or a
committed restore, nor the checkpoint in that cycle and the next, and bit 21 of the checkpoint
only when bit 22 is set. The flops of the observation point (datasheet section Observation
point) are compared as well: every field of a valid entry, seq of every entry and
``lv_seq_q``. ``+observe=0`` leaves them out, so that a run checks the ports alone.

Lookups draw their tags from a small pool, so that most of them hit. Training streams follow
a few loops with trip counts from 2 to 60, some of which change, with both tagged directions and
two exits in a row. The lost flag is set on single updates and in bursts. Repairs take a
checkpoint that the model gave some cycles before, and may come with an update or with a
committed restore. Outside the ``follow`` mode a repair whose checkpoint names a confident entry
repairs that entry's slot, half of the times with an exit. A repair that comes with a committed
restore may be aimed against the loop direction of a confident entry, whose conf the restore
must then keep. Reset is asserted a few times in each run. ``lv_upd_loop_use`` and
``lv_upd_loop_dir`` carry the use and the loop direction that the model's lookup gave an earlier
instance of the same block, and random values on 1 % of the updates (``+meta_rand`` in parts per
thousand).

The ``follow`` mode trains the fetched blocks themselves. Blocks retire in order from the
records of their checkpoints, and each update carries the outcomes and the meta-data of its own
prediction. A block whose used loop direction differs from its outcome is repaired within a few
cycles, and so is a block that exits the loop of a confident entry whose count its lookup saw
unknown. Half of the blocks whose repair cleared conf then lose their training, as in a loop
with a trap in every visit. Any repair drops the younger blocks and rewinds the loops to the
repaired block, and a committed restore rewinds them to the last retired block and sets the lost
flag of the next update.

The ``loops`` mode adds a loop of 1,016 to 1,031 executions that runs alone through a stretch
without repairs and restores, so that counts saturate at 1,023 and training reaches n = 1,023.
It also repairs now and then to a checkpoint of a block that has left the FTQ, whose entry has
since been allocated again and is confident. The ``loops`` and ``follow`` modes fetch one block
rarely, aim some repairs at a checkpoint whose *S* puts an entry with a known count just inside
or just outside the repair window (seq minus *S* equal to 511 or 512), and look the entry's block
up right after the repair.

A run fails when any of these events never occurs: an allocation, an allocation with the lost
flag, an exit with n = 1, an invalidation by a confident miss, a repair whose gen differs, a
repair with an update, a repair in the cycle of a committed restore, a committed restore, a
lookup of a confident entry, a confident lookup refused by a count that a repair made unknown
and one that a committed restore made unknown, a lookup of an unknown count after an allocation,
a step that makes an unknown count known and a use after it, a wrong-use invalidation in sync
and one out of sync, a confirmed use, an update with random meta-data, a repair exit at seq *S*
of an entry that the checkpoint does not restore, a known count refused after two exits in a row
inverted gen, a lookup of spec 1,023 at trip 0 and a lookup of an entry that the training of the
same cycle changes. The ``loops`` and ``follow`` modes also require a repair at each edge of the
window, a conf clear of a confident entry, a confident entry kept at an exit from an unknown
count, a use after a repair exit and a conf clear cancelled by a committed restore. The
``follow`` mode further requires a wrong-use invalidation out of sync from the lookup's own
meta-data and cleared blocks both trained and lost, and the ``loops`` mode a saturated count
seen by a lookup, an invalidation at n = 1,023 and conf kept against a checkpoint of an older
allocation.

The tests are listed below.

=================  ======  ====  =========  ============================================
Test               Mode    Seed  Cycles     Stimulus
=================  ======  ====  =========  ============================================
unit_loop_rand1    rand    1     1,000,000  Mixed lookups, updates and repairs
unit_loop_rand2    repair  2     1,000,000  Three times as many repairs and restores
unit_loop_loops    loops   3     1,000,000  Updates of a few fixed loops, one long loop
unit_loop_lost     lost    4     1,000,000  The lost flag on many updates
unit_loop_follow   follow  5     1,000,000  Training follows the fetched blocks
=================  ======  ====  =========  ============================================

Each test takes about 4 s in the simulator, and all five pass on the current RTL.

One-line faults were applied by hand to copies of the RTL and the tests rerun, with the flops
compared and through the ports alone. The faults and the tests that caught them are listed below.
The ``lost`` mode seldom holds a confident entry, so it misses most faults of the conf clear,
and only ``loops`` repairs to a checkpoint of an older allocation of a confident entry.

==============================================================  =======================  ========================
Fault                                                           Caught by                Caught through the ports
==============================================================  =======================  ========================
Use without the known-count condition, for an unstepped count   All five                 All five
The same for a count stepped by the p2 block                    All five                 All five
Wrong-use rule applied only in sync                             All five                 All five
Wrong-use rule removed                                          All five                 All five
Wrong-use rule with the direction compare inverted              All five                 All five
Repair loads spec from cmt                                      All five                 All five
Committed restore loads spec from cmt                           All five                 All five
Allocation sets spec to 0                                       All five                 All five
Confidence at conf 2                                            All five                 All five
Repair window with distance 512 included                        All five                 ``loops``, ``follow``
Repair window with distance 511 left out                        All five                 ``loops``, ``follow``
Age 6 on a confirmed exit                                       All five                 All five
cmt 0 after two exits in a row                                  All five                 All five
Loop direction compared in 10 bits, unstepped count             All five                 All five
The same for a count stepped by the p2 block                    All five                 All five
Use from conf after the training of the cycle                   All five                 All five
Loop direction from ``dir`` after the training of the cycle     All five                 All five
No repair exit at seq *S*                                       All five                 All five
Repair exit at seq *S* for any repaired bit                     All five                 All five
Repair exit at seq *S* for a slot outside the repaired bits     All five                 All five
No conf clear at a repair                                       All but ``lost``         All but ``lost``
Conf clear from an unknown count                                All but ``lost``         All but ``lost``
Conf clear in the cycle of a committed restore                  ``rand2``, ``loops``,    ``rand2``, ``loops``,
                                                                ``follow``               ``follow``
Conf clear without the gen check                                ``loops``                ``loops``
Conf clear below conf 3                                         All five                 All five
Conf clear with the direction compare inverted                  All but ``lost``         All but ``lost``
Two exits in a row keep gen                                     All five                 All five
Two exits in a row keep the count                               All five                 All five
==============================================================  =======================  ========================

Micro-op cache testbench
========================

Models
------

``dv/unit/uopc/tb_uopc.sv`` instantiates ``lv_uopc`` alone with the bound checkers of
``dv/checkers/lv_uopc_chk.sv``. The reference model is the class ``uopc_model`` in
``dv/unit/uopc/uopc_model.sv``, written from the lv_uopc Micro-op Cache Datasheet. It holds the
tags, valid bits, line information and pseudo-LRU state of the 32 sets, the record image of every
row, the context registers, the blocks in u1 and u2, the micro-op queue, the fix registers, the
order FIFO, the collector, the build queue and the state of the write sequence. Stimulus comes
from a xorshift generator seeded by ``+seed``. The testbench plays the units below.

==============  ===================================================================================
Unit            Behaviour
==============  ===================================================================================
Code            The instructions of a block are a hash of its start, its tail flag and a context
                word (code generation, ASID, privilege). The generation moves on at every FENCE.I,
                so a stale line delivers wrong records. Starts come from a pool, one in four with
                the tail flag and some in the last 32 bytes of a page
FTQ             Allocates entries in order modulo 48, at most 40 live. Predicts an end at a
                taken control-flow instruction, at the first JAL or at the fall-through end, with
                up to two slots. Offers each block on f0 with ``lv_fetch_uc_ok_f0`` at random,
                and the rest of a cache-path block after ``lv_uc_done_u2`` and its p2 cycle.
                Rewrites the block information of some hits at the u1 read (wrong target, a slot
                of another type, a cut 32-bit instruction, a dropped taken slot). Sends a p2
                change in the u1 or u2 cycle of some hits, with a shorter or equal end and new
                region fields. Drives the partial flush mask for every u2 redirect and p2 change
                and at random for blocks that decode has not started. In the grow mode most new
                blocks start where the build queue has written part 1 of a longer line and not
                yet part 0
Fetch path      Delivers each accepted fetch-path block or rest in order after 1 to 30 cycles,
                with the static fields of the code, and a fault on a few last micro-ops
Decode          Takes groups from the source that its own copy of the order names, with random
                readiness, and pops the segment ends it takes. A group that holds a block named
                by the partial flush of the same cycle is not taken. Applies ``lv_uq_fix_*`` to
                its register in the cycle it is given, so rename already sees the change, and
                presents the register on the build port with random ``lv_de_ready``. The
                register is empty during reset
Back end        Full flushes, most with a back-end redirect of a random kind and one of two
                contexts (ASID 0 in U mode, ASID 1 in S mode)
==============  ===================================================================================

Outside the set modes the pool places at most two starts in a set, so that no line is replaced.

Checks
------

The model is compared with the ports in every cycle. The checks are listed below.

===============================================================  ==================================
Check                                                            Datasheet section
===============================================================  ==================================
f0 ready, cache fetch valid and hit, the hit line's ``end`` and   Lookup in f0, Same-cycle events
``strad``, including the miss of a way written in the same
cycle
``lv_uc_idx_u1`` in the first u1 cycle                           Read and check
``lv_uc_done_u2`` and the u2 redirect with its fields, from a    Read and check, Predecode check
model of the predecode check
Valid slots and every field of the group on ``lv_uq_*`` where    Micro-op queue, Order FIFO
the order FIFO head is a cache entry
``lv_uq_fix_*`` and the applied change in the group              p2 result
``lv_uo_src`` and ``lv_uo_fetch_run``                            Order FIFO
Running totals of the seven events, each within one cycle of     Events
the model
Outputs low while ``rst_n`` is low                               Reset
===============================================================  ==================================

Where the datasheet leaves a choice open, the model takes the reading below.

==============================================  ===================================================
Subject                                         Reading
==============================================  ===================================================
Build event                                     Raised in the PART0 write cycle or the next
Cycle after a partial flush                     Decode takes nothing, and the group and
                                                ``lv_uo_src`` are not checked
Fix output in a full-flush cycle                Not checked
p2 change that ends a block in the decode       Decode pops the segment in that cycle
register
==============================================  ===================================================

Tests
-----

The tests below run from ``dv/unit/uopc/unit.mk``. They join ``UNIT_TESTS`` once
``rtl/uopc/lv_uopc.v`` is in the tree, and a source file named in ``rtl/uopc/lv_uopc.f`` that is
missing fails every test. ``UOPC_SEED_OFFSET`` is added to every seed, for a run on other seeds.

=================  ======  ====  ======  ==============================================================
Test               Mode    Seed  Cycles  Content
=================  ======  ====  ======  ==============================================================
unit_uopc_basic    basic   1     20,000  Hits and misses of one- and two-line blocks, tail flags, rests
unit_uopc_set      set     2     20,000  16 starts of one-line blocks in one set, alternating hits and
                                         builds
unit_uopc_set2     set2    16    20,000  12 starts in one set with two-line blocks
unit_uopc_range    range   3     20,000  Six starts with short and long predicted ends, so lines are
                                         skipped, lengthened and completed by rests
unit_uopc_check    check   4     20,000  Block information rewritten at the u1 read, u2 redirects
unit_uopc_order    order   5     20,000  Fetch path delays of 1 to 30 cycles, slow decode
unit_uopc_fix      fix     6     20,000  p2 changes on half the hits, applied in the queue and in decode
unit_uopc_flush    flush   7     20,000  Partial flushes of every age, full flushes, p2 changes
unit_uopc_inval    inval   8     20,000  FENCE.I, SFENCE.VMA and satp redirects with builds in flight
unit_uopc_bq       bq      9     20,000  Fast decode and many starts, so the build queue drops blocks
unit_uopc_qfull    qfull   10    20,000  Slow decode, so hits wait for queue room
unit_uopc_en       en      11    20,000  Enable cleared and set between blocks
unit_uopc_rst      rst     12    30,000  Resets of 1 to 5 cycles every 100 to 1,500 cycles, a fetch in
                                         the first cycle after each
unit_uopc_rinit    basic   13    10,000  Random start state of the unit's flops
unit_uopc_rand1    rand    14    40,000  Every kind of traffic, decode groups of several blocks
unit_uopc_rand2    rand    15    40,000  As rand1
unit_uopc_grow     grow    17    20,000  Six starts whose lines are cleared often and grow again, hits
                                         between the two writes of a longer two-line block
=================  ======  ====  ======  ==============================================================

Every mode needs hits, misses and builds. ``basic`` adds two-line hits, tail hits and rests,
``set`` and ``set2`` a write-way miss and a pseudo-LRU victim, ``range`` a skip, a replacement and
a rest, ``check`` a u2 redirect, ``fix`` an applied and a dropped change, ``flush`` partial and
full flushes and a dropped order entry, ``inval`` each invalidation kind with a build in flight,
``bq`` a drop, ``qfull`` a hit waiting for room, ``en`` a toggle, ``rst`` a reset and a fetch in
the first cycle after it, and ``grow`` a two-line hit on an old part 0 after part 1 of a longer
line of its key has been written.

Results
=======

The five cache tests pass in the simulator and in Verilator, which report the same cover counts
for a seed. The cache modes ``s1``, ``s2``, ``rst`` and ``rinit`` also passed at 60,000 cycles
on seeds 11 to 16.

The six FTQ tests pass in the simulator and in Verilator on the current RTL, with the lost flag
checked on every direction update. Each of the following changes to the testbench model, made
in a copy, fails ``unit_ftq_s1``: no cause from a lost retirement, from a dropped copy or from a
back-end redirect, a copy that can leave the copy queue in the cycle of its push, and a false-path
branch without an entry taken as lost.

The four critical-table tests and the five throttle tests pass in the simulator and in Verilator on
the current RTL. A changed allow rule, a dropped loss rule and a window clear of the held entry,
each applied by hand to a copy of the RTL, were caught.

Verilator line coverage over the five tests of each unit, on the RTL on which they passed, is
given below.

==========  ======================================  ================================
Unit        Points reached                          Not reached
==========  ======================================  ================================
lv_icache   319 of 328                              9, all in ``lv_icache_tag.v``
lv_ftq      514 of 517                              3, all in ``lv_ftq_tq.v``
==========  ======================================  ================================

To gauge the checks, one-line faults were applied blind to copies of the RTL (an operator or a
constant changed on a random line) and the tests rerun. 15 of 16 cache faults and 14 of 16 FTQ
faults were caught. The survivors are not analysed, and these runs are not part of the suite.

The three target buffer tests pass in the simulator on the current RTL and kill the mutants M12
to M14. A fault on the write-queue pointer of ``lv_bpd``, applied by hand to a copy of the RTL,
was caught by ``unit_bpd_rand1`` (``doc/mutants.rst``).

The three direction predictor tests pass in the simulator on the current RTL, with
``lv_bpd_upd_lost`` driven.

Limitations
===========

The cache model does not track cache contents, so the victim choice, the one-cycle hit timing and
the rule that a probe never takes the last free buffer are not checked, and the install timing is
checked only through the fetch slots after a flush. Random runs use errors fixed per line, so a
transient error on a buffer shared by a probe and a demand fetch is not exercised.

The FTQ testbench does not check BTB and indirect training updates, L0 writes or the meta-data
fields. The copy-queue room rule is not modelled, so p0 is required only in the cycle after a
full flush.

The target buffer testbench leaves the indirect predictor and both return stacks idle, and never
looks up a set while an update to it is queued. The direction predictor testbench checks through
the ports only, so a wrong table write shows only when its set is read again, and with eight
components a provider is rarely checked. It does not check the history itself, which the bound
history checker covers in the top-level tests.
