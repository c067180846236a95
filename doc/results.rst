Results
=======

Synthesis and timing
--------------------

Each unit is synthesized on its own with ``make synth TOP=<unit>
PARAMS="<name>=<value> ..."``. Yosys reads the RTL with its slang front end,
maps it to the ASAP7 RVT standard cells with the slow-corner (SS) NLDM
libraries, and OpenSTA checks setup and hold at the 600 MHz clock (1667 ps)
at the slow and the fast (FF) corner, with ideal clocks. The RAM macros are
black boxes that keep their Liberty timing, which has one corner and serves
both. The interface ports
of the unit become flat ports. Each port of a unit carries the external
delay that ``syn/port_budgets.tsv`` gives it ("Architecture", Unit
boundaries), so that the two ends of a connection never use more than one
period between them. The timing script lists the worst path through each
port bus with its depth and the part of the period that the unit uses in
``ports.rpt``. A module that the table does not name, such as one part of
a unit, gets ``SYN_IO_PERCENT`` of the period (30%) on every port. These are
maximum delays. The minimum delay of every port is 0 ps, as for ``bnc_top``.
The reset input is timed like any other input, through the buffers that abc
inserts, because no layout builds its tree.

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
   * - ``bnc_lbp``
     - ``LB_ENTRIES=256``
     - 178.5
     - 0
     - 6,728
     - 2.4E+03 (as rounded in the report)
     - 8 fakeram7_64x256
     - ``3b89272``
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

From ``3b89272`` every client sends its reservation, free and cancel
requests from flops, and the pool answers a reservation from a flop in the
next cycle (see "Architecture", Line buffer pool). ``make synth
TOP=bnc_lbp`` there passes with 178.5 ps and no failing end point. The
worst path starts at an input port, the home tracker's ``free_valid``, and
ends in a class usage counter (178.5 ps, 24 cells, with the 500 ps input
delay). The worst register-to-register path runs from a usage counter into
the shared-part sum (211.0 ps, 28 cells), and the refill of the stashes from
the free map follows at 237.1 ps. No reservation grant is among the output
paths, because every grant leaves from a flop. The only paths from an input
port to an output port are the allocation handshakes, ``alloc_valid`` to
``alloc_grant`` of each client through 4 cells (495.2 ps at the worst).

At ``LB_ENTRIES=64`` each data bank of the line buffer pool holds exactly
4,096 bits, so the RAM wrapper builds it from flip-flops. That is why the
small pool is larger than the full-size one.

The ports of ``bnc_top`` take their delays from ``syn/bnc_top.sdc`` in
place of the 30% of the unit runs, and the timing script stops if a port is
left out of its groups. The socket link and the fabric ports are captured
in a flop at the port and leave from a flop, so their partners get most of
the cycle. The APB inputs feed the register decode and the address map
write in the same cycle and keep the unit budget. The minimum delays are 0
ps on every port, so an input can change at the clock edge itself, and the
hold check gives the partner no clock to output delay or route.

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
     - From a synchronizer flop, through gates to the control flops and
       ``pready``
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

The whole block at ``a42efc1``, with the home tracker's intake register,
two-stage resolve and forward output register, was synthesized with ``make
synth TOP=bnc_top SYN_JOBS=3`` at the default parameters in 2,640 s on 8
cores at a load of 20 to 27. It misses 1667 ps by 789.5 ps with 4,783
failing end points, all register to register, at 170,090 µm² of standard
cells (about 60,300 µm² of them flip-flops, 1,273,905 cells) and 188 RAM macros.
The timing script now groups every failing register path by the units it
passes through, in order (``unit_routes.rpt`` beside the other reports).

.. list-table::
   :header-rows: 1

   * - Units passed, in order
     - Failing end points
     - Worst slack (ps)
   * - ``u_rrt`` > ``u_lbp``
     - 85
     - -789.5
   * - ``u_rrt`` > ``u_lbp`` > ``u_rrt``
     - 67
     - -762.0
   * - ``u_rrt`` > ``u_lbp`` > ``u_ht``
     - 1,063
     - -684.4
   * - ``u_rrt`` > ``u_lbp`` > ``u_fpl``, ``u_ucm``, ``u_ise`` or ``u_sla``
     - 35
     - -617.9
   * - ``u_ht`` > ``u_lbp``
     - 370
     - -377.9
   * - ``u_fpl`` > ``u_ht`` > ``u_fpl``
     - 1,740
     - -186.3
   * - ``u_ht`` > ``u_lbp`` > ``u_ht``
     - 933
     - -146.3
   * - ``u_rrt`` alone
     - 60
     - -118.3
   * - ``u_fpl`` > ``u_ht``
     - 13
     - -118.2
   * - ``u_rrt`` > ``u_rld``
     - 416
     - -80.1
   * - ``u_fpl`` > ``u_ucm`` > ``u_sla``
     - 1
     - -20.7

Every failing path but 60 inside the RRT crosses a unit boundary. The pool's
same-cycle reservation and free answer carries 2,559 of them, the fabric
request's valid and ready between the packet layer's receive queue and the
home tracker's intake 1,753, and the RRT's directory choice into the RLD's
port queue 416. The last row runs from the packet layer's receive stage
through the uncached path into the link agent's owed-request flags.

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

From ``db1f388`` every client sends its pool reservation, free and cancel
requests from flops, and the pool answers a reservation a cycle later
("Architecture", Line buffer pool). ``make synth TOP=bnc_lbp`` with the
budget table there passes with 26.9 ps and no failing end point, at
6,728 µm². The worst path runs from ``rrt.alloc_valid``, which arrives at
50% of the period, through the stash refill into a stash register (19
cells). ``alloc_valid`` reaches ``alloc_grant`` through 4 cells with 78.5
to 86.8 ps of slack, and every reservation grant leaves from a flop. The
reservation, free and cancel inputs keep at least 345 ps of slack with the
launched budget. The new rows of the budget table for the RRT's directory
request, its early lookup and the allocation ports of the clients have been
checked by no unit run of ``bnc_rrt``, ``bnc_rld``, ``bnc_sla`` or the
other clients.

``make synth TOP=bnc_rrt`` with the budget table at ``db1f388`` (netlist
after 4,507 s on a loaded machine) misses by 1144.6 ps with 2,004
failing end points and 34,309 µm². Seven end points fail register to
register, by at most 2.8 ps, from an entry's kind into the pick of
``bnc_rrt_dirq`` and in the request stock count, and the line CAM's match
register is no longer among them. Every pool reservation, free and cancel
leaves from a flop, ``lb.alloc_valid`` leaves through 16 cells with
158.3 ps of slack and ``lb.alloc_grant`` enters through 12 cells with
145.9 ps. The worst path into the RLD request no longer starts at the
recall tokens, whose flags now reach only ``probe.probe_ready`` among the
worst paths of the ports. The failing ports are listed below.

