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
of its mutants was run. ``make mutants`` runs every mutant of the units in ``MUTANT_UNITS``
against its test. A failing test kills the mutant. A build error or a wall-clock time-out is
never counted as a kill.

Shares
======

The 30 mutants are shared among the units as listed below. A unit's share joins CI in the
landing where its own tests first pass.

=========  =====  =============================================================================
Unit       Share  State
=========  =====  =============================================================================
lv_ftq     3      Drawn (M01 to M03), run in CI
lv_ren     3      Drawn (M04 to M06), run in CI
lv_dec     2      Drawn (M07, M08), run in CI
lv_icache  3      Drawn (M09 to M11), run in CI
lv_btb     3      Drawn (M12 to M14), run outside CI because the unit has no testbench of its own
lv_bpd     2      Drawn (M15, M16), run outside CI for the same reason
lv_itlb    2      Drawn (M17, M18), run outside CI for the same reason
lv_align   3      Drawn (M19 to M21), run outside CI for the same reason
lv_crit    1      Drawn (M24), run in CI
lv_conv    2      Drawn (M29, M30), run in CI
lv_pred    3      Drawn (M26 to M28), run in CI
lv_thr     2      Drawn (M22, M23), run in CI
lv_csr     1      Drawn (M25), run in CI
=========  =====  =============================================================================

Results
=======

``make mutants`` runs the units in ``MUTANT_UNITS`` (ftq ren dec icache thr crit csr pred conv)
and fails unless every mutant is killed, proved or waived. A mutant that survives its drawn test
is run against the test added for it in ``dv/mutants/added.tsv``, if there is one, and then
against its equivalence proof in ``dv/mutants/proofs.tsv``, unless it is waived. The drawn test
stays in the table. The run below took 33 s for the units other than ``lv_conv`` and 492 s for
``lv_conv``, nearly all of it the proof of M30 (section 5). M30 is therefore waived in the CI run,
and ``make mutant-proofs`` runs every proof of the list outside CI.

======  =======  ========  ===================  =============================================
ID      Unit     Result    Test                 Note
======  =======  ========  ===================  =============================================
M01     ftq      Killed    unit_ftq_s1
M02     ftq      Killed    unit_ftq_redir       ``unit_ftq_guard`` kills it too
M03     ftq      Proved    unit_ftq_s1          Survives its test, proof in section 5
M04     ren      Killed    unit_ren_s1
M05     ren      Killed    unit_ren_s1
M06     ren      Killed    unit_ren_s1
M07     dec      Killed    isa_ldst
M08     dec      Killed    unit_ren_s1
M09     icache   Killed    unit_icache_err
M10     icache   Killed    unit_icache_s1
M11     icache   Killed    unit_icache_s1
M22     thr      Killed    unit_thr_rand1
M23     thr      Killed    unit_thr_rand1
M24     crit     Killed    unit_crit_rand1
M25     csr      Killed    csr_map              Survives its test, killed by ``unit_csr_evt``
M26     pred     Killed    unit_pred_rgn
M27     pred     Killed    unit_pred_rgn
M28     pred     Killed    unit_pred_rgn        Survives its test, killed by ``unit_pred_match``
M29     conv     Killed    unit_conv_mix
M30     conv     Waived    unit_conv_mix        Survives its test, proof in section 5 open
======  =======  ========  ===================  =============================================

M02 was first caught by ``unit_ftq_rinit``. Once the swap type joined the FTQ testbench's
stimulus that run no longer reached the fault, so the table names ``unit_ftq_redir``. Line
numbers in the table follow later edits of the files.

The mutants of ``lv_btb``, ``lv_bpd``, ``lv_itlb`` and ``lv_align`` run outside CI, because
these units have no testbench of their own, by ``make mutants MUTANT_UNITS="btb bpd itlb
align"``. Their tests are top-level programs. The three below survive them and are test gaps.

