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

Request path
------------

A socket request for a remote line passes through the stages below. The RLD
lookup starts at decode and runs beside the map, CAM and build stages, so the
request knows its RLD way before it reaches port arbitration. A request is
released to the fabric only when its way is secured: a hit, a free way, or a
victim already moved into a recall entry.

.. list-table:: Request path, socket request flit in to fabric flit out
   :header-rows: 1
   :widths: 8 12 44 36

   * - Cycle
     - Stage
     - Work
     - RLD lookup beside it
   * - 1
     - ``IN``
     - Input flop of the socket flit.
     -
   * - 2
     - ``DEC``
     - Slot unpack, opcode decode, line address.
     - Request into the RLD port queue.
   * - 3
     - ``MAP1``
     - Range compares for all 32 ranges.
     - Bank arbitration.
   * - 4
     - ``MAP2``
     - Range select, interleave, home node, firewall and uncached check.
     - RAM read.
   * - 5
     - ``CAM``
     - RRT line CAM over request, writeback and recall entries, with a
       registered match vector.
     - RAM output registered.
   * - 6
     - ``RES``
     - RRT resolve and allocate, using the free entry picked the cycle
       before. Merge or wait decision.
     - SECDED correct of the 16 ways.
   * - 7
     - ``BLD``
     - Packet build and route lookup.
     - Tag compare, free way or victim.
   * - 8
     - ``ARB``
     - Port and virtual network arbitration, gated by the RLD result. An
       Upgrade is built as RdOwn here when its line missed in the RLD, is
       being recalled, or its entry took an Inv before sending.
     - Result: hit, way allocated, or victim handed to a recall entry.
   * - 9
     - ``SEQ``
     - Sequence number, ack and credit fields, CRC.
     -
   * - 10
     - ``OUT``
     - Output flop of the fabric flit.
     -

The pipeline takes 10 cycles against the specification's limit of 12. The
RLD result arrives as a flop output in ``ARB``. If the path from it through the
RRT to the port arbiter does not fit one cycle, a stage is added there and
the path becomes 11 cycles. A write is built the same way and takes its data
from the pool. A request that must wait (for a way, a recall entry, a busy
line, a pool buffer or a credit) leaves the pipeline and is sent later from
its RRT entry, so it never blocks the requests behind it.

Home path
---------

An incoming fabric request passes through the stages below before the
request to the socket leaves the controller. The export directory lookup
starts beside the HT line CAM. For a line that is already busy, the HT uses
the state held by the line's active entry and drops the lookup result.

.. list-table:: Home path, fabric flit in to socket request flit out
   :header-rows: 1
   :widths: 8 12 44 36

   * - Cycle
     - Stage
     - Work
     - Beside it
   * - 1
     - ``IN``
     - Input flop of the fabric flit.
     -
   * - 2
     - ``CRC``
     - CRC-32C computed over the flit.
     -
   * - 3
     - ``CHK``
     - CRC compare and sequence number check.
     -
   * - 4
     - ``VNQ``
     - Write into the virtual network queue, or bypass when it is empty.
     -
   * - 5
     - ``CAM``
     - HT line CAM over the 64 entries and the eviction buffer, with a
       registered match vector.
     - Address map, first stage. EXD request into the bank port queue.
   * - 6
     - ``RES``
     - HT resolve and allocate, using the free entry picked the cycle
       before.
     - Address map, second stage. EXD bank arbitration.
   * - 7
     - ``WAIT``
     - The new entry waits for the directory.
     - EXD RAM read.
   * - 8
     - ``WAIT``
     -
     - EXD RAM output registered.
   * - 9
     - ``WAIT``
     -
     - EXD SECDED correct.
   * - 10
     - ``WAIT``
     -
     - EXD tag compare.
   * - 11
     - ``DIR``
     - Directory result arrives.
     - EXD row build for an allocation.
   * - 12
     - ``DCS``
     - State decision and choice of the socket request.
     -
   * - 13
     - ``PACK``
     - Message slot pack for the socket link.
     -
   * - 14
     - ``OUT``
     - Output flop of the socket flit.
     -