.. list-table::
   :header-rows: 1

   * - Path at ``db1f388``, default parameters
     - Cells
     - Worst slack (ps)
   * - ``req.opcode`` into ``req.ready``
     - 7
     - -1144.6
   * - ``probe.probe_valid`` into ``probe.probe_ready``
     - 4
     - -1056.9
   * - ``tokens_any_q`` into ``probe.probe_ready``
     - 18
     - -670.2
   * - ``look.look_valid`` through the directory operation choice into
       ``rld.req_line``
     - 20
     - -522.5
   * - ``rld.req_ready`` into the directory request
     - 20
     - -15.3

The early lookup's valid takes 20 cells to the directory request, because
it gates every other candidate of the choice in ``bnc_rrt_dirq`` before the
request is driven. That is about 1,273 ps inside the RRT, so no split of
the period between the link agent, the RRT and the RLD fits it. The
lookup must reach the port through a last multiplexer after a choice made
without it before the connection can meet its row.

The home tracker and the RRT were not synthesized alone, because each run
takes over an hour on this machine. Their unit netlists from the
whole-block run below, timed with the same budgets, miss by 1586.2 ps
(``bnc_ht``, 18,141 failing end points, 1,436 of them register to
register) and 1675.5 ps (``bnc_rrt``, 3,306 and 208). Their failing
connections are listed in "Architecture", Unit boundaries.

Hold and the fast corner
~~~~~~~~~~~~~~~~~~~~~~~~

The timing script checks hold at both corners against the 0 ps minimum port
delays, with ideal clocks and without the delay cells that layout would add
to repair hold. Three units were run with ``make synth TOP=<unit>`` on the
RTL of ``9e08879``, with the reset timed.

.. list-table:: Worst slack in ps, before layout
   :header-rows: 1

   * - Unit
     - Setup, slow
     - Setup, fast
     - Hold, slow
     - Hold, fast
     - Failing hold end points
   * - ``bnc_csr``
     - 55.3
     - 116.2
     - -14.1
     - -6.3
     - 648
   * - ``bnc_amap``
     - -2.5
     - 283.9
     - 38.0
     - 17.6
     - 0
   * - ``bnc_lbp``
     - -358.1
     - -171.5
     - 17.0
     - 8.2
     - 0

No register-to-register path fails hold in any of the three. Every failing
hold end point of ``bnc_csr`` is a flop that captures an input port with no
cell between, so the 0 ps minimum delay leaves nothing to cover the flop's
hold time. ``bnc_lbp`` fails setup only from ``rst_n`` to its six ready
outputs (7 cells), which the pool gates with the reset, while the budget
table gives them the 80% of a flop-launched output. Without these paths its
worst slack is 26.9 ps, as before. ``bnc_amap`` misses setup from
``fab.lookup_addr`` into the hit register of its fabric lookup, a path that
the reset does not touch.

Registered unit connections
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The five connections that "Architecture", Unit boundaries, listed as
breaking the rule are now launched from flops. The table gives ``make synth
TOP=<unit>`` at the default parameters with the budgets of
``syn/port_budgets.tsv``, before the change at ``a42efc1`` and after it at
``766b178``. ``bnc_amap`` did not change and was run again beside the CSR
block, whose register port it receives.

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst slack before (ps)
     - Failing end points before
     - Worst slack after (ps)
     - Failing end points after
     - Worst register to register after (ps)
     - Cell area after (µm²)
   * - ``bnc_ise``
     - -748.0
     - 53
     - -756.1
     - 11, all at pool ports
     - 482.4
     - 2,845
   * - ``bnc_ucm``
     - -1,151.2
     - 451
     - -1,095.0
     - 28, all but ``req.ready`` at pool ports
     - 501.1
     - 2,164
   * - ``bnc_csr``
     - -888.6
     - 47
     - 55.3
     - 0
     - 693.0
     - 2,046
   * - ``bnc_amap``
     - 15.1
     - 0
     - 15.1
     - 0
     - 260.6
     - 6,072

Before the change, ``bnc_ise`` failed at the CompAck query ports by up to
697.6 ps (21 cells from its entry state) besides the pool's free port.
``bnc_ucm`` failed at the map lookup (-459.8 ps from the received packet),
at the answer ready (-216.1 ps), at the freed-entry count (-1,066.6 ps)
and at its pool ports. ``bnc_csr`` failed at every signal of the map's
register port, worst at the write data that merges the map's read data
(-888.6 ps). After the change the CompAck query leaves with 220.2 ps of
slack, the map lookup and the freed-entry count with 221.2 and 226.0 ps,
the answer ready with 853.0 ps, and every signal of the register port with
at least 224.9 ps. The CSR block takes the map's read data with 272.4 ps to
spare, and the map drives it with 360.9 ps.

The failures left in ``bnc_ise`` and ``bnc_ucm`` end at the pool's
reservation, allocation, free and cancel ports, whose requests leave
through logic and whose grants come back in the same cycle (the largest,
-1,095.0 ps, from a fabric answer into the uncached source's pool cancel
and free). ``bnc_ucm`` also misses by 3.7 ps at ``req.ready``, the
source's ready for the link agent's uncached requests, which is read
through five cells from the entry valid flags. It passed with 10.4 ps
before the change, which did not touch that logic.

The RTL of ``766b178`` passes ``ise_directed``, ``csr_amap``,
``ucm_directed``, ``ucm_random_1``, ``ucm_random_2`` and ``ucm_reset``,
and on the four-node build ``top_latency`` (request path 12 cycles, home
path 14), ``top_compack_hold``, ``top_uc_write_read``, ``top_uc_random``,
``top_int_msg``, ``top_uc_timeout``, ``top_poison_e2e``, ``top_ras_apb``,
the four ``top_ucs_*`` tests, ``top_three_hop``, ``top_wb_cross_wb_first``,
``top_wb_cross_snoop_first``, ``top_inv_before_deferred``,
``top_recall_forward_cycle``, ``top_inv_sharers``, ``top_upgrade_recall``
and ``top_random_1``, each with ``make test-<name>`` at its default seed.
The mutant rows whose lines moved (M035 to M040) are killed by
``ucm_random_1``. The rest of ``make test`` was not run on this change.

The whole block at ``a42efc1``, before these changes, missed 1667 ps by
789.5 ps with 4,783 failing end points, all register to register (``make
synth TOP=bnc_top`` at the default parameters). Its netlist was timed again
with OpenSTA and the same constraints, taking the worst path to each
failing end point and the units that the path passes. That listing was made
with a short script outside the project. The paths fall into these groups:

.. list-table::
   :header-rows: 1

   * - Units passed
     - Failing end points
     - Worst slack (ps)
     - Connection
   * - ``bnc_rrt``, ``bnc_lbp`` and a pool client
     - 1,250
     - -789.5
     - Pool reservation and free ports
   * - ``bnc_ht``, ``bnc_lbp``
     - 1,303
     - -377.9
     - Pool reservation and free ports
   * - ``bnc_fpl``, ``bnc_ht``, ``bnc_fpl``
     - 1,740
     - -186.3
     - Home tracker's ready for fabric requests
   * - ``bnc_fpl``, ``bnc_ht``
     - 13
     - -118.2
     - Fabric requests into the home tracker's intake
   * - ``bnc_rrt``, ``bnc_rld``
     - 416
     - -80.1
     - RRT's directory request
   * - ``bnc_rrt`` alone
     - 60
     - -118.3
     - Inside the RRT (entry state to the send register)
   * - ``bnc_fpl``, ``bnc_ucm``, ``bnc_sla``
     - 1
     - -20.7
     - Ended uncached source entries into the link agent's REQ credit count

