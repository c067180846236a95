Protocol state tables
=====================

The coherence protocol between the socket, its controller and the other
nodes is given here state by state. The RTL of the HT, EXD, RRT, RLD and ISE
implements these tables, and the reference model checks against them. Two
Murphi models in ``model/`` check the tables with rumur before the RTL relies
on them: a message model of the whole protocol and a cycle-by-cycle model of
the home tracker with one export directory bank.

Message names follow "Interface". A line is local at its home node and
remote everywhere else. In the tables, R is the requester, O the recorded
owner and S the set of listed sharers.

Home tracker
------------

The HT serializes each local line in one active entry, which holds the
line's directory state while the line is busy. A request for a busy line is
linked behind the active entry. The entry is freed once it has sent
everything it must send and received every answer addressed to itself. The
invalidations of a read for ownership are sent together with the grant,
after the socket has completed the controller's own request, so that a
socket snoop served in the meantime can still change the state they are
computed from.

.. list-table:: Remote requests at the home
   :header-rows: 1
   :widths: 16 28 28 28

   * - State
     - RdShared from R
     - RdOwn from R
     - Upgrade from R
   * - HOME
     - Allocate a way. RdShared to the socket. On its completion, CompAck,
       DataS to R, FRESH{R}.
     - Allocate a way. RdOwn to the socket. On its completion, CompAck,
       DataM to R with no acks, GONE(R).
     - As RdOwn, because R is not listed.
   * - FRESH(S)
     - RdShared to the socket. On its completion, DataS to R, add R.
     - RdOwn to the socket. On its completion, Inv to every member of S
       other than R with R as the ack target, DataM to R with that count,
       GONE(R).
     - As RdOwn, except that GrantM replaces DataM when an exact pointer
       names R.
   * - GONE(O)
     - FwdRdShared to O naming R. Wait for the line from O, then WbMtoS to
       the socket and FRESH{O, R}. Done on the socket's completion.
     - FwdRdOwn to O naming R, GONE(R). Done at once.
     - As RdOwn.

A request from the recorded owner of a GONE line never reaches the home,
because the requester holds every new request for a line until its own PutM
has been acked. The home treats one as an error.

.. list-table:: Writebacks and evictions at the home
   :header-rows: 1
   :widths: 24 76

   * - Event
     - Action
   * - PutM from O in GONE(O)
     - HOME, free the way, WbAck to O, then WbMtoI to the socket. The line
       stays busy until the socket completes the write.
   * - PutM in any other state
     - WbAck with the stale flag. The data is dropped.
   * - Eviction of FRESH(S)
     - The state moves to the eviction buffer and the way is reused at once.
       Inv to every member of S with the home as the ack target. HOME when
       the last InvAck arrives.
   * - Eviction of GONE(O)
     - FwdRdOwn to O naming the home. The recalled line is written with
       WbMtoI. HOME on the socket's completion.

A line in the eviction buffer is busy, so requests for it wait, and a way
whose line is busy is never chosen as a victim.

Socket snoops at the home
~~~~~~~~~~~~~~~~~~~~~~~~~

A snoop from the socket (a local core wants a line that other nodes hold)
takes a reserved HT entry and waits directly behind the line's active entry,
ahead of any request linked there. While that entry waits for the socket to
complete its own RdShared or RdOwn, the snoop is served at once, beside the
entry, from the state the entry was decided on. A snoop behind an entry that
waits on the fabric alone (for owner data or for InvAcks) waits. When such an
entry is about to write the line to the socket, it drops the write and hands
its data to the snoop, which is then served with it.

A snoop that meets a socket write already sent waits for the write's
completion. The socket completes the write while its own snoop is open (link
rule 3), so this wait always ends, and the snoop is then answered from the
state the write left, without data. The tracker issues no socket write while
a socket snoop is in the link agent's input flop, waits at the tracker's
input, is held in its intake register or is being matched against its
entries, so a write is never issued after the snoop of its line has reached
the controller. A write offered to the link agent before the snoop arrived
counts as sent. It stays offered until the link agent takes it, and a snoop
of its line waits behind it for its completion. Snoops are never held back
for such a write, because the socket may keep its only REQ buffer until one
of its snoops is answered.

