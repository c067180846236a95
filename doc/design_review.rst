Design review
=============

The architecture was reviewed against the requirements twice, and the
protocol models then checked the reviewed protocol. Each finding below is a
failing case that was worked through the architecture step by step or found
by a model run. Every one was fixed as stated, and "Architecture" and
"Interface" describe the fixed design. The last column names the test or run
from "Verification" that covers the case. A test marked "not yet written" is
planned but does not exist yet. "Written" means that the test exists, and
whether it passes is reported by ``make test``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 11 31 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - In the throughput test the controller sends the socket about 1.8
       messages per cycle (Defer, deferred response, CompAck, Evict
       completions) against one response slot per flit, which caps reads
       near 0.33 per cycle.
     - target missed
     - Four general message slots per socket link flit, and a data
       completion's header rides in the data slot.
     - ``top_throughput`` with slot occupancy reported (written)
   * - R2
     - A read entry waits for DataS of the old value. An Inv from a writer
       overtakes it and is acked, the writer writes, and a later read merges
       into the old entry and returns the old value.
     - data corruption
     - An entry that has acked an Inv accepts no merged reads.
     - ``top_inv_merge`` (written)
   * - R3
     - With full export directory sets, all 64 HT entries wait for eviction
       entries taken from the same 64, and nothing frees. Evictions alone
       would need about 80 entries at 0.45 allocations per cycle.
     - deadlock
     - A separate eviction buffer of ``EVICT_ENTRIES`` outside the 64,
       searched by the HT line CAM, which waits only on RSP and the socket's
       writeback completion. The throughput target is measured with a working
       set inside the directories.
     - ``top_random_full_dir`` and ``top_throughput_evict`` (written)
   * - R4
     - A line in pair-vector mode has the requester's pair marked. Its
       Upgrade is delayed, a writer invalidates it, other nodes mark the pair
       again, and the Upgrade gets GrantM without data.
     - hang or data corruption
     - GrantM only when an exact pointer names the requester, DataM in every
       other case.
     - ``dir_exd_sharers`` for the exact-pointer test (written),
       ``top_one_vector_upgrade`` with the fabric-side node models (passes)
   * - R5
     - The socket sends WbMtoI while a FwdRdOwn snoops it. The snoop takes
       the data, the WbMtoI still sends PutM, the home answers stale, and the
       writeback entry waits forever for a forward already served.
     - hang or lost line
     - The ISE marks the line snoop-pending in the RLD before it snoops (moved
       earlier by M2). A WbMtoI that meets the mark, or arrives after the line
       left the RLD, is completed with no PutM. The socket answers with data
       a snoop that meets its own writeback.
     - ``top_wb_cross_wb_first`` and ``top_wb_cross_snoop_first``
       (written)
   * - R6
     - A line is GONE and a remote read sends FwdRdShared. A socket snoop
       waits behind the entry, which then sends WbMtoS. The socket orders
       its snoop first and holds the WbMtoS, and the snoop waits for the
       entry.
     - deadlock
     - A snoop waits behind an active entry only while that entry waits on
       the fabric alone. Before its own socket request the entry serves the
       snoop with the data it holds and drops its write.
     - ``top_race_gone_read`` (written), ``ht_random_snoop_1`` to
       ``ht_random_snoop_3``
   * - R7
     - With the replay buffer full a data flit fails its CRC, and the one
       nak rides an idle flit that is also corrupted, so no replay happens.
       Lost credit returns run a network dry the same way.
     - hang
     - A replay timer on a stalled ack, and cumulative acks and credits, so
       any later good flit restores them.
     - ``fpl_replay_full`` and ``top_crc_replay_full`` (written)
   * - R8
     - An uncorrectable error loses a way's tag, so the lookup misses. An Inv
       is acked without a snoop, or a GONE line is granted to a second
       writer.
     - data corruption
     - A miss in a set with an uncorrectable way is unknown. The ISE snoops
       anyway, and the home answers ErrRsp or poisoned data and never grants.
     - ``dir_exd_512x4`` and ``dir_rld_512x4`` for the unknown lookup in
       the bank, ``top_ecc_exd`` and ``top_ecc_rld`` (written)
   * - R9
     - With a full export directory every read evicts, and each eviction
       costs an Inv and an InvAck, about 2.25 flits per cycle per node over
       two ports.
     - target missed in eviction steady state
     - The target is stated for a working set inside the directories, and the
       eviction-bound rate is reported beside it. No requirement was eased.
     - ``top_throughput_evict`` (written)
   * - R10
     - The RRT CAM with allocate, the 64-entry HT CAM and the receive CRC with
       its compare each take longer than 1667 ps in one stage.
     - cannot close timing
     - Registered match vectors, then resolve and allocate with the free
       entry picked a cycle early. CRC computed in one stage and checked in
       the next. The path counts by design are 10 of 12 and 15 of 16.
     - ``make synth`` timing report and ``top_latency`` (written)
   * - R11
     - With loaded lifetimes near 280 cycles and a recall reserve taken from
       the 128 RRT entries, Little's law leaves no margin for 0.45 reads per
       cycle.
     - target missed
     - The entry is freed when the link agent takes its last deferred
       response, before the response is sent, and the link agent's CompAck
       table keeps the line busy from then on. Writeback and recall entries
       lie outside the 128. The earlier free point has had no review apart
       from its designer's.
     - ``rrt_directed`` case ``free-before-sent``,
       ``top_one_req_throughput`` (0.476), ``top_throughput`` with the mean
       RRT lifetime reported (not run on this free point)