Every failing path between units runs through the pool's ports or the home
tracker's ports, or is the RRT's directory request, except one. That path
runs from the packet layer's receive stage through the uncached source's
answer match into the link agent's owed REQ credits, and the count of ended
entries now leaves from a register (``766b178``). In the unit run of
``bnc_ucm`` with its budgets, the fabric answer reaches that register with
261.7 ps to spare. The whole block has not been synthesized with the
change.

Home tracker ports
~~~~~~~~~~~~~~~~~~

``bnc_ht`` was then run alone with a row of the budget table for each of
its ports (``make synth TOP=bnc_ht`` at the default parameters). Every
failure is at a port, and no register-to-register path fails.

.. list-table::
   :header-rows: 1

   * - Commit
     - Worst slack (ps)
     - Failing end points
     - Worst register to register (ps)
     - Cell area (µm²)
     - Cells
   * - ``a42efc1``
     - -820.0
     - 7,640
     - 119.0
     - 29,342
     - 224,148
   * - ``9fee868``
     - -428.5
     - 179
     - 51.1
     - 30,761
     - 236,355
   * - ``d8d920b``
     - -311.5
     - 879
     - 58.7
     - 31,056
     - 236,357
   * - ``6e1fcd5``
     - -71.1
     - 2
     - 64.2
     - 31,289
     - 241,231
   * - ``ea1293d``
     - -27.2
     - 1
     - 60.5
     - 31,444
     - 243,767

