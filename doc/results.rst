Results
=======

Synthesis and timing
--------------------

Each unit is synthesized on its own with ``make synth TOP=<unit>
PARAMS="<name>=<value> ..."``. Yosys reads the RTL with its slang front end,
maps it to the ASAP7 RVT standard cells with the slow-corner (SS) NLDM
libraries, and OpenSTA checks setup at the 600 MHz clock (1667 ps). The RAM
macros are black boxes that keep their Liberty timing. The interface ports
of the unit become flat ports. Each port of a unit carries the external
delay that ``syn/port_budgets.tsv`` gives it ("Architecture", Unit
boundaries), so that the two ends of a connection never use more than one
period between them. The timing script lists the worst path through each
port bus with its depth and the part of the period that the unit uses in
``ports.rpt``. A module that the table does not name, such as one part of
a unit, gets ``SYN_IO_PERCENT`` of the period (30%) on every port. The
reset input is not timed, because its buffer tree is built only in layout.

The unit rows of the first table below were taken with 30% on every port
of the unit, before the table of budgets existed. With 30% on both sides
a path through two units could use 140% of the period and still pass both
runs, which is why the whole block failed where its units passed.

The whole block is synthesized with ``make synth TOP=bnc_top``, which keeps
its units apart until they are mapped (``SYN_KEEP_UNITS=1``, the default for
``bnc_top``). A first Yosys run reads the block with its hierarchy,
flattens each unit into one module and writes the ten units to one RTLIL
file. Each unit is then optimized and mapped by a Yosys run of its own,
``SYN_JOBS`` runs at a time (default 2), largest unit first. A last run maps
the logic of ``bnc_top`` itself around black boxes of its units and puts the
mapped unit netlists in their place. The netlist keeps each unit as a module
of its own, because flattening the whole block in Yosys needed more than
8 GB and was stopped by the kernel twice on a 23 GB machine, and OpenSTA
times the hierarchy as it is, every path across units included. Nothing is
optimized across a unit boundary, which can only cost area and slack. The hierarchy
mode of the front end drives every modport output that a submodule leaves
undriven with an all-x buffer, which would override the real driver of the
net after flattening. The script drops these buffers and stops if any net
still has two drivers. The joined netlist must contain library cells and
RAM macros only, or the run fails.

The unit runs leave out Yosys's FSM search. Flattened at the start, the
block spent 11 minutes reaching it, and it then took about 3 s for each
candidate register. On ``bnc_rrt`` alone it takes under a second a
register and recodes none. abc runs Yosys's default script for a Liberty
library with a delay target, and prints the time of each of its steps to
the log of the unit (``unit_<n>.log``). ``SYN_ABC_SIZE_ITERATIONS`` bounds
abc's gate upsizing and is left at abc's own default of 1000.

On ``bnc_amap``, whose two lookups are instances of their own, the split
flow (``make synth TOP=bnc_amap SYN_KEEP_UNITS=1`` at ``9359627``) gives
153.5 ps of slack and 5,142 µm². The flat run gave 200.5 ps and 5,103 µm²
at ``83b9c10``.

The netlist has no placement, wires or clock tree, and the only buffers in
it are the ones that abc inserts. A net that drives many RAM macro pins is
left unbuffered by abc and shows a slew far over the library limit. The
directory banks therefore register the enable, write enable and address of
their RAM inside the RAM wrapper, one flop for every six macros, and their
macro pins are driven straight from these flops. The timing script lists the
cell that drives each macro control pin in ``macro_controls.rpt`` beside
the other reports, and gives the largest number of macro pins on one
driver in ``summary.rpt``.

Besides the worst paths over all end points (``paths.rpt``), the timing
script lists the worst paths from a register or RAM macro to another
(``paths_internal.rpt``) and counts their failing end points in
``summary.rpt``.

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
     - 31.1
     - 0
     - 6,682
     - 2,393
     - 8 fakeram7_64x256
     - ``e1a5a06``
   * - ``bnc_lbp``
     - ``LB_ENTRIES=256``
     - -22.0
     - 2
     - 6,702
     - 2,399
     - 8 fakeram7_64x256
     - ``6bf2f51``
   * - ``bnc_lbp``
     - ``LB_ENTRIES=256``
     - 151.9
     - 0
     - 6,717
     - 2,397
     - 8 fakeram7_64x256
     - ``55aa1b7``
   * - ``bnc_fpl``
     - defaults
     - 112.3
     - 0
     - 22,200
     - 10,294
     - 8 fakeram7_64x256
     - ``b899cb8``
   * - ``bnc_sla``
     - defaults
     - 102.8
     - 0
     - 18,501
     - 8,408
     - none
     - ``5a92fae``
   * - ``bnc_sla``
     - defaults
     - 52.2
     - 0
     - 19,438
     - 8,877
     - none
     - ``69c99da``
   * - ``bnc_sla``
     - defaults
     - 51.3
     - 0
     - 19,441
     - 8,876
     - none
     - ``077d16b``
   * - ``bnc_sla``
     - defaults
     - -54.1
     - 6
     - 20,623
     - 9,050
     - none
     - ``8f3b9b0``
   * - ``bnc_sla``
     - defaults
     - 11.1
     - 0
     - 20,649
     - 9,062
     - none
     - ``83dce31``
   * - ``bnc_sla``
     - defaults
     - 59.8
     - 0
     - 20,669
     - 9,087
     - none
     - ``6bf2f51``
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
     - ``e1a5a06``
   * - ``bnc_rld``
     - ``RLD_SETS=8192 DIR_BANKS=4``
     - 328.8
     - 0
     - 17,992
     - 6,230
     - 80 fakeram7_2048x39
     - ``d3ae3ab``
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
     - 453.2
     - 0
     - 25,497
     - 8,297
     - 92 fakeram7_2048x39
     - ``fa301b8``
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
   * - ``bnc_ht``
     - defaults
     - -1040.2
     - 6,887
     - 28,450
     - 8,846
     - none
     - ``9a9ad37``
   * - ``bnc_ht``
     - defaults
     - -1040.2
     - 7,110
     - 28,470
     - 8,890
     - none
     - ``8f3b9b0``
   * - ``bnc_ht``
     - defaults
     - -481.2
     - 969
     - 29,457
     - 9,350
     - none
     - ``6c47bc8``
   * - ``bnc_ht``
     - defaults
     - -365.9
     - 1,318
     - 29,160
     - 9,350
     - none
     - ``73f68b7``
   * - ``bnc_ht``
     - defaults
     - -311.0
     - 145
     - 29,048
     - 9,350
     - none
     - ``d4348a2``
   * - ``bnc_ht``
     - defaults
     - -405.9
     - 1,159
     - 29,118
     - 9,529
     - none
     - ``83dce31``
   * - ``bnc_ht``
     - defaults
     - -39.8
     - 54
     - 29,009
     - 9,599
     - none
     - ``909532f``
   * - ``bnc_ise``
     - defaults
     - 166.9
     - 0
     - 2,738
     - 837
     - none
     - ``47d4f42``
   * - ``bnc_rrt``
     - defaults
     - -883.7
     - 12,508
     - 36,184
     - 9,773
     - none
     - ``47d4f42``
   * - ``bnc_rrt``
     - defaults
     - -387.9
     - 147
     - 36,109
     - 9,874
     - none
     - ``8ebf4da``
   * - ``bnc_rrt``
     - defaults
     - -410.6
     - 120
     - 34,693
     - 9,890
     - none
     - ``0a5e9c7``
   * - ``bnc_rrt``
     - ``RRT_ENTRIES=16``
     - -10.0
     - 10
     - 9,374
     - 2,910
     - none
     - ``0a5e9c7``
   * - ``bnc_rrt``
     - ``RRT_ENTRIES=16``
     - 0.9
     - 0
     - 9,254
     - 2,900
     - none
     - ``aa73bcb``

