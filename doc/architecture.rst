Architecture
============

Barrage-NC is placed beside one server socket and joins it to as many as 31
other nodes through two fabric ports. To its socket it acts in two roles. For
remote addresses it is the home agent: the socket sends it requests, and it
answers each read with Defer and later with a deferred response. For local
addresses it is one more caching agent, which holds every local line that
other nodes have taken. The home side keeps the export directory, with the
states HOME, FRESH and GONE for each exported local line. The requester side
keeps the remote-line directory, which records every remote line that the
socket holds.

The home states, the defer and deferred-reply scheme and the race between a
local upgrade and an incoming remote request come from "NUMA-Q: A New
Commercial Parallel-Processing Architecture" (sections "Implementation
Overview" and "Difficulties With the Standard SCI Cache-Coherence Protocol").
Its linked-list sharing and its sizes are not used. Sharers are kept as four
node pointers that overflow to a vector over node pairs.

You will find the signals and messages at the ports in "Interface", and the
per-state message rules in "Protocol state tables".

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Role
   * - ``bnc_sla`` socket link agent
     - Packs and unpacks socket link flits, keeps the per-channel credits in
       both directions, sends Defer and the deferred response, and holds each
       completed line in the CompAck table until the socket's CompAck
       arrives.
   * - ``bnc_amap`` address map
     - Holds 32 ranges (base, limit, interleave, node list, uncached flag,
       firewall mask). It has one lookup port for socket requests and one for
       incoming fabric requests.
   * - ``bnc_rrt`` remote request tracker
     - Owns each remote transaction from the socket request to the deferred
       response. It has ``RRT_ENTRIES`` request entries with one owner entry
       per line, into which later reads of the line are merged, and separate
       writeback and recall entries.
   * - ``bnc_rld`` remote-line directory
     - Records every remote line in the socket with its permission. It is
       16-way, inclusive and SECDED protected, and hands each victim to the
       RRT as a recall.
   * - ``bnc_ht`` home tracker
     - Serializes each local line in one active entry, which holds the line's
       directory state while the line is busy. It sends grants, forwards and
       invalidations, and resolves the local-versus-remote race. It has 64
       entries, some reserved for socket snoops, and a separate eviction
       buffer for directory victims.
   * - ``bnc_exd`` export directory
     - Keeps the sharers of each exported local line. It is 16-way sparse and
       SECDED protected, and its victims are back-invalidated through the
       eviction buffer.
   * - ``bnc_ise`` incoming snoop engine
     - Takes forwards and invalidations from the fabric, snoops the socket,
       and sends the data straight to the requester and the ack or line to the
       home.
   * - ``bnc_fpl`` fabric packet layer
     - Runs the two fabric ports: routing table, per-network credits,
       CRC-32C, sequence numbers and go-back-N replay. It moves packet data
       between the ports and the line buffer pool.
   * - ``bnc_lbp`` line buffer pool
     - One banked pool of 64-byte buffers for all data in flight, with a
       reservation for each traffic class.
   * - ``bnc_ucm`` uncached and message path
     - Carries remote MMIO reads, posted writes and interrupt messages, in
       order per destination, on the source and the target side.
   * - ``bnc_csr`` registers and RAS
     - APB slave, configuration, error logs, ECC and poison counters, event
       counters and the error interrupt.

Shared definitions are placed in ``bnc_pkg``. Units talk through one
SystemVerilog interface per connection. The common cells are the single-port
RAM wrapper ``bnc_sp_ram``, the SECDED encoder and decoder, the CRC-32C
generator, FIFOs and a round-robin arbiter. Each unit has a checker module
``bnc_<unit>_chk`` with its concurrent assertions, bound to it in every test.
The top module ``bnc_top`` has flat ports only.

Clock and reset
---------------

The core, the socket link, the fabric ports and APB run on one clock of
600 MHz. One synchronous active-low reset ``rst_n`` covers the whole block, so
there is no reset of one clock domain alone. While reset is asserted no port
accepts a transfer. After reset each directory bank clears all its rows in a
hardware sweep, because the RAMs are not assumed to hold anything. The socket
link and the fabric ports offer their first credits only when every sweep is
done and software has set the enable bit. The exact sequence is given in
"Interface".

The top registers ``rst_n`` in ``bnc_reset_stage``, one flop for each unit
that gates a ready or a RAM enable with its reset (pool, both directories,
home tracker, RRT, ISE and UC path). Those units enter and leave reset one
cycle late, so every path from a reset-gated ready starts at a flop and no
path from the ``rst_n`` input crosses a unit boundary. The pool and the RLD
each get a second copy (``port_rst_n``) that gates only their readies, and
the pool's allocation grants, so they do not wait for the buffer tree of the
unit's reset. The link agent, the
packet layer, the CSRs and the address map use the reset only on flops and
take ``rst_n`` itself, so the ports behave from the first cycle after reset as
"Interface", Reset and start-up, gives. A transfer between the two groups in
a cycle in which only one of them is in reset is lost on both sides, because
the other group is reset at the next edge. This holds only if ``rst_n`` is low
for at least two cycles.

Unit boundaries
---------------

Every signal that leaves a unit for another unit is driven straight from a
flop, or it is captured in a flop by the receiving unit behind no more than
a few gates. A path between two flops then does its work in one unit only,
so a unit that meets the clock alone also meets it in the block. Where a
ready or grant must answer its request in the same cycle, or where the work
is shared between two units for another reason, the connection is named in
the table below with the share of the cycle that each side may use.

``make synth TOP=<unit>`` checks the rule. The timing script gives every
port of a unit an external delay from ``syn/port_budgets.tsv``, as a
percent of the 1667 ps period, and stops if a port has no row there. The
two ends of one connection add up to at most the whole period.

.. list-table::
   :header-rows: 1
   :widths: 22 18 18 42

   * - Kind
     - Sender output delay
     - Receiver input delay
     - Meaning
   * - Launched
     - 80%
     - 20%
     - The sender drives the port from a flop, so the receiver has most of
       the cycle. This is the default for every port.
   * - Captured
     - 30%
     - 70%
     - The receiver puts the signal into a flop behind a few gates, so the
       sender may compute it late in the cycle.
   * - Configuration
     - 90%
     - 10%
     - ``bnc_cfg_if`` fields leave the CSR flops unchanged, and some units
       pass a field (the node ID) on into a packet or a lookup.
   * - Reset
     - 95%
     - 5%
     - The units behind ``bnc_reset_stage`` take ``rst_n`` from one flop in
       the top, so only its clock-to-output time and the wire lie outside
       the unit.
   * - Chip ports
     - as ``syn/bnc_top.sdc``
     - as ``syn/bnc_top.sdc``
     - Socket link, fabric and APB pins of ``bnc_sla``, ``bnc_fpl`` and
       ``bnc_csr``.

The connections below are not launched from a flop at ``29282ed``. A split
gives the percent of the period that the sender and the receiver may use,
and a ready that answers its valid in the same cycle is given by the point
in the cycle where it must reach the port. The depth is the number of cells
on the worst path inside the unit, from the unit runs in "Results",
Synthesis and timing (``ports.rpt``). A receiver depth is that of the
receiving unit up to its first flop, and "not run" marks a unit that was
not synthesized alone with these budgets. Every client of the line buffer
pool sends its reservation, free and cancel requests from flops, and the
pool answers a reservation from a flop in the next cycle (see Line buffer
pool), so those ports are launched. The allocation grant is launched too,
and the pool captures the allocation request in its stash.

.. list-table::
   :header-rows: 1
   :widths: 20 16 10 12 42

   * - Connection
     - Kind (sender/receiver)
     - Depth (sender/receiver)
     - Group in the table
     - Reason
   * - ``bnc_sla`` to ``bnc_amap``, socket lookup
     - Split 45/55
     - 9 / 21
     - ``address_lookup``
     - The map compares the address with all 32 ranges in the cycle of the
       lookup, and the link agent reads the lookup from the head of its
       request queue. A register on either side would add a cycle to the
       request path, which is at its 12 cycles.
   * - ``bnc_fpl`` through ``bnc_ht`` to ``bnc_amap``, fabric lookup
     - Split 45/47, and 2% in ``bnc_ht``
     - 12 to 16 / 0 / 21
     - ``address_lookup``
     - The home tracker passes the received request's valid, address and
       source straight to the map, with no gate, so the lookup starts in
       the cycle the request is offered. A register would add a cycle to
       the home path. The 2% covers the wiring through ``bnc_ht``.
   * - ``bnc_sla`` to ``bnc_rrt`` and ``bnc_ucm``, socket requests and early lookups
     - Captured
     - 4 to 10 / 2 to 9 (``bnc_ucm``)
     - none
     - Read from the head of the request queue and the map result. The
       RRT's two request readies are launched from its registers (see
       Trackers), and the link agent counts what it hands over a cycle
       later.
   * - ``bnc_sla`` to ``bnc_rrt`` to ``bnc_rld``, early lookups and every
       other directory request of the RRT
     - Split 55/20/25 for the lookup, 75/25 from the RRT's flops
     - 4 to 10 / 20 / 3 to 8 (``bnc_rld``, from its ISE port)
     - ``directory_request``
     - The RRT starts an early lookup on its directory port in the cycle
       the link agent shows the request (``MAP1``), and the lookup's
       answer comes back six cycles later, just in time for the 12-cycle
       request path. A register on any of the three sides would add a
       cycle to that path. The RRT's other directory operations are
       chosen in ``bnc_rrt_dirq`` and share the port with the lookup in
       the same cycle, so the choice also drives the request through
       logic. The lookup's valid passes the whole choice (20 cells) and
       misses the RRT's share by 522.5 ps at ``db1f388``, so the lookup
       must be moved to a last multiplexer behind the choice.
   * - ``bnc_ht`` to ``bnc_sla``, socket request (``req_ready``)
     - Ready by 55%
     - 9 / not run
     - ``socket_request``
     - The link agent picks between the home tracker and the uncached path
       for the socket request channel in the cycle it packs the flit, so the
       ready follows the valid. A register on either side would add a cycle
       to the home path. The valid leaves a flop of the tracker's held
       choice through the write hold gates.
   * - ``bnc_ht`` to ``bnc_sla``, socket request fields and snoop answer
       fields
     - Captured
     - see "Results" / 2
     - none
     - The link agent writes both into its HT queue behind two 2:1
       multiplexers. The tracker reads them out of the held entry through a
       96-way multiplexer, and an output register would add a cycle to the
       home path. The valids are launched.
   * - ``bnc_sla`` to ``bnc_ht``, snoop arrival flag (``sock_snp_arriving``)
     - Split 10/90, meets ``sock.req_valid``
     - 0 / 2
     - ``arrival_flag``
     - A snoop in the link agent's input flop must hold back a socket write
       first offered in that cycle, and the flag exists only in that cycle
       ("Protocol state tables", Socket snoops at the home). The flag is
       the input flop's own output, so it arrives early, and it meets the
       held choice's write flag in the last gate before the valid.
   * - ``bnc_ht`` to ``bnc_exd``, directory requests, apply code, cancel and
       clear mask
     - Captured
     - see "Results" / 1
     - none
     - The directory puts each request into its two-entry port queue and
       registers the cancel strobe and the clear mask at once. The request
       leaves in the tracker's ``CAM`` cycle, and a register would add a
       cycle to the home path.
   * - ``bnc_ucm`` to ``bnc_sla``, uncached socket request
     - Split 30/70, ready by 55%
     - 6 to 7 / 2 to 12, ready 9 / 12
     - ``socket_request``
     - The same pick as the home tracker's socket request. The request is
       read out of the source entries through seven cells, so its valid
       reaches the pick later than the home tracker's.
   * - ``bnc_sla`` to ``bnc_ht`` and ``bnc_ucm``, socket responses
     - Captured
     - 8 to 12 / 4 to 5 (``bnc_ucm``)
     - none
     - Read from the link agent's response stream pick.
   * - ``bnc_sla`` to ``bnc_ise``, snoop answers
     - Split 50/50
     - 7 to 8 / 5 to 14
     - ``snoop_response``
     - The snoop engine matches the answer's tag with its entries, 14 cells
       deep. A register on either side would add a cycle to every snoop of a
       forward. It has not been tried.
   * - ``bnc_sla`` to ``bnc_ht``, socket snoop
     - Captured
     - 6 / 5
     - none
     - The home tracker takes the snoop into a register at its intake.
   * - ``bnc_ht`` to ``bnc_sla``, snoop answer (``rsp_ready``)
     - Ready by 50%
     - 4 / 9
     - ``snoop_answer``
     - The link agent's ready follows the answer's valid through its response
       pick. It has not been restructured.
   * - ``bnc_ise`` to ``bnc_sla``, snoop requests
     - Captured
     - 14 to 18 / 2 to 9
     - none
     - Read out of the snoop engine's entry pick.
   * - ``bnc_sla`` to ``bnc_lbp``, write and read requests
     - Captured
     - 10 to 14 / 2 to 7
     - none
     - The pool registers each request at its data banks.
   * - ``bnc_ise`` to ``bnc_rld``, directory requests
     - Captured
     - 20 to 21 / 3 to 8
     - none
     - The directory puts each request into its two-entry input queue.
   * - ``bnc_rld`` to ``bnc_ise``, directory answers
     - Split 30/70
     - 6 / 5 to 14
     - ``directory_response``
     - The answer leaves the bank's reorder step through six cells, and the
       engine matches its ID with its entries. It has not been restructured.
   * - ``bnc_rld`` to ``bnc_rrt``, directory answers
     - Split 50/50
     - 8 to 14 / not run
     - ``directory_response``
     - The answer passes the reorder buffer of the RRT port. A register would
       add a cycle to the early lookup on the request path.
   * - ``bnc_rld`` to ``bnc_rrt``, ``req_ready``
     - Split 25/75
     - 5 / not run
     - ``directory_ready``
     - The ready is an AND of the bank queues' registered readies, the
       reorder slot count, the sweep flag and the port copy of the reset.
   * - ``bnc_ise`` to ``bnc_rrt``, probes, served lines and recall answers
     - Captured
     - 8 to 20 / not run
     - none
     - Read out of the snoop engine's entry pick.
   * - ``bnc_rrt`` to ``bnc_ise``, recall and release readies
     - Ready by 60% and 40%
     - 3 and 9 / not run
     - ``snoop_intake``
     - The engine takes at most one job a cycle, a released forward first,
       then a fabric forward, then a recall, so the recall's ready follows
       the other two valids. The release's ready is a registered flag that
       a free entry with a reservation is left after the cycle's take, so an
       entry freed in one cycle is offered in the next.
   * - ``bnc_fpl`` to ``bnc_ht``, ``bnc_ise``, ``bnc_rrt`` and ``bnc_ucm``, received packets
     - Split 45/55, ready by 60%
     - 12 to 16 / 5 (``bnc_ise`` ready)
     - ``fabric_receive``
     - The receive queue's head is picked among the virtual networks in the
       cycle the packet leaves, and an output register would add a cycle to
       the home path. The snoop engine's ready depends on the packet's
       opcode, because an Inv may take an entry that holds no pool
       reservation. The home tracker's request ready depends on the
       opcode too, because a PutM needs no eviction credit, and otherwise
       on registers and the export directory's ready alone. Its response
       input is registered before use.
   * - ``bnc_ucm`` to ``bnc_fpl``, uncached request packets
     - Split 45/55
     - 10 to 13 / 14 to 20
     - ``uncached_send``
     - The source reads the packet out of the entry it picked to send, and
       decides in the same cycle whether to offer it. It has not been
       restructured.
   * - ``bnc_exd`` to ``bnc_ht``, directory answers
     - Split 25/75
     - 5 to 6 / not run
     - ``directory_response``
     - As the remote-line directory's answers. A register would add a cycle
       to the home path.
   * - ``bnc_exd`` to ``bnc_csr``, event pulses
     - Split 25/75
     - 5 / 1
     - ``event_count``
     - The pulses are decoded from the bank state, and the CSR block counts
       them behind one gate.
   * - ``bnc_fpl`` to ``bnc_csr``, link status
     - Captured
     - 2 / 6
     - none
     - The status register reads it in the APB read mux.
   * - ``bnc_amap`` to ``bnc_csr``, register read data
     - Captured
     - 10 / 5
     - none
     - The CSR block puts the read data into ``prdata`` and the byte merge of
       a write into a register.