At ``a42efc1`` the run took 607 s to the netlist. Its worst ports were the
export directory's clear mask (-820.0 ps through 20 cells), the pool's
reservation and allocation ports, the fabric request's ready and map
lookup valid (up to -651.1 ps from the packet layer's 45 %), the directory
request (up to -706.8 ps from the same input), the response packet
(-631.9 ps), the socket request and snoop answer fields (-318 to -541 ps)
and the snoop arrival flag (-90.3 ps).

A first version of the changes, which was not committed, missed by
790.2 ps with 4,116 failing end points, none register to register, and
30,604 µm² in 234,682 cells. Apart from the pool's reservation,
allocation and free ports (up to -790.2 ps), which were then still answered
in the same cycle, it failed at ``sock.req_valid`` (-508.4 ps) and
``sock_snp.rsp_valid`` (-404.1 ps), because the write block and the answer
hold were applied to the request vectors and fanned out to the 96 entries
through a buffer chain before the choice's AND-OR, and from the fabric
request into the free-entry searches and the line CAM's write enables
(-211.4 ps) and to ``fab_req.ready`` through the opcode decode (-11.7 ps).
The committed version applies the block and the hold to the held choice,
tells a PutM by its data flag and keeps the take out of the free-entry
searches.
At ``9fee868``, which adds the registered pool handshake, the run took
785 s to the netlist. Four ports still fail. ``sock.req_valid`` (-428.5 ps)
is read out of the held socket request choice through 13 cells (761.9 ps),
against the 333 ps that a launched output leaves. ``sock_snp.rsp_valid``
(-147.3 ps, 8 cells) fails the same way. The pool's allocation valid
misses its 50 % split by 113.1 ps, and the fabric request reaches the
tracker's registers 59.0 ps late through 22 cells. The snoop arrival flag
and every captured port meet their rows.

At ``d8d920b`` the worst path of 878 of the 879 failing end points starts
at the fabric request, and the other is ``sock.req_valid`` (-85.1 ps,
7 cells from the held socket request choice). The take of a
new line reached the entries' next state, and through it every request
register and the launched flags of the socket request and snoop answer
choices (-311.5 ps, 28 cells). It also reached the victim take, and with
it the eviction entry writes and the line CAM. From ``6e1fcd5`` the request
registers read the next state without the new line's entry, the victim take
and the CAM's line are chosen without the fabric request, and the run took
574 s to the netlist. Every fabric request row is then met, the closest
being the map lookup passed straight through (17.6 ps). Two end points still
fail, both from ``sock.req_ready`` at its 55 % row into the socket request
choice's still-asks flag (-71.1 ps, 17 cells) and its write flag
(-40.6 ps), through the take of the held entry and every entry's next
socket request. At ``d8d920b`` that port had missed by 97.0 ps behind the
fabric request's paths. ``sock.req_valid`` meets its row with 7.8 ps
(5 cells).

From ``ea1293d`` the socket request choice reads the next requests as they
are before the port's take, registers its valid apart from the pick flag,
and the write holds read a copy of the offer flag of their own. The run took
592 s to the netlist. ``sock.req_ready`` then meets its row with 238.6 ps
(11 cells) and every fabric request row is met as before. The one failing
end point is the arrival flag straight through to ``sock.req_valid``
(-27.2 ps, 4 cells, port to port), which the 10 % and 80 % rows leave
167 ps for, and which met its rows with 4.0 ps at ``d8d920b``. A version
without the offer flag's copy missed by 80.5 ps at ``sock.req_valid``
through a buffer chain on that flag, which also drives the 96 entries.

Reset stage and pool allocation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

From ``86c9d84`` the units that gate a ready with their reset take it from
a flop of ``bnc_reset_stage`` ("Architecture", Clock and reset), and their
unit runs give ``rst_n`` the 5 % of the reset row. From ``a77f27d`` the
pool's allocation grant shows the stash head from flops and its allocation
rows are captured and launched, and from ``693a1ad`` the pool gates its
readies and grants with a reset copy of their own. Both rows were taken
with ``make synth TOP=<unit>`` at the default parameters.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Worst slack (ps)
     - Failing end points
     - Worst register to register (ps)
     - Cell area (µm²)
   * - ``bnc_lbp``
     - ``693a1ad``
     - 135.5
     - 0
     - 213.7
     - 6,747
   * - ``bnc_ht``
     - ``a77f27d``
     - -412.9
     - 898
     - 94.9
     - 30,772

At ``a77f27d`` ``bnc_lbp`` had missed by 111.7 ps at its seven ready and
grant outputs, which then waited for the 7-cell buffer tree of the pool's
reset. The home tracker's RTL is that of ``61c541c``. Its allocation valid
now meets the captured row with 78.7 ps (21 cells), the grant arrives with
812.6 ps to spare, and no path from ``rst_n`` fails. It still fails at
``sock.req_valid`` (-412.9 ps, 13 cells), ``sock_snp.rsp_valid``
(-224.2 ps), from the fabric request packet into the entries' cancel wishes
(-126.0 ps, 25 cells) and at the fabric request valid (-49.5 ps), all at
ports.

The whole block at ``86c9d84``, with the reset stage and the pool as at
``61c541c``, misses 1667 ps by 205.5 ps with 1,779 failing end points, all
register to register (``make synth TOP=bnc_top``, 2,983 s to the netlist).
No path from ``rst_n`` or from the reset stage fails, where ``61c541c`` had
failed by 263.1 ps from ``rst_n`` through 31 cells. The failing paths group
by the units they pass as follows (``unit_routes.rpt``).

.. list-table::
   :header-rows: 1

   * - Units passed
     - Failing end points
     - Worst slack (ps)
   * - ``u_rrt``
     - 107
     - -205.5
   * - ``u_ht``, ``u_lbp``, ``u_ht``
     - 104
     - -164.0
   * - ``u_ht``, ``u_lbp``
     - 364
     - -136.5
   * - ``u_rrt``, ``u_sla``
     - 619
     - -92.1
   * - ``u_ht``, ``u_sla``, ``u_ucm``
     - 347
     - -77.2
   * - ``u_rrt``, ``u_rld``
     - 212
     - -69.0
   * - ``u_sla``
     - 8
     - -41.3
   * - ``u_ht``, ``u_sla``, ``u_ht``
     - 14
     - -27.8
   * - ``u_ise``, ``u_rrt``
     - 4
     - -27.8

At ``693a1ad``, with the launched allocation grant and the pool's own reset
copy for its readies, the whole block still misses by 205.5 ps but with
1,311 failing end points (1,849 s to the netlist, 173,932 µm²). Both routes
through the pool are gone, and the remaining seven groups are those above
with the same counts and slacks. Hold is unchanged (-14.1 ps at the slow
corner, -6.3 ps at the fast), and the fast corner meets setup with
196.1 ps.

At ``375ea78`` the whole block misses by 854.9 ps with 6,064 failing end
points (2,517 s to the netlist with two units mapped at a time,
176,346 µm²). The link agent's writeback token and owed-request counters now
add the RRT's request ready in the cycle it is given, and the ready is still
worked out from the RRT's request pick through about 20 cells, so the route
from the RRT into the link agent is the worst.

.. list-table::
   :header-rows: 1

   * - Units passed
     - Failing end points
     - Worst slack (ps)
   * - ``u_rrt``, ``u_sla``
     - 2,430
     - -854.9
   * - ``u_sla``
     - 3,180
     - -400.7
   * - ``u_fpl``, ``u_ht``
     - 3
     - -132.2
   * - ``u_ise``, ``u_rrt``
     - 144
     - -104.1
   * - ``u_rrt``, ``u_rld``
     - 195
     - -70.7
   * - ``u_sla``, ``u_rrt``
     - 24
     - -35.3
   * - ``u_rrt``
     - 88
     - -25.4

Inside the link agent the failing paths run from the head of the RRT's
completion input queue into the CompAck table's use-once flags (47 cells),
and from the line queue's head into the packer's REQ credit count
(-327.3 ps). Hold is as at ``693a1ad``, and the fast corner meets setup
with 193.7 ps.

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

CI time
-------

``.ci/run`` runs six steps on a clean clone. The test step runs ``make
test COVERAGE=1``, so that every unit and one-controller build also counts
lines, branches and cover points, and lint and elab run beside it in the
background. Formal runs after the test step, alone, because its proofs have
a time limit that a loaded machine can reach. The coverage step (``make
coverage-merge``) then merges the counts that the tests left, and the
mutants run last. Every step prints its own wall and
CPU time, and the run ends with a table of them. The aim is about
30 minutes on 8 cores.

The whole ``.ci/run`` ran at ``b38c8fa`` on a clean clone with an empty
HOME, on 8 cores with no other work, in 1,714 s. The test step used 9,750 s
of processor time and failed on one test, ``top_random_1``, whose
end-of-run stimulus check found that node 0's socket never held the
controller out of DAT credit. That test is listed in ``dv/known_fail.txt``
since, and every other step passed.

.. list-table::
   :header-rows: 1

   * - Step
     - Wall time
     - Result
   * - lint (beside the test step)
     - 32 s
     - pass
   * - elab (beside the test step)
     - 173 s
     - pass
   * - test, ``COVERAGE=1``
     - 1,322 s
     - 210 of 213 pass, two listed failures and ``top_random_1``
   * - formal
     - 149 s
     - 21 of 21 runs pass
   * - coverage merge
     - 2 s
     - 99.0 % of lines, 98.7 % of branches, 37 of 37 cover points, 128 tests
   * - mutants, ``COVERAGE=1``
     - 241 s
     - 57 of 59 due rows killed, 2 listed survivors, none waived

At ``cdfeb81`` the run took 1,740 s with every step passing (test step
1,291 s and 9,411 s of processor time, formal 126 s for 19 runs, mutants
320 s).

At ``e7162b9`` the run took 1,591 s (test step 1,205 s and 8,657 s of
processor time, formal 149 s for 17 runs, mutants 234 s for 44 rows).

The run before, at ``bdcb700``, took 3,088 s with a four-node build and run
of another tree beside its test step for about half an hour, and the one at
``eb25a1a``, on a machine without other work, took 2,291 s, of which 1,904 s
were the test step and 62 s the formal step without the RTL proofs.

The test step at ``e7162b9`` kept about 7.2 of the 8 cores busy on
average (8,657 s of CPU time in 1,205 s), so it is bound by CPU time more
than by the order of its builds. The table sums the CPU time that each
group of tests reported in that run, builds included.

.. list-table::
   :header-rows: 1

   * - Group
     - Tests
     - CPU time (s)
   * - Four-node build (``top_small``), made by ``top_remote_write``
     - 1
     - 1,369
   * - Four-node runs
     - 63
     - 2,563
   * - One-controller builds and runs, with coverage
     - 51
     - 2,803
   * - Unit builds and runs, with coverage
     - 65
     - 1,652
   * - Testbench self-tests, at -O1
     - 19
     - 172

The four-node build finished about 600 s into the step. The unit builds
queue for build slots behind every top-level build, so they finished
between 775 s and 1,114 s, and the step ended at 1,205 s with
``rrt_random_128`` (its own build and run) and the longest four-node run,
``top_local_remote_race_fresh`` (200 s of CPU time). Only that last part of
about 120 s left cores idle. A larger cut needs less CPU time, most likely
in the four-node runs, which are compiled at -O0. Compiling the small
build's evaluation code at -O1 was started here on a machine at a load of
80 to 88 and stopped before its build finished, so its effect has not been
measured.

The older figures below come from the CI run at ``d70888d``, from the CI forms run here on
the small four-node build of the testbench at ``e939516``, and from builds
made here. The estimate at the end of this
section is reckoned from them.

Test times of the CI run
~~~~~~~~~~~~~~~~~~~~~~~~

The table gives every test of the test step of ``.ci/run`` at ``d70888d``,
on a clean clone with an empty HOME and 8 cores at a load of 8 to 11, from
the test logs of that run. Tests that share a build run one binary, and the
build's CPU and wall time stand on the row of the test that made it. Build
CPU time is the user and system time of that test less the CPU time that
its simulation reports. Run times are the simulation's own report, and its
wall time includes the wait for a core, because every test of a build
starts when the build is done. The run of ``top_random_full_dir`` stopped
at the 2,400 s limit of one simulation, and ``top_one_mid_random`` and
``top_compack_hold`` failed at that commit and report no time of their own,
so their rows give the CPU time of the whole test. Builds named with a hash
are keyed by their command.

.. csv-table::
   :header: "Build", "Test", "Build CPU (s)", "Build wall (s)", "Run CPU (s)", "Run wall (s)"
   :widths: 24, 30, 11, 11, 11, 13

   ht, ht_directed, , , 3, 18
   ht, ht_evict_upgrade, , , 3, 20
   ht, ht_one_pass, , , 4, 24
   ht, ht_random_1, , , 17, 113
   ht, ht_random_2, 128, 501, 16, 113
   ht, ht_random_3, , , 16, 107
   ht, ht_random_snoop_1, , , 15, 106
   ht, ht_random_snoop_2, , , 16, 108
   ht, ht_random_snoop_3, , , 15, 106
   ht, ht_reset, , , 3, 19
   ht, ht_snoop_arriving, , , 1, 9
   ht, ht_snoop_before_read, , , 1, 5
   ht, ht_snoop_meets_request, , , 2, 13
   ht, ht_snoop_relink, , , 1, 8
   one_high, top_one_high_evict, , , 27, 53
   one_high, top_one_high_home, , , 10, 21
   one_high, top_one_high_random, , , 87, 468
   one_high, top_one_high_remote, 568, 828, 55, 167
   one_high, top_one_home_throughput, , , 113, 594
   one_high, top_one_req_throughput, , , 105, 560
   one_low, top_one_low_evict, , , 22, 84
   one_low, top_one_low_home, 379, 459, 17, 62
   one_low, top_one_low_random, , , 40, 140
   one_low, top_one_low_remote, , , 24, 75
   one_low, top_one_reset_alone, , , 48, 168
   one_low, top_one_reset_alone_stream, , , 41, 139
   one_mid, top_one_decode_fabric, , , 2, 8
   one_mid, top_one_mid_evict, , , 20, 63
   one_mid, top_one_mid_random, , , 8, failed
   one_mid, top_one_mid_remote, , , 57, 177
   one_mid, top_one_overflow_inv, , , 7, 22
   one_mid, top_one_refused_victim, , , 10, 35
   one_mid, top_one_vector_skip_home, 518, 720, 24, 77
   one_mid, top_one_vector_upgrade, , , 15, 52
   tb_bnc_crc32c-df8d371611, common_crc32c, 20, 33, 0, 1
   tb_bnc_ffs-12c6a394ff, common_ffs, 13, 19, 1, 4
   tb_bnc_fifo-0e33052888, common_fifo, 18, 53, 1, 5
   tb_bnc_rr_arb-28c94e2537, common_rr_arb, 15, 13, 1, 2
   tb_bnc_secded-ff419a5da8, common_secded, 41, 149, 2, 21
   tb_bnc_sp_ram-327d9220e6, common_sp_ram_macros, 28, 39, 1, 4
   tb_bnc_sp_ram-b6a1bc3425, common_sp_ram, 18, 52, 1, 15
   tb_csr-149e66d9f6, csr_amap, 42, 110, 0, 2
   tb_dir-0224626f06, dir_rld_512x1, 45, 65, 7, 17
   tb_dir-0b99792955, dir_rld_8192x4, 69, 118, 19, 61
   tb_dir-64900d0cbf, dir_exd_512x4, 89, 276, 58, 361
   tb_dir-a87278cb60, dir_exd_8192x4, 83, 127, 54, 135
   tb_dir-c224a158c1, dir_rld_512x4, 68, 64, 19, 123
   tb_dir-de0dce48bb, dir_exd_512x1, 51, 47, 16, 34
   tb_exd_sharers-53c31d6e6f, dir_exd_sharers, 14, 15, 3, 7
   tb_fpl-2149202e9e, fpl_alloc_refill, 90, 319, 5, 29
   tb_fpl-3ac758e0eb, fpl_replay_full, 90, 142, 3, 6
   tb_fpl-701795d534, fpl_error_count, , , 4, 31
   tb_fpl-701795d534, fpl_link, , , 12, 88
   tb_fpl-701795d534, fpl_pool_stall, , , 4, 31
   tb_fpl-701795d534, fpl_replay, , , 10, 72
   tb_fpl-701795d534, fpl_reset, 90, 278, 6, 45
   tb_ise-7947e1211c, ise_directed, 49, 53, 0, 0
   tb_lbp-859778e490, lbp_traffic, 48, 138, 3, 23
   tb_rrt-05144463c7, rrt_random_128, 168, 751, 70, 370
   tb_rrt-0681d5e806, rrt_directed, 118, 288, 9, 89
   tb_rrt-0681d5e806, rrt_random, , , 6, 52
   tb_sla-6dc6a5bbe6, sla_backpressure, 88, 83, 1, 1
   tb_sla-6dc6a5bbe6, sla_credit_hold, , , 1, 2
   tb_sla-6dc6a5bbe6, sla_directed, , , 1, 3
   tb_sla-6dc6a5bbe6, sla_random_1, , , 1, 2
   tb_sla-6dc6a5bbe6, sla_random_2, , , 1, 3
   tb_sla-6dc6a5bbe6, sla_reset, , , 0, 1
   top_selftest, top_selftest_crc, 171, 82, 0, 0
   top_selftest, top_selftest_fnode, , , 24, 57
   top_selftest, top_selftest_fnode_grant, , , 0, 0
   top_selftest, top_selftest_fnode_inv, , , 0, 0
   top_selftest, top_selftest_link, , , 0, 0
   top_selftest, top_selftest_ref_uc, , , 0, 0
   top_selftest, top_selftest_ref_uc_order, , , 0, 0
   top_selftest, top_selftest_ref_uc_stale, , , 0, 0
   top_selftest, top_selftest_ref_uc_unperformed, , , 0, 0
   top_selftest, top_selftest_socket, , , 0, 0
   top_selftest, top_selftest_socket_compack_edge, , , 0, 1
   top_selftest, top_selftest_socket_early_snoop, , , 0, 0
   top_selftest, top_selftest_socket_late, , , 0, 0
   top_selftest, top_selftest_socket_poison_added, , , 0, 0
   top_selftest, top_selftest_socket_poison_dropped, , , 0, 0
   top_selftest, top_selftest_socket_slow, , , 0, 0
   top_selftest, top_selftest_socket_stale, , , 0, 0
   top_selftest, top_selftest_socket_stale_grant, , , 0, 0
   top_selftest, top_selftest_switch, , , 2, 5
   top_small, top_cex_evict_before_answer, , , 11, 100
   top_small, top_cex_read_before_answer, , , 9, 102
   top_small, top_cex_recall_wb, , , 106, 826
   top_small, top_cex_sharer_data, , , 14, 154
   top_small, top_cex_victim_update, , , 27, 278
   top_small, top_cex_wb_before_snoop, , , 10, 106
   top_small, top_cex_wb_cmp_overtakes, , , 10, 99
   top_small, top_compack_hold, , , 11, failed
   top_small, top_crc_replay_full, , , 13, 140
   top_small, top_decode_error, , , 9, 97
   top_small, top_ecc_exd, , , 16, 183
   top_small, top_ecc_rld, , , 19, 202
   top_small, top_evict_buffer_full, , , 107, 829
   top_small, top_evict_putm_after_recall, , , 31, 322
   top_small, top_evict_putm_before_recall, , , 35, 340
   top_small, top_evict_sharers_ptr, , , 34, 331
   top_small, top_evict_upgrade_after_ptr, , , 35, 353
   top_small, top_evict_upgrade_before_ptr, , , 36, 365
   top_small, top_home_wb_cross_snoop, , , 120, 894
   top_small, top_int_msg, , , 6, 63
   top_small, top_inv_before_deferred, , , 12, 124
   top_small, top_inv_merge, , , 10, 114
   top_small, top_inv_sharers, , , 15, 162
   top_small, top_latency, , , 45, 417
   top_small, top_local_remote_race_fresh, , , 367, "1,931"
   top_small, top_local_remote_race_gone, , , 359, "1,924"
   top_small, top_local_remote_race_home, , , 294, "1,701"
   top_small, top_merged_reads, , , 8, 94
   top_small, top_poison, , , 18, 188
   top_small, top_poison_e2e, , , 14, 157
   top_small, top_race_gone_read, , , 11, 130
   top_small, top_random_1, , , 457, "2,036"
   top_small, top_random_2, , , 472, "2,046"
   top_small, top_random_3, , , 472, "2,052"
   top_small, top_random_4, , , 458, "2,034"
   top_small, top_random_5, , , 456, "2,031"
   top_small, top_random_6, , , 472, "2,045"
   top_small, top_random_7, , , 482, "2,055"
   top_small, top_random_crc, , , 271, "1,616"
   top_small, top_random_crc_2, , , 281, "1,650"
   top_small, top_random_full_dir, , , 764, "2,400 (limit)"
   top_small, top_random_poison, , , 335, "1,862"
   top_small, top_ras_apb, , , 56, 468
   top_small, top_recall_forward_cycle, , , 38, 377
   top_small, top_remote_read, , , 7, 68
   top_small, top_remote_write, , , 12, 131
   top_small, top_request_behind_putm, , , 25, 256
   top_small, top_reset_first_access, , , 6, 67
   top_small, top_reset_mid_traffic, , , 373, "1,936"
   top_small, top_three_hop, "1,736", "1,006", 14, 149
   top_small, top_uc_random, , , 137, 957
   top_small, top_uc_timeout, , , 17, 184
   top_small, top_uc_write_read, , , 13, 143
   top_small, top_ucs_error_logs, , , 13, 141
   top_small, top_ucs_int_order, , , 69, 550
   top_small, top_ucs_pool_fill, , , 217, "1,320"
   top_small, top_ucs_silent_coherent, , , 76, 621
   top_small, top_upgrade, , , 16, 163
   top_small, top_upgrade_recall, , , 37, 357
   top_small, top_wb_cross_snoop_first, , , 10, 106
   top_small, top_wb_cross_wb_first, , , 11, 120
   top_small, top_writeback, , , 8, 95
   ucm, ucm_directed, 49, 166, 0, 1
   ucm, ucm_random_1, , , 1, 8
   ucm, ucm_random_2, , , 1, 9
   ucm, ucm_reset, , , 0, 0

By build, the same run gives the table below. The four-node harness
(``top_small``) carries 62 of the 152 tests and about 9,600 of the 14,000 s
of CPU time, and its build alone took 1,006 s of the step's 3,412 s. Fifteen
of its tests (the seven ``top_random_<n>``, the three local-versus-remote
races, ``top_reset_mid_traffic``, the two ``top_random_crc``,
``top_random_poison`` and ``top_random_full_dir``) used 6,312 s of CPU time
between them, and each of them ran for 1,600 to 2,060 s of wall time once the
build was done, because all 62 tests of the build started together. Many
unit builds waited for one of the step's four build slots while the
harness compiled. By the logs, about 4,650 s of CPU time were used in the
first 1,006 s, an average of 4.6 of the 8 cores.

.. list-table::
   :header-rows: 1

   * - Build
     - Tests
     - Build CPU (s)
     - Build wall (s)
     - Run CPU, all tests (s)
   * - ``top_small``
     - 62
     - 1,736
     - 1,006
     - 7,887
   * - ``one_high``
     - 6
     - 568
     - 828
     - 397
   * - ``one_mid``
     - 8
     - 518
     - 720
     - 143
   * - ``one_low``
     - 6
     - 379
     - 459
     - 192
   * - ``top_selftest``
     - 19
     - 171
     - 82
     - 27
   * - ``ht``
     - 14
     - 128
     - 501
     - 114
   * - 24 unit builds
     - 37
     - 1,404
     -
     - 322
   * - All
     - 152
     - 4,902
     -
     - 9,081

CI forms
~~~~~~~~

The table gives the CPU time of each test at its full length in the CI run
at ``d70888d`` and of its CI form, run here with the seed of its name. The CI forms were run
with the binary directly, at a load of 21 to 35 on 8 cores, and their wall
times say nothing about CI. A CI form that failed its stimulus check was
given up, and its test runs at full length in CI again.

.. list-table::
   :header-rows: 1
   :widths: 30 16 30 24

   * - Test
     - Full length, CPU (s)
     - CI form
     - CI form, CPU (s) and result
   * - ``top_random_1``
     - 457
     - 500 operations a socket
     - 177, pass
   * - ``top_random_2``
     - 472
     - 500 operations a socket
     - 189, pass
   * - ``top_random_3``
     - 472
     - 500 operations a socket
     - 195, pass
   * - ``top_reset_mid_traffic``
     - 373
     - 200 and 150 operations a socket after the resets
     - 206, pass
   * - ``top_local_remote_race_home``
     - 294
     - 13 offsets around the same-cycle meeting
     - 88, pass
   * - ``top_local_remote_race_gone``
     - 359
     - 13 offsets around the same-cycle meeting
     - 116, pass
   * - ``top_local_remote_race_fresh``
     - 367
     - 13 offsets around the same-cycle meeting
     - 118, failed (only one order reached), so the test sweeps every
       offset in CI, which passed here in 398 s
   * - ``top_random_crc``
     - 271
     - 300 operations a socket
     - failed (node 1 sent no Evict), so the test runs at full length in CI
   * - ``top_random_poison``
     - 335
     - 350 operations a socket
     - failed (node 1 sent no Evict), so the test runs at full length in CI
   * - ``top_random_full_dir``
     - 764 at the limit
     - Fill of 16 sets to twice their ways, then 300 random operations a socket
     - 298, failed (node 0 sent no Evict) after checking 2,669 loads; with ``+length=600``, 498 and the same failure after 3,199 loads

``top_random_4`` to ``top_random_7`` and ``top_random_crc_2`` keep their
full length in CI. Their CI forms were started, but they could not finish
on the loaded machine before this work had to be committed, and the
failures of the shorter CRC and poison forms on the Evict check showed that
a shorter form cannot be taken to pass without a run.

Coverage in the test step
~~~~~~~~~~~~~~~~~~~~~~~~~

With ``COVERAGE=1``, ``make test`` builds and runs the tests of
``COVERAGE_TESTS`` (every unit and one-controller test by default) with
coverage on, and leaves the four-node builds as they are. The coverage step
then only merges. A shared build is reused only if its command is the same,
so a build with coverage is never taken for one without, or the other way
round. The mutants are built with coverage too, because the compiler cache
then holds their unchanged files from the test step.

The cost of counting was measured on ``dir_exd_512x4``, whose testbench
was built twice with the compiler cache off (``CCACHE_DISABLE=1 make
BUILD=<folder> test-dir_exd_512x4``, once with ``COVERAGE=1``) on 8 cores
at a load of 25 to 35. The build's CPU time is the test's CPU time less the
CPU time that its simulation reports.

.. list-table::
   :header-rows: 1

   * - Figure
     - Without coverage
     - With coverage
   * - Build, CPU time (s)
     - 91
     - 108
   * - Run, CPU time (s)
     - 62
     - 59

The build took 19 % more CPU time and the run none that this measurement
can tell. The one-controller builds and the merge were not measured with
and without coverage here.

Estimate
~~~~~~~~

The estimate starts from the test step of the CI run at ``d70888d``,
14,012 s of CPU time, and changes it by the figures above. The CI forms of
``top_random_1`` to ``top_random_3``, ``top_reset_mid_traffic`` and two of
the races save about 1,460 s, and ``top_random_full_dir`` takes 298 s in
place of the 764 s after which it reached the limit. The full sweep of
``top_local_remote_race_fresh`` took 31 s more than at ``d70888d``.
Counting coverage in the unit and one-controller builds, whose builds took
2,995 s, adds about 570 s at 19 %. The test step then needs about 12,700 s
of CPU time. Lint,
elab and formal add 466 s beside it, and the mutants took 2,251 s at
``d70888d``. That is about 15,400 s, or 32 minutes of 8 fully used cores,
so ``.ci/run`` will take about 35 to 40 minutes on 8 cores that nothing
else uses, above the 30 minutes aimed at. The rest of the gap lies in the
random tests that still run at full length in CI (``top_random_4`` to
``top_random_7``, the two CRC tests and the poison test, about 2,750 s
between them), whose CI forms need lengths that still reach an Evict at
every socket.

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

With the port budget table, the same run misses 1667 ps by 122.0 ps at
``25f1906`` (152 end points) and by 153.2 ps at ``2e86a1c``, which keeps
the two clients' operations of a line in acceptance order ("Architecture",
Remote-line directory port), with 277 end points. Every failing end point
is at a port, and no register-to-register path fails in either run. The
cell area grew from 18,204 to 18,481 µm² and the Yosys flip-flop area from
6.23E+03 to 6.45E+03.