Two readings of the requirements were checked in the same review. The fabric
round trip of the throughput target includes home processing, because with
switch latency alone 128 trackers could not reach 0.45 at any real memory
latency. Clean drops of S lines are silent at the home, because a
notification would add a flit per read and load the fabric to 90 % in the
throughput test.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 11 31 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R12
     - A node holds a line in S and is named by an exact pointer. Its RLD
       recalls the line while the socket sends Upgrade. The snoop is ordered
       first and the clean line is dropped without telling the home, so the
       Upgrade gets GrantM without data.
     - data corruption
     - The RLD never picks a line with an active RRT entry as victim. An
       Upgrade waits for its RLD lookup and is sent as RdOwn if the line
       missed, is being recalled, or its entry took an Inv. Recall entries
       sit in the RRT line CAM.
     - ``top_upgrade_recall`` (written)
   * - R13
     - A recall's PutM is delayed in the fabric while the socket's new RdOwn
       for the line reaches the home first. The forward comes back to the
       same node, and the late PutM then writes old data over the new write.
     - data corruption or hang
     - Writeback and recall entries sit in the RRT line CAM. A new request
       for the line waits until the WbAck and, after a stale WbAck, until
       the implied forward is served. The ISE matches forwards against
       writeback and recall entries first.
     - ``top_request_behind_putm`` (written)
   * - R14
     - DataS has arrived but the deferred response still waits for the
       socket data channel when an Inv comes. The socket drops its copy, the
       node acks, and the queued response then installs stale data that no
       Inv will remove.
     - data corruption
     - From an Inv until the entry's last deferred response is sent, no read
       merges and every deferred response grants I, with no RLD copy kept.
     - ``top_inv_before_deferred`` (passes)
   * - R15
     - Requests in full RLD sets need recall entries that all wait for WbAcks
       from a home whose HT is full of reads. Those reads wait for forwards
       parked behind the same requests, which wait for RLD ways.
     - deadlock
     - The RLD way is secured before a request is sent. The lookup starts at
       decode, a victim moves into a recall entry with its own pool buffer,
       and a request with no free recall entry waits unsent. A deferred
       response never waits for a way, a recall entry or a WbAck.
     - ``top_recall_forward_cycle`` (run, pass), ``rrt_directed`` case
       busy-set, a read into a set whose ways are all busy (run, pass)
   * - R16
     - The home has already sent WbMtoS when a socket snoop for the same
       line arrives for a local write. The snoop is answered with the data,
       the core writes, and the WbMtoS performed afterwards overwrites the
       newer data.
     - data corruption
     - A writeback that meets a snoop of its line is answered with data by
       its sender. The receiver's rule for a writeback that arrives during
       its own snoop is the one of M1. The controller sends no writeback for
       a line with an unanswered socket snoop.
     - ``top_home_wb_cross_snoop`` (written)
   * - R17
     - A pair-vector invalidation marks the home's own pair, so the home sends
       an Inv to itself and counts its ack. A switch that does not return a
       packet to its sender leaves the requester or the eviction waiting
       forever.
     - hang
     - Vector-mode invalidations skip the home's own node number as well as
       the requester and nodes at or above the node count, for requests and
       evictions, and the ack count equals the Invs sent.
     - ``dir_exd_sharers`` for the target list and ack count (written),
       ``top_one_vector_skip_home`` (passes)

Protocol model findings
-----------------------

The message model found the two cases below, in which the reviewed protocol
loses a line. Both are counterexamples of a model run, listed in "Protocol
state tables" under "Counterexamples" with the other cases that the models
found.

.. list-table::
   :header-rows: 1
   :widths: 5 35 11 31 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - Writeback completion overtakes the socket's snoop at the home. The
       home writes a PutM's line to its socket with WbMtoI while the
       socket's SnpData for a local read is in flight. Under the R16 rule
       the socket completes the write without applying it. The completion
       reaches the HT before the snoop, the entry is freed, and the snoop
       is answered without data, so the line is lost.
     - data corruption
     - The receiver of a writeback applies it while it still records the
       sender as owner, even with its own snoop of the line open, and
       skips it only after a data answer has made the sender a non-owner.
       The rule holds in both directions. At a requester the controller
       completes a WbMtoI that meets its open snoop without a PutM and
       keeps the data for an answer without data. A socket takes a data
       answer for a snoop that met its applied WbMtoS as equal to memory.
     - ``bnc_msg`` model run (run, pass), ``top_cex_wb_cmp_overtakes`` and
       ``top_cex_sharer_data`` (not yet written)
   * - M2
     - WbMtoI between taking a forward and snooping. The ISE takes a
       FwdRdOwn and waits for the line's CompAck before it marks and
       snoops. The socket's WbMtoI arrives in that time, finds no mark and
       sends PutM, and its completion leaves the socket without the line.
       The snoop then finds no data, and the requester gets none.
     - data corruption
     - The ISE sets the snoop-pending mark when it takes a forward or a
       parked forward handed over by the RRT, before it waits for the
       CompAck. The WbMtoI then meets the mark and its data is kept for the
       forward.
     - ``bnc_msg`` model run (run, pass), ``top_cex_wb_before_snoop``
       (written)

Review of the one-pass directory sequencing
-------------------------------------------

The planned sequencing in "Architecture" (Home directory sequencing) was
reviewed from the requirements and the specification alone, without the RTL
or a model run, by working concrete cases through it by hand. Each fix below
is written into that section and into the pipeline model, whose runs pass
with it ("Protocol state tables", Home tracker pipeline model). The RTL
builds the sequencing with the fixes, and the tests named below run on it.