The home tracker and the RRT were not run alone. Their unit netlists from
the whole-block run at ``29282ed`` were timed with the same budgets, and
both break the rule at several connections that the table does not name.
In the home tracker, the socket request valid is worked out from the socket
snoop input through 15 cells (-1586.2 ps), the export directory request
from the fabric request input through 8 to 9 cells (-1290.9 ps), and the
forward valid, the socket request fields and the snoop answer leave through
13 to 16 cells. In the RRT, the early lookup from the link agent reaches
the directory request through 17 to 20 cells (-1675.5 ps), the request's
ready answers its opcode and the probe's ready answers its valid through 4
to 5 cells, and the recall answer and socket request are taken through 12
to 16 cells. Both also fail at every pool port. These connections must be
restructured, or named here with their reason, before either unit passes.
The home tracker has since been run alone with a row of its own for each
port ("Results", Home tracker ports). At ``9fee868`` its socket request
valid and snoop answer valid still take 13 and 8 cells from the held
choices, more than a launched output allows, and the fabric request
reaches its registers 59 ps late.

Five connections that broke the rule are launched from flops, each with a
register on one side that costs neither the request path nor the home path:

- The snoop engine sends its CompAck table query from a register a cycle
  after its entry pick, and the link agent answers from its own register a
  cycle later ("Snoop and response paths"). The pick (21 cells) and the
  table search (13 cells) had shared one cycle.
- The uncached target registers each request from the packet layer before
  its address map lookup, so the receive pick and the range compare (20
  cells) are in different cycles. The target path has no cycle budget of
  its own.
- The uncached source's ready for fabric answers is the room in its
  completion queue, whatever the answer, and no longer waits for the
  answer's entry match (9 cells).
- The count of ended uncached source entries leaves from a register, so
  the link agent returns their socket REQ credits a cycle later. The count
  had run from a fabric answer through 13 cells into the link agent's
  credit count, about 1,820 ps over three units.
- The CSR block drives the address map's register port from flops
  ("Address map and registers"). The offset, the read data of a write's
  byte merge and the write itself had run from the APB pins through up to
  11 cells in the CSR block and back through the map's read mux.

Request path
------------

A socket request for a remote line passes through the stages below. The link
agent decodes all four message slots of a flit at once and puts every request
into an 8-entry request queue, which the address map drains one request per
cycle. The RRT secures the request's RLD way before the packet is sent: a
hit, a free way, or a recall entry held for the victim. To keep the
directory off the critical path, the link agent shows every RdShared, RdOwn
and Upgrade to the RRT in ``MAP1``, when it leaves the request queue, and
the RRT starts the allocation on its RLD port in the same cycle, ahead of
its other directory operations. The RRT keeps the answer in one of four
lookup slots until the request reaches ``RES``. If the answer is back by
then, the packet is built in ``RES`` as below. Otherwise the packet is built
in the cycle the answer arrives. A request that the map refuses is dropped
from its slot in ``MAP2`` and its way is given back.

The RRT issues every early lookup that finds a free slot, a recall token and
room on its port, without first comparing its line with the slots, because
that compare is too slow to gate the directory request that leaves for the
RLD in the same cycle. The compare is registered with the new slot instead.
A lookup whose line already had a slot is a duplicate. No request binds it,
and its answer is dropped. The way that its allocation marks or installs is
taken over by the request it looked up: by that request's own allocation, or
by the entry that the request merges into or waits behind, as for a lookup
whose request merged. A refused duplicate gives back only a way that it
installed itself, because a mark that it found belongs to the refused slot
ahead of it, which gives that way back.

.. list-table:: Request path, socket request flit in to fabric flit out
   :header-rows: 1
   :widths: 8 12 14 66

   * - Cycle
     - Stage
     - Unit
     - Work
   * - 1
     - ``IN``
     - ``bnc_sla``
     - Input flop of the socket flit.
   * - 2
     - ``DEC``
     - ``bnc_sla``
     - Four slots decoded in parallel. Requests enter the request queue,
       CompAcks are matched by tag, other responses and data beats are
       queued.
   * - 3
     - ``MAP1``
     - ``bnc_amap``
     - The head of the request queue starts the lookup. The 1 MiB grain of
       the address is compared with base and limit of all 32 ranges.
   * - 4
     - ``MAP2``
     - ``bnc_amap``
     - Lowest matching range, interleave field, home node, firewall and
       uncached check. The result is registered.
   * - 5
     - ``RES`` / ``CAM``
     - ``bnc_sla``, ``bnc_rrt``
     - The request is shown to the RRT straight from the map result, and
       the RRT line CAM runs in the same cycle with a registered match
       vector. Defer or an error completion enters the first-response queue.
       A request the RRT does not take waits in its dispatch lane, and one
       taken while a victim or probe has the CAM waits in the RRT's hold
       register.
   * - 6
     - ``RES``
     - ``bnc_rrt``
     - Resolve and allocate with the free entry picked a cycle early.
   * - 7
     - ``BLD``
     - ``bnc_fpl``
     - The packet register of the RRT is valid at the packet layer. Route
       lookup and hash, write into the per-source, per-port queue.
   * - 8
     - ``ARB``
     - ``bnc_fpl``
     - Credit check, replay-space check, round robin with FWD and RSP ahead
       of REQ.
   * - 9
     - ``SEQ``
     - ``bnc_fpl``
     - Sequence number, ack, nak and credit counts. The sideband is folded
       into the payload CRC and the flit is written to the replay buffer.
   * - 10
     - ``OUT``
     - ``bnc_fpl``
     - Output flop of the fabric flit.

Cycle 1 starts with the edge that samples the incoming flit into the input
flop, and the last cycle ends with the edge that samples the outgoing flit at
the partner, so the number of the last cycle is the path length as the
measured results count it. The link agent's stages and the packet layer's
stages are as built. A packet that is valid at the packet layer's input in
cycle *t* is on the fabric in cycle *t* + 3. The RLD answers a lookup six cycles after it starts in
``MAP1`` when the bank is idle, so by design an unloaded read leaves the RRT
in cycle 9 instead of ``RES`` and reaches the fabric in cycle 12, which is
the specification's limit. ``make test-top_latency`` measures 12 cycles on
every node and port. A Defer leaves about two cycles
after ``RES``. A control packet uses a constant CRC for its zero payload, so
only the sideband is folded in at ``SEQ``. A data packet adds a pool read, a
payload CRC on the pool response and a payload queue between ``ARB`` and
``SEQ``, which is not on the budget. A request that must wait (for a way, a
recall entry, a busy line, a pool buffer or a credit) leaves the pipeline
and is sent later from its RRT entry, so it never blocks the requests behind
it. A request whose lookup found every way of its set marked, or that had no
lookup slot or no free recall entry, allocates again from its entry and is
sent only once the allocation succeeds.

Home path
---------

An incoming fabric request passes through the stages below before the
request to the socket leaves the controller. The export directory lookup
starts beside the HT line CAM. For a line that is already busy, the HT uses
the state held by the line's active entry and drops the lookup result.

.. list-table:: Home path, fabric flit in to socket request flit out
   :header-rows: 1
   :widths: 8 12 14 66

   * - Cycle
     - Stage
     - Unit
     - Work
   * - 1
     - ``IN``
     - ``bnc_fpl``
     - Input flop of the fabric flit.
   * - 2
     - ``CRC``
     - ``bnc_fpl``
     - CRC-32C over the 400 covered bits.
   * - 3
     - ``CHK``
     - ``bnc_fpl``
     - 32-bit CRC compare, sequence compare and room check. Ack and credits
       are taken from every good flit.
   * - 4
     - ``VNQ``
     - ``bnc_fpl``
     - A control packet goes straight to its network queue when the landing
       queue is empty.
   * - 5
     - ``CAM``
     - ``bnc_ht``
     - The HT sees the request. HT line CAM over the 64 entries and the
       eviction buffer, address map first stage, EXD request into the
       bank's port queue.
   * - 6
     - ``RES`` / ``ARB``
     - ``bnc_ht``, ``bnc_exd``
     - HT resolve, first stage: the line's tail or active entry is pointed
       at the new entry through the match vector. Address map second stage.
       The bank accepts the lookup.
   * - 7 to 11
     - ``RD`` to ``MOD``
     - ``bnc_exd``
     - Bank pipeline. The response is driven from the ``MOD`` registers in
       cycle 11, and the HT registers it with the request's kind and
       requester. Meanwhile the HT writes the new entry in ``LNK`` (cycle
       7). A read's reservation, asked for since ``CAM``, is at the pool
       in cycle 8 and is granted in cycle 9, and the new active read takes
       its buffer in cycle 11.
   * - 12
     - ``DCS``
     - ``bnc_ht``
     - State decision from the registered answer, into the decision
       register.
   * - 13
     - ``DWR``
     - ``bnc_ht``
     - The decision is written into the entry. A read that holds its buffer
       is loaded straight into the socket request pick.
   * - 14
     - ``HTQ``
     - ``bnc_ht``, ``bnc_sla``
     - The HT offers the request from its registered pick, and it enters
       the link agent's HT queue.
   * - 15
     - ``PACK``
     - ``bnc_sla``
     - Credit check and slot placement.
   * - 16
     - ``OUT``
     - ``bnc_sla``
     - Output flop of the socket flit.

The packet layer's stages (the HT sees the request in cycle 5 when the flit
entered the input flop in cycle 1), the bank pipeline (a lookup presented in cycle
*t* is arbitrated in *t* + 1 and answered in *t* + 6) and the link agent's
stages (a request taken in cycle *t* is on the link in *t* + 2) are as
built, and so are the HT stages. The stages add up to 16 cycles, against
the specification's limit of 16. The measured figure is given in the README
(``make test-top_latency``) and is two cycles shorter, as it was one cycle
shorter than the 15 stages before ``DWR`` was added. Which stages of the
table the measurement overlaps has not been analysed, so take the table as
the bound when you add a stage to the HT.

Snoop and response paths
------------------------

A forward or an invalidation from the fabric leaves the FWD queue for the
ISE. The ISE first matches it against the RRT writeback and recall entries,
then against the request entries. A forward that finds a request entry still
waiting for its grant is parked in that entry's forward slot. A forward that
finds a request entry which has handed over its last response but is not
yet freed probes again later, because a WbMtoI that links behind that entry
takes its way over without an update. Otherwise the
ISE takes it, sets the snoop-pending mark in the RLD on a hit, and then
snoops the socket. A parked forward that the RRT hands over after the
deferred response is taken the same way. The mark is set before the ISE
waits for the line to leave the CompAck table, because the ISE does not
snoop a line that is still there.

The mark is one bit per way, which every ISE job of the line shares, so
only one job may hold it at a time. A job whose forward is parked frees its
ISE entry without clearing the mark. The job that the handed-over forward
opens finds the line still marked and clears the mark once it has served
the forward, so the line stays marked from the moment the ISE took the
forward until the forward has been served, however often it is parked.
Other jobs of one line can still be open together, since a job's unmark
can wait at the RLD port after the home has moved the line on (one-controller
traffic of ``top_one_cross_set_stress`` reaches it). A job therefore sends its mark only after every job of its line that the
ISE took before it has finished its directory work, that is, has had its
unmark answered, has reached its first response or has been freed. The ISE
compares the line of each job it takes with the lines of the open jobs and
keeps the matches in a mask that empties as they finish. A recall sets no
mark and is not ordered. ``bnc_ise_chk`` checks that no job marks or
unmarks a line while another job of that line holds the mark.

The snoop response brings the data into the pool, and the ISE sends it to
the requester and the line or the ack to the home.

A response from the fabric is always sunk, because its buffer was reserved
before the request was sent and the packet layer offers RSP credit only
against buffers it has already allocated. A grant with data is written into
the pool. When
the RRT entry has its data and every ack, it sends the deferred response and
frees itself. The CompAck table then holds the line until the socket's
CompAck.