.. list-table:: ``bnc_rld`` ports that miss, before and with the client order
   :header-rows: 1

   * - Port
     - Slack at ``25f1906`` (ps)
     - Slack at ``2e86a1c`` (ps)
     - Cells at ``2e86a1c``
   * - ``rst_n`` to ``ise.req_ready``
     - -122.0
     - -153.2
     - 4
   * - ``rst_n`` to ``rrt.req_ready``
     - -94.8
     - -119.4
     - 5
   * - ``rrt.req_line`` into a directory port queue
     - -18.2
     - -46.4
     - 10
   * - ``ise.req_line`` into the ISE's directory port queue
     - 399.6
     - -35.2
     - 13
   * - ``rrt.req_valid``
     - -15.3
     - -27.8
     - 11

The ready outputs are gated by the raw reset, as in the known issues. The
line inputs now choose whether the operation passes straight to its port
or queues in the RLD, from the bank bits and registers only.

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
   * - ``79408c0``
     - 1
     - 0.450
     - 29 to 26 (limit +64)
     - pass

At ``79408c0`` (``make`` seed 1) the test also printed the home legs of the
1,730 RdShared requests that arrived in the window, taken at the
controller's ports ("Verification", Read legs).

.. list-table::
   :header-rows: 1

   * - Leg at the home
     - Mean (cycles)
     - 99th percentile
   * - Fabric port to the home's socket request
     - 15.4
     - 17
   * - Socket request to its first data beat
     - 21.6
     - 24
   * - First data beat to the fabric response out
     - 14.5
     - 17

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