The write block must not last without a bound while the socket keeps
sending snoops of other lines. Once a socket write has waited 64 cycles
(``WRITE_WAIT_LIMIT``) behind the block, the tracker offers no new snoop
answer until a socket write is offered. Because a snoop's SNP credit comes
back only with its answer, the socket can then send at most four more
snoops, and the block ends once they have entered their entries. A snoop
answer that is already offered stays offered. The hold ends when the write
is offered, not when it is taken, because the write may wait there for REQ
credit that the socket returns only after an answer.

.. list-table:: Serving a socket snoop
   :header-rows: 1
   :widths: 22 39 39

   * - State the HT holds
     - SnpData (local read)
     - SnpInv (local write)
   * - HOME
     - RspI.
     - RspI.
   * - FRESH(S)
     - RspS. The controller keeps S.
     - Inv to every member of S with the home as the ack target, then RspI
       and HOME.
   * - GONE(O)
     - FwdRdShared to O naming the home. On the line, RspS with data and
       FRESH{O}.
     - FwdRdOwn to O naming the home. On the line, RspI with data and
       HOME.
   * - An entry holds data for a socket write that it has not sent
     - The answer carries that data. FRESH stays FRESH with RspS, HOME
       answers RspI.
     - The answer carries that data, after the FRESH sharers are
       invalidated. HOME.

An active entry beside which a snoop was served continues from the state
the snoop left. After a SnpInv that invalidated the sharers, a RdShared
leaves FRESH with the requester alone, and a RdOwn or Upgrade sends no Invs
and gets DataM with an ack count of zero, because the requester's own copy
was invalidated too.

Requester side
--------------

Every remote line in the socket has an RLD entry. Each line has at most one
RRT request entry, into which further reads of the line are merged, and at
most one writeback or recall entry. Writeback and recall entries sit in the
RRT line CAM beside the request entries.

.. list-table:: RLD entry
   :header-rows: 1
   :widths: 20 80

   * - State
     - Meaning
   * - miss
     - The socket does not hold the line.
   * - allocated
     - A request entry holds the way and no grant has reached the socket.
   * - S, M
     - The socket holds the line with this permission, or a completion
       granting it is on its way to the socket.
   * - snoop-pending mark
     - Set when the ISE takes a forward or an Inv for the line, cleared by
       the snoop answer. A forward parked in an RRT entry keeps it set until
       the forward has been served. While it is set, the S or M above may
       be stale.

.. list-table:: Socket requests at the RRT
   :header-rows: 1
   :widths: 18 82

   * - Request
     - Action
   * - any
     - Waits while the line has a writeback or recall entry. Needs an RLD
       way first. If the set is full, an idle way (no request, writeback or
       recall entry, no ISE operation, no mark) moves into a recall entry.
       A way at I is taken without a recall, because the socket has given
       the line up. With no such way, the request waits before it is sent.
   * - RdShared
     - Merged into the line's read entry, unless that entry has seen an Inv.
       Then it waits for the entry to be freed. Otherwise a new entry and
       RdShared to the home.
   * - RdOwn
     - New entry, RdOwn to the home.
   * - Upgrade
     - New entry. Upgrade to the home only on an RLD hit in S without the
       mark. Otherwise RdOwn.
   * - WbMtoI
     - Completion when the writeback entry opens, in every case below, and
       the entry keeps the data until its RLD check is answered. RLD M
       without the mark: PutM, RLD miss. Under the mark: no PutM, and the
       writeback entry keeps the data for the forward. With a recall entry
       that has not snooped yet: the recall takes the data and sends PutM.
       With a recall snoop open: the recall keeps the data. After the
       recall's answer, or on an RLD miss: drop. A way that a snoop answer left without
       permission counts as a miss unless a request entry ahead granted the
       line, because the socket answered that snoop with the WbMtoI's data.
       For the same reason, a victim at I of a held writeback's line does
       not make it send PutM. ErrRsp to the PutM ends the entry as WbAck
       does, and the data is dropped.
   * - Evict
     - Completion when the entry opens, RLD miss. With a recall entry of
       the line, the victim has already left the RLD. The recall is
       freed if it has not yet offered its snoop to the ISE, and otherwise
       ends on the socket's RspI.