A tracker keeps a completion that it offers to the link agent unchanged
until the link agent takes it, with one exception: when an Inv reaches the
RRT entry, an offered shared grant changes its state from S to I and becomes
the use-once grant below. Tag, data and every other field stay the same.
A tracker offers a completion with data or an error only while the link
agent reports room for it in the data input queue (see "Socket link
agent"), so an offer waits only for room in the Cmp input queue and never
holds a Cmp behind DAT credit.

The CompAck table takes each completion of a read when it leaves the link
agent's input queues, so a line is busy from the moment the RRT hands its
completion over. A forward or a recall waits for every completion of its line
to be acknowledged. An Inv waits only for those that have started on the
link (the Cmp, or the first beat of the line, has been placed in a flit) and
for grants of M. When the ISE asks the table on behalf of an Inv, every
shared grant of the line that has not started, in the input queue or in the
table, is marked use-once and is sent with state I. This is the use-once
grant that the RRT gives every response it hands over after the Inv, so the
Inv never waits for a queued response, which may itself wait for DAT credit
that the socket returns only after a write that needs the InvAck.

A recall does not wait for the request entry ahead of it on its line,
because an Inv waits for the recall and that entry's grant can need the
InvAck. The RRT therefore holds every grant of the line from the moment the
ISE takes the recall until the ISE reports the recall's snoop as handed to
the link agent, and the table counts a completion that the RRT offers and
the link agent has not yet taken. The ISE's query in between sees every
completion of the line, and a grant handed over after the snoop follows it
on the link. The completion pick of the RRT waits while it holds such a
grant, and only its read completions wait, since a writeback Cmp is no
grant. A forward needs no such hold, because a request entry that could
still hand over a completion of its line parks it.

An Inv owns no pool buffer. Its snoop tag carries ``SL_SNOOP_DROP_BIT``, and
the link agent drops the data of the answer without a pool write, since a
socket with a WbMtoI of the line outstanding answers every snoop with the
data.

The ISE picks one entry that waits for the table, registers the line and
the kind of job, and sends the query from that register in the next cycle.
The table answers a cycle later from its own register. No entry is picked
while a query is in the register, so at most one query leaves every other
cycle, and the entry has its answer two cycles after the pick.

The link agent keeps the link rule on its own output as well. A snoop at the
head of its queue is not placed while a completion of its line has started
and waits for its CompAck, and a queued line starts only when the controller
holds DAT credit for both of its beats. A completion that has started
therefore never waits for the socket, and the snoop behind it waits only for
the CompAck.

Socket link agent
-----------------

The link agent answers a socket request by itself in two cases. It sends a
Defer for every read that a tracker will complete, and an error completion
for every refused request without write data. Both are queued in request
order at ``RES`` and never merged into the trackers' completion queues. Defers
and error Cmps go to the first-response queue, and error lines to an
error-line queue of their own. A Defer or an error Cmp takes a message slot
after the home tracker's stream and the snoop, whatever waits for DAT
credit. The first-response queue, the Cmp queue and the CompAck queue share
the RSP credit oldest first, as described below. An error line (two poisoned beats, or one beat for
UcRd) takes the data slot ahead of the queued data lines and waits only for
the last beat of a queued line that is already on the link. A queued line
is started only when both of its beats are in the beat queue and the
controller holds DAT credit for both, so its second beat never waits for the
pool or for the socket.

Every Defer, error Cmp, Cmp and CompAck carries an age, read from a counter
of the edges at which the controller holds RSP credit. A Defer or an error
Cmp takes the age at which its request entered the request queue, a
tracker's Cmp the age at which the tracker first offered it, and a CompAck
the age at which it entered the CompAck queue. An offer that waits for room
in its input queue therefore keeps its place ahead of later Defers and
CompAcks. The completion arbiter offers only the oldest of the input queue
heads and the refused write. A Cmp at an input queue head that waits for its
own Defer counts in that compare, so no younger Cmp enters the Cmp queue
ahead of it, and Cmps enter the Cmp queue in age order. Its Defer is older
than it, so the wait ends when the Defer leaves. The packer places the
oldest of the three queue heads first, and equal ages in the order Defer, Cmp, CompAck, so the
RSP messages placed ahead of a message are those owed before it. A snoop answer
takes RSP credit only when none of the three wants it. Ages are compared
modulo 256, which gives the true order while no message has waited 128
credited edges.

Credits that the socket returns are counted from the input port, not from
the input flop. With one RSP credit, each message placed ahead of another
then costs two credited edges: the edge that samples the message and the
one before it, at which the credit is back but the output flop already holds
the flit without it.

Three limits bound the RSP messages that can be older than a given one:

- A request keeps its REQ credit until it has left dispatch and its Defer,
  error Cmp or error line has left. The uncached unit returns the credit of
  a UcRd when it frees the operation, which can come before the Defer has
  left, so the link agent holds back as many of the uncached unit's credit
  returns as there are UcRds that have entered the map and whose first
  response has not left. The socket's REQ credits then bound the first
  responses waiting in the first-response and error-line queues to 8, so
  the map never waits for room in them, and an error line never waits
  behind Defers that wait for RSP credit.
- The Cmp queue holds 4 Cmps, the Cmp input queues of the RRT and the
  uncached unit hold 2 each, and each tracker offers one more.
- The controller returns no DAT credit while 6 or more CompAcks are owed.
  The socket then holds at most 8 beats of DAT credit, and the beats of a
  line are consecutive, so at most 5 more completions arrive and at most 10
  CompAcks are owed. The CompAck queue holds 10, so a held CompAck never
  waits for room in it.

.. list-table:: Worst case with one RSP credit, in credited edges
   :header-rows: 1
   :widths: 16 12 50 22

   * - Response
     - Idle path
     - Older RSP messages at most
     - Worst case
   * - Defer or error Cmp
     - 6
     - 7 first responses of earlier requests, 10 Cmps, 10 CompAcks, and 3
       younger messages placed while the request is still in the map
       stages, one of them a snoop answer
     - 6 + 2 × 30 = 66
   * - CompAck
     - 6
     - 8 first responses, 10 Cmps, 9 CompAcks, 1 snoop answer
     - 6 + 2 × 28 = 62
   * - Tracker's Cmp, from its offer
     - 3
     - 8 first responses, 9 Cmps, 10 CompAcks, 1 snoop answer
     - 3 + 2 × 28 = 59

An idle link agent answers a request at the sixth edge after the one that
sampled it: the request queue at the first, the map result at the third, the
first-response queue at the fourth, the output flop at the fifth and the
socket's input at the sixth. A CompAck takes the same six edges from the
flit that brings the completion: the owed tags, the group register, the
held register, the CompAck queue, the output flop and the socket's input.
With more RSP credit each message ahead costs at most one edge. A tracker's
Cmp that is taken at once leaves its input queue at the first edge after the
offer and reaches the socket two edges later. Its wait in the tracker, from
the request to the offer, is not counted in the table and must stay within
the 5 edges that remain of ``SL_FIRST_RSP_BOUND``. The Defer row exceeds
``SL_FIRST_RSP_BOUND`` by 2 edges, because it counts both trackers' offers
as older Cmps together with full input queues, a case that no test has
produced. An error line waits for DAT credit
and for no RSP message: at most 7 error lines of earlier requests and the
last beat of one queued line are ahead of it, 6 + 1 + 7 × 2 = 21 edges at
which the controller holds DAT credit, unless refused writes hold the map as
described below. ``make test-sla_rsp_one_credit`` runs random traffic
from eight stimulus seeds against one RSP credit freed 0 to 20 cycles after
use and holds every tracker's Cmp to ``SL_FIRST_RSP_BOUND`` from the cycle
the tracker offers it. Every ``sla_``
test reports the longest first response and CompAck it saw, counting only
edges with credit on the response's own channel.

The Cmp queue is in age order only while every completion can be offered.
A head that waits for the CompAck table, or a refused write that waits for
its last beat, lets a younger Cmp enter ahead of it. RSP
messages younger than the waiting Cmp but older than the one ahead of it are
then placed first, and the table does not count them.

The counts above hold while the map does not wait. A refused write waits for
room in the Cmp queue and holds a place in the map meanwhile, so a stream of
refused writes can hold later requests, their Defers included, in the map
while RSP credit is short.

Error lines go ahead of deferred data, so a socket that sends a stream of
refused reads delays its own deferred responses.

The link agent reserves an RRT writeback token for every REQ credit that the
socket holds unused and for every WbMtoI or Evict between the receive decode
and the RRT, and returns a REQ credit only while the reservations cover it. A
read gives its reservation back when it is decoded, and a WbMtoI or Evict
spends its own when the RRT takes it. The link agent counts the requests
that leave dispatch and the tokens spent one cycle after the RRT's ready,
so its credit and token sums start from registers, and a REQ credit is
returned a cycle later than it could be. The link agent asks the RRT for one token at a
time over a valid and ready pair. It aims to hold a token for each of the
socket's unused credits, the WbMtoIs in dispatch and the credits owed, plus
two spares (``SLA_TOKEN_SPARE``), and gives back one token a cycle above that,
so it never holds more than 10. The spares let a credit that falls due be
returned at once, while the RRT has tokens to spare, instead of a cycle
after its own token is granted.

Each tracker hands its completions to two input queues of two entries, one
for Cmps and one for completions with data, so a Cmp never waits behind a
line that waits for DAT credit. The order between a tracker's Cmps and its
completions with data is not kept, because the link keeps no order between
channels ("Interface", Messages). The tracker's ready comes from the queue
that the offered completion will enter. A completion that carries data or an
error needs room in both queues, because whether an error completion is a
line is known only from the read flag of its tag.

The tracker holds one offer, so a completion with data must not sit in it
while the data queue is full, or the Cmps behind it would wait for DAT
credit. Each input therefore gives its tracker a data room flag from a
register, set while its data queue, which has four places (the Cmp queue
has two), holds fewer than three completions, counting a completion with
data or an error that is offered but not yet taken. The tracker loads such
a completion into its offer only while the flag is set. The flag is a
cycle old when the tracker reads it, and the fourth place takes the one
completion that can be loaded in that cycle, so the data queue has room for
every such offer. ``bnc_sla_chk`` asserts that room, and ``bnc_rrt_chk``
and ``bnc_ucm_chk`` assert that each tracker keeps the rule. The flag
allows a load in every cycle while the queue drains, so it never holds the
RRT below the rate at which the data channel sends its lines.

Dispatch has three lanes, each in request order. RdShared, RdOwn and
Upgrade for the RRT take the read lane. WbMtoI, UcWr and refused writes take
the write lane, which pairs each write with its buffer as the buffers arrive
in write order, so a write leaves it only when its data is in. Every other
request (Evict, UcRd, IntMsg and refused requests without data) takes the
third lane, and so does each UcWr that the map accepts. The uncached unit
takes a UcWr from there as an operation without data, in socket order among
the other uncached operations, and takes its buffer later from the write
lane over the same port. The unit keeps the order of each destination
itself, so an IntMsg or UcRd never waits in dispatch for the data of a UcWr
ahead of it.

At the RRT port a WbMtoI or Evict goes ahead of a read, and may replace a
read that the RRT has not yet taken, because the RRT's ready answers the
opcode it is offered. A WbMtoI or Evict stays on the port until it is
taken. On the uncached port a UcWr's buffer goes ahead of an operation that
is not yet on the port. A request that is completed by its Cmp alone
therefore never waits behind a read that waits for a request entry or a pool
reservation, nor behind a write whose data the socket has not sent, for
example while the controller holds back DAT credit for owed CompAcks. The
socket never has a WbMtoI or Evict outstanding together with a read of the
same line, and never a WbMtoI and an Evict of one line, so the lanes need no
order between them.

The home tracker's requests and its answers to socket snoops wait apart.
Requests leave in order, each with REQ credit. Answers leave oldest first,
except that an answer waits while a writeback of its line that the tracker
gave before it is still queued, which keeps link rule 4. When an answer
enters, it notes the queued writebacks of its line (a request taken in the
same cycle counts as earlier), and each note is cleared when its writeback
is placed. An answer with data enters the data engine's job queue only after
that, so its beats follow the writeback's message. An answer without data
takes RSP credit after the first responses, Cmps and CompAcks, because it
has only the completion bound to meet. The controller has at
most one request of a line outstanding to the socket, so a writeback that an
answer waits for is never stuck behind REQ credit that the socket holds for a
request of the same line, and an answer never waits on another answer.

The CompAck that the controller owes its socket is marked in the flit packer
when the completion's Cmp or last ``CMP`` beat reaches the input flop, not
when the line leaves the receive data queue. All data beats share that queue
in arrival order, and a beat at its head can wait without bound for the
pool's write port, the write buffer queue, the home tracker or the snoop
engine. For each group of eight tags the packer holds one owed tag in a
register, the lowest of the group when it is taken, and the held register
takes the tag of the lowest group with a held tag. The held tag then enters
the CompAck queue, which sends CompAcks in the order they entered, sharing
the RSP credit by age as above. Neither search spans all 136 tags, and a
tag waits in the two holding stages only while tags of lower groups pass
it, at most a few cycles because completions arrive at most one every two
cycles. The home tracker cannot reuse the tag early,
because its entry stays open until the line's data has been handed over, and
a socket snoop of the line waits behind that entry.

An error line of a read is acknowledged, so its tag is marked in the CompAck
table and the line waits while an earlier completion of that tag still waits
for its CompAck. A socket that follows the tag rules has sent that CompAck in
the flit of the new request or an earlier one, and the table clears it at
the first edge, four edges before the error line can leave.

A refused write is completed as soon as its data has arrived, whatever waits
ahead of it in dispatch. The link agent numbers the writes in request order at
``RES`` and counts the lines of write data as they arrive, which follow the
same order, so a refused write's number tells when its data is in. Its Cmp
then goes through the Cmp queue that it shares with the trackers' Cmps, and
its buffer is freed later, when the write reaches the head of dispatch. Its
first response therefore waits only for its own data and for RSP credit.

The data engine reads each beat of a line from the pool and queues it for
the data slot. A beat takes about seven cycles from its pool read to its
flit, so the engine keeps up to eight beats in flight (``SLA_BEAT_DEPTH``),
enough for 0.9 beats a cycle on the socket data channel.

Coherence protocol
------------------

The per-state rules are listed in "Protocol state tables", and the link
rules in "Interface". This section gives the rules that shape the units. The
protocol models checked all of them.

Home side
~~~~~~~~~

The HT holds a busy line's directory state in the line's active entry and
frees the entry once it has sent everything it must send and received every
answer addressed to it. The home does not wait for an unblock from the
requester. A read for ownership of a FRESH line sends its Invs, and the grant
with the ack count, only after the socket has completed the controller's own
request for the line. A socket snoop that is served in the meantime can
still invalidate sharers, and the Invs and the count are computed from the
state that the snoop leaves.

The controller writes a line back to its socket with WbMtoI after a PutM or a
recall, and with WbMtoS after a FwdRdShared. Until the socket completes the
write, the HT entry keeps the data and answers a socket snoop of the line
with it. The socket applies the write as long as it records the controller
as owner, even while its own snoop of the line is open. After an applied
WbMtoS it records the controller as a sharer, and a data answer that still
comes from the HT carries the same data as memory.

Writebacks that cross snoops
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A writeback can meet a snoop of the same line sent the other way on the
socket link. The same three rules hold in both directions:

- The sender of a writeback answers every snoop of the line with the data
  until the writeback is completed.
- The receiver applies the writeback while it still records the sender as
  owner, even with its own snoop of the line open. It completes the writeback
  without applying it only when a data answer to its snoop has already made
  the sender a non-owner.
- The completion of the writeback can overtake the receiver's snoop. The
  snoop then finds no writeback and is answered without data, so the
  receiver must already hold the data from the writeback.

The receiver at the home node is the socket, which writes memory. The
receiver at a requesting node is the controller. It applies a WbMtoI by
taking its data, which normally goes home as PutM. A WbMtoI that arrives
while the line carries the snoop-pending mark, or while a recall snoop of the
line is open, is completed without a PutM of its own. Its completion is not
held for the snoop answer, because the ISE snoops only after the CompAck of
the line's last completion, and the socket may hold that CompAck for up to
``SL_FIRST_RSP_BOUND`` cycles. Under the mark the writeback entry keeps the
data. When the ISE's snoop answer comes back without data, the ISE returns
its snoop buffer, probes the RRT again and serves the forward from the
writeback entry's buffer, as it does for a forward that finds the entry
first. The recall entry keeps the data of a WbMtoI that meets its snoop in
the same way.

Requester side
~~~~~~~~~~~~~~

While the snoop-pending mark is set, the socket may already have acted on
the snoop, so the RLD state of the line can be stale. The RRT therefore
handles socket requests that meet the mark as follows:

- A RdShared or RdOwn is accepted even if the RLD still says M. The snoop
  answer leaves the way to the new request entry.
- An Evict completes and removes the line. The later snoop answer does not
  reinstate it.
- An Upgrade is sent as RdOwn.
- A WbMtoI is completed without a PutM, as above.

The ISE writes its update of the way and clears its mark before the job
sends its first response (data, HomeData, InvAck or ErrRsp), and waits for
the RLD's answer to the unmark. The RLD applies the two clients' accesses of
one line in the order it accepted them ("Remote-line directory port"). Every later grant of the line
to this socket depends on one of those responses, so a request entry that
took the way under the mark always writes its state after the ISE, and its
WbMtoI's check finds the way unmarked. A job whose mark found no way sends
no update and no unmark before its responses, because a way that either
could reach was installed later by a request entry.

A WbMtoI that finds a recall entry of its line is completed without a PutM
of its own. If the recall has not snooped the socket yet, the WbMtoI's data
goes to the recall entry, which sends it home as PutM.

A recall whose snoop has been answered without data can stay on its line
behind a request entry that opened before the victim reached the RRT. The
socket can be granted the line by that entry after the snoop, so a WbMtoI
that finds such a recall cannot have crossed its snoop. It is handled as an
ordinary writeback waiting behind the recall, with its own directory check,
so a forward's mark makes it keep the data for the forward.

A WbMtoI whose directory check misses may have lost its way to an
allocation whose victim has not reached the RRT line CAM yet. The writeback
entry therefore waits until every victim that left the directory before its
check has been matched against the CAM, and keeps its data while it waits. If its line was one of them with S or M, it sends
PutM, and otherwise it drops the data. A victim at I counts only when an
entry ahead granted the line without an update. ``bnc_rrt_chk`` asserts that no poll is issued
or answered before those victims have met the CAM.

The wait matters once victims queue. A victim leaves the queue for the CAM
in every cycle except the two cycles of a bubble forced for starved bubble
work, so a burst of victims answered back to back falls two behind for every
seven cycles. The retry window can then open in the second cycle of a forced
bubble while the writeback's own victim is still queued. A poll issued there
is answered after the RLD's latency, and with a short enough latency (one
cycle in the unit test) that answer arrives before the victim has flagged the
entry, which would then drop the data. At the RLD's own latency of six cycles
the queue must be six victims deep for the same order, which takes about 22
victims answered in a row. That is more than the 15 recall tokens left beside
the writeback, unless tokens come back during the burst, so the order is
unlikely at the top level but not excluded (reasoned through, not run). The
wait keeps the RRT correct at any RLD latency.