In ``bnc_fpl`` the flop ``u_status.err_detail_q[30]`` drives a net over
the slew and load limits of the library (423.9 ps against 320 ps). No path
fails because of it, and layout buffers such a net.

The ``bnc_sla`` run (``make synth TOP=bnc_sla``) at ``69c99da`` has the
eight-beat data window and the registered snoop hold. Before the hold was
registered, the compare of the snoop's line with the 32 CompAck table
entries fed the flit packer directly. Its worst path runs from the
table's valid bits through the free-entry pick and the completion
arbitration into the use-once flags of the table (52.2 ps of slack). The
registered hold keeps every snoop a cycle at the head of its queue. With
it, top_random_1 and top_random_7 failed their stimulus checks because the
controller never ran out of SNP credit, which that cycle can explain, so
the hold was taken out again without a further run. The compare feeds the
packer as at ``5a92fae``, where it passed. The
flop ``u_req.err_class_q[1]`` drives a net over the slew and load limits
(354.1 ps against 320 ps), which layout buffers.

``make synth TOP=bnc_sla`` at ``077d16b``, after the revert, passes with
51.3 ps. Its worst path again runs from the CompAck table's valid bits into
its use-once flags. The worst path into the flit packer runs from the head
of the request line queue into the packer's owed CompAck flags, with 69.2
ps. ``u_req.err_class_q[1]`` still drives a net over the slew limit (354.5
ps).

``make synth TOP=bnc_sla`` at ``8f3b9b0``, which holds the uncached path,
the owed CompAck flags and the snoop error flag added since ``077d16b``,
misses by 54.1 ps with six failing end points, all register to register.
Every one runs from the packer's owed CompAck flags (``u_tx.u_pack.owed_q``)
through a chain of about twenty OR gates, which picks the next owed
CompAck, into its index register ``u_tx.u_pack.ack_index_q``. No fix has
been tried. ``u_req.err_class_q[1]`` again drives a net over the slew limit
(354.5 ps).

At ``83dce31`` the same run passes with 11.1 ps, and its worst path still
runs from the owed CompAck flags into ``u_tx.u_pack.ack_index_q``, 27 cells
deep. At ``6bf2f51`` the packer holds one owed tag per group of eight tags
ahead of the held CompAck, so each search covers eight flags or the 17
group registers, and ``make synth TOP=bnc_sla`` passes with 59.8 ps. Its
worst paths now run from the head of the request line queue through the
slot fill into the packer's group registers and owed flags, followed by the
CompAck table's valid bits into its use-once flags (62.5 ps). The snoop
arrival flag to the home tracker leaves from a flop at the same commit.
``u_req.err_class_q[1]`` still drives a net over the slew limit (354.5 ps).

``make synth TOP=bnc_lbp`` at ``6bf2f51``, whose pool is the one that the
whole block at ``8f3b9b0`` holds, misses by 22.0 ps at two output ports.
Both failing paths run from a client's reservation request to another
client's reservation grant through the class compare, the per-class
round-robin pick, the round-robin pick of the shared part and the merge of
the class grants, 16 cells deep. At ``55aa1b7`` the pool orders its clients
by their last grant and reads each class's state from flops, so a grant
is a few gates behind its request, and the run
passes with 151.9 ps. Its worst paths run from a client's reservation class
to another client's grant, 10 cells deep. In the whole block the RRT's class
is a constant, so only its request and its grant remain on that path. The
free inputs end in the pool's usage counters and free map, so the pool sends
nothing back to a freeing client in the same cycle.

At ``LB_ENTRIES=64`` each data bank of the line buffer pool holds exactly
4,096 bits, so the RAM wrapper builds it from flip-flops. That is why the
small pool is larger than the full-size one.

The ports of ``bnc_top`` take their delays from ``syn/bnc_top.sdc`` in
place of the 30% of the unit runs, and the timing script stops if a port is
left out of its groups. The socket link and the fabric ports are captured
in a flop at the port and leave from a flop, so their partners get most of
the cycle. The APB inputs feed the register decode and the address map
write in the same cycle and keep the unit budget. The minimum delays are 0
ps on every port, so hold is checked as if each partner flop sat at the
port. Before layout the reset input is not timed.

.. list-table::
   :header-rows: 1

   * - Ports
     - Maximum delay (ps)
     - Reason
   * - ``sl_rx_*``, ``fab0_rx_*``, ``fab1_rx_*`` in
     - 1000.2 (60%)
     - Captured in a flop at the port, behind at most a load enable or one
       AND gate
   * - ``psel``, ``penable``, ``pwrite``, ``paddr``, ``pwdata``, ``pstrb`` in
     - 500.1 (30%)
     - Decoded in the cycle they arrive
   * - ``rst_n`` in
     - 500.1 (30%)
     - From a synchronizer flop, buffered in layout
   * - ``sl_tx_*``, ``fab0_tx_*``, ``fab1_tx_*`` out
     - 1000.2 (60%)
     - Driven straight from a flop
   * - ``prdata``, ``pready``, ``pslverr``, ``irq_err`` out
     - 833.5 (50%)
     - Driven from a flop, and the bridge needs half the cycle for its read
       mux

The whole block at the default parameters was synthesized once, at
``9359627``, with ``make synth TOP=bnc_top`` (split flow, two unit runs at a
time). The first run took 327 s, and the ten unit runs were done after
7,105 s on a machine that other jobs kept at a load of 23 to 45 on its 8
cores. The join run and OpenSTA were then started again by hand with the
same settings, because the make run had been stopped during the join. They
took 467 s and 393 s. The two large units took about 32 minutes
of CPU time each (word-level optimization 9.9 and 6.2 minutes, abc about 23
and 25 minutes).