Message model
~~~~~~~~~~~~~

``make model`` ran the message model cut down as "Verification", Protocol
models describes, at ``e42acd9``, the commit that made the cut. The model is
written from the protocol as the RTL builds it and was not changed
otherwise. The checker times below are wall-clock times on two threads,
without generating and compiling the checker, on 8 cores shared with other
work.

.. list-table:: Message model runs at ``e42acd9``
   :header-rows: 1
   :widths: 24 20 16 40

   * - Run
     - States
     - Time (s)
     - Result
   * - ``bnc_msg``
     - 180,725
     - 32
     - no error, every cover hit, in ``make model`` at a load of 25 to 29
   * - ``bnc_msg``
     - 180,725
     - 69
     - no error, in ``make -C model bnc_msg`` at a load of 21 to 26
   * - ``bnc_msg_live``
     - 23,077
     - 7
     - no error, in ``make model`` at a load of 25 to 29
   * - ``bnc_home_pipe``, ``bnc_home_pipe_snoop``, ``bnc_home_pipe_live``
     - 273,891, 121,102, 36,797
     - 88, 20, 12
     - no error, and every cover of the first two hit, in ``make model`` at a
       load of 25 to 29

Uncut, ``bnc_msg`` explored 2,239,844 states in 137 s at a load of 4 to 7
on the same machine, with generation and compilation taking 63 s more, so
the cut explores about a twelfth of the states. The whole ``make -C model bnc_msg`` of the cut
model took 316 s at a load of 21 to 26, of which 247 s went to generating
and compiling the checker, against 200 s in all for the uncut run at a load
of 4 to 7. The whole ``make model``, with all five runs passing, took 435 s
at a load of 25 to 29. No run was made on an otherwise idle machine.

