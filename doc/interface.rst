Interface
=========

The controller connects to its socket through one socket link, to the
fabric switch through two fabric ports, and to software through an APB slave.
Every port uses the one clock ``clk`` and is sampled on its rising edge. The
top module ``bnc_top`` has flat ports only. Its parameters and their ranges
are listed in "Architecture", section "Parameters".

Flit and field widths come from ``bnc_pkg``, and every bit position in this
document counts from bit 0, the least significant bit of the port.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 10 12 56

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock, 600 MHz.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``sl_rx_valid``
     - in
     - 1
     - A socket link flit from the socket is present.
   * - ``sl_rx_flit``
     - in
     - 577
     - Socket link flit from the socket (``sl_flit_t``).
   * - ``sl_tx_valid``
     - out
     - 1
     - A socket link flit to the socket is present.
   * - ``sl_tx_flit``
     - out
     - 577
     - Socket link flit to the socket (``sl_flit_t``).
   * - ``fab0_rx_valid``, ``fab1_rx_valid``
     - in
     - 1
     - A fabric flit from the switch is present on port 0 or 1.
   * - ``fab0_rx_flit``, ``fab1_rx_flit``
     - in
     - 432
     - Fabric flit from the switch (``fab_flit_t``).
   * - ``fab0_tx_valid``, ``fab1_tx_valid``
     - out
     - 1
     - A fabric flit to the switch is present on port 0 or 1.
   * - ``fab0_tx_flit``, ``fab1_tx_flit``
     - out
     - 432
     - Fabric flit to the switch (``fab_flit_t``).
   * - ``psel``
     - in
     - 1
     - APB select.
   * - ``penable``
     - in
     - 1
     - APB enable, high in the access phase.
   * - ``pwrite``
     - in
     - 1
     - APB write.
   * - ``paddr``
     - in
     - 12
     - APB byte address.
   * - ``pwdata``
     - in
     - 32
     - APB write data.
   * - ``pstrb``
     - in
     - 4
     - APB write byte strobes.
   * - ``prdata``
     - out
     - 32
     - APB read data.
   * - ``pready``
     - out
     - 1
     - APB ready.
   * - ``pslverr``
     - out
     - 1
     - APB error.
   * - ``irq_err``
     - out
     - 1
     - Error interrupt, level, active high.

No port has a ready signal. The socket link and the fabric ports are
credit-based, so the controller and its partners accept every valid flit in
the cycle it is presented.

Reset and start-up
------------------

The block has one clock domain and one reset, so a reset always covers the
whole block. The reset is synchronous: it takes effect at the first rising
edge of ``clk`` that samples ``rst_n`` low. Before that edge, after power-up,
every output other than ``pready`` is undefined. While ``rst_n`` is low the
controller ignores every input flit, credit returns included, answers no APB
transfer and offers no credit. All control state is reset. The directory
RAMs are not assumed to hold anything, so after reset each directory bank
clears every row in a hardware sweep.

You must hold ``rst_n`` low for at least two cycles. The units behind the
ports (trackers, directories, snoop engine, line buffer pool and uncached
path) take the reset from a register, so they enter and leave reset one
cycle after the logic at the ports. A shorter pulse can leave a transfer
between the two groups that only one of them has forgotten.

.. list-table:: Outputs while ``rst_n`` is low
   :header-rows: 1
   :widths: 30 70

   * - Output
     - Value
   * - ``pready``
     - Low in every cycle in which ``rst_n`` is low, from the first cycle
       on, because it is gated by ``rst_n`` without a flop.
   * - ``sl_tx_valid``, ``fab0_tx_valid``, ``fab1_tx_valid``
     - Low from the first edge that samples ``rst_n`` low.
   * - ``sl_tx_flit``
     - All zero from that edge.
   * - ``fab0_tx_flit``, ``fab1_tx_flit``
     - Not reset. The value has no meaning while the valid signal is low.
   * - ``prdata``, ``pslverr``
     - Zero from that edge.
   * - ``irq_err``
     - Low from that edge.

After ``rst_n`` rises, ``sl_tx_valid`` and the fabric valid signals stay low
until the ports start as given below, ``irq_err`` stays low until an enabled
error is logged, and ``prdata`` and ``pslverr`` keep their reset value until
the first APB transfer is answered.

You bring the block up in this order:

#. Release ``rst_n``.
#. Program ``NODE``, the address map and the routing table over APB.
#. Set ``CTRL.ENABLE``. You can do this before the sweep is done.
#. Wait for ``STATUS.ENABLED``. It is set in the first cycle in which
   ``CTRL.ENABLE`` is 1 and both sweeps are done, and it stays set until
   reset.

.. list-table:: When each port first accepts a transfer
   :header-rows: 1
   :widths: 22 78

   * - Port
     - First transfer
   * - APB
     - A transfer whose setup phase is in the first cycle after ``rst_n``
       rises completes normally.
   * - Socket link, socket to controller
     - Credit returns count from the first cycle after reset. Messages and
       data are accepted only against credits, and the controller sends its
       initial credits once ``STATUS.ENABLED`` is set.
   * - Socket link, controller to socket
     - Nothing is sent before ``STATUS.ENABLED``. The first flits after it
       carry the initial credits.
   * - Fabric ports, both directions
     - Nothing is sent and every received flit is ignored before
       ``STATUS.ENABLED``. From the cycle after it, the port sends a flit in
       every cycle and accepts flits from the switch.

A reset in mid-traffic loses every transaction in flight. The machine is
therefore reset as a whole: every controller, every socket and the fabric
together, and traffic may start again in the first cycle after reset ends.

A reset of one controller alone is not a supported way to recover a node,
because removing a node from a running machine is not a feature of this
block. Its effect on the rest of the machine is fixed all the same, so that
it is seen and contained:

* The controller itself comes out of reset exactly as after a machine reset,
  with the outputs, register values and first transfers given above.
* Its fabric link partners keep their sequence numbers and credit counts.
  The controller numbers its flits from 0 again and expects 0, so the two
  ends of each link no longer agree and drop each other's sequenced flits as
  a gap or a duplicate. The controller's ports replay on their timers and
  reach ``LINK_CTRL.LIMIT``, setting ``LINK_STATUS.FAILED`` with a
  ``LINK_FATAL`` log entry, at the latest ``LINK_CTRL.LIMIT`` + 1 replay
  timeouts after the controller is enabled again. A partner fails the same
  way once its stored flits stay unacked. Note that the controller's ack of
  255 can fall inside a partner's window of stored flits and ack some of
  them, so the partner's failure can come later than the controller's.
* Transactions in flight with that node are lost, and later ones that need
  it may never complete.
* Coherence with that node is lost. Its directories are empty after the
  reset, so it no longer knows which other nodes hold its lines, and copies
  held elsewhere can go stale. The ``LINK_FATAL`` interrupt tells software
  that the machine must be reset. Data that any node reads from that node's
  lines, or that the node reads from remote lines, after the reset is not
  guaranteed.
* Nodes and lines that have no transaction with that node go on working.

Socket link
-----------

The socket link carries one flit per cycle in each direction. A flit has four
message slots, one data slot and a credit return field. A message slot holds
one request, snoop or response. The data slot holds one 256-bit beat with its
own header, so a completion, snoop response or write that carries data takes
no message slot. Lines are 64 bytes, or two beats. Addresses are 46-bit
physical byte addresses, and a coherent message names a line with address
bits 5 to 0 at zero.

Link flit layout
~~~~~~~~~~~~~~~~

.. list-table:: Socket link flit (``sl_flit_t``, 577 bits)
   :header-rows: 1
   :widths: 25 20 55

   * - Field
     - Bits
     - Meaning
   * - ``msg[3]``
     - 576:504
     - Message slot 3.
   * - ``msg[2]``
     - 503:431
     - Message slot 2.
   * - ``msg[1]``
     - 430:358
     - Message slot 1.
   * - ``msg[0]``
     - 357:285
     - Message slot 0.
   * - ``dat``
     - 284:11
     - Data slot.
   * - ``credit``
     - 10:0
     - Credit returns.

.. list-table:: Message slot (``sl_msg_t``, bits relative to the slot)
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Bits
     - Meaning
   * - ``valid``
     - 72
     - The slot holds a message.
   * - ``opcode``
     - 71:67
     - Message opcode (``sl_op_e``).
   * - ``tag``
     - 66:57
     - Transaction tag.
   * - ``addr``
     - 56:11
     - Physical address.
   * - ``state``
     - 10:9
     - MESI state (``I`` 0, ``S`` 1, ``E`` 2, ``M`` 3), used by Cmp.
   * - ``info``
     - 8:1
     - Byte enables for UcRd and UcWr, interrupt vector for IntMsg, zero
       otherwise.
   * - ``error``
     - 0
     - The transaction failed. It is set in the Cmp of a refused request and
       in a RspI from the controller whose snoop met an unknown directory
       lookup (see "Errors and poison"). Every other message carries 0.