.. list-table::
   :header-rows: 1

   * - ``bnc_top`` at ``9359627``, default parameters
     - Value
   * - Standard-cell area without macros
     - 155,044 µm² (53,770 µm² of it flip-flops)
   * - RAM macros
     - 184 (168 ``fakeram7_2048x39`` and 16 ``fakeram7_64x256``)
   * - Worst setup slack at 1667 ps
     - -2012.6 ps
   * - Failing end points
     - 38,905, all register to register
   * - Slew or load violations
     - none

The worst path runs from the home tracker's invalidation mask
(``u_ht.u_table.inv_mask_q``) through its forward pick and the read of the
picked entry into the packet layer's transmit queue on port 0, so the home
tracker's unregistered forward output costs about 350 ps more across the
unit boundary than in ``bnc_ht`` alone (-1661.3 ps). The home tracker and
the RRT have been restructured since this commit.

A run at ``8f3b9b0`` mapped its eleven units in 4,767 s on a machine kept at
a load of 25 to 43 by other jobs. Its join was stopped by the kernel for
want of memory during the flattening, so the join and OpenSTA were started
again by hand with the same settings after the join was changed to keep
the hierarchy (above). They took 6 minutes each.

.. list-table::
   :header-rows: 1

   * - ``bnc_top`` at ``8f3b9b0``, default parameters
     - Value
   * - Standard-cell area without macros
     - 169,709 µm² (59,300 µm² of it flip-flops), 1,279,359 cells
   * - RAM macros
     - 188 (172 ``fakeram7_2048x39`` and 16 ``fakeram7_64x256``)
   * - Worst setup slack at 1667 ps
     - -773.2 ps
   * - Failing end points
     - 11,082, all register to register
   * - Slew or load violations
     - none

Two path families are worst. The link agent's receive register
(``u_sla/u_rx.rx_valid_q``) reaches the round-robin mask of the home
tracker's socket request pick (``u_ht/u_work.u_send.u_sock_pick``) through
the socket snoop intake in the same cycle (-773.2 ps). An RRT entry's state
reaches the pool's reservation and free logic and comes back into other
entries' state in the same cycle (``u_rrt`` to ``u_lbp`` to ``u_rrt``,
-757.1 ps). The home tracker's picks and the RRT's pool picks have been
restructured since this commit, and the restructured RTL has not been
synthesized as a whole block.

.. list-table::
   :header-rows: 1

   * - Unit at ``9359627``
     - Cell area (µm²)
     - Flip-flop area (µm²)
     - Cells
   * - ``bnc_rrt``
     - 36,016
     - 9,811
     - 307,456
   * - ``bnc_ht``
     - 27,721
     - 8,746
     - 214,484

The step times that abc printed show where its time goes. They are wall
times on the loaded machine.

.. list-table::
   :header-rows: 1

   * - abc steps
     - ``bnc_rrt`` (s)
     - ``bnc_ht`` (s)
   * - ``strash``, ``&fraig -x``, ``scorr``, ``dc2``, ``dretime``, ``retime``
     - 404
     - 866
   * - ``&dch -f``
     - 2,342
     - 2,985
   * - ``&nf``
     - 101
     - 102
   * - ``buffer``, ``upsize``
     - 18
     - 24
   * - ``dnsize``
     - 191
     - 135

The structural choices of ``&dch -f`` take three quarters of the mapping
time, and the gate sizing takes under a tenth. A script
without ``&dch`` would be the next step to try, and its effect on slack
and area would have to be measured on the units first.

The whole block at ``29282ed`` was synthesized with ``make synth
TOP=bnc_top`` at the default parameters (split flow, two unit runs at a
time). Its netlist was written after 6,767 s on a machine that other jobs
kept at a load of 20 to 30 on its 8 cores.

.. list-table::
   :header-rows: 1

   * - ``bnc_top`` at ``29282ed``, default parameters
     - Value
   * - Standard-cell area without macros
     - 170,016 µm² (60,196 µm² of it flip-flops), 1,273,435 cells
   * - RAM macros
     - 188 (172 ``fakeram7_2048x39`` and 16 ``fakeram7_64x256``)
   * - Worst setup slack at 1667 ps
     - -748.0 ps
   * - Failing end points
     - 4,738, all register to register
   * - Slew or load violations
     - none

.. list-table::
   :header-rows: 1

   * - Unit at ``29282ed``
     - Cells
     - Cell area (µm²)
     - RAM macros
   * - ``bnc_rrt``
     - 283,314
     - 34,209
     - none
   * - ``bnc_ht``
     - 221,965
     - 29,177
     - none
   * - ``bnc_exd``
     - 188,507
     - 25,371
     - 92 ``fakeram7_2048x39``
   * - ``bnc_sla``
     - 148,049
     - 20,700
     - none
   * - ``bnc_fpl``
     - 142,453
     - 22,204
     - 8 ``fakeram7_64x256``
   * - ``bnc_rld``
     - 134,742
     - 18,366
     - 80 ``fakeram7_2048x39``
   * - ``bnc_lbp``
     - 54,491
     - 6,982
     - 8 ``fakeram7_64x256``
   * - ``bnc_amap``
     - 49,570
     - 6,048
     - none
   * - ``bnc_ise``
     - 22,596
     - 2,812
     - none
   * - ``bnc_ucm``
     - 14,757
     - 2,127
     - none
   * - ``bnc_csr``
     - 12,991
     - 2,020
     - none

Every one of the 40 worst failing end points lies on one path family, the
one that the table of "Architecture", Unit boundaries, leaves out: an RRT
flop of the RRT's pool stock (``u_rrt/stock_q``) passes the pool's
reservation and free logic in the same cycle and ends in the pool's usage
counters (``u_lbp/u_alloc.usage``, -748.0 ps through 53 cells), in the
RRT's entry state and in the home tracker's free wants (``u_ht/u_want``). The report lists no other
path, so the paths through the other units at this commit are not known
from this run. The unit budgets above show which of their connections
would fail in the block.

The table below gives the unit runs with the port budgets of
``syn/port_budgets.tsv`` at the default parameters (``make synth
TOP=<unit>``, then ``make sta TOP=<unit>`` after the last change to the
table), all at ``29282ed``. The pool ports are the reservation, allocation
and free ports of ``bnc_lb_ctl_if``, whose requests and grants are still
answered in one cycle. ``bnc_ise``, ``bnc_ucm`` and ``bnc_csr`` were not
run with the final table at this commit. Their first runs with the budgets
failed at the connections that "Architecture", Unit boundaries, lists as
breaking the rule, by up to 698 ps (the CompAck table query of
``bnc_ise``) and 748.6 ps (the register port of ``bnc_csr``).

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst slack (ps)
     - Failing end points
     - Failing end points outside the pool ports
     - Worst register to register (ps)
   * - ``bnc_sla``
     - -619.2
     - 18
     - none
     - 59.8
   * - ``bnc_amap``
     - 15.1
     - 0
     - none
     - 260.6
   * - ``bnc_rld``
     - 58.7
     - 0
     - none
     - 422.1
   * - ``bnc_exd``
     - 31.1
     - 0
     - none
     - 453.2
   * - ``bnc_fpl``
     - -25.6
     - 1
     - none
     - 73.1
   * - ``bnc_lbp``
     - -524.4
     - 18
     - none
     - 226.5