``make model`` was run again at ``d8227fa`` on 8 cores whose load rose from
1 to 56 during the run. ``bnc_msg`` found no error in 180,725 states (30 s)
and ``bnc_msg_live`` none in 23,077 states (10 s), but ``bnc_home_pipe``
reached the 300 s limit, so the target failed after 529 s, of which 126 s
were processor time in user mode. The uncut message model, run by hand
with the same flags on the same machine at a load of about 90, had explored
1,240,000 states after 1,162 s. These runs give no time for an idle
machine, and at such loads the models do not fit the limit, cut or uncut.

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

Entry freed at the link agent
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A request entry is now freed once the link agent has taken its last
deferred response, instead of once the response has been sent ("Protocol
state tables", Remote request tracker). At ``79408c0`` (``make`` seed 1)
the test measured the figures below.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``f6c752b``
     - ``79408c0``
   * - Remote reads per cycle (target at least 0.45)
     - 0.458
     - 0.476
   * - Mean RRT entry lifetime (cycles)
     - 277.6
     - 266.7
   * - RRT entries busy on average
     - 127.1
     - 127.0
   * - RRT entries waiting to send, waiting for a grant, in completion and
       done
     - 2.4, 115.6, 7.6 and 1.5
     - 2.6, 120.3, 2.1 and 2.0
   * - Socket data channel toward the socket, beats per cycle
     - 0.916
     - 0.953
   * - RLD operations per read
     - 2
     - 2

The test now prints the requester's legs from the ports. The unloaded
figures are of two probe reads at the final switch latency, and the loaded
ones of the 3,811 reads completed in the window.

.. list-table::
   :header-rows: 1

   * - Leg at the requester
     - Unloaded, mean
     - Loaded, mean
     - Loaded, 99th percentile
   * - Socket request to its REQ credit
     - 3.0
     - 7.4
     - 11
   * - Socket request to fabric request
     - 12.0
     - 24.4
     - 42
   * - Fabric request out to response in
     - 240.0
     - 240.4
     - 243
   * - Fabric response in to the last socket data beat
     - 23.0
     - 24.6
     - 31
   * - Socket request to the last data beat
     - 275.0
     - 289.3
     - 307
   * - Last data beat to the next read accepted
     -
     - 1.9
     - 6

The free leg has 2,184 samples, and one free was left unmatched. A loaded
read takes 22.6 cycles longer at the socket port than an entry lives,
because the entry opens only after the read's dispatch and is freed before
its data reach the socket. Of the 12.4 cycles that the load adds before the
fabric request, 4.4 are in the link agent's dispatch.

Earlier figures
~~~~~~~~~~~~~~~

The first table of this section was taken at ``f6c752b``. At ``57a9564``, before the link agent's window was widened, the test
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

Entry freed at the link agent
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures above are of the RTL before a request entry was freed when the
link agent takes its last deferred response (``79408c0``). ``make
test-top_throughput`` was run again with the RTL and testbench of
``61c541c`` (``make`` seed 1), which has that change, the registered pool
handshake and the home tracker's port registers. It fails with 0.430 line
reads per cycle on its worst node (target 0.45). The run took 1,561 s and
3,035 s of processor time, build included, and the reference model checked
19,240 loads with a longest operation of 579 cycles.

.. list-table::
   :header-rows: 1

   * - Node
     - Line reads per cycle
     - Mean RRT lifetime (cycles)
     - Reads open at the socket port
   * - 0
     - 0.434
     - 321.9
     - 139.6
   * - 1
     - 0.430
     - 324.0
     - 139.3
   * - 2
     - 0.440
     - 317.1
     - 139.5
   * - 3
     - 0.440
     - 317.2
     - 139.9

The 12 unloaded probe reads took 275.0 cycles from socket request to last
data beat, 12.0 of them to the fabric request and 23.0 from the data's
arrival to the last socket beat. The 13,952 loaded reads took 320.1 cycles
on average. The load added 25.3 cycles to the requester's first leg (37.3
against 12.0), 12.1 to the fabric round trip (252.1 against 240.0) and 7.7
to the delivery (30.7 against 23.0). The leg from the last data beat to the
next accepted read took 3.3 cycles, and a request waited 8.2 cycles for
its REQ credit against 3.0 unloaded. On one controller at the same RTL,
``make test-top_one_req_throughput`` gives 0.477 reads per cycle with a
mean entry lifetime of 266.4 cycles. No RTL change was measured on the
throughput build.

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
       minutes of processor time).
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