.. list-table:: Request entry events
   :header-rows: 1
   :widths: 24 76

   * - Event
     - Action
   * - DataS, DataM, GrantM
     - Recorded with the ack count. GrantM to an entry that has seen an Inv
       is an error, because the home sends data to an unlisted requester.
   * - ErrRsp
     - Every read of the entry completes with an error and no grant. An
       entry removes a way that it installed itself. A read or Upgrade that
       took its way over from an entry ahead that granted the line writes
       S, because the socket still holds that grant, unless an Inv has
       reached the entry first.
   * - InvAck
     - Counted. It may arrive before the grant.
   * - Inv
     - Sets the Inv flag. The ISE handles the socket's copy.
   * - FwdRdShared, FwdRdOwn
     - Parked in the entry's one forward slot. A second forward, or a
       forward to a read entry, is an error.
   * - Data and every ack present
     - One deferred response per merged read, one per step. A read entry
       that has seen an Inv grants I (use-once) for every response still to
       send and leaves the RLD without a copy. It removes the way even when
       it took the way over from an entry ahead that granted the line,
       because the Inv's snoop waited for that grant's CompAck and took the
       socket's copy. Otherwise S or M, written to
       the RLD when the link agent takes the last response. The entry is
       freed at that point, before the response is sent, and hands a parked
       forward to the ISE. From then on the link agent's CompAck table keeps
       the line busy, so a forward or recall of the line waits for the
       socket's CompAck, and an Inv turns a shared grant that has not been
       sent into a use-once grant.

.. list-table:: Writeback and recall entries
   :header-rows: 1
   :widths: 24 76

   * - Event
     - Action
   * - Recall created
     - SnpInv to the socket once no completion of the line waits for its
       CompAck. An answer with data (or data kept from a crossing WbMtoI)
       sends PutM. A clean answer frees the entry silently.
   * - WbAck
     - Frees the entry.
   * - WbAck with the stale flag
     - Frees the entry if a forward has been served from it. Otherwise the
       entry keeps the data until the forward arrives.
   * - Forward
     - Served from the buffer without a snoop (DataS or DataM to the named
       requester, and the line to the home for FwdRdShared). A recall that
       is still snooping makes the forward wait.

Incoming snoop engine
---------------------

The ISE matches a forward against writeback and recall entries first, then
against request entries. It never snoops a line while a completion of that
line waits for its CompAck. For an Inv, a deferred response that the RRT
has handed to the link agent but that has not started on the link is not
waited for. It is sent as a use-once grant (I) instead, like every response
the entry hands over after the Inv.

.. list-table:: Forwards and invalidations at the ISE
   :header-rows: 1
   :widths: 22 26 26 26

   * - Line at the node
     - Inv
     - FwdRdShared
     - FwdRdOwn
   * - Writeback or recall entry with data
     - InvAck at once.
     - Served from the buffer.
     - Served from the buffer.
   * - Recall entry still snooping
     - Waits for the recall.
     - Waits for the recall.
     - Waits for the recall.
   * - Request entry
     - Inv flag set, then as the RLD rows below.
     - Parked.
     - Parked.
   * - RLD S
     - Mark, SnpInv, InvAck to the named target, RLD miss.
     - Error.
     - Error.
   * - RLD M
     - Error.
     - Mark, SnpData. On the data, DataS to R and the line to the home (the
       line only, when the home is named). RLD S, or a miss if the socket
       answered from a writeback.
     - Mark, SnpInv. On the data, DataM with no acks to R, or the line to
       the home when it is named. RLD miss.
   * - RLD miss or allocated
     - InvAck at once.
     - Error unless the line was marked and a WbMtoI supplied the data.
     - As FwdRdShared.

A forward whose snoop answer has no data probes the RRT again. The
writeback entry of a WbMtoI that met the mark then serves it from its
buffer, and the ISE updates the RLD as after a data answer. If no entry holds
the data, the forward is answered with ErrRsp.