In ``bnc_sla`` the failing paths end at the pool's free and reservation
ports, and some of them start at the address map result and at
``cfg.running``. ``bnc_lbp`` fails from each client's
reservation request to the grants, 10 to 13 cells. The first runs with
the budgets failed at further connections of every unit, which were then
either named in the table of "Architecture", Unit boundaries, with a split
that the two units' own figures fit, or listed there as breaking the rule. The
CompAck table query, for example, took 1,031 ps in ``bnc_ise`` and needed
660 ps in ``bnc_sla``, 1,691 ps in all, so it could not be split.

The home tracker and the RRT were not synthesized alone, because each run
takes over an hour on this machine. Their unit netlists from the
whole-block run below, timed with the same budgets, miss by 1586.2 ps
(``bnc_ht``, 18,141 failing end points, 1,436 of them register to
register) and 1675.5 ps (``bnc_rrt``, 3,306 and 208). Their failing
connections are listed in "Architecture", Unit boundaries.

Test step time
--------------

The test step of ``.ci/run`` took 1,886 s on 8 cores and 13,658 s of CPU
time at ``3bfe6a5``. Its logs show where the time went. The four-node
harness (``top_small``) was built once in 683 s, and its 44 tests then ran
at the same time. The 34 that passed used 2,914 s of CPU time, and the
failing random tests print no CPU time but ran as long as the passing ones,
which used 390 to 480 s each, so these runs took about 6,000 s in all. The
builds of all test benches took most of the rest. Because the harness runs
are compiled at -O0 and share the 8 cores, the random tests needed about
1,200 s of wall time each after the build, which sets the length of the
step.

The build of the testbench self-tests (``top_selftest``) is now compiled
at -O1. Both builds below were made with ``make test-top_selftest_fnode
NPROC=2`` in the same hour on the same loaded machine, and the 13 self-tests
were then run with ``make test-<name>``. The build's CPU time is the user
and system time of the whole make run less the CPU time that the
simulation reports for its own run.

.. list-table::
   :header-rows: 1

   * - Figure
     - -O0
     - -O1
   * - Build, CPU time (s)
     - 171
     - 213
   * - ``top_selftest_fnode`` run, CPU time (s)
     - 280
     - 37
   * - All 13 self-tests, run CPU time (s)
     - 341 (CI run at ``3bfe6a5``)
     - 41
   * - Self-tests passing
     - 13
     - 13

The four-node harness is still compiled at -O0. Its testbench's initial
block is one coroutine of about 76,000 lines in one 5.5 MB file, which gcc
compiles in 76 s of CPU time at -O0 and had not finished after 250 s at
-O1, when the build was stopped. A build of the harness at -O1, with that
one file left at -O0, was not completed on the loaded machine, so its
effect on the test step is not measured.

Under ``make test`` every waiting test holds one slot of make's job server,
and Verilator joins that server rather than pass its own ``-j`` to make, so
the harnesses compiled one file at a time. Each build now runs outside the
job server. The table gives one build of the self-test harness before and
after that change, each made with ``make -j3`` on three ``top_selftest_*``
results with ``BNC_BUILD_SLOTS=4`` and ccache off, as ``make test`` runs
them, on 8 cores that other jobs kept at a load of 31 to 35.

.. list-table::
   :header-rows: 1

   * - Figure
     - Before
     - After
   * - Compile jobs at once, mean and most
     - 0.9, 1
     - 5.6, 8
   * - Build, wall time (s)
     - 421
     - 297
   * - make run, wall time (s)
     - 432
     - 308
   * - make run, CPU time (s)
     - 213
     - 227

The four-node harness was built once after the change, alone with eight
jobs on the same machine at a load of 21 to 41. It took 2,066 s, 165 s of
them in Verilator, and 2,189 s of CPU time, of which 2,030 s were the
compile of its 850 files. One job compiles those files in series, so built
the old way on this machine it would have needed at least that compile time.
It was not built the old way here, and in the CI run above it took 683 s. Because the test step already uses about
7 of the 8 cores on average, the change shortens it by at most the time
those cores stood idle, and the four-node random tests set its length.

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

- ``bnc_rrt`` at ``47d4f42``: 12,320 of its failing end points are
  register to register, and the worst of these miss by 409.3 ps through 42
  cells. The pick of an entry for background directory work (the 144-wide
  ``u_bubble_pick`` over terms that include ``tokens_q`` and the retry tick)
  is read out and broadcast to every entry's next state, its directory
  context and the lookup slots in the same cycle. The CompAck pick read
  through ``wl_head_q`` into ``u_cmp`` misses by 270.8 ps, and the
  free-entry pick broadcast into the opened entry by 235.5 ps. The worst
  path of all ends at the output port ``rld.req_state`` (-883.7 ps with the
  500 ps output delay).

- ``bnc_rrt`` at ``8ebf4da``: no register-to-register path fails (the worst
  has 58.2 ps of slack). The background-work pick and the completion pick
  are registered a cycle ahead, and the timeout pick before its line is
  read. All 147 failing end points are output ports with the 500 ps output
  delay. The worst runs from an entry's state through the recall pick in
  ``bnc_rrt_side`` to ``recall.req_addr`` (-387.9 ps). Next is the early
  lookup from ``look.look_addr`` through the slot compare to ``rld.req_id``
  (-362.1 ps), a path from input port to output port. Registering the
  directory request would add a cycle to the early lookup, which lies on the
  request path at its 12-cycle limit, so it is not done.

  In the whole block the recall address ends in the snoop engine, where it
  is loaded into the header of the spare entry, and the early lookup starts
  at the head of the link agent's request queue and ends in the two-entry
  input queue of the remote-line directory. Neither path has been timed
  there. From the unit figures alone, the recall address reaches the RRT's
  port about 1,555 ps after the clock, which leaves about 110 ps for the
  entry load mux, its fanout and the setup, too close to call without a
  run. The early lookup spends about 1,030 ps inside the RRT, so with a
  queue read and a queue write of a few gates each it should meet the
  cycle. These are estimates, not timing results.