.. list-table::
   :header-rows: 1
   :widths: 5 35 11 31 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - An entry that hands its line on sends an update that frees the way
       an entry linked behind it has already allocated. A PutM from the
       owner ends HOME, a RdShared from node 2 linked behind it allocates
       the freed way, and a socket SnpData placed between them is handed
       HOME and frees the way with its own update. The RdShared's later
       update misses or overwrites another line, and node 2 holds an S
       copy the directory does not record.
     - data corruption
     - Only the last entry on a line writes the directory. An entry that
       hands the line on sends no update, an update leaves only while no
       entry is linked behind, and the last entry decides its final step
       from its own answer, not from the RAM.
     - ``bnc_home_pipe_snoop`` model run (pass), which fails on a copy
       without the rule. ``ht_one_pass`` (pass): the PutM, SnpData and
       RdShared chain at eight snoop delays, each followed by a RdOwn that
       must send an Inv to the reader. The test fails unless some delay
       links the SnpData behind the PutM with the RdShared behind the
       snoop, and all eight delays do. The top level cannot time the chain,
       so no top-level case is written.
   * - H2
     - A socket SnpInv served beside an active RdOwn sends its own final
       update to HOME and frees the way. The RdOwn then ends with the
       state its lookup applied and sends nothing, so the directory says
       HOME while the requester holds the line in M.
     - data corruption
     - A snoop served beside an active entry sends no directory operation.
     - ``bnc_home_pipe_snoop`` model run (pass), which fails on a copy in
       which the snoop writes HOME. ``ht_one_pass`` (pass): a SnpInv served
       beside a RdOwn, counted as served beside, then a RdShared that must
       be forwarded to the new owner. ``bnc_ht_chk`` asserts that a snoop
       served beside sends no update (``update_last_entry_a``) in every HT
       unit test.
   * - H3
     - Several entries can be freed in one cycle, but marks are cleared by
       one strobe. A queued clear can land after its entry was reused and
       remove the new occupant's mark, and a dropped clear leaves a stale
       mark.
     - data corruption or lost capacity
     - A 64-bit clear mask, registered once and applied in every bank at
       the next edge.
     - ``bnc_home_pipe`` and ``bnc_home_pipe_snoop`` model runs (pass),
       which model the mask landing two clocks after the free and assert
       that no slot is written under a pending clear. ``bnc_ht_chk`` asserts
       that the mask names exactly the entries freed in the cycle and
       ``bnc_dir_chk`` that no slot is written as its clear lands, in every
       HT unit test (ht_directed, ht_random_* and the other HT unit tests pass). The built HT frees at most one tracker entry per
       cycle.
   * - H4
     - The lookup leaves in ``CAM`` but the address check answers in
       ``RES``, so a refused request has already applied its change and
       may have taken a victim, which recalls another node's line.
     - lost capacity, firewall leak
     - A cancel strobe from ``RES`` that sets a per-entry bit in every bank,
       so the lookup applies nothing in ``CMP``. The refused entry is never
       linked.
     - ``top_one_refused_victim`` (pass): the set keeps all sixteen
       lines. The cancel step of ``dir_exd_*`` (pass) cancels lookups on a
       hit and on a miss. The refused entry is
       linked like any other, because the address check answers a cycle
       after ``RES``, so its cancelled lookup still marks a hit way. With
       four banks the bit set in a bank that never saw the lookup stayed
       set and cancelled the entry's next lookup (``dir_exd_512x4``), so the
       entry's bit of the clear mask now clears it in every bank.
   * - H5
     - The specification does not say what a lookup does when it needs a
       victim while the eviction buffer is full.
     - unclear
     - A lookup that may allocate leaves ``CAM`` only with an eviction
       entry reserved, as the built HT already does. A full answer then
       means every valid way is marked.
     - model runs (pass), which assert that a victim always finds the
       eviction entry free. ``bnc_ht_chk`` asserts the same of the RTL
       (``victim_has_entry_a``, ``victim_queue_room_a``) in every HT unit
       test, and ``ht_evict_upgrade`` (pass) takes victims.
   * - H6
     - A lookup carries an entry number but is sent a cycle before the
       request is given an entry.
     - unclear
     - A request reaches ``CAM`` only with a free entry of its class
       already picked and a place in the port queue.
     - not a fault in the built HT, which picks the free entry a cycle
       ahead. ``bnc_ht_chk`` asserts it (``lookup_free_entry_a``,
       ``lookup_live_entry_a``) in every HT unit test (ht_directed, ht_random_* and the other HT unit tests pass).
   * - H7
     - A socket snoop can be linked behind an entry in the cycle that entry
       is freed, where nothing wakes it.
     - unclear (deadlock if built one way)
     - ``RES`` places a snoop behind the entry that is active after the
       frees of the same cycle, and an entry is not freed in a cycle in
       which a snoop is placed directly behind it.
     - The pipeline model places a snoop and frees an entry in one step, so
       it cannot reach the case. ``ht_one_pass`` (pass) sends a snoop at each
       of 80 delays after a read of its line, and every snoop is answered.
       The test fails unless two neighbouring delays straddle the free of
       the read's entry. On seed 1 the snoop sent after 17 cycles resolves
       in the cycle in which the entry is freed when the snoop comes a cycle
       later. It is placed behind the entry, which is then kept and freed
       18 cycles later, and the snoop sent after 18 cycles resolves a cycle
       after the free.
   * - H8
     - ``MOD`` gains the sharer addition before the SECDED encode with no
       timing count.
     - target at risk
     - The changed state of every way is worked out in ``CMP`` beside the
       tag compare and the hit way's is kept, so ``MOD`` encodes as before
       and no stage is added.
     - ``make synth TOP=bnc_exd`` at ``fa301b8`` (pass, 453.2 ps of
       slack at 8192 sets and four banks). The 512-set build was not
       synthesized with the change.
   * - H9
     - The pipeline model has no socket snoop entries, it clears a mark one
       clock earlier than the architecture, and "Directory banks", the
       model's "left out" table and the verification plan still describe
       parts of the old sequencing.
     - unclear
     - Snoop entries, the two-clock clear, the eviction reservation and the
       last-entry rule added to the model. The sequencing section states
       which checks and tests change when it is built.
     - ``make model`` (see "Protocol state tables", Running the models)

Review of the uncached and message path
---------------------------------------

The uncached unit was reviewed after it was built, from "Interface"
(Uncached access and interrupt messages) and the failing top-level tests, by
working each case through the source and target sides cycle by cycle. The
review was made by the unit's designer and not by an independent reviewer.
U1 and U2 were faults of the built design, U3 and U4 were faults of its
tests, U5 and U6 are cases that the design already handled, U7 and U8
were found from the stall of ``top_uc_random``, and U9 from the stall of
``top_ucs_silent_coherent``. U10 is a fault of the RRT that uncached
traffic exposed, found by following the stalled line of ``top_uc_random``
through the socket and switch logs.