A request entry keeps its RLD way when the snoop answer removes the socket's
copy.

Socket link crossings
---------------------

Neither side relies on order between the link's channels. Completions of one
line arrive in the order sent.

.. list-table:: Crossings on the socket link
   :header-rows: 1
   :widths: 36 64

   * - Crossing
     - Outcome
   * - Snoop meets the receiver's outstanding request
     - The snoop is ordered first and answered from the current state. An
       Upgrade that loses its copy then needs data, which the RRT ensures by
       sending RdOwn or the home by sending DataM.
   * - Snoop would overtake a completion
     - Cannot happen. Neither side snoops a line while it waits for the
       CompAck of a completion of that line.
   * - Snoop meets the receiver's own writeback (WbMtoI or WbMtoS)
     - The snoop is answered with the writeback's data. The controller
       never starts a writeback for a line while a socket snoop of it is
       open.
   * - Writeback arrives at its receiver while the receiver's snoop is open
     - Applied if the receiver still records the sender as owner. The snoop
       answer that follows repeats the same data.
   * - Writeback arrives after a data answer to the receiver's snoop
     - Completed without being applied (memory and sharer state unchanged),
       because the sender is no longer the recorded owner.
   * - Writeback completion reaches the writer before the receiver's snoop
     - The snoop then meets no writeback and is answered without data.
       The receiver has already applied the writeback (home side) or kept
       its data for the snoop (requester side), so nothing is lost.

Message model
-------------

``model/bnc_msg.m`` has three nodes and two lines. Both lines are local to
the home node. The two other nodes are remote requesters and are symmetric,
and so are the lines. Each socket is one agent. The home socket holds memory
and a local cache. The REQ, FWD and RSP networks keep no order. A message
that a state does not expect ends the run with an error.

Each copy of a line's data carries a bit that says whether it holds the
newest write. A write clears the bit on every other copy, in the sockets, the
links, the trackers, the buffers and the networks. A socket writes each line
it is granted M for at once. A read must return data that was newest at some
point between its issue and its completion. An ownership grant must carry
the newest data.

.. list-table:: Message model checks
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Property
   * - Ownership
     - At most one socket holds a line in M, and then no other socket holds
       it in S.
   * - Data
     - Every cached copy is newest. Memory is newest whenever no socket or
       controller may own the line. Every load and grant passes the rule
       above.
   * - Order
     - Every completion meets an outstanding request of its kind, merged
       reads complete in order, and the home processes every packet in a
       state that expects it.
   * - Tracking
     - The RLD covers every line in the socket. An exported line has an EXD
       way or is in the eviction buffer.
   * - Deadlock
     - No state without an enabled rule other than the final one, in which
       every request is spent and the machine has drained.
   * - Liveness
     - From every state a drained state can be reached (second run, smaller
       budget).

The run is bounded by a budget of three requests (reads, reads for
ownership, upgrades and local core accesses) for all sockets together.
Writebacks, evicts, recalls and directory evictions are not counted. Cover
statements in the model fail the run if any listed case is never reached,
among them the crossings named in the tables above.

Home tracker pipeline model
---------------------------

The pipeline model follows the one-pass sequencing of "Architecture" (Home
directory sequencing), which the RTL builds. It includes the fixes to the
cases of that sequencing's review ("Design review", Review of the one-pass
directory sequencing).

``model/bnc_home_pipe.m`` runs one clock per rule. It has three lines, three
HT entries, one eviction buffer entry and one bank with one set of two ways.
The bank follows the pipeline in "Architecture" (``ARB``, ``RD``, ``RO``,
``ECC``, ``CMP``, ``MOD``, ``WR``) with its blocking policy and no
forwarding. Every access reads and writes the whole row without a write
mask. The HT line CAM covers the entries and the eviction buffer. Requests
for a busy line are linked behind it in arrival order, and a socket snoop is
placed directly behind the line's active entry or eviction entry, ahead of
the requests linked there. At most one snoop entry is live at a time.