- ``bnc_rrt`` from ``0a5e9c7``: the recall snoop request is picked a cycle
  ahead, over the 16 writeback slots only, into a register that drives
  ``recall.req_addr``, its tag and its buffer. Every early lookup is issued
  without waiting for the compare of its line with the lookup slots, whose
  result is registered with the new slot (see "Architecture", Request
  path), so ``look.look_addr`` reaches the directory port only as data.
  The request path stays at 12 cycles in ``make test-top_latency``.

  ``make synth TOP=bnc_rrt`` at ``0a5e9c7`` (netlist after 6,543 s on a
  machine that other jobs kept at a load of 30 to 40 on its 8 cores)
  misses by 410.6 ps with 120 failing end points, all output ports, and
  passes register to register with 54.7 ps. Neither the recall address nor
  the early lookup's address is among its 40 worst paths. The failing
  groups are listed below.

  .. list-table::
     :header-rows: 1

     * - Path at ``0a5e9c7``, default parameters
       - Worst slack (ps)
     * - Entry state through the pick of a buffer to free, over all 144
         entries, into ``lb.free_id``
       - -410.6
     * - Entry state through the recall reservation pick into
         ``lb.reserve_valid``
       - -282.5
     * - ``tokens_q`` through the choice of the directory operation in
         ``bnc_rrt_dirq`` into ``rld.req_line``
       - -132.9
     * - Input ``rld.req_ready`` through the same choice into
         ``rld.req_id`` and ``rld.req_line``
       - -126.5
     * - ``u_dirq.pick_idx_q`` through the background work's read of its
         entry into ``rld.req_state``
       - -117.1

  Only writeback slots reserve, take and free pool buffers, so from
  ``aa73bcb`` the three pool picks cover the 16 writeback slots instead of
  all entries. That commit has not been synthesized at the default
  parameters. ``make synth TOP=bnc_rrt PARAMS="RRT_ENTRIES=16"`` misses by
  10.0 ps at ``0a5e9c7``, with two of its ten failing end points on
  ``rld.req_line`` from ``rld.req_ready`` and eight on ``lb.free_id``
  (-4.1 ps). On a working copy of ``b29d0a8`` with the free pick alone
  restricted, the same run misses by 30.9 ps, and every failing end point
  is ``rld.req_line`` or ``rld.req_id`` from ``rld.req_ready``. The
  directory operation choice in ``bnc_rrt_dirq`` qualifies each candidate
  with the port's ready and picks the line after it, so the line waits for
  the ready. It was not changed. At ``aa73bcb`` the same small run passes
  with 0.9 ps, its worst path again from ``rld.req_ready`` to
  ``rld.req_id``, and 342.9 ps register to register. The path through
  the choice therefore sits within a few tens of picoseconds of the budget
  from one abc run to the next, and at the default parameters it missed by
  up to 132.9 ps.

At ``b570328`` (the home tracker split into ``bnc_ht_intake``,
``bnc_ht_work`` and ``bnc_ht_table``, with the socket snoop handling added
after ``72843dd``) ``bnc_ht`` misses by 1661.3 ps. Its worst path runs from
an invalidation mask bit in ``u_table`` through the forward pick and the
read of the picked entry to the forward packet output, which carries the
500 ps output delay. The Yosys flip-flop area there is rounded to three
digits (8.75E+03). The later commits of the home tracker were not
synthesized.

From ``9a9ad37`` every pick over the home tracker's entries is made a cycle
ahead, the decision works on registered values, and a read takes its pool
buffer during the lookup (see "Trackers" in the architecture). The home
path stays at 14 cycles in ``make test-top_latency``, measured on the tree
of ``9a9ad37`` without its last two changes to the decision inputs (the
read stage for entries that wait for their decision, and the allocation
flag registered with the answer). Neither changes the cycle in which a new
line is decided. ``make synth
TOP=bnc_ht`` at ``9a9ad37`` misses by 1040.2 ps with 6,887 failing end
points (5,985 register to register), 28,450 µm² of cells and 8,846 µm² of
flip-flops. Every worst path now ends in the round-robin pointer of an
output pick, which is computed from the entries' requests in the same
cycle: from the socket snoop input through the write block and the socket
request pick (the worst, with the 500 ps input delay), and from
``u_table.valid_q`` through the snoop answer pick (-698.5 ps) or from the
registered answer through the reservation pick (-695.8 ps) among the
register-to-register paths. ``9ba998f`` (the side snoop pick) was not
synthesized.

At ``8f3b9b0``, with the side snoop pick, the figures are nearly the same:
-1040.2 ps, 7,110 failing end points (6,467 register to register), and a
worst register-to-register path of -653.7 ps from ``u_table.valid_q``
through the snoop answer pick into its round-robin pointer.

At ``6c47bc8`` each entry's request for every pick is a flip-flop computed
from the entry's next state (``bnc_ht_want``), a pick's round-robin
pointer moves past the held pick when the port takes it, and a decision is
registered and written into its entry in the next cycle (see "Trackers" in
the architecture). ``make synth TOP=bnc_ht`` misses by 481.2 ps with 969
failing end points, of which 886 are register to register. The worst of
those miss by 68.7 ps: a snoop's resolve searches the line's active entry
(``match & valid & ~linked``), encodes its index and reads the entry's tail
flag and next pointer through that index into ``u_table.tail_q`` and
``next_q``. No pick and no decision path is among the 40 worst register to
register. The worst path of all ends at the forward packet's destination
(``fab_fwd_out.pkt``, -481.2 ps with the 500 ps output delay): the held
forward pick reads the entry's 32-bit invalidation mask and finds its first
node in the same cycle. The forward packet's address read through the held
pick misses by about 300 ps at the same port. Among the port-to-port paths
the socket snoop input reaches ``sock.req_valid`` through the write block
(-156.5 ps), and ``fab_req.pkt`` reaches ``sock_snp.req_ready`` (-65.6 ps).
The cell area grew by 3.5 % (29,457 against 28,470 µm²), mostly in the
request flip-flops. The home path measured with these changes is given in
the README (``make test-top_latency``).

The resolve was changed next to read and write the line's tail
(``73f68b7``) and then its active entry (``d4348a2``) through the match
vector rather than through a searched index, because each has at most one
entry, which ``bnc_ht_chk`` and ``bnc_ht_table_chk`` assert. At
``73f68b7`` the worst register-to-register path is worse (-156.1 ps, from
``u_table.valid_q`` into ``want_release`` and ``next_q`` through the active
entry search). At ``d4348a2`` ``bnc_ht`` misses by 311.0 ps with 145
failing end points, 78 of them register to register and the worst of those
at -9.1 ps (``u_table.valid_q`` into ``tail_q`` and ``want_release``). The
worst path of all is still the forward packet's destination at the output
port (-311.0 ps with the 500 ps output delay).