=====  =====================================================================================
ID     Fault and why it survives
=====  =====================================================================================
M12    Main BTB pseudo-LRU update of the second tree level inverted. It only changes the
       victim way, and no test measures replacement in a set with more than four blocks
M13    L0 BTB random replacement also on writes that hit or find a free entry. It only
       changes which L0 entries survive, and the bandwidth kernels still meet their targets
M15    History write of one bit below the new pointer. The bit lies outside the history
       window and is rewritten by the next shift before it is read, so it is believed to be
       equivalent, but no proof has been run
=====  =====================================================================================

Added tests
===========

Each test below was written for a survivor from the unit's chapter, not from the RTL, and is
registered in the unit's ``unit.mk``.

================  ======  ===================================================================
Test              Kills   Stimulus and check
================  ======  ===================================================================
unit_pred_match   M28     ``lv_pred_match`` alone with a fixed table for each batch of 12
                          blocks. Guards are placed in the block's window, in the next one
                          and just outside, and block windows end in runs of ones so that
                          the next window is reached through carries over whole bytes. Every
                          slot's entry vector, hit, apply and taken-first bits are compared
                          with a model in which a guard is in the block when it lies in the
                          16 halfwords from the block start
unit_csr_evt      M25     ``lv_csr_evt`` alone under a back end that dispatches groups with
                          at most one checkpoint, resolves two a cycle, flushes younger
                          checkpoints and reuses the lowest free index after three cycles.
                          The three misprediction events are compared every cycle with the
                          type each checkpoint was dispatched with
================  ======  ===================================================================

M28 breaks the carry of the next-window compare, which ``unit_pred_rgn`` never reaches because
its guards lie in the block's own window. M25 makes every slot of a transferred group write the
type table, and a slot without a checkpoint carries index 0, so the type of checkpoint 0 is
lost. The top-level tests check the misprediction counters only as lower bounds.

Equivalence proofs
==================

A survivor in ``dv/mutants/proofs.tsv`` is proved equivalent by eqy (``dv/mutants/prove.py``).
The gold design is a copy of ``rtl/`` and the gate design the same copy with the mutant's line,
both under ``build/mutants/<id>/proof``. The row names the top module, the files read in full,
those read as black boxes, the registers left unmatched and the depth of the induction of the
sat strategy. A proof passes only when eqy exits 0 with the verdict PASS within 1,200 s, and
``make mutants`` counts the mutant as proved only when its proof passes in the same run. The
proofs are listed below with their time on two eqy jobs (``python3 dv/mutants/prove.py ID``).

=====  ==========  ======  ========================================================================
ID     Top         Time    Reason
=====  ==========  ======  ========================================================================
M03    lv_ftq_ptr  14 s    The fault adds a leading zero to an operand that is already
                           zero-extended, and the sum keeps its width
M16    lv_bpd      125 s   ``2'b1`` has the value of ``1'b1``, and the sum is truncated to the
                           pointer width. ``lv_bpd`` is the smallest module that holds the line,
                           and its sub-modules and RAM wrapper are read as black boxes
M30    lv_conv     440 s   The fault also loads the group registers in cycles without a transfer.
                           They are read only while ``lv_in_valid_q`` is nonzero, which takes a
                           transfer in the cycle before, and both versions load that group. The
                           group registers and ``lv_in_valid_q`` are left unmatched and only
                           registers are matched, so the induction covers the cycle of the load
=====  ==========  ======  ========================================================================

The row of M30 was also applied to M29, which changes the same module and is killed by its
test, and that proof fails (eqy exit 2, verdict FAIL), so the unmatched registers do not make
every fault pass.

Waivers
=======

``dv/mutants/waivers.tsv`` may hold at most two mutants that are neither killed nor proved in the
run, each with its reason. It holds M30, whose proof passed in 440 s on the learner before the
fix of its T3 stage. On the current learner the same proof reached the 20-minute limit of ``make
mutant-proofs`` without an answer, twice, so M30 is at present waived without a proof.
