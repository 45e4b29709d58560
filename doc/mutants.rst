==========================
Livingston-FE Mutant Table
==========================

.. sectnum::

Method
======

The mutants are deliberate test bugs. Each is a one-line fault in the RTL that is applied to a
copy of ``rtl/`` under ``build/mutants/`` and never to the product. ``dv/mutants/draw.py`` draws
the lines of one unit with shuf from a fixed seed and takes the fault from a fixed list of
operators, half of the draw in control logic. The table ``dv/mutants/mutants.tsv`` holds each
mutant's line, old text, new text and the test that catches it, and it was committed before any
of its mutants was run. The old and new text of a row never change. When code moves, the row's
file and line follow it.

``make mutants`` runs every mutant against its test, ``MUTANT_JOBS`` of them at a time (default
1). A failing test kills the mutant, and so does the cycle watchdog of a testbench. A build error
or a wall-clock time-out is never counted as a kill. A mutant that survives its drawn test is run
against the test added for it in ``dv/mutants/added.tsv``, if there is one, then against its
equivalence proof in ``dv/mutants/proofs.tsv``, unless it is waived in
``dv/mutants/waivers.tsv``. The drawn test stays in the table. The run fails unless every mutant
is killed, proved or waived, and at most two may be waived.

Shares
======

The 30 mutants are shared among the units as listed below. Every share runs in CI
(``make mutants`` is part of ``make ci``).

=========  =====  ============  =============================================
Unit       Share  Mutants       Tests
=========  =====  ============  =============================================
lv_ftq     3      M01 to M03    Unit testbench
lv_ren     3      M04 to M06    Unit testbench
lv_dec     2      M07, M08      Top-level test, rename unit testbench
lv_icache  3      M09 to M11    Unit testbench
lv_btb     3      M12 to M14    Top-level kernel, unit testbench
lv_bpd     2      M15, M16      Top-level random test, unit testbench
lv_itlb    2      M17, M18      Top-level test
lv_align   3      M19 to M21    Top-level test
lv_thr     2      M22, M23      Unit testbench
lv_crit    1      M24           Unit testbench
lv_csr     1      M25           Top-level test, unit testbench
lv_pred    3      M26, M27,     Unit testbench
                  M31
lv_conv    2      M29, M30      Unit testbench
=========  =====  ============  =============================================

Results
=======

The results of ``make mutants MUTANT_JOBS=2`` on the current RTL are listed below. 26 mutants
are killed, 2 are proved equivalent and 2 are waived.

======  =======  ========  ===================  ==============================================
ID      Unit     Result    Test                 Note
======  =======  ========  ===================  ==============================================
M01     ftq      Killed    unit_ftq_s1
M02     ftq      Killed    unit_ftq_redir       ``unit_ftq_guard`` kills it too
M03     ftq      Proved    unit_ftq_s1          Survives its test, proof in section 6
M04     ren      Killed    unit_ren_s1
M05     ren      Killed    unit_ren_s1
M06     ren      Killed    unit_ren_s1
M07     dec      Killed    isa_ldst
M08     dec      Killed    unit_ren_s1
M09     icache   Killed    unit_icache_err
M10     icache   Killed    unit_icache_s1
M11     icache   Killed    unit_icache_s1
M12     btb      Killed    kern_bw16            Survives its test, killed by ``unit_btb_dir``
M13     btb      Killed    kern_bw16            Survives its test, killed by ``unit_btb_dir``
M14     btb      Killed    kern_bw16
M15     bpd      Waived    rand_1               Survives its test and ``unit_bpd_repair``,
                                                waiver in section 7
M16     bpd      Proved    rand_1               Survives its test and ``unit_bpd_repair``,
                                                proof in section 6
M17     itlb     Killed    vm_fetch_fault
M18     itlb     Killed    vm_fetch_fault
M19     align    Killed    rvc_mix
M20     align    Killed    rvc_mix
M21     align    Killed    rvc_mix
M22     thr      Killed    unit_thr_rand1
M23     thr      Killed    unit_thr_rand1
M24     crit     Killed    unit_crit_rand1
M25     csr      Killed    csr_map              Also killed by ``unit_csr_evt``
M26     pred     Killed    unit_pred_rgn
M27     pred     Killed    unit_pred_rgn
M29     conv     Killed    unit_conv_mix
M30     conv     Waived    unit_conv_mix        Survives its test, waiver in section 7
M31     pred     Killed    unit_pred_rgn        Survives its test, killed by
                                                ``unit_predrgn_dead``