.. list-table:: Data slot (``sl_dat_t``, bits relative to the slot)
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Bits
     - Meaning
   * - ``valid``
     - 273
     - The slot holds a beat.
   * - ``opcode``
     - 272:271
     - ``CMP`` 0 (completion data), ``SNP`` 1 (snoop response data),
       ``WR`` 2 (write data of WbMtoI, WbMtoS or UcWr).
   * - ``tag``
     - 270:261
     - Tag of the request or snoop that the beat belongs to.
   * - ``beat``
     - 260
     - Beat index, 0 for line bytes 0 to 31.
   * - ``state``
     - 259:258
     - Granted state for ``CMP``, state after the snoop for ``SNP``.
   * - ``poison``
     - 257
     - The beat is poisoned.
   * - ``error``
     - 256
     - The transaction failed.
   * - ``data``
     - 255:0
     - Data, byte 0 in bits 7:0.

.. list-table:: Credit return (``sl_credit_t``)
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Bits
     - Meaning
   * - ``req``
     - 10:8
     - REQ channel credits returned, 0 to 7.
   * - ``snp``
     - 7:5
     - SNP channel credits returned, 0 to 7.
   * - ``rsp``
     - 4:2
     - RSP channel credits returned, 0 to 7.
   * - ``dat``
     - 1:0
     - Data credits returned, 0 to 3.

Fields of a slot whose ``valid`` is 0 are ignored. A flit with its valid
signal low is ignored entirely, credits included.

Link credits
~~~~~~~~~~~~

Each direction has four channels. Requests travel on REQ, snoops on SNP,
and the responses Defer, Cmp, CompAck, RspI and RspS on RSP. Every beat in
the data slot travels on DAT. A message takes one credit of its channel and
a beat takes one DAT credit. A credit stands for one receive buffer, and the
receiver returns it in the credit field of any later flit once the buffer is
free. Credit returns are increments, never totals.

The controller offers the initial credits given in "Constants" as credit
returns in the first flits it sends after ``STATUS.ENABLED``. A flit returns
at most 7 credits of a message channel and 3 of DAT, so the initial offer is
spread over several flits. The socket
offers its own credits the same way, at any time after reset, and may offer
up to 64 per channel. The controller cannot make progress until the socket
has offered at least one credit on each message channel and two on DAT.

The controller returns a REQ credit only while it holds, for each of the two
kinds of write (WbMtoI and UcWr), a pool buffer for every REQ credit that the
socket holds unused and for every write whose data has not yet arrived. It
holds four buffers of each kind, so the socket never holds more than four
unused REQ credits, and the REQ offer rises to four only as the buffers are
gathered after ``STATUS.ENABLED``.

In the same way, the controller returns a REQ credit only while it keeps one
of its 16 writeback and recall entries free for every REQ credit that the
socket holds unused and for every WbMtoI or Evict that has arrived and has
not yet taken its entry. A WbMtoI or Evict therefore never waits for an
entry, and its Cmp meets ``SL_FIRST_RSP_BOUND`` however long the homes take
to answer earlier writebacks. While the socket's writebacks wait for WbAck, the REQ offer falls
with the free entries. At most 15 WbMtoIs can be waiting for WbAck at once,
because one entry is kept for recalls, and while 15 wait no REQ credit is
returned.

A snoop's SNP credit becomes due when the controller answers the snoop,
not when it leaves the receive buffer, so the four SNP credits also bound
the socket snoops open at the controller. The credit is returned three
cycles after the home tracker's answer is taken into the link agent, where
the answer may still wait behind earlier answers, behind a writeback of its
line that the tracker issued before it (rule 4 below), for RSP or DAT credit
and, with data, for its pool read. The credit
can therefore reach the socket before the flit that carries the answer, by
a number of cycles that has no bound.

A request frees its receive buffer when it leaves the link agent's
dispatch, and its REQ credit becomes due then. A request that the controller
answers with Defer, or refuses with an error completion that needs no write
data, keeps its credit until that first response has been sent as well. A
UcRd, UcWr or IntMsg that enters the uncached queue of "Uncached access and
interrupt messages" keeps its credit until it leaves that queue, answered,
timed out or failed at a silent destination.

The controller returns no DAT credit while six or more CompAcks are owed to
the socket (see "CompAck"), so it never owes more than ten.

The socket must return RSP and DAT credits without waiting for any request
or snoop that it has sent, because the controller sinks its completions into
those buffers. The controller does the same for the socket.

Messages
~~~~~~~~

.. list-table:: Socket link messages
   :header-rows: 1
   :widths: 14 8 12 10 56

   * - Message
     - Code
     - Sent by
     - Channel
     - Use
   * - RdShared
     - 0
     - both
     - REQ
     - Read a line for sharing. The socket sends it for remote lines, the
       controller for local lines that a remote node reads.
   * - RdOwn
     - 1
     - both
     - REQ
     - Read a line for ownership.
   * - Upgrade
     - 2
     - socket
     - REQ
     - Ownership of a remote line that the socket holds in S.
   * - WbMtoI
     - 3
     - both
     - REQ
     - Write back a modified line and drop it. Two ``WR`` beats follow.
   * - WbMtoS
     - 4
     - controller
     - REQ
     - Write back a line to memory and keep it in S. Two ``WR`` beats
       follow.
   * - Evict
     - 5
     - socket
     - REQ
     - The socket has dropped a remote line that it held in S.
   * - UcRd
     - 6
     - both
     - REQ
     - Uncached read of up to 8 bytes, ``info`` holds the byte enables.
   * - UcWr
     - 7
     - both
     - REQ
     - Posted uncached write of up to 8 bytes, ``info`` holds the byte
       enables. One ``WR`` beat follows.
   * - IntMsg
     - 8
     - both
     - REQ
     - Interrupt message, ``info`` holds the vector.
   * - SnpInv
     - 16
     - both
     - SNP
     - Invalidate the line and return it if modified.
   * - SnpData
     - 17
     - both
     - SNP
     - Keep at most S and return the line if modified.
   * - Defer
     - 24
     - both
     - RSP
     - The request will be completed later with the same tag.
   * - Cmp
     - 25
     - both
     - RSP
     - Completion without data. ``state`` holds the granted state.
   * - CompAck
     - 26
     - both
     - RSP
     - Acknowledges a completion of RdShared, RdOwn or Upgrade.
   * - RspI
     - 27
     - both
     - RSP
     - Snoop response, line not held after the snoop.
   * - RspS
     - 28
     - both
     - RSP
     - Snoop response, line kept in S.

Codes not listed are reserved and are never sent.

The link keeps no order between channels. Within a channel, messages are
handled in flit order and, within a flit, from slot 0 up. Wherever this
document orders two transfers of one flit, the message slots come first, in
order from slot 0, and the data slot after them. A beat in the data slot
therefore follows every message of its own flit. A Defer is never sent in a
later flit than the completion of the same request.

A request with data (WbMtoI, WbMtoS, UcWr) sends its beats as ``WR`` beats
with the request's tag. Beat 0 is sent in the same flit as the message or a
later one. The write data of several requests follows in the order of the
requests, so the data of a later write never comes before the data of an
earlier one. A completion with data is two ``CMP`` beats, and a snoop response
with data is two ``SNP`` beats. The beats of one transfer go in consecutive
data slots, beat 0 first, with no beat of another transfer between them.
Flits without a beat may come between them.
Uncached data takes one beat (beat 0) with the eight bytes in bits 63:0.
Bits 255:64 are ignored.

Tags
~~~~

Each side picks the tags of its own requests and of its own snoops. A tag is
unique among the sender's requests that are not yet finished, and separately
among its snoops that are not yet answered. A request is finished when its
completion has arrived and, for RdShared, RdOwn or Upgrade, its CompAck has
been sent. The
responder copies the tag into Defer, the completion and the snoop response.
A CompAck carries the tag of the completion that it acknowledges. The
controller tags its own requests with 0 to 135 (128 to 135 for the uncached
operations it performs for other nodes) and its own snoops with 512 to 575,
and it does not reuse a request tag until the socket's CompAck for it has
arrived.

Requests and completions
~~~~~~~~~~~~~~~~~~~~~~~~

The socket sends its requests for remote addresses and its UC and interrupt
traffic to the controller. The controller answers as follows.

