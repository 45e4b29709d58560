=================================
Livingston-FE Top-Level Testbench
=================================

.. sectnum::

Structure
=========

The testbench (module ``tb`` in ``lv_tb.sv``) holds the block, a clock of 400 MHz and the
reset, and exchanges every port with a C++ harness through DPI-C once a cycle. At each rising
edge it passes the block's outputs of the cycle that ends to the harness, and writes the
partners' outputs for the next cycle with nonblocking assignments, so no partner output depends
on a block output of the same cycle. The checker ``lv_port_chk`` is bound into ``lv_fe_top`` and
holds the port rules of the interface specification as concurrent assertions.

The harness in ``dv/harness/`` contains the partners of the block. They share one sparse memory
into which the ELF program is loaded.

==================  ======================================================================
Model               Behaviour
==================  ======================================================================
L2 (AXI slave)      Four-beat INCR bursts of 128 bits, latency and jitter in cycles, bursts
                    returned out of order across IDs with interleaved beats, random arready
                    and gaps in R, SLVERR on every beat for a line outside RAM
Page-table walker   Sv39 and Sv48 walks from the root in req_satp. Returns the leaf as found.
                    Page fault for an invalid PTE, W without R, bits 63:54 set, a pointer
                    with D, A or U set, a pointer at level 0 or a non-canonical address.
                    Access fault for a PTE outside RAM
Back end            Executes the dispatched micro-ops and drives resolutions, retirements and
                    redirects, and stops the run at the store to ``tohost``
CSR requester       Random requests on the control-register port, each checked for its
                    response in the next cycle
==================  ======================================================================

Checks
======

A run passes when the program stores 1 to ``tohost``, every retired instruction up to that
store matches Spike's commit log, no model or assertion reports an error, and every enabled
measurement meets its limit. The testbench then prints ``PASS <test>``. Otherwise it prints
``FAIL <test>: <reason>`` and ends with an error exit.

The Spike comparison skips the boot ROM entries before the ELF entry and compares, in order,
the PC, the instruction word (a compressed instruction as its halfword or its expansion), the
integer and FP destination values and the memory accesses. Every CSR write of the run must be
among the CSR writes that Spike logs for the instruction, because Spike also logs aliases. The
comparison ends at the first store to ``tohost``, and the run must reach it in the same
position. A run that retires past the end of the log, or stops before that store, fails.

A run also fails when nothing retires for ``hang_cycles`` cycles or when it reaches
``max_cycles``.

Measurements
============

The harness measures three figures at the ports and prints each in a ``METRIC`` line.

======================  ===========================================================================
Figure                  Definition
======================  ===========================================================================
redirect_latency        Cycles from a back-end redirect or flushing resolution on its port (cycle 0)
                        to the first cycle with a dispatch group valid, which must start at the
                        target. A sample is left out when, before that cycle, a walk is requested
                        or a line under the target's fetch block (or, for a target at page offset
                        0xFFE, the first line of the next page) is requested or returned on AXI.
                        Lines are matched by page offset. Bound 8, or 9 for a 32-bit target at
                        page offset 0xFFE
dispatch_bandwidth      Micro-ops transferred per cycle in the window
taken_bubbles           Window cycles per dispatched predicted-taken control-flow micro-op, minus one
======================  ===========================================================================

The window starts when ``perf_warmup`` instructions have retired and ends when ``perf_end``
have, by default at the ``tohost`` store. When a limit is set on either window figure, a back
end that stalls dispatch inside the window fails the run, because both figures assume it never
does. Micro-ops that a flush later removes are counted, which matters only for loops that
mispredict.

Cover points
============

A ``COVER`` line at the end of the run gives the test-plan cover points that are visible at the
ports. Counted points show the number of hits, and the others list the values seen.

=====  ==================================================================================
Point  Taken from
=====  ==================================================================================
CP1-4  Retired 32-bit instruction at a block, line or page end (CP3 untranslated, CP4
       translated, from the privilege and satp of the last redirect)
CP5    First micro-op after a redirect is a 32-bit instruction at a line end
CP6    Dispatched compressed control-flow instruction on the last halfword of an aligned
       32-byte block
CP8    Retired call depth above 32
CP9    Mispredicted resolution of a JALR or indirect call, from the dispatched type
CP11   Trap causes, read from mcause or scause at each trap redirect
CP12   Back-end redirect kinds, after the start redirect
CP13   SFENCE.VMA forms (1 ASID, 2 address, 3 both, 0 neither)
CP14   Leaf levels of successful walks
CP15   Privilege modes given by redirects
CP16   Instruction page fault dispatched and then removed by a flushing resolution
CP17   Interrupt causes
CP19   Retired backward conditional branch seen both taken and not taken
CP20   Static rounding modes 0 to 4 and dynamic (7) of dispatched FP operations
=====  ==================================================================================

Points CP7, CP10, CP18 and CP21 are not visible at the ports and are not collected.

Reset during a run
==================

With ``reset_at`` set, ``rst_n`` is asserted at the falling edge of that cycle and released at a
rising edge ``reset_length`` cycles later. The L2, the walker, the back end and the CSR requester
are reset with the block. The memory is loaded again from the ELF file, the back end restarts
the program from its entry with the start redirect in the first cycle after reset, and the Spike
comparison starts again from its first entry. The CSR requester also issues a request in that
first cycle.

Plusargs
========

Every option is a plusarg of the form ``+name=value``.

=====================  ==========  ========================================================
Plusarg                Default     Meaning
=====================  ==========  ========================================================
test                   unnamed     Name printed in the verdict line
elf                                Program, required
spike_log                          Spike commit log, required (``none`` turns it off)
seed                   1           Seed of every random choice in the harness
max_cycles             2000000     Cycle limit
hang_cycles            20000       Cycles without a retirement before the run fails
reset_cycles           5           Length of the reset at the start
reset_at               0           Cycle of a reset during the run (0 for none)
reset_length           3           Cycles of that reset
ram_base, ram_size     0x80000000  RAM region (256 MiB), as given to Spike
l2_latency             12          Cycles from AR to the first beat
l2_jitter              0           Extra random latency, 0 to this value
l2_backpressure        0           Random arready (70%) and R gaps (20%)
l2_in_order            0           Bursts in request order without interleaving
ptw_latency            4           Cycles per PTE read
ptw_backpressure       0           Random req_ready (60%) and extra latency
be_stall_mode          none        Dispatch backpressure: none, random or bursty
be_stall_percent       30          Share of stalled cycles
be_issue_jitter        0           Percent of micro-ops issued late
csr_rate               1           Percent of cycles that start a CSR request
spike_csr, spike_mem   1           Compare CSR writes and memory accesses
perf_warmup            0           Retired instructions before the window
perf_end               0           Retired instructions at the end of the window
max_redirect_latency   9           Bound for a straddling target, one less for any other
                                   (0 turns the check off)
min_dispatch_bw        -1          Minimum micro-ops per cycle (negative turns it off)
max_taken_bubbles      -1          Maximum bubbles per taken branch (negative turns it off)
max_ras_mispredicts    -1          Maximum mispredicted returns and swaps, leaving out each
                                   PC's first four resolutions (negative turns it off)
=====================  ==========  ========================================================

Running
=======

``make test`` runs every top-level test in the list of ``dv/sim.mk``. A single program runs with
``make sim TEST=<program> SEED=<n> PLUSARGS="..." NAME=<name>``, and ``make vl-sim`` runs it
with the Verilator build of the same testbench. Each run leaves ``build/tests/<name>/`` with the
simulator log and a ``result`` file holding the verdict line.