======  =======  ========  ===================  ==============================================

M02 was first caught by ``unit_ftq_rinit``. Once the swap type joined the FTQ testbench's
stimulus that run no longer reached the fault, so the table names ``unit_ftq_redir``. Line
numbers in the table follow later edits of the files.

The cost of the run is given below, from the closing line of ``dv/mutants/run.py``, which counts
the CPU time of every process it waited for. The machine was shared with other work during both
runs.

===========  ==========  =========  ========================================
MUTANT_JOBS  Wall time   CPU time   Largest parts
===========  ==========  =========  ========================================
2            293 s       288 s      Proof of M16 (about 25 s), top-level
                                    tests of 5 to 20 s each
1            376 s       250 s      As above
===========  ==========  =========  ========================================

Added tests
===========

Each test below was written for survivors from the unit's chapter, not from the RTL, and is
registered in the unit's ``unit.mk``. The testbenches of ``lv_btb`` and ``lv_bpd`` are described
in ``doc/units/unit_tests.rst``.

================  ========  ===================================================================
Test              Mutants   Stimulus and check
================  ========  ===================================================================
unit_pred_match   (M28)     ``lv_pred_match`` alone with a fixed table for each batch of 12
                            blocks. Guards are placed in the block's window, in the next one
                            and just outside, and block windows end in runs of ones so that
                            the next window is reached through carries over whole bytes. Every
                            slot's entry vector, hit, apply and taken-first bits are compared
                            with a model in which a guard is in the block when it lies in the
                            16 halfwords from the block start
unit_csr_evt      M25       ``lv_csr_evt`` alone under a back end that dispatches groups with
                            at most one checkpoint, resolves two a cycle, flushes younger
                            checkpoints and reuses the lowest free index after three cycles.
                            The three misprediction events are compared every cycle with the
                            type each checkpoint was dispatched with, a swap counting as a
                            return. Groups and region statuses are also offered in flush
                            cycles with the back end ready, and the dispatch and status events
                            are compared with the transfers of the interface
unit_btb_dir      M12, M13  ``lv_btb`` with one main BTB set filled past its four ways twice,
                            with lookups between the allocations, and 20 L0 writes followed by
                            16 rewrites. Every lookup is compared with a model of the L0 and
                            main BTB replacement rules
unit_bpd_repair   M15, M16  ``lv_bpd`` under frequent repairs and restores, checked by the
                            predictor part of the transaction-level model
================  ========  ===================================================================

M28 broke the carry of the next-window compare, which ``unit_pred_rgn`` never reaches because
its guards lie in the block's own window. Its line left the RTL when the PC incrementers of
``lv_pred`` became parallel-prefix adders, so its row left the table, and M31 was drawn in its
place by ``draw.py pred 1 31 unit_pred_rgn data``, with the next free number. M31 steers in p2
for a block that is not live or not final, which ``unit_pred_rgn`` does not check and the
independent region testbench (``unit_predrgn_dead``) finds at once. M25 makes every slot of a transferred group write the
type table, and a slot without a checkpoint carries index 0, so the type of checkpoint 0 is
lost. The top-level tests predict the misprediction counters exactly, so csr_map reads the
mispredictions in the wrong counter.

M12 inverts the update of the second pseudo-LRU bit of the main BTB, and M13 applies the L0's
random replacement also to writes that hit or find a free entry. Both change only which entries
stay resident, so no top-level test sees them. ``unit_btb_dir`` sees the wrong victim of M12 as a
hit on the wrong way, and the evictions of M13 as L0 misses. ``unit_btb_rand1`` and
``unit_btb_burst`` kill both as well, and all three kill M14. M15 and M16 also survive
``unit_bpd_rand1`` and ``unit_bpd_tage2``. A non-equivalent fault on the line of M16 (an increment
of 2) applied by hand to a copy was caught by ``unit_bpd_rand1``.

Equivalence proofs
==================