.. list-table:: Answers to socket requests
   :header-rows: 1
   :widths: 16 84

   * - Request
     - Answer
   * - RdShared
     - Defer, then a deferred response of two ``CMP`` beats with state S, or
       I for a use-once grant.
   * - RdOwn
     - Defer, then two ``CMP`` beats with state M.
   * - Upgrade
     - Defer, then either Cmp with state M (the grant without data) or two
       ``CMP`` beats with state M. The socket must accept either.
   * - WbMtoI
     - Cmp with state I once the data is held by the controller.
   * - Evict
     - Cmp with state I as soon as the controller takes the request.
   * - UcRd
     - Defer, then one ``CMP`` beat with state I.
   * - UcWr
     - Cmp as soon as the write is queued.
   * - IntMsg
     - Cmp as soon as the message is queued.

A refused request (see "Errors and poison") is completed at once without
Defer: Cmp with ``error`` set and state I, or for RdShared, RdOwn, Upgrade
and UcRd the data beats (one beat for UcRd) with ``error`` and ``poison``
set and state I. A
refused write is completed once its data has arrived.

The controller sends its socket RdShared, RdOwn, WbMtoI and WbMtoS for local
lines, and UcRd, UcWr and IntMsg that it received from other nodes. The
socket completes RdShared with two ``CMP`` beats in S, RdOwn with two
``CMP`` beats in M, WbMtoI with Cmp in I, WbMtoS with Cmp in S, UcRd with one
``CMP`` beat, and UcWr and IntMsg with Cmp. The socket may answer any of
these with Defer first. The controller absorbs such a Defer: it returns the
RSP credit and waits for the completion, which is all a Defer promises.

A grant in state I is a use-once grant. The data satisfies that one request
and the socket must not cache it. The socket sends CompAck for it and no
Evict. The controller never grants E to the socket.

A socket that holds a remote line in S and drops it sends Evict. A remote
line held in M is returned with WbMtoI, even if it was not written. The
socket never drops a remote line silently, because the remote-line directory
is inclusive.

Snoops
~~~~~~

The controller snoops its socket for remote lines (a forward, an Inv or a
recall of a remote-line directory victim). The socket snoops the controller
for local lines that the controller holds on behalf of other nodes.

.. list-table:: Snoop answers
   :header-rows: 1
   :widths: 30 70

   * - Holder's state
     - Answer
   * - I
     - RspI.
   * - S
     - RspS to SnpData, RspI to SnpInv.
   * - E or M
     - Two ``SNP`` beats, state S after SnpData and I after SnpInv.

The controller answers a snoop from its socket only after it has invalidated
or recalled the remote copies that the snoop requires, which takes a fabric
round trip. It answers with the data when it recalled a modified line from a
remote owner.

Response bounds
~~~~~~~~~~~~~~~

Every request gets its first response (Defer or the completion) within
``SL_FIRST_RSP_BOUND`` cycles, in both directions. Every snoop that the
controller sends gets its answer within the same bound. A snoop that the
socket sends is answered within the completion bound. A CompAck is sent
within ``SL_FIRST_RSP_BOUND`` cycles of the completion it acknowledges.

These bounds are counted in rising clock edges at the responder's ports. The
count starts after the edge that samples the flit carrying the request or
snoop, or for a CompAck the flit carrying the completion (its last beat if it
has data). For a request with data, the count starts after the edge that
samples the flit with its last beat. It ends with the edge that samples the
flit carrying the response, and that edge is counted, so a response in the
next flit counts 1.
The channel of the count is the channel of the response that is actually
sent: RSP for Defer, Cmp, CompAck, RspI and RspS, and DAT for a completion
or snoop answer with data (an error completion with data included), whose
first beat ends the count. An edge is left out when the responder held no
credit of that channel for the flit that the edge samples, that is when every
credit returned to it in flits sampled up to the previous edge had been
used.

Every socket request to the controller is completed within
``REQ_COMPLETION_BOUND`` cycles, provided the fabric delivers every packet
within ``FAB_DELIVERY_BOUND`` cycles, no link has failed, and the socket
meets its own bounds. A request entry that is still active after
``REQ_COMPLETION_BOUND`` cycles logs a request timeout and stays active.
The controller ages its entries in steps of 1,093 cycles, so
``ERR_STATUS.TIMEOUT`` is set between ``REQ_COMPLETION_BOUND`` + 29 and
``REQ_COMPLETION_BOUND`` + 1,121 cycles after the entry was opened, and never
sooner than ``REQ_COMPLETION_BOUND`` + 29 cycles after the flit that carried
the request.

CompAck
~~~~~~~

The receiver of a completion of RdShared, RdOwn or Upgrade returns CompAck
with the completion's tag, in both directions. This includes use-once grants
and error completions of those requests, with or without data. No other
completion is acknowledged, so the Cmp of a writeback, Evict, UcWr or IntMsg
and the data of a UcRd get no CompAck, and neither does a Defer. Every
CompAck must match an unacknowledged completion of a read with the same tag.
A CompAck that matches none is a protocol error.

The controller's CompAck bound holds whatever happens to the write data that
the socket has sent ahead of the completion. A CompAck is owed from the flit
that carries the completion (its last beat if it has data), even while
earlier ``WR`` beats still wait in the controller for a write buffer.

Neither side snoops a line for which it has sent such a completion until the
CompAck for it has arrived. In the controller, every completed line stays in
a CompAck table until then, and a forward or recall of that line waits. An
Inv waits only for completions that have been sent. A shared grant of the
line that has not been sent when the controller takes the Inv is sent with
state I (a use-once grant).

Snoops that meet requests and writebacks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These rules apply in both directions. A writeback is *outstanding* from the
flit that carries its message until its completion has arrived. The
receiver of a writeback *records the sender as owner* of the line while,
by the receiver's own state, the sender holds the line in M.

#. A snoop that meets the receiver's own outstanding request for the same
   line is ordered before that request. The receiver answers it from its
   current state without waiting for the request.
#. The socket, as the sender of an outstanding writeback (WbMtoI), answers
   every snoop of that line with the data, in state I. The controller, as
   the sender of an outstanding WbMtoS or WbMtoI, holds the snoop until the
   writeback's completion has arrived, because its data buffer is released
   by that completion. Once the writeback's completion has arrived, a snoop
   finds no writeback and is answered from the sender's state, without data
   unless it holds the line in M again.
#. The receiver of a writeback applies it while it still records the sender
   as owner, even when its own snoop of the line is open, and completes it
   without waiting for that snoop's answer. Only when a data answer to its
   snoop has already arrived does it complete the writeback without applying
   it, because that answer made the sender a non-owner and carried the
   data. Memory and sharer state then do not change.
#. The controller never sends a writeback for a line while it holds an
   unanswered snoop of that line from its socket. It answers the snoop with
   the data it holds and drops the writeback.
#. A receiver that has applied a WbMtoS records the sender as a sharer. If
   the sender's answer to the receiver's open snoop still carries data
   (rule 2), the receiver accepts it and treats the data as equal to
   memory.

The completion of a writeback travels on RSP and the snoop on SNP, so the
completion can reach the writer before the receiver's snoop does. The snoop
is then answered without data. Rule 3 makes this safe, because the receiver
has already applied the writeback and does not need the snoop answer for its
data.

The controller keeps rule 4 at its port by holding the answer to a socket
snoop until every writeback of the same line that it issued before the
answer has left. Such a writeback leaves in an earlier flit than the answer,
or earlier in the same flit (see "Messages"). An answer waits for no other
request, so the socket may keep the controller's requests in its REQ
buffers while its own snoops of their lines are open (rule 1), even with one
REQ credit, and its snoops are still answered within the completion bound.
The socket must treat a writeback as arrived in the flit that carries it.

In the controller, applying a WbMtoI from the socket means taking its data,
which normally goes home as PutM. The controller completes every WbMtoI
with Cmp in state I as soon as it holds the data, and never waits for the
answer to its own snoop of the line (rule 3), so the Cmp meets
``SL_FIRST_RSP_BOUND`` without Defer. It sends no PutM of its own in these
cases:

.. list-table:: WbMtoI from the socket that meets a snoop of the controller
   :header-rows: 1
   :widths: 40 60

   * - The WbMtoI arrives
     - Outcome
   * - While the snoop of a forward is pending, from the moment the
       controller took the forward (snoop-pending mark)
     - The data is kept. If the socket's answer has no data, the kept data
       serves the forward.
   * - While a recall snoop of the line is open
     - The recall keeps the data and sends it home as PutM, also when the
       socket's answer has no data.
   * - After a recall of the line was set up but before its snoop was sent
     - The recall takes the data and sends it home as PutM.
   * - After a data answer to the controller's snoop has removed the line
       from the remote-line directory
     - The data is dropped (rule 3).