.. list-table::
   :header-rows: 1
   :widths: 5 35 11 31 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - U1
     - A UcWr or UcData carries beat 0 alone, but the transmitter read beat
       1 of the buffer, which was never written, and sent its stale poison
       bit in the ``DTAIL`` flit. The receiver logged a clean write as a
       poisoned line.
     - false error report
     - The transmitter sends the tail of an uncached packet with payload
       and poison at zero without reading the pool, and the receiver
       ignores its poison bit. The rule is in "Interface", Packets and
       virtual networks.
     - ``top_uc_write_read``, and ``fpl_link``, which leaves beat 1 of every
       uncached buffer random and expects an empty tail
   * - U2
     - Eight operations wait in the source queue for slow destinations. The
       socket's next UcWr or IntMsg waits at the head of dispatch for an
       entry, so its Cmp, and the Cmp of any WbMtoI or Evict behind it,
       misses ``SL_FIRST_RSP_BOUND``.
     - response bound missed
     - An uncached operation keeps its socket REQ credit until its source
       entry is freed, so the queue always has an entry for the operation
       that dispatch offers. Fewer REQ credits are left for coherent
       requests while uncached operations wait.
     - ``ucm_random_1`` and ``ucm_random_2``, which wait for REQ credit
       hundreds of times, and the ``bnc_ucm_chk`` assertions on the free
       entry and the freed count. ``top_uc_random`` keeps the bound but
       stalled for another reason (U10).
   * - U3
     - A UcRd times out while the switch holds it, and the switch then
       delivers it. The target performs it and answers late. The reference
       model had already dropped the operation and reported an operation
       performed with nothing outstanding.
     - test fault
     - None in the design, whose behaviour is the one specified. The model
       accepts a failed operation ahead of the oldest open one.
     - ``top_ras_apb``, ``top_uc_timeout``
   * - U4
     - The timeout bound of a UcRd was measured with a UcWr to the same
       node queued in the same cycle, so the read left only after the
       write's UcAck and completed 669 cycles after its request with
       ``UC_TIMEOUT`` at 600.
     - test fault
     - None in the design. The bound holds only with no operation to the
       destination ahead of the read, as "Interface" states, and the read
       took 606 cycles from its own packet to its completion. The test waits
       for the write's answer first.
     - ``top_uc_timeout``
   * - U5
     - A UcRd times out and returns its reservation, and its UcData then
       arrives into a pool buffer that no reservation covers.
     - pool overrun
     - A timed-out read keeps its reservation until its late answer
       arrives. A node that never answers holds one UC read reservation
       until reset.
     - ``ucm_directed`` (timeout case), ``top_uc_timeout``
   * - U6
     - A UcWr and the UcRd of the same register after it take different
       fabric ports, and the read overtakes the write.
     - data corruption
     - One operation outstanding per destination, so the read leaves only
       after the write's UcAck.
     - ``top_uc_write_read`` (both ports), and the order check of
       ``top_uc_random`` at the fabric ports
   * - U7
     - A UcRd waits for its reservation at the head of the target's queue,
       or at the source ahead of UcWr to the same node. The writes queued
       behind it hold buffers that their write stocks replaced from the
       shared part of the pool, and at 64 buffers they use it up, so the
       read never gets its reservation and nothing behind it moves.
     - deadlock
     - Uncached reads are counted in a class of their own with a minimum of
       3, the two reads the source may have open and the target's one, so
       no read within it waits for the shared part. The rule is in
       "Architecture", Uncached and message path.
     - ``lbp_traffic`` (UC read minimum case). ``top_uc_random`` still
       stalled with the change (U8).
   * - U8
     - Every node's source holds UcWr to other nodes, each in a buffer of
       the UC class, which also held the packet layer's UcWr stock. With
       the link agent's stock refilled, the class is full, the packet
       layer's stock drains as writes arrive and is never refilled, and the
       packet layer opens no more fabric REQ credit. No node can then send
       its writes, so no class buffer is freed.
     - deadlock
     - Received writes are counted in a class of their own (UC target,
       minimum 6), which only the packet layer reserves in and only the
       target frees, and sent writes keep the UC class (minimum 4). The
       rule is in "Architecture", Uncached and message path.
     - ``lbp_traffic`` (UC target minimum case), the ``bnc_lbp_alloc_chk``
       assertions that each UcWr class has one reserving client, and M041
       (``fpl_alloc_refill``). Found by reading the RTL. ``top_uc_random``
       then ran past the earlier stall and stalled later (U10).
   * - U9
     - A source queues UcWr behind an older operation to a destination that
       does not answer. Each queued write holds a buffer of the UC class,
       whose minimum of 4 only covered the link agent's stock, and at 64
       buffers the shared part is 1. After the sixth write the stock cannot
       refill, so the link agent keeps the two REQ credits that the queue
       still has room for, and the socket's other requests wait with them.
     - deadlock
     - The UC minimum is one buffer per socket REQ credit (8), and the ISE
       minimum gives up the 4 buffers. The rule is in "Architecture",
       Uncached and message path.
     - ``lbp_traffic`` (greedy UC class case), ``top_ucs_silent_coherent``.
       Found by counting the buffers from the stall report.
   * - U10
     - Uncached operations hold most of the socket's REQ credits, so a
       WbMtoI of a remote line waits in the socket while a forward of that
       line reaches the snoop engine. The socket answers the snoop with the
       WbMtoI's data, and the snoop engine leaves the RLD way at I. The
       RRT's check of the WbMtoI then took the way at I for a hit and sent
       PutM, the home answered with a stale WbAck, and the writeback entry
       waited for a forward that had already been served. Every later
       request for the line waited behind that entry.
     - deadlock
     - The writeback check counts a way without permission as a miss unless
       a request entry ahead granted the line, so the WbMtoI is completed
       and its data dropped. The rule is in "Protocol state tables",
       Requester side.
     - ``rrt_directed`` (case ``wb-after-answer``), ``top_uc_random``

Review of the RRT's held grants
-------------------------------

The remote request tracker's rules for a way that one request entry passes
to the next without an update were reviewed by working the orders that the
known weaknesses name through the RTL and the unit testbench. The review was
made by the unit's designer and not by an independent reviewer. T1, T4 and
T5 are faults of the built design. T2 and T3 are orders that the design
already handles, each now reached by a case of ``rrt_directed``. T7 to T9
are later faults of the writeback and recall entries, each fixed with a
case of ``rrt_directed``.

