==========================
Livingston-FE Design Guide
==========================

Livingston-FE is the decoupled front end and rename subsystem of a six-wide out-of-order RV64GC
core. The chapters below specify it.

.. toctree::
   :maxdepth: 1

   interface
   microarchitecture
   predication
   units/ftq
   units/bpd
   units/btb
   units/icache
   units/itlb
   units/align
   units/uopc
   units/pred
   units/dec
   units/rgn
   units/conv
   units/ren
   units/ram
   units/crit
   units/thr
   units/csr
   units/unit_tests
   testbench
   tlm
   testplan
   units/formal
   mutants
   synthesis
   design_review
