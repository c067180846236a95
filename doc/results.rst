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
left unbuffered by abc and shows a slew far over the library limit. The
directory banks therefore register the enable, write enable and address of
their RAM inside the RAM wrapper, one flop for every six macros, and their
macro pins are driven straight from these flops.

The commit column names the commit that was synthesized. Rows without one
were taken before commits were recorded with the figures.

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
     - Commit
   * - ``bnc_amap``
     - none
     - 200.5
     - 0
     - 5,103
     - 1,587
     - none
     - not recorded
   * - ``bnc_csr``
     - none
     - 155.1
     - 0
     - 2,002
     - 921
     - none
     - not recorded
   * - ``bnc_lbp``
     - ``LB_ENTRIES=64``
     - 59.7
     - 0
     - 28,848
     - 14,857
     - none
     - not recorded
   * - ``bnc_lbp``
     - ``LB_ENTRIES=256``
     - 25.1
     - 0
     - 6,676
     - 2,393
     - 8 fakeram7_64x256
     - not recorded
   * - ``bnc_fpl``
     - defaults
     - 65.9
     - 0
     - 20,792
     - 9,877
     - 8 fakeram7_64x256
     - not recorded
   * - ``bnc_sla``
     - defaults
     - 52.5
     - 0
     - 9,597
     - 4,491
     - none
     - not recorded
   * - ``bnc_rld``
     - ``RLD_SETS=512 DIR_BANKS=1``
     - 470.2
     - 0
     - 4,400
     - 1,502
     - 6 fakeram7_256x256
     - ``cba2cad``
   * - ``bnc_rld``
     - ``RLD_SETS=8192 DIR_BANKS=4``
     - 373.1
     - 0
     - 15,215
     - 5,326
     - 76 fakeram7_2048x39
     - ``a5dba5e``
   * - ``bnc_exd``
     - ``EXD_SETS=512 DIR_BANKS=1``
     - 153.4
     - 0
     - 6,541
     - 2,152
     - 8 fakeram7_256x256
     - ``f73a31f``
   * - ``bnc_exd``
     - ``EXD_SETS=8192 DIR_BANKS=4``
     - 228.8
     - 0
     - 24,354
     - 8,210
     - 92 fakeram7_2048x39
     - ``af11a21``
   * - ``bnc_ht``
     - defaults
     - -1624.8
     - 21,163
     - 22,384
     - 7,707
     - none
     - ``72843dd``
   * - ``bnc_ht``
     - defaults
     - -1661.3
     - 24,296
     - 27,570
     - 8,750
     - none
     - ``b570328``
   * - ``bnc_ise``
     - defaults
     - 203.1
     - 0
     - 2,773
     - 835
     - none
     - ``e283d9a``
   * - ``bnc_rrt``
     - defaults
     - not measured
     -
     -
     -
     -
     - ``e283d9a``

At ``LB_ENTRIES=64`` each data bank of the line buffer pool holds exactly
4,096 bits, so the RAM wrapper builds it from flip-flops. That is why the
small pool is larger than the full-size one.

``bnc_rrt`` at ``e283d9a`` stops in the Yosys front end, because
``rtl/rrt/bnc_rrt.sv`` uses seven registers before it declares them, so it
has no timing figure.

The whole block at the default parameters (``make synth TOP=bnc_top``,
commit ``a584b98``) has no figure yet. On a shared machine that run was
still in Yosys's coarse optimization after 80 minutes, so the standard-cell
area, the macro count and the worst slack of ``bnc_top`` remain to be
measured. A run at ``2977ebd`` of ``bnc_rrt`` alone was likewise not
finished.

Failing paths
-------------

The following paths miss 1667 ps in the runs above.

- ``bnc_ht``: picking one of its 64 entries and 32 eviction buffer entries
  and reading that entry's fields out in the same cycle, and deciding in
  the cycle of the directory answer, give register-to-register paths of up
  to about 3.0 ns. The worst runs from ``res_valid_q`` through the decision
  pick, the entry read and ``bnc_ht_decide`` into ``acks_wait_q``. The
  eviction credit count (``alloc_out_q``), the snoop answer pick and the
  invalidation mask of the forward pick follow at 2.8 to 2.9 ns. An earlier
  attempt that registered every pick and the directory answer reached
  -394.6 ps with 9 failing end points, but it added three cycles to the
  home tracker's share of the home path, which would put the home path over
  its 16 cycles, so it is not part of the design. The socket snoop handling
  added after ``72843dd`` (a pick of the entry beside which a snoop is
  served, and a write from the snoop's decision into that entry) lies on
  the same decision path and has not been synthesized.

At ``b570328`` (the home tracker split into ``bnc_ht_intake``,
``bnc_ht_work`` and ``bnc_ht_table``, with the socket snoop handling added
after ``72843dd``) ``bnc_ht`` misses by 1661.3 ps. Its worst path runs from
an invalidation mask bit in ``u_table`` through the forward pick and the
read of the picked entry to the forward packet output, which carries the
500 ps output delay. The Yosys flip-flop area there is rounded to three
digits (8.75E+03). The later commits of the home tracker were not
synthesized.

``bnc_exd`` at 8192 sets and four banks missed by 123.0 ps at ``72843dd``,
on the chip enable of all 23 macros of a bank, driven by one gate. With the
registered RAM controls it passes, and its worst path (228.8 ps of slack)
runs from the victim pointer through the victim choice into the new row in
``MOD``.

Home request rate
-----------------

``make test-top_one_home_throughput`` offers 0.45 requests per cycle to one
controller's home ("Verification", Home-only throughput). The rate is the
number of requests completed over the 8000-cycle window.

.. list-table::
   :header-rows: 1

   * - Commit
     - Directory operations per FRESH or GONE request
     - Sustained rate (requests per cycle)
     - Backlog over the window
     - Result
   * - as recorded at ``47d4f42``
     - 3
     - 0.304
     - grows
     - fail
   * - ``b71560d``
     - 2
     - 0.446
     - 37 to 71 (limit +64)
     - pass
   * - ``5da9225``
     - 2
     - 0.446
     - 37 to 71 (limit +64)
     - pass

The one-operation sequencing in "Architecture" (Home directory sequencing)
is not built yet, so no rate is measured for it.