.. list-table::
   :header-rows: 1
   :widths: 5 35 11 31 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - A read whose early lookup installed its line's way is granted S. A
       second read of the line arrives while the first is completing, waits
       behind it and takes the way over without an update. The home refuses
       the second read with ErrRsp. Its release only unmarked the way, so
       the way stayed at I with no entry while the socket held S. A later
       read with no entry ahead that hits such a way takes it as its own,
       and a second refusal would then remove the way, after which an Inv
       would be acked from the miss without a snoop (reasoned, not run).
     - inclusion broken
     - A read refused behind an entry that granted the line writes S with
       its release, and its completion still grants I with the error. The
       rule is in "Protocol state tables", Requester side.
     - ``rrt_directed`` case ``error-behind-grant``, which fails on the RTL
       before the fix on its check that the way of a line the socket holds
       in S is at S
   * - T2
     - An Upgrade's early lookup hits S. The snoop engine then takes an Inv,
       snoops the socket's copy and leaves the way at I before the Upgrade
       reaches the tracker. The lookup's answer is not made stale by the
       snoop engine's update, so the request goes as Upgrade.
     - none
     - No change. The home removed the node when it sent the Inv and
       answers the Upgrade with data.
     - ``rrt_directed`` case ``upgrade-after-look-inv``
   * - T3
     - A recall opens behind an Upgrade of its line, because the victim
       reached the tracker after the Upgrade. Its snoop finds S ahead of the
       Upgrade's grant, and its clean answer is still on its way when the
       grant has made the socket's copy M, a forward for the next owner has
       arrived and the socket has sent WbMtoI.
     - none
     - No change. The forward waits in the recall, the WbMtoI follows the
       recall and sends PutM, which is stale, and the forward handed back by
       the recall is served from the WbMtoI's data. The socket cannot
       answer such a forward itself, which would leave the stale writeback
       waiting for a forward that never comes. A probe meets a recall of its
       line before any request entry and waits in it, and the writeback
       entry that follows the recall answers probes with a retry until it
       holds its data. A forward for the Upgrade's grant cannot probe before
       the recall exists either, because the Upgrade is sent only after its
       own RLD answer, which the RLD returns after the victim's.
     - ``rrt_directed`` case ``wb-behind-open-recall``
   * - T4
     - A read entry installs its line's way, is granted S and passes the way
       to the read entry behind it without an update. An Inv then reaches
       the second entry, the snoop engine snoops the socket's S away, and
       the second entry ends use-once. It had not installed the way, so it
       only unmarked it, and a way at I stayed for a line that no entry and
       no socket held. Found by the RLD inclusion checker in
       ``top_one_mid_random`` and ``top_compack_hold`` once the home
       tracker's intake register and two-stage resolve changed the home's
       timing.
     - inclusion broken
     - A read that ends use-once after an Inv removes the way even when it
       took the way over from an entry ahead, because the Inv's snoop waited
       for that entry's CompAck and took the socket's copy.
     - ``rrt_directed`` case ``inv-behind-grant``, which fails on a copy
       without the fix; ``top_one_mid_random``, ``top_compack_hold``
   * - T5
     - A recall entry whose snoop came back without data keeps its empty
       pool buffer until it is freed, and a forward probe that met it was
       served from that buffer. A probe could also be served by an entry in
       the cycle the free pick returned its buffer to the pool. Either way
       the forward's data came from a buffer that did not hold the line.
       Found by ``rrt_random_128`` on seed 1 with the pool requests sent
       from flops, which moved its traffic onto the order; by reading the
       same window exists without that change.
     - data corruption
     - A writeback entry, or a recall entry that got data, serves a forward
       only while its buffer is not being freed in that cycle. Otherwise the
       forward is handled as if the entry had gone.
     - ``bnc_rrt_chk`` assertions ``a_lend_has_data`` and
       ``a_lend_not_freed``, each failing on a copy without the fix with
       ``rrt_random_128`` on seed 1. ``rrt_directed`` case
       ``probe-empty-recall`` (pass) sends a forward at twelve delays around
       the clean answer of a recall. One of them meets the recall in the
       cycle it frees its empty buffer, which the case requires, and on a
       copy without the fix that forward is lent the buffer and stops on
       ``a_lend_not_freed``. No delay meets the recall holding its empty
       buffer outside that cycle, because the free follows the answer at
       once.
   * - T6
     - As T1, but the request behind the granting entry is the socket's
       Upgrade of the S copy that the entry granted. The Upgrade is refused,
       and its release only unmarked the way, which stayed at I while the
       socket kept its S copy. The RLD inclusion checker flags such an
       unmark.
     - inclusion broken
     - A refused Upgrade behind an entry that granted the line writes S
       with its release, as a refused read does. After an Inv the socket
       has lost the copy, so the Upgrade then still ends without a way.
     - ``rrt_directed`` case ``error-upgrade-behind-grant``, which failed
       on the RTL before the fix on its check that the way of a line the
       socket holds in S is at S
   * - T7
     - A snoop answer takes a WbMtoI's data and leaves the way at I while
       the WbMtoI is still in the socket link. An allocation of another
       line of the set takes that way as its victim. The victim flagged a
       writeback entry of the line, which then sent PutM, or with no
       writeback entry it opened a recall, whose snoop met the WbMtoI and
       sent the data home again or left the WbMtoI to send PutM. The home
       answered with a stale WbAck, and the entry waited for a forward that
       had already been served.
     - deadlock
     - A victim carries whether its way held S or M. A victim at I opens no
       recall and flags a writeback entry only when an entry ahead granted
       the line without an update.
     - ``rrt_directed`` case ``victim-at-i`` in both orders, each failing on
       a copy without the fix
   * - T9
     - A forward probes while the request entry that granted its line M has
       handed over its completion but is not yet freed. The probe missed, so
       the snoop engine snooped the socket. The socket's WbMtoI then linked
       behind the entry and took its way over without an update, and the
       socket answered the snoop with that WbMtoI's data. The writeback's
       check found the way at I behind a granting entry, took it for the
       socket's copy and sent PutM, which was stale.
     - deadlock
     - A forward that finds such an entry is retried until the entry is
       freed, so a WbMtoI linked behind it is found by the forward's probe.
     - ``rrt_directed`` case ``forward-at-done``, failing on a copy without
       the fix
   * - T8
     - The home answers a PutM with ErrRsp after an uncorrectable error in
       the line's export directory set. The writeback or recall entry left
       its WbAck wait only on WbAck, so it was never freed, and every later
       request for the line waited behind it.
     - deadlock
     - ErrRsp to a PutM ends the entry as a WbAck does and drops its data.
     - ``rrt_directed`` cases ``putm-refused`` and ``recall-refused``, each
       failing on a copy without the fix

Review of the unit boundaries and the home tracker's new stages
---------------------------------------------------------------

The unit boundary rule, its table of named connections and the port budgets
of ``syn/port_budgets.tsv`` were reviewed against the home tracker's intake
register, two-stage resolve and forward register, the socket snoop rules of
"Protocol state tables" and the request and home path limits. The review
was made independently of the change, by reading the documents and the RTL
at ``d70888d``. No synthesis, timing or test run was made for it, so the
slack figures below are estimates worked out from ``make synth TOP=bnc_ht``
at ``909532f``, which had 500 ps of external delay at every port, and from
the budgets of the table. The fixes of B1 to B5 were made later, and each
row gives its fix and the test or run that covers it.

Every pair of rows in the budget table adds up to the whole period. B1 to
B3 lie in tracker ports that have no row of their own and in paths that
enter the tracker on one row and leave it on another in the same cycle. B4
is a conflict between the pool rule of the table and the home path, and B5
a fault of the socket snoop flow control that the intake register keeps.