Coverage
--------

``make coverage`` was run on the RTL of ``a42efc1``, with the checkers of
that commit and the testbench that adds ``fpl_replay_full_nak``. All 72
tests of its default set ran with coverage on and passed. The six tests of
the one-controller build at the default parameters (``top_one_high_*``,
``top_one_home_throughput`` and ``top_one_req_throughput``) were run last
and reached no point that the other 66 had not reached, so they changed no
figure. No four-node test has run with coverage on. The block
reaches 96.9 % of its line points and 98.3 % of its branch points, and all
35 cover points were hit. No line is excluded.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28

   * - Unit folder
     - Line points hit
     - Branch points hit
   * - ``amap``
     - 35 of 36 (97.2 %)
     - 12 of 12 (100 %)
   * - ``common``
     - 31 of 43 (72.1 %)
     - 56 of 58 (96.6 %)
   * - ``csr``
     - 68 of 73 (93.2 %)
     - 38 of 42 (90.5 %)
   * - ``dir``
     - 58 of 58 (100 %)
     - 107 of 108 (99.1 %)
   * - ``exd``
     - 34 of 34 (100 %)
     - 8 of 8 (100 %)
   * - ``fpl``
     - 76 of 83 (91.6 %)
     - 150 of 158 (94.9 %)
   * - ``ht``
     - 101 of 102 (99.0 %)
     - 291 of 292 (99.7 %)
   * - ``ise``
     - 75 of 75 (100 %)
     - 106 of 110 (96.4 %)
   * - ``lbp``
     - 70 of 70 (100 %)
     - 54 of 54 (100 %)
   * - ``rld``
     - 6 of 6 (100 %)
     - 24 of 24 (100 %)
   * - ``rrt``
     - 171 of 174 (98.3 %)
     - 341 of 346 (98.6 %)
   * - ``sla``
     - 128 of 128 (100 %)
     - 193 of 194 (99.5 %)
   * - ``ucm``
     - 39 of 39 (100 %)
     - 90 of 90 (100 %)
   * - Block
     - 892 of 921 (96.9 %)
     - 1470 of 1496 (98.3 %)

Every point missed in ``common`` lies in a function that only sets a
parameter (the CRC-32C matrix and the SECDED masks and positions), which
runs while Verilator elaborates the design. Every point missed in ``fpl``
is of the same kind or is an arm whose only statement is a ``return``
("Verification", Coverage). These 29 points never read as hit in Verilator.
The other 26 misses are register paths that no unit or one-controller test
drives (error injection, counter saturation, a write to an unused address
map offset), empty defaults of case statements in the RRT entry and the
home tracker's intake, and single arms in the RRT, the directory update,
the home tracker's decision, the snoop engine and the link agent. No checker
asserts that those defaults are unreachable, so they are not excluded.

Each cover point was hit by at least one test. ``cp_recall_entry_wait`` is
hit only by ``rrt_directed`` and ``cp_replay_buffer_full`` only by
``fpl_replay_full_nak``. The ECC cover points are hit only by the directory
unit tests, because the ECC tests are four-node tests.

The run built one testbench at a time (``make coverage NPROC=2 VL_JOBS=2
JOBS=1``) on 8 cores that other builds kept at a load of 20 to 30. Its
builds were reordered by hand and run in four batches, and the last merge
came 7,314 s after the start, which includes time between the batches, so
that figure is not the time of one clean run. The slowest builds were the
one-controller testbench at the middle parameters (1,978 s), the one at the
low parameters (568 s) and the packet layer testbenches (263 to 567 s). The
merge and the report take about 4 s.