An Upgrade is sent as Upgrade only when its allocation or early lookup hits
a way in S or M without the snoop-pending mark. A way at I counts as a miss,
unless an entry ahead of it on the line granted the line and passed the way
on without an update ("Directory banks").
The snoop engine leaves such a way behind when a snoop removes the socket's
copy, and an Upgrade that the socket sent ahead of that snoop can reach the
RRT after the snoop engine has finished, for example while the tracker is
full and the link agent holds the request. The socket has lost its copy, so
the Upgrade goes as RdOwn and the home answers with data.

An RLD victim has no request, writeback or recall entry, no ISE operation
and no mark.

Directory banks
---------------

Both directories use one bank pipeline, placed in ``rtl/dir/``. Each
directory is split into ``DIR_BANKS`` banks on the low bits of the set
index. A bank is one single-port RAM without a write mask, with one row per
set that holds all 16 ways. Every update is a read-modify-write of the whole
row. Each client port has a 2-entry request queue in front of the banks.

.. list-table:: Bank pipeline
   :header-rows: 1
   :widths: 8 14 78

   * - Stage
     - Name
     - Work
   * - 1
     - ``ARB``
     - Round robin between the client ports of the bank. An access is held
       while its row is in ``RD``, ``RO``, ``ECC``, ``CMP`` or ``MOD``, and
       while ``MOD`` will write the RAM in the next cycle.
   * - 2
     - ``RD``
     - Read the row (and, in the export directory, the busy table).
   * - 3
     - ``RO``
     - Register the RAM output.
   * - 4
     - ``ECC``
     - Correct each way separately and flag correctable and uncorrectable
       ways.
   * - 5
     - ``CMP``
     - Compare tags, select the hit way and a free way, pick a victim from a
       rotating pointer, apply the operation.
   * - 6
     - ``MOD``
     - Encode all 16 ways and apply an injected error. The response to the
       client is driven from these registers.
   * - 7
     - ``WR``
     - Write the row and update the busy table, taking the RAM port for one
       cycle.

The RAM enable, write enable and address of an access are formed a cycle
ahead, in ``ARB`` for a read and in ``MOD`` for a row write, and registered
inside the RAM wrapper with one copy for every six macros. Each macro pin is
then driven by a flop of its own group, and the access still takes place in
``RD`` or ``WR``.

The hazard policy is blocking, with no forwarding. A second access to a row
waits in ``ARB`` until the first one is in ``WR``, whose write completes
before the second one's read, so two busy lines in one set never write back
stale copies of each other's ways. A bank takes lookups to different rows at
one per cycle and updates at up to one per two cycles, because each row
write takes the RAM port. Responses leave in request order per port, so a
lookup sees every update that entered the same port queue before it. A
tracker uses a lookup result only if the lookup entered the queue after the
line's last update. Otherwise it repeats the lookup, because the result may
be stale.

A correctable error is corrected, logged and written back clean by the same
access, even by a lookup that changes nothing else. An uncorrectable way is
logged once and rewritten as a dead way, which is never free and never a
victim until reset. Its tag is lost, so a miss in a set that holds a dead
way is reported as unknown, never as a miss. Each bank has an 8-entry error
queue. A bank issues a new access only when that queue can take a report
from every access in flight.