The pipeline takes 14 cycles against the specification's limit of 16.

Snoop and response paths
------------------------

A forward or an invalidation from the fabric leaves the FWD queue for the
ISE. The ISE first matches it against the RRT writeback and recall entries,
then against the request entries. A forward that finds a request entry still
waiting for its grant is parked in that entry's forward slot. Otherwise the
ISE reads the RLD, sets the snoop-pending mark on a hit, and snoops the
socket. It does not snoop a line that is still in the CompAck table. The
snoop response brings the data into the pool, and the ISE sends it to the
requester and the line or the ack to the home.

A response from the fabric is always sunk, because its buffer was reserved
before the request was sent. A grant with data is written into the pool. When
the RRT entry has its data and every ack, it sends the deferred response and
frees itself. The CompAck table then holds the line until the socket's
CompAck.

Directory banks
---------------

Both directories use one bank pipeline, placed in ``rtl/dir/``. Each
directory is split into ``DIR_BANKS`` banks on the low bits of the set
index. A bank is one single-port RAM without a write mask, with one row per
set that holds all 16 ways. Every update is a read-modify-write of the whole
row. Each client port has a short queue in front of the banks.

.. list-table:: Bank pipeline
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - ``ARB``
     - Choose one access among the client ports. An access to a row that
       has an earlier access in ``RD`` to ``MOD`` is held here, and a row
       write due in the next cycle keeps the RAM port free.
   * - ``RD``
     - Read the row.
   * - ``RO``
     - The RAM output is registered.
   * - ``ECC``
     - Correct each way separately and flag correctable and uncorrectable
       ways.
   * - ``CMP``
     - Compare tags, select the hit way, pick a free way or a victim.
   * - ``MOD``
     - Build the new row and encode each way. The response to the client
       leaves here.
   * - ``WR``
     - Write the row back, taking the RAM port for one cycle.

Two accesses to the same row never overlap between ``RD`` and ``WR``. The
second one is held until the first has reached ``WR``, whose write completes
before the second one's read. This is how two busy lines in one set avoid
writing back stale copies of each other's ways. A lookup that changes nothing
still writes back a row in which a correctable error was found, so the error
is scrubbed. Accesses from one client port are served in order, so a lookup
sees every update that entered the same port queue before it. A tracker uses
a lookup result only if the lookup entered the queue after the line's last
update. Otherwise it repeats the lookup, because the result may be stale.

A way is chosen for a new line in this order: a free way, then a victim
among the valid ways without a busy mark, searched from a pointer that
rotates on every allocation. A busy mark keeps a way from being chosen while
a tracker works on its line. Each client port has its own mark. A way with
an uncorrectable error is logged with its set and is never reused until the
next reset. Its tag is lost, so a miss in a set that holds such a way is
reported as unknown, never as a miss. After reset each bank clears one row
per cycle, and the directory accepts no access until every bank is done.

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

.. list-table:: Export directory entry width
   :header-rows: 1

   * - ``EXD_SETS``
     - Tag
     - Entry with check bits
     - Row of 16 ways
   * - 512
     - 31
     - 60
     - 960
   * - 1024
     - 30
     - 59
     - 944
   * - 2048
     - 29
     - 58
     - 928
   * - 4096
     - 28
     - 57
     - 912
   * - 8192
     - 27
     - 56
     - 896

Every set count keeps the entry at or below the specification's 60 bits. The
HT's busy marks for the export directory are therefore not stored in the
entry but in a table of 64 (set, way) pairs beside each bank, one per HT
entry. A fifth sharer converts the entry to the pair vector, and it stays in
that mode until the line leaves FRESH. Invalidation in vector mode goes to
both nodes of every marked pair, skipping the home's own node number, the
requester, and every node number at or above the configured node count. The
ack count equals the number of Invs sent. The same rule applies to a
back-invalidation of an evicted entry.

