Verification
============

The block is verified against "Interface" and "Protocol state tables", never
against its own RTL. The top-level testbench joins four ``bnc_top``
instances into one machine with four socket models, one fabric switch model
and one transaction-level reference model. Expected values come from the
reference model or from an independent implementation in the testbench.
Unit testbenches exist for the common cells, the registers with the address
map, the line buffer pool, the socket link agent, the uncached path and the
hardest units: the directory bank pipeline, the RRT and the fabric packet
layer.

Every test prints its progress and ends with exactly one line, either
``PASS <test>`` or ``FAIL <test>: <reason>``, and exits non-zero on failure.
A cycle watchdog ends any run that stops making progress, and that counts as
a failure. Every checker module is bound and every assertion is on in every
test.

In the tables below, a test marked "not yet written" is planned and does not
exist in the repository. A failing test stays in the suite and is listed as
a known issue in the README. ``dv/known_fail.txt`` also gives the ``FAIL``
line that such a test is known to print, and ``make test`` fails when the
test times out or fails in any other way.

Environment
-----------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Component
     - What it does
   * - Socket model
     - Four MESI caches, memory with a settable latency and an internal
       ordering point. It obeys the socket link rules of "Interface" (credits,
       Defer and deferred response, CompAck, snoop ordered before an
       outstanding request, data answer to a snoop that meets its own
       writeback, Evict for every dropped remote line, use-once grants). It
       drives loads, stores, evictions and writebacks to local and remote
       lines, applies backpressure on every channel and checks the bound on
       the first response. It sends uncached operations in a queue of its
       own, and as a target it performs the controller's UcRd, UcWr and
       IntMsg in arrival order on 8-byte device registers and takes the
       interrupts.
   * - Fabric switch model
     - One pair of ports per controller port, with its own link layer
       (CRC-32C, sequence numbers, cumulative acks and credits, replay).
       Each virtual network has a queue with programmable latency and
       reordering. It can corrupt any chosen flit and can hold a chosen packet
       back.
   * - Fabric-side node model
     - A behavioral protocol agent that stands for further nodes up to
       ``NUM_NODES``, so a line can have more than four sharers and pair
       vectors are reached. As an uncached target it performs UcRd, UcWr
       and IntMsg in arrival order on 8-byte device registers and answers
       UcData or UcAck.
   * - Reference model
     - Checks every load, ownership, completion and the completion bound, as
       listed in "Reference model checks".
   * - Checker modules
     - One ``bnc_<unit>_chk`` per unit with concurrent assertions on every
       handshake, FIFO and invariant, as listed in "Checker modules".

Unit tests
----------

All unit tests run under ``make test``, and ``make test-<name>`` runs one.
"Written" means the test exists. Whether it passes is reported by
``make test`` and in the README's known issues.