A way is chosen for a new line in this order: a free way, then a valid way
without a mark, searched from a pointer that rotates on every allocation.
In the RLD each directory port sets its own mark: the RRT the busy mark,
through the port of the line's bank, and the ISE port the snoop-pending mark.
An allocation from the RRT sets the busy mark in the same step. The RRT's final update of the line writes its
permission and clears the busy mark in the same pass, and the entry is freed
as the update is sent. A use-once entry, which sends no update, removes the
mark with an unmark or a clear instead. It clears a way that it installed
or that held permission I when its allocation hit it, since such a way
may have been installed by the early lookup of a read that merged into the
entry, and the socket holds no copy of it. The exception is an entry that
took the line over from an entry ahead of it. A request entry whose line has
a request entry behind it sends no update, so that the busy mark passes on,
and the way keeps the permission it had before. The next entry is told on
its promotion whether the socket holds a grant from an entry ahead, and if
so it treats a way at I as held by the socket and only unmarks it. A read
or Upgrade refused by its home in that position writes S with its release
instead, because the socket keeps the grant of the entry ahead and the way
would otherwise stay at I. An Upgrade refused after an Inv has no such copy
left. An entry only unmarks a way that held
S or M, which the socket may still hold from an earlier grant. An update
from the ISE port leaves the snoop-pending mark alone. In the export
directory the marks are kept one slot per HT tracker entry beside the RAM.
A lookup applies its request's change and writes its entry's slot in the
same pass, and the HT clears the slot when it frees the entry ("Home
directory sequencing"). Because a victim is always an unmarked way, an
allocation can never evict a line that is still busy. After
reset each bank clears one row per cycle, and the directory accepts no
access until every bank is done.

Remote-line directory port
--------------------------

Every operation of the RLD writes its row, because the marks are kept in the
RAM, so a bank takes at most one RRT operation per two cycles and holds the
next one while its row write takes the RAM port. The RRT therefore reaches
the RLD through one directory port per bank (``DIR_BANKS`` ports, plus the
ISE's port), and an operation held in one bank, for a row write or for a
row hazard, never stops the RRT's operations to the other banks. The RRT
still issues one operation per cycle and still receives the answers in the
order it issued them. ``bnc_rld`` places each operation in a 2-entry queue
of its bank, or passes it straight to the bank's port when that queue is
empty, and gives it the next of 12 reorder slots. The slot number travels
through the bank as the operation's id. An answer leaves for the RRT in the
cycle it comes out of ``MOD`` when every earlier operation has left, and
otherwise waits in its slot.

.. list-table:: RRT operation through the remote-line directory
   :header-rows: 1
   :widths: 8 14 78

   * - Cycle
     - Stage
     - Work
   * - 0
     - ``ISSUE``
     - The RRT picks one operation: an early lookup first, then the
       resolve stage's operation, then a writeback check, then a release,
       an allocation retry, a clear or a poll, then a clear of a refused
       lookup. The RLD
       takes it when every bank queue has a free entry and a reorder slot is
       free, and enters it into the port queue of its bank. An operation
       that must wait for an older ISE operation on its set stays in the
       bank queue until that operation has been answered.
   * - 1 to 6
     - ``ARB`` to ``MOD``
     - The bank pipeline of "Directory banks". An operation that finds its
       bank busy waits in ``ARB`` without holding the other banks.
   * - 6
     - ``ORDER``
     - The answer leaves for the RRT from ``MOD`` if it is the oldest
       open one, and otherwise from its reorder slot when the answers ahead
       of it have left. At most one answer leaves per cycle.
   * - 7
     - ``RR``
     - The RRT registers the answer with its context.

An allocation that was answered full, and the poll of a held writeback,
are issued only in a retry window of two cycles in every 16, and each window
serves at most one of them. They take the windows in turn, searching first
above the entry served last, so a waiting one is passed over by at most the
number of request and writeback entries less one (``bnc_rrt_chk`` asserts
this bound). With a lowest-entry pick, a read whose set stayed full took
every window. Its set stayed full because the reads that held its ways
waited for pool buffers, and the held writebacks whose polls never came
kept those buffers.

Among the operations that wait for a bubble, the writeback checks of held
WbMtoIs are picked first, because a forward that meets a writeback entry
is retried until its check is answered. Each
WbMtoI issues one check, so at most 16 checks can go ahead of the releases
and allocations of the request entries. ``bnc_rrt_chk`` asserts that a
waiting check is passed over only by the operation already picked and by
other checks.

An unloaded early lookup is therefore answered six cycles after it is
issued, as before. Operations on one line always use the same bank and
port, so the rule of "Directory banks" that a lookup sees every update
issued before it on the same port still holds for each line. An answer
reflects the row when its operation passed ``CMP``. It can reach the RRT
later than that by up to the wait in its reorder slot, which is longer than
before only when an earlier operation was held in another bank. The ISE
keeps its single port, whose answers leave in request order from ``MOD``.

A bank serves its ports round robin, so on its own it would let an
operation that waits in one port's queue, behind a row hazard or behind an
earlier operation of its client to another bank, be overtaken by a later
operation of the other client to the same row. The RLD therefore passes an
operation of either client to its directory port only when every operation
of the other client to the same set that the RLD accepted before it has
been answered by its bank, and so has passed ``CMP``. Of two operations
accepted in the same cycle, the ISE's counts as the older. The two clients'
operations of one line then take effect in the order the RLD accepted them.
This matters at the free of a request entry: the entry is freed when the
RLD accepts its final update, and a forward's probe that was retried until
then misses afterwards, so the snoop engine's update of the line is always
accepted later and must be applied after the entry's.

An ISE operation waits longer than that for an older RRT operation on its
set: it is passed to its port only once the RRT operation's answer has left
the reorder slots for the RRT. The ISE's answer therefore reaches the ISE at
least one bank pipeline after the RRT has the older answer, and
``bnc_rld_chk`` asserts that it comes in a later cycle. Without this, an
allocation that took the way of a line held in S as its victim could still
wait in its reorder slot, behind an operation held in another bank, while
the ISE's Inv mark of that line missed. The RRT's probe would then find no
victim and no recall, and the ISE would send InvAck without snooping the
socket. Once the RRT has registered the answer, the victim queue is ahead
of every later probe, so the probe finds the recall.

Each RRT operation carries, in its reorder slot, a mask of the older ISE
operations on its set that are still open, and each ISE operation carries a
mask of the older open RRT slots. An ISE mask bit is cleared when the ISE
operation it names is answered, and an RRT mask bit when the RRT
operation's answer leaves its reorder slot, so a younger operation that
reuses the slot is never waited for. The compare is made on the set index
rather than the whole line, because two operations on one set are served
one after the other by the bank's row hazard anyway. Both clients drive
their requests late in the cycle, so the RLD only writes the set of an
operation into its tracking registers when it takes it, and works out the
operation's mask from the registered set in the next cycle. The open
operations of the other client in that cycle are exactly the older ones,
except for an RRT operation taken in the same cycle as an ISE operation,
which is left out of the ISE operation's mask. A queue whose head is the
new operation reads the mask as it is worked out, so an operation still
leaves its queue in the cycle after it was taken when its mask is clear.

An operation passes straight to its port, as before, when no operation of
the other client is open in its bank, and an RRT operation also needs the
ISE not to issue to that bank in the same cycle. This test reads only
registers and the bank bits, because a compare of the set would lie on the
path into the directory's port queue. Otherwise the operation enters its
bank queue, or, for the ISE, a 2-entry queue of its own in front of the
ISE's directory port. It leaves the queue a cycle later if its mask is
clear, and otherwise once the mask has cleared, and the operations of that
client behind it on the same queue wait with it. While the RRT is busy, an
ISE operation will often find an RRT operation open in its bank and take
the extra cycle. How often was not measured.
The RLD follows at most 8 ISE operations from acceptance to answer, and the
ISE's ready is low while 8 are open.

Each RRT bank port has its own mark bit in every way, as every directory
port does, although only the bit of the way's own bank is ever set. The RLD
entry is therefore ``DIR_BANKS`` - 1 bits wider than with one RRT port
(three bits at four banks).

.. list-table:: RLD operations per socket request
   :header-rows: 1
   :widths: 52 16 32

   * - Case
     - Operations
     - Row writes
   * - RdShared or RdOwn of a line not in the RLD (allocation, final update)
     - 2
     - 2
   * - RdShared, RdOwn or Upgrade of a line already in the RLD (allocation
       that marks the hit way, final update)
     - 2
     - 2
   * - Read ending in a use-once grant (allocation, unmark or clear)
     - 2
     - 2
   * - Allocation answered full, or no lookup slot or recall token free
     - one more per allocation retry
     - one more per retry that finds a way
   * - Read looked up while a lookup of its line is in a slot (duplicate)
     - one more
     - one more
   * - WbMtoI (check, clear)
     - 2
     - 1 or 2
   * - WbMtoI held under a snoop-pending mark
     - one more per poll
     - 0

At the target of 0.45 reads per cycle the RRT port carries 0.9 operations
per cycle and each of four banks 0.225, which is under half of what a bank
can take. ``make test-top_one_req_throughput`` reports the operations per
read and the cycles in which the RRT port was full.

Home directory sequencing
-------------------------

The pipeline model checks this sequencing, including the nine cases of its
review ("Design review", Review of the one-pass directory sequencing), whose
fixes are written in below.

The HT reaches the export directory through one port that takes one
operation per cycle. A request for a line that is not busy costs one
operation: its lookup reads the set row, changes the line's way to the state
the request leads to, and writes the row back in the same pass. The busy
mark that keeps the way from being chosen as a victim is held in a slot
table beside the RAM, and the HT clears it directly when the entry is freed,
without a second pass through the bank. No request costs more than two
operations.

Lookup
~~~~~~

Every new line, from the fabric or from a socket snoop, sends its lookup in
the ``CAM`` stage, before the HT knows whether the line is busy. A request
enters ``CAM`` only with a free entry of its class already picked (56
request entries, 8 reserved for snoops) and a place in the port queue.
A fabric request that may allocate must also have an eviction entry and a
place in the HT's victim queue reserved for it, both counted from ``CAM``
until its answer returns. Otherwise the request stays in its network queue,
so every lookup names a live entry and every victim has a queue place and an
eviction entry to go to. The lookup carries the HT
entry number, an apply code and the requester R. In ``CMP`` the bank finds
the line's way and applies the code when the hit way carries no mark of
another entry, or when the line misses and the code allocates. The new
states are the ones the protocol tables reach at the end of each case
("Protocol state tables", Home tracker).

.. list-table:: Change applied by a lookup
   :header-rows: 1
   :widths: 16 20 22 20 22

   * - Code
     - Sent for
     - HOME (miss)
     - FRESH(S)
     - GONE(O)
   * - ``SHARE``
     - RdShared from R
     - Allocate a way, FRESH{R}
     - S plus R
     - FRESH{O, R}
   * - ``OWN``
     - RdOwn or Upgrade from R
     - Allocate a way, GONE(R)
     - GONE(R)
     - GONE(R)
   * - ``PUTM``
     - PutM from R
     - No change
     - No change
     - HOME and the way freed if O is R, otherwise no change
   * - ``SNP_INV``
     - Socket SnpInv
     - No change
     - HOME, way freed
     - HOME, way freed
   * - ``SNP_DATA``
     - Socket SnpData
     - No change
     - No change
     - FRESH{O}

Writing the end state early is safe because the line stays busy in the HT
until its entry is freed. A later request for the line is linked behind the
entry and works from the state the entry holds, and a later lookup that
reaches the line's way finds the mark and changes nothing. A victim is
always a way without a mark, so the early state is never handed to the
eviction buffer while the line is busy. The snoop codes never allocate.

The address check answers in the cycle after ``RES``, when the lookup has
left and the entry has already been linked. For a refused request (not homed
here, or a sender outside the range's firewall) the HT sends a cancel strobe
with the entry number to every bank. Each bank keeps a cancel bit per HT
entry, set by the strobe and cleared when the entry's lookup leaves ``CMP``.
Only the line's bank sees the lookup, so the entry's bit of the clear mask
also clears the cancel bit in every bank before the entry can send its next
lookup.
A cancelled lookup changes nothing, allocates nothing and takes no victim.
On a hit it still writes its entry's slot, because the refused entry holds
the line until it has sent its ErrRsp. The strobe is sent two cycles after
``CAM`` and is registered once before it reaches the banks, so the bit is
set in the cycle the lookup can first be in ``ECC``, where the bit is read.
The refused entry keeps the line state it was given and hands it on like any
other entry. As the last entry it is freed with no operation when it became
active from its own answer, and otherwise it writes the held state with one
update.

The answer carries the old state, the hit, the way, whether the hit way was
marked, whether the change was applied, the full and unknown flags and the
victim. The HT decides from the old state exactly as before. ``CMP`` works
out the changed state of all 16 ways beside the tag compare (the sharer
addition of ``bnc_exd_sharers``, in ``bnc_exd_apply``) and keeps the hit
way's, so the row is encoded in ``MOD`` as before and no stage is added. The
home path and the row hazard window are unchanged. This path has not been
timed yet. A row write is skipped when the change leaves the state as it
was (a stale PutM, a SnpData of a FRESH line).

Busy marks
~~~~~~~~~~

Each bank has one mark slot per HT tracker entry (64 slots, each a valid bit,
a row and a way). Eviction entries never mark. A lookup that leaves its line
in a way, by a hit or an allocation, writes its entry's slot in ``WR``,
whether or not it applied its change. Two entries can therefore mark one
way, the active entry and one linked behind it. Only the HT clears a slot.
It sends a 64-bit clear mask with one bit for every tracker entry freed in
the cycle, and the mask is registered once and applied in every bank at the
next edge. Several entries can finish in one cycle (one socket flit
carries up to four completions, and each fabric port can deliver an InvAck
or a line per cycle), so a single strobe would have to queue or drop clears.
The built HT frees at most one tracker entry per cycle, from one release
pick, and the mask carries its bit. An update leaves the marks alone.

A tracker entry is freed only after the entry linked next behind it has had
its own lookup answered. That lookup passed while the line was still marked
by the entry ahead, so it found the mark, changed nothing and marked its own
slot, and the line's way is never without a mark while the line is busy.
Without this rule a lookup of another line in the same set, queued between
the two, could take the unmarked way as a victim while the next entry
already holds the line's state.

The marks of a row are gathered in ``RD`` with the row. A clear that lands
after the row's ``RD`` is seen by the next access to the row only, which
errs towards busy. An entry is freed no sooner than the cycle after its
lookup's answer leaves ``MOD``, so its clear lands after that lookup's
``WR``. A lookup of the entry's next line reaches ``WR`` at least seven
cycles after the entry is claimed again, and the clear lands within two, so
a late clear never removes the next occupant's mark. The table holds a slot
for every entry, so it is never full. A lookup is answered as full only when
its set has no free way and every valid way carries a mark, live or not yet
cleared.

Final step
~~~~~~~~~~

Only the last entry on a line writes the directory. When an entry has done
its work, it takes the first of these that applies:

#. An entry is linked behind it. It hands the line and its final state to
   that entry, sends no operation, and is freed once that entry's lookup is
   answered.
#. Its own answer gave it no way (a full set, or a miss for a code that does
   not allocate) and the final state is FRESH or GONE. It evicts its own
   line ("No way for a new line").
#. It became active from its own applied lookup and the final state is the
   applied one, or it was refused on its own answer, or its answer gave it
   no way and the final state is HOME. It is freed with no operation.
#. Otherwise it sends one update, which writes the final state (HOME frees
   the way). It is freed when the update's answer returns, so the line stays
   busy until then.

The entry behind therefore always writes its final state or evicts its own
line, and the update of an entry that hands the line on can never free or
overwrite a way that a later entry has allocated or counts on. The update
finds its way by tag, and its line always has one, because a successor's
lookup reaches the bank after the lookups of every fabric entry ahead of it
on the line, and the only entries placed ahead out of arrival order are
socket snoops, whose codes never allocate.

An update leaves only in a cycle in which no entry is linked behind its
entry and ``RES`` is not linking one. An entry that gains a successor while
its update waits for the port hands the line on instead. Every lookup of
the line that follows the update through the port queue therefore sees its
result, and the rule of "Directory banks" that a tracker repeats a lookup
which entered the queue before the line's last update is never needed here.

A socket snoop served beside an active entry sends no directory operation.
It changes only the state that the active entry holds, and the active entry
compares its final state with its applied one as usual. The snoop is freed
when it has answered the socket, and its clear leaves the active entry's
mark in place. ``RES`` places a snoop behind the entry that is active after
the frees of the same cycle, and an entry is not freed in a cycle in which
``RES`` places a snoop directly behind it, so a snoop is never linked behind
an entry that no longer exists.

A second operation is needed only in these cases:

- The entry is the last on its line and became active by a handover, from
  an entry ahead of it or from the eviction buffer.
- Its lookup found the way marked by another entry whose clear had not
  landed yet.
- The final state differs from the applied one, because a socket snoop
  served beside a RdShared took the sharers and the line ends FRESH{R}
  instead of S plus R.
- A refused entry that was handed the line writes the held state.

An eviction entry sends no operation, as before.

No way for a new line
~~~~~~~~~~~~~~~~~~~~~

A read of a HOME line whose set has no free way and no unmarked way is
answered as full and gets no way. The entry still serves the read and holds
the new state (FRESH{R} or GONE(R)). When its work is done it evicts its
own line instead of writing the directory: Inv to R with the home as ack
target, or FwdRdOwn to R naming the home and then WbMtoI, exactly as for a
victim ("Protocol state tables", Writebacks and evictions at the home). The
line is HOME when the entry is freed, and requests linked behind it wait as
they do behind any eviction. No second operation is sent. The same holds for
any last entry that ends with FRESH or GONE and holds no way. A lookup that
needs a victim always has its eviction entry reserved ("Lookup"), so a full
answer means that every valid way of the set is marked. A stale mark whose
clear has not landed can make a set look full for a few cycles, which costs
an eviction but never a wrong state.

Operation counts
~~~~~~~~~~~~~~~~

.. list-table:: Export directory operations per HT entry
   :header-rows: 1
   :widths: 52 16 32

   * - Case
     - Operations
     - Row writes
   * - Line not busy, final state as applied
     - 1
     - 1, or 0 when nothing changes (stale PutM, SnpData of FRESH)
   * - Hands the line to an entry linked behind
     - 1
     - 0 or 1
   * - Last entry, active by a handover
     - 2
     - 1 or 2
   * - Lookup met a mark not yet cleared
     - 2
     - 1
   * - Final state changed by a snoop served beside
     - 2
     - 2
   * - Snoop served beside an active entry
     - 1
     - 0
   * - Refused, active from its own answer (cancelled lookup)
     - 1
     - 0
   * - Refused, last entry after a handover
     - 2
     - 1
   * - Unknown answer (miss in a set with a dead way)
     - 1
     - 0, or 1 to correct a correctable way
   * - Full set
     - 1
     - 0
   * - Eviction entry
     - 0
     - 0

At 0.45 requests per cycle the port carries 0.45 operations per cycle in the
common case. Each applied lookup that changes its line writes its row, and a
bank takes at most one row write per two cycles, so one bank limits a
controller to 0.5 changing requests per cycle, and four banks to four times
that. ``top_one_home_throughput`` reports the operations per request, and
``ht_one_pass`` checks that three requests to an idle line cost three
lookups and no update.

Worked cases
~~~~~~~~~~~~

Two requests for one line
   A (RdShared from node 1, line FRESH{2}) and B (RdOwn from node 3)
   arrive a cycle apart. A's lookup applies FRESH{2, 1} and marks slot A. B's
   lookup follows A's through the port queue, finds slot A's mark, changes
   nothing and marks slot B, and B is linked behind A. A ends with
   FRESH{2, 1}. B's lookup has been answered, so A hands the line on without
   an operation and clears slot A. B takes the held state, sends Invs to
   nodes 1 and 2 and DataM, writes GONE(3) with one update, and clears slot B
   when it is freed. A costs one operation and B two.

PutM from the owner with a snoop and a read behind it
   X is GONE(1) in way 5. PutM P from node 1 applies HOME and frees way 5.
   RdShared B from node 2 is linked behind P, misses, and allocates way 5
   with FRESH{2}. The socket's SnpData S is placed directly behind P, ahead
   of B, misses and changes nothing. P hands HOME to S without an operation,
   S answers the socket and hands HOME to B without an operation, and B
   serves the read and writes FRESH{2} into way 5, which its own lookup gave
   it. Had P or S written HOME, way 5 would have been freed under B.

Snoop served beside a RdOwn
   X is FRESH{2}. RdOwn A from node 1 applies GONE(1) and sends RdOwn to
   the socket. The socket's SnpInv S, ordered ahead of that RdOwn, is
   placed behind A, served beside it (Inv to node 2, RspI) and freed with no
   operation, leaving HOME in A's held state. A then sends DataM with an ack
   count of zero and ends GONE(1), the state its lookup applied, so it too
   sends no operation.

Two busy lines in one set
   X and Y share set s. Each lookup is a read-modify-write of row s, and the
   bank holds the second in ``ARB`` until the first has written, so each
   sees the other's change. Slot A marks X's way and slot B marks Y's way. A
   third lookup that must allocate in s skips both ways. When X's entry is
   freed its bit of the clear mask touches only slot A, so Y's mark stays.

A full set
   All 16 ways of set s hold busy lines. A RdShared of a HOME line Z in s
   misses, finds no free and no unmarked way, and is answered as full with
   no change and no mark. The entry reads the socket and sends DataS, and
   then evicts Z: Inv to R, and HOME when the InvAck arrives. Requests for Z
   that arrived meanwhile wait behind the entry and start from HOME.

A refused request in a full set
   The firewall of X's range excludes node 5, and set s holds 16 idle
   exported lines. A RdOwn of X from node 5 sends its lookup, and ``RES``
   refuses it and sends the cancel. The lookup reaches ``CMP`` with its
   cancel bit set, takes no victim and changes nothing, and node 5 gets
   ErrRsp.

An uncorrectable row
   Way 3 of set s is uncorrectable. A lookup that misses in s is answered
   as unknown, changes nothing, allocates nothing and sets no slot, and the
   HT refuses the request (ErrRsp). A lookup that hits another way of s is
   applied as usual, and the row is written back with way 3 dead, which is
   never free and never a victim.

Reset in mid-operation
   The HT and the export directory share the core reset. Operations in the
   port queue and the bank are dropped, the slot table and the cancel bits
   are cleared, and the bank sweep frees every way before the directory
   accepts an access, so no early state and no mark survives. The HT accepts
   no new line while it or the directory is in reset.

Checks
~~~~~~

``bnc_ht_chk`` checks that every lookup leaves with a free entry of its
class picked and names that entry's line once it is claimed, that only the
last entry on a line sends an update and never a snoop served beside, that
the clear mask names exactly the tracker entries freed in the cycle, and
that a line left without a way is freed only in HOME. ``bnc_dir_chk`` checks
that no slot is written in the cycle its entry's clear lands. The answer does
not name the entry whose mark it found, so the check that such an entry is
live is not made. ``bnc_exd_chk`` keeps a shadow of the lines each set
holds, built from the answers alone: an applied allocation adds its line,
and a victim, a change that frees the way or an update to HOME removes one.
Every hit and miss must agree with the shadow, a victim and a full answer
come only from a set that holds 16 lines, the HT's final update always finds
its line, and no set ever holds more lines than ways. The shadow stops at
the first double-bit injection, because the dead way loses its tag.
``dir_exd_*`` fills the slot table, clears it by entry and cancels lookups. ``top_cex_victim_update`` takes victims in a set whose
other lines are busy, which now hold their ways by slot marks.

Entry formats
-------------

Line addresses are 40 bits (46-bit physical address, 64-byte lines). The tag
is the line address without the set index. Each way is protected on its own
by an extended Hamming code (SECDED) with 7 check bits.

.. list-table:: Export directory entry
   :header-rows: 1
   :widths: 18 14 68

   * - Field
     - Bits
     - Meaning
   * - tag
     - 40 - log2(``EXD_SETS``)
     - Line address above the set index.
   * - kind
     - 2
     - Invalid, GONE with the owner in pointer 0, FRESH with pointers, FRESH
       with the pair vector.
   * - sharers
     - 20
     - Four 5-bit node pointers, or a 16-bit vector with one bit per node
       pair. Unused pointer slots repeat pointer 0, so the entry needs no
       count.
   * - check
     - 7
     - SECDED over tag, kind and sharers.

.. list-table:: Remote-line directory entry
   :header-rows: 1
   :widths: 18 14 68

   * - Field
     - Bits
     - Meaning
   * - tag
     - 40 - log2(``RLD_SETS``)
     - Line address above the set index.
   * - home
     - 5
     - Home node of the line.
   * - permission
     - 2
     - S or M, as granted to the socket.
   * - valid
     - 1
     - The way holds a line.
   * - marks
     - ``DIR_BANKS`` + 1
     - RRT busy mark, one bit per bank port, and ISE snoop-pending mark.
   * - check
     - 7
     - SECDED over the fields above.

.. list-table:: Entry and row widths in bits
   :header-rows: 1

   * - Sets
     - Tag
     - EXD entry
     - EXD row
     - RLD entry
     - RLD row
   * - 512
     - 31
     - 60
     - 960
     - 51
     - 816
   * - 1024
     - 30
     - 59
     - 944
     - 50
     - 800
   * - 2048
     - 29
     - 58
     - 928
     - 49
     - 784
   * - 4096
     - 28
     - 57
     - 912
     - 48
     - 768
   * - 8192
     - 27
     - 56
     - 896
     - 47
     - 752

Widths include the check bits, and the RLD widths are given for four
banks. Every set count keeps the export directory entry at or below the
specification's 60 bits. A bank holds
``EXD_SETS``/``DIR_BANKS`` (or ``RLD_SETS``/``DIR_BANKS``) rows.

A fifth sharer converts an export directory entry to the pair vector, and it
stays in that mode until the line leaves FRESH. Invalidation in vector mode
goes to both nodes of every marked pair. The targets never include the
requester, the home's own node number or a node number at or above the
configured node count, in any mode, and the ack count equals the number of
Invs sent. The same rule applies to a back-invalidation of an evicted entry.

An RLD way is allocated, with the RRT's busy mark, when the RRT takes a
request. Its permission is final when the link agent takes the entry's last
deferred response. A deferred response that grants I leaves no valid way. The way is
cleared when the socket evicts the line or writes it back. A snoop that
takes the line out of the socket, and a forward served from a writeback's
data, leave the way at permission I, because a request entry that arrived
under the snoop-pending mark may hold the way. A FwdRdShared leaves S only
when the socket's data answer reports state S. A socket whose WbMtoI of the
line is outstanding answers with the data in state I, and the forward then
leaves I, although its data went to the requester and the home as usual.

Every valid way therefore names a line that the socket may hold, with the
permission of its last grant, or with I when the socket has given the line
up since. Two rules keep this true:

- A way that an RRT allocation installed is cleared or given a permission
  by an RRT update. It is never only unmarked.
- Once the socket has given a line up (an RRT lookup for a writeback, or an
  RRT clear), every ISE operation leaves its way at I until the RRT
  allocates the line again.

``bnc_rld_incl_chk`` checks both rules at the two client ports of the RLD.

A request that needs a way in a full set takes a victim that carries no
mark and whose line has no ISE operation. The victim moves into a recall
entry at once, and the way is reused. A victim at I needs no recall,
because the socket has given the line up. Its recall snoop would meet a
WbMtoI whose data a snoop answer has already taken and send that data home
a second time, so the victim returns its recall token instead.
If no recall entry is free, or every way in the set is marked, the request
waits in its RRT entry before it is sent.

When a set already holds an uncorrectable way, the RLD reports an unknown
lookup. The ISE then snoops the socket as for a hit, which is harmless if the
line was absent. A socket request treats an unknown lookup as a miss.

Line buffer pool
----------------

The pool holds every line in flight: read data on its way to the socket or
the fabric, writebacks, snoop data and uncached data. A buffer is 64 bytes,
two 256-bit beats with a poison bit each. The pool is eight banks, each one
single-port RAM of ``LB_ENTRIES``/4 words by 256 bits (64 words with the
default 256 buffers). The bank of a beat is given by the beat index and the
two low bits of the buffer number, so the two beats of a buffer and
neighbouring buffers fall in different banks. Poison bits are kept in flops.
There are three write ports (socket data in and two fabric inputs) and three
read ports (socket data out and two fabric outputs), each with a 2-entry
queue. A round-robin arbiter per bank chooses among the six port heads. A
read waits while a queued write to the same beat is pending, and is issued
only when its 4-entry response queue has room. Read data passes through
grant, RAM, output register and response queue.

A unit reserves a buffer before it sends anything that will bring data back.
Reservations are counted in six classes (RRT with its writebacks and
recalls, HT, ISE, uncached writes sent (UC), uncached reads (UC read) and
uncached writes received (UC target)). A reservation is taken from the class
minimum first and then from the shared remainder, so no class can take the
buffers another class needs to make progress. The minimums of the RRT, HT, UC
and UC target classes also carry the write stocks described below. Buffers parked in the
client stashes or held at the packet layer's ports are allocated but not
reserved, so they are kept out of every class and out of the shared part.
Otherwise a reservation holder could find no free buffer. The split is given
below (divisions round down).

.. list-table::
   :header-rows: 1
   :widths: 34 42 12 12

   * - Part
     - Buffers
     - At 64
     - At 256
   * - RRT minimum
     - ``LB_ENTRIES`` / 8 + 4
     - 12
     - 36
   * - HT minimum
     - ``LB_ENTRIES`` / 8 + 6
     - 14
     - 38
   * - ISE minimum
     - ``LB_ENTRIES`` / 8 - 4
     - 4
     - 28
   * - UC minimum
     - 8
     - 8
     - 8
   * - UC read minimum
     - 3
     - 3
     - 3
   * - UC target minimum
     - 6
     - 6
     - 6
   * - Client stashes
     - 12
     - 12
     - 12
   * - Packet layer ports
     - 2 × (``LB_ENTRIES`` / 32)
     - 4
     - 16
   * - Shared
     - the rest
     - 1
     - 109

Reads open on the fabric are capped by the pool, not only by the tracker.
Every sent request holds an RRT reservation until its deferred response, and
the link agent's WbMtoI stock (4) is held in the same class. The RRT can
therefore have at most ``LB_ENTRIES`` / 8 plus the shared part reads open at
once. It reaches min(``RRT_ENTRIES``, that sum) when enough reads wait and no
writeback, recall or other class holds an RRT or shared buffer. While no
recall holds an RRT buffer, ``LB_ENTRIES`` / 8 reads are always open to it.
The sum reaches 16 from 71 buffers and 128 from 235 buffers.

Reads that wait for a reservation are sent in turn. The send pick searches
first above the entry of the last read it sent, and only a read moves that
pointer, so a waiting read is passed over by at most ``RRT_ENTRIES`` - 1
other reads. A request sent straight from the resolve stage or from the
answer of its early lookup does not go through this pick, and it can still
take a reservation ahead of a waiting read.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - ``LB_ENTRIES``
     - Reads open at most
     - Reads always open without recalls
   * - 64
     - 9
     - 8
   * - 128
     - 53
     - 16
   * - 192
     - 97
     - 24
   * - 256
     - 141
     - 32

The ISE keeps a reservation for at most four idle entries
(``ISE_IDLE_RESERVE``), within its class minimum at 64 buffers, and puts an Inv
or a recall, which needs no buffer of its own, into an entry without one where
it can. Recall buffers are in the RRT class. A recall reservation waits only for RRT buffers that
drain by themselves: a sent request frees its buffer after its deferred
response, and a writeback entry after its WbAck. The request stock (4) and
the link agent's WbMtoI stock (4) are the only RRT buffers held for later
use, which leaves at least 4 of the class minimum to recalls. At most one
reservation per class is granted per cycle. The pool orders its clients by
their last reservation grant, and the client granted longest ago wins both
within its class and at the shared part, of which at most one reservation is
granted per cycle. A waiting client is therefore passed at most once by every
other client. Free
buffers are kept as a bitmap. Every cycle the lowest and the highest free
buffer refill up to two client stashes of two buffer numbers each, in round
robin, so an allocation is granted from a stash in the cycle it is asked for
and no search lies on a request path. A stash asks for a refill only while its
second place is empty, as its flops show, so a buffer taken from a full stash
is replaced a cycle later and no path runs from a client's allocation request
into the free map.

Every client drives its reservation, free and cancel requests from flops, and
the pool returns each reservation grant from a flop in the cycle after the
request. A reservation request asks for one reservation in the one cycle in
which it is asserted. A refused request is dropped, and the client asks again
in a later cycle, so the ordering of clients above still bounds the wait. A
client may ask in every cycle, and the grant it sees in a cycle answers the
request it sent in the cycle before. It keeps the item that asked (an entry,
a stock or a side) out of its next asks until that answer has been applied,
so one item never holds two requests at the pool. A free or cancel reaches
the pool one cycle after the client has updated its own state, which only
returns a buffer a cycle later. The allocation grant and buffer number show
the head of the client's stash from flops whether or not the client asks, and
a buffer is allocated in a cycle in which the client's ``alloc_valid`` and
the grant are both asserted. Every client therefore reads the grant only
together with its own request.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Client
     - Reservation requests and the use of their grants
   * - RRT
     - A recall entry, or else the request stock when it is below four with
       the requests in flight counted. A granted recall moves to its
       allocation, and a granted stock request adds to the stock.
   * - HT
     - The entry held by the reserve pick, which moves on every cycle. A
       fabric read (RdShared, RdOwn, Upgrade) asks from the cycle it enters
       the line CAM, and any other entry asks once its decision needs a
       buffer. The entries whose requests are in flight are left out of the
       pick and are not freed, so a new line never claims one, and a grant
       is checked against its entry's need after that cycle's link and
       decision only, which keeps the fabric request off the path. A grant that finds its entry no longer
       needing a buffer is kept and marked for cancel, so it goes back
       through the cancel pick. That is how a read gives its reservation
       back when ``LNK`` places it behind its line, when the address check
       refuses it and when its decision sends a forward or a grant without
       data.
   * - ISE
     - An idle entry without a reservation, while fewer than four idle
       entries hold one or have one in flight.
   * - Uncached path
     - The target's read first, then the source's read in hand. Each side
       asks again only after its answer. The source keeps the operation in
       hand until its answer, and a refusal gives the other destinations a
       turn.
   * - Packet layer and link agent
     - Their stocks, each counted with its requests in flight, so a stock
       never exceeds its size.

The request stock of the RRT covers the request path, so a read finds its
reservation in the stock and the two cycles of a refill are hidden. On the
home path a read's reservation request is at the pool in cycle 8 and is
granted in cycle 9, and its buffer is allocated in cycle 11, while the
directory lookup is on its way (see Home path). A read that waits behind a
busy line costs one reservation held for a few cycles.

The units that receive data unasked hold their own stock: the link agent 4
buffers each of class RRT (WbMtoI) and UC (UcWr), and the packet layer up to
6 each of class HT (PutM) and UC target (UcWr). The link agent returns a REQ credit only
while each of its two stocks covers every REQ credit the socket holds and
every write whose first beat has not arrived, so write data never waits for a
buffer, and it returns DAT credits as soon as a beat leaves its queue. A
packet with data may ask the packet layer to free its buffer once every
packet taken for that buffer has been read (``release_buffer`` in
``pkt_t``), and merged reads that share one buffer mark every completion but
the last with ``keep_buffer``, so the link agent frees it after the last.

A PutM keeps its HT buffer while it waits behind a busy line, and the
line's active entry may still need an HT reservation to finish. The PutMs
are therefore held below the HT minimum:

- The packet layer refills its PutM stock only while the stock and the
  PutMs it has received but the HT has not yet taken add up to less than 6.
- The HT takes a PutM only while fewer than ``LB_ENTRIES`` / 8 - 1 of its
  entries hold PutM data (7 at 64 buffers, 31 at 256).

PutMs then hold at most ``LB_ENTRIES`` / 8 + 5 buffers of the class, so at
least one is always left to the active entries, which finish without any
further reservation. A PutM that the HT refuses holds up the fabric requests
behind it on its port, and the packet layer opens less REQ credit while
received PutMs wait, because its stock is smaller.

Address map and registers
-------------------------

The address map keeps its 32 ranges in flops, programmed through a register
window of the CSR block. Each of its two lookup ports (socket and fabric) is
a two-stage pipeline. The first stage compares the 1 MiB grain of the address
with the base and limit of every range (26-bit compares) and keeps the
interleave fields. The second stage picks the lowest matching range, selects
the interleave node and decides the status (no match, firewall, local,
usable). The result is registered two cycles after the lookup.

The CSR block answers APB with one wait state and registered read data.
The address map's register window is driven from flops. The offset is
registered in the setup phase, the map's read data is taken in the first
access cycle (for a read into ``prdata``, for a write merged with the written
byte lanes into a register), and a write is applied in the cycle that
``pready`` is asserted. The map holds its new value before the next transfer
can reach its access phase.
Error reports from the units are registered, then counted per class with
the lowest-numbered source captured, then applied to the status, first
address and count registers. Event counters follow the same steps. The
``running`` signal (enable set and both sweeps done) and ``irq_err`` are
registered.

Buffers and credits
-------------------

.. list-table::
   :header-rows: 1
   :widths: 16 46 38

   * - Unit
     - Buffer or credit
     - Size
   * - ``bnc_sla``
     - Credits offered to the socket (REQ, SNP, RSP, DAT)
     - 8 (at most 4 unused at the socket), 4, 8, 8 beats
   * - ``bnc_sla``
     - Request queue, REQ credit returned when a request has left dispatch
       and its Defer or error completion has left
     - 8
   * - ``bnc_sla``
     - First-response queue (Defer, error Cmp), error-line queue,
       refused-write queue, each of the three dispatch lanes
     - 8 each
   * - ``bnc_sla``
     - Cmp queue, CompAck queue
     - 4, 10
   * - ``bnc_sla``
     - Home tracker requests, home tracker snoop answers
     - 4 each
   * - ``bnc_sla``
     - Completion input queues per tracker (RRT, UCM), one for Cmps and one
       for completions with data, whose lines count as busy in the CompAck
       table
     - 2 each
   * - ``bnc_sla``
     - CompAck table, each tag at most once (a completion whose tag is
       present waits)
     - 32 entries
   * - ``bnc_sla``
     - Tag tables for the controller's own requests and snoops (buffer,
       line, read flag)
     - 136 HT and uncached target tags, 64 ISE tags
   * - ``bnc_sla``
     - Read flag of every socket tag, and the CompAck mark of an error
       completion of a read
     - 1024 tags each
   * - ``bnc_sla``
     - Outgoing data beat queue
     - 4 beats
   * - ``bnc_fpl``
     - Receive network queues (REQ, FWD, RSP), equal to the credits offered
     - 8, 16, 32 flits per port
   * - ``bnc_fpl``
     - Replay buffer
     - 32 flits per port
   * - ``bnc_fpl``
     - Transmit queues: per source per port, descriptor, pool read, payload
     - 2, 8, 4, 4
   * - ``bnc_fpl``
     - Receive beat staging, beat queue, buffer number queue
     - 64 beats, 4, 32
   * - ``bnc_fpl``
     - Allocated pool buffers held per port for REQ and RSP data
     - ``LB_ENTRIES`` / 32
   * - ``bnc_ucm``
     - Source entries, posted and read completion queues
     - 8, 2, 4
   * - ``bnc_ucm``
     - Target map queue, target entries
     - 4, 8
   * - ``bnc_dir``
     - Request queue per client port, error queue per bank
     - 2, 8
   * - ``bnc_exd``
     - Busy table per bank
     - 64 (set, way) pairs
   * - ``bnc_lbp``
     - Queue per data port, read response queue
     - 2, 4