``83dce31`` is the first synthesis of the merged tracker, with the one-pass
sequencing and the registered picks together (``make synth TOP=bnc_ht``,
3,626 s to the netlist on a machine at a load of about 50). It misses by
405.9 ps with 1,159 failing end points, of which 1,064 are register to
register, against 78 at ``d4348a2``. The worst path of all is the same
forward packet destination at the output port (-405.9 ps). The worst
register-to-register path misses by 89.3 ps and runs 35 cells deep from
``u_table.valid_q`` through the resolve's chain search into
``want_release``. The same search reaches ``u_table.tail_q`` (-80.4 ps).
A separate OpenSTA listing of the same netlist counted 1,025 failing
register end points. They are mostly the chain pointers
``u_table.next_q`` (577), then ``want_release`` (96), ``tail_q`` (82),
``next_wait_q`` (81), ``want_sock_write`` (72) and ``want_evict`` (64), so
the release request and the next-entry wait that the merge widened sit on
the chain search that already limited ``d4348a2``. Among the port-to-port
paths the socket snoop input reaches ``sock.req_valid`` (-136.6 ps). No
fix was tried on this run, so these misses stand. A run at ``29282ed``,
whose tracker sources are those of ``83dce31``, gave the same figures.

At ``909532f`` the socket snoop is held in the tracker's intake register
before the CAM or a choice uses it, the resolve takes two stages (``RES``
and ``LNK``, see "Trackers" in the architecture), and the entry keeps the
destination of its next Inv (``make synth TOP=bnc_ht``, 3,111 s to the
netlist on a machine at a load of about 25). No register-to-register path
fails. The worst of them has 165.3 ps of slack, from ``ev.lnk_valid``
through the release choice, and the worst port-to-port path has 188.9 ps
(``fab_req.pkt`` to ``amap.lookup_valid``). The snoop input no longer
reaches ``sock.req_valid`` through the write block. The block still misses
by 39.8 ps with 54 failing end points, all of them bits of the forward
packet at ``fab_fwd_out.pkt``, where the address and requester fields are
read through the held forward pick's 96-entry multiplexer against the
500 ps output delay. ``489f70a`` drives the forward port from an output
register to remove that path. Its synthesis was started twice: the kernel
stopped the first run for want of memory, and the second had not reached
the netlist when it was stopped, so ``489f70a`` has no figure.

``bnc_exd`` at 8192 sets and four banks missed by 123.0 ps at ``72843dd``,
on the chip enable of all 23 macros of a bank, driven by one gate. With the
registered RAM controls it passes, and its worst path (252.3 ps of slack at
``21b9401``) runs from the victim pointer through the victim choice into
the new row in ``MOD``. With the one-pass sequencing (``fa301b8``, the
change of every way worked out in ``CMP`` and the mark slots beside each
bank) the worst path is the same one with 453.2 ps of slack, and the cell
area grew from 24,530 to 25,497 µm². The run took 3,585 s to the netlist on
a machine at a load of about 35.

``make synth TOP=bnc_rld PARAMS="RLD_SETS=8192 DIR_BANKS=4"`` at
``d3ae3ab`` is the first run with the RRT's bank ports, their two-entry
queues and the reorder buffer. It passes with 328.8 ps. The worst path runs
inside a bank, from the victim pointer of ``bnc_dir_update`` into the new
row, as in the export directory. Every path through the bank queues and the
reorder buffer, the RRT's request and answer ports included, has more slack
than that. The macro count grew from 76 to 80 because every RRT bank port
keeps its own mark bit in each way (47-bit entries in place of 44). The
Yosys flip-flop area is rounded to three digits (6.23E+03).

RAM controls of the export directory
------------------------------------

The netlist of ``make synth TOP=bnc_exd PARAMS="EXD_SETS=8192
DIR_BANKS=4"`` at ``21b9401`` was checked pin by pin in
``macro_controls.rpt``. Each bank has 23 macros in four groups (6, 6, 6 and
5), and every chip enable, write enable and address pin of a macro is
driven straight from a flip-flop (DFFHQx4) of its group, which drives
nothing else. The remote-line directory at 8192 sets and four banks
(``e1a5a06``) has at most six macro pins on one driver as well.

.. list-table::
   :header-rows: 1

   * - Control
     - Driving flip-flops
     - Macro pins per flip-flop
   * - Chip enable (``ce_in``)
     - 16
     - 6 (12 flops) or 5 (4 flops)
   * - Write enable (``we_in``)
     - 16
     - 6 (12 flops) or 5 (4 flops)
   * - Address (``addr_in``, 11 bits)
     - 176
     - 6 (132 flops) or 5 (44 flops)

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
   * - ``41d842e``
     - 1
     - 0.450
     - 27 to 27 (limit +64)
     - pass

The test also counts the operations that the HT sends to the export
directory. On the RTL of main ``9359627`` it reported 1.996 operations per
request completed in the window: 3,568 allocations, 1,588 updates and 1,962
mark clears for 3,566 requests. Every request, a read of a HOME line
included, costs its allocating lookup and one final operation.

The RTL now builds the one-pass sequencing of "Architecture" (Home directory
sequencing). At ``41d842e`` ``top_one_home_throughput`` sustained the
0.450 requests per cycle that it offered, with the backlog at 27 requests at
both ends of the window, and reported 1.003 operations per request: 3,600
lookups and 12 updates for 3,600 requests completed in the window. In ``make test-ht_random_2``, where twenty lines
share one set of a one-bank directory, an earlier build of the sequencing
sent 3,146 lookups and 585 updates for 3,613 jobs, of which 467 were
evictions, which send no operation. That is 1.19 operations for each
request or snoop under this contention. ``make test-ht_one_pass`` checks
that three requests to an idle line cost three lookups and no update.

Home pipeline model
~~~~~~~~~~~~~~~~~~~