Requests outstanding together for one line
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Line and sender
     - Rule
   * - Remote line, requests from the socket
     - Any number of RdShared may be outstanding together, and the
       controller merges them. RdOwn, Upgrade, WbMtoI and Evict are never
       outstanding together with any other request for the line.
   * - Remote line, snoops from the controller
     - At most one snoop of the line (for a forward, an Inv or a recall) is
       outstanding to the socket.
   * - Local line, requests from the controller
     - At most one request of the line is outstanding to the socket.
   * - Local line, snoops from the socket
     - At most one snoop of the line is outstanding to the controller.

A request is outstanding until its completion has arrived, and a snoop until
its answer has arrived.

Fabric ports
------------

Each fabric port carries one 432-bit flit per cycle in each direction: a
256-bit payload and a 176-bit sideband. The sideband holds the flit type, the
virtual network, the packet header on a packet's first flit, the sequence
number, the piggybacked ack or nak, the credit counts of the three virtual
networks, a poison bit and the CRC.

Fabric flit layout
~~~~~~~~~~~~~~~~~~

.. list-table:: Fabric flit (``fab_flit_t``, 432 bits)
   :header-rows: 1
   :widths: 18 14 68

   * - Field
     - Bits
     - Meaning
   * - ``ftype``
     - 431:430
     - ``IDLE`` 0, ``CTRL`` 1 (one-flit packet), ``DHEAD`` 2 (first flit of a
       data packet), ``DTAIL`` 3 (second flit of a data packet).
   * - ``vnet``
     - 429:428
     - ``REQ`` 0, ``FWD`` 1, ``RSP`` 2.
   * - ``hdr``
     - 427:330
     - Packet header on ``CTRL`` and ``DHEAD``.
   * - ``seq``
     - 329:322
     - Sequence number of a sequenced flit.
   * - ``ack``
     - 321:314
     - Sequence number of the last flit accepted in order.
   * - ``nak``
     - 313
     - Replay from ``ack`` + 1.
   * - ``credit[RSP]``
     - 312:305
     - Cumulative RSP credit count.
   * - ``credit[FWD]``
     - 304:297
     - Cumulative FWD credit count.
   * - ``credit[REQ]``
     - 296:289
     - Cumulative REQ credit count.
   * - ``poison``
     - 288
     - The payload beat is poisoned.
   * - ``crc``
     - 287:256
     - CRC-32C of the flit.
   * - ``payload``
     - 255:0
     - Data beat of a data packet, zero on other flits.

.. list-table:: Packet header (``fab_hdr_t``, bits relative to ``hdr``)
   :header-rows: 1
   :widths: 16 12 72

   * - Field
     - Bits
     - Meaning
   * - ``opcode``
     - 97:93
     - Packet opcode (``fab_op_e``).
   * - ``dst``
     - 92:88
     - Destination node. The switch routes on this field.
   * - ``src``
     - 87:83
     - Sending node.
   * - ``req_node``
     - 82:78
     - Requester: the node that receives the data, grant or ack.
   * - ``req_txn``
     - 77:70
     - The requester's tracker entry.
   * - ``home_txn``
     - 69:62
     - The home's tracker entry, used when a response goes to the home.
   * - ``to_home``
     - 61
     - The response goes to the home tracker of ``dst``, named by
       ``home_txn``.
   * - ``addr``
     - 60:15
     - Physical address, line-aligned for coherent packets.
   * - ``ack_cnt``
     - 14:9
     - Number of InvAcks the requester must collect.
   * - ``stale``
     - 8
     - On WbAck, the PutM came from a node that was no longer the owner.
   * - ``info``
     - 7:0
     - Byte enables for UcRd and UcWr, vector for IntMsg, zero otherwise.

The receiver ignores ``hdr`` on ``DTAIL`` and ``IDLE`` flits, and ``vnet``,
``seq``, ``poison`` and ``payload`` on ``IDLE`` flits. The CRC covers them
like every other field. The controller sends an idle flit with ``vnet``,
``hdr``, ``seq``, ``poison`` and ``payload`` all zero, and with the current
``ack``, ``nak`` and credit counts.

Packets and virtual networks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A control packet is one ``CTRL`` flit. A data packet is a ``DHEAD`` flit with
beat 0 followed by a ``DTAIL`` flit with beat 1, with consecutive sequence
numbers on the same port.

An uncached data packet (UcWr, UcData) carries one beat. Its eight bytes are
in bits 63:0 of the ``DHEAD`` payload and its poison in the ``DHEAD`` flit's
``poison`` bit, and the rest of that payload is ignored. Its ``DTAIL`` flit
carries no data. The sender sends it with ``payload`` and ``poison`` at zero,
and the receiver ignores both, so a poison bit on the ``DTAIL`` of an
uncached packet is neither delivered nor logged.

.. list-table:: Fabric packets
   :header-rows: 1
   :widths: 14 7 7 8 64

   * - Packet
     - Code
     - Net
     - Data
     - Use
   * - RdShared
     - 0
     - REQ
     - no
     - Read for sharing, to the home.
   * - RdOwn
     - 1
     - REQ
     - no
     - Read for ownership, to the home.
   * - Upgrade
     - 2
     - REQ
     - no
     - Ownership of a line the requester holds in S, to the home.
   * - PutM
     - 3
     - REQ
     - yes
     - Writeback of a modified line, to the home. ``req_txn`` names the
       writeback or recall entry.
   * - UcRd
     - 4
     - REQ
     - no
     - Uncached read, to the target node.
   * - UcWr
     - 5
     - REQ
     - yes
     - Uncached write, to the target node.
   * - IntMsg
     - 6
     - REQ
     - no
     - Interrupt message, to the target node.
   * - FwdRdShared
     - 8
     - FWD
     - no
     - To the owner: send DataS to the requester and HomeData to the home,
       keep S.
   * - FwdRdOwn
     - 9
     - FWD
     - no
     - To the owner: send DataM to the requester, keep nothing. With
       ``to_home`` set the data goes to the home as HomeData.
   * - Inv
     - 10
     - FWD
     - no
     - To a sharer: drop the line and send InvAck to the requester, or to the
       home with ``to_home`` set.
   * - DataS
     - 16
     - RSP
     - yes
     - Data granted in S.
   * - DataM
     - 17
     - RSP
     - yes
     - Data granted in M, with ``ack_cnt``.
   * - GrantM
     - 18
     - RSP
     - no
     - Ownership without data, with ``ack_cnt``.
   * - InvAck
     - 19
     - RSP
     - no
     - Invalidation done.
   * - WbAck
     - 20
     - RSP
     - no
     - PutM done, with the ``stale`` flag.
   * - HomeData
     - 21
     - RSP
     - yes
     - The line sent to its home by the owner.
   * - UcData
     - 22
     - RSP
     - yes
     - Uncached read data.
   * - UcAck
     - 23
     - RSP
     - no
     - Uncached write or interrupt message done.
   * - ErrRsp
     - 24
     - RSP
     - no
     - The request was refused or hit an unknown directory lookup.
   * - UcErr
     - 25
     - RSP
     - no
     - An uncached request or interrupt message was refused by the target.

Codes not listed are reserved and are never sent. REQ packets can wait on
anything. FWD packets wait only on socket snoop answers and RSP credits,
never on REQ. RSP packets are always sunk, because their buffer was reserved
before the request was sent.

CRC-32C
~~~~~~~

Every flit, idle flits included, carries a CRC-32C in ``crc``. The CRC uses
the polynomial 0x1EDC6F41 in reflected form (0x82F63B78), an initial value of
0xFFFFFFFF and a final XOR of 0xFFFFFFFF, and the result bit *i* is placed in
``crc`` bit *i*. It covers the 400 flit bits other than ``crc``, in this
order: flit bits 0 to 255, then flit bits 288 to 431, each taken least
significant bit first. This equals the standard CRC-32C over 50 bytes of the
vector {flit[431:288], flit[255:0]}, where byte *k* is vector bits 8k+7 to
8k.

.. list-table:: CRC check values
   :header-rows: 1

   * - Input
     - CRC
   * - ASCII ``123456789``
     - 0xE3069283
   * - 400-bit vector of zeros
     - 0x9F5B8D62

Sequence numbers, acks and replay
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The link layer works per port and per flit. ``CTRL``, ``DHEAD`` and
``DTAIL`` flits are sequenced. Idle flits are not sequenced and never stored
for replay, but they carry acks and credits. Once enabled, a port sends a
flit in every cycle: a sequenced flit when one is ready and its credits
allow, an idle flit otherwise. The link partner must do the same, so every
cumulative field is refreshed in every cycle.