.. list-table::
   :header-rows: 1
   :widths: 5 35 11 31 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - The link agent's snoop arrival flag (``sock_snp_arriving``) leaves a
       flop in ``bnc_sla`` and holds back a picked socket write through
       three gates of ``bnc_ht`` on its way to ``sock.req_valid``, which the
       link agent's request pick and ready use in the same cycle. The table
       does not name the connection and neither port has a row, so the flag
       gets the launched input delay (20%) and ``sock.req_valid`` the
       launched output delay (80%). The unit run then has no time at all for
       the path and fails by the delay of those gates. The cancel of a
       refused request (``exd_ctl.cancel_valid``), decoded from the address
       map result through two gates, has the same zero budget.
     - unit run fails
     - Name both connections in the table with rows whose split the gates
       fit. The export directory registers the cancel at once, so the
       cancel is captured. Fixed: every ``bnc_ht`` port has a row of its
       own. The flag meets the held choice's write flag in the last gate
       and is named in the table with a 10/90 split, because it leaves the
       link agent's input flop directly. The cancel, the clear mask and the
       directory request are captured.
     - ``make synth TOP=bnc_ht`` with the table ("Results", Home tracker
       ports)
   * - B2
     - ``bnc_ht`` drives the socket request fields, the snoop answer and
       the fabric response packet from the held pick's index through a read
       of all 96 entries (``pa_of(lines[sock_index])``, for example). These
       ports have no row, so each gets the launched output delay, which
       leaves 333 ps inside the tracker. At ``909532f`` the forward packet,
       read the same way, took about 1,207 ps, and these three ports met
       1,167 ps. The unit run therefore fails at them by several hundred
       picoseconds. In the block the link agent writes the request and the
       answer into its HT queue behind a few gates, and the packet layer
       routes the response by its destination and address before it writes
       it into a port's source queue.
     - unit run fails
     - Name the socket request fields and the snoop answer as captured,
       which the figures at ``909532f`` meet. An output register like the
       forward port's would add a cycle to the socket request, and the home
       path's stage table is at 16 of 16 cycles. Give the response packet
       a split that the packet layer's route lookup also fits, or an output
       register, which adds a cycle to every grant and so to the read round
       trip of the throughput target. Fixed: the fields of both are
       captured, their valids leave the held choice as an AND-OR of
       registers, and the response port has an output register. The
       responses to the home are registered at the tracker's input. The two
       valids still miss the launched budget by 428.5 and 147.3 ps at
       ``9fee868``.
     - ``make synth TOP=bnc_ht`` with the table, ``rsp_stage_a`` and
       ``home_stage_a`` in ``bnc_ht_chk``
   * - B3
     - A fabric request's valid and opcode reach ``amap.lookup_valid`` and
       ``fab_req.ready`` through the tracker's take (free entry, eviction
       credit for all but PutM, snoop first, directory port ready). At
       ``909532f`` this took 478 ps (188.9 ps of slack). The table has the
       packet arrive at 45%, the lookup leave by 45% and the ready by 60%,
       so the tracker has 0 ps for the lookup valid and 250 ps for the
       ready and misses by about 478 and 228 ps. The ready closes a loop
       through the packet layer's receive pick, whose two shares (750 and
       667 ps) and the tracker's 478 ps add up to about 1,895 ps, so the
       block fails there too unless the pick is well inside its share. The
       table gives a ready depth for ``bnc_ise`` only.
     - unit run fails, block by this count
     - Drive ``amap.lookup_valid`` from ``fab_req.valid``. The map keeps
       the taken request's result in its second stage, because the tracker
       matches the result with its own registered take. Work out the ready
       from flops and the directory port's ready alone, or name the
       tracker's depth in the table with a split that both units fit.
       Fixed as proposed, except that the ready also decodes the opcode,
       because a PutM needs no eviction credit. The lookup passes through
       the tracker with no gate and gets 2% of the period for the wiring.
     - ``make synth TOP=bnc_ht`` with the table. ``make synth
       TOP=bnc_top`` has not been run.
   * - B4
     - The two-stage resolve writes a new active read in ``LNK`` (cycle 7),
       so its reservation moved from cycle 8 to 9 and its buffer from 10 to
       11, the cycle of the directory answer. The pool steps have no cycle
       to spare. "Architecture", Unit boundaries, requires the pool's
       requests to leave from flops and its grants to come a cycle later.
       An unloaded RdShared of a HOME line is then granted its reservation
       in cycle 10 and its buffer in cycle 13, in ``DWR``, where the entry
       is not yet running and is not loaded into the socket request pick.
       Its request flop is set in cycle 14, the pick holds it in 15 and the
       request is on the link in 17, one cycle over the table's 16.
     - home path target missed by the stage table
     - Fixed. Every fabric read asks for its reservation from the cycle it
       enters ``CAM``, so the grant comes in cycle 9 and the buffer in
       cycle 11, as before the pool's delayed grant. ``LNK`` drops the ask
       of a read placed behind its line and marks a reservation it already
       holds for cancel, and a grant that arrives after the read no longer
       needs it is cancelled as well. A refused read and a read decided to a
       forward or a grant without data give theirs back through the
       decision, as before.
     - ``make test-top_latency`` (home path 14 cycles and request path 12
       on every node and port at ``db1f388``); ``bnc_ht_chk`` assertions
       ``reserve_in_flight_valid_a``, ``reserve_grant_applied_a`` and
       ``reserve_linked_cancel_a`` in the ``ht`` unit tests
   * - B5
     - The link agent returns a SNP credit when the tracker takes the snoop
       into its intake register, not when the snoop is answered, so the
       four credits do not bound the open snoops and the eight reserved
       entries can all be busy. A socket that keeps at least ten snoops
       open, each for a line whose remote copies must first be invalidated
       or recalled over the fabric, keeps a snoop in the intake register or
       at the tracker's input in every cycle. The write block then holds back
       every socket write of the tracker, for any line, for as long as the
       socket keeps this up. A PutM's WbMtoI is never offered, its line
       stays busy, and remote requests for that line wait without a bound.
       No entry waits on a held write, so this is starvation, not deadlock.
       The block at the tracker's input dates from before the intake
       register.
     - request bound broken under legal socket traffic
     - Return the SNP credit when the snoop's entry is freed, so that the
       four credits bound the open snoops and a free reserved entry is
       always found. Fixed: the link agent returns the credit when the
       tracker answers the snoop. Four open snoops answered quickly can
       still keep the block set, so once a write has waited 64 cycles the
       tracker holds back new snoop answers until a write is offered.
     - ``ht_snoop_stream`` (its writes left within 19 cycles, so the
       answer hold itself was not reached), ``answer_hold_a`` and
       ``answer_hold_ends_a``

The socket write block was worked through a snoop in the link agent's
input flop, at the tracker's input, in the intake register and in ``RES``
and ``LNK``, with a write first offered before, during and after each of
them, and no write is offered after the snoop has arrived. In ``LNK`` the
line's active entry no longer asks, because ``RES`` set its snoop flag,
unless its write was offered earlier. Such a write stays offered until the
link agent takes it, and the snoop waits behind it for its completion
instead of in the intake register, so snoops of other lines are answered
while the write waits for a REQ buffer that the socket keeps behind one of
them (``ht_one_req_credit``). A remote request that enters the CAM while the
snoop waits is ordered ahead of it by its lookup, and the snoop is still
placed directly behind the active entry (``ht_snoop_meets_request``). The
intake takes at most one snoop every other cycle, and a snoop that finds no
free entry waits in the intake register and is not lost. The forward
register sends forwards in the order that their entries chose them, and an
entry freed while its FwdRdOwn waits there gets no answer from any node, so
a reused entry meets no stale answer. The intake register is not
on the home path and ``LNK`` lies inside the bank's cycles 7 to 11, so the
stage table stays at 16 cycles with the pool as built. No ``make
test-top_latency`` figure after ``909532f`` is given in "Results".