``make model`` ran the three pipeline model runs again on the built
sequencing, with the model unchanged, because the RTL follows the sequencing
it models. Each found no error, with 273,891 states in ``bnc_home_pipe``
(156 s), 121,102 in ``bnc_home_pipe_snoop`` (39 s) and 36,797 in
``bnc_home_pipe_live`` (33 s), on a machine at a load of about 35 ("Protocol
state tables", Running the models). The ``bnc_msg`` run of the same
``make model`` reached its 300 s limit on that machine, and the runs of the
pipeline model were then made alone with ``make -C model bnc_home_pipe
bnc_home_pipe_snoop bnc_home_pipe_live``.

Requester throughput
--------------------

``make test-top_one_req_throughput`` measures the remote read rate of one
controller at the default parameters. The socket model streams RdShared
requests for 6,000 new remote lines as fast as the link agent takes them,
and the node models of nodes 1 to 3 answer as homes. The working set fits
the remote-line directory, so no line is recalled. The switch latency is set
so that one unloaded read takes 240 cycles from its request flit leaving the
controller's port to the first flit of its data arriving back. The socket
offers 16 credits on every channel. The counts cover 8,000 cycles after
2,000 cycles of warm-up. The figures below were taken on the RTL of
``f6c752b``, in which the tracker reaches the remote-line directory through
one port per bank (the later edits to ``bnc_rld`` before that commit only
renamed signals for lint and formatted the file). That run still read the
tracker's state inside the design for its report, and the report now takes
it from ``bnc_rrt_stat_chk`` instead.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - Remote reads per cycle
     - at least 0.45
     - 0.458
   * - Socket data channel toward the socket, beats per cycle
     -
     - 0.916
   * - Message slots per flit, toward the socket and from it
     -
     - 0.458 and 0.915 of 4
   * - Fabric flits per cycle, port 0 out and in
     -
     - 0.261 and 0.517
   * - Fabric flits per cycle, port 1 out and in
     -
     - 0.197 and 0.398
   * - Cycles in which the switch held an RSP packet for want of credit,
       port 0 and port 1
     -
     - 0.5 % and 0.4 %
   * - Mean RRT entry lifetime
     - at most about 284 cycles (budget)
     - 277.6 cycles
   * - RRT entries busy on average
     -
     - 127.1 of 128
   * - RRT entries waiting to send, waiting for a grant, in completion and
       done
     -
     - 2.4, 115.6, 7.6 and 1.5
   * - RLD operations from the RRT per read, and cycles with its port full
     -
     - 2 (0.458 allocations and 0.458 updates per cycle), none
   * - Socket request to fabric request, loaded, and loaded fabric round trip
     -
     - 24.6 and 240.5 cycles

The test gave the same figures at ``d3ae3ab``, with every early lookup
issued without the slot compare and the tracker's entry table split out
(0.458 reads per cycle, 127.1 entries busy, 277.6 cycles, 1.999 RLD
operations per read, port never full).

The target is met. With one directory port per bank the tracker's port
carried its 0.92 operations per cycle without once being full, and released
entries no longer wait for it. The tracker now holds 127.1 of its 128
entries on average, so its entry count and the 277.6-cycle lifetime set the
rate (128 / 277.6 = 0.461), and the margin over the target is small. Of the
lifetime, 240 cycles are the fabric round trip.

Earlier figures
~~~~~~~~~~~~~~~

At ``57a9564``, before the link agent's window was widened, the test
measured 0.286 reads per cycle. A read then cost the remote request tracker
two operations on its port of the remote-line directory, and a released
entry left the tracker with its update. The tracker was full because its
entries waited about 190 cycles in completion. The link agent reads a
deferred response's data from the pool only while fewer than
``SLA_BEAT_DEPTH`` (4) beats are read or queued, and a beat takes about
seven cycles from its read to its flit, so the socket data channel carries
at most about 0.57 beats per cycle. The tracker's 16 completion slots stay
full behind it. At ``41bd675``, before this change, the rate was 0.148 reads
per cycle, with 85.7 entries waiting to release and the directory port full
in 55 % of the cycles.

With the link agent's window at 8 beats (``SLA_BEAT_DEPTH``) the same
test measured 0.404 reads per cycle, first on the RTL of ``8ebf4da``
with only the window changed and then unchanged in ``make test`` at
``3b0ed11``, with 0.807 beats per cycle on the socket data channel and a mean
RRT entry lifetime of 315 cycles, against about 284 in the budget. On
average 101.9 entries waited for a grant, 6.4 were in completion, 3.3 were
waiting to send and 15.5 had sent their deferred responses and waited to
release. The tracker's directory port then carried 0.81 operations per
cycle (an allocate and an update per read) and was full in 17 % of the
cycles. Every operation of the remote-line directory writes its row, and a
bank holds an access whose read would meet the write of an earlier access
in the same cycle, which stops the port's in-order queue behind it. The
target needs 0.9 operations per cycle on the port, more than it carried
here, so the released entries queue for it. The switch held an RSP packet
for want of credit in 4.9 % of the cycles on port 0.

The fabric ports run well below their capacity at this rate, and the switch
never held an RSP packet for want of credit. A port offers REQ and RSP
credit only against the pool buffers it holds. The switch saw 9.5 open RSP
credits on port 0 and 9.9 on port 1 on average, and at most 12 on each.
From these and the flit rates, a credit returns about 30 to 38 cycles after
the flit that took it, which includes the wait of the line's data for the
socket data channel. At that delay 12 credits carry 0.32 to 0.39 flits per
cycle on a port, under the 0.45 that the target needs on each. This is an
estimate from the counts. It has not been measured with a faster socket
data channel, where buffers are freed sooner.

Four-node read rate
-------------------

``make test-top_throughput`` measures the read rate of four controllers
that are each requester and home ("Verification", Measurements), and ``make
test-top_throughput_evict`` measures it again with every export directory
full. Both run on the throughput build and are in ``make test-long``.

Throughput build
~~~~~~~~~~~~~~~~

The throughput build (``top_tput``) has four controllers with
``NUM_NODES`` 4, 128 RRT entries, 256 pool buffers, 32 eviction entries,
four banks and 512 sets in both directories. Its testbench module holds
only ``top_throughput`` and ``top_throughput_evict``, and it is compiled at
-O1 because its tests run far longer than the build. The RTL reads
``NUM_NODES`` only in its range checks, so the controllers are the same as
on the wide build. The build leaves out every other test, node models past
node 3 and the default directory size of 8,192 sets. At 512 sets each
export directory holds 8,192 lines, more than the about 5,000 new lines
that each home sees in ``top_throughput`` before its window ends.

The build's size comes from the RTL. For the throughput build Verilator
wrote 1,067 C++ files of 242 MB. Although ``-fno-inline`` keeps every
module a class of its own, Verilator specializes the evaluation code of
each instance, so about 96 % of the lines belong to one of the four controllers
(650,000 to 694,000 lines each) and only about 117,000 are shared. Per
module, the largest are the SECDED decoders (``bnc_secded_dec``, 47 MB),
the first-set finders (``bnc_ffs``, 37 MB), ``bnc_rrt_entry`` (22 MB),
``bnc_dir_update`` (21 MB) and the testbench module (17 MB).

A build that verilates ``bnc_top`` once as a hierarchical block
(``--hierarchical`` with a ``hier_block`` rule) stops in Verilator 5.052
with "Modport item not found" in the block's own run when ``-fno-inline``
is given, which is a known fault of that combination. Without
``-fno-inline`` the one flattened controller came to 186 files of 108 MB.
With two compile jobs at -O1 on the loaded machine its first 11 MB took
about five minutes, about half the rate of the separate classes, so the
attempt was stopped and has no result. The throughput build was not made
at -O0, so -O0 and -O1 have not been compared on it.

The build took 2,553 s with two compile jobs on 8 cores at a load of 24
to 40, 166 s of it in Verilator and 2,350 s in the C++ compile
(``make test-top_throughput NPROC=2``). About 240 of its 1,067 files came
from the compiler cache of an earlier start of the same build that was
stopped, so a build from an empty cache takes longer. That is still about
twice the 20 minutes aimed at, and the build stays in ``make test-long``.

Read rate and legs
~~~~~~~~~~~~~~~~~~

``make test-top_throughput`` ran once on the throughput build, with the RTL
of ``29282ed`` and the testbench of ``110d4c2`` (``make`` seed 1). It failed
its target like the wide build before it. ``make
test-top_throughput_evict`` was started on the same build and stopped
unfinished after 33 minutes (8 minutes of processor time), so it has no
result on this build.

.. list-table::
   :header-rows: 1

   * - Node
     - Line reads per cycle
     - Mean RRT lifetime (cycles)
     - Socket data beats per cycle, to and from the socket
   * - 0
     - 0.423
     - 313.7
     - 0.847 and 0.855
   * - 1
     - 0.425
     - 311.9
     - 0.851 and 0.853
   * - 2
     - 0.429
     - 308.9
     - 0.858 and 0.850
   * - 3
     - 0.428
     - 309.9
     - 0.856 and 0.851

Every node had 132.6 reads open at its socket port on average, message
slots were 0.32 of 4 used toward the socket and 0.21 from it, and the fabric
ports carried 0.54 to 0.73 flits per cycle in each direction. The reference
model checked 18,784 loads, the longest operation took 551 cycles, and the
run took 3,539 s and 2,244 s of processor time for 32,863 cycles. That is
about 15 cycles per second of processor time, against 27 at -O0 on the
wide build. The machine was far more loaded than for the wide build's run,
and the run also kept the legs, so the two rates do not show that -O1 is
slower.

The legs below are of the 13,641 reads that the four nodes requested in
the window. The unloaded legs are of the 12 probe reads at the final switch
latency (93 cycles), whose fabric round trip was 239 cycles.

.. list-table::
   :header-rows: 1

   * - Leg
     - Unloaded, mean
     - Loaded, mean
     - Loaded, 99th percentile
     - Added by the load
   * - Socket request to fabric request at the requester
     - 15.3
     - 35.6
     - 85
     - 20.3
   * - Fabric request, requester port to home port
     - 94.0
     - 95.8
     - 107
     - 1.8
   * - Home port to the home's socket request
     - 15.0
     - 15.4
     - 18
     - 0.4
   * - Home's socket request to its first data beat
     - 21.0
     - 24.1
     - 34
     - 3.1
   * - Home's first data beat to fabric response out
     - 14.0
     - 16.8
     - 25
     - 2.8
   * - Fabric response, home port to requester port
     - 95.0
     - 96.4
     - 104
     - 1.4
   * - Requester port to the last socket data beat
     - 23.0
     - 26.9
     - 42
     - 3.9
   * - Fabric request out to response in (total)
     - 239.0
     - 248.5
     - 265
     - 9.5
   * - Socket request to last data beat (total)
     - 277.3
     - 311.0
     - 363
     - 33.7
   * - Socket request to Defer
     - 6.0
     - 6.0
     - 6
     - 0

The per-requester means differ by at most 3 cycles in any leg. The last leg,
from the last data beat to the point after which the tracker accepts a new
read, has no samples: the link agent sends every Defer 6 cycles after the
request, loaded or not, so a Defer does not show that the tracker took the
read ("Verification", Read legs).

Of the 33.7 cycles that the load adds, 20.3 are in the first leg at the
requester. The tracker is full, so part of that leg is the wait in the link
agent's dispatch for a free entry, which is a result of the long lifetime
rather than a cause. With 128 entries at 0.425 reads per cycle an entry
lives about 301 cycles (Little's law), 10 less than the 311 measured at the
port, so about 10 of the 20.3 cycles are spent before the tracker takes the
read and about 10 between its allocation and its fabric request. The ports
alone do not split the two. The fabric legs add 3.2 cycles, the home 6.3
(3.1 of them in the socket model's read) and the requester's delivery 3.9.

The unloaded read already takes 277.3 cycles against the 284 that 128
entries allow at 0.45 reads per cycle, so the load may add only about 7.
Of the unloaded time, 38 cycles are at the requester (15.3 to the fabric
and 23.0 from the data's arrival to the last socket beat) and 50 at the
home inside the 239-cycle round trip. The leg that holds the read rate is
therefore the requester's first leg under load, together with the
requester's unloaded delivery of 23 cycles. No RTL change was tried in this
measurement.

Earlier builds
~~~~~~~~~~~~~~

Each four-node build now compiles only the tests that it runs. Before, the
testbench module held every test task of every build in one C++ file of
135,000 lines, and the wide build at ``-O1`` was stopped by the 7,200 s test
limit while that file was still compiling (at ``5483837``). At ``ff6043b``
the wide build's testbench module is 12,747 lines. The wide build, compiled
at ``-O0`` with 1,057 C++ files and none of them in the compiler cache, took
3,550 s and 2,141 s of processor time on 8 cores at a load of 45 to 58.
Verilator took about 33 minutes of that before the C++ compile began, most
of them with under 200 MB of the machine's memory free, so the figure is an
upper bound. The four tests were then started
together with ``make -j4``, each on under half of one core.

.. list-table::
   :header-rows: 1

   * - Test
     - Result at ``ff6043b`` (``make`` seed 1)
     - Run time
   * - ``top_evict_upgrade_before_vec``
     - pass. The Upgrade reached the home in cycle 1537 and the Inv of the
       eviction reached the switch in cycle 1845, and node 0 got DataM after
       the 7 Invs of the eviction.
     - 269 s (75 s of processor time)
   * - ``top_evict_upgrade_after_vec``
     - pass. The Inv reached the switch in cycle 1178, before the Upgrade
       reached the home in cycle 1236, and node 0 got DataM after the 7 Invs.
     - 252 s (69 s of processor time)
   * - ``top_throughput``
     - fail, worst node 0.422 line reads per cycle (nodes 0 to 3: 0.423,
       0.422, 0.430, 0.427) against 0.45. Per node, 132.6 reads open at the
       socket port on average with a mean RRT lifetime of 308 to 315 cycles,
       socket data beats 0.85 per cycle in each direction, message slots
       0.32 of 4 toward the socket and 0.21 from it, fabric flits 0.57 to
       0.73 per cycle per port, unloaded round trip 239 cycles. 18,755
       loads checked, worst operation 551 cycles.
     - 1,563 s (858 s of processor time)
   * - ``top_throughput_evict``
     - no result. It was stopped unfinished after about 31 minutes (20
       minutes of processor time) at the end of the session.
     - over 1,900 s

The wide build at ``-O0`` simulates about 27 cycles per second of processor
time, so its build and its four runs take far longer than ten minutes, and
it stays in ``make test-long``. The small build with the same change was
not built again, so ``top_remote_read``, ``top_random_1`` and ``top_latency``
have not been run on it.

The read rate is limited by the tracker. Every node holds all 128 RRT
entries, and the mean lifetime of 308 to 315 cycles against the budget's
284 gives 128 / 315 = 0.41 to 0.42, as measured. The lifetime grows by
about 70 cycles over the unloaded round trip, because each node is also a
home, so its socket data channel carries 0.85 beats per cycle in both
directions and each fabric port 0.57 to 0.73 flits per cycle, above the
68 % that the budget assumes.