The replay buffer covers the ack round trip of about 10 cycles plus twice the
wire delay. The packet layer releases fabric REQ credits only while twice the
smaller of its two request-data stocks covers the REQ credits still
outstanding on both ports, because a PutM or UcWr arrives with no
reservation by its consumer.

A reservation alone does not sink a data packet, because the pool hands out
buffer numbers from small stashes that refill a few cycles after they are
used. Each port therefore keeps ``LB_ENTRIES`` / 32 allocated buffers (2 at
64 entries, 8 at 256), refilled from the packet layer's stash, and its
receiver releases a REQ or RSP credit only while these buffers cover half the
open credits of both networks, each rounded up. A data head takes the next
buffer in the stage that counts its two credits, so the rule holds in every
cycle and a flit sent on a credit is always sunk. RSP is served first,
because a response never waits for a request. Open credits cannot be taken
back, so neither network may hold more than all but one of the port's
buffers, and a network whose sender has gone quiet cannot starve the other.
The pool keeps these buffers out of its shared remainder, like the stashes. A data packet takes the class of its consumer's
reservation only when it is freed, so the packet layer allocates without a
class.

Trackers
--------

The RRT has ``RRT_ENTRIES`` request entries and 16 writeback and recall
entries. A WbMtoI or Evict takes a writeback and recall entry, never a
request entry, and is taken only while two recall tokens are free, so that
one is left for a victim. Its line CAM holds the line address of every request, writeback and
recall entry.