Review of the newest control logic
----------------------------------

The snoop engine's directory order, the link agent's dispatch lanes and home
tracker stream, the RRT's early request-entry free and the PutM bound at the
home were given to a reviewer who had no part in them. The reviewer read the
RTL against "Interface", "Protocol state tables" and "Architecture", in the
order of the rows below, and ran ``ise_directed`` and
``ise_dir_order_cost``. No defect was shown, so no row has a fix. The time
for the review ran out before the early free was read, and its row says
so. A row without a defect lists what was worked through, and none of
them is a proof.

.. list-table::
   :header-rows: 1
   :widths: 5 35 11 31 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N1
     - Directory order of the snoop engine (``bnc_ise``, ``bnc_ise_arb``).
       A job marks the line, probes the tracker, checks the CompAck table
       and snoops. A job whose mark hit then writes its update, then its
       unmark, and sends its first response only after the unmark's answer.
       An Inv that marked a tracker entry only unmarks, and a job whose mark
       missed sends at once, because it has no way to write. Only mark and
       unmark answers are returned to the entries, and a held directory
       request keeps its entry until taken. A job whose forward is parked
       frees its entry without an unmark and leaves the mark to the job of
       the released forward. An Inv's snoop tag carries
       ``SL_SNOOP_DROP_BIT``. The
       engine reports a recall's snoop to the RRT the cycle after the
       snoop port takes it, and one snoop fires per cycle. The RRT side of
       the recall hold was not read.
     - none shown
     - None from the review. A parked job's unmark could land after the
       mark of its released forward's job and clear it, so a parked job
       now leaves the mark set, and a job marks its line only after the
       older jobs of that line have finished their directory work. The
       order costs 6 cycles per forward and
       per Inv whose mark hit, and 5 per Inv that marked a tracker entry,
       with the
       bench's RLD answering 4 cycles after it takes a request. The RLD
       answers six cycles after it starts, so the cost in the product is
       larger and was not measured.
     - ``ise_directed`` (order, drop bit), ``ise_dir_order_cost``,
       ``ise_park_order``
   * - N2
     - Dispatch lanes and home tracker stream (``bnc_sla_req``,
       ``bnc_sla_stream``). Reads to the RRT use one lane and every other
       request the other, each in order, with a bypass when its queue is
       empty. A WbMtoI or Evict in the other lane takes the RRT port ahead
       of, and may replace, a read that the RRT has not taken. Reordering
       across the lanes is harmless for one line only if the socket never
       sends a WbMtoI or Evict of a line whose read is outstanding, which
       case F8 checks against "Interface". The stream keeps home tracker requests in a FIFO and
       holds an answer only behind queued writebacks of its line, with a
       writeback pushed in the same cycle counted as earlier. The slot
       shift, the pick of the oldest free answer and the write slot under
       push and pop in one cycle were worked through.
     - none shown
     - No change. A read replaced on the RRT port changes the request
       offered while it is valid, so the RRT must not assume a stable
       request, which case F7 checks.
     - not run in this review (``tb_sla`` cases exist)
   * - N3
     - Early request-entry free in the RRT, with an Inv, forward or recall
       after the free, the RLD write at the free, a recall victim taken
       while the completion is unsent, a new request or WbMtoI before the
       CompAck, and a full CompAck table.
     - not reviewed here
     - Reviewed later in cases F1 to F6.
     - none
   * - N4
     - PutM bound at the home (``bnc_ht_intake``, ``bnc_fpl_pool``,
       ``bnc_lbp_alloc``). The HT takes a PutM while its held count, with
       the takes of the two cycles that the count lags, is below
       ``LB_ENTRIES`` / 8 - 1, so at most ``LB_ENTRIES`` / 8 - 1 entries
       hold PutM data. A PutM entry's ``buf_held`` is set by the CAM take,
       so the count sees it one cycle later as the lag allows. The packet
       layer refills its HT stock while stock and received PutMs not yet
       taken stay below ``LB_FPL_STOCK`` (6), and it drops a PutM from that
       count one cycle after the take, so a PutM is counted twice for one
       cycle and is never left out of both. With the HT minimum of ``LB_ENTRIES`` /
       8 + ``LB_FPL_STOCK`` one buffer stays free, as "Architecture"
       states. A PutM buffer handed over to another entry leaves the count,
       and that case was not worked through.
     - none shown
     - No change.
     - not run in this review

Review of the early request-entry free and the dispatch lanes
-------------------------------------------------------------

The RRT's early request-entry free (case R11 as built) and the link agent's
two dispatch lanes were then given to a reviewer who had no part in either.
The reviewer read ``bnc_rrt_entry``, ``bnc_rrt_cmp``, ``bnc_rrt_dirq``,
``bnc_rrt_res``, ``bnc_sla``, ``bnc_sla_cat``, ``bnc_sla_tx``,
``bnc_sla_req``, ``bnc_ise`` and ``bnc_rld_order`` against "Interface",
"Protocol state tables" and "Architecture", and worked each case below cycle
by cycle. The RLD was taken to apply the RRT's and the ISE's writes of one
line in the order it accepts them. Cases F5 and F6 fail at the controller's
ports, each in a one-controller test written from "Interface" and run on the
``one_high`` build. A row without a defect lists what was worked through,
and none of them is a proof.