The transmitter numbers sequenced flits from 0 after reset, modulo 256, and
keeps each one in its replay buffer until it is acked. The replay buffer
holds ``FAB_REPLAY_DEPTH`` flits, and the transmitter sends no new sequenced
flit while it is full.

The receiver checks the CRC and then the sequence number.

.. list-table:: Receiver decisions
   :header-rows: 1
   :widths: 35 65

   * - Flit received
     - Action
   * - Bad CRC
     - Dropped entirely, ack, nak and credits included. An error episode
       starts unless one is open. The error is logged.
   * - Good CRC, idle
     - ``ack``, ``nak`` and ``credit`` are used.
   * - Good CRC, expected sequence number
     - Accepted. The episode, if open, ends.
   * - Good CRC, sequence number ahead of the expected one (a gap)
     - Dropped. ``ack``, ``nak`` and ``credit`` are used. An error episode
       starts unless one is open.
   * - Good CRC, sequence number behind the expected one (a duplicate)
     - Dropped without an error. ``ack``, ``nak`` and ``credit`` are used.

Ahead and behind are decided modulo 256 over a window of 128. The ``ack``
field always carries the sequence number of the last flit accepted in order,
255 before the first. The receiver sets ``nak`` in exactly one flit per error
episode, the first one it sends after the episode starts.

On a nak the transmitter rewinds to ``ack`` + 1 and sends every stored flit
again in order before any new one. If the ack has not advanced for
``LINK_CTRL.TIMEOUT`` cycles while flits are stored, the transmitter replays
from its oldest stored flit. This covers a nak that was lost to a CRC error.
A ``TIMEOUT`` written below the cycles already waited starts a replay at
once.
A replayed flit carries the current ``ack``, ``nak`` and credit counts and a
CRC computed afresh. A flit that is acked while the replay runs can still be
sent again, and the receiver drops it as a duplicate. While the ack stays
stalled the timer starts a new replay every ``LINK_CTRL.TIMEOUT`` cycles.
Each replay, by nak or by timer, increments a replay count, which is cleared
whenever the ack advances. When the count reaches ``LINK_CTRL.LIMIT`` the
link has failed, and a ``LIMIT`` written at or below the count fails the link
at the next replay. The port logs a fatal link error and sets
``LINK_STATUS.FAILED``, which stays set until reset. The port goes on
sending and replaying, because the block has no second path for the traffic.
A nak or an ack outside the window of stored flits is ignored. A nak while
no flit is stored is ignored and is no replay.

Fabric credits
~~~~~~~~~~~~~~

Credits count receive buffers of one flit, per virtual network and per port.
Each ``credit`` field holds a cumulative count modulo 256: the initial offer
plus every buffer freed since reset. The transmitter may send a sequenced
flit on a network while the latest count it has received, minus the flits it
has sent on that network, modulo 256, is above zero. It takes both credits
before it sends a ``DHEAD``. A credit is taken on the first send of a flit
only, never on a replay, and a dropped flit frees no buffer.

The controller's initial offer per port is given in "Constants". The FWD
count starts at its offer. The REQ and RSP counts start at 0, because the
controller offers credit on a network that carries data only while a pool
buffer is allocated for every data packet the open credits allow. A data
packet takes two credits, so the open credits of a network need half their
number, rounded up, in buffers. Each port holds ``LB_ENTRIES`` / 32 such
buffers, shared by REQ and RSP, and neither network takes more than all but
one of them. The REQ count also rises only as the packet
layer gathers the reservations that requests with data (PutM, UcWr) need,
and those for PutM are gathered only while few received PutMs wait at the
home tracker.
You must therefore not expect the whole REQ or RSP offer in the first flits,
and you will see fewer open credits than the offer whenever the port's
buffers are short. Every flit sent on a credit is accepted and every data
packet is written into the pool. The switch may offer at most 127 per
network.

After a reset of the controller alone the partner keeps its counts, so the
first count the controller receives on a network can be anywhere from 0 to
255 ahead of its own sent count of 0. The controller takes that difference
modulo 256 like any other and sends while it is large enough. The flits it
sends carry sequence numbers from 0 again, and the partner drops them as a
gap or a duplicate, so they take no buffer there. Their replays bring the
link to ``LINK_STATUS.FAILED`` as given in "Reset and start-up". The two ends
count credits in agreement again only after both are reset.

Routing
~~~~~~~

The ``ROUTE`` register of each destination node selects port 0, port 1 or
both. With both, a packet goes to port 0 when the XOR of all 40 bits of its
line address (``addr`` bits 45 to 6) is 0, and to port 1 otherwise. The
switch and the two paths through it keep no order between packets, even
within one virtual network. The protocol never relies on point-to-point
order. The controller never sends a packet whose ``dst`` is its own node
number.

Coherence messages
------------------

The per-state rules are given in "Protocol state tables". This section
gives the rules that a fabric-side agent must follow at the ports.

The home serializes each local line. It answers RdShared with DataS,
RdOwn with DataM, and forwards to the owner when the line is GONE. It sends
GrantM for an Upgrade only when an exact sharer pointer names the requester.
In pair-vector mode, or when no pointer names it, the Upgrade gets DataM.
DataM and GrantM carry the number of Invs sent, and the requester completes
when it has the data or grant and that many InvAcks, which can arrive in any
order.

For a read for ownership of a FRESH line, the home sends the Invs together
with the DataM or GrantM, after its socket has completed the controller's
own request for the line. A socket snoop that the home serves in the
meantime can invalidate sharers with the home as the ack target, and the
Invs and the ack count are computed from the state that the snoop leaves. A
fabric-side agent therefore never sees an Inv of a read for ownership before
the home has had its socket's completion, and it may see a smaller ack count
than the sharer list had when the request arrived.

Invalidation in pair-vector mode goes to both nodes of every marked pair,
except the home's own node number, the requester and node numbers at or above
``NODE.NODE_COUNT``. The ack count equals the number of Invs sent. The same
rule holds for the back-invalidation of an evicted directory entry, whose
acks go to the home.

A node that receives an Inv for a line it does not hold acks it at once. A
node with a read entry for the line that has not yet sent its last deferred
response acks the Inv at once, whether or not the grant has arrived. Every
deferred response that the entry sends after the Inv grants I, and no read
merges into the entry from then on. A forward that reaches a node before
the node's own grant waits until the node has sent its deferred response
and received the CompAck, and is then served.

A PutM from the owner is written to the home's socket and answered with
WbAck. A PutM from a node that is not the owner is answered with WbAck with
``stale`` set and the data is dropped. A PutM whose lookup is unknown is
answered with ErrRsp, and the writer drops the data and frees its entry as
on a WbAck. A stale WbAck means that a forward was
or will be sent to that node, so the node keeps the data until it has served
that forward. A new request of the node for the same line is not sent until
the WbAck has arrived and, after a stale WbAck, the forward has been served.

Directory sets
~~~~~~~~~~~~~~

The set of a line in the export directory is given by the low
log2(``EXD_SETS``) bits of its line address, which are physical address
bits 6 upward. The remote-line directory uses the low log2(``RLD_SETS``)
bits the same way. The directory bank is given by the low
log2(``DIR_BANKS``) bits of the set. Lines whose addresses differ only above
the set index bits therefore share a set, and a seventeenth such line that
a directory must hold evicts one of the others.

Uncached access and interrupt messages
--------------------------------------

The socket reaches the registers and the interrupt controller of other nodes
through UcRd, UcWr and IntMsg. The controller of the source node sends each
operation as a fabric packet to the node that the address map names for its
address (the target). The controller of the target performs it on its own
socket and answers with UcData or UcAck. Operations to one destination are
performed one at a time in socket order, and operations to different
destinations proceed in parallel.

UcRd and UcWr address an aligned 8-byte word (address bits 2:0 are zero), and
``info`` bit i selects byte i of the word. Their data is one beat with the
eight bytes in bits 63:0. An IntMsg carries its vector in ``info`` and has
no data.

Source node
~~~~~~~~~~~

The link agent checks each operation against the address map as given in
"Errors and poison". UcRd and UcWr must fall in an uncached range, and an
IntMsg may fall in any range. An accepted operation enters the uncached
queue of the source, and the socket sees the answers below.

.. list-table:: Answers to the socket at the source
   :header-rows: 1
   :widths: 16 84

   * - Request
     - Answer
   * - UcRd
     - Defer, then one ``CMP`` beat with state I when UcData arrives. The
       beat is poisoned if the UcData was poisoned.
   * - UcWr
     - Cmp with state I as soon as the write is queued. This is a posted
       write, so the Cmp does not wait for the target.
   * - IntMsg
     - Cmp with state I as soon as the message is queued.