.. list-table:: Remote-line directory entry
   :header-rows: 1
   :widths: 18 14 68

   * - Field
     - Bits
     - Meaning
   * - valid
     - 1
     - The way holds a line.
   * - tag
     - 40 - log2(``RLD_SETS``)
     - Line address above the set index.
   * - permission
     - 2
     - S or M, as granted to the socket.
   * - marks
     - one per client port
     - Busy marks. The RRT's mark is set while a request entry works on the
       line, the ISE's mark is the snoop-pending mark.
   * - check
     - 7
     - SECDED over the fields above.

An RLD way is allocated, with the RRT's busy mark, when the RRT takes a
request. Its permission is final when the entry's last deferred response is
sent, and the mark is then removed. A deferred response that grants I leaves
no valid way. The way is cleared when the socket evicts the line, writes it
back or is snooped out. A request that needs a way in a
full set takes a victim that carries no mark. The victim moves into a recall
entry at once, and the way is reused. If no recall entry is free, or every
way in the set is marked, the request waits in its RRT entry before it is
sent.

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
neighbouring buffers fall in different banks. There are three writers (socket data in and two fabric
inputs) and three readers (socket data out and two fabric outputs), and each
moves one beat per cycle in steady state. Short FIFOs at each port absorb
bank conflicts.

A unit reserves a buffer before it sends anything that will bring data back.
Each of the four classes (RRT, HT, ISE with recalls, and uncached) keeps a
minimum of one eighth of the buffers, and the remaining half is shared. A
reservation is taken from the class minimum first and then from the shared
part, so no class can take the buffers another class needs to make
progress.

Trackers
--------

The RRT has ``RRT_ENTRIES`` request entries and 16 writeback and recall
entries. Its line CAM holds the line address of every request, writeback and
recall entry. A new request for a line that has a request entry is merged
into it when both are reads and the entry has not seen an Inv. Any other new
request waits behind the entry and is issued in socket order. A new request
for a line that has a writeback or recall entry waits until that entry's
WbAck has arrived and, after a stale WbAck, until the forward it implies has
been served. A request entry is freed when its last deferred response is
sent.

The HT has 64 entries, eight of which are reserved for socket snoops to
match the eight SNP credits that the controller offers its socket. The HT
line CAM covers the 64 entries and the eviction buffer, so a request
for a line that is being evicted waits. Later requests for a busy line are
linked behind its active entry and handled in arrival order. An entry is
freed once it has sent all its messages and received every response
addressed to it. The home does not wait for an unblock from the requester.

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
       for the WbAck, the ISE serving the forward that a stale WbAck implies
     - RRT request entries, new socket requests
   * - REQ ingress and HT request entries
     - EXD banks, eviction buffer, socket responses, FWD and RSP egress, the
       pool, and a remote owner's parked forward
     -
   * - RRT request entries before sending
     - RLD banks, a free recall entry, a writeback or recall entry of the
       same line, REQ egress, the pool
     -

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
       input to the first flit of the fabric packet at the output. Planned
       at 10 cycles, or 11 with the extra stage described in "Request
       path".
   * - Home path
     - At most 16 cycles from a request's first flit at a fabric input to the
       socket request flit at the output. Planned at 14 cycles (see "Home
       path").
   * - Throughput
     - At least 0.45 line reads per cycle per node with all four nodes
       reading remote lines, a fabric round trip of 240 cycles (request out
       to first data flit back, home processing included), and a working set
       that fits the full-size directories. By Little's law the 128 request
       entries reach 0.45 only if an entry lives at most 284 cycles under
       load. The unloaded lifetime is about 262 cycles, so the entry is freed
       when its deferred response is sent, and queueing at the data channels
       (about 9 cycles at each end at 90 % load) must stay small. The socket
       data channel then runs at 90 % and each fabric port at about 68 %.
   * - Eviction-bound rate
     - Once the export directory is full, each new line evicts one and the
       eviction costs an Inv and an InvAck. The fabric would need about 2.25
       flits per cycle per node, more than two ports carry. This rate is
       reported beside the throughput target and not counted against it.
   * - Socket link slots
     - In the throughput test the controller sends about 1.8 messages per
       cycle and the socket about 1.35, against four slots per flit.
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