The link agent sees two request readies, both driven from registers: one
for reads and Upgrades and one for WbMtoI and Evict, and it takes the one
of the class it offers. The read ready is a flag registered a cycle early
that the free-entry search found an entry, or a second one when a request
was taken or held in that cycle, because that request claims the first.
The writeback ready is the reservation count's flag. A request that is
taken in a cycle when a victim, a probe or a forced bubble has the CAM is
placed in a one-entry hold register and enters the CAM ahead of new
requests, still behind victims and probes, so the order between a probe
and a request is as if the request had been refused. Neither ready is
given while the hold is full, so a request held behind a probe costs the
next request a cycle, and two reads in consecutive cycles need two free
entries.

A new request for a line that has a request entry is merged
into it when both are reads and the entry has not seen an Inv. Any other new
request waits behind the entry and is issued in socket order. A new request
for a line that has a writeback or recall entry waits until that entry's
WbAck has arrived and, after a stale WbAck, until the forward it implies has
been served. An Evict that finds a recall entry of its line is the
exception. It is completed at once and clears the way after the recall, and
a recall that has not yet offered its snoop to the ISE is freed without one.
An ErrRsp to the entry's PutM ends the entry as a WbAck does,
and the data is dropped, because the home has lost the line. A request entry is freed when the link agent takes its last
deferred response, which may be before the response is sent. The link
agent's CompAck table then holds the line for the snoop engine.

Every WbMtoI and Evict is completed with Cmp as soon as its entry opens,
whatever it meets on its line, and a WbMtoI's entry already holds its data
then. The directory check of a WbMtoI comes later and decides only where the
data goes. Until the check is answered the entry holds the only copy of the
line, because the socket has its Cmp and answers a snoop without data. A
forward that meets the entry in that time is retried, and once the check is
answered it is served from the entry's buffer, whether the entry sends PutM
or holds the data for the forward. A request of the same line that the
socket sends after the Cmp finds the writeback entry in the line CAM and
waits behind it like any other request. Its early lookup may reach the
directory before the check. It only sets the busy mark on a hit, or installs
a way at I on a miss, and the check reads neither, so the check decides as
it would have without the request. ``bnc_rrt_chk`` asserts that a
writeback entry owes its Cmp from the cycle after it opens, that it holds
its data until its check is answered, and that a forward that meets it
before then is retried.

The RRT hands its completions to the link agent one per cycle. The Cmps of
writeback entries are queued in the order the entries open and go first,
because each is the first response to a socket request. A read completion
takes a turn when four writeback Cmps in a row (``WB_CMP_STREAK``) have
passed it, so reads are never starved. At most 16 completions can be handed
over and not yet sent, and read completions leave two of these slots
(``WB_CMP_SLOTS``) to the writeback Cmps, because reads with data can hold
every slot while they wait for DAT credit. A writeback Cmp is therefore
passed over by at most the 15 writeback Cmps owed before it and one read
completion for every four of them, plus one, 19 hand-overs in all, and
``bnc_rrt_chk`` asserts this bound, the age order and the turn of a waiting
read completion. Each hand-over also waits for the link agent's ready and a
free slot. A completion with data or an error is picked only while the link
agent's data room flag allows it, so a read that waits for DAT credit stays
in its entry and the writeback Cmps and the reads without data go past it.
By reasoning, an idle RRT offers a WbMtoI's Cmp three cycles after it takes
the request. The offered completion, its state included, comes from
registers. An Inv that marks the entry of an offered shared grant changes
that register to I at the end of the cycle of the mark.