Per destination node, the source sends the next operation only after the
previous one has been answered or has timed out. A UcWr followed by a UcRd of
the same remote register therefore returns the written value, because the
UcRd leaves only after the UcAck of the write, and the target sends that
UcAck only after its socket has completed the write. The socket sees the Cmp
of the write at once, and the Defer and data of the read later. The same
holds for an IntMsg and the operations before and after it.

The source sends a UcRd only once it holds a pool buffer reservation for the
UcData, and it holds at most two such reservations at once. Read
reservations are kept apart from the buffers of queued writes (see
"Architecture", Line buffer pool), so a read never waits for the writes
queued behind it. Further reads
wait in the queue, and operations to other destinations can pass them. The
queue holds eight operations, queued or sent, as many as the controller has
request buffers. Each keeps its REQ credit while it is in the queue (see
"Link credits"), so the socket never has more operations in the queue and in
the link agent together than there are request buffers. The queue therefore
always has room for the operation at the head of the link agent's dispatch,
dispatch never waits for it, and a UcWr or IntMsg gets its Cmp within
``SL_FIRST_RSP_BOUND``. Note that operations waiting for a slow or silent
destination leave the socket fewer REQ credits for its other requests.

There is no order between uncached operations and coherent requests, even
to the same address.

Target node
~~~~~~~~~~~

The target checks each request against its own address map. It performs the
request when the address is homed on the target, the range's firewall admits
the sending node, and a UcRd or UcWr falls in an uncached range. Otherwise it
answers UcErr and logs a ``DECODE`` error (see "Errors").

The target issues the operations of each source to its socket in the order
in which they arrived, with the address and ``info`` of the fabric request.
The order between sources is free. A UcWr carries
its beat, poisoned if the fabric packet was poisoned. The target has at most
eight operations outstanding on its socket, and at most one UcRd. A request
that finds no free entry waits in the packet layer, which can hold back REQ
packets. The socket answers as given in "Requests and completions", and the
target then answers the source.

.. list-table:: Target answers
   :header-rows: 1
   :widths: 22 78

   * - Socket answer
     - Fabric answer
   * - ``CMP`` beat of a UcRd
     - UcData with the beat, poisoned if the beat was poisoned.
   * - Cmp of a UcWr or IntMsg
     - UcAck.

The ``error`` flag of the socket's answer is not passed on. A socket reports
a failed read with a poisoned beat. An IntMsg reaches the target's socket as
IntMsg with the address and vector that the source's socket sent. The
socket link does not name the source node.

Packets
~~~~~~~

Every uncached packet has ``home_txn``, ``to_home``, ``ack_cnt`` and
``stale`` at zero.

.. list-table:: Header fields of uncached packets
   :header-rows: 1
   :widths: 20 40 40

   * - Field
     - UcRd, UcWr, IntMsg
     - UcData, UcAck, UcErr
   * - ``dst``
     - Target node.
     - Source node.
   * - ``src``
     - Source node.
     - Target node.
   * - ``req_node``
     - Source node.
     - Copied from the request.
   * - ``req_txn``
     - Source queue entry, 0 to 7.
     - Copied from the request.
   * - ``addr``
     - Address of the socket's request.
     - Copied from the request.
   * - ``info``
     - Byte enables or vector.
     - Zero.

UcWr and UcData carry their beat as given in "Packets and virtual
networks". A switch routes these packets
like any other, so the address hash of "Routing" can send the operations of
one source to one target over both ports. The order rule at the source does
not depend on the path.

Timeout
~~~~~~~

Each sent operation has a timer, which starts when its packet is handed to
the packet layer and counts every cycle. When it reaches
``UC_TIMEOUT.CYCLES`` before the answer arrives, the operation times out and
a ``TIMEOUT`` error is logged with the operation's address. An operation
times out against the ``UC_TIMEOUT`` value of the cycle in which it was
sent. A UcRd that times
out is completed with one ``CMP`` beat with ``error`` and ``poison`` set and
state I. A UcWr or IntMsg has already been completed, so nothing more is sent
to the socket. With no other uncached operation to that destination ahead of
it and fabric credit available, the completion of a timed-out UcRd reaches
the socket at least ``UC_TIMEOUT.CYCLES`` and at most
``UC_TIMEOUT.CYCLES`` + 64 cycles after the flit that carried the request.

After a timeout the destination counts as silent until the late answer of
the timed-out operation arrives. That answer is dropped. While a destination
is silent, each later operation to it is not sent but completed at once as
if it had timed out, and each is logged as ``TIMEOUT``. So a node that never
answers costs one timeout, and a node that answers late is used again once
its answer has arrived.

A value of 0 turns the timeout off. Operations to a node that does not
answer then never complete and keep their REQ credits, so eight of them
leave the socket with no REQ credit until reset.

Errors
~~~~~~

.. list-table:: Uncached errors
   :header-rows: 1
   :widths: 26 40 34

   * - Error
     - The socket at the source gets
     - Logged
   * - Refused by the source's map
     - The refused-request completion of "Requests and completions" (UcRd:
       one beat with ``error`` and ``poison``; UcWr, IntMsg: Cmp with
       ``error``).
     - ``DECODE`` at the source.
   * - Refused by the target's map (UcErr)
     - UcRd: one beat with ``error`` and ``poison``. UcWr, IntMsg: nothing
       more, the Cmp has been sent.
     - ``DECODE`` at the target, with bit 16 of ``DETAIL`` set and the
       source node in bits 12:8.
   * - Timeout, or a silent destination
     - As for UcErr.
     - ``TIMEOUT`` at the source.
   * - Poisoned data
     - The data poisoned, no ``error``.
     - ``POISON`` at each node that receives the beat, as for lines.

Errors and poison
-----------------

Data carries a poison bit per beat through the socket link, the pool and the
fabric. Poisoned data is delivered poisoned, never dropped or cleaned. Every
line received poisoned from the socket or a fabric port is logged.

Poison follows the line on every path, beat by beat:

* A socket writeback, or a socket snoop answer with data, that carries a
  poisoned beat reaches the home socket as a ``WR`` beat with ``poison`` set,
  through the home's WbMtoI or WbMtoS.
* Home memory data with a poisoned beat reaches the requesting socket as a
  ``CMP`` beat with ``poison`` set, whether the home sends it or the owner
  sends it directly in a three-hop transfer.
* A data beat that the controller receives from its socket with ``error``
  set is treated as poisoned.

A line is logged once per arrival at each controller that receives it, so a
poisoned line that crosses the fabric is logged at the sending and at the
receiving node. The log holds the line's address.

