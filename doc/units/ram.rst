==================
RAM Wrappers
==================

.. sectnum::

Design
======

Every RAM in the block is instantiated through one of two wrappers in ``rtl/common/``.
``lv_ram_sp`` is a single-port RAM and ``lv_ram_1r1w`` has one read port and one write port.
Both take ``DEPTH`` and ``WIDTH`` and derive the address width ``ADDR_W`` from ``DEPTH``
(``$clog2(DEPTH)``, at least 1). ``ADDR_W`` is a parameter only because Verilog-2005 cannot
size a port from a local parameter, and it must not be overridden.

An array of at most 4,096 bits is built from flops. A larger array is tiled from ASAP7 SRAM
macros in depth and width. Neither the array contents nor the wrappers' own registers are reset,
and the wrappers have no reset port. Users must treat read data as garbage until they have
written the row, and must not depend on the contents after reset.

Single-port wrapper
===================

The single-port wrapper has the following ports.

==========  =========  ======  ===========================================================
Port        Direction  Width   Description
==========  =========  ======  ===========================================================
clk         in         1       Clock
lv_en       in         1       Access in this cycle
lv_we       in         1       The access is a write (read when low)
lv_addr     in         ADDR_W  Row
lv_wdata    in         WIDTH   Write data, the whole row is written
lv_rdata    out        WIDTH   Read data
==========  =========  ======  ===========================================================

A read (``lv_en`` high, ``lv_we`` low) in cycle *n* gives the row on ``lv_rdata`` in cycle
*n* + 1. The data stays on ``lv_rdata`` through idle and write cycles until the cycle after the
next read. A write does not change ``lv_rdata``, even when it hits the row that was last read.
There is no write mask.

1R1W wrapper
============

The 1R1W wrapper has the following ports.

==========  =========  ======  ===========================================================
Port        Direction  Width   Description
==========  =========  ======  ===========================================================
clk         in         1       Clock
lv_ren      in         1       Read in this cycle
lv_raddr    in         ADDR_W  Read row
lv_rdata    out        WIDTH   Read data
lv_wen      in         1       Write in this cycle
lv_waddr    in         ADDR_W  Write row
lv_wdata    in         WIDTH   Write data, the whole row is written
==========  =========  ======  ===========================================================

A read in cycle *n* gives the row in cycle *n* + 1, held until the cycle after the next read.
A read and a write of the same row in one cycle return the old data. The new data is seen by a
read in the next cycle or later.

Macro mapping
=============

For an array over 4,096 bits the wrapper picks one macro shape and uses it for every tile. Tiles
are arranged as ``ceil(DEPTH / rows)`` tile rows by ``ceil(WIDTH / bits)`` tile columns. The top
address bits select the tile row, whose tiles alone are enabled. Unused columns of the last tile
are written with zeros and never read.

The shape is the one with the lowest cost, where the cost of a shape is the number of tiles
times the sum of two terms: the macro outline from its LEF grown by a 2 um halo on every side,
and a fixed 100 um\ :sup:`2` for each macro's pin access and power straps. The fixed term keeps
a wide array in a few large macros instead of many narrow ones. On equal cost the earlier shape
in the table wins.

The single-port wrapper chooses from the one-port SRAM macros of the asap7 platform, all of
which have a LEF view, a Liberty model and a Verilog view.

==================  =====  =====  ==============  ===================================
Macro               Rows   Bits   Outline (um)    Used by
==================  =====  =====  ==============  ===================================
fakeram7_64x256     64     256    33.25 x 46.80   Instruction cache data
fakeram7_256x256    256    256    33.25 x 84.00
fakeram7_128x64     128    64     16.72 x 21.60
fakeram7_2048x39    2048   39     20.33 x 166.60
fakeram7_256x32     256    32     8.36 x 42.00
fakeram7_256x34     256    34     8.93 x 42.00
fakeram7_64x21      64     21     5.51 x 11.20
fakeram7_64x25      64     25     13.11 x 6.00
fakeram7_64x28      64     28     14.63 x 6.00
==================  =====  =====  ==============  ===================================

The 1R1W wrapper chooses from the register-file macros, whose write mask it ties high.

==================  =====  =====  =============
Macro               Rows   Bits   Outline (um)
==================  =====  =====  =============
fakeregfile_128x64  128    64     8.36 x 33.60
fakeregfile_64x64   64     64     8.36 x 28.00
fakeregfile_32x46   32     46     6.08 x 16.80
==================  =====  =====  =============

The following results of the rule were checked in simulation.

=====================  ============================  ======================================
Array (rows x bits)    Single-port                   1R1W
=====================  ============================  ======================================
64 x 256               1 x fakeram7_64x256           4 x fakeregfile_64x64
1024 x 40              8 x fakeram7_128x64           8 x fakeregfile_128x64
256 x 100              3 x fakeram7_256x34           4 x fakeregfile_128x64
50 x 100               4 x fakeram7_64x25            2 x fakeregfile_64x64
=====================  ============================  ======================================

Macro behaviour
===============

Read data of the macros is valid after a read and undefined after an idle or write cycle. The
wrapper therefore registers the last read and selects that register until the next read, so
the hold described above does not depend on the macro. This costs ``WIDTH`` flops for each
wrapper that maps to macros.

The wrappers connect the macros by the pin names of their LEF and Liberty views. The platform's
Verilog views of ``fakeregfile_128x64`` and ``fakeregfile_64x64`` describe a one-port memory
(``addr_in``, ``we_in``, ``ce_in``) and disagree with the LEF and Liberty views, which are 1R1W
(``raddr_in``, ``waddr_in``, ``wmask_in``, ``rclk``, ``wclk``). The platform's Verilog views are
not used. Simulation uses the models in ``dv/models/asap7/``, one for each macro, which drive
unknown read data after every cycle without a read and return old data when the 1R1W read and
write hit one row. Simulation and lint file lists must therefore include ``dv/models/asap7/``. Synthesis treats the macros as black boxes with their Liberty timing. The
same-row behaviour of the 1R1W macros is an assumption that the Liberty view cannot confirm.

Verification
============

A random testbench compared both wrappers with a reference array at 64 x 256, 1024 x 40,
50 x 100, 64 x 44, 16 x 8 and 256 x 100, over 20,000 cycles of random reads, writes and idle
cycles, in the simulator and in Verilator. It checks every read result in the cycle after the
read and again in every following cycle until the next read. A copy of the single-port wrapper
without the hold register failed it. The testbench is not yet part of the committed suite.
