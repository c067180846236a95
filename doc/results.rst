Results
=======

Synthesis and timing
--------------------

Each unit is synthesized on its own with ``make synth TOP=<unit>
PARAMS="<name>=<value> ..."``. Yosys reads the RTL with its slang front end,
maps it to the ASAP7 RVT standard cells with the slow-corner (SS) NLDM
libraries, and OpenSTA checks setup at the 600 MHz clock (1667 ps). The RAM
macros are black boxes that keep their Liberty timing. The interface ports
of the unit become flat ports, and every input and output carries an
external delay of 500 ps (30% of the period), so a path from an input
straight to an output has 667 ps inside the unit. The reset input is not
timed, because its buffer tree is built only in layout.

The netlist has no placement, wires or clock tree, and the only buffers in
it are the ones that abc inserts. A net that drives many RAM macro pins is
left unbuffered by abc and shows a slew far over the library limit, so its
paths are far slower here than after layout. Such paths are marked in the
table below.

Area is the standard-cell area that Yosys reports from the Liberty files.
It excludes the RAM macros, which are listed by count.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
     - Worst slack (ps)
     - Failing end points
     - Cell area (µm²)
     - Flip-flop area (µm²)
     - RAM macros
   * - ``bnc_amap``
     - none
     - 200.5
     - 0
     - 5,103
     - 1,587
     - none
   * - ``bnc_csr``
     - none
     - 155.1
     - 0
     - 2,002
     - 921
     - none
   * - ``bnc_lbp``
     - ``LB_ENTRIES=64``
     - 59.7
     - 0
     - 28,848
     - 14,857
     - none
   * - ``bnc_lbp``
     - ``LB_ENTRIES=256``
     - 25.1
     - 0
     - 6,676
     - 2,393
     - 8 fakeram7_64x256
   * - ``bnc_fpl``
     - defaults
     - 65.9
     - 0
     - 20,792
     - 9,877
     - 8 fakeram7_64x256
   * - ``bnc_sla``
     - defaults
     - 52.5
     - 0
     - 9,597
     - 4,491
     - none
   * - ``bnc_rld``
     - ``RLD_SETS=512 DIR_BANKS=1``
     - 483.2
     - 0
     - 3,979
     - 1,367
     - 6 fakeram7_256x256
   * - ``bnc_rld``
     - ``RLD_SETS=8192 DIR_BANKS=4``
     - 458.0
     - 0
     - 13,254
     - 4,751
     - 64 fakeram7_2048x39
   * - ``bnc_exd``
     - ``EXD_SETS=512 DIR_BANKS=1``
     - 3.6
     - 0
     - 6,526
     - 2,149
     - 8 fakeram7_256x256
   * - ``bnc_exd``
     - ``EXD_SETS=8192 DIR_BANKS=4``
     - -179.6 (unbuffered macro enables), -93.3 without them
     - 109, of which 92 are macro enables
     - 24,467
     - 8,143
     - 92 fakeram7_2048x39
   * - ``bnc_ht``
     - defaults
     - -1624.8
     - 21,163
     - not recorded
     - not recorded
     - none

At ``LB_ENTRIES=64`` each data bank of the line buffer pool holds exactly
4,096 bits, so the RAM wrapper builds it from flip-flops. That is why the
small pool is larger than the full-size one.

``bnc_rrt`` and ``bnc_ise`` have not been synthesized on their own yet.

Failing paths
-------------

The following paths miss 1667 ps in the runs above.

- ``bnc_exd`` at 8192 sets and four banks: one gate drives the chip enable of
  all 23 macros of a bank. The logic before it takes 392 ps and the rest is
  unbuffered fanout, which the layout flow buffers. The -93.3 ps register
  path of the same run went from the victim pointer through the row update
  to the count of removed busy marks. That count now sits a stage later;
  the run has not been repeated since.
- ``bnc_ht``: picking one of its 64 entries and eviction buffer entries and
  reading that entry's fields out in the same cycle, and deciding in the
  cycle of the directory answer, give paths of up to about 3.3 ns. An
  attempt that registered every pick and the directory answer reached
  -394.6 ps with 9 failing end points, but it added three cycles to the home
  tracker's share of the home path, which would put the home path over its
  16 cycles, so it is not part of the design.

The remote-line directory shares the bank pipeline, but it keeps its busy
marks in the RAM, so it has no mark count on this path and passes.