Every entry sends its lookup when it arrives, and lookups pass the bank in
arrival order. A lookup applies a change of state chosen freely at issue
(standing for the change its request leads to) when its way carries no busy
mark, allocating a way on a miss or freeing it for HOME, and answers with
the old state and whether it left the entry a way. A snoop's lookup never
allocates. A lookup that may allocate is issued only while the eviction
buffer entry is free, which stands for the reservation made in ``CAM``. The
busy marks are kept beside the row, one per entry, set by the lookup and
cleared by a clear mask that is registered once and lands two clocks after
the entry is freed. A lookup that finds its way marked changes nothing. A
request that arrives while its line is busy, or whose lookup meets the line
in the eviction buffer, is linked behind it and later takes the held state
by handover. An entry is freed only after the entry linked next behind it
has had its lookup answered.

The protocol around the entry is a free choice of the line's final state
after any delay, and a snoop placed behind an active entry may instead be
served beside it and freed with no operation, its change of the held state
being part of the active entry's free choice. An entry with an entry linked
behind it hands the line on with no operation. The last entry on the line
decides from its own answer: with no way it evicts its own line, as applied
it is freed, and otherwise it sends one update. An update is issued only
while no entry is linked behind, and an entry that gains one first hands the
line on instead. An entry reaches its work once, so it sends one lookup and
at most one update.

.. list-table:: Pipeline model checks
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Property
   * - Ownership
     - One active HT entry per line. An entry beside the eviction buffer for
       its line has not passed its lookup. No line holds two ways.
   * - Data
     - Every lookup that makes its entry active returns the state last
       chosen for the line. An idle line's way holds it. A victim moves with
       it. An update always finds its line, and a line whose last entry has
       no way has no way in the row.
   * - Order
     - Entries for one line become active in chain order. The way of a busy
       line carries a mark, only live entries and entries freed in the last
       two clocks hold marks, and a lookup never writes a slot whose clear
       has not landed.
   * - Victims
     - A victim is never a line held by an entry that knows its state, and
       a victim always has the eviction buffer entry free.
   * - Deadlock
     - rumur's deadlock check (a state whose every step returns to itself)
       and the liveness property that every entry can finish and the pipe
       can drain.

Running the models
------------------

You run both with ``make model``, which calls ``$(MAKE) -C model``. Each run
generates the checker with ``rumur --threads 2``, compiles it with
``cc -O2 -mcx16`` and stops it after 300 s. A run fails if rumur or the
compiler fails, if the checker reports an error or a missed cover, or if it
reaches the time limit. The message model's main run counts every socket
writeback and evict against its budget of three requests, because uncut it
came close to the limit on a loaded machine ("Verification", Protocol
models). Its liveness run is derived from ``bnc_msg.m`` with a budget of
two requests and without cover statements, because rumur's liveness pass
takes longer than the limit at three. The
pipeline model is cut down in three runs, each with one exported value
(HOME and V1). Its main run has no snoop entries and no liveness property.
Its snoop run has one snoop entry, two lines and a set of one way, and no
liveness property. Its liveness run has two entries, at most one of them a
snoop entry, and no covers. With three entries, one snoop entry and three
lines in two ways, the safety run explored more than 820,000 states without
an error before it reached the 300 s limit on a loaded machine. With two
entries and all three values, the liveness run explored 310,000 states and
was stopped after about 300 s in its liveness pass.

.. list-table:: Results of ``make model`` at ``29282ed``
   :header-rows: 1
   :widths: 26 30 16 14 14

   * - Run
     - Checks
     - States
     - Time (s)
     - Result
   * - ``bnc_msg``
     - safety, covers, deadlock
     - 2,239,844
     - 209
     - pass
   * - ``bnc_msg_live``
     - safety, deadlock, liveness
     - 23,077
     - 7
     - pass
   * - ``bnc_home_pipe``
     - safety, covers, deadlock
     - 273,891
     - 57
     - pass
   * - ``bnc_home_pipe_snoop``
     - safety, covers, deadlock
     - 121,102
     - 35
     - pass
   * - ``bnc_home_pipe_live``
     - safety, deadlock, liveness
     - 36,797
     - 35
     - pass