.. list-table::
   :header-rows: 1
   :widths: 5 35 11 31 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - RLD write at the free. The entry leaves ``ST_CMP`` in the cycle after
       the link agent takes its last response and is freed with its final
       update (S or M, clearing the busy mark), or with an unmark or clear
       when it ends use-once. The RLD then holds S or M while the
       completion may still wait in the link agent, which is what the S and
       M rows of "Protocol state tables", Requester side, allow. A forward or
       Inv whose probe finds the entry in ``ST_DONE`` retries, so its mark
       comes first and its own update comes after the entry's. An Inv whose
       probe finds the entry still in ``ST_CMP`` after the take sets the Inv
       flag, so the entry clears the way, and the Inv's table query turns
       the S grant into a use-once grant if it has not started, or waits
       for its CompAck if it has.
     - none shown
     - No change.
     - not run in this review
   * - F2
     - Recall victim taken while the completion is unsent. After the final
       update the way is idle and can be a victim. The recall's snoop goes
       through the ISE, whose table query counts the completion from the
       link agent's take (the input queue, the completion offered and the
       table), so the snoop waits for the socket's CompAck, and the link
       agent holds a snoop behind a completion of its line that has
       started. A WbMtoI that the socket sends once the completion has
       arrived finds the recall entry and gives it the data, and an Evict
       frees a recall that has not snooped.
     - none shown
     - No change.
     - not run in this review
   * - F3
     - New request from the socket before the CompAck. A RdShared still
       outstanding beside the one completed reaches the RRT after the free,
       opens a new entry and sends a second RdShared, which costs a fabric
       read and nothing else. An Upgrade or RdOwn sent on the S completion
       links behind an entry still in ``ST_DONE``, which then frees without
       an update and promotes it with the held flag, so the way at I counts
       as a hit and Upgrade is sent. After the free the Upgrade's lookup
       hits S. An Inv meeting the Upgrade waits in the table for the
       started S grant, and the socket answers its snoop from S (link rule
       1), so the home sends DataM.
     - none shown
     - No change.
     - not run in this review
   * - F4
     - WbMtoI from the socket before the CompAck of its M grant ("Interface",
       Requests outstanding together for one line, lets it follow the
       completion at once). Behind an entry in ``ST_DONE`` it links, the
       entry writes M because its successor is not a request entry, and
       the writeback's check then finds M and sends PutM. A forward that
       meets it retries on ``ST_DONE`` and ``ST_WB_CHECK`` and is then
       served from the writeback's buffer. If the forward's mark came first,
       the writeback keeps its data under the mark, the forward's snoop
       waits in the table for the CompAck, and a snoop answer without data
       is served from the writeback entry.
     - none shown
     - No change.
     - not run in this review
   * - F5
     - Full CompAck table. A read completion that finds the table full, or
       its tag still there, stays at the head of the link agent's RRT input
       queue, so its entry stays in ``ST_CMP`` and is not freed, and the
       queued line counts as busy for the ISE. The Cmps of WbMtoI and Evict
       use the same RRT completion port and input queue, and the RRT's
       completion pick takes the lowest entry, so every request entry comes
       before the writeback entries. A WbMtoI whose Cmp is ready while the
       table is full therefore waits until every read completion ahead of it
       has found a free table entry. In ``top_one_high_wb_behind_full_cat``
       the socket sends each CompAck 50 cycles after its completion, inside
       ``SL_FIRST_RSP_BOUND``, while 128 reads are open. 56 cycles after
       the WbMtoI was queued the table held 32 entries, 5 request entries
       waited in ``ST_CMP`` and the WbMtoI's Cmp was ready, and the socket
       model stopped the run on the missed bound. With the CompAcks sent at
       once (``+ack_delay=0``) the table held at most 9 and the Cmp met the
       bound.
     - first-response bound missed
     - Fixed. Each tracker hands its Cmps to an input queue of their own in
       the link agent, apart from its completions with data, so a Cmp no
       longer waits behind a read completion that waits for a table entry.
     - ``top_one_high_wb_behind_full_cat`` (passes, Cmp 33 cycles after
       the WbMtoI was queued at seed 1)
   * - F6
     - Inv whose mark misses while the RLD answer that took the line's way
       as a victim still waits in the RLD's reorder slots. The socket holds
       line X in S, in an idle way or after an early free with the S
       completion still in the link agent. An RRT allocation of another line
       in X's set takes X's way as its victim and writes the row, but its
       answer waits in its reorder slot behind an earlier RRT operation
       held in another bank, for example the last of three operations on
       one row there, each held until the one ahead has written the row
       (six cycles apart). An Inv for X marks through the ISE port, reads
       the row after the allocation's write and misses. Its answer leaves
       ``MOD`` five cycles after the allocation's, and its probe resolves
       at the RRT about three cycles later. If the allocation's answer has
       not left the reorder slot by then (held about nine cycles or more),
       no victim is queued yet, the RRT answers a miss, and the ISE sends
       InvAck at once, without a table query or a snoop. The unsent S
       completion then goes out as S, and the socket keeps S until the
       recall of X snoops it, while the Inv's requester writes the line.
       The ISE retries for a victim only from the RRT's registered answer
       onward (``victim_busy``). ``top_one_high_inv_victim_reorder`` reaches
       this order with five reads of one row of the next bank ahead of the
       allocation. In its seventh round (lead -10) the controller sent
       InvAck for the line 24 cycles after the Inv reached it, without a
       snoop, while the socket held S, and node 3 then took M. With three
       or four reads ahead it fails in rounds 19 and 13, and with none or
       two all 64 rounds (leads -16 to 47) pass. The internal order above is
       inferred from those runs and the port log (the five reads left six
       cycles apart and the allocating read right after them), not from a
       dump of the RLD and the ISE.
     - data corruption
     - Fixed in ``bnc_rld``. An ISE operation now waits for an older RRT
       operation on its set until that operation's answer has left the
       reorder slots for the RRT, not only until its bank answered, so the
       victim is queued in the RRT before the Inv's probe is taken.
       ``bnc_rld_chk`` asserts that the ISE's answer comes in a later
       cycle.
     - ``top_one_high_inv_victim_reorder``, ``dir_rld_512x4`` and
       ``dir_rld_8192x4``
   * - F7
     - Request that changes on the RRT port while valid. A WbMtoI or Evict
       of the other lane can replace a read that the RRT has not taken. The
       RRT keeps nothing of a request it does not accept: its ready is
       worked out from the current opcode (writeback tokens or a free
       request entry), the CAM registers a match only with an accept, and
       the early lookup is found by line at resolve, not by port order. The
       link agent takes a lane only on the accept it offered, and
       ``bnc_sla_chk`` allows only a read to be replaced, and only by a
       WbMtoI or Evict.
     - none shown
     - No change.
     - not run in this review
   * - F8
     - Reorder across the lanes for one line. "Interface", Requests
       outstanding together for one line, keeps a WbMtoI or Evict from being
       outstanding with any other request of the line, and a read is
       outstanding until its completion arrives, which the RRT can send only
       after it has taken the read. A socket that holds S and sends RdOwn
       or Upgrade, or that keeps S after answering a snoop, must hold its
       Evict until the completion. A WbMtoI sent on an M grant before its
       CompAck reaches dispatch after the read was taken. A refused read
       takes the other lane itself. The controller does not check the rule
       at its port.
     - none shown
     - No change.
     - not run in this review
