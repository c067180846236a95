// Top-level cases of export directory eviction and read rate

// Wait until a hold has caught the given number of packets
task automatic wait_held_count(tb_hold hold, int count, string what);
  for (int waited = 0; hold.held.size() < count; waited++) begin
    if (waited > watchdog_limit)
      tb_fail($sformatf("%s: the switch caught %0d of %0d packets", what, hold.held.size(), count));
    @(posedge clk);
  end
endtask

// Wait until the watched packet reaches the watched controller
task automatic wait_watched(string what);
  for (int waited = 0; watch_at == 0; waited++) begin
    if (waited > watchdog_limit) tb_fail($sformatf("%s never reached node %0d", what, watch_node));
    @(posedge clk);
  end
endtask

// The first grant of a line to a node at or after a cycle
function automatic tb_pkt grant_since(int home, int dst, line_addr_t line, longint unsigned since);
  foreach (fabric.log[i]) begin
    tb_pkt packet;
    packet = fabric.log[i];
    if (packet.hdr.opcode inside {F_DATA_M, F_GRANT_M} && int'(packet.hdr.src) == home &&
        int'(packet.hdr.dst) == dst && line_of(
            packet.hdr.addr
        ) == line && packet.arrived >= since)
      return packet;
  end
  return null;
endfunction

// Progress line, flushed at once so that a long run can be followed
function automatic void progress(string text);
  tb_note(text);
  $fflush();
endfunction