Free writeback and recall entries are counted as tokens. A read takes one
while its directory allocation may evict a line, because the victim's recall
needs an entry, and gives it back once its way is secured without a victim.
The link agent holds tokens reserved for its WbMtoIs (see "Socket link
agent"). The RRT grants a reservation only while two tokens are free, which
keeps one for recalls. A WbMtoI spends its reservation when it is taken, and
the RRT never refuses one for want of a writeback entry.

A recall entry that is ready to snoop the socket is picked a cycle ahead into
a request register, and the recall snoop leaves for the snoop engine from
that register.

A writeback or recall entry lends its buffer to a forward only while the
buffer holds the line. A recall whose snoop was answered without data keeps
its empty buffer until the free, and a forward that finds it is handled as if
the entry had already left. The entry whose buffer is freed in a cycle lends
nothing in that cycle, so a lent buffer is freed only after its forward has
been served.

The HT has 64 entries, eight of which are reserved for socket snoops. The
controller offers its socket four SNP credits and the link agent returns
one only when the HT answers a snoop, so at most four snoops are open at
the controller and the reserved entries are never short. The HT line CAM covers the 64 entries and the eviction buffer,
so a request for a line that is being evicted waits. A request whose
directory lookup finds its line in the eviction buffer (moved there by an
allocation that passed the bank after the CAM match) is linked behind the
eviction entry in the same way. Later requests for a busy line are linked
behind its active entry and handled in arrival order.

Every choice among the HT entries (the directory operation, the decision,
the pool requests, the socket request and snoop answer, the fabric
response and forward, the release and the host beside which a waiting
snoop is served) is made a cycle ahead and held in a register. In the next cycle the held entry is checked again and its fields
are read to drive the port, so no stage both searches the entries and reads
the one it found. Each entry's request for every choice is itself a
register, computed from the entry's next state, so every search starts
from registers. That next state leaves out the entry that a new line claims
in the same cycle, which is written after it. The claimed entry was free,
and in its first cycle it asks for nothing but a fabric read's reservation,
which is set in its request register directly, so the fabric request reaches
no request register through the entries. The two choices whose valids leave the HT as launched
outputs (the socket request and the snoop answer) do not check the held
entry again through the request vector. Each drives its valid from a flop
of its own that holds whether the held entry still asks, and the socket
request choice keeps a flag that it asks for a write, both loaded from the
next request vector of the entry the choice will hold. The flags therefore
equal the entry's registered requests in every cycle and drop in the same
cycle as they do, so no write is offered after its entry stopped asking for
it (``make formal-run FORMAL_RUN=bnc_ht_pick:prove``). This holds for the release and for the eviction of a line
left without a way too, whose requests include the final update's answer
and the lookup answer of the next entry on the line. The socket request
choice loads its flags from the next requests as they are before the port
takes its held entry, so the link agent's ready does not reach the flags
through the entries. In the cycle of a take the choice therefore moves on
or drops the held entry, and no load names that entry. The few terms that
depend on another unit in the same cycle (the write block of a socket
snoop, the directory answer of the entry, a resolve against its line) are
applied to the registered request vector. A victim on its way into the
eviction buffer holds back only the decision and not the decision choice,
because a choice dropped in every blocked cycle starves the eviction
entries. The round-robin pointer of each choice moves past
the held entry when the port takes it, never from the search of the same
cycle. A held entry that no longer asks is dropped, and a new
choice is made in the same cycle. Where the HT knows which entry asks next,
it loads that entry into the register directly: a read decided with its
buffer in hand goes to the socket request, a read decided without one goes
to the buffer request, and a read whose buffer is granted goes to the
socket request.

The decision works on registered values only. A directory answer is
registered together with the kind, the requester and the allocation flag
of its entry, and is decided in the next cycle. An entry that waits for its
decision for another reason (a hand-over, a victim that must be linked
first, a snoop served beside its host) has its fields read into the
decision registers in one cycle and is decided in the next. Nothing changes
those fields while the entry waits, and the entry is checked again before
the decision is applied.

The decision itself is registered and written into its entry in the next
cycle, so the decision logic and the write into the 96 entries are separate
stages. In the write cycle the entry is left out of the decision choice. A
snoop served beside a host writes its new line state into the host, and a
snoop started beside the same host in the write cycle takes that state from
the decision register rather than from the host. The host sends no fabric
response, forward or buffer free in the write cycle, because the decision
can clear its Invs or turn its GrantM into DataM.

A socket snoop is taken from the link agent into an intake register before
the CAM or any choice sees it, and the link agent's ready comes from that
register, so the HT takes at most one snoop every other cycle. A fabric
request may enter the CAM while a snoop waits in the register, so the HT
orders a snoop and a request for one line by their lookups at the export
directory port, not by their arrival at its two inputs. A registered write
block is set by a snoop in the link agent's input flop, at the tracker's
input or in the intake register. A snoop in the input flop is flagged only
in its own cycle (``sock_snp_arriving``), so the flag holds back a socket
write in that cycle as well. Both act on the write held in the socket
request choice, not on the request vector, so that neither fans out to the
96 entries on its way to the port. The choice's registered write flag
meets them in the last gates before ``sock.req_valid``, and a write held back is passed over so
that the choice moves on. That flag is the one signal from another unit
that reaches an output of the HT in the same cycle, and "Unit boundaries"
names it.

Once a socket write has been offered, the link agent's handshake does not
let the HT withdraw it, so the write counts as sent. The registered offer
flag and the held choice name its entry, which keeps asking for the socket
even when a snoop of its line is placed behind it in ``RES``. The snoop
does not take the write's data but waits for its completion, as it would
behind a write already taken. Snoops of every line still enter the intake
and the CAM meanwhile, because the socket may keep its only REQ buffer
until one of its own snoops is answered, and a snoop held back behind a
write that waits for that buffer would never be answered.

A stream of snoops of other lines could keep the write block set for as
long as the socket sends them. The HT counts the cycles in which a socket
write asks while the block holds it back. At ``WRITE_WAIT_LIMIT`` (64) it
offers no new snoop answer until a socket write is offered, and an answer
already offered stays offered. The hold acts on the answer choice in the
same way as the write block on the socket request choice. SNP credits come back only with answers, so
the socket can send at most four more snoops, which enter their reserved
entries, and the block then ends.

The resolve takes two stages. In ``RES`` the match vector is combined with
the entries' tail and linked flags. The line's tail, or for a socket snoop
the line's active entry, is pointed at the new entry in the same cycle,
because the vector names it directly. What the new entry takes over from
the active entry (its next pointer, next flag, tail flag and next-entry
wait) is reduced from the vector into registers, and the new entry is
written from them in ``LNK``. No stage therefore both searches the entries
and writes a chain field with what it found. The entry in ``LNK`` counts
in ``RES`` with the tail and linked flags that ``LNK`` gives it, so two
entries of one line resolved in consecutive cycles are chained as in a
single stage. A victim's line head is found in ``RES`` and relinked behind
the eviction entry in ``LNK``. No new line is offered in the cycle after a
victim is taken, so no new line resolves beside a victim's ``LNK``.
Releases, hand-overs and final updates wait while an entry of their line
is in either stage, and no snoop is started beside its host while any
entry is.

The forward port and the fabric response port are each driven from an
output register, and an entry counts a forward, an Inv or a response as
sent when the register takes it. A response carries its buffer, so the
entry may be freed while the response waits there. Responses to the home
(InvAck and HomeData) are registered at the HT's input before any entry
sees them. A fabric request's ready is worked out from registers, the
export directory's ready and the request's opcode, and not from its valid,
because it closes a loop through the packet layer's receive pick. It
tells a PutM, which needs no eviction credit, by the packet's data flag.
Each free-entry choice searches past the entry it holds rather than past
the entries taken in the same cycle, so the search does not wait for the
take. The
address map is asked about every request the packet layer offers, taken or
not, and the HT reads the result of its own take two cycles later. The entry keeps the
destination of its next Inv in its forward destination field. The decision
writes the lowest node of the Inv mask there, and each Inv taken writes
the next node of the mask, so the packet is built without a search.

A new active read takes its reservation and its pool buffer while its
lookup is in the bank, so the socket read leaves in the cycle after the
decision. If the decision needs no buffer (a GONE line, or a request that is
refused), the buffer is freed before the entry sends a forward, because the
owner's data would otherwise arrive into the same buffer field. The
eviction buffer credit check is registered. It counts an allocation issued
in the current cycle at once and sees a returned credit one cycle late.

The HT's victim queue holds nine victims. It is drained only in cycles
without a new line offer, and an offer that the directory port has not taken
is held for as long as the port is not ready, so victims can keep arriving
while none leaves. A queued victim holds back every new line, so the HT
takes it whenever no offer is held at the port and works that out from the
held offer alone, without the fabric request. The allocations in flight and the queued victims together
are therefore kept to nine, and a victim never finds the queue full. The
directory answers six cycles after its take and the HT registers the answer,
so the nine places never hold back an allocation while no victim is queued.

In both line CAMs, an entry that is freed in a cycle no longer matches in
that cycle. A request that arrives as its line's last entry is freed finds
the line idle and is never linked behind the freed entry, because nothing
would wake it.

Uncached and message path
-------------------------

The uncached unit has a source side and a target side, which share its pool
port and its error report. The ordering rules that software sees are given
in "Interface", section "Uncached access and interrupt messages".

The source keeps eight entries for the UcRd, UcWr and IntMsg that the link
agent dispatches to it. An age matrix records, for every entry, which
entries were already held when it arrived. An entry may be sent when no
older entry of its destination is still held, so each destination has at
most one operation outstanding and its operations leave in socket order. A
round-robin arbiter picks one such entry into an issue register, which
takes the pool reservation of a read and then offers the packet. A read
that is refused a reservation leaves the register, so that the other
destinations get their turn. An entry is picked every other cycle at most,
which is ample for uncached traffic.

A UcWr arrives without its data and waits in its entry, unpicked, until the
link agent offers its buffer on the same port, which the source matches to
the entry by tag. The operations behind it to the same destination wait
too, but the link agent's dispatch does not. An IntMsg is completed from a
two-entry queue as soon as it is taken, and a UcWr as soon as its buffer is
taken. A buffer needs no entry, and every new operation finds one (see
below), so the port's ready looks only at that queue.

Read completions, errors and timeouts share a four-entry queue, and an
output register holds the completion until the link agent takes it. A read
completion goes first, but only while the link agent's data room flag
allows it, so a UcWr or IntMsg Cmp never waits behind a read completion that
waits for DAT credit. The source takes any answer from the packet layer only
while that queue has room, whatever the answer's kind, so that its ready
does not wait for the answer's entry match.

The source reports the entries that end in each cycle (at most two, an
answer and the timeout of another entry) to the link agent on its uncached
port, from a register in the next cycle. The link agent returns the socket
REQ credit of an uncached operation only then, not when the operation leaves
dispatch. With eight entries and
eight request buffers, an entry is free for every operation that dispatch
can offer, so a full queue never holds up dispatch and the coherent
requests behind it. ``bnc_ucm_chk`` asserts both the free entry and the
count.

Each sent entry counts down from ``UC_TIMEOUT.CYCLES``. When the count
reaches zero before the answer, the entry is completed with an error, its
destination is marked silent and the entry is freed. A timed-out read keeps
its reservation, because its UcData may still arrive into a pool buffer,
which the unit then frees against that reservation. A node that never
answers therefore holds one UC read reservation until reset. An answer matches its
entry by ``req_txn`` and its source node. An answer that matches no entry
comes from a silent destination, whose mark it clears.

The target registers each request as it takes it from the packet layer,
checks it on its own lookup port of the address map in the next two cycles,
and then queues it in arrival order (four entries). It takes a request only
with room in the queue for every request in the intake register and the map
pipeline, and otherwise holds the packet layer's REQ output. A request that passes is
given one of eight entries, whose number plus 128 is its socket tag, and is
issued to the link agent in order. The link agent merges these requests
into the home tracker's request stream with a round-robin choice, and sends
their socket answers back by tag. A UcWr is sent with its single beat from
the pool buffer in which the packet layer received it, and the unit frees
that buffer when it loads the UcAck. A UcRd takes a UC read reservation and
a buffer before it is issued, and its UcData releases the buffer once the
packet layer has read it. A refused request is answered UcErr from the
head of the queue, with its write buffer freed and a ``DECODE`` report.

Uncached reads are counted in a class of their own, the UC read class. The
unit reserves only for reads, and the buffer of a read carries the UC read
class to the unit that frees it (the link agent after the completion at the
source, the packet layer after the UcData at the target).

Uncached writes are counted in two classes. A UcWr that the socket sends
holds a buffer of the UC class, taken from the link agent's stock, until the
packet layer has read its packet. A UcWr received from the fabric holds a
buffer of the UC target class, taken from the packet layer's stock, until
the target loads its UcAck. The packet layer opens fabric REQ credit only
against its UC target stock, and the source's writes wait for another
node's REQ credit. Were the two kinds in one class, the writes that every
node's source holds (up to eight) and the link agent's stock (4) could take
the class, leave every packet layer without its UcWr stock, and close the
REQ credit of every node, so that no write could be sent. A received write
waits only for the socket, so the UC target class always refills. No other
client reserves in either class, which ``bnc_lbp_alloc_chk`` asserts.

The UC minimum is one buffer per socket REQ credit (8). Every UcWr keeps its
REQ credit from the socket until it leaves the uncached queue, and its buffer
is freed no later than that, unless it timed out before the packet layer read
it. The writes that hold buffers, the writes whose data has not yet taken a
buffer and the unused credits that the link agent's stock must cover can
therefore never add up to more than the minimum, and the stock always refills
without the shared part. The link agent holds back REQ credit from the socket
only while its stock refills. A timed-out write whose packet is still held in
the packet layer keeps its buffer after its credit has returned, so each such
write can make the stock wait for the shared part or for that packet. The ISE
minimum gives up the 4 buffers that the UC class gains, so the shared part is
the same at every pool size.

The write data that a UcWr holds while it waits in a source or target queue
refills its class's stock from the shared part. A write can wait behind a
read to the same node at the source, and behind the read at the head of the
target's queue, so a read that drew on the shared part could wait for ever
on the writes behind it. The UC read
minimum (3) therefore covers the two reads that the source may have open
and the target's one open read, and no read within it waits for the shared
part. The target's next read waits only for the packet layer to read the
UcData of the one before. A timed-out read whose destination stays silent
keeps its reservation, so while it is held the reads of the source and the
target can exceed the minimum, and the read beyond it waits for the shared
part.

Flow control and deadlock freedom
---------------------------------

The table below lists what each resource may wait on. Every chain of waits
ends at RSP ingress or at the socket, which sinks responses and answers
snoops without waiting for its own requests, so no chain can close on
itself. Responses are always sunk into buffers reserved before the request
left, forwards never wait on requests, and a deferred response never waits
on anything that the home can hold.

.. list-table:: Wait table
   :header-rows: 1
   :widths: 30 40 30

   * - Resource
     - Waits on
     - Never waits on
   * - RSP ingress
     - Nothing
     - Anything
   * - Deferred response of an RRT request entry
     - Socket data channel credits and the pool read
     - An RLD way, a recall entry, a WbAck, REQ
   * - FWD ingress and ISE entries
     - Socket snoop responses, the CompAck table, RSP egress credits
     - REQ, RRT completion, HT
   * - Forward parked in an RRT request entry
     - That entry's deferred response, the socket's CompAck, an ISE entry
     - REQ, HT, RLD ways, recall entries
   * - Socket snoops at the home (reserved HT entries)
     - FWD egress, RSP ingress, an active entry that waits on the fabric
       alone
     - Fabric REQ, socket requests
   * - Eviction buffer
     - FWD egress, RSP ingress, the socket's completion of the final
       writeback
     - REQ, HT request entries
   * - RRT writeback and recall entries
     - Socket snoop response (recall), REQ egress for the PutM, RSP ingress
       for the WbAck, the ISE serving the forward that a stale WbAck
       implies, RRT pool buffers of sent requests and writebacks (recall)
     - RRT request entries, new socket requests
   * - Socket REQ credits
     - The link agent's write buffer stock, a free RRT writeback and recall
       entry beyond the one kept for recalls
     - RRT request entries, HT
   * - REQ ingress and HT request entries
     - EXD banks, eviction buffer, socket responses, FWD and RSP egress, the
       pool, and a remote owner's parked forward
     -
   * - RRT request entries before sending
     - RLD banks, a free recall entry, a writeback or recall entry of the
       same line, REQ egress, the pool
     -
   * - Uncached source entries
     - An older entry of the same destination, the UC read minimum of the
       pool (reads), REQ egress, the answer or the timeout
     - Other destinations, UcWr buffers, HT, RRT
   * - Uncached answers at the source
     - The link agent's completion queue, which drains to the socket
     - REQ, the pool
   * - Uncached target entries
     - REQ ingress, the UC read minimum of the pool (one read), the socket's
       answers, RSP egress
     - REQ egress, UcWr buffers, HT, RRT

A request that holds a pool buffer while it waits behind another entry must
never hold the buffers that entry still needs. PutMs are the only such
requests at the home, and "Line buffer pool" gives how they are kept below
the HT minimum.

The two rows for the RRT request entry close the cycle between a parked
forward, the recall that frees an RLD way, the PutM of the recalled line and
the HT entries that wait for the forward. The way is secured before the
request is sent, so once the home has seen the request the entry needs only
RSP ingress and the socket to finish.

The fabric ports arbitrate so that REQ never blocks FWD or RSP. Each virtual
network has its own credits and its own receive buffers.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Target
     - Plan
   * - Request path
     - At most 12 cycles with no load, from the socket request flit at the
       input to the first flit of the fabric packet at the output. 10 cycles
       by design (see "Request path"), not yet measured.
   * - Home path
     - At most 16 cycles from a request's first flit at a fabric input to the
       socket request flit at the output. 16 cycles by design (see "Home
       path"), not yet measured.
   * - Throughput
     - At least 0.45 line reads per cycle per node with all four nodes
       reading remote lines, a fabric round trip of 240 cycles (request out
       to first data flit back, home processing included), and a working set
       that fits the full-size directories. By Little's law the 128 request
       entries reach 0.45 only if an entry lives at most 284 cycles under
       load. The unloaded lifetime is about 262 cycles, so the entry is freed
       when the link agent takes its deferred response, and queueing at the data channels
       (about 9 cycles at each end at 90 % load) must stay small. The socket
       data channel then runs at 90 % and each fabric port at about 68 %.
   * - Eviction-bound rate
     - Once the export directory is full, each new line evicts one and the
       eviction costs an Inv and an InvAck. The fabric would need about 2.25
       flits per cycle per node, more than two ports carry. This rate is
       reported beside the throughput target and not counted against it.
   * - Socket link slots
     - In the throughput test the controller sends about 1.8 messages per
       cycle and the socket about 1.35, against four slots per flit. Only
       completions of reads are acknowledged, so Evict and writeback
       completions add no CompAck to either share.
   * - Clock
     - 600 MHz (1667 ps) at the ASAP7 slow corner. A 32-bit add takes about
       1.1 ns there, so a stage holds at most one add or compare of that
       size. RAM outputs are registered before ECC.
   * - Area
     - Directory entries within 60 bits with check bits. Standard-cell area
       is reported without the RAM macros.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Parameter
     - Range
     - Default
   * - ``NUM_NODES``
     - 4 to 32
     - 32
   * - ``RRT_ENTRIES``
     - 16 to 128
     - 128
   * - ``EXD_SETS``, ``RLD_SETS``
     - 512 to 8192, power of two
     - 8192
   * - ``DIR_BANKS``
     - 1, 2 or 4
     - 4
   * - ``LB_ENTRIES``
     - 64 to 256
     - 256
   * - ``EVICT_ENTRIES``
     - 8 to 64
     - 32

The HT always has 64 entries and node numbers are always 5 bits wide. The
layout run uses 512 sets and fewer banks.