Times are wall-clock on two threads and include neither generation nor
compilation. The runs were made with one ``make model`` on 8 cores at a load
of 12 to 23, with the home tracker's one-pass sequencing and registered
picks merged and both models unchanged, and every state count equals that of
the earlier runs. ``bnc_msg`` is not cut down, and it needs about 70 % of
the 300 s limit on such a machine. At ``83dce31`` it reached the limit twice
on a machine at a load of about 50, which is no pass.

What the models leave out
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Left out
     - Reason, and where it is covered instead
   * - Pair-vector mode and more than two sharers
     - Needs more than four sharers. The top-level test with the fabric-side
       node model covers it.
   * - More than three requests in one run
     - The budget keeps the run under the time limit. Deeper runs timed out.
   * - Liveness at three requests
     - rumur's liveness pass alone runs past the limit. It runs at two.
       Without retries or negative acks every step either spends the budget
       or moves a message or entry forward, so the stuck-state check at
       three also finds every state that cannot drain.
   * - HT and RRT capacity, pool buffers, credits
     - A request for a busy line waits in the REQ network. The flow-control
       rules and their tests in "Verification" cover them.
   * - Defer and the CompAck transit
     - Defer carries no state. A CompAck returns as soon as the socket takes
       its completion, which allows every snoop that a longer transit allows.
   * - Directory pressure from other lines
     - An idle exported line may be evicted at any time, which stands for an
       allocation by a line outside the model.
   * - ECC errors, dead ways, poison, ErrRsp, uncached traffic, fabric replay
     - Not protocol state. Their unit and top-level tests cover them.
   * - Reset
     - Neither model has one. After a reset the bank sweep frees every way
       and the mark slots are clear ("Architecture", Home directory
       sequencing), which is the models' start state.
   * - The change each request applies
     - The pipeline model's lookup applies a freely chosen value, so every
       apply code, and every final state that differs from it (a snoop
       served beside, a refused request), is one of its choices.
   * - Banks, more sets, lookups to other rows in flight
     - The pipeline model has one set, so the blocking policy lets one access
       at a time into the bank. The bank pipeline testbench covers
       back-to-back lookups to different rows.
   * - More than one snoop entry at a time in the pipeline model, and snoops
       in its three-line run
     - The runs stay under the time limit only with at most one snoop entry,
       and the snoop run has two lines and one way. A snoop placed directly
       behind an active entry is the case in which arrival order and chain
       order differ, and one snoop is enough to reach it.
   * - A request refused by the address check, in the pipeline model
     - Its entry is linked like any other. Its cancelled lookup changes
       nothing and allocates nothing and writes its slot on a hit, which is
       the model's lookup whose chosen value is the line's old state (HOME
       on a miss, where the model's lookup allocates nothing). Its end state
       is the held one, also one of the model's choices. The refusal itself
       is covered by ``top_one_decode_fabric``, ``top_one_refused_victim``
       and the cancel step of ``dir_exd_*``.

Choices made for the models
---------------------------

The architecture leaves the following open. The models, and the RTL, use
these choices.

- Invalidations and the ack count of a read for ownership leave with the
  grant, after the socket's completion (see "Home tracker").
- A PutM from the owner is acked when the HT takes it. The line stays busy
  until the socket completes the WbMtoI.
- A socket snoop that meets the HT's socket write after it was sent waits
  for the write's completion and is then answered without data.
- A socket snoop of a HOME line is answered RspI. A SnpData of a GONE line
  recalls it with FwdRdShared naming the home and leaves FRESH{O}.
- An Upgrade that finds the snoop-pending mark goes as RdOwn.
- A recall victim has no request, writeback or recall entry, no ISE
  operation and no mark.
- The RRT sends the deferred responses of merged reads one at a time, and
  the RLD takes S with the first shared one.
- The eviction buffer, and in the message model the RLD, hold one entry or
  way per node. Each node allows two merged reads per line.
- The home socket completes a controller read only while its own snoop of
  the line is closed and at most two completions wait for their CompAck.
- In the pipeline model an HT entry is freed when its final update passes
  ``CMP``. A variant that frees it when the update is issued also passes
  the safety and deadlock checks, because the blocking policy holds the
  next lookup of the row.

Counterexamples
---------------

Each counterexample below was found by a model run and fixed in the rule
named. Each is a directed top-level or bank test in "Verification".

.. list-table::
   :header-rows: 1
   :widths: 22 46 32

   * - Case
     - Scenario and failure
     - Rule
   * - Recall meets a socket writeback
     - The socket sends WbMtoI for X while a request for Y recalls X. The
       recall snoop meets the writeback, gets the data and sends PutM. The
       WbMtoI then finds the recall entry, which the RRT rejected.
     - A WbMtoI that finds a recall entry is completed without a PutM (see
       "Socket requests at the RRT").
   * - Request before the snoop answer
     - The socket answers a FwdRdOwn snoop and at once sends RdShared for
       the line. The request reaches the RRT while the RLD still says M.
     - Under the mark, the RLD state is stale and requests are accepted. The
       answer leaves the way to the new entry.
   * - Evict before the snoop answer
     - After a FwdRdShared snoop leaves the socket in S, the socket evicts
       the line. The Evict reaches the RRT before the answer and meets M.
     - An Evict under the mark removes the line, and the later answer does
       not reinstate it.
   * - Writeback completion overtakes the socket's snoop at the home
     - The home writes a PutM's line with WbMtoI. The socket, whose SnpData
       for a local read is in flight, completes the write without applying
       it. The completion reaches the HT before the snoop, the entry is
       freed, and the snoop is answered without data. The line is lost.
     - The receiver of a writeback applies it while it records the sender
       as owner, even with its own snoop open.
   * - Data answer from a sharer
     - After FwdRdShared the home's WbMtoS is applied, and a local write
       snoops the controller while the HT waits for that write's
       completion. The HT answers with the data, which the socket did not
       expect from a sharer.
     - A socket takes a data answer from a sharer and treats it as equal to
       memory.
   * - WbMtoI between taking a forward and snooping
     - The ISE takes a FwdRdOwn and waits for a CompAck. The socket's WbMtoI
       arrives, finds no mark and sends PutM. Its completion leaves the
       socket without the line, and the snoop finds no data.
     - The ISE sets the mark when it takes the forward, not when it snoops.
   * - Victim with an update in flight (forwarding variant)
     - With row forwarding and a victim chosen from the HT CAM, an entry
       freed when its update was issued let another allocation evict its
       line with the old state. The update then found no way.
     - Victims are chosen by busy marks that only the final update clears.
       The architecture's blocking bank with marks does not have this case.

The model also fails when any of the following rules is removed from a copy
of it. These are deliberate test bugs, applied to copies in the build
folder, never to the model.

.. list-table:: Deliberate test bugs
   :header-rows: 1
   :widths: 44 56

   * - Rule removed
     - Failure found
   * - Upgrade sent as Upgrade on an RLD miss
     - GrantM without data to a socket that lost its copy
   * - New requests wait for the node's own PutM
     - request from the recorded owner
   * - Use-once until the last deferred response
     - one writer or many readers
   * - Writeback applied only while its sender owns the line
     - memory current when unowned
   * - Writeback not applied while the receiver's snoop is open
     - owner answered a snoop without data
   * - Mark set when the ISE takes a forward
     - forward for ownership found no data at the owner
   * - ISE or recall entry keeps a crossing WbMtoI's data
     - forward for ownership found no data at the owner
   * - ARB holds an access while its row is in ``RD`` to ``MOD``
     - busy marks follow the entries
   * - ARB holds an access while ``MOD`` writes next cycle
     - update finds no way for its line
   * - Victim must have no busy mark
     - one owner per line
   * - A lookup hit sets the busy mark
     - busy marks follow the entries
   * - The CAM sees an entry freed in the same cycle
     - deadlock (a request linked behind a freed entry is never woken)
   * - Only the last entry on a line writes (``bnc_home_pipe_snoop``)
     - a way of the line is known to no entry
   * - A snoop served beside sends no operation (``bnc_home_pipe_snoop``,
       the snoop writes HOME instead)
     - exported lines are tracked