A survivor in ``dv/mutants/proofs.tsv`` is proved equivalent by eqy (``dv/mutants/prove.py``).
The gold design is a copy of ``rtl/`` and the gate design the same copy with the mutant's line,
both under ``build/mutants/<id>/proof``. The row names the top module, the files read in full,
those read as black boxes, the registers left unmatched, the names matched when registers are
left unmatched, and the depth of the induction of the sat strategy. Every fragment is collected
into one partition, so that the solver runs once for each group of outputs instead of once for
each register. A proof passes only when eqy exits 0 with the verdict PASS within 1,200 s, and
``make mutants`` counts the mutant as proved only when its proof passes in the same run. The
proofs that pass are listed below with their CPU time on two eqy jobs
(``python3 dv/mutants/prove.py ID``).

=====  ==========  =====  ========  ================================================================
ID     Top         Depth  CPU time  Reason
=====  ==========  =====  ========  ================================================================
M03    lv_ftq_ptr  5      19 s      The fault adds a leading zero to an operand that is already
                                    zero-extended, and the sum keeps its width
M16    lv_bpd_bim  1      2 s       ``2'b1`` has the value of ``1'b1``, and the sum is truncated to
                                    the pointer width. ``lv_bpd_bim`` is the smallest module that
                                    holds the line, and its RAM wrapper is read as a black box.
                                    Every register is matched, so depth 1 is a full proof. The same
                                    proof fails on a copy whose fault adds ``2'd2``
=====  ==========  =====  ========  ================================================================

The row of M30 leaves the group registers and ``lv_in_valid_q`` unmatched and matches the other
registers (``*_q``) and the outputs (``lv_conv_*``). The attempts on the current learner are
listed below. None of them gave an answer, so M30 is waived (section 7).

========================================================  ===================================
Attempt                                                   Outcome
========================================================  ===================================
Row as first written, one partition for each register     No answer within 1,200 s, twice
Fragments grouped, outputs unmatched (12 partitions)      4 partitions proved in 6 minutes,
                                                          then stopped
Outputs matched, one partition, sat strategy, depth 2     No answer within 1,500 s
Outputs matched, one partition, sby strategy with the     No answer within 1,500 s
smtbmc engine on yices, depth 2
Outputs matched, one partition, sby strategy with the     No answer within 900 s
abc pdr engine
Design against a copy of its netlist in which every       No answer within 900 s, with the
reader of a group register sees it masked by              sat strategy and with abc pdr
``lv_in_valid_q``, every register matched. This is the
first of three proofs that would replace the row
========================================================  ===================================

Each partition of the learner holds two cycles of the processing of a whole group, once for the
gold and once for the gate design. Their group registers are separate variables that are equal
only when ``lv_in_valid_q`` is nonzero, so the solver cannot merge the two copies of the
processing logic. The masked check needs a single cycle and still gave no answer, so the cost
lies in showing that the processing ignores the group registers while ``lv_in_valid_q`` is zero.

Waivers
=======

``dv/mutants/waivers.tsv`` may hold at most two mutants that are neither killed nor proved in the
run, each with its reason. It holds the two below.

M15 makes the shift of the speculative history also write the bit one position below the new
pointer, which is the position that the next shift writes. The pointer reaches that bit only by
a shift, which rewrites it, or by a repair or a restore to an older state, from which the bit
lies more than 1,408 positions back and outside every folded window (``doc/units/bpd.rst``,
Global history). The mutant is therefore equivalent under the history rules of the datasheet but
not as a circuit with free inputs, because a free ``lv_hist_fix_state`` can restore a younger
pointer, so no eqy proof of ``lv_bpd_hist`` alone can pass. A depth-3 attempt ran out of a
15-minute limit without an answer. The reason was checked by simulation. The mutant passes
``rand_1``, ``unit_bpd_repair`` and ``hist_deep``, in which the history checker compares every
repair exactly after up to 412 shifted bits.

M30 makes the learner load its group registers also in a cycle without a transfer. The group
registers are read only while ``lv_in_valid_q`` is nonzero, which takes a transfer in the cycle
before, and both versions load the transferred group in that cycle. eqy proved this on the
learner before the fix of its T3 stage in 440 s. On the current learner no proof gave an answer
(section 6), and the mutant passes the five ``unit_conv`` tests, whose model compares the stage,
the watch and every candidate field in each cycle, so M30 is waived without a proof.
