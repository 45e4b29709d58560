# Livingston-FE

Livingston-FE is the decoupled front end and rename subsystem of a six-wide out-of-order RV64GC
core. It predicts fetch blocks ahead of fetch, reads 32 bytes a cycle from a 64 KiB instruction
cache, cuts and expands RV64GC instructions, decodes them and renames up to six micro-ops a cycle
onto 224 integer and 192 FP physical registers. The back end and the L2 are testbench models.

## Block diagram

```
            back-end redirect, resolutions, retirements
                 |                     |
                 v                     v
   +--------+  +----------------------------+  +--------+
   | lv_btb |<>|  lv_ftq: PC, FTQ (48),     |<>| lv_bpd |
   |  L0,   |  |  redirects, snapshots (16),|  | bimodal|
   |  BTB,  |  |  training queue (64)       |  | history|
   |  RAS   |  +----------------------------+  +--------+
   +--------+        | f0 fetch, prefetch
                     v
   +---------+   +-----------------------------+    AXI4 read, 128 bit
   | lv_itlb |<->| lv_icache: 64 KiB, 8 ways,  |<------------------> L2
   | 64 ent. |   | 8 fill buffers              |
   +---------+   +-----------------------------+
       ^ PTW port        | 32 bytes a cycle
       v                 v
   walker        +-----------------------------+
                 | lv_align: predecode, RVC,   |
                 | straddles, buffer           |
                 +-----------------------------+
                         | six instructions
                         v
                 +-----------------------------+
                 | lv_dec: six-wide decode,    |
                 | checkpoint allocation       |
                 +-----------------------------+
                         |
                         v
                 +-----------------------------+
                 | lv_ren: RATs, free lists,   |   six micro-ops, valid/ready
                 | 16 checkpoints              |-------------------------------> back end
                 +-----------------------------+
```

## Documents

The specification is in `doc/` (reStructuredText): `doc/interface.rst` for the ports and their
rules, `doc/microarchitecture.rst` for the pipeline and unit interfaces, one chapter per unit in
`doc/units/`, `doc/testplan.rst` for the tests and `doc/design_review.rst` for the review
findings. The team's tool commands and versions are in `tools/` (see `tools/README.rst`).

## Building and testing

The test command is:

```
make ci
```

It runs `lint` (Verilator -Wall and slang on the shipped build), `elab` (the synthesis front end
reads the whole design and refuses latches, combinational loops, undriven and multiply driven
nets) and `test` (unit and top-level tests in the simulator). `.ci/run` installs what these need
and calls it.