.. list-table::
   :header-rows: 1
   :widths: 24 58 18

   * - Test
     - Stimulus and check
     - Status
   * - ``common_sp_ram``
     - Random reads and writes against an array model, on the flop model of
       the RAM wrapper.
     - written
   * - ``common_sp_ram_macros``
     - The same test on the macro tiling that synthesis uses. Both tests also
       run two shapes with the controls registered inside the wrapper, as
       the directory banks use it.
     - written
   * - ``common_secded``
     - Single-bit errors corrected and flagged, double-bit errors flagged
       uncorrectable, for the data widths used in the design.
     - written
   * - ``common_crc32c``
     - The check value of CRC-32C (``123456789`` gives ``0xE3069283``) and
       random words against a bit-serial model.
     - written
   * - ``common_fifo``
     - Random push and pop with full and empty, order and count against a
       queue model.
     - written
   * - ``common_rr_arb``
     - Round-robin fairness, one grant per cycle, no grant without a request.
     - written
   * - ``common_ffs``
     - Find-first-set against a scan of sparse and dense vectors.
     - written
   * - ``csr_amap``
     - Register access over APB, including an access in the first cycle
       after reset, and address map lookups with overlapping ranges against
       a reference copy of the map. Reads at each unaligned offset of
       registers in every window (control, error logs, events, routes and
       address map) answer with ``pslverr`` and 0. Directory stand-ins arm
       an injection on a rising request and apply it to the next row write
       that the test drives. A double EXD injection, a second single one and
       an EXD and RLD pair each read back cleared once applied, ``DOUBLE``
       is kept until both of the pair are applied, and the row write after
       each injection is not corrupted.
     - written
   * - ``lbp_traffic``
     - Line buffer pool: reservations per class until refused, the UC read
       and UC target minimums while class UC holds the shared part, two
       clients of one class taking its grants in turn beside a third class,
       the last shared buffer asked for by two classes in one cycle and
       granted once, writers and readers on every port, data checked against
       a model.
     - written
   * - ``dir_rld_512x1``, ``dir_rld_512x4``, ``dir_rld_8192x4``
     - Remote-line directory bank pipeline at 512 sets with one and four
       banks and at 8192 sets with four banks. About 37,000 responses each
       are checked against a testbench model: back-to-back accesses to one
       row, victims, both marks, full sets, throughput, a correctable error
       corrected and scrubbed, an uncorrectable way reported as unknown and
       never reused, the sweep over random initial RAM contents, reset in
       mid-traffic and a request in the first cycle after the sweep. RAM
       bits flipped behind the bank give one access a correctable and an
       uncorrectable way, followed at once by a second error in the same
       bank, and the three reports are checked in order. In the remote-line
       directory with four banks, two banks find an error in the same
       cycle. Every RRT access is checked against the model when its bank
       answers, and its answer is checked again when it leaves the RLD in
       request order. With more than one bank, two accesses to one row of
       bank 0 are followed by 12 accesses to the other banks, and the RRT
       port must take all 14 in 14 cycles. In the remote-line directory, no
       access of one client may take effect at its bank before an access of
       the other client to the same line that was accepted earlier (the
       ISE's counting as earlier within one cycle). A directed step updates
       one line from both clients, the first update held behind a row
       hazard of its own client, at spacings of -3 to 3 cycles, and checks
       the state each update found and the line's final state against the
       acceptance order. The step fails if no access of either client
       waited for the other during it. An ISE answer must also come in a
       later cycle than the RRT port's answer to every earlier RRT access
       to the same set. A second directed step holds an allocation's answer
       in its reorder slot behind five updates of one row in the next bank,
       and marks the allocation's victim from the ISE once the allocation
       has been accepted.
     - written
   * - ``dir_exd_512x1``, ``dir_exd_512x4``, ``dir_exd_8192x4``
     - The same checks on the export directory, where an allocation and a
       mark are lookups that apply a change. The random traffic sends every
       apply code against a model of the state tables, cancels some
       lookups two cycles after they are taken, and clears mark slots by
       entry while the port is idle. A directed step fills all 64 slots,
       clears them by line and by entry, and cancels a lookup on a miss and
       on a hit.
     - written
   * - ``dir_exd_sharers``
     - Hand-made fields first, with expected values worked out from
       "Architecture", Entry formats, and "Protocol state tables": the
       exact-pointer test with the requester in each pointer slot, in no
       slot, in a marked pair, as the GONE owner and not given, Inv targets
       that drop sharers at or above the node count, the home and the
       requester, and adds of a listed sharer, a new one and a fifth one.
       Then the sharer update of the export directory against an independent
       model: 375,776 sharer additions including pointer overflow to the pair
       vector, and 153,120 invalidation cases with target list, ack count and
       the exact-pointer test, skipping the requester, the home and nodes at
       or above the node count.
     - written
   * - ``rrt_directed``
     - RRT with stand-ins for the socket, the remote-line directory, the
       snoop engine, the pool and the home, one case after another: merged
       reads, three refused reads of one line looked up on consecutive
       cycles (their line's way must not stay busy and every recall token
       must come back), a forward parked until the deferred response, use-once grants
       after an Inv before and after the data, two reads of one line made
       use-once by an Inv, the first without an early lookup (the way must
       be cleared), the same with the second read's lookup issued after the
       first read has resolved and before its own allocation, no merge after
       an Inv, a use-once entry that must be freed within 8 cycles of its
       last step while 30 reads of its line reach the resolve stage one a
       cycle, a read behind its line's writeback whose own lookup installed
       the way and that ends use-once (no way of the line may be left),
       Upgrade sent as RdOwn after an Inv or a directory miss, or
       when it reaches the tracker only after the snoop engine has left its
       way at I (with an early lookup, without one, and with a lookup
       whose answer is held until the entry is open, so that the request
       is sent straight from the answer), an Upgrade whose early lookup hit
       S before the snoop engine's Inv left the way at I (it may go as
       Upgrade and must complete M with the home's data), a read refused
       with ErrRsp behind a read granted S that passed it the way (the way
       must hold S afterwards), a stale WbAck
       holding the data until the forward, a read waiting for its line's
       WbAck, a recall into a full set with its PutM, a read into a set
       whose ways are all busy (held unsent until a way frees), a read
       into a full set while all 16 recall entries are open (held unsent
       until a recall ends, while the reads ahead of it complete), a
       WbMtoI whose line is the last victim of a burst of 4 to 12 held
       directory answers (its data must reach the home), a WbMtoI
       whose line is the last of eleven victims answered back to back with
       a one-cycle directory, while three Evicts starve for bubbles, so that
       its retry window opens while its victim is still queued (it must
       send PutM with its data), a WbMtoI
       that finds a recall of its line (completed within 64 cycles, one
       PutM), a WbMtoI that finds a recall already answered without data
       behind an Upgrade granted M, with the line marked for a forward (no
       PutM, its data serving the forward), a WbMtoI that finds a recall
       behind an Upgrade whose clean snoop answer is still on its way back
       while a forward for the next owner waits in the recall (one stale
       PutM, the forward served from the WbMtoI's data), an Upgrade sent as
       RdOwn ahead of the recall of its line whose grant arrives while the
       snoop engine has taken the recall and not yet snooped (the grant
       must not reach the link agent until the engine reports the snoop
       sent, which the testbench checks for every completion of every
       case), a WbMtoI that meets the snoop-pending mark (completed within
       64 cycles with no PutM, its data serving the forward when the snoop
       answer has none, and dropped when the answer has the data), a WbMtoI
       that reaches the tracker only after a snoop answer has left its way
       at I (completed with no PutM, and a read of the line sent after it),
       the request timeout of a read the home never answers (logged once,
       26 to 1,118 cycles after the entry has been open for
       ``REQ_COMPLETION_BOUND`` cycles), Evict with and without an entry ahead of it, a forward
       served from one writeback while another waits for its WbAck, a
       forward that meets its line's victim on the way to a recall entry,
       3,000 random requests with at most 6 RRT buffers in use, so that
       reads wait for reservations while lower entries are refilled
       (``bnc_rrt_chk`` bounds how often a waiting read is passed over),
       every entry holding a read whose deferred response the link agent
       has taken but not sent (a new read must still leave within 200
       cycles, and no completion may be reported sent meanwhile),
       seventeen WbMtoIs in a row whose PutM the home answers with ErrRsp,
       and a recall whose PutM gets ErrRsp (each line's next read must be
       sent and completed with an error), a way that a snoop answer left at
       I taken as a victim before the WbMtoI reaches the tracker and around
       its check (no recall, no PutM, and the line's next read sent),
       a forward that probes while the request entry that granted its line
       M waits to be freed and a WbMtoI then links behind that entry (no
       PutM whichever way the forward is served),
       and reset in mid-traffic with a request in the first cycle after it.
       Every request goes through an early lookup two cycles ahead of it.
       In each of the burst case's five rounds the victim is matched within
       one cycle of the check's answer and the first poll is issued 4 to 11
       cycles later. ``bnc_rrt_chk`` asserts that order.
       In the first two-read use-once case the first read takes over the
       second read's lookup, which it finds by line. The second case holds
       the directory port while the first read resolves, so that its
       allocation waits for a bubble, and opens the port in the cycle the
       second read's lookup is presented. It checks that the lookup was
       issued after the resolve and installed the way, that the first read's
       allocation then hit the way at I, and that no way of the line is left
       after both use-once grants.
       The small-pool case fails on a copy with the earlier lowest-entry send
       pick, where entry 10 was passed over 16 times. Once the late-lookup
       case ahead of it had changed its random stream, it also stopped on the
       RTL with the writeback poll's wait for victims, because a read whose
       set stayed full took every retry window ("Architecture", Remote-line
       directory port). With the windows taken in turn it passes, on the RTL
       and on a copy without that wait. The case ``poll-behind-victims``
       checks that the writeback was held in a retry window while its
       victim was queued, which is the order that needs the wait, and fails
       on a copy without the wait (see Planted faults).
     - written
   * - ``rrt_wb_bound``
     - Seventeen WbMtoIs of lines held in M while the home holds every
       WbAck. Each must be completed within ``SL_FIRST_RSP_BOUND`` cycles
       of being queued. It fails, as listed in the known issues.
     - written
   * - ``rrt_evict_bound``
     - Sixteen reads whose home does not answer hold every request entry,
       and the socket then evicts a line it holds in S. The Evict must be
       completed within ``SL_FIRST_RSP_BOUND`` cycles of being queued.
     - written
   * - ``rrt_evict_recall``
     - Two Evicts that meet recalls of their lines. In the first case the
       recall's snoop has been taken and its answer is held, and in the
       second the recall waits behind another recall's snoop that the
       snoop engine does not take. Each Evict must be completed within
       ``SL_FIRST_RSP_BOUND`` cycles, and the second recall must send no
       snoop. No PutM follows and the line leaves the RLD.
     - written
   * - ``rrt_check_bound``
     - Fifteen reads are answered while the RLD port is held and a WbMtoI
       of a line held in M arrives. The port then takes one request in six
       cycles, and the WbMtoI must be completed within
       ``SL_FIRST_RSP_BOUND`` cycles of being queued while the fifteen
       entries update the RLD.
     - written
   * - ``rrt_wb_cmp_first``
     - A WbMtoI of a line held in M arrives while the RLD port is held,
       and must be completed within ``SL_FIRST_RSP_BOUND`` cycles.
       A RdShared of the line and a FwdRdOwn then arrive while the check
       is held. The read must send nothing and the forward must be retried
       until the check is answered, and then served from the writeback's
       buffer, after which the read goes to the home. In a second case
       twenty RdShared of four lines complete with data while the link
       agent sends nothing, and a WbMtoI's Cmp must then be handed over
       within 9 cycles of the RRT taking the request.
     - written
   * - ``rrt_wb_cmp_behind_data``
     - The testbench's link agent keeps a data queue of four completions
       with data, drained only while DAT credit is not held. With DAT
       credit held, eight RdShared of four lines complete with data and
       fill that queue, and a WbMtoI and then an Evict must each have their
       Cmp handed over within 9 cycles of the RRT taking the request.
     - written
   * - ``rrt_random``, ``rrt_random_128``
     - Random socket requests over lines in a few sets, with random home
       answers, Invs and forwards, at ``RRT_ENTRIES`` 16 and 128. Half of
       the forwards wait up to 40 cycles before their snoop, as for a
       CompAck, so that WbMtoIs cross them. A forward that the socket
       answers leaves the way at I, as the snoop engine does. One early
       lookup in eight is skipped, and lookups of requests that the map
       refuses are mixed in and dropped two cycles later.
     - written
   * - ``ise_directed``
     - Incoming snoop engine with stand-ins for the pool, the remote-line
       directory, the tracker, the CompAck table and the fabric: forwards
       served by a snoop or from a writeback entry, a parked forward, Invs
       with and without a copy, a recall from the home's eviction buffer and
       an RLD recall. The mark must be set before the tracker is asked. A
       forward served from a writeback entry whose data packet the fabric
       holds back for 100 cycles must be reported served only after the
       packet layer has read it. Two forwards back to back must be probed
       one at a time. A forward whose snoop answer has no data must return
       its snoop buffer and be served from the writeback entry that a second
       probe finds, or be answered with ErrRsp when there is none. That
       ErrRsp must be logged once in ``POISON`` with the line's address and
       detail bit 1. A FwdRdShared whose socket answers with the data in
       state S must leave the RLD way at S. A FwdRdShared served from a
       writeback entry, at once or after a snoop answer without data, or
       answered with the data in state I by a socket whose WbMtoI of the
       line is outstanding, must leave the way at permission I. An Inv
       whose socket answers with the data of an outstanding WbMtoI must tag
       its snoop for the data to be dropped. In every case, the engine's
       directory operations of a job must be answered before the job's
       first response leaves, and none may follow it. A way that the
       testbench grants again with M as soon as the first response of a
       FwdRdOwn, a FwdRdShared or an Inv leaves must keep M and no mark.
       A parked forward's line must stay marked until the released forward
       has been served.
     - written
   * - ``ise_park_order``
     - The same bench. A forward parks while a lower entry's update waits
       at the held directory port, and the tracker releases it into a still
       lower entry, so the released job's mark would reach the port ahead
       of an unmark of the parked job. The line must be marked when
       the released job probes, and the forward must be served with DataM
       and leave the way at I and unmarked.
     - written
   * - ``ht_directed``
     - HT with the export directory against a home directory model written
       from "Protocol state tables": reads of HOME, FRESH and GONE lines,
       RdOwn with sharers, Upgrade with GrantM or DataM (pair-vector
       invalidations skipping the home and nodes at or above the node
       count), PutM from the owner and a stale PutM, requests linked behind
       each other, socket snoops, refused addresses with the detail word of
       their decode log, evictions from a full set, an unknown lookup after
       an uncorrectable error (a socket snoop that gets one is answered RspI
       with the error flag, and no other answer carries it), and the local-versus-remote race: a SnpInv
       from the socket and a remote RdOwn reaching the home in the same
       cycle, in both orders, for a line in HOME, FRESH and GONE, and an
       Upgrade from a listed sharer raced by a SnpInv. The socket holds the
       home's own read while its snoop is open. A response, forward or Inv
       takes its place in the home's order of its line when the tracker
       hands it to its output register, not when the port takes it,
       because the entry may be freed in between and the next entry of the
       line may start.
     - written
   * - ``ht_random_1`` to ``ht_random_3``, ``ht_random_snoop_1``
     - Random requests from every node on three seeds, with twenty lines
       in one set so that the directory evicts. The last test adds socket
       snoops, with a socket that holds the home's reads while its own
       snoop of the line is open. Every test checks that no write is first
       offered after a snoop of its line has reached the link agent, and
       that no snoop is answered while a write of its line waits at the
       port.
     - written
   * - ``ht_snoop_before_read``
     - A SnpInv served beside a RdOwn while the socket holds the RdOwn's
       request, so the snoop's Invs leave before the read's first message.
     - written
   * - ``ht_one_pass``
     - The one-pass sequencing: three requests to an idle line cost three
       lookups and no update. A PutM from the owner, a SnpData and a
       RdShared on one line at eight snoop delays, each followed by a RdOwn
       that must invalidate the reader. A SnpInv served beside a RdOwn,
       followed by a read that must be forwarded to the new owner. A snoop
       sent at each of 80 delays after a read of its line. The test fails
       unless one delay links the SnpData between the PutM and the RdShared
       and two neighbouring delays straddle the free of the read's entry.
     - written
   * - ``ht_evict_upgrade``
     - A back-invalidation of an export directory victim crossing an
       Upgrade from the same node. The node sends the Upgrade when the
       victim is handed back, so it reaches the home before the Inv leaves,
       or when the Inv leaves the home, so it arrives after. Both are run
       with the node in an exact pointer and in pair-vector mode. The home
       directory model expects DataM for each of them.
     - written
   * - ``ht_reset``
     - Reset in mid-traffic and a request in the first cycle after reset.
     - written
   * - ``ht_snoop_stream``
     - A socket that keeps four snoops of other lines open, the most its
       SNP credits allow, while a remote owner writes its line back. In
       every other round each snoop is a SnpData of a HOME line, and in the
       others half are SnpInv of lines that two nodes share. The WbMtoI
       must reach the socket within 400 cycles of the PutM's acceptance in
       each of six rounds.
     - written
   * - ``ht_one_req_credit``
     - A socket with one REQ buffer keeps the tracker's RdShared of one line
       in it until its own SnpInv of that line is answered, while the
       tracker's WbMtoS of another line waits at the port. The SnpInv must
       be answered within 400 cycles and before the WbMtoS is taken, once
       alone and once behind a SnpInv of the written line, which is then
       answered after the write.
     - written
   * - ``ht_victim_hold``
     - Export directory victims answered while the directory's ready is held
       low. Eight full sets that one node shares take three waves of eight
       reads, and the ready drops for 24 cycles after the seventh lookup of
       each wave is taken, so the eighth waits at the port while the seven
       answers return. At least five victims must be answered in one hold
       beside the waiting lookup, all 24 victims must be back-invalidated,
       and no node may still hold a victim line at the end.
     - written
   * - ``fpl_link``
     - Packet layer between two link partners with an independent monitor
       that computes its own bitwise CRC: CRC-32C on every flit, sequence
       numbers, cumulative acks and credits, data packets of two flits,
       routing to port 0, port 1 or both with the address hash, REQ never
       blocking FWD or RSP, with the pool ready 85 % of the time.
     - written
   * - ``fpl_replay``
     - Packet layer replay: corrupted data, control and idle flits, a
       corrupted nak, gaps and duplicates, the replay timer, and the replay
       limit that fails the link.
     - written
   * - ``fpl_replay_full``
     - A ``DHEAD`` flit corrupted while the replay buffer is full, then the
       flit carrying the nak corrupted as well. The replay timer recovers and
       no packet is lost or duplicated.
     - written
   * - ``fpl_replay_full_nak``
     - A ``DHEAD`` flit corrupted while the replay buffer is full, with the
       nak delivered. The test fails unless the nak reaches the sender while
       its replay buffer is still full, and no packet may be lost or
       duplicated.
     - written
   * - ``fpl_reset``
     - Reset of the packet layer in mid-traffic and traffic in the first
       cycle after it.
     - written
   * - ``fpl_pool_stall``
     - The pool write ports of one side stopped for long stretches under
       heavy traffic.
     - written
   * - ``fpl_error_count``
     - Flits corrupted on both ports in the same cycles. Every bad CRC is
       logged and both replays are counted.
     - written
   * - ``fpl_alloc_refill``
     - Data packets back to back on both ports at the smallest pool (64
       buffers, so 2 held per port), with the stash refilled once every
       three cycles, refused at one node for short stretches, and responses
       held to the class minimums. Every packet is sunk in order with its
       class reserved, nothing is logged or cancelled, and the stash must
       run dry while the packet layer asks.
     - written
   * - ``fpl_replay_period``
     - The ack of one port held back with one flit stored, at ``TIMEOUT``
       80, 203 and 214. The first replay leaves the port ``TIMEOUT`` + 2
       cycles after the flit's first send and every later one ``TIMEOUT``
       cycles after the one before. With a stream of flits stored, the first
       replay starts ``TIMEOUT`` cycles after the ack last advanced.
     - written
   * - ``fpl_timeout_lowered``
     - ``TIMEOUT`` written from 2000 to 44 when the ack has stood still for
       123 cycles. A replay starts in the cycle of the write and then every
       44 cycles.
     - written
   * - ``fpl_nak_empty``
     - An idle flit corrupted while nothing is stored, so that the partner
       naks once. No replay starts or is counted, and with ``LIMIT`` 2 a
       later stall fails the link at its second timer replay, not its first.
     - written
   * - ``fpl_limit_lowered``
     - ``LIMIT`` written from 0 to 1, 2, 3 and 5 after 9 to 12 replays of a
       stall. The link fails at the next replay with one ``LINK_FATAL`` log.
     - written
   * - ``sla_directed``
     - Socket link agent, directed cases in one run: credit offer after
       enable, four requests in one flit, Defer within its bound while the
       RRT stalls, refused requests, deferred data, Defer sent before the
       data, CompAck table busy until the CompAck of a read and never held
       for a writeback, HT requests with writeback data, snoop round trip,
       socket snoop answers, a writeback crossing a snoop, poisoned lines
       logged with the line of their request or snoop (a completion beat
       with the error flag among them, delivered poisoned), and reads that the
       RRT fails completed with poisoned beats. An Inv query finds a line
       free while its shared grant waits behind its Defer or for DAT credit,
       and that grant then arrives with state I, while a queued grant of M
       and a sent, unacknowledged completion keep the line busy, and a snoop
       waits behind the CompAck of a sent completion. A Defer and an error
       Cmp pass an error line held for DAT credit, and refused writes
       complete while the RRT takes no request. A socket snoop answered by
       the home tracker with the error flag reaches the socket as RspI with
       ``error`` set. With the pool's write port held, two writebacks' beats
       and then the data of two HT reads wait in the receive data queue, and
       both CompAcks must still be sent within ``SL_FIRST_RSP_BOUND`` edges
       with RSP credit (``sla_compack_write_held``). A socket with one REQ
       buffer keeps a home read behind its own open snoop, and a home
       writeback of another line waits for REQ credit, while the socket's
       snoops are still answered (``sla_snoop_holds_request``). An answer
       waits for the writeback of its line given before it, and a later
       answer that frees the socket's REQ buffer passes it
       (``sla_answer_passes_answer``). An IntMsg, a UcWr, a WbMtoI and an
       Evict complete while two reads wait at the RRT port
       (``sla_cmp_behind_reads``). The RRT changes offered shared grants to
       use-once grants while Evict Cmps fill the Cmp input queue and RSP and
       DAT credit are held, and each arrives with state
       I (``sla_use_once_offer``). Every CompAck the controller sends is
       timed against that bound in every case.
     - written
   * - ``sla_backpressure``
     - Random traffic with a slow socket and slow units, then with all
       socket credits, the RSP credits alone and the REQ credits alone
       withheld. The first-response bound is not checked in this test.
     - written
   * - ``sla_reset``
     - Reset in mid-traffic and a request in the first cycle after reset.
     - written
   * - ``sla_random_1``, ``sla_random_2``
     - Random traffic in both directions on two seeds. The testbench
       checks credits, tags, Defer before the deferred response, data
       values and beat order, CompAck matching, tag reuse only after the
       CompAck, the granted state of every deferred response, no snoop of a
       line before the socket has sent that line's CompAck, and the
       first-response bound for Defers and error completions, counting only
       edges with credit on the response's own channel. One write in ten
       carries poisoned beats, and the poison
       reports must match them in number, each naming one of their
       addresses.
     - written
   * - ``sla_credit_hold``
     - Random traffic with backpressure on every side, then with the
       socket's DAT credit held and with the RRT taking no request, under
       the first-response bound.
     - written
   * - ``sla_rsp_one_credit``
     - Random traffic from eight stimulus seeds (or the one given with
       ``+stim=N``) with a socket that has one RSP buffer and frees it 0 to
       20 cycles after each use, under the first-response and CompAck
       bounds.
     - written
   * - ``sla_cmp_behind_data``
     - A socket with two DAT buffers, each freed 0 to 20 cycles after use,
       sends rounds of three reads and a WbMtoI or Evict among random
       traffic. Every Cmp that the RRT hands over must reach the socket
       within ``SL_FIRST_RSP_BOUND`` edges with RSP credit, while its
       lines wait for DAT credit.
     - written
   * - ``sla_posted_behind_write``, ``sla_evict_behind_writeback``
     - A socket with one RSP buffer, freed 0 to 20 cycles after use, sends
       completion data for 56 home tracker reads ahead of its write data,
       so that six or more CompAcks are owed and DAT credit is held back.
       It then sends a UcWr and an IntMsg to the same node, or a WbMtoI and
       an Evict. The Cmp of the second request must reach the socket within
       ``SL_FIRST_RSP_BOUND`` edges with RSP credit from that request,
       while the write's data waits at the socket, and the run fails unless
       six CompAcks were owed in that time.
   * - ``sla_cmp_data_room``
     - RdShared and then UcRd requests are sent, one every ten cycles, while
       the socket holds DAT credit, until each stand-in tracker keeps a
       completion with data. Both data room flags must be clear while the
       stand-in trackers still keep completions with data, and a WbMtoI, an
       Evict, a UcWr and an IntMsg sent then must complete within 120
       cycles. The stand-in trackers load a completion with data only while
       the flag is set, and ``bnc_sla_chk`` asserts in every ``sla_`` test
       that such an offer always finds room in the data queue.
     - written
   * - ``ucm_directed``
     - Uncached unit with a testbench model of the link agent, the pool,
       the address map, the remote targets and the local socket. A posted
       write completes before its target answers, and a read of the same
       register behind it returns the written value. A fast destination
       completes while a slow one is outstanding. An IntMsg behind a UcWr
       to the same node completes while the write waits for its buffer,
       and neither is sent before the buffer arrives. Reads to six slow nodes
       with writes behind them, operations refused by the target (UcErr),
       and a node that never answers: the read times out within
       ``UC_TIMEOUT`` + 64 cycles, later operations to that node fail at
       once without a packet and are logged, the late answer frees its
       buffer and the node is used again. At the target, each refusal
       class is logged with its detail and answered UcErr, and an IntMsg
       in a coherent range is performed.
     - written
   * - ``ucm_random_1``, ``ucm_random_2``
     - Random reads, writes and messages on both sides at once, with and
       without backpressure and pool grants withheld, the second with slow
       answers to two destinations. Expected read values come from socket
       order at the source and from arrival order at the target, so any
       reordering shows as a wrong value. Reservations and buffers are
       counted in classes UC (write data) and UC_RD (reads), every buffer
       must be freed in the class it was taken in, and both counts must
       return to zero. The testbench hands on an
       operation only against a socket REQ credit, which the unit gives back
       as it frees the entry, and every credit must be back after the
       drain. The first test ends with random traffic while one node stops
       answering: its first operation, a read, times out, every later one
       fails at once, and its late answer makes it usable again.
     - written
   * - ``ucm_reset``
     - Reset in mid-traffic. Nothing leaves or is taken while reset is
       asserted, and traffic starts again in the first cycle after it.
     - written
   * - ``ucm_posted_behind_data``
     - The link agent model's data queue of four fills to its room flag, as while the
       socket holds DAT credit, and reads to four nodes complete. A UcWr
       and then an IntMsg must each be handed over within 9 cycles of the
       unit taking it, the edges that the link agent leaves of
       ``SL_FIRST_RSP_BOUND``.
     - written

Top-level directed tests
------------------------

All top-level tests run under ``make test`` on four nodes.

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Test
     - Case
     - Status
   * - ``top_remote_read``
     - A core reads a remote line in HOME. Defer, DataS, deferred response,
       CompAck.
     - written
   * - ``top_remote_write``
     - A core writes a remote line in FRESH with two sharers. DataM with the
       ack count, Invs acked to the requester.
     - written
   * - ``top_upgrade``
     - A sharer named by an exact pointer upgrades and gets GrantM without
       data. A second sharer that lost its copy gets DataM.
     - written
   * - ``top_three_hop``
     - A read and a write of a line that another node holds in M. Data goes
       from the owner straight to the requester, and the line goes home on a
       read.
     - written
   * - ``top_inv_sharers``
     - A write to a line with three remote sharers and a local copy.
     - written
   * - ``top_writeback``
     - A remote M line written back by the socket. PutM, WbAck, the home
       writes its socket.
     - written
   * - ``top_merged_reads``
     - Reads of one remote line from different cores of one socket merge into
       one RRT entry and complete from one DataS.
     - written
   * - ``top_reset_first_access``
     - An APB access, the socket's first credit returns and an idle flit on
       every fabric input, all sampled at the first edge after reset ends,
       and a socket request issued in that cycle. APB answers, the socket
       request waits for its credit, and the first request after enable
       completes.
     - written
   * - ``top_local_remote_race_home``, ``_fresh``, ``_gone``
     - A local core upgrades a line in the same cycle as a remote RdOwn for
       it arrives at the home, with both arrival orders, for a line in HOME,
       FRESH and GONE (one test each). The local store is placed from the
       RdOwn's issue to 30 cycles after its first flit reaches the home's
       fabric input, one cycle apart. For FRESH and GONE the two
       meet when the socket's SnpInv and the RdOwn reach the controller's
       inputs, for HOME when the core's store and the controller's RdOwn
       reach the socket, because the controller holds no copy to snoop. The
       test fails unless the rounds meet in the same cycle and one and two
       cycles apart in each order, and both orders of service occur. The
       store served second must complete with the first one's data: the
       RdOwn's DataM carries the local write, or the socket's SnpInv is
       answered with the remote write.
     - written
   * - ``top_inv_merge``
     - The switch holds back DataS for a read. A write from another node sends
       an Inv, which is acked first. A second read at the first node issued
       after the Inv must not merge and must see the new data.
     - written
   * - ``top_wb_cross_wb_first``
     - The socket's WbMtoI reaches the controller before a FwdRdOwn for the
       line. The forward is served from the writeback entry without a
       snoop.
     - written
   * - ``top_wb_cross_snoop_first``
     - A FwdRdOwn sets the snoop-pending mark and snoops the socket, which has
       just sent WbMtoI. The socket answers with data, and the WbMtoI is
       completed with no PutM.
     - written
   * - ``top_race_gone_read``
     - A remote read of a GONE line while a local core writes it. The waiting
       socket snoop is served before the home's WbMtoS, which is dropped.
     - written
   * - ``top_one_vector_upgrade``
     - With the fabric-side node model, a line in pair-vector mode whose
       requester's pair is marked. The Upgrade is delayed while the
       requester is invalidated and its pair is marked again. It must get
       DataM.
     - written
   * - ``top_one_overflow_inv``
     - Pointer overflow to the pair vector, then a write that invalidates
       partners that never shared. Their Invs are acked from an RLD miss.
     - written
   * - ``top_evict_upgrade_before_ptr``, ``_after_ptr``,
       ``_before_vec``, ``_after_vec``
     - An export directory eviction's back-invalidation crosses an Upgrade
       from the invalidated node 1, which is held once in an exact pointer
       and once in pair-vector mode with node models 4 to 7 as further
       sharers. Node 3 fills the rest of the line's set and then reads new
       lines of the set, one at a time, until the switch catches the Inv of
       node 1's line. The switch holds the Upgrade meanwhile. In the
       ``_before`` cases the Upgrade reaches the home while the Inv is still
       held. In the ``_after`` cases the Inv reaches node 1 first and the
       switch holds every InvAck of the eviction, so the eviction is still
       open when the Upgrade reaches the home. The log gives the cycle in
       which each of the two reached its controller. In both orders no grant
       reaches node 1 for 300 cycles after the Upgrade has arrived. The
       Upgrade then gets DataM with an ack count of zero after the Inv, the
       store leaves the core in M, exactly the expected nodes get an Inv
       naming the home, and every node reads the stored data. The ``_vec``
       cases need node numbers past four and run on the wide build.
     - written
   * - ``top_evict_upgrade_inv_in_home``
     - The same crossing with the Upgrade reaching the home while the
       eviction's Inv is still inside the home. Node 1 shares the line and
       node 2 the other fifteen lines of its set, and the switch holds the
       Upgrade. The switch then stops returning node 0's FWD credits, and
       stores of node 3 to lines of other sets that node 2 shares use them
       up until one store's Inv stays in node 0. Stores from nodes 1, 2 and
       3 to nine of the fifteen lines keep their ways busy on their Invs,
       so the victim search can take only the line and six others, and seven
       reads of new lines of the set evict the line among them. The test
       fails if a forward leaves node 0 in that time or a store finishes.
       The Upgrade is then let through, and no grant reaches node 1 for 300
       cycles. Once the credits return, the Inv of the line must leave node
       0 after the Upgrade arrived, name the home, and be followed by DataM
       with an ack count of zero, and every node reads the data back.
     - written
   * - ``top_evict_buffer_full``
     - Node 3 fills ``EVICT_ENTRIES`` sets of home 0 and reads one more line
       in each, and the switch holds every victim's Inv, so every eviction
       entry waits for its InvAck. A read of a new line from node 2 must not
       complete for 2,000 cycles, while a store of node 0 to a line that node
       2 shares, which the home's socket snoops, completes. Exactly
       ``EVICT_ENTRIES`` back-invalidations are sent. Once the Invs are
       released the waiting read completes, every victim is acked, and every
       node reads every line.
     - written
   * - ``top_evict_putm_before_recall``, ``top_evict_putm_after_recall``
     - Node 2 owns a line of home 0, node 3 reads new lines of its set until
       the line is the victim, and the switch holds the recall (FwdRdOwn
       naming the home). Node 2's socket then writes the line back. In the
       first case the PutM reaches the home while the recall is held and no
       WbAck may be sent for 300 cycles. In the second the switch holds the
       PutM and the recall reaches node 2 first, which must answer it from
       the writeback's data. In both the home gets HomeData from node 2, one
       recall is sent, the PutM gets a WbAck with ``stale`` set, and every
       node reads node 2's data.
     - written
   * - ``top_evict_sharers_ptr``, ``top_evict_sharers_vec``
     - A line of home 0 shared by nodes 1 to 3 in exact pointers, or by
       nodes 1 to 6 in the pair vector with node models past four, is
       evicted by reads of new lines in its set. Exactly the expected nodes
       (in the vector case node 7 too, which never shared) get an Inv naming
       the home and ack it, no core keeps the line, and a write from node 1
       afterwards gets DataM with an ack count of zero and sends no Inv. The
       ``_vec`` case runs on the wide build.
     - written
   * - ``top_ecc_exd``
     - Correctable and uncorrectable errors injected through the register
       interface into the export directory. A correctable error is logged
       and scrubbed. A request that misses in a set with an uncorrectable
       way gets ErrRsp or poisoned data and is never granted.
     - written
   * - ``top_ecc_rld``
     - The same for the remote-line directory. An Inv or forward that misses
       in a set with an uncorrectable way still snoops the socket.
     - written
   * - ``top_crc_replay_full``
     - The switch corrupts a data packet while the sender's replay buffer is
       full, and then corrupts the idle flit carrying the nak. The replay
       timer recovers and no data is lost or duplicated.
     - written
   * - ``top_uc_write_read``
     - An uncached write followed by a read to the same remote register
       returns the written value, for whole and partial writes and for every
       ordered pair of nodes. While the switch holds the UcData of a read to
       one node, a write and a read to another node complete.
     - written
   * - ``top_int_msg``
     - Two rounds of interrupt messages between every ordered pair of nodes.
       Each target socket takes each source's vectors once and in order.
     - written
   * - ``top_uc_timeout``
     - The switch holds a UcRd, so its target never answers. The read
       completes with ``error`` and a poisoned beat between
       ``UC_TIMEOUT.CYCLES`` and ``UC_TIMEOUT.CYCLES`` + 64 cycles after its
       request flit, and ``TIMEOUT`` is logged with its address and
       destination. While the target is silent, an IntMsg and two reads to
       it are completed at once and logged, and a read to another node
       completes normally. After the late UcData is released and dropped,
       a write and a read to the target work again. A UcRd in a coherent
       range is refused and logged as ``DECODE``.
     - written
   * - ``top_poison_e2e``
     - A poisoned store is written back and reaches the home socket's memory
       with the poison of each beat. Poisoned home memory reaches a remote
       reader's socket. A poisoned line held in M is read three-hop, so the
       reader and the home memory get it poisoned, and is taken three-hop by
       a writer. Each controller's ``POISON`` log counts every poisoned line
       it received and holds the first one's address and source.
     - written
   * - ``top_compack_hold``
     - Node 0's socket writes back remote lines while the other nodes read
       and write its local lines. In the first round its write beats wait 24
       cycles after their messages and the completions of the controller's
       reads pass them, in the second they go at once with completions right
       behind. The socket model checks the CompAck bound.
     - written
   * - ``top_ras_apb``
     - Event counters after reads and after a full export directory set,
       against the counts in the switch log, and their clear on write.
       Correctable and uncorrectable errors injected through ``ERR_INJECT``
       into both directories, a poisoned line, a bad CRC, a link failure at a
       replay limit of 1, an uncached decode error and an uncached timeout.
       Each log is read back over APB with its address, count and detail,
       and cleared. ``irq_err`` is raised, masked, raised again and cleared,
       and a cleared status captures the next address.
     - written
   * - ``top_registers``
     - Reset value and access type of every register, ``pslverr`` outside
       the map, error logs and ``irq_err`` driven by real errors, event
       counters against the reference model's counts.
     - not yet written
   * - ``top_decode_error``
     - Socket requests to a local address, to no range and to a range whose
       firewall excludes the requester. Error completion, poisoned read data
       and a log entry at the refusing node.
     - written
   * - ``top_poison``
     - A poisoned memory beat at the home is read by remote nodes and the
       home's own cores and granted to a writer. A poisoned store is read
       three-hop, sent home and written back. Every packet and socket
       completion carries the poison of each beat, and each controller's
       ``POISON`` log counts every poisoned line it received, with the first
       line's address and source.
     - written
   * - ``top_upgrade_recall``
     - An Upgrade crossing an RLD recall of the same line. The RLD never picks
       a line with an active RRT entry, and an Upgrade whose line is missing
       or being recalled goes out as RdOwn and gets DataM.
     - written
   * - ``top_request_behind_putm``
     - The switch delays a recall's PutM while the socket issues RdOwn for
       the same line. The RdOwn waits until the WbAck, and no old data
       reaches memory.
     - written
   * - ``top_home_contention``
     - Nodes 0, 2 and 3 read, write and evict 24 to 32 lines of node 1 at
       random (400 operations each, a core evicting four in ten lines it
       has just stored to), while node 1's own cores run 200 operations on
       the same lines, with a fixed fabric latency of 20 cycles. The test
       fails unless RdShared, RdOwn and PutM reached node 1, node 1 sent
       forwards and its socket snooped the controller, and every node then
       reads every line.
     - written
   * - ``top_inv_before_deferred``
     - An Inv reaches a node after its DataS arrived but before the deferred
       response is sent (socket data channel held without credits). The
       deferred response grants I and the RLD keeps no copy.
     - written
   * - ``top_recall_forward_cycle``
     - RdOwn requests to three lines in full RLD sets, every recall entry
       busy, and many readers of the same lines at the home. Requests wait
       before sending, and everything completes within the bound.
     - written
   * - ``top_home_wb_cross_snoop``
     - The local write is issued in the cycle in which the home's WbMtoS
       after a FwdRdShared leaves the controller, and node 0's socket link
       has 12 cycles of wire delay, so in each of the 24 rounds the socket's
       snoop crosses the WbMtoS on the wire. The test fails if a round
       does not cross. The socket applies the WbMtoS while its snoop is
       open, and the local write survives.
     - written
   * - ``top_one_vector_skip_home``
     - Pair-vector invalidation where the home's own pair is marked, for a
       request and for an eviction. No Inv goes to the home and the ack
       count matches the Invs sent. The switch model refuses a packet
       addressed to its sender.
     - written

Counterexample tests
--------------------

Each counterexample of the protocol models ("Protocol state tables",
section "Counterexamples") becomes a directed top-level test on the small
parameter set. The socket model and the switch model hold back chosen
messages so that the crossing happens as the model found it.

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Test
     - Case and check
     - Status
   * - ``top_cex_recall_wb``
     - The socket sends WbMtoI for a line while a request in the same full
       RLD set recalls it. In the first part the socket sends the WbMtoI
       when the recall snoop reaches it, so the snoop is open. In six more
       rounds the socket writes back the whole set 0 to 10 cycles after the
       request that recalls, so that the victim's WbMtoI can arrive before
       the recall snoop is sent. Which of the two a round reaches is not
       seen at the ports. Every WbMtoI gets Cmp and each line sends at most
       one PutM. Once the home has sent the WbAck of a PutM and its socket
       has taken the write, the PutM must have carried the written data and
       the home's memory must hold it. In the six rounds each line is
       stored and evicted by the same core, and each written-back line is an
       operation of the reference model from its Evict until its home has
       taken the PutM, so a PutM that never leaves fails by the model's
       completion bound.
     - written
   * - ``top_cex_read_before_answer``
     - The socket answers a FwdRdOwn snoop and at once sends RdShared for the
       line, which reaches the controller before the answer. The RdShared is
       accepted and returns the new owner's data.
     - written
   * - ``top_cex_evict_before_answer``
     - A FwdRdShared snoop leaves the socket in S, and the socket's Evict of
       the line reaches the controller before the answer. The Evict
       completes, and a later Inv of the line is acked without a socket
       snoop.
     - written
   * - ``top_cex_wb_cmp_overtakes``
     - At the home, a PutM is written to the socket with WbMtoI while the
       socket's SnpData for a local read is in flight, and the socket's Cmp
       reaches the HT before the snoop. The snoop is answered without data,
       and the local read returns the written data.
     - written
   * - ``top_cex_sharer_data``
     - After a FwdRdShared the socket applies the home's WbMtoS, holds its
       Cmp, and snoops the line with SnpInv for a local write. The
       controller holds the snoop while the Cmp is held (400 cycles), then
       answers it without data once the Cmp arrives, and the local write
       survives.
     - written
   * - ``top_cex_wb_before_snoop``
     - A FwdRdOwn reaches the ISE while the socket's CompAck for the line is
       held back, and the socket sends WbMtoI before it. The WbMtoI gets Cmp
       with no PutM, and the requester gets DataM with the written data.
     - written
   * - ``top_cex_victim_update``
     - Seventeen lines of one export directory set are read from remote
       nodes, so that an allocation needs a victim while the final update
       of another line of the set is in flight. The victim is never a busy
       line and every later read sees the newest data. The blocking bank
       cannot reach the model's failure, so this test guards the busy marks.
     - written

Random tests
------------

Random tests run from fixed seeds under ``make test``. Each mixes local and
remote traffic from every core with backpressure on every channel, switch
reordering and random latency. The sockets stall their inputs at random and
in bursts of up to 16 cycles on REQ and SNP and 40 cycles on RSP and DAT.
They offer one REQ, two SNP and two RSP credits, and now and then withhold
their SNP credit returns for 60 to 300 cycles, so that the controller runs
out of credit on every channel. A core that has stored to a remote line
evicts it next with a chance of one in four, so that every socket sends
WbMtoI.

At the end of each random test the testbench prints what the traffic reached
and fails if any of the following never happened: local and remote loads,
stores and evictions at every socket; RdShared, RdOwn, Upgrade, WbMtoI,
Evict and socket snoops from every socket; controller reads and snoops to
every socket; a controller writeback to a home socket; an edge at which the
controller held no credit, for each of the four channels at every socket;
a packet overtaking an older one of the same network to the same node in
the switch, for each network; an ownership grant with data checked; and in
the CRC tests a corrupted flit.

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Test
     - Traffic
     - Status
   * - ``top_random_1`` to ``top_random_7``
     - Loads, stores, evictions and writebacks over a few hot lines and a
       wide range, on seven fixed seeds.
     - written
   * - ``top_random_poison``
     - The same traffic with one store in ten writing poisoned beats. Every
       load checks the poison of each beat, and each controller's
       ``POISON`` count must equal the poisoned lines its socket and the
       switch sent it.
     - written
   * - ``top_random_full``
     - The same traffic at the default parameter set.
     - written
   * - ``top_random_full_dir``
     - The test uses 64 of the 512 sets of both directories, spread so that
       every set index bit changes. Every node first streams reads of new
       remote lines in those sets, a third to each other home and 16 at a
       time, for at least 40,960 cycles (the completion bound and 8,192
       more, so that a read held back by the stream is seen to miss the
       bound) and until it has read 3,072. Each home then has had about
       3,072 new lines for the 1,024 ways of those sets, so each of them has
       overflowed three times. Random traffic then runs over a working set of
       three times the export directory of each home (24,576 lines a home,
       all in those sets) with six hot lines a home drawn about a third of
       the time. Every 5,000 cycles the test prints each home's new lines and
       the Invs and recalls naming it, and the loads checked. Every home must
       evict during the fill and during the random traffic. This is the full
       length, and the CI form is shorter (see CI forms and full lengths
       below).
     - written
   * - ``top_random_crc``, ``top_random_crc_2``
     - CRC errors injected on random data, control and idle flits on both
       ports, on two fixed seeds.
     - written
   * - ``top_uc_random``
     - Uncached reads, posted writes (one in twenty poisoned) and interrupt
       messages from every node to random other nodes, eight in flight per
       socket, mixed with coherent traffic under the random tests' switch
       reordering and backpressure. The reference model checks the order and
       every read, and the ``POISON`` counts are checked.
     - written
   * - ``top_ucs_pool_fill``
     - Every node queues bursts of four UcWr and a UcRd per register, with
       node 0 a slow target (up to 120 cycles per operation on its socket)
       for the other three. Every read returns the writes performed before
       it, the reads of each source and destination complete in socket order
       and within ``REQ_COMPLETION_BOUND`` of their request flits, and no
       target socket ever holds more than eight operations or more than one
       UcRd. Each source must run out of socket REQ credit behind the slow
       target.
     - written
   * - ``top_ucs_silent_coherent``
     - With ``UC_TIMEOUT`` at 800 the switch holds the first UcWr from node
       1 to node 3, while node 1 also runs coherent traffic and sends
       operations to node 2. The coherent requests and the operations to
       node 2 complete, every UcRd to node 3 fails and its posted operations
       get a clean Cmp, and ``TIMEOUT`` counts all eight with the first
       address and the destination. With ``UC_TIMEOUT`` at 0, eight posted
       writes to the held node leave the socket no REQ credit and a coherent
       read waits until the hold is released. The socket's REQ credits at
       rest are the same before and after.
     - written
   * - ``top_ucs_int_order``
     - Every source sends every target a UcWr and an IntMsg in turn, with a
       UcRd after every fourth message, under the random tests' switch
       reordering. When a target's socket takes an interrupt, the registers
       of its source hold exactly the writes queued ahead of it.
     - written
   * - ``top_ucs_error_logs``
     - ``UC_TIMEOUT`` reset value and width. Uncached requests refused at
       the source for the wrong kind, for no range and for a range homed on
       the node, and at the target by its firewall (UcErr). Each ``DECODE``
       log is read with its count, first address and detail, the first
       address is kept until the status is cleared, and ``irq_err`` is
       raised, masked and cleared. A poisoned UcWr and the UcRd behind it
       are logged as ``POISON`` twice at the source and twice at the target.
     - written
   * - ``top_reset_mid_traffic``
     - Two resets of the whole machine, each at a seed-dependent cycle of
       random traffic. Every controller and model restarts. In the first
       cycle after each reset ends, every node gets an APB read, the
       socket's first credit returns and an idle flit on each fabric input,
       and every socket queues a request, which waits for its credit and
       must complete after enable. Traffic then starts again.
     - written

The four-node tests are built for four parameter sets. The small set is
``NUM_NODES`` 4, ``RRT_ENTRIES`` 16, 512 sets, one bank, ``LB_ENTRIES`` 64
and ``EVICT_ENTRIES`` 8. The throughput set (``top_tput``) has ``NUM_NODES``
4, ``RRT_ENTRIES`` 128, 512 sets, four banks, ``LB_ENTRIES`` 256 and
``EVICT_ENTRIES`` 32, is compiled at -O1, and runs only ``top_throughput``
and ``top_throughput_evict``. The wide set is the same with ``NUM_NODES``
8, and runs the ``_vec`` cases of the eviction crossing and
``top_evict_sharers_vec``, whose node models take node numbers 4 to 7. The
full set uses every default and runs ``top_random_full``. The throughput,
wide and full builds take tens of minutes, so their tests run under ``make
test-long``, outside ``make test`` and CI. Each build compiles only its own
tests. The test dispatch lists every test inside the block of its build's
define (``BNC_TB_SMALL``, ``BNC_TB_TPUT``, ``BNC_TB_WIDE`` or
``BNC_TB_FULL``, set in ``dv/top/test.mk``), so you add a four-node test with one line in that block
and its name in the build's list in ``dv/top/test.mk``. A test that a build
does not list stops at once as an unknown test of that build. The cases whose fabric-side node models raise the node count past
four run on the one-controller builds below. The unit tests
of the directory bank and the RRT also run at the top of each range
(``EXD_SETS`` 8192, ``RRT_ENTRIES`` 128). Lint covers every shipped
parameter set.

CI forms and full lengths
-------------------------

A four-node test that ran for many minutes has a shorter CI form, which
``make test`` runs, and its full length, which ``make test-long`` runs under
the same name with ``_long`` added (``top_random_1_long``). Both forms take
the stimulus seed from the name without ``_long`` and make the same checks,
and the CI form runs fewer operations or rounds. The plusarg
``+length=<n>`` replaces the operation count of either form, so that you can
try another length on the same build.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Test
     - CI form
     - Full length
   * - ``top_random_1`` to ``top_random_7``
     - 500 operations a socket, in which a core evicts one remote line in
       five just after loading it
     - 1,500 operations a socket
   * - ``top_random_crc`` and ``top_random_crc_2``
     - 450 operations a socket, with the same evictions
     - 800 operations a socket
   * - ``top_random_poison``
     - 350 operations a socket, with the same evictions
     - 1,000 operations a socket
   * - ``top_reset_mid_traffic``
     - 200 operations a socket after the first reset and 150 after the
       second
     - 600 and 400
   * - ``top_local_remote_race_home`` and ``_gone``
     - The local store at 13 offsets, from 6 cycles before to 6 after the
       offset at which both requests meet in the same cycle
     - The local store at every offset from 30 cycles before the RdOwn's
       arrival to 30 after
   * - ``top_random_full_dir``
     - Fill of 16 sets to twice their ways, then 300 random operations a
       socket, in which a core evicts one remote line in five just after
       loading it
     - Fill of 64 sets to three times their ways and for at least 40,960
       cycles, then 1,500 random operations a socket

A socket sends Evict only for a line that its core holds alone in S or E,
and a short random run can end without one at some socket. Without the
added evictions, ``top_random_1`` failed its stimulus check on node 1, and
CI forms of 300 operations for the CRC test and of 350 for the poison test
failed theirs in the same way. With the evictions, 300 operations of
``top_random_crc`` still left node 1 never out of DAT credit, so the CRC
tests run 450, at which node 1 ran out of DAT credit on 10 edges only. The
full lengths draw evictions at random only.

The race tests' CI form finds the offset at which both requests meet in the
same cycle from its first round, because the meeting cycle moves one for
one with the offset. ``top_local_remote_race_fresh`` has no CI form and
always sweeps every offset. Its RdOwn is served first only where the
meeting cycle jumps (from 15 to 43 cycles at ``d70888d``), 16 offsets past
the same-cycle meeting, and a CI form around that meeting reached only one
order and failed. The fill of the CI form of ``top_random_full_dir`` ends
when every node has read its lines, so it cannot show a read that the
stream holds back for longer than the completion bound. Only the full
length can.

The random working set of ``top_random_full_dir`` is three times each home's
export directory, so a core almost never draws a line it already holds, and
a random eviction rarely finds a clean line to give up. In 300 and in 600
operations a socket, node 0 sent no Evict and the stimulus check failed. The
CI form therefore has each core evict one remote line in five right after
loading it, which sends an Evict when no other core of the socket holds the
line. With that, every socket sent 16 to 21 Evicts on the seed of its name.
The full length draws these evictions at random only.

One-controller tests
--------------------

The one-controller testbench (``bnc_tb_one``) holds one controller as node 0
with its socket model. Every other node of the machine is a fabric-side node
model behind the switch model, which keeps its own link layer for each port.
Nodes 1 to 3 also act as behavioral homes of their own lines, so the
controller's requester side has homes to talk to. A node model never requests
a line that it homes. A node model answers a forward at once unless a test
tells it to hold forwards for a random time and, with a given chance, to
write back a line it owns while it holds that line's forward. It acks an Inv
at once too, unless a test tells it to answer Invs a random number of cycles
after they arrive, and it keeps its copy until it answers. The reference
model checks every load of the socket
and of every node model. The testbench builds much faster than the four-node
one, so it carries the cases that need node numbers past four and the
parameter ranges.

The stimulus seed of a one-controller test is made from its name unless
you give ``+seed=<n>``. ``make test-<name> SEED=<n>`` changes only
Verilator's seed and so the random initial state of the RTL, not the
traffic.

Each parameter is taken to both ends of its range over three builds, and
``DIR_BANKS`` to 1, 2 and 4. The ``one_high`` build uses the shipped default
of every parameter. Every build runs the ``remote``, ``evict`` and ``random``
cases, and every test of a build runs the same binary with its own ``+case``
plusarg.

.. list-table::
   :header-rows: 1
   :widths: 12 50 38

   * - Build
     - Parameters
     - Tests
   * - ``one_low``
     - ``NUM_NODES`` 4, ``RRT_ENTRIES`` 16, ``EXD_SETS`` 512, ``RLD_SETS``
       8192, ``DIR_BANKS`` 1, ``LB_ENTRIES`` 64, ``EVICT_ENTRIES`` 8
     - ``top_one_low_home``, ``top_one_low_remote``, ``top_one_low_evict``,
       ``top_one_low_random``, ``top_one_reset_alone``,
       ``top_one_reset_alone_stream``, ``top_one_low_home_contention``,
       ``top_one_low_home_held_forwards`` and
       the ``top_one_cross_*`` tests
   * - ``one_mid``
     - ``NUM_NODES`` 32, ``RRT_ENTRIES`` 128, 512 sets in both directories,
       ``DIR_BANKS`` 2, ``LB_ENTRIES`` 256, ``EVICT_ENTRIES`` 64
     - ``top_one_vector_skip_home``, ``top_one_vector_upgrade``,
       ``top_one_overflow_inv``, ``top_one_decode_fabric``,
       ``top_one_refused_victim``, ``top_one_mid_remote``,
       ``top_one_mid_evict``, ``top_one_mid_random``
   * - ``one_high``
     - ``NUM_NODES`` 32, ``RRT_ENTRIES`` 128, ``EXD_SETS`` 8192, ``RLD_SETS``
       8192, ``DIR_BANKS`` 4, ``LB_ENTRIES`` 256, ``EVICT_ENTRIES`` 32
     - ``top_one_high_home``, ``top_one_high_remote``,
       ``top_one_high_evict``, ``top_one_high_random``,
       ``top_one_home_throughput``, ``top_one_req_throughput``,
       ``top_one_exd_victim_burst``

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Case
     - Check
     - Status
   * - ``home``
     - Node models read a HOME line, add a sharer, upgrade it (GrantM with
       an ack count of 1), read it while GONE (FwdRdShared, data to the
       requester and home), write it from FRESH and from GONE, and write it
       back. The socket then reads it.
     - written
   * - ``remote``
     - The socket reads, upgrades and writes lines homed by node models, and
       a node model reads a line the socket owns. The socket then streams
       four times ``RRT_ENTRIES`` reads of new lines with twice
       ``RRT_ENTRIES`` outstanding, while the switch holds every response
       for 16 times ``RRT_ENTRIES`` cycles. A read whose RdShared has left
       the controller and whose data has not come back holds a tracker
       entry and a pool buffer. The number of such reads, counted at the
       ports every cycle, must reach the lower of ``RRT_ENTRIES`` and the
       pool's limit in "Architecture", Line buffer pool (12 at
       ``LB_ENTRIES`` 64), and never pass it. Last, 24 lines
       of one RLD set are read or written, and once they drain the socket
       may hold at most 16 of them.
     - written
   * - ``evict``
     - Node models read or write 48 lines of one export directory set at
       once, so evictions queue for the eviction buffer. At least 31
       back-invalidations or recalls must be sent. Once the lines drain and
       no packet has crossed the fabric for 1,000 cycles, the node models
       may hold at most 16 of them. The wait is needed because the home
       evicts a victim after the request that displaced it has completed.
     - written
   * - ``random``
     - Random loads, stores and evictions from the socket and a node model
       for every other node of the build (3 or 31) over lines of four homes,
       with backpressure, reordering and random latency, then a read sweep.
       While the traffic runs, node models write and then evict hot lines of
       the controller's home, one pair at a time, until two PutM have
       reached it. A node model seldom still owns a line when it draws an
       eviction for it, so the random draws alone left some runs without a
       PutM at the home. The test fails unless the controller sent RdShared,
       RdOwn or Upgrade, and PutM, received each of them as home (from the
       last node too), sent Invs and forwards as home, and received both as
       a sharer.
     - written
   * - ``home_contention``
     - The node models take 24 to 32 lines of the controller's home in
       turn, and in each of four rounds the next node reads every line
       while its owner writes it back. REQ and RSP take 20 cycles and FWD
       200, as a remote owner that snoops its socket would, so each PutM
       crosses a forward and waits at the home behind the line's read. The
       node models then run 300 random loads, stores and evictions each on
       the same lines, and the socket's cores run beside both phases. The
       test fails unless RdShared, RdOwn and PutM reached the home, the
       home sent forwards and Invs, and the socket snooped the controller.
       If no operation completes for nearly the watchdog limit, it prints
       the busy home tracker entries, the pool's class usage and the packet
       layer's REQ credit state before the watchdog stops it. The plusargs
       ``+depth=``, ``+fwd_latency=``, ``+store_pct=``, ``+evict_pct=``
       and ``+socket_pct=`` change the node models' queue depth (4), the
       FWD latency, the node models' store and eviction shares (35 and 25)
       and the socket's share of the operations (one sixth).
     - written
   * - ``home_held_forwards``
     - The three node models run 800 random loads, stores and evictions
       each (half stores, a tenth evictions) on 24 to 32 lines of the
       controller's home, 16 queued per node model, and the socket's cores
       run a quarter of all operations on the same lines. Every fabric
       latency is 20 cycles. A node model holds each forward 100 to 400
       cycles and writes the line back as soon as the forward arrives if it
       owns it, so its PutM waits at the home behind the read that the
       forward serves and behind the reads linked after it. Without the
       bound on PutMs at the home ("Architecture", Line buffer pool), the
       PutMs and the packet layer's stock then hold every HT buffer and the
       home stops. The test fails unless RdShared, RdOwn and PutM reached
       the home, forwards were held, PutMs were sent under a held forward
       and the socket snooped the controller. It prints its progress every
       5,000 cycles, the most PutMs held in home tracker entries, and the
       busy home tracker entries, pool usage and REQ credit state once the
       controller has sent no fabric packet for 5,000 cycles. The plusargs
       ``+ops=``, ``+depth=``, ``+hold_min=``, ``+hold_max=``,
       ``+putm_pct=``, ``+socket_pct=``, ``+store_pct=`` and
       ``+evict_pct=`` change these settings.
     - written
   * - ``vector_skip_home``
     - Pair-vector invalidation where the home's own pair, the requester's
       pair and a pair holding a node at the node count are marked, for two
       writes and for an eviction. Exactly the expected nodes get an Inv
       and the ack count matches.
     - written
   * - ``vector_upgrade``
     - Review case R4 twice: an Upgrade held in the switch while its node is
       invalidated and its pair is marked again must get DataM.
     - written
   * - ``overflow_inv``
     - Pointer overflow and a write that invalidates a partner that never
       shared, once at the controller's home and once with the controller
       as that partner, which must ack once without snooping its socket.
     - written
   * - ``decode_fabric``
     - A fabric request for a line the controller does not home, and one
       from a node outside the range's firewall, get ErrRsp and a DECODE log
       entry. Traffic goes on.
     - written
   * - ``refused_victim``
     - Sixteen lines of one export directory set are read by node models and
       left idle. A RdOwn from a node outside the firewall to a HOME line of
       that set gets ErrRsp, and none of the sixteen lines is invalidated or
       recalled. In the read sweep that follows, the excluded node's loads
       of the set may complete with ErrRsp.
     - written
   * - ``reset_alone``, ``reset_alone_stream``
     - See below.
     - written
   * - ``home_throughput``
     - See below.
     - written
   * - ``cross_inv_data``
     - The socket's WbMtoI of a line crosses the snoop of a FwdRdShared, and
       the socket takes in no RSP message, so the WbMtoI stays outstanding
       for want of RSP credit. Node 1 then reads up to nine lines that the
       socket owns, so the snoop engine serves other forwards. Read
       completions of other lines wait in the controller while an Upgrade
       from the reader sends the controller an Inv, whose snoop the socket
       answers with the WbMtoI's data. The reference model checks every
       read, no PutM may follow the WbMtoI, and at least one of the twelve
       rounds must snoop the socket for the Inv.
     - written
   * - ``cross_regrant_wb``
     - The socket answers the snoop of a FwdRdOwn and sends RdOwn for the
       line in the same cycle. Once granted M again, it writes the line back
       after 0 to 260 cycles. The WbMtoI must send PutM within 4,000 cycles,
       and a read from another node must see the socket's write. The 36
       rounds run with fixed and spread fabric latency, under a stream of
       reads, and with the random backpressure of the ``random`` case.
     - written
   * - ``cross_wb_stale``, ``cross_wb_stale_light``
     - The socket holds sixteen lines of one RLD set and writes one back
       just before or after a FwdRdOwn for node 2, or a recall by the home,
       reaches the controller, while new lines of the set are streamed (10
       a round with 10 at once, or 4 with 3 at once in the light form).
       Every operation must complete, and the next read of the line must
       send RdShared. At least one of the 48 rounds must answer the snoop
       with the WbMtoI's data.
     - written
   * - ``cross_putm_error``
     - Node 1 answers every request and PutM of 20 lost lines with ErrRsp.
       After each PutM gets ErrRsp, the socket's read of the line must send
       RdShared within ``REQ_COMPLETION_BOUND`` cycles and end in an error
       completion after its Defer. A writeback of another line must then
       still send PutM.
     - written
   * - ``cross_compack_forward``
     - The socket's RdOwn completion waits in the controller for DAT credit,
       and the socket holds its CompAck for half of ``SL_FIRST_RSP_BOUND``,
       while a FwdRdOwn for the line arrives. The socket model fails the run
       if the snoop reaches it before the CompAck has reached the
       controller.
     - written
   * - ``cross_compack_recall``, ``cross_set_stress``
     - Random traffic from the socket and the node models over 24 lines of
       one RLD set, with slow snoop answers and input bursts, so that
       recalls and forwards meet completions waiting for their CompAck. The
       socket model judges the CompAck rule at its port. ``cross_set_stress``
       runs the same traffic four times, after a machine reset each, on the
       model seeds 12, 17, 21 and 23.
     - written
   * - ``cross_parked_forward``
     - Three socket cores write remote lines of one RLD set, 40 rounds each
       (``+rounds=``). In every round the switch holds the DataM of the
       core's RdOwn and the FwdRdOwn that the home sends next (a recall by
       the home or a write from another node model), and delivers the
       forward 0 to 23 cycles ahead of the DataM. The core writes the line
       back 0 to 119 cycles after its data, then reads and evicts it. The
       fourth core and the node models load, store and evict 24 more lines
       of the set (``+pool=``), more than the set has ways, so allocations
       in the set take victims while the forwards wait. No PutM of the
       line may leave after the controller's answer to the forward, and the
       core's read must send RdShared and complete within
       ``REQ_COMPLETION_BOUND``. At least one WbMtoI must be sent.
     - written
   * - ``exd_victim_burst``
     - Runs on the ``one_high`` build with 15 node models (``+readers=``),
       which answer every Inv 100 to 400 cycles after it arrives. They read
       16 local lines in each of ``EVICT_ENTRIES`` + 8 export directory
       sets and then, at once, two more lines in each set, so that every set
       evicts twice. Every victim has one sharer, so the controller must
       send at least one Inv for each. The socket then writes every line,
       with Invs answered within 40 cycles to keep the run short, and the
       node models read them all back. The reference model fails the run if
       the socket takes M while a node model still holds the line, or if a
       node model reads a stale value. The test runs three such phases
       (``+phases=``), each after a machine reset, and each hands the second
       reads to the node models with another offset, which changes the order
       in which they reach the controller.
     - written

The builds were last timed with ``VL_JOBS=2`` on a shared machine of eight
cores with a load of 25 to 45, where the four-node build at the default
parameters took 4393 s beside them. Each time is the wall time of the build
alone, as the test log gives it.

.. list-table::
   :header-rows: 1

   * - Build
     - Started by
     - Build time
   * - ``one_low``
     - ``make test-top_one_low_remote``
     - 923 s, and 696 s at a load of 25
   * - ``one_mid``
     - ``make test-top_one_mid_remote`` and the other ``one_mid`` tests
     - 1700 s
   * - ``one_high``
     - ``make test-top_one_high_remote``
     - 1560 s

Verilator writes 40 MB of C++ in 126 files for the ``one_low`` build,
against 118 MB in 699 files for the small four-node build. Three builds of
this size do not fit the ten minutes that CI aims at unless they run on idle
cores in parallel.

Reset of the controller alone
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_one_reset_alone`` and ``top_one_reset_alone_stream`` check the lone
reset as "Interface", section "Reset and start-up", states it. In the first,
random traffic runs between the controller and the node models. In the
second, the socket streams reads of remote lines while every node model reads
lines of node 0. The controller alone is then held in reset for 20 cycles
while every input carries a random flit (good CRC on the fabric) and an APB
access is held open. Only its own socket model restarts. The switch, its
link ends and the node models keep their state. The test checks:

- every output takes its reset value from the second reset edge,
- an APB read of ``ID`` whose setup phase is in the first cycle after reset
  completes, the socket's first credit returns and a random flit on each
  fabric input are sampled at the first edge after reset, and a socket read
  issued in that cycle on each port waits for its credits,
- ``STATUS``, ``ERR_STATUS``, ``LINK_STATUS`` and ``LINK_CTRL`` read their
  reset values,
- after the controller is enabled again with ``TIMEOUT`` 200 and ``LIMIT``
  4, both ports show ``FAILED`` and not ``UP`` within 1000 cycles, with a
  ``LINK_FATAL`` log entry and ``irq_err``,
- the switch side replays its stored flits at least four times by its own
  timer with none acked,
- from the first reset edge on, no sequenced flit from the controller is
  accepted by the switch, no home
  request reaches it (``EVENT[1]`` is 0), its socket is never snooped, and
  the reads that need node 0 never complete,
- 72 operations between node models on lines that never met node 0 complete,
  checked by the reference model.

Home-only throughput
~~~~~~~~~~~~~~~~~~~~

``top_one_home_throughput`` runs on the ``one_high`` build with 31 node
models. They offer 0.45 requests per cycle to the controller's home over
4096 lines, which fit the export directory. A line that a node model holds
in S gets an Upgrade, one it holds in I a RdShared (60 %) or a RdOwn, so
lines pass through HOME, FRESH and GONE. After 2000 cycles of warm-up the
test counts completed requests over 8000 cycles and reports the sustained
rate. It fails when the backlog of offered but uncompleted requests grows by
more than 64 over the window. It also counts the operations that the HT
sends to the export directory over the window, by code, and reports them per
completed request. It fails if the window holds more than two operations
for every request completed in it or still open at its end. In the
common case a request costs one lookup. The test also prints the home legs
of the RdShared requests that arrive in the window ("Read legs"), from the
controller's fabric ports and its socket port only.

Requester throughput
~~~~~~~~~~~~~~~~~~~~

``top_one_req_throughput`` runs on the ``one_high`` build. The socket model
streams RdShared requests for 6,000 new remote lines, spread over three node
models as homes, as fast as the link agent takes them. The switch latency
is set so that one unloaded read takes 240 cycles from its request flit
leaving the controller to the first flit of its data coming back, and the
test fails if the measured round trip differs. After 2000 cycles of warm-up
it counts completed reads over 8000 cycles and fails below 0.45 per cycle.
It also reports the socket data channel and message slots, fabric flits per
port, the RLD operations per read and the cycles in which the RRT's RLD port
was not ready. The RRT's occupancy, its mean entry lifetime and the entries
by state come from the counters of ``bnc_rrt_stat_chk``, which is bound to
``bnc_rrt`` and read at the start and end of the window. The test prints
the requester's read legs ("Read legs") from the controller's ports, with
two probe reads at the final switch latency as the unloaded figures.

Link, bound and register cases
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests run on the ``one_low`` build unless their name holds ``high``.
The socket model's own checks judge the response bounds: every first
response and CompAck within ``SL_FIRST_RSP_BOUND`` edges at which the
controller held credit of the response's channel, and every request and
socket snoop completed within ``REQ_COMPLETION_BOUND``.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Stimulus and check
   * - ``top_one_low_snoop_req_buffer_1``, ``_2`` and the ``high`` pair
     - The socket offers one or two REQ credits and keeps a controller
       RdShared or RdOwn in its buffer while its own snoop of that line is
       open, with the requests behind it. Three node models and the socket's cores read and write 24
       local lines. Every socket snoop must be answered within the
       completion bound, and at least one read must have been held.
   * - ``top_one_low_snoop_behind_write``
     - The socket has one REQ buffer and keeps the home tracker's RdShared
       of a local line in it behind its own SnpInv of that line, which it
       holds on the link until five WbMtoS of other lines wait behind the
       buffer, the last at the tracker's port. The SnpInv must be answered
       within the completion bound, and every read and write must then
       complete.
   * - ``top_one_low_req_buffer_late``
     - The socket has one REQ buffer, returns its credit 0 to 20 cycles
       after the buffer is freed and holds controller reads behind its own
       snoops, while its cores and three node models use 12 local and 12
       remote lines. The test fails unless a read was held, a credit came
       back late and a snoop reached the tracker's intake while a socket
       write waited at the port. It passed with stimulus seeds 1 to 9 on
       the tracker that held snoops back behind a waiting write, so it does
       not reach the order of ``top_one_low_snoop_behind_write``.
   * - ``top_one_low_home_many_lines``
     - Three node models read, take and write back 28 local lines at a fixed
       fabric latency, three quarters of all operations, while the socket's
       cores use the same lines. The home must go on serving.
   * - ``top_one_high_wb_behind_writebacks``
     - The socket writes back 32 remote lines held in M while each PutM
       takes 300 to 800 cycles to reach its home. Every WbMtoI must get its
       Cmp within the bound, and more WbMtoIs than the RRT has writeback
       entries must be open at once. On the ``one_low`` build the pool lets
       no more than 9 be open, so the case is run only on ``one_high``.
   * - ``top_one_low_cmp_behind_reads``
     - An Evict and a WbMtoI follow 40 reads of remote lines whose homes
       answer after 600 cycles. Their Cmps must meet the first-response
       bound.
   * - ``top_one_high_wb_behind_full_cat``
     - The socket streams 384 reads of new remote lines, 128 open at a time,
       with a response latency of 150 cycles, and sends each CompAck 50
       cycles after its completion (``+ack_delay=``, 0 sends them at once).
       A WbMtoI of a line held in M follows the 16th completion. Its Cmp
       must meet the first-response bound, and the CompAck table must have
       been full.
   * - ``top_one_high_inv_victim_reorder``
     - Each of 64 rounds puts one remote line in S at the socket in a
       directory set whose other 15 ways belong to reads held at the switch,
       then reads five new lines of one set in the next bank and a new line
       of the first set, which takes the S line as its victim. Node 3 writes
       the S line at a lead over the reads that moves by one cycle a round
       (``+first_lead=``, ``+rounds=``, and ``+row_reads=`` for the number
       of reads of the other bank). The test fails if the controller's
       InvAck for the line reaches the switch while the socket holds it, and
       the reference model fails the run if node 3 takes M while the socket
       still holds S.
   * - ``top_one_low_rsp_credit_2``, ``top_one_high_rsp_credit_1``, ``_2``
     - The socket offers one or two RSP credits and returns each 0 to 20
       cycles after use, under random traffic over lines of every home.
   * - ``top_one_low_dat_credit_2`` and the ``high`` form
     - The socket offers two DAT credits and 16 of every other kind and
       returns each credit 0 to 20 cycles after use. Random traffic with
       every node of the build under the stressed models, a stream of 400
       reads of new remote lines, socket cores that write back or evict
       many of the remote lines they have just stored to or loaded, and
       node models that write and evict often, the controller's lines
       twice as often as others, keep DAT busy while WbMtoI and Evict wait
       for their Cmps. Each round restarts the machine with new model seeds
       (three rounds on ``one_low``, one on ``one_high``, whose 31 node
       models make each round several times longer), and a round fails
       unless the socket sent WbMtoI and Evict and the controller ran out
       of DAT credit.
   * - ``top_one_low_rsp_credit_1_uc`` and the ``high`` form
     - The socket offers one RSP credit and 16 of every other kind and
       returns each credit 0 to 20 cycles after use. Three node models
       read and write the controller's lines, so CompAcks owed to the
       socket pile up, while the socket's cores use lines of every home and
       the socket sends UcWr and IntMsg to the node models, 0 to 8 cycles
       apart (``+uc_gap=``), for as long as its cores have operations left.
       A UcRd of one written register per target ends each of three
       rounds, and a round fails unless UcWr and IntMsg were sent and six
       CompAcks were owed at once. ``+link_trace=N`` prints the socket's
       queues and credits every N cycles.
   * - ``top_one_low_merged_read_inv``
     - The socket reads one remote line 4 to 16 times at once, and node 3
       writes the line 0 to 18 cycles after the first merged completion has
       arrived. The socket takes data and responses in bursts and offers one
       RSP credit. The reference model checks every load, and at least one
       completion must have become a use-once grant.
   * - ``top_one_apb_unaligned``
     - Reads and writes at byte offsets 1 to 3 of a word complete with
       ``pslverr``, reads return 0 and writes change nothing.
   * - ``top_one_req_timeout_log``
     - A socket read whose RdShared the switch holds. ``ERR_STATUS.TIMEOUT``
       must not be set before ``REQ_COMPLETION_BOUND`` cycles after the
       request left the socket, and must be set within 2,048 cycles after
       that, a margin that the test chooses.
   * - ``top_one_replay_period``
     - With the ack of port 0 held by the switch and one read stored,
       replays must start exactly ``LINK_CTRL.TIMEOUT`` cycles apart, for
       80, 203 and 214.
   * - ``top_one_nak_nothing_stored``
     - With ``LIMIT`` 1 and nothing stored, one corrupted idle flit makes the
       switch nak once. No replay, no ``FAILED``, no ``LINK_FATAL`` and
       ``EVENT[3]`` 0 are expected.
   * - ``top_one_timeout_lowered``
     - ``TIMEOUT`` 2000 is lowered to 44 after 123 stalled cycles. A replay
       must start within 8 cycles of the write, a margin that the test chooses.
   * - ``top_one_limit_lowered``
     - ``LIMIT`` 0 is raised to 3 after 9 or more replays of a stall. The
       port must fail within two more timeouts.

Read legs
~~~~~~~~~

``top_throughput`` and ``top_throughput_evict`` split every remote read
requested in the measurement window into legs, timed at the controllers'
ports by the edge that samples each flit. A read is told apart by its line,
because a stream never reads a line twice, and its home is the one that the
reference model's address map gives. The events are the socket's RdShared
at the requester, the Defer for it, the RdShared leaving the requester's
fabric port and arriving at the home's, the home's socket read of the line,
the first beat of its data from the home's socket, the data head leaving
the home toward the requester and arriving at the requester's port, and the
last beat of the completion at the requester's socket port. The legs are
the spans between consecutive events, with the fabric round trip and the
whole read as totals. Each leg is printed as its mean and 99th percentile
over the window's reads and as its mean per requester. The unloaded figures
come from one probe read per pair of nodes at the final switch latency.

An entry's free is not seen at the ports, so the leg from the last data
beat to the next read that the tracker accepts is taken from the REQ credits.
The link agent returns a request's REQ credit when the request leaves its
dispatch ("Interface", Link credits), so each REQ credit returned to the
socket is taken as the dispatch of the oldest request that has not had its
credit back. That span is printed as its own leg. A last data beat counts
as a free while the oldest such request has waited longer than an unloaded
request (the unloaded dispatch leg plus two cycles), and each later
acceptance of a request that waited that long is matched with the oldest
free before it. An acceptance with no free before it is dropped, and the
frees left unmatched are printed. A recorder is started only on an idle
link after the first credit offer, so that every credit it sees belongs to
a request it saw. A request that waited in dispatch for something other
than an entry, such as a burst of four requests in one flit, can take a
free and shorten this leg.

The one-controller tests print the same legs. ``top_one_req_throughput``
sees only the requester's ports, so the home and fabric legs have no
samples there. ``top_one_home_throughput`` opens a RdShared at the
controller's fabric port and closes it when its data leaves the controller.
A read served by a forward never leaves the home with data, so a later read
of the same line starts its record again.

Testbench self-tests
--------------------

These tests check the testbench models against independent code or against
faults planted in a behavioral stand-in. They exercise no RTL and are not
tests of the design. The planted faults are deliberate test bugs in the
stand-ins, switched on only by their own self-test.

.. list-table::
   :header-rows: 1
   :widths: 28 54 18

   * - Test
     - Check
     - Status
   * - ``top_selftest_crc``
     - The testbench CRC-32C gives the check values in "Interface" and
       agrees with a byte-table CRC written apart from it.
     - written
   * - ``top_selftest_link``
     - Two testbench link ends back to back with errors on every flit kind.
       Every flit is delivered once, and errors and replays occur.
     - written
   * - ``top_selftest_switch``
     - Node stubs send random packets through the switch model with
       reordering and held credits. Every packet is delivered once and
       unchanged.
     - written
   * - ``top_selftest_socket``
     - The socket model against a behavioral controller stand-in, with
       random traffic checked by the reference model.
     - written
   * - ``top_selftest_socket_stale``
     - The stand-in serves some reads from a stale copy. The reference model
       must catch it.
     - written
   * - ``top_selftest_socket_late``
     - The stand-in answers some reads late and without Defer. The socket
       model must report the first-response bound.
     - written
   * - ``top_selftest_socket_slow``
     - The stand-in completes some deferred reads after the completion bound,
       which the test shortens to 3000 cycles. The socket model must report
       the completion bound.
     - written
   * - ``top_selftest_socket_stale_grant``
     - The stand-in answers some RdOwn and Upgrade requests with a stale
       copy. The reference model must catch the grant data.
     - written
   * - ``top_selftest_socket_poison_added``, ``_poison_dropped``
     - The stand-in poisons clean read data, or loses the poison of the
       socket's writebacks because it keeps none. The reference model must
       catch the poison on a later load.
     - written
   * - ``top_selftest_socket_compack_edge``
     - The stand-in snoops each line in the cycle in which the CompAck of
       its read arrives, the earliest that the CompAck rule allows. The
       socket model must not report it.
     - written
   * - ``top_selftest_socket_early_snoop``
     - The stand-in snoops some lines whose CompAck has not yet arrived. The
       socket model must report the CompAck rule at its port.
     - written
   * - ``top_selftest_fnode``
     - The fabric-side node models against a behavioral home: the delayed
       Upgrade of review case R4, then random traffic with CRC errors and
       reordering.
     - written
   * - ``top_selftest_fnode_grant``, ``top_selftest_fnode_inv``
     - The behavioral home grants without data, or leaves out an Inv. The
       node models and the reference model must catch it.
     - written
   * - ``top_selftest_ref_uc``
     - The reference model's uncached checks driven directly: a write and a
       read of it, and a timed-out write that is dropped or performed late
       before a read, which must pass.
     - written
   * - ``top_selftest_ref_uc_unperformed``, ``_order``, ``_stale``
     - A read completes before its target performed it, a read is performed
       ahead of the write before it, or a read returns a value older than
       the write performed before it. The reference model must catch each.
     - written

Measurements
------------

The top-level testbench measures the specification's targets and fails when
one is missed.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - What is measured
     - Limit
   * - ``top_latency``
     - Request path with no load: clock edges from the edge that samples the
       socket request flit at the controller's input to the edge that
       samples the first flit of the fabric packet at its output. Home path:
       clock edges from the edge that samples a request's first flit at a
       fabric input to the edge that samples the socket request flit at the
       output. Both are measured on every node and both ports.
     - 12 and 16 cycles
   * - ``top_throughput``
     - On the throughput build, all four nodes stream reads of 7,000 new remote
       lines each, spread over the other three homes, with a switch latency
       that makes the unloaded fabric round trip 240 cycles and the working
       set inside the directories. Over 8,000 cycles after 3,000 cycles of
       warm-up it reports per node the line reads completed per cycle, the
       socket data beats and message slots used per cycle in each
       direction, the fabric flits per cycle in and out of each port, and
       the remote reads open and their mean lifetime. A read is open at the
       socket port from its request flit to the last flit of its
       completion, when the RRT frees its entry, so these two figures stand
       for the RRT's occupancy and entry lifetime, with the reads that wait
       in the link agent for an entry. It also prints the read legs (see
       "Read legs"). Every load is checked by the reference model.
     - at least 0.45 on every node
   * - ``top_throughput_evict``
     - The same traffic, but every node first completes 10,240 reads, so
       that each home has had more new lines than its export directory at
       512 sets holds, and the window then runs with both directories full.
       Every home must send back-invalidations in the window. The rate is
       reported and not compared with the target.
     - reported only

Every figure quoted in the README names the make target that measured it.

Reference model checks
----------------------

The reference model sees every socket request, completion and cache state
change through the socket models.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - Load value
     - A load returns the value of one of the writes to that line that were
       current between its issue and its completion. The data of an
       ownership grant (RdOwn, or Upgrade answered with data) is checked the
       same way, because a real store keeps the rest of the line.
   * - Ownership
     - At every cycle each line has one writer or any number of readers
       across all sockets.
   * - Exactly once
     - Every request is completed once, never lost and never duplicated.
   * - Completion bound
     - Every request completes within the bound stated in "Interface", and
       every request or snoop gets its first response within the first
       response bound.
   * - Uncached order
     - Uncached operations to one destination complete in socket order, and
       a read after a write to the same register returns the written value.
   * - Poison
     - Poisoned data arrives poisoned and is never replaced by clean data.
       The poison of each beat is part of the value that a load or grant
       checks.

The reference model makes the load value, ownership, exactly-once, completion
and poison checks. The socket model checks the first-response bound and the
CompAck bound at the controller's ports as "Interface", section "Response
bounds", counts them. It leaves out each edge for which the controller held
no credit of the channel that the response actually came on (RSP or DAT),
allowing for the wire delay between the model and the controller.
For the uncached order check each source writes only its own registers at
a target, so the target's socket model tells the source from the address.
The reference model queues each operation per source and destination when
it leaves the source socket, and the target must perform the oldest one
that has not failed, with the same opcode, address, byte enables and data.
A failed operation ahead of that one may also be performed, because an
operation that timed out was sent and can still arrive late. The failed
operations ahead of the one performed are then dropped.
A read must return the enabled bytes and poison that the writes performed
at its target before it left, so a write that timed out or was refused
counts only if it was performed. A read that completes without an error
must have been performed at its target. The top-level tests of the uncached path also check at the
fabric ports that a source sends an operation to a destination only after
the previous one there has been answered. The unit test of the uncached path
checks the same order against its own socket-order model.

The socket model judges the CompAck rule where a snoop reaches its port. A
snoop of a line is an error if a read completion of that line (its first
beat, or its Cmp) reached the port in an earlier flit or earlier in the same
flit, and its CompAck had not been sampled by the controller at an edge
before the one at which the snoop was sent.

Checker modules
---------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Checker
     - Assertions
   * - ``bnc_sla_chk``
     - Every handshake holds its valid and payload until taken, except that
       an offered RRT completion may change its state alone from S to I (a
       use-once grant after an Inv) and a read offered to the RRT may give
       way to a WbMtoI or Evict. Credits never exceed the initial offer, no
       credit is offered in reset or before enable, no message is sent
       without a credit, first response within
       its bound, no snoop placed behind a sent completion of its line that
       waits for its CompAck, and no snoop taken while a queued completion of
       its line still grants a copy. Every CompAck the controller owes its
       socket leaves within ``SL_FIRST_RSP_BOUND`` cycles with RSP credit
       of the flit that brought the completion, timed at the link ports. No
       owed CompAck is held in two places of the packer, and each holding
       stage is filled a cycle after the stage before it has a tag. The snoop
       arrival flag to the home tracker is raised exactly while a snoop sits
       in the input flop.
   * - ``bnc_amap_chk``
     - At most one range hits, the result is stable for two stages.
   * - ``bnc_rrt_chk``
     - One owner entry per line, no merge after an Inv, no request sent
       before its RLD way is secured, at most one parked forward per entry,
       no writeback poll issued or answered before every RLD victim that
       left the directory ahead of the writeback's check has met the CAM,
       no read ready to send passed over by ``RRT_ENTRIES`` or more other
       reads of the send pick, and no waiting allocation retry or writeback
       poll passed over by as many others served in the retry window as
       there are request and writeback entries, and no waiting writeback
       check passed over by more bubble actions than there are writeback
       entries. Every completion answers an
       open socket request, and every waiting merged read is reached
       exactly once from the lists of the entries.
   * - ``bnc_rld_chk``
     - No busy or snoop-marked way chosen as victim, no two accesses to one
       row between read and write. An access of either client is answered
       by its bank only after every access of the other client to its line
       that was accepted before it, the ISE's counting as older within one
       cycle.
   * - ``bnc_rld_incl_chk``
     - Bound in ``bnc_top`` at the two client ports of the RLD. It follows
       each line's operations and checks both rules of "Architecture",
       "Entry formats": a way that an RRT allocation installed is never
       only unmarked, and once the socket has given a line up (an RRT
       writeback check or poll, or an RRT clear), no ISE update writes S or
       M to its way and no ISE unmark leaves it with either, until the RRT
       allocates or updates the line again.
       It is not bound in the directory's own testbench, whose random
       operations follow no client protocol.
   * - ``bnc_ht_chk``
     - One active entry per line, a chain of waiting entries in which no
       entry is named by two links, the ack count equals the Invs sent, no Inv
       to the home's own node, no GrantM unless an exact pointer names the
       requester. No socket write first offered while a snoop is in the
       link agent's input flop, at the tracker's input, in the intake
       register or in ``RES``, nor a write of the line of a snoop in
       ``LNK``. No snoop answer while a socket write of its line waits at
       the port. No new snoop answer while answers are held for a waiting
       write, and the hold ends when a write is offered. The response output
       register holds exactly the responses taken and not sent, and each
       response to the home reaches its entry in the next cycle.
       A reservation request in flight belongs to a valid entry,
       every grant is applied to its entry, and a read that ``LNK`` places
       behind its line neither asks for a reservation nor keeps one
       without giving it back. No entry whose reservation is answered is
       claimed in that cycle. The socket request and snoop answer choices'
       flags equal their held entries' requests, and a socket write is
       offered only while its entry asks for it.
   * - ``bnc_ht_table_chk``
     - No free HT entry waiting for a pool reservation or buffer, and a
       snoop inserted behind exactly one active entry of its line.
   * - ``bnc_exd_chk``
     - Entry width within 60 bits, pointers valid below the node count, no
       two accesses to one row between read and write, no marked way chosen
       as victim. A shadow of the lines of every set, built from the
       answers, agrees with every hit and miss and never holds more lines
       than ways ("Architecture", Home directory sequencing).
   * - ``bnc_ise_chk``
     - Forwards matched against writeback and recall entries first, the
       snoop-pending mark set when a forward is taken, before the wait for
       the CompAck and before the snoop, no mark or unmark of a line while
       another job of that line holds the mark, at most two unread packets
       from a lent buffer, and a registered CompAck table query and its
       answer owned by an entry that waits for that answer, one query at a
       time.
   * - ``bnc_fpl_chk``
     - Sequence numbers in order, credits consumed on first send only, a
       replayed flit equal to the stored one, REQ never blocking FWD or RSP,
       a held pool buffer behind every data packet the open REQ and RSP
       credits allow, and no reservation ever cancelled.
   * - ``bnc_lbp_grant_chk``
     - Bound to the pool allocator. A buffer granted only while no client
       holds it and to one client a cycle, freed only while held, and
       every buffer in exactly one place (free, one stash slot or held).
   * - ``bnc_lbp_reserve_chk``
     - Bound to the reservation stage of every pool client
       (``bnc_lbp_reserve``). Each ask is at the pool in the next cycle with
       its class, each request at the pool is answered in the cycle after,
       and no answer or grant comes without a request. The checkers of the
       HT, the ISE, the RRT and the uncached path also assert that one
       entry, recall entry or side never has two reservation requests in
       flight, and those of the RRT, the packet layer and the link agent
       that a stock, counted with its requests in flight, never exceeds its
       size.
   * - ``bnc_lbp_chk``
     - No buffer allocated twice or freed twice, per-class minimums kept,
       reservations granted only to requests and at most one per class a
       cycle, the classes above their minimums within the shared part
       together, and a client that keeps asking while its class is under its
       minimum granted before six cycles have passed.
   * - ``bnc_ucm_chk``
     - Handshakes held until taken and never unknown, operations sent or
       failed in socket order per destination, at most one outstanding per
       destination and none sent to a silent one, at most two reads holding
       a reservation, every answer matched, exactly one completion per
       socket operation, and at the target only asked-for socket answers,
       one read at a time, and room in the queue for every request in the
       intake register and the map stages.
   * - ``bnc_csr_chk``
     - APB protocol, read-only fields unchanged by writes, address map
       registers read in the first access cycle and written in the cycle
       of ``pready``.
   * - common cell checkers
     - FIFO never pushed when full or popped when empty, its count and
       output checked against a queue model (order, no loss, no
       duplication, output valid while an item is held), arbiter one-hot
       grant, RAM never read and written in one cycle.

The checkers of the address map lookup, the CSR block, the socket link
agent, the packet layer, the directory bank pipeline and its ports, both
directories, the pool allocator and data banks, and those of the common
cells (FIFO, arbiter, find-first-set, SECDED decoder, RAM) are written. They
have not yet been compared with the list above. The checkers of the RRT, the
HT, the ISE and the uncached path are also written, and of these only the
uncached path's has been compared with the list above.

Planted faults
~~~~~~~~~~~~~~

Checks that no passing test reaches were shown to be live by planting a
fault in a copy of the tree, never in the product, and running the test
named below on that copy (seed 1). These are deliberate test bugs.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Fault planted in the copy
     - Test run
     - Result
   * - A use-once release only unmarks a way at I that its allocation hit
       (``bnc_rrt_entry``, the clear taken out).
     - ``rrt_directed``
     - Fails in the case ``late-look-use-once`` on the model's check that
       the directory keeps no way of a line granted only use-once. The
       earlier two-read use-once case passes on the copy.
   * - The retry window takes the lowest waiting entry, as before the
       windows were taken in turn (``bnc_rrt_dirq``).
     - ``rrt_directed``
     - Fails in ``fair-send`` at simulation time 94157 on
       ``a_timed_bubble_fair`` of ``bnc_rrt_chk`` (entry 19, a held
       writeback, passed over by 32 retries and polls), ahead of the
       testbench's watchdog.
   * - An allocation or early lookup that hits a way at I counts as a hit
       (``bnc_rrt_entry`` and ``bnc_rrt_look``).
     - ``rrt_directed``
     - Fails in the case ``late-upgrade``, in its variant with an early
       lookup, on the stand-in home's check that no Upgrade is sent while the
       line's way holds no permission.
   * - A request sent straight from its early lookup's answer takes a way at
       I as a hit (``bnc_rrt_send``, the way's permission left out).
     - ``rrt_directed``
     - Fails in the case ``late-upgrade``, in its variant whose lookup answer
       is held, on the stand-in home's check that no Upgrade is sent while
       the line's way holds no permission. Seed 2 fails the same way.
   * - A WbMtoI follows every recall entry of its line, including one whose
       snoop was answered without data before the WbMtoI arrived, as before
       that case was handled (``bnc_rrt_table``).
     - ``rrt_directed``
     - Fails in the case ``wb-behind-answered-recall`` on its check that no
       PutM is sent while the line is marked for a forward.
   * - A held writeback polls without waiting for the victims that left the
       directory before its check (``bnc_rrt_dirq``), with the two poll
       assertions of ``bnc_rrt_chk`` also taken out of the copy.
     - ``rrt_directed``
     - Fails in the case ``poll-behind-victims``: no PutM is sent for the
       written-back line, whose data is dropped. With the assertions left
       in, an earlier form of the case stopped on ``a_poll_after_victims``.
   * - A read refused behind a granted read that passed it the way only
       unmarks the way, as before that case was handled (``bnc_rrt_table``
       and ``bnc_rrt_cmp``).
     - ``rrt_directed``
     - Fails in the case ``error-behind-grant`` on its check that the way
       of a line the socket holds in S is at S.
   * - A refused Upgrade behind a granted read that passed it the way only
       unmarks the way, as before that case was handled
       (``bnc_rrt_table``).
     - ``rrt_directed``
     - Failed in the case ``error-upgrade-behind-grant`` on its check that
       the way of a line the socket holds in S is at S, on the RTL before
       the fix.
   * - A writeback or recall entry serves a forward from its buffer even
       when a recall got no data or the buffer is freed in that cycle, as
       before "Design review", case T5, was handled (``bnc_rrt_res``).
     - ``rrt_directed``
     - Fails in the case ``probe-empty-recall`` on ``a_lend_not_freed``.
   * - A read that ends use-once after an Inv, behind a granted read that
       passed it the way, only unmarks the way, as before that case was
       handled (``bnc_rrt_dirq``).
     - ``rrt_directed``
     - Fails in the case ``inv-behind-grant`` on its check that the
       directory keeps no way for the line after the use-once grant.
   * - A writeback whose check is in flight sends one poll right behind it,
       without waiting for the check's answer (``bnc_rrt_dirq``).
     - ``rrt_directed``
     - Fails in the burst case with 12 victims ahead on
       ``a_poll_answer_after_victims`` of ``bnc_rrt_chk``, because the
       poll's answer arrives before the writeback's own victim has met the
       CAM.
   * - Writeback entries never send their PutM and stay open
       (``bnc_rrt_send``).
     - ``top_cex_recall_wb``
     - Fails in the first round at simulation time 84361 on
       ``a_entry_freed`` of ``bnc_rrt_chk``, whose bound of 40,000 cycles
       ends before the reference model's completion bound of 65,536 cycles.
   * - A writeback entry whose check hits drops its data and ends without
       sending PutM (``bnc_rrt_entry``).
     - ``top_cex_recall_wb``
     - Fails in the first round on the reference model's completion bound
       (an Evict of line 0x264 open for 65,677 cycles), not on the
       watchdog, which this test sets to twice the bound.

Coverage
--------

``make coverage`` runs the tests again with Verilator's line and branch
coverage and its cover properties on, in a build folder of its own
(``build/coverage-run``), because the shared builds are not keyed by these
flags. Every run writes its counts to ``coverage.dat`` beside its log, and
the counts of the tests that passed are merged with ``verilator_coverage``.
The target prints the line and branch figures of each unit folder under
``rtl/`` and of the whole block, the cover points that were missed, and one
last line that begins with ``PASS coverage`` or ``FAIL coverage`` and gives
the block figures, the cover point counts, the number of tests merged and
the time the step took. The test step's own output goes to
``build/coverage/test.log``. ``COVERAGE_TESTS`` names the tests to run.
By default it holds every unit test and every one-controller test, and you
add four-node tests by name.

The step fails in each of these cases:

* the line or the branch figure of the block is under 90 %
* a cover point of the table below was not hit and is not listed with a
  reason, or is listed but was hit
* a test failed that ``dv/known_fail.txt`` does not list, or a test that
  passed wrote no data or data older than the RTL, the checkers or
  ``dv/coverage.vlt``
* an exclusion has no reason, or matches no point that was never reached

The line figure counts Verilator's line points, one for each block of
statements, and the branch figure counts its branch points, one for each arm
of an ``if`` and of a conditional operator. A point is counted once per
source position, so it is hit when any instance in any build reaches it.
Testbench and checker code is left out of the line and branch counts
(``dv/coverage.vlt``), and code that no build elaborates, such as a generate
branch that no tested parameter set selects, is not counted at all.
``make coverage`` writes the points that were never reached to
``build/coverage/uncovered.txt``, every cover point with its count to
``build/coverage/cover_points.txt`` and an annotated copy of each source to
``build/coverage/annotated``.

Exclusions are listed in ``dv/coverage_exclusions.txt``, one line range of
one file per line with its reason. An exclusion sets aside only the points
of its range that were never reached, because one line can hold a reached
and an unreached arm. A range may be excluded only when it is
an assertion-only line, a generate branch that a parameter disables, or a
defensive default that a checker assertion shows unreachable. A line is
never excluded only because no test reaches it. A cover point that no test
reaches is listed in the same file by name with its reason, and it then
does not fail the step.

A function that only computes a parameter's value (the CRC-32C matrix, the
SECDED masks, the packet layer's source and error class tables) runs while
Verilator elaborates the design, so its points are never counted. Such a
function is listed by name in the same file, and its whole body is then left
out. The step checks the claim. It fails when the function is called
anywhere but in the value of a ``localparam`` or ``parameter``, or when any
point of its body was reached.

An arm of an ``if`` or ``case`` whose only statement is a ``return`` reads
zero even when it is taken, and such arms stay in the figures as missed,
because no check shows that they run. In the packet layer's ``route_port``,
for example, the ``ROUTE_BOTH`` arm reads zero while ``cp_port_hash`` is hit.

Each cover point is a named ``cover property`` in a bound checker module.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Cover point
     - Event
   * - ``cp_read_merged``
     - A read merged into an active RRT entry.
   * - ``cp_forward_parked``
     - A forward parked in an RRT entry and released later.
   * - ``cp_use_once_grant``
     - A deferred response that grants I after an Inv.
   * - ``cp_stale_wback``
     - A WbAck with the stale flag.
   * - ``cp_upgrade_as_rdown``
     - An Upgrade sent as RdOwn.
   * - ``cp_rld_recall``
     - An RLD victim moved to a recall entry.
   * - ``cp_recall_entry_wait``
     - A request that waits for a free recall entry.
   * - ``cp_wait_behind_wb``
     - A request that waits behind a writeback or recall entry of its line.
   * - ``cp_snoop_meets_wb``
     - A socket WbMtoI that meets the snoop-pending mark or an open recall
       snoop and is completed without a PutM.
   * - ``cp_home_wb_dropped``
     - A home socket write dropped because a waiting socket snoop was served.
   * - ``cp_snoop_before_own``
     - A socket snoop at the home that meets the controller's outstanding
       socket request.
   * - ``cp_vector_mode``
     - An export directory entry converted to the pair vector.
   * - ``cp_vector_skip``
     - A vector-mode invalidation that skips the home, the requester or a node
       above the node count.
   * - ``cp_exd_evict_inv``
     - An export directory eviction with back-invalidation.
   * - ``cp_exd_evict_recall``
     - An export directory eviction with recall.
   * - ``cp_evict_buffer_full``
     - A request that waits because the eviction buffer is full.
   * - ``cp_bank_same_row``
     - Two accesses to one row held or forwarded in a bank.
   * - ``cp_ecc_correct_exd``
     - A correctable error corrected and scrubbed in the export directory.
   * - ``cp_ecc_correct_rld``
     - A correctable error corrected and scrubbed in the remote-line
       directory.
   * - ``cp_ecc_unknown``
     - A lookup reported unknown because of an uncorrectable way.
   * - ``cp_crc_nak``
     - A nak sent.
   * - ``cp_crc_nak_replay``
     - A replay started by a received nak.
   * - ``cp_replay_timer``
     - A replay started by the timer.
   * - ``cp_replay_buffer_full``
     - A replay started by a nak while the replay buffer is full.
   * - ``cp_replay_limit``
     - The replay limit reached and the link logged as failed.
   * - ``cp_credit_zero_req``, ``cp_credit_zero_snp``, ``cp_credit_zero_rsp``,
       ``cp_credit_zero_dat``
     - The controller's credit toward the socket on that channel falls to
       zero.
   * - ``cp_ack_credit_held``
     - The controller holds back DAT credit because six or more CompAcks are
       owed.
   * - ``cp_rsp_older_first``
     - An older Cmp or CompAck takes the RSP credit while a Defer waits.
   * - ``cp_credit_zero_vn_req``, ``cp_credit_zero_vn_fwd``,
       ``cp_credit_zero_vn_rsp``
     - The credit of that virtual network falls to zero on a fabric port.
   * - ``cp_pool_class_min``
     - A reservation refused because its class holds its minimum and the
       shared part is taken.
   * - ``cp_uc_two_destinations``
     - Uncached operations outstanding to two destinations at once.
   * - ``cp_port_hash``
     - A destination reached through both ports by the hash.

Formal proofs
-------------

``make formal`` runs SymbiYosys on small instances of the units whose
properties simulation reaches least easily. Each proof has a wrapper in
``formal/`` that instantiates the unit, drives its inputs freely within the
interface rules, which are stated as assumptions, and checks immediate
assertions under ``ifdef FORMAL``, because the proof tools take no longer
sequences. A second copy of each property is written as concurrent SVA in a
checker module and runs in every simulation. Each run is a task of an
``.sby`` file, and the target fails on any result other than a pass,
including a time-out after ``FORMAL_TIMEOUT`` seconds (600 by default).

Where a property is about every item, a buffer or an entry, the wrapper
follows one of them, chosen freely by the solver. Since any one can be
chosen, a pass covers them all and keeps the proof small.

.. list-table:: Runs of ``make formal``
   :header-rows: 1
   :widths: 18 20 38 14 10

   * - Run
     - Instance
     - Properties
     - Method
     - Result
   * - ``bnc_fifo:depth1`` to ``depth5``, ``depth8``
     - ``bnc_fifo``, 4 bits wide, ``DEPTH`` 1, 2, 3, 4, 5 and 8
     - A watched item leaves once, in order and unchanged, and stays
       counted until then. The count moves by the handshakes, stays within
       ``DEPTH``, and sets ``in_ready`` (from the second cycle after
       reset) and ``out_valid``.
     - unbounded, IC3 (``abc pdr``)
     - pass
   * - ``bnc_fifo:cover``
     - ``DEPTH`` 3
     - The FIFO full with the watched item last, and the watched item
       taken.
     - cover, 12 cycles
     - both reached
   * - ``bnc_lbp_alloc:prove``
     - ``bnc_lbp_alloc`` with 64 buffers and 6 clients
     - A watched buffer is in exactly one place (the free map, one stash
       slot or held by a client). It is granted only while no client holds
       it and to one client at a time. Every granted number is below the
       buffer count, and a reservation is granted only to a request.
     - unbounded, k-induction of depth 1
     - pass
   * - ``bnc_lbp_alloc:cover``
     - as above
     - The watched buffer granted again after it was freed.
     - cover, 12 cycles
     - reached
   * - ``bnc_fpl_link:prove``
     - One ``bnc_fpl_tx`` sending to one ``bnc_fpl_rx``, a replay buffer of
       4 flits, 2 FWD credits, replay timeout of 4 cycles, replay limit off
     - Forwards from one source leave the receiver once, in the order sent
       and with the opcode and number they were sent with, and nothing else
       leaves. The transmitter's credit count of each network stays between
       zero and the receiver's buffers of that network. The channel can drop
       any flit or flip one bit of it, and the return path can lose any flit
       with its ack, nak and credits, without limit.
     - unbounded, k-induction of depth 6 (``smtbmc yices``)
     - pass
   * - ``bnc_fpl_link:progress``
     - as above, at most two faults in a run
     - The properties above, and no forward waits 10 cycles in which the
       channel is clean and the sink is ready without one being taken.
     - bounded, 16 cycles (``abc bmc3``)
     - pass
   * - ``bnc_fpl_link:cover``
     - as above
     - A forward taken after a replay, two forwards taken, and every FWD
       credit spent after all of them were offered.
     - cover, 16 cycles
     - all reached
   * - ``bnc_sla_credit:bmc``
     - ``bnc_sla_pack`` with a socket of 64 buffers on each channel, the
       most that "Interface", Link credits lets the socket offer
     - For REQ, SNP, RSP and DAT, the credits the link agent counts, the
       messages or beats in the flit on the link, the socket's buffers
       holding one and those not yet offered add up to 64, so no count goes
       below zero or above the socket's buffers.
     - bounded, 12 cycles (``abc bmc3``)
     - pass
   * - ``bnc_sla_credit:prove``
     - as above
     - as above
     - unbounded, k-induction of depth 4 (``smtbmc yices``)
     - pass
   * - ``bnc_sla_credit:cover``
     - 64 buffers
     - A REQ message taken by the socket, and 63 REQ credits held.
     - cover, 14 cycles
     - both reached
   * - ``bnc_rrt:own``
     - ``bnc_rrt`` with 4 request entries, fewer than the 16 of the
       parameter range, and the package's 16 writeback entries and 32
       merged-read slots, two lines, socket tags 0 to 3, and the pool
       reservation stage of the side entries (``bnc_lbp_reserve``)
     - At most one entry of a line without a predecessor, and at most one
       request entry of a line sent and not yet released (``ST_GRANT``,
       ``ST_CMP`` or ``ST_RELEASE``). Every completion answers a socket
       request whose tag is open, so no read, merged or not, is answered
       twice. Every waiting merged read is the head of one entry's list or
       follows exactly one waiting read that is not a tail, and every list
       starts and ends on a waiting read, so none is dropped from its list
       or reached twice.
     - bounded, 10 cycles from reset (``abc bmc3``)
     - pass
   * - ``bnc_rrt:cover``
     - as above
     - A read merged, an entry linked behind another of its line, a
       request entry granted, a completion, and a merged read answered.
     - cover, 12 cycles
     - all reached
   * - ``bnc_ht_pick:prove``
     - ``bnc_ht_pick_launch`` with 6 entries, its request and write flag
       vectors registered from free next vectors as the entry table does,
       and free accepts and loads
     - The valid is asserted exactly while the held entry's registered
       request is set, so no entry is offered after its request has
       dropped, and the write flag equals the held entry's registered write
       request in every cycle.
     - unbounded (``abc pdr``)
     - pass
   * - ``bnc_ht_pick:cover``
     - as above
     - A held entry whose request drops, and a marked offer that waits.
     - cover, 10 cycles
     - both reached
   * - ``bnc_exd_sharers:prove``
     - ``bnc_exd_sharers`` at the package's 32 nodes and 4 pointer slots
     - An added sharer leaves an exact pointer or pair-vector state that
       keeps every earlier sharer and names the new one. A pointer result
       names exactly those nodes and no node twice, and a vector result
       names exactly their pairs. The pointers overflow to the vector only
       from four pointers that name four nodes other than the new one. The
       Inv targets are the named nodes below the node count other than the
       home and a valid requester, the Inv count is their number, and the
       requester is listed exactly when a valid requester is named by a
       pointer.
     - unbounded (``abc pdr`` after ``fraig``)
     - pass
   * - ``bnc_exd_sharers:cover``
     - as above
     - A pointer state that overflows to the vector, and a sharer added
       into a free pointer slot.
     - cover, 1 step
     - both reached
   * - ``bnc_ht:chain``, in ``make formal-long``
     - ``bnc_ht`` with the package's 64 entries and 8 eviction entries, four
       nodes, two lines
     - At most one active entry of a line, at most one tail of a line, and
       every link of the chain names a valid waiting entry of the same line,
       leaves no tail and names no entry that another link names.
     - bounded, 8 cycles from reset (``smtbmc yices``)
     - pass
   * - ``bnc_ht:cover``, in ``make formal-long``
     - as above
     - An entry waiting behind another of its line.
     - cover, 10 cycles
     - reached

``make formal`` starts its runs ``FORMAL_JOBS`` at a time, by default one
per core. In one ``make formal FORMAL_TIMEOUT=1200`` on the RTL of
``a42efc1``, every run above passed apart from ``bnc_sla_credit:bmc``, which
failed as expected, and the target took 583 s on 8 cores at a load of 22 to
26. The limit was raised for that run because, at the same load, an
earlier run with the default limit of 600 s stopped ``bnc_rrt:own`` and
an earlier form of ``bnc_fpl_link:cover``, whose credit cover went two
cycles deeper, at the limit. Each run's wall-clock time and the
processor time of its solver, without the Yosys steps that prepare the
design, were:

.. list-table:: Run times of ``make formal`` at a load of 22 to 26
   :header-rows: 1
   :widths: 40 30 30

   * - Run
     - Wall clock (s)
     - Solver time (s)
   * - ``bnc_fifo:depth1`` to ``depth5``, ``cover``
     - 2 to 16
     - 0 to 2
   * - ``bnc_fifo:depth8``
     - 132
     - 18
   * - ``bnc_lbp_alloc:prove``, ``cover``
     - 110, 124
     - 15, 18
   * - ``bnc_fpl_link:bmc``, ``progress``, ``cover``
     - 165, 162, 343
     - 27, 27, 93
   * - ``bnc_sla_credit:bmc``, ``prove``, ``cover``
     - 49, 15, 13
     - not recorded
   * - ``bnc_rrt:own``, ``cover``
     - 473, 360
     - 274, 166

Since the side entries of the RRT take their pool reservations through
``bnc_lbp_reserve``, the RRT runs read that file too. With it, on the RTL
of the head that added it, ``bnc_rrt:own`` passed in 325 s (268 s of
processor time) and ``bnc_rrt:cover`` in 245 s, both started together
with ``make formal-run`` on 8 cores at a load of about 18, and the cover
run reached its points at the same steps as before. The other runs were
not repeated on that RTL.

``bnc_fpl_link:prove`` was run by hand with SymbiYosys on 8 cores at a load
of about 80, with the same wrapper at induction depths 4 to 8. Depth 4
fails the induction step on the check of the flit queue's second word,
so it is not a proof, and depths 5, 6 and 8 pass. Depth 6 is used.

.. list-table:: Induction runs of the packet layer wrapper at a load of about 80
   :header-rows: 1
   :widths: 30 20 25 25

   * - Depth
     - Result
     - Wall clock (s)
     - Process time (s)
   * - 4
     - induction fails
     - 63
     - 14
   * - 5
     - pass
     - 1,200
     - 144
   * - 6
     - pass
     - 193
     - 53
   * - 8
     - pass
     - 294
     - 61

The wall-clock times vary far more than the process times because the
machine was shared. In one ``make formal-run`` of each of
``bnc_fpl_link:prove``, ``progress`` and ``cover`` at a load of about 90,
all three reached the 600 s limit. Started again with ``make formal-run
FORMAL_TIMEOUT=1800`` at the same load, ``prove`` passed in 195 s and
``progress`` in 176 s, and ``cover`` had no result by the end of the work.
The time of the whole ``make formal`` with the induction run is not known.

The machine was not idle for any run, so the time on 8 idle cores has not
been measured. The RRT proof sets it, with 274 s of solver time alone. The
covers show that the bounded runs reach what they check: the pool cover
reaches its buffer granted a second time at step 6, the packet layer cover
reaches every FWD credit spent at step 6, a forward taken after a replay at
step 9 and two forwards taken at step 11, and the RRT cover reaches the
steps given under "Remote request tracker".

Socket link credits
~~~~~~~~~~~~~~~~~~~

The link agent's wrapper stands in for the socket. The socket holds a
number of buffers on each channel, offers only buffers that it has not yet
offered, never offers in reset, and frees a buffer that holds a message at
any time, which makes it offerable again. The messages and beats are
counted in the flit that leaves the link agent, a cycle after the link
agent takes their credits. The proof reads the link agent's four credit
counters by name (``credit_req_q``, ``credit_snp_q``, ``credit_rsp_q`` and
``credit_dat_q`` of ``bnc_sla_pack``), because no port shows them.

The counters were 6 bits wide at first, so a socket that offered the 64
credits per channel that "Interface", Link credits allows wrapped the count
to 0 and stopped the channel for good (counterexample at step 11: 58 REQ
credits held and the last 6 offered). The counters are now 7 bits wide,
``credit_bound_a`` in ``bnc_sla_chk`` checks the 64 of the specification,
and both runs pass at 64 buffers. The top-level socket model offers at
most 16 per channel, so no simulation reaches the wrap.

Home tracker
~~~~~~~~~~~~

The home tracker's wrapper drives every input port freely in the same way,
with two lines, requests from nodes 1 and 2 and a few values of the other
fields. The export directory answers only an entry with an operation
outstanding, and the home socket answers only a tag with a request
outstanding. Without these two rules the run failed at step 7 on one
active entry per line and on an entry named by two links, in a trace in
which the directory answered from the first cycle after reset, before any
entry had asked. The trace was not followed further, so that failure is
put down to the unasked answers but not shown to come from them. A run
without the two rules at 8 cycles was started again twice on a machine at a
load of about 85. The ``smtbmc yices`` run was stopped after 22 minutes at
step 1, and the ``abc bmc3`` run was ended by the system while Yosys wrote
its AIG, so the trace is still not followed and the failure is neither
shown to be an artifact of the wrapper nor a fault of the tracker. The checks read the entry table through the
entry interface that ``bnc_ht_chk`` also reads (``ent.valid``,
``ent.linked``, ``ent.tail``, ``ent.next_valid``, ``ent.next``,
``ent.phase``, ``ent.lines``). The run takes 11 to 12 minutes of solver
time at 8 cycles, so it is in ``make formal-long``, which allows 2,400 s a
run, and not in ``make formal``. ``make formal-long`` passed on the RTL of
``a42efc1`` in 669 s at a load of 8 to 18, the chain run taking 643 s of
solver time and the cover run 205 s. With the fields module split and the
launched socket choices, the chain run passed in 332 s and the cover run in
93 s at a load of about 20. The cover run reaches an entry waiting behind another at step
6, so the chain is checked with a waiting entry in the last
cycles of the run only.

Remote request tracker
~~~~~~~~~~~~~~~~~~~~~~

The tracker's wrapper drives every input port freely, with socket
addresses, fabric answers, directory answers, recalls, probes and pool
grants limited to two lines and to a few values of the fields that the
properties do not read (tags 0 to 3, pool buffers 0 to 3, directory ways 0
and 1, fixed source and destination nodes). The socket never reuses an open
tag, sends only RdShared, RdOwn, Upgrade, WbMtoI and Evict, and the link
agent reports a completion sent only after it was handed one. No other
rule of the fabric, the directory or the pool is assumed, so the proof
also covers answers that those units would not give. The ownership checks
read the entry state that ``bnc_rrt`` names for its checkers (``valid_q``,
``state_q``, ``line_q``, ``is_req``, ``has_prev_q``), and the merged-read
check reads ``waiter_valid_q`` of ``bnc_rrt``, the lists' heads and tails
(``view.wl_any_q``, ``view.wl_head_q``, ``view.wl_tail_q``) and the links
between waiting reads (``ev.waiter_next``). The cover run reaches a read
merged at step 3, an entry linked behind another at step 4, a request
entry granted and a first completion at step 5, and a merged read answered
at step 9, all within the 10 cycles of the proof.

The pool proof reads the allocator's free map and stashes by name, as
``bnc_lbp_chk`` does, because no port shows where a free buffer is. The
pool clients must free only buffers they hold and return only reservations
that are held. The ID of a freed buffer is not tied to the client that was
granted it, because the packet layer frees buffers that others allocated.

In the packet layer wrapper the return path is a register that either
passes the receiver's ack, nak and credits to the transmitter or loses them.
A nak is taken from the receiver in the cycle it is raised, as the far
transmitter puts it into its next flit, so a lost return flit is also a lost
nak and only the timer brings the replay. Flipped bits are placed in the
payload, the CRC, the sequence number and the flit type. CRC-32C finds
every single-bit error wherever the bit lies, and four places keep the
proof small. Only control packets on the FWD network are sent, so the pool
reads and writes of data packets are not part of the proof. The run starts
with one cycle of reset and has no later reset.

The replay limit is off in the packet layer wrapper, because a channel that
loses every flit must end in a link failure, so the proofs do not check that
the link stays up. The induction step needs lemmas that tie the two ends of
the link together. They are asserted in the wrapper beside the properties
and proved with them:

- A packet's tag is its sequence number modulo 16, since the one source
  sends single-flit packets only. The source queue, the flit queue and the
  receiver's FWD queue hold the tags that follow, and the tag count of the
  source equals the next sequence number plus the packets still queued.
- The receiver expects a number from the oldest unacked flit to the next
  new one and acks the number before it, and the ack on the return path is
  no newer than that.
- Every replay buffer word that an ack or a replay can still reach holds
  the flit of its own sequence number, and a replay pointer stays within
  the buffer's depth of the next sequence number.
- The FWD credits that the receiver has freed and the transmitter not yet
  spent, plus the packets sent and not yet taken, equal the receiver's FWD
  buffers, and each credit offer on the return path lies between what was
  spent and what was freed. REQ and RSP credits never exceed their buffers.
- Each queue of the wrapper stays within its depth and is never ready when
  full, and the queues that no packet reaches stay empty.

The flits in the pipeline registers between the two ends need no lemma,
because the six steps of the induction reach back past every stage.

Export directory sharers
~~~~~~~~~~~~~~~~~~~~~~~~

The sharer unit is combinational, so its wrapper has no clock and drives
the entry state, the new sharer, the requester, the home and the node
count freely. The one assumption is that a pointer state has the form the
directory writes, in which a slot other than slot 0 repeats slot 0 or
names a node that no other slot names. Without it the proof fails on the
check that an added pointer state names no node twice. The wrapper reads
the nodes that a state names node by node, following "Architecture",
Entry formats, and counts the Inv targets in a loop of its own.

The prove run has ABC merge the nodes that the unit and the wrapper's
reference compute alike (``fraig``) before ``abc pdr``. Without that step
every engine tried took a minute or more, although the design is about
8,000 AND gates and the Yosys steps take about 6 s. At a load of about 18 on 8 cores, ``abc pdr``
alone passed in 68 s (56 s of processor time), and ``smtbmc bitwuzla``
passed in 58 s, with its base case and induction step each solving the same
problem. A bounded ``smtbmc yices`` run of one step, which is a full
proof for a unit without state, passed in 166 s (128 s of processor time),
and with ``smtbmc yices`` in prove mode neither the base case nor the
induction step had finished after 160 s. ``make formal-run
FORMAL_RUN=bnc_exd_sharers:prove`` passed in 16 s, 9 s of it in ABC, and
the cover run in 2 s. In one ``make formal FORMAL_JOBS=2`` at a load of 16
to 25, the prove run took 10 s and all 21 runs passed in 443 s. Each planted fault below made the prove run fail
within 10 s.

Each proof fails on a fault planted in a copy of the unit. These are
deliberate test bugs and never part of the product.

.. list-table:: Planted faults
   :header-rows: 1
   :widths: 46 54

   * - Fault planted in the copy
     - Result
   * - ``bnc_fifo``, each of its first three ``&&`` turned into ``||``
       in turn
     - ``depth3`` fails on the count or ready check at step 2 or 3.
   * - ``bnc_fifo``, each of its two ``+ 1'b1`` turned into ``+ 1'b0`` in
       turn
     - ``depth3`` fails on the watched item's order check at step 6 or 7.
   * - ``bnc_lbp_alloc``, a buffer taken into a stash stays in the free map
     - A 6-cycle bounded run of the pool proof fails at step 2 on the
       one-place check, and the induction fails.
   * - ``bnc_lbp_alloc``, a freed buffer never returns to the free map
     - The same run fails at step 4 on the one-place check.
   * - ``bnc_rrt_res``, a new entry is never linked behind an entry of its
       line (``res_link`` held at 0)
     - ``bnc_rrt:own`` fails at step 4 on the check of one head entry per
       line.
   * - ``bnc_fpl_rx``, a flit one ahead of the expected number is taken as
       in order (``in_order`` compares the sequence difference without its
       lowest bit)
     - A 16-cycle bounded run of the packet layer wrapper fails at step 10 on
       the check that a forward leaves with the next number and on the
       receive queue lemma, and the induction of ``bnc_fpl_link:prove``
       fails on the same two checks.
   * - ``bnc_rrt_cmp``, a merged read is not linked behind the last read
       waiting on its entry (the tail's next pointer left unchanged)
     - ``bnc_rrt:own`` fails at step 5 on the check that every waiting read
       is reached exactly once.
   * - ``bnc_ht_pick_launch``, the held entry's flag loaded from the
       current request vector instead of the next one
     - A 6-cycle bounded run of ``bnc_ht_pick`` fails at step 3 on the
       valid check.
   * - ``bnc_exd_sharers``, the Inv target mask with ``|`` for its first
       ``&`` (mutant M069)
     - ``bnc_exd_sharers:prove`` fails on the Inv target and Inv count
       checks.
   * - ``bnc_exd_sharers``, the pointer compare with the requester
       inverted (mutant M068)
     - ``bnc_exd_sharers:prove`` fails on the requester check.
   * - ``bnc_exd_sharers``, no free pointer slot ever seen (``slot_free``
       held at 0)
     - ``bnc_exd_sharers:prove`` fails on the overflow check.
   * - ``bnc_exd_sharers``, a free pointer slot always seen (``slot_free``
       held at 1), so a full pointer state never overflows
     - ``bnc_exd_sharers:prove`` fails on the checks that the added state
       names every earlier sharer and the new one.

Not proved
~~~~~~~~~~

The following are not proved, and simulation alone checks them.

- A FIFO of 16 entries. Its IC3 run did not finish within 300 s.
- No forward lost through the replay without a bound. The proof without a
  bound shows that no forward is duplicated, reordered or changed, but a
  forward that is never taken breaks none of those checks. A bounded run
  with a progress bound of 20 cycles was stopped at step 14 of 24, each
  step taking about twice as long as the one before, so the progress check
  runs with a bound of 10 cycles at a depth of 16. An IC3 run (``abc pdr``)
  of the wrapper without the lemmas was undecided after 900 s, and again
  after 70 minutes at a load of about 85.
- Data packets through the packet layer, and more than one source or
  network.
- The RRT properties past 10 cycles from reset. At this depth the run takes
  250 to 280 s of solver time, and each of its last three cycles took
  about three times as long as the one before. An entry that holds its
  answers and is freed within a bound is not checked by the proof. That
  would need the directory port, the fabric and the link agent to answer
  within bounds of their own, which the wrapper does not assume, and a
  bound longer than the 10 cycles that the proof reaches. ``a_entry_freed``
  of ``bnc_rrt_chk`` checks every entry's lifetime in simulation.
- A merged read that is never answered. The proof shows that every waiting
  read stays in exactly one list while it waits and that no read is
  answered twice, but not that a read leaves its list only with its
  completion, nor that it is answered at all.
- The HT properties past 8 cycles from reset, and outside ``make
  formal-long``. ``bnc_ht_chk`` checks them in every simulation
  (``one_active_per_line_a``, ``next_names_linked_entry_a``,
  ``linked_entry_has_prev_a``, ``one_tail_per_line_a`` and
  ``entry_named_once_a``).
- The socket link credits in the direction from the controller to the
  socket, which ``bnc_sla_chk`` checks in simulation.
- The packet layer credits of the REQ and RSP networks under traffic,
  since the wrapper sends forwards only, and the link failure at the
  replay limit.
- Completion within the bounds of "Interface", Response bounds. These
  bounds are thousands of cycles and out of reach of a bounded proof.

The packet layer properties have no concurrent copy in a checker, because
they span a transmitter and the receiver at the far end of the link. The
packet layer tests check delivery with their own scoreboards. The credit
count of the transmitter has no upper bound in ``bnc_fpl_chk``, because the
checker does not know the far end's buffers, and after a reset of the
controller alone the count is taken against the far end's running total.

Protocol models
---------------

``make model`` runs the two Murphi models described in "Protocol state
tables" under rumur, outside CI. Each counterexample that a model found
becomes a directed test under "Counterexample tests". The message model is
run cut down, as are the pipeline model's runs, and "Results", Message
model gives the figures of the last run.

.. list-table:: Runs of ``make model``
   :header-rows: 1
   :widths: 24 36 40

   * - Run
     - Checks
     - Cut
   * - ``bnc_msg``
     - safety, covers, deadlock
     - Budget of three operations, in which every socket writeback (WbMtoI)
       and evict of a remote node counts as one, as each request of a
       socket does.
   * - ``bnc_msg_live``
     - safety, deadlock, liveness
     - Budget of two requests, socket writebacks and evicts not counted, no
       covers.
   * - ``bnc_home_pipe``
     - safety, covers, deadlock
     - Three entries, one exported value, no snoop entries.
   * - ``bnc_home_pipe_snoop``
     - safety, covers, deadlock
     - One snoop entry, two lines, a set of one way.
   * - ``bnc_home_pipe_live``
     - safety, deadlock, liveness
     - Two entries, at most one of them a snoop entry, no covers.

``model/Makefile`` applies these cuts. The cut of ``bnc_msg`` leaves out
every run in which the remote sockets issue three requests and also write
back or evict a line, and every run with more than three writebacks and
evicts. A writeback or evict still meets two requests of other nodes or of
the home socket, so a writeback crossing a forward, a recall or an Inv, and
an evict crossing a back-invalidation, are still reached, and all 25 cover
points of the message model are hit. Uncut, at ``29282ed``, the run found
no error in 2,239,844 states and took 209 s of its 300 s limit at a load of
12 to 23, and it reached the limit twice at ``83dce31`` on a busier
machine. The home socket's local operations, the export directory's
evictions of idle lines and the local socket's evicts are not counted
against the budget.

The other runs leave out the following:

- ``bnc_msg_live`` checks liveness only in runs of at most two requests,
  so a request that can never complete only behind two others of the
  budget is not found. Its safety checks repeat those of ``bnc_msg`` in
  fewer states.
- ``bnc_home_pipe`` has one exported value besides HOME, so an update that
  changes one exported value into another is not reached, and a lookup that
  reads a stale exported value cannot be told from one that reads the
  current one. It has no snoop entries, so socket snoops do not enter the
  pipeline.
- ``bnc_home_pipe_snoop`` has one snoop entry over two lines in a set of
  one way, so two snoops waiting at once, and an eviction that must choose
  between two ways, are not reached.
- ``bnc_home_pipe_live`` checks liveness with two entries, so a drain that
  fails only when three entries wait on one line is not found.

Mutants
-------

``make mutants`` applies 30 one-line RTL faults, each to a copy of the RTL
and never to the product, and runs the test that the mutant table names for
it. These are deliberate test bugs. The lines are drawn once with ``shuf``
across the units, half of them in control logic, and each fault comes from a
fixed list of operators. The table (old text, new text, the test that must
catch it) is committed before any run. A survivor gets a new test or is
proved equivalent with eqy or mcy, and at most two are waived, each with a
reason. A unit's rows join CI when its own tests first pass. The table is
``dv/mutants.tsv``. The six rows of the uncached unit (M035 to M040) were
added later, drawn from the lines of ``rtl/ucm`` alone with ``python3
scripts/mutants.py draw --add --unit ucm --count 6``. M041 was written by
hand for the UC target class of received uncached writes. It inverts the
packet layer's class choice for a UcWr, so received writes are no longer
counted against its UC target stock, and ``fpl_alloc_refill`` catches it
when a write is sunk in that class without a reservation. M006 left the table
when the packet layer change that sends the tail of an uncached packet empty
replaced its line.

Each row is built and run in its own copy under ``build/mutants/``, one row
per core with one build job each. A row counts as killed only when its test
fails on a check, an assertion or the testbench's cycle watchdog. A row that
does not build is reported as not built, and a wall-clock time-out gives no
verdict and fails the step. The unchanged test of every row runs beside the
mutants (or is taken from ``make test`` when that ran after the last source
change), and a baseline that fails fails the step. The summary gives the
killed rows, the survivors listed in ``dv/known_survivors.txt`` with the test
each one still needs, and the waived rows as separate counts. A survivor that
is not listed fails the step.

M003 widens the condition under which a resolving HT entry takes its early
pool requests. The extra write lands only on an eviction entry, whose flags
are already clear, or, in the first cycle after a reset, on entry 0 while it
is free. No port shows either, because a claim clears the flags before any
pool pick reads them. The assertion of ``bnc_ht_table_chk`` that a free
entry waits for no reservation or buffer catches it in ``ht_reset``, whose
mid-traffic reset leaves a read kind in entry 0. It survived
``ht_directed``, whose reset comes before any traffic.

When a row's line no longer holds its old text, the runner looks for the text
in the same file and then in the other files of the unit's folder. Where the
text appears more than once, it takes the match whose neighbouring lines
resemble those of the drawn line in the git history. You can write the new
file and line into the table with ``python3 scripts/mutants.py relocate``,
which also removes rows whose text is gone. An ambiguous row is left as it is
and fails the step.

M024 and M027 keep their fault on the same line after the RRT's entry table
moved into ``bnc_rrt_table``, where the line reads the entry view or the
event interface, so their old and new text follow that spelling. M028's line
now resets the valid flag of the registered recall snoop request, which took
the place of the flag that held an offered recall. The three rows were run
again with ``python3 scripts/mutants.py run M024 M027 M028`` at ``d560128``,
and ``rrt_directed`` kills all three.

Rows M048 to M053 were added later for the RRT's retry window pick, its
Upgrade hit and use-once clear, and the grant passed on at a promotion. They
were drawn with ``python3 scripts/mutants.py draw --add --file <file> --lines
<first>-<last>``, which draws from a line range of one file alone. Two more
rows drawn with them left the table when the entry's directory answer changed
their lines, after ``rrt_directed`` had killed both. ``python3
scripts/mutants.py run`` on the rows shows ``rrt_directed`` killing M050,
M051 and M052. M048 survives and is listed in ``dv/known_survivors.txt``
(equivalent by reasoning, not proved with eqy). M049 and M053 survived until
the cases ``release-in-stream`` and ``use-once-behind-wb`` were added, and
``python3 scripts/mutants.py run M049 M053`` then showed ``rrt_directed``
killing both, M049 on the free that waits past the stream and M053 on the
way left at I. Two later changes undid two of these kills. Once the case
``merge-look-use-once`` held the directory port ready, ``rrt_directed`` no
longer killed M050, which it had reached only through that case's random
directory stalls. Once a read that ends use-once after an Inv removes the way
whether or not it was held ("Design review", case T4), ``use-once-behind-wb``
no longer told a held way from an installed one, and M053 survived. Two
further cases kill both again, as ``python3 scripts/mutants.py run M050 M053``
shows. In ``upgrade-look-empty`` the link agent holds an Upgrade until its
early lookup has hit a way that the snoop engine left at I, and M050 takes
that answer for a hit and sends Upgrade in place of RdOwn. In
``error-behind-wb`` a read behind its line's writeback installs the way with
its own lookup and is refused, and M053 hands the read the writeback's grant,
so that its release writes S where it must remove the way. M048 was waived
as equivalent by reasoning until its line left the pick, when the writeback
checks were put ahead of the other directory work, and ``python3
scripts/mutants.py relocate`` then removed the row.

Two eqy runs on M048 at ``RRT_ENTRIES`` 16 gave no verdict. On
``bnc_rrt_dirq`` alone, eqy finds the partitions of the changed pick
(``cand_found``, ``cand_idx`` and ``cand_onehot``) not equivalent, as
expected, because the mutant loads a timed pick that the original leaves
empty and the module's ``bubble_onehot`` output shows it. The mutant can
therefore be equivalent only at the ports of ``bnc_rrt``. On ``bnc_rrt``,
with the pick registers left unmatched, eqy split the design into 28,693
partitions and was stopped after 30 minutes, before its strategies ran.

Rows M042 to M046 cover the flit packer's CompAck groups, the registered
snoop arrival flag and the pool's grant order. ``sla_random_1`` kills M042 to
M044 and ``lbp_traffic`` kills M045 and M046. Row M047 was killed by
``lbp_traffic`` too, and left the table when the pool began to answer each
reservation from a flop, because its line is gone.

Rows M054 to M069 cover the files added since the previous draw and the
address map, CSR and export directory units. M067 keeps ``ERR_INJECT.EXD``
set after the directory has applied the injection. ``csr_amap`` kills it
because the bit reads back set and a second injection then arms nothing.
M068 inverts the exact-pointer compare of the sharer field, and M069 adds
every held sharer to the Inv targets whatever the node count, the home or
the requester. Both survive ``dir_exd_512x4``, so their rows name
``dir_exd_sharers``, whose hand-made fields kill them. ``python3 scripts/mutants.py run M067 M068 M069`` shows
the three kills.

Make targets
------------

.. list-table::
   :header-rows: 1
   :widths: 18 62 20

   * - Target
     - Runs
     - In CI
   * - ``lint``
     - Verilator ``-Wall`` and slang on every shipped parameter set.
     - yes
   * - ``test``
     - Every unit test, every top-level directed and random test and the
       measurements.
     - yes
   * - ``elab``
     - Yosys reads the whole design and checks for latches, combinational
       loops, undriven and multiply driven nets.
     - yes
   * - ``coverage``
     - Runs the tests again with coverage on, then prints the line and
       branch figures and the cover points.
     - no, because it runs the test step a second time
   * - ``formal``
     - The SymbiYosys proofs.
     - yes
   * - ``formal-long``
     - The home tracker proofs, which take longer than the step allows.
     - no
   * - ``mutants``
     - The mutant table.
     - each unit's rows once its own tests pass
   * - ``model``
     - The Murphi models.
     - no
   * - ``synth``
     - Synthesis of the full-size design, and setup and hold timing at the
       slow and fast corners without layout.
     - no
   * - ``pnr``
     - Layout at reduced sizes, and one top-level test on the netlist. The
       target is not built yet (see the README's known issues).
     - no
