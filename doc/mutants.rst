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

Every mutant that runs in CI is killed or waived. M02 was first caught by ``unit_ftq_rinit``.
Once the swap type joined the FTQ testbench's stimulus that run no longer reached the fault, so
the table now names ``unit_ftq_redir``, which kills it (``unit_ftq_guard`` does too). Line
numbers in the table follow later edits of the files. Two mutants are waived as equivalent, with
their reasons in ``dv/mutants/waivers.tsv``: M03 adds a leading zero to an operand that is
already zero-extended, and M16 replaces ``1'b1`` by ``2'b1``. Of the mutants run outside CI by
``make mutants MUTANT_UNITS="btb bpd itlb align"``, the three below survive their top-level tests
and are test gaps.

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
