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
   units/pred
   units/dec
   units/ren
   units/ram
   units/unit_tests
   testbench
   testplan
   units/formal
   mutants
   synthesis
   design_review