.. list-table:: Error classes
   :header-rows: 1
   :widths: 6 16 78

   * - Class
     - Name
     - Logged when
   * - 0
     - ``DIR_CE``
     - A directory way had a correctable error. It is corrected and written
       back clean.
   * - 1
     - ``DIR_UE``
     - A directory way had an uncorrectable error. The way is not used again
       until reset.
   * - 2
     - ``LINK_CRC``
     - A flit was dropped for a bad CRC, or a gap in the sequence numbers
       started an error episode.
   * - 3
     - ``LINK_FATAL``
     - A port reached its replay limit.
   * - 4
     - ``DECODE``
     - A request was refused by the address map.
   * - 5
     - ``POISON``
     - A poisoned line was received.
   * - 6
     - ``TIMEOUT``
     - A request entry was active for ``REQ_COMPLETION_BOUND`` cycles, or an
       uncached operation timed out (see "Uncached access and interrupt
       messages").

A socket request is refused when its address matches no range, matches a
range homed on this node, matches a range whose firewall excludes this node,
or is coherent in an uncached range or uncached in a coherent range. A
coherent fabric request is refused at the home when its address is not homed there or
its range's firewall excludes the sending node. The home answers a refused
fabric request with ErrRsp, and the requester completes its socket request
with an error in the form given for refused requests, after its Defer.
A PutM that gets ErrRsp ends as if acked and its data is dropped, so the
socket's next request for the line is sent to the home.
Uncached requests at the target are checked as given in "Uncached access and
interrupt messages".

A miss in a directory set that holds a way with an uncorrectable error is
unknown, because the way's tag is lost. At the home, a request that gets an
unknown lookup is answered with ErrRsp and the line is never granted. A socket
snoop that gets an unknown lookup is answered with RspI and ``error`` set.
Such an answer tells the socket that other nodes
may still hold the line, because the controller cannot tell which ones, so
the socket must treat the line as failed. Only RspI carries the flag. At
the requester, a forward or Inv that gets an unknown lookup snoops the socket
as for a hit, and a socket request treats it as a miss, so an Upgrade is sent
as RdOwn.

Registers
---------

The APB slave answers every transfer with one wait state: ``pready`` rises in
the second cycle of the access phase, together with ``prdata``. A transfer to
an offset outside the map below, or not aligned to a word, completes with
``pslverr`` high, reads 0 and changes nothing. Unused words inside a
register array read 0 and ignore writes without an error. Reserved bits read
0 and ignore writes. A write to a register other than RC changes only the
bytes whose ``pstrb`` bit is set.

You program ``NODE``, ``ROUTE`` and ``AMAP`` before you set ``CTRL.ENABLE``
and leave them unchanged afterwards, because changing a node number, a route
or the home of a line under traffic breaks coherence. A lookup in the cycle
of a register write sees either the old or the new value.

.. list-table:: Access types
   :header-rows: 1
   :widths: 12 88

   * - Type
     - Behavior
   * - RO
     - Read only, writes are ignored.
   * - RW
     - Read and write.
   * - W1C
     - Writing 1 clears the bit.
   * - W1S
     - Writing 1 sets the bit, writing 0 has no effect.
   * - RC
     - Read only. Any write, whatever its ``pstrb``, clears the register to
       0, and events of the same cycle are counted after the clear.

.. list-table:: Register map
   :header-rows: 1
   :widths: 20 24 56

   * - Offset
     - Name
     - Contents
   * - 0x000
     - ``ID``
     - Block identity.
   * - 0x004
     - ``CTRL``
     - Enable.
   * - 0x008
     - ``NODE``
     - Node number and node count.
   * - 0x00C
     - ``STATUS``
     - Sweep, enable and link status.
   * - 0x010
     - ``ERR_STATUS``
     - One bit per error class.
   * - 0x014
     - ``ERR_ENABLE``
     - Interrupt enable per error class.
   * - 0x018
     - ``ERR_INJECT``
     - Directory ECC error injection.
   * - 0x020
     - ``LINK_CTRL``
     - Replay timer and replay limit.
   * - 0x024
     - ``LINK_STATUS``
     - Per-port link state.
   * - 0x028
     - ``UC_TIMEOUT``
     - Timeout of uncached operations.
   * - 0x040 + 4n
     - ``EVENT[n]``, n = 0 to 3
     - Event counters.
   * - 0x100 + 16c
     - ``ERR_LOG[c]``, c = 0 to 7
     - Error log of class c, four words.
   * - 0x200 + 4n
     - ``ROUTE[n]``, n = 0 to 31
     - Port selection for destination node n.
   * - 0x400 + 32r
     - ``AMAP[r]``, r = 0 to 31
     - Address map range r, six words used of eight.

.. list-table:: Register fields
   :header-rows: 1
   :widths: 22 16 9 15 38

   * - Register
     - Field
     - Bits
     - Access, reset
     - Meaning
   * - ``ID``
     - ``ID``
     - 31:0
     - RO, 0x424E0100
     - Block code 0x424E, version 1.0.
   * - ``CTRL``
     - ``ENABLE``
     - 0
     - W1S, 0
     - Starts traffic. Only reset clears it.
   * - ``NODE``
     - ``NODE_ID``
     - 4:0
     - RW, 0
     - This node's number.
   * - ``NODE``
     - ``NODE_COUNT``
     - 13:8
     - RW, 32
     - Number of nodes in the machine, 4 to 32.
   * - ``STATUS``
     - ``SWEEP_DONE``
     - 0
     - RO, 0
     - Both directory sweeps are done.
   * - ``STATUS``
     - ``ENABLED``
     - 1
     - RO, 0
     - ``ENABLE`` is set and the sweeps are done. The ports are running.
   * - ``STATUS``
     - ``LINK0_UP``
     - 2
     - RO, 0
     - Same as ``LINK_STATUS.UP`` of port 0.
   * - ``STATUS``
     - ``LINK1_UP``
     - 3
     - RO, 0
     - Same as ``LINK_STATUS.UP`` of port 1.
   * - ``ERR_STATUS``
     - ``CLASS``
     - 7:0
     - W1C, 0
     - Bit c is set when an error of class c is logged. Class 7 is never
       logged.
   * - ``ERR_ENABLE``
     - ``CLASS``
     - 7:0
     - RW, 0
     - Bit c lets class c raise ``irq_err``.
   * - ``ERR_INJECT``
     - ``EXD``
     - 0
     - RW, 0
     - Arms an injection into the export directory. Cleared by hardware
       when applied.
   * - ``ERR_INJECT``
     - ``RLD``
     - 1
     - RW, 0
     - Arms an injection into the remote-line directory. Cleared by
       hardware when applied.
   * - ``ERR_INJECT``
     - ``DOUBLE``
     - 2
     - RW, 0
     - Inject two bit errors (uncorrectable) instead of one. Cleared by
       hardware once no injection is armed.
   * - ``LINK_CTRL``
     - ``TIMEOUT``
     - 11:0
     - RW, 1024
     - Replay timer in cycles. 0 turns the timer off.
   * - ``LINK_CTRL``
     - ``LIMIT``
     - 23:16
     - RW, 16
     - Replays without the ack advancing that fail the link. 0 means the
       link never fails.
   * - ``LINK_STATUS``
     - ``UP``
     - 8p
     - RO, 0
     - Port p is running, has received a flit with a good CRC since reset,
       and has not failed.
   * - ``LINK_STATUS``
     - ``FAILED``
     - 8p+1
     - RO, 0
     - Port p has reached its replay limit. Stays set until reset.
   * - ``UC_TIMEOUT``
     - ``CYCLES``
     - 14:0
     - RW, 8192
     - Cycles an uncached operation waits for its answer. 0 turns the
       timeout off.
   * - ``EVENT[n]``
     - ``COUNT``
     - 31:0
     - RC, 0
     - Event count, saturating at 0xFFFFFFFF. n = 0 counts RdShared, RdOwn
       and Upgrade packets sent, 1 coherent requests (PutM included) taken
       by the home, 2 export directory evictions, and 3 replays started, by
       nak or by timer.
   * - ``ERR_LOG[c]`` + 0x0
     - ``ADDR_LO``
     - 31:0
     - RO, 0
     - Address bits 31:0 of the first logged error.
   * - ``ERR_LOG[c]`` + 0x4
     - ``ADDR_HI``
     - 13:0
     - RO, 0
     - Address bits 45:32 of the first logged error.
   * - ``ERR_LOG[c]`` + 0x8
     - ``COUNT``
     - 31:0
     - RC, 0
     - Number of errors of the class, saturating at 0xFFFFFFFF.
   * - ``ERR_LOG[c]`` + 0xC
     - ``DETAIL``
     - 31:0
     - RO, 0
     - Detail of the first logged error, see below.
   * - ``ROUTE[n]``
     - ``PORT``
     - 1:0
     - RW, 0
     - 0 port 0, 1 port 1, 2 both by address hash. 3 is reserved and must not
       be written.
   * - ``AMAP[r]`` + 0x00
     - ``BASE``
     - 25:0
     - RW, 0
     - Address bits 45:20 of the first 1 MiB granule of the range.
   * - ``AMAP[r]`` + 0x04
     - ``LIMIT``
     - 25:0
     - RW, 0
     - Address bits 45:20 of the last 1 MiB granule of the range.
   * - ``AMAP[r]`` + 0x08
     - ``VALID``
     - 0
     - RW, 0
     - The range is in use.
   * - ``AMAP[r]`` + 0x08
     - ``UNCACHED``
     - 1
     - RW, 0
     - The range is uncached (MMIO and interrupt messages).
   * - ``AMAP[r]`` + 0x08
     - ``WAYS_LOG2``
     - 5:4
     - RW, 0
     - The range is interleaved over 2\ :sup:`WAYS_LOG2` nodes.
   * - ``AMAP[r]`` + 0x08
     - ``SHIFT``
     - 11:8
     - RW, 0
     - Interleave granule of 2\ :sup:`6+SHIFT` bytes.
   * - ``AMAP[r]`` + 0x0C
     - ``NODES_LO``
     - 29:0
     - RW, 0
     - Interleave nodes 0 to 5, node i in bits 5i+4 to 5i.
   * - ``AMAP[r]`` + 0x10
     - ``NODES_HI``
     - 9:0
     - RW, 0
     - Interleave nodes 6 and 7, node 6 in bits 4:0 and node 7 in bits 9:5.
   * - ``AMAP[r]`` + 0x14
     - ``FIREWALL``
     - 31:0
     - RW, 0
     - Bit n lets node n access the range.

An address matches range r when ``VALID`` is set and its bits 45 to 20 lie
between ``BASE`` and ``LIMIT``, both inclusive. Its home node is interleave
node (address >> (6 + ``SHIFT``)) modulo 2\ :sup:`WAYS_LOG2`. If several
ranges match, the lowest-numbered one is used. A range with ``FIREWALL`` at 0
refuses every node, so you must set the firewall of every range you use.

``irq_err`` is high from the cycle after any bit of ``ERR_STATUS`` is set
together with its bit in ``ERR_ENABLE``, until that is no longer so.

An error log captures the address and detail of the first error of its class
while the class's ``ERR_STATUS`` bit is 0. Clearing that bit arms the capture
again. ``COUNT`` counts every error of the class. Link errors have no address
and log 0.

.. list-table:: Error log detail
   :header-rows: 1
   :widths: 22 78

   * - Class
     - ``DETAIL`` fields
   * - ``DIR_CE``, ``DIR_UE``
     - {16-bit way mask, 16-bit set}: the set number in bits 15:0, and in
       bits 31:16 one bit per way in which the access found an error of the
       class. One access gives at most one report per class. A correctable
       error logs the address of a corrected line. An uncorrectable error has
       lost its tag, so its address holds only the set number in the set
       index bits.
   * - ``LINK_CRC``, ``LINK_FATAL``
     - Port in bit 0. Bit 1 is 0 for ``LINK_CRC`` and 1 for
       ``LINK_FATAL``.
   * - ``DECODE``
     - Address map status in bits 1:0 (1 no range, 2 firewall, 3 homed on
       this node), wrong access kind in bit 2, requesting node in bits 12:8
       (this node for a socket request), bit 16 set for a fabric request.
       For a request that fails several checks, bits 1:0 give the first
       failing check in the order no range, firewall, homed on this node,
       and bit 2 is set only for a request that the map admits.
   * - ``POISON``
     - Bit 0 set when the line came from a fabric port. Bit 1 set when a
       forward found no data at this node, neither in the socket nor in a
       writeback, and was answered with ErrRsp. Such a line is logged in
       this class with its address, because its data is lost.
   * - ``TIMEOUT``
     - Request entry number in bits 7:0. For an uncached operation, bit 8 is
       set and bits 4:0 hold the destination node.

An injection is armed when ``ERR_INJECT.EXD`` or ``ERR_INJECT.RLD`` rises
from 0 to 1. ``DOUBLE`` is taken in the same cycle, so you write it together
with the directory bit. Writing 1 to a bit that is already 1 arms nothing.
The injection is applied to the next row write of that directory after the
rising edge (the clearing sweep does not count). If several banks write a
row in that cycle, the lowest-numbered bank is used. The way that the write
targets (the hit way or the allocated way, and way 0 for a write that only
scrubs) is stored with bit 0 of its code word inverted, or bits 0 and 1 with
``DOUBLE``. The directory bit is then cleared by hardware. A later access to
the row finds a correctable or an uncorrectable error in that way.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Several socket reads of one remote line
     - Merged into one request entry and completed from one grant. The order
       of their deferred responses is free.
   * - A socket read issued after the line's entry took an Inv
     - Not merged. It waits and is sent as a new request after the entry
       finishes.
   * - A socket request for a line with a writeback or recall entry
     - Waits until the WbAck and, after a stale WbAck, until the forward is
       served.
   * - A forward that arrives before the node's grant
     - Served after the entry's last deferred response and its CompAck.
   * - An Inv that arrives before the grant or before the deferred response
     - Acked at once. Every later deferred response of the entry grants I.
   * - An Inv for a line the node does not hold
     - Acked at once without a snoop, unless the lookup is unknown.
   * - A snoop that meets an outstanding request for the same line
     - The snoop is served first (link rule 1).
   * - An Inv or recall that meets the socket's Evict of the line
     - The socket answers RspI, the controller acks the Inv or ends the
       recall, and the Evict is completed with Cmp.
   * - An Inv that meets the socket's Upgrade of the line
     - The socket answers RspI and loses its copy. The Upgrade is completed
       with two ``CMP`` beats in M, never with Cmp alone.
   * - A snoop that meets a writeback of the same line
     - Answered with data while the writeback is outstanding. The receiver
       applies the writeback while it records the writer as owner, and
       completes it without effect only after a data answer (link rules 2
       to 5).
   * - A writeback whose completion overtakes the receiver's snoop
     - The snoop is answered without data, and the applied writeback holds
       the line. At a requesting node the controller serves the forward or
       the recall from the WbMtoI's data.
   * - A socket request or Evict for a remote line that overtakes the
       socket's own answer to a controller snoop of the line
     - Accepted. An Evict removes the line, and the snoop answer does not
       put it back. An Upgrade is sent to the home as RdOwn and completed
       with two ``CMP`` beats.
   * - A socket snoop at the home while the line's active entry waits on the
       socket
     - Served at once from the state the entry holds. The entry continues
       from the updated state, so an Upgrade whose requester lost its copy
       gets DataM.
   * - A socket snoop at the home while the line's active entry waits on the
       fabric
     - Waits. The entry hands it the line before any socket write of its
       own for the line and drops that write.
   * - A socket snoop at the home while the line's writeback to the socket
       is outstanding
     - Answered after the writeback's completion, from the state the
       writeback left and without data.
   * - Fabric requests of several nodes for one local line
     - Served one at a time in the order the home's tracker takes them. The
       order between nodes is free.
   * - A local upgrade and a remote RdOwn for one line at the same time
     - Either order is possible. Each is completed with the data of the
       other's write if that one was served first.
   * - A PutM from a node that is no longer the owner
     - WbAck with ``stale`` set. The data is dropped.
   * - A directory eviction that crosses an Upgrade from an invalidated node
     - The Upgrade waits behind the eviction and then gets DataM.
   * - Two requests for lines in one directory set
     - Both complete. Their order in the bank is free.
   * - Uncached operations to one destination
     - Performed in socket order, one at a time.
   * - Uncached operations to different destinations
     - Order free.
   * - A UcWr followed by a UcRd of the same remote register
     - The read returns the written value, unless the write timed out or
       was refused.
   * - Uncached operations of several nodes at one target
     - The target issues the operations of each source in the order in
       which they arrived. The order between sources is free.
   * - An answer that arrives as its operation times out
     - Either outcome. The socket gets exactly one completion.
   * - Uncached operations and coherent requests
     - Order free.
   * - Packets to one node on the two ports
     - Order free.
   * - An error of a class in the cycle its ``ERR_STATUS`` bit is cleared
     - The bit stays set, and the error's address and detail are captured.
   * - Several errors of one class in one cycle
     - ``COUNT`` adds all of them. Which one's address is captured is free.
   * - A write to ``EVENT[n]`` or ``COUNT`` in the cycle of an increment
     - The register is cleared and then counts that cycle's events.
   * - An injection armed in the cycle of a directory write
     - Applied to that write or the next one. Which one is free.

Constants
---------

.. list-table::
   :header-rows: 1
   :widths: 34 14 52

   * - Constant
     - Value
     - Meaning
   * - ``SL_FIRST_RSP_BOUND``
     - 64
     - Cycles to the first response of a request or to the answer of a
       controller snoop.
   * - ``REQ_COMPLETION_BOUND``
     - 32768
     - Cycles to the completion of a socket request.
   * - ``FAB_DELIVERY_BOUND``
     - 1024
     - Fabric delivery time under which the completion bound holds.
   * - Controller credits, socket REQ
     - 4
     - Most REQ credits the socket holds unused (see "Link credits"). The
       controller has 8 request buffers.
   * - Controller credits, socket SNP
     - 4
     - Initial offer to the socket, and the most snoops open at the
       controller (see "Link credits").
   * - Controller credits, socket RSP
     - 8
     - Initial offer to the socket.
   * - Controller credits, socket DAT
     - 8
     - Initial offer to the socket, in beats.
   * - Controller credits, fabric REQ
     - 8
     - Receive buffers per port, in flits. The count starts at 0, and the
       open credits are also bounded by the held pool buffers (see "Fabric
       credits").
   * - Controller credits, fabric FWD
     - 16
     - Initial offer per port, in flits.
   * - Controller credits, fabric RSP
     - 32
     - Receive buffers per port, in flits. The count starts at 0, and the
       open credits are also bounded by the held pool buffers (see "Fabric
       credits").
   * - ``FAB_REPLAY_DEPTH``
     - 32
     - Sequenced flits stored per port.