// Line of a home in one export directory set, one line per slot
function automatic line_addr_t set_line(int home, int set_index, int slot);
  return tb_line(home, set_index + slot * int'(EXD_SETS));
endfunction

// Read new lines of a full export directory set from one node until the
// hold catches the packet that shows the wanted line leaving the directory.
// Each allocation evicts one unmarked way, searched from a pointer that
// rotates, so an idle line is taken within two rounds of the set.
task automatic fill_until_held(int home, int set_index, int reader, int first_slot,
                               tb_hold caught, inout line_addr_t lines[$], input string what);
  int reads;
  for (reads = 0; caught.held.size() == 0; reads++) begin
    if (reads == 2 * DIR_WAYS) begin
      wait_cycles(1000);
      if (caught.held.size() == 0)
        tb_fail($sformatf("%s: the line stayed in set %0d through %0d allocations", what,
                          set_index, reads));
      break;
    end
    lines.push_back(set_line(home, set_index, first_slot + reads));
    run_op(reader, reads % 4, OP_LOAD, lines[$], what);
  end
  tb_note($sformatf("%s: line left set %0d after %0d reads of new lines, %s held", what,
                    set_index, reads, caught.opcode.name()));
endtask

// Release a hold and return the cycle in which its packet reaches a controller
task automatic release_watched(tb_hold hold, int node, fab_op_e opcode, line_addr_t line,
                               string what, output longint unsigned at);
  watch_node = node;
  watch_opcode = opcode;
  watch_line = line;
  watch_at = 0;
  watch_snoop_at = 0;
  fabric.release_hold(hold);
  wait_watched(what);
  at = watch_at;
  watch_node = -1;
endtask

// The store must still be open while the eviction waits for its InvAck
task automatic check_upgrade_waits(string what, int requester, line_addr_t line,
                                   longint unsigned since, tb_cop upgrade, int settle);
  tb_pkt grant;
  wait_cycles(settle);
  grant = grant_since(0, requester, line, since);
  if (grant != null)
    tb_fail($sformatf(
            "%s: %s to node %0d while the eviction waits for its InvAck",
            what,
            grant.hdr.opcode.name(),
            requester
            ));
  if (upgrade.done) tb_fail($sformatf("%s: the store completed while the eviction was open", what));
endtask

// A back-invalidation of home 0's export directory crossing an Upgrade from
// node 1. The line's set is filled with lines that node 3 reads, and node 3
// reads further lines of the set until the line is the victim, while the
// switch holds the Upgrade and the Inv to node 1. With the Upgrade first, it
// reaches the home while the Inv is still held. With the Inv first, the Inv
// reaches node 1 and the switch holds the InvAcks, so the eviction is still
// open when the Upgrade reaches the home.
task automatic test_evict_upgrade(bit upgrade_first, bit vector_mode);
  localparam int REQUESTER = 1;
  localparam int READER = 3;
  localparam int SET_INDEX = 600;
  localparam int SETTLE = 300;
  string what;
  line_addr_t line;
  line_addr_t filled[$];
  int sharers[$];
  tb_cop upgrade;
  tb_hold upgrade_hold;
  tb_hold inv_hold;
  tb_hold ack_hold;
  tb_pkt inv;
  tb_pkt grant;
  longint unsigned since;
  longint unsigned upgrade_in;
  longint unsigned inv_in;
  bit expected[MAX_NODES];
  bit seen[MAX_NODES];
  int expected_count;
  int seen_count;
  what = $sformatf(
      "Upgrade %s the Inv, %s",
      upgrade_first ? "before" : "after",
      vector_mode ? "pair vector" : "exact pointer"
  );

  // Sharers past four need node models
  if (vector_mode) setup_nodes(8);
  start_machine(ROUTE_PORT0);

  // Share the line and fill the rest of its set
  line = set_line(0, SET_INDEX, 0);
  if (vector_mode) sharers = '{REQUESTER, 3, 4, 5, 6, 7};
  else sharers = '{REQUESTER};
  share_line(line, sharers, "sharer");
  for (int k = 1; k < DIR_WAYS; k++) begin
    filled.push_back(set_line(0, SET_INDEX, k));
    run_op(READER, k % 4, OP_LOAD, filled[$], "reader filling the set");
  end
  tb_note($sformatf("%s: set of line %h full", what, line));

  // Nodes that the line's eviction must invalidate
  if (vector_mode) vector_targets(0, -1, sharers, expected, expected_count);
  else begin
    foreach (expected[n]) expected[n] = 0;
    expected[REQUESTER] = 1;
    expected_count = 1;
  end

  // Hold the Upgrade, the Inv to node 1 and, with the Inv first, every InvAck
  upgrade_hold = fabric.hold(F_UPGRADE, 0, 0, line, 1);
  upgrade = issue(REQUESTER, 0, OP_STORE, line);
  wait_held(upgrade_hold, what);
  inv_hold = fabric.hold(F_INV, REQUESTER, 0, line, 1);
  if (!upgrade_first) ack_hold = fabric.hold(F_INV_ACK, 0, 0, line, expected_count);

  // Allocate in the set until the line is the victim
  since = tb_cycle;
  fill_until_held(0, SET_INDEX, READER, DIR_WAYS, inv_hold, filled, what);
  inv = inv_hold.held[0];
  if (!inv.hdr.to_home)
    tb_fail($sformatf("%s: the back-invalidation does not name the home as ack target", what));
  if (upgrade.done) tb_fail($sformatf("%s: the store completed before the eviction", what));

  // Cross the Inv and the Upgrade in the order named
  if (upgrade_first) begin
    release_watched(upgrade_hold, 0, F_UPGRADE, line, "the Upgrade", upgrade_in);
    tb_note($sformatf("%s: Upgrade at node 0, Inv held in the switch", what));
    check_upgrade_waits(what, REQUESTER, line, since, upgrade, SETTLE);
    release_watched(inv_hold, REQUESTER, F_INV, line, "the Inv", inv_in);
  end else begin
    release_watched(inv_hold, REQUESTER, F_INV, line, "the Inv", inv_in);
    wait_held_count(ack_hold, expected_count, "InvAcks of the eviction");
    tb_note($sformatf("%s: Inv at node %0d, %0d InvAcks held in the switch", what, REQUESTER,
                      expected_count));
    release_watched(upgrade_hold, 0, F_UPGRADE, line, "the Upgrade", upgrade_in);
    check_upgrade_waits(what, REQUESTER, line, since, upgrade, SETTLE);
    fabric.release_hold(ack_hold);
  end
  tb_note($sformatf("%s: Upgrade at node 0 in cycle %0d, Inv at node %0d in cycle %0d", what,
                    upgrade_in, REQUESTER, inv_in));
  if (upgrade_first ? upgrade_in >= inv_in : inv_in >= upgrade_in)
    tb_fail($sformatf("%s: the crossing went the other way", what));

  // DataM after the back-invalidation
  wait_op(upgrade, what);
  expect_packet(F_INV_ACK, REQUESTER, 0, line, what);
  grant = grant_since(0, REQUESTER, line, since);
  if (grant == null || grant.hdr.opcode != F_DATA_M)
    tb_fail($sformatf(
            "%s: the Upgrade got %s, expected DataM",
            what,
            grant == null ? "no grant" : grant.hdr.opcode.name()
            ));
  if (grant.arrived < inv.arrived) tb_fail($sformatf("%s: DataM left the home before the Inv", what));
  if (grant.hdr.ack_cnt != 0)
    tb_fail($sformatf(
            "%s: DataM ack count %0d after the eviction, expected 0", what, grant.hdr.ack_cnt));
  if (sockets[REQUESTER].core_state(0, line) != MESI_M)
    tb_fail($sformatf(
            "%s: the store left core 0 in %s", what, sockets[REQUESTER].core_state(0, line).name()
            ));

  // Every marked node, and only those, was invalidated
  inv_targets_seen(0, -1, 1, line, since, seen, seen_count);
  check_targets(what, expected, seen);
  tb_note($sformatf("%s: DataM after %0d Invs of the eviction", what, seen_count));

  // Read everything back
  drain(what);
  sweep_all(line);
  final_sweep(filled);
endtask

// A back-invalidation of home 0's export directory that is still inside the
// home when node 1's Upgrade of the line arrives there. Node 2 shares the
// other fifteen lines of the set. The switch stops returning node 0's FWD
// credits, and stores of node 3 to lines of other sets that node 2 shares
// use them up, so every later Inv of the home waits inside it. Stores to
// nine of the fifteen lines then keep their ways busy on their Invs. The
// victim search takes the unmarked ways in turn from a rotating pointer, so
// seven reads of new lines of the set evict the line, each into an eviction
// entry of its own. Only then does the switch let the Upgrade through. Once
// the credits flow again, the Upgrade must get DataM after the Inv.
task automatic test_evict_upgrade_inv_in_home();
  localparam int REQUESTER = 1;
  localparam int SHARER = 2;
  localparam int WRITER = 3;
  localparam int SET_INDEX = 640;
  localparam int BURN_INDEX = 2000;
  localparam int BURN_LIMIT = 40;
  localparam int BURN_WAIT = 1500;
  localparam int SETTLE = 300;
  localparam int BUSY_EACH = 3;
  localparam int UNMARKED = DIR_WAYS - 3 * BUSY_EACH;
  string what;
  line_addr_t line;
  line_addr_t filled[$];
  line_addr_t burned[$];
  int sharers[$];
  tb_cop upgrade;
  tb_cop blocked;
  tb_cop stores[$];
  tb_hold upgrade_hold;
  tb_pkt inv;
  tb_pkt grant;
  longint unsigned since;
  longint unsigned upgrade_in;
  bit expected[MAX_NODES];
  bit seen[MAX_NODES];
  int seen_count;
  int fwd_before;
  int core;
  what = "Upgrade at the home while the eviction's Inv is inside it";
  if (UNMARKED > EVICT_ENTRIES)
    tb_fail($sformatf("%s: %0d evicting reads need more than %0d eviction entries", what, UNMARKED,
                      EVICT_ENTRIES));
  start_machine(ROUTE_PORT0);

  // Share the line with node 1 and the rest of its set with node 2
  line = set_line(0, SET_INDEX, 0);
  sharers = '{REQUESTER};
  share_line(line, sharers, "sharer");
  for (int k = 1; k < DIR_WAYS; k++) begin
    filled.push_back(set_line(0, SET_INDEX, k));
    run_op(SHARER, k % 4, OP_LOAD, filled[$], "sharer filling the set");
  end
  for (int k = 2 * BUSY_EACH; k < 3 * BUSY_EACH; k++)
    run_op(WRITER, k % 4, OP_LOAD, filled[k], "second sharer of a line that node 2 upgrades");
  progress($sformatf("%s: set of line %h full", what, line));

  // Hold the Upgrade in the switch
  upgrade_hold = fabric.hold(F_UPGRADE, 0, 0, line, 1);
  upgrade = issue(REQUESTER, 0, OP_STORE, line);
  wait_held(upgrade_hold, what);

  // Use up node 0's FWD credits with the Invs of node 3's stores
  fabric.freeze_credits(0, int'(VN_FWD), 1);
  blocked = null;
  for (int k = 0; k < BURN_LIMIT && blocked == null; k++) begin
    tb_cop store;
    burned.push_back(tb_line(0, BURN_INDEX + k));
    run_op(SHARER, k % 4, OP_LOAD, burned[$], "sharer of a store's line");
    store = issue(WRITER, k % 4, OP_STORE, burned[$]);
    for (int waited = 0; !store.done && waited < BURN_WAIT; waited++) @(posedge clk);
    if (!store.done) blocked = store;
  end
  if (blocked == null)
    tb_fail($sformatf("%s: %0d stores did not use up node 0's FWD credits", what, BURN_LIMIT));
  if (find_packet(F_INV, 0, SHARER, blocked.line) != null)
    tb_fail($sformatf("%s: the blocked store's Inv left node 0", what));
  progress($sformatf("%s: FWD credits of node 0 used up after %0d stores", what, burned.size()));

  // Keep nine ways busy with stores that wait on their Invs: node 3 and
  // node 1 on cores that are free, and node 2 upgrading lines node 3 shares
  since = tb_cycle;
  fwd_before = 0;
  foreach (fabric.log[i]) if (fabric.log[i].vnet == VN_FWD && fabric.log[i].from_node == 0) fwd_before++;
  core = 0;
  for (int k = 0; k < BUSY_EACH; k++) begin
    if (core == blocked.core) core++;
    stores.push_back(issue(WRITER, core, OP_STORE, filled[k]));
    core++;
  end
  for (int k = 0; k < BUSY_EACH; k++)
    stores.push_back(issue(REQUESTER, k + 1, OP_STORE, filled[BUSY_EACH + k]));
  for (int k = 0; k < BUSY_EACH; k++)
    stores.push_back(issue(SHARER, k, OP_STORE, filled[2 * BUSY_EACH + k]));
  for (int k = 0; k < BUSY_EACH; k++) begin
    wait_packet(F_RD_OWN, WRITER, 0, filled[k], what);
    wait_packet(F_RD_OWN, REQUESTER, 0, filled[BUSY_EACH + k], what);
    wait_packet(F_UPGRADE, SHARER, 0, filled[2 * BUSY_EACH + k], what);
  end
  wait_cycles(SETTLE);

  // Reads of new lines of the set, one for each unmarked way
  for (int k = 0; k < UNMARKED; k++) begin
    filled.push_back(set_line(0, SET_INDEX, DIR_WAYS + k));
    run_op(SHARER, 3, OP_LOAD, filled[$], "reader evicting from the set");
  end
  foreach (fabric.log[i]) if (fabric.log[i].vnet == VN_FWD && fabric.log[i].from_node == 0) fwd_before--;
  if (fwd_before != 0) tb_fail($sformatf("%s: a forward left node 0 while its credits were used up", what));
  foreach (stores[k])
    if (stores[k].done) tb_fail($sformatf("%s: a store finished without its Inv", what));
  if (upgrade.done) tb_fail($sformatf("%s: the store completed before the eviction", what));

  // Let the Upgrade reach the home and check that it waits
  release_watched(upgrade_hold, 0, F_UPGRADE, line, "the Upgrade", upgrade_in);
  progress($sformatf("%s: Upgrade at node 0 in cycle %0d, FWD credits still held", what, upgrade_in));
  check_upgrade_waits(what, REQUESTER, line, since, upgrade, SETTLE);
  if (find_packet(F_INV, 0, REQUESTER, line) != null)
    tb_fail($sformatf("%s: the Inv left the home before its credits returned", what));
  fabric.freeze_credits(0, int'(VN_FWD), 0);

  // DataM after the back-invalidation, whose Inv left the home after the Upgrade arrived
  wait_op(upgrade, what);
  wait_op(blocked, what);
  foreach (stores[k]) wait_op(stores[k], what);
  inv = find_packet(F_INV, 0, REQUESTER, line);
  if (inv == null)
    tb_fail($sformatf("%s: no Inv of line %h to node %0d, so the reads did not evict it", what, line,
                      REQUESTER));
  if (!inv.hdr.to_home)
    tb_fail($sformatf("%s: the back-invalidation does not name the home as ack target", what));
  if (inv.arrived <= upgrade_in)
    tb_fail($sformatf("%s: the Inv left the home in cycle %0d, before the Upgrade arrived in %0d",
                      what, inv.arrived, upgrade_in));
  expect_packet(F_INV_ACK, REQUESTER, 0, line, what);
  grant = grant_since(0, REQUESTER, line, since);
  if (grant == null || grant.hdr.opcode != F_DATA_M)
    tb_fail($sformatf(
            "%s: the Upgrade got %s, expected DataM",
            what,
            grant == null ? "no grant" : grant.hdr.opcode.name()
            ));
  if (grant.arrived < inv.arrived) tb_fail($sformatf("%s: DataM left the home before the Inv", what));
  if (grant.hdr.ack_cnt != 0)
    tb_fail($sformatf(
            "%s: DataM ack count %0d after the eviction, expected 0", what, grant.hdr.ack_cnt));
  if (sockets[REQUESTER].core_state(0, line) != MESI_M)
    tb_fail($sformatf(
            "%s: the store left core 0 in %s", what, sockets[REQUESTER].core_state(0, line).name()
            ));
  foreach (expected[n]) expected[n] = 0;
  expected[REQUESTER] = 1;
  inv_targets_seen(0, -1, 1, line, since, seen, seen_count);
  check_targets(what, expected, seen);
  progress($sformatf("%s: Inv left node 0 in cycle %0d, DataM reached the switch in cycle %0d", what,
                     inv.arrived, grant.arrived));

  // Read everything back
  drain(what);
  sweep_all(line);
  foreach (burned[i]) filled.push_back(burned[i]);
  final_sweep(filled);
endtask

// Export directory eviction with the eviction buffer full. Node 3 fills
// EVICT_ENTRIES sets of home 0 and reads one more line in each, and the
// switch holds the Inv of every victim, so each eviction entry waits for its
// InvAck. A read of another new line must then wait for an entry, while a
// store of node 0 to a line that node 2 shares is still served. Once the
// Invs are released, the waiting read completes.
task automatic test_evict_buffer_full();
  localparam int READER = 3;
  localparam int OTHER = 2;
  localparam int SET_INDEX = 700;
  localparam int SETTLE = 2000;
  line_addr_t lines[$];
  line_addr_t shared_line;
  line_addr_t waiting_line;
  line_addr_t victim_lines[$];
  tb_cop ops[$];
  tb_cop waiting;
  tb_cop local_store;
  tb_hold inv_hold;
  longint unsigned since;
  longint unsigned released;
  int victims;
  start_machine(ROUTE_BOTH);

  // Fill one set per eviction entry
  for (int s = 0; s < EVICT_ENTRIES; s++)
  for (int k = 0; k < DIR_WAYS; k++) begin
    lines.push_back(set_line(0, SET_INDEX + s, k));
    ops.push_back(issue(READER, k % 4, OP_LOAD, lines[$]));
  end
  foreach (ops[i]) wait_op(ops[i], "reader filling the sets");
  shared_line = set_line(0, SET_INDEX + EVICT_ENTRIES + 1, 0);
  run_op(OTHER, 0, OP_LOAD, shared_line, "sharer of the line node 0 stores");
  progress($sformatf("eviction buffer full: %0d sets of %0d ways full", EVICT_ENTRIES, DIR_WAYS));

  // One more allocation in each set takes a victim whose Inv the switch holds
  inv_hold = fabric.hold(F_INV, READER, 1, line_addr_t'(0), EVICT_ENTRIES);
  since = tb_cycle;
  ops.delete();
  for (int s = 0; s < EVICT_ENTRIES; s++) begin
    lines.push_back(set_line(0, SET_INDEX + s, DIR_WAYS));
    ops.push_back(issue(READER, s % 4, OP_LOAD, lines[$]));
  end
  foreach (ops[i]) wait_op(ops[i], "reads that evict");
  wait_held_count(inv_hold, EVICT_ENTRIES, "Invs of the victims");
  progress($sformatf("eviction buffer full: %0d victims wait for their InvAcks", EVICT_ENTRIES));

  // A read of a new line waits, a socket snoop at the home does not
  waiting_line = set_line(0, SET_INDEX + EVICT_ENTRIES, 0);
  waiting = issue(OTHER, 1, OP_LOAD, waiting_line);
  local_store = issue(0, 0, OP_STORE, shared_line);
  wait_op(local_store, "node 0's store while the eviction buffer is full");
  wait_cycles(SETTLE);
  if (waiting.done)
    tb_fail($sformatf("read of line %h completed while all %0d eviction entries were held",
                      waiting_line, EVICT_ENTRIES));
  victims = 0;
  foreach (fabric.log[i])
  if (fabric.log[i].hdr.opcode == F_INV && fabric.log[i].hdr.to_home &&
      int'(fabric.log[i].hdr.src) == 0 && int'(fabric.log[i].hdr.dst) == READER &&
      fabric.log[i].arrived >= since)
    victims++;
  if (victims != EVICT_ENTRIES)
    tb_fail($sformatf("%0d back-invalidations to node %0d with %0d eviction entries", victims,
                      READER, EVICT_ENTRIES));
  progress($sformatf("eviction buffer full: read of line %h still waiting after %0d cycles",
                     waiting_line, SETTLE));

  // Release the victims
  foreach (inv_hold.held[i]) victim_lines.push_back(line_of(inv_hold.held[i].hdr.addr));
  released = tb_cycle;
  fabric.release_hold(inv_hold);
  wait_op(waiting, "read that waited for an eviction entry");
  if (waiting.done_at <= released) tb_fail("the waiting read completed before the release");
  foreach (victim_lines[i]) wait_packet(F_INV_ACK, READER, 0, victim_lines[i], "victim's InvAck");
  drain("eviction buffer full");
  progress($sformatf("eviction buffer full: waiting read done %0d cycles after the release",
                     waiting.done_at - released));
  lines.push_back(waiting_line);
  lines.push_back(shared_line);
  final_sweep(lines);
endtask

// A victim in GONE whose recall crosses the owner's PutM. Node 2 owns the
// line, node 3 fills the rest of its set and reads further lines of it until
// the line is the victim, and the switch holds the recall (FwdRdOwn naming
// the home). Node 2's socket then writes the line back. With the PutM first,
// it reaches the home while the recall is held and must wait behind the
// eviction. Otherwise the switch holds the PutM and the recall is served at
// node 2 from the writeback's data. In both orders the eviction takes node
// 2's data as HomeData and the PutM gets a stale WbAck.
task automatic test_evict_recall_putm(bit putm_first);
  localparam int OWNER = 2;
  localparam int READER = 3;
  localparam int SET_INDEX = 800;
  localparam int SETTLE = 300;
  string what;
  line_addr_t line;
  line_addr_t filled[$];
  tb_cop writeback;
  tb_hold recall_hold;
  tb_hold putm_hold;
  tb_pkt recall;
  tb_pkt ack;
  longint unsigned since;
  longint unsigned putm_in;
  longint unsigned recall_in;
  what = putm_first ? "PutM before the recall" : "PutM after the recall";
  start_machine(ROUTE_PORT0);

  // Own the line and fill the rest of its set
  line = set_line(0, SET_INDEX, 0);
  run_op(OWNER, 0, OP_STORE, line, "owner write");
  for (int k = 1; k < DIR_WAYS; k++) begin
    filled.push_back(set_line(0, SET_INDEX, k));
    run_op(READER, k % 4, OP_LOAD, filled[$], "reader filling the set");
  end

  // Allocate in the set until the line is recalled
  recall_hold = fabric.hold(F_FWD_RD_OWN, OWNER, 0, line, 1);
  since = tb_cycle;
  fill_until_held(0, SET_INDEX, READER, DIR_WAYS, recall_hold, filled, what);
  recall = recall_hold.held[0];
  if (!recall.hdr.to_home) tb_fail($sformatf("%s: the recall does not name the home", what));

  // Write the line back from the owner's socket
  if (putm_first) begin
    watch_node = 0;
    watch_opcode = F_PUTM;
    watch_line = line;
    watch_at = 0;
    watch_snoop_at = 0;
    writeback = issue(OWNER, 0, OP_EVICT, line);
    wait_watched("the PutM");
    putm_in = watch_at;
    watch_node = -1;
    wait_cycles(SETTLE);
    if (find_packet(F_WB_ACK, 0, OWNER, line) != null)
      tb_fail($sformatf("%s: WbAck while the eviction of the line was open", what));
    release_watched(recall_hold, OWNER, F_FWD_RD_OWN, line, "the recall", recall_in);
  end else begin
    putm_hold = fabric.hold(F_PUTM, 0, 0, line, 1);
    writeback = issue(OWNER, 0, OP_EVICT, line);
    wait_held(putm_hold, what);
    release_watched(recall_hold, OWNER, F_FWD_RD_OWN, line, "the recall", recall_in);
    wait_packet(F_HOME_DATA, OWNER, 0, line, what);
    release_watched(putm_hold, 0, F_PUTM, line, "the PutM", putm_in);
  end
  tb_note($sformatf("%s: PutM at node 0 in cycle %0d, recall at node %0d in cycle %0d", what,
                    putm_in, OWNER, recall_in));
  if (putm_first ? putm_in >= recall_in : recall_in >= putm_in)
    tb_fail($sformatf("%s: the crossing went the other way", what));

  // HomeData for the recall and a stale WbAck for the PutM
  wait_op(writeback, what);
  wait_packet(F_HOME_DATA, OWNER, 0, line, what);
  wait_packet(F_WB_ACK, 0, OWNER, line, what);
  drain(what);
  ack = find_packet(F_WB_ACK, 0, OWNER, line);
  if (!ack.hdr.stale) tb_fail($sformatf("%s: WbAck without stale after the eviction", what));
  if (count_packets(F_FWD_RD_OWN, 0, OWNER, line) != 1)
    tb_fail($sformatf("%s: %0d recalls of the line", what, count_packets(
                      F_FWD_RD_OWN, 0, OWNER, line)));
  tb_note($sformatf("%s: recall answered with HomeData, WbAck stale", what));

  // Every node reads the owner's data
  sweep_all(line);
  final_sweep(filled);
endtask

// Eviction of a line with sharers, in exact pointers (nodes 1 to 3) or in
// the pair vector (nodes 1 to 6, node models past four). Node 3 reads new
// lines of the line's set until the line is the victim. Exactly the expected
// nodes get an Inv naming the home and ack it, every socket loses its copy,
// and a write afterwards finds the line HOME and gets DataM with no acks.
task automatic test_evict_sharers(bit vector_mode);
  localparam int READER = 3;
  localparam int WRITER = 1;
  localparam int SET_INDEX = 900;
  string what;
  line_addr_t line;
  line_addr_t filled[$];
  int sharers[$];
  tb_hold inv_hold;
  tb_pkt grant;
  longint unsigned since;
  bit expected[MAX_NODES];
  bit seen[MAX_NODES];
  int expected_count;
  int seen_count;
  what = vector_mode ? "eviction in the pair vector" : "eviction in exact pointers";
  if (vector_mode) setup_nodes(8);
  start_machine(ROUTE_BOTH);

  // Share the line and fill the rest of its set
  line = set_line(0, SET_INDEX, 0);
  if (vector_mode) sharers = '{1, 2, 3, 4, 5, 6};
  else sharers = '{1, 2, 3};
  share_line(line, sharers, "sharer");
  for (int k = 1; k < DIR_WAYS; k++) begin
    filled.push_back(set_line(0, SET_INDEX, k));
    run_op(READER, k % 4, OP_LOAD, filled[$], "reader filling the set");
  end

  // Allocate in the set until the line is the victim
  inv_hold = fabric.hold(F_INV, WRITER, 0, line, 1);
  since = tb_cycle;
  fill_until_held(0, SET_INDEX, READER, DIR_WAYS, inv_hold, filled, what);
  fabric.release_hold(inv_hold);

  // Exactly the expected nodes were invalidated and acked
  if (vector_mode) vector_targets(0, -1, sharers, expected, expected_count);
  else begin
    foreach (expected[n]) expected[n] = 0;
    foreach (sharers[i]) expected[sharers[i]] = 1;
    expected_count = sharers.size();
  end
  for (int n = 0; n < MAX_NODES; n++)
    if (expected[n]) wait_packet(F_INV_ACK, n, 0, line, what);
  drain(what);
  inv_targets_seen(0, -1, 1, line, since, seen, seen_count);
  check_targets(what, expected, seen);
  for (int n = 1; n < NODES; n++)
    for (int core = 0; core < 4; core++)
      if (sockets[n].core_state(core, line) != MESI_I)
        tb_fail($sformatf("%s: node %0d core %0d kept the line in %s", what, n, core,
                          sockets[n].core_state(core, line).name()));
  tb_note($sformatf("%s: %0d Invs naming the home, all acked", what, seen_count));

  // A write finds the line HOME
  since = tb_cycle;
  run_op(WRITER, 0, OP_STORE, line, "write after the eviction");
  grant = grant_since(0, WRITER, line, since);
  if (grant == null || grant.hdr.opcode != F_DATA_M || grant.hdr.ack_cnt != 0)
    tb_fail($sformatf("%s: the write after the eviction got %s", what,
                      grant == null ? "no grant" : grant.describe()));
  inv_targets_seen(0, WRITER, 0, line, since, seen, seen_count);
  if (seen_count != 0)
    tb_fail($sformatf("%s: %0d Invs for the write after the eviction", what, seen_count));

  // Read everything back
  sweep_all(line);
  final_sweep(filled);
endtask

// Back-invalidations a home sent at or after a cycle
function automatic int back_invalidations(int home, longint unsigned since);
  int count;
  count = 0;
  foreach (fabric.log[i])
  if (fabric.log[i].hdr.opcode == F_INV && fabric.log[i].hdr.to_home &&
      int'(fabric.log[i].hdr.src) == home && fabric.log[i].arrived >= since)
    count++;
  return count;
endfunction

// Remote lines that node n streams, spread over the other three homes
function automatic void stream_remote(int n, int base, int count, int window);
  for (int k = 0; k < count; k++)
  sockets[n].stream_lines.push_back(tb_line((n + 1 + k % 3) % NODES, base + n * 'h10000 + k));
  sockets[n].stream_window = window;
endfunction

// Wait until every node has completed the given number of stream reads
task automatic wait_streamed(int reads, longint unsigned limit, string what);
  longint unsigned start;
  start = tb_cycle;
  for (int n = 0; n < NODES; n++) begin
    while (sockets[n].stream_done < longint'(reads)) begin
      if (tb_cycle - start > limit)
        tb_fail($sformatf(
                "%s: node %0d completed %0d of %0d reads in %0d cycles",
                what,
                n,
                sockets[n].stream_done,
                reads,
                limit
                ));
      @(posedge clk);
    end
  end
  tb_note($sformatf("%s: %0d reads per node in %0d cycles", what, reads, tb_cycle - start));
endtask

// Read rate of four nodes that each stream reads of remote lines, with a
// fabric round trip of 240 cycles. With spill set, the rate is measured only
// after every home has had more new lines than its export directory holds.
task automatic measure_read_rate(bit spill, output real worst);
  localparam int ROUND_TRIP = 240;
  localparam int WARM_UP = 3000;
  localparam int WINDOW = 8000;
  int latency;
  int capacity;
  longint unsigned window_start;
  longint unsigned done_start[NODES];
  longint unsigned latency_start[NODES];
  longint unsigned flits_start[NODES][FAB_PORTS][2];
  real rate[NODES];
  tb_legs unloaded;
  tb_legs loaded;
  worst = 1.0;
  capacity = DIR_WAYS * int'(EXD_SETS);
  for (int n = 0; n < NODES; n++) begin
    sockets[n].rx_capacity = '{16, 16, 16, 16};
    sockets[n].defer_pct   = 0;
  end
  start_machine(ROUTE_BOTH);

  // Calibrate the switch latency from one unloaded read per pair of nodes
  latency = 20;
  for (int round = 0; round < 2; round++) begin
    fabric.latency_min = '{latency, latency, latency};
    fabric.latency_max = '{latency, latency, latency};
    rt_sum = 0;
    rt_count = 0;
    rt_max = 0;
    measure_rt = 1;

    // Take the unloaded legs from the probes at the final latency
    if (round == 1) begin
      unloaded = new("unloaded");
      unloaded.counting = 1;
      legs = unloaded;
    end
    for (int n = 0; n < NODES; n++)
    for (int h = 0; h < NODES; h++)
    if (h != n) run_op(n, 0, OP_LOAD, tb_line(h, 500 + 8 * round + n), "round trip probe");
    measure_rt = 0;
    legs = null;
    if (rt_count == 0) tb_fail("no round trip measured");
    $display("switch latency %0d: fabric round trip %0d cycles on average, %0d at most", latency,
             rt_sum / rt_count, rt_max);
    if (round == 0) latency += (ROUND_TRIP - int'(rt_sum / rt_count)) / 2;
  end
  if (latency < 1) tb_fail("the unloaded round trip is over 240 cycles with no switch latency");

  // Stream reads of distinct remote lines from every node
  fabric.keep_log = spill;
  track_reads = 1;

  // A request waits for an entry once its REQ credit comes back later than
  // unloaded
  loaded = new("loaded");
  loaded.held_after = int'(unloaded.mean(LEG_DISPATCH)) + 2;
  legs = loaded;
  for (int n = 0; n < NODES; n++) stream_remote(n, 'h10000, spill ? 2 * capacity : 7000, 256);
  if (spill) wait_streamed(capacity + capacity / 4, 400000, "directory fill");
  else wait_cycles(WARM_UP);
  window_start = tb_cycle;
  for (int n = 0; n < NODES; n++) begin
    done_start[n] = sockets[n].stream_done;
    latency_start[n] = sockets[n].stream_latency_sum;
    slots_to_socket[n] = 0;
    slots_from_socket[n] = 0;
    beats_to_socket[n] = 0;
    beats_from_socket[n] = 0;
    rrt_open_sum[n] = 0;
    rrt_life_sum[n] = 0;
    rrt_life_count[n] = 0;
    for (int p = 0; p < FAB_PORTS; p++) begin
      flits_start[n][p][0] = fabric.ports[n][p].accepted;
      flits_start[n][p][1] = fabric.ports[n][p].sent_new + fabric.ports[n][p].sent_replay;
    end
  end
  slot_cycles   = 0;
  measure_slots = 1;
  rrt_count_on  = 1;
  loaded.counting = 1;
  wait_cycles(WINDOW);
  measure_slots = 0;
  rrt_count_on  = 0;
  loaded.counting = 0;

  // Report each node
  for (int n = 0; n < NODES; n++) begin
    longint unsigned done;
    real mean_read;
    done = sockets[n].stream_done - done_start[n];
    rate[n] = real'(done) / real'(WINDOW);
    if (rate[n] < worst) worst = rate[n];
    mean_read = done == 0 ? 0.0 :
        real'(sockets[n].stream_latency_sum - latency_start[n]) / real'(done);
    $display("node %0d: %0.3f line reads per cycle, mean read %0.1f cycles", n, rate[n], mean_read);
    $display("node %0d: socket data beats per cycle %0.3f to the socket and %0.3f from it", n,
             real'(beats_to_socket[n]) / real'(slot_cycles),
             real'(beats_from_socket[n]) / real'(slot_cycles));
    $display("node %0d: message slots used %0.3f to the socket and %0.3f from it", n,
             real'(slots_to_socket[n]) / real'(SL_MSG_SLOTS * slot_cycles),
             real'(slots_from_socket[n]) / real'(SL_MSG_SLOTS * slot_cycles));
    for (int p = 0; p < FAB_PORTS; p++)
    $display(
        "node %0d port %0d: fabric flits per cycle %0.3f out and %0.3f in",
        n,
        p,
        real'(fabric.ports[n][p].accepted - flits_start[n][p][0]) / real'(WINDOW),
        real'(fabric.ports[n][p].sent_new + fabric.ports[n][p].sent_replay -
                     flits_start[n][p][1]) / real'(WINDOW)
    );
    $display("node %0d: %0.1f remote reads open on average, mean RRT lifetime %0.1f cycles", n,
             real'(rrt_open_sum[n]) / real'(WINDOW),
             rrt_life_count[n] == 0 ? 0.0 : real'(rrt_life_sum[n]) / real'(rrt_life_count[n]));
    if (spill)
      $display(
          "node %0d: %0d back-invalidations sent as home in the window",
          n,
          back_invalidations(
              n, window_start
          )
      );
  end
  $display("%s: worst node %0.3f line reads per cycle, target 0.45",
           spill ? "read rate with full directories" : "throughput", worst);

  // Every read still in the stream completes and is checked
  for (int n = 0; n < NODES; n++) sockets[n].stream_lines.delete();
  drain("read rate");
  track_reads = 0;
  legs = null;
  $display("read legs of the reads requested in the window, at the controller ports");
  unloaded.report();
  loaded.report();
  $display("%0d loads checked, worst operation %0d cycles", model.loads_checked, model.worst);
  if (spill)
    for (int n = 0; n < NODES; n++)
      if (back_invalidations(n, window_start) == 0)
        tb_fail($sformatf("node %0d evicted no export directory entry in the window", n));
endtask

task automatic test_throughput();
  real worst;
  measure_read_rate(0, worst);
  if (worst < 0.45) tb_fail($sformatf("%0.3f line reads per cycle, below 0.45", worst));
endtask

task automatic test_throughput_evict();
  real worst;
  measure_read_rate(1, worst);
endtask

// Stream reads of node n that went to home h, of the first done in the
// stream. The stream sends its k-th line to home (n + 1 + k % 3) % NODES.
function automatic int streamed_to(int n, int h, longint unsigned done);
  int offset;
  offset = (h - n - 1 + NODES) % NODES;
  if (offset >= 3 || done <= longint'(offset)) return 0;
  return (int'(done) - offset + 2) / 3;
endfunction

// Report each home's new lines and evictions and the loads checked so far.
// Evictions are the Invs and recalls that name the home as ack target, which
// socket snoops at the home send too once local cores take part.
function automatic void report_full_dir(string phase, inout int cursor,
                                        inout longint unsigned evictions[NODES]);
  for (; cursor < fabric.log.size(); cursor++) begin
    tb_pkt packet;
    packet = fabric.log[cursor];
    if (packet.hdr.to_home && packet.hdr.opcode inside {F_INV, F_FWD_RD_OWN})
      evictions[int'(packet.hdr.src)]++;
  end
  for (int h = 0; h < NODES; h++) begin
    int lines;
    lines = 0;
    for (int n = 0; n < NODES; n++) lines += streamed_to(n, h, sockets[n].stream_done);
    progress($sformatf("%s: home %0d has had about %0d new lines and sent %0d Invs and recalls",
                       phase, h, lines, evictions[h]));
  end
  progress($sformatf("%s: %0d loads checked, %0d operations completed and %0d open", phase,
                     model.loads_checked, model.completed, model.outstanding()));
endfunction

// Random traffic once the export directories are full, in sets_count of the
// 512 sets of both directories, spread so that every set index bit changes.
// Each node first streams reads of new remote lines in those sets, a third to
// each other home, until every home has had fill_rounds times as many new
// lines as those sets hold. At full length the stream also lasts longer than
// the completion bound, so that a read the stream holds back is caught; at
// 64 sets and three rounds that is 3,072 lines a home into 1,024 ways. The
// CI form fills 16 sets twice and does not wait out the bound. The random
// working set is three times the export directory of each home (24,576
// lines, all in those sets), with six hot lines a home drawn about a third
// of the time.
task automatic test_random_full_dir();
  localparam int MAX_SETS = 64;
  localparam int HOT = 6;
  localparam int HOT_WEIGHT = 2000;
  localparam int WINDOW = 16;
  localparam int PROGRESS_CYCLES = 5000;
  localparam longint unsigned FILL_LIMIT = 400000;
  localparam longint unsigned RANDOM_LIMIT = 400000;
  int sets_count;
  int fill_rounds;
  int random_ops;
  longint unsigned stream_cycles;
  line_addr_t lines[$];
  line_addr_t hot[$];
  int sets_used[MAX_SETS];
  int stride;
  int capacity;
  int fill;
  int stream_max;
  int cursor;
  longint unsigned evictions[NODES];
  longint unsigned since;
  longint unsigned next_report;
  tb_rng pick;
  sets_count = long_form ? MAX_SETS : 16;
  fill_rounds = long_form ? 3 : 2;
  random_ops = test_length(300, 1500);
  stream_cycles = long_form ? longint'(REQ_COMPLETION_BOUND) + 8192 : 0;
  capacity = DIR_WAYS * int'(EXD_SETS);
  stride = int'(EXD_SETS > RLD_SETS ? EXD_SETS : RLD_SETS);
  fill = fill_rounds * DIR_WAYS * sets_count;
  pick = new(seed + 77);
  cursor = 0;
  foreach (evictions[h]) evictions[h] = 0;

  // Spread the sets so that every set index bit changes
  for (int j = 0; j < sets_count; j++)
    sets_used[j] = j * int'(EXD_SETS) / sets_count + j % (int'(EXD_SETS) / sets_count);

  // Give each node more lines than it can read at half a line per cycle,
  // so that its stream never runs dry before it is stopped
  stream_max = int'(stream_cycles) / 2;
  if (stream_max < 2 * fill) stream_max = 2 * fill;
  tight_credits();
  start_machine(ROUTE_BOTH);
  progress($sformatf(
           "directory fill: %0d reads a node over %0d sets, %0d ways a home in those sets",
           fill, sets_count, DIR_WAYS * sets_count));

  // Fill the sets
  for (int n = 0; n < NODES; n++) begin
    for (int k = 0; k < stream_max; k++)
    sockets[n].stream_lines.push_back(tb_line(
        (n + 1 + k % 3) % NODES,
        sets_used[k%sets_count] + stride * (256 + 512 * n + k / sets_count)
    ));
    sockets[n].stream_window = WINDOW;
  end
  since = tb_cycle;
  next_report = tb_cycle + PROGRESS_CYCLES;
  forever begin
    bit filled;
    filled = 1;
    for (int n = 0; n < NODES; n++) if (sockets[n].stream_done < longint'(fill)) filled = 0;
    if (filled && tb_cycle - since >= stream_cycles) break;
    if (tb_cycle - since > FILL_LIMIT)
      tb_fail($sformatf("directory fill: not every node completed %0d reads in %0d cycles", fill,
                        FILL_LIMIT));
    if (tb_cycle >= next_report) begin
      report_full_dir("directory fill", cursor, evictions);
      next_report += PROGRESS_CYCLES;
    end
    @(posedge clk);
  end
  for (int n = 0; n < NODES; n++) begin
    progress($sformatf("directory fill: node %0d completed %0d reads", n, sockets[n].stream_done));
    sockets[n].stream_lines.delete();
  end
  drain("directory fill");
  report_full_dir("directory fill", cursor, evictions);
  for (int n = 0; n < NODES; n++) begin
    int lines_home;
    lines_home = 0;
    for (int m = 0; m < NODES; m++) lines_home += streamed_to(m, n, sockets[m].stream_done);
    if (evictions[n] == 0)
      tb_fail($sformatf("node %0d evicted no export directory entry while filling", n));
    if (lines_home < fill)
      tb_fail($sformatf("directory fill: home %0d had %0d new lines, fewer than %0d", n,
                        lines_home, fill));
  end

  // Working set of three directories per home in the filled sets
  for (int h = 0; h < NODES; h++) begin
    for (int i = 0; i < HOT; i++) begin
      hot.push_back(tb_line(h, sets_used[i]));
      for (int w = 0; w < HOT_WEIGHT; w++) lines.push_back(tb_line(h, sets_used[i]));
    end
    for (int i = 0; i < 3 * capacity; i++)
    lines.push_back(tb_line(
        h, sets_used[pick.below(sets_count)] + stride * (256 + int'(pick.below(4096)))
    ));
  end
  progress($sformatf("random working set of %0d lines per home in %0d sets, %0d of them hot",
                     3 * capacity + HOT, sets_count, HOT));

  // Random traffic with backpressure
  since = tb_cycle;
  next_report = tb_cycle + PROGRESS_CYCLES;
  foreach (evictions[h]) evictions[h] = 0;
  cursor = fabric.log.size();
  stress_models();

  // Evict some remote lines just loaded in the CI form. A working set this
  // wide is almost never drawn twice, so without them a socket can finish
  // its operations having sent no Evict.
  if (!long_form) for (int n = 0; n < NODES; n++) sockets[n].clean_evict_pct = 20;
  random_traffic(random_ops, lines);
  while (!all_idle()) begin
    if (tb_cycle - since > RANDOM_LIMIT)
      tb_fail($sformatf("random traffic: not done in %0d cycles", RANDOM_LIMIT));
    if (tb_cycle >= next_report) begin
      report_full_dir("random traffic", cursor, evictions);
      next_report += PROGRESS_CYCLES;
    end
    @(posedge clk);
  end
  drain("random traffic");
  report_full_dir("random traffic", cursor, evictions);
  final_sweep(hot);
  for (int n = 0; n < NODES; n++) begin
    $display("node %0d: %0d back-invalidations under random traffic", n, back_invalidations(
             n, since));
    if (back_invalidations(n, since) == 0)
      tb_fail($sformatf("node %0d evicted no export directory entry under random traffic", n));
  end
  check_stimulus(0);
endtask

task automatic run_evict_test(string name, output bit found);
  found = 1;
  case (name)
`ifdef BNC_TB_SMALL
    "top_evict_upgrade_before_ptr": test_evict_upgrade(1, 0);
    "top_evict_upgrade_after_ptr": test_evict_upgrade(0, 0);
    "top_evict_upgrade_inv_in_home": test_evict_upgrade_inv_in_home();
    "top_random_full_dir": test_random_full_dir();
    "top_evict_buffer_full": test_evict_buffer_full();
    "top_evict_putm_before_recall": test_evict_recall_putm(1);
    "top_evict_putm_after_recall": test_evict_recall_putm(0);
    "top_evict_sharers_ptr": test_evict_sharers(0);
`endif
`ifdef BNC_TB_WIDE
    "top_evict_upgrade_before_vec": test_evict_upgrade(1, 1);
    "top_evict_upgrade_after_vec": test_evict_upgrade(0, 1);
    "top_evict_sharers_vec": test_evict_sharers(1);
`endif
`ifdef BNC_TB_TPUT
    "top_throughput": test_throughput();
    "top_throughput_evict": test_throughput_evict();
`endif
    default: found = 0;
  endcase
endtask
