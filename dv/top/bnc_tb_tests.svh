// Top-level test cases

// Reset the machine, program every node and wait for the links
task automatic start_machine(route_e route);
  machine_reset(8);
  bring_up(route);
endtask

// Lines of node 1's RLD set that hold line; homes other than node 1
function automatic line_addr_t same_rld_set(line_addr_t line, int index);
  int homes[3];
  homes = '{0, 2, 3};
  return tb_line(
      homes[index%3], int'(line[$clog2(RLD_SETS)-1:0]) + (index / 3 + 1) * int'(RLD_SETS)
  );
endfunction

// Pick a test's length: its CI form, or its full length under make test-long.
// +length=N replaces either, to try another length on the same build.
function automatic int test_length(int ci, int full);
  int length;
  if ($value$plusargs("length=%d", length)) return length;
  return long_form ? full : ci;
endfunction

function automatic void random_traffic(int ops, line_addr_t lines[$]);
  for (int n = 0; n < NODES; n++) begin
    sockets[n].random_lines = lines;
    sockets[n].random_ops_left = ops;
    sockets[n].random_on = 1;
  end
endfunction

function automatic void traffic_lines(int hot, int wide, output line_addr_t all[$],
                                      output line_addr_t hot_lines[$]);
  tb_rng pick;
  pick = new(seed + 99);
  all.delete();
  hot_lines.delete();
  for (int h = 0; h < NODES; h++) begin
    for (int i = 0; i < hot; i++) begin
      all.push_back(tb_line(h, i));
      hot_lines.push_back(tb_line(h, i));
    end
    for (int i = 0; i < wide; i++) all.push_back(tb_line(h, 64 + int'(pick.below(1 << 16))));
  end
endfunction

task automatic test_remote_read();
  line_addr_t line;
  start_machine(ROUTE_BOTH);
  line = tb_line(0, 5);
  run_op(1, 0, OP_LOAD, line, "remote read");
  expect_packet(F_RD_SHARED, 1, 0, line, "remote read");
  expect_packet(F_DATA_S, 0, 1, line, "remote read");
  if (sockets[1].defers == 0) tb_fail("remote read was not deferred");
  if (sockets[1].core_state(0, line) != MESI_S)
    tb_fail($sformatf("remote read granted %s, expected S", sockets[1].core_state(0, line).name()));
  run_op(1, 1, OP_LOAD, line, "second core read");
  drain("remote read");
endtask

task automatic test_remote_write();
  line_addr_t line;
  tb_pkt grant;
  start_machine(ROUTE_BOTH);
  line = tb_line(0, 7);
  run_op(1, 0, OP_LOAD, line, "sharer 1");
  run_op(2, 0, OP_LOAD, line, "sharer 2");
  run_op(3, 0, OP_STORE, line, "remote write");
  grant = find_packet(F_DATA_M, 0, 3, line);
  if (grant == null) tb_fail("remote write: no DataM from the home");
  if (grant.hdr.ack_cnt != 2)
    tb_fail($sformatf("remote write: DataM ack count %0d, expected 2", grant.hdr.ack_cnt));
  expect_packet(F_INV, 0, 1, line, "remote write");
  expect_packet(F_INV, 0, 2, line, "remote write");
  expect_packet(F_INV_ACK, 1, 3, line, "remote write");
  expect_packet(F_INV_ACK, 2, 3, line, "remote write");
  for (int n = 0; n < NODES; n++) run_op(n, 1, OP_LOAD, line, "read after write");
  drain("remote write");
endtask

task automatic test_upgrade();
  line_addr_t line;
  line_addr_t lost;
  tb_hold hold;
  tb_cop late;
  start_machine(ROUTE_BOTH);

  // Exact pointer names the requester: GrantM without data
  line = tb_line(0, 9);
  run_op(1, 0, OP_LOAD, line, "upgrade read");
  run_op(1, 0, OP_STORE, line, "upgrade");
  expect_packet(F_UPGRADE, 1, 0, line, "upgrade");
  expect_packet(F_GRANT_M, 0, 1, line, "upgrade of a listed sharer");
  expect_no_packet(F_DATA_M, 0, 1, line, "upgrade of a listed sharer");
  if (sockets[1].dataless_grants == 0) tb_fail("upgrade: the socket saw no grant without data");

  // A sharer loses its copy while its Upgrade is in flight and must get data
  lost = tb_line(0, 11);
  run_op(2, 0, OP_LOAD, lost, "sharer 2");
  run_op(3, 0, OP_LOAD, lost, "sharer 3");
  hold = fabric.hold(F_UPGRADE, 0, 0, lost, 1);
  late = issue(3, 0, OP_STORE, lost);
  wait_held(hold, "upgrade crossing an Inv");
  run_op(2, 0, OP_STORE, lost, "competing upgrade");
  wait_cycles(100);
  fabric.release_hold(hold);
  wait_op(late, "upgrade after losing the copy");
  if (find_packet(F_DATA_M, -1, 3, lost) == null)
    tb_fail("upgrade after losing the copy: no DataM to node 3");
  expect_no_packet(F_GRANT_M, 0, 3, lost, "upgrade after losing the copy");
  for (int n = 0; n < NODES; n++) run_op(n, 1, OP_LOAD, lost, "read after upgrades");
  drain("upgrade");
endtask

task automatic test_three_hop();
  line_addr_t line;
  start_machine(ROUTE_BOTH);
  line = tb_line(0, 13);
  run_op(1, 0, OP_STORE, line, "owner write");
  run_op(2, 0, OP_LOAD, line, "three-hop read");
  expect_packet(F_FWD_RD_SHARED, 0, 1, line, "three-hop read");
  expect_packet(F_DATA_S, 1, 2, line, "three-hop read");
  expect_packet(F_HOME_DATA, 1, 0, line, "three-hop read");
  line = tb_line(0, 15);
  run_op(1, 0, OP_STORE, line, "owner write");
  run_op(3, 0, OP_STORE, line, "three-hop write");
  expect_packet(F_FWD_RD_OWN, 0, 1, line, "three-hop write");
  expect_packet(F_DATA_M, 1, 3, line, "three-hop write");
  for (int n = 0; n < NODES; n++) begin
    run_op(n, 2, OP_LOAD, tb_line(0, 13), "read after three-hop");
    run_op(n, 2, OP_LOAD, line, "read after three-hop");
  end
  drain("three hop");
endtask

task automatic test_inv_sharers();
  line_addr_t line;
  tb_pkt grant;
  start_machine(ROUTE_BOTH);

  // Local write with three remote sharers and a local copy
  line = tb_line(0, 17);
  for (int n = 1; n < NODES; n++) run_op(n, 0, OP_LOAD, line, "remote sharer");
  run_op(0, 1, OP_LOAD, line, "local sharer");
  run_op(0, 0, OP_STORE, line, "local write");
  for (int n = 1; n < NODES; n++) begin
    expect_packet(F_INV, 0, n, line, "local write");
    expect_packet(F_INV_ACK, n, 0, line, "local write");
  end

  // Remote write with two remote sharers and a local copy
  line = tb_line(0, 18);
  run_op(1, 0, OP_LOAD, line, "remote sharer");
  run_op(2, 0, OP_LOAD, line, "remote sharer");
  run_op(0, 1, OP_LOAD, line, "local sharer");
  run_op(3, 0, OP_STORE, line, "remote write");
  grant = find_packet(F_DATA_M, 0, 3, line);
  if (grant == null || grant.hdr.ack_cnt != 2)
    tb_fail("remote write: DataM with ack count 2 missing");
  final_sweep('{tb_line(0, 17), line});
endtask

task automatic test_writeback();
  line_addr_t line;
  tb_pkt ack;
  start_machine(ROUTE_BOTH);
  line = tb_line(0, 19);
  run_op(1, 0, OP_STORE, line, "write");
  run_op(1, 0, OP_EVICT, line, "writeback");

  // The Cmp of the WbMtoI may reach the socket before the PutM leaves
  wait_packet(F_PUTM, 1, 0, line, "writeback");
  wait_packet(F_WB_ACK, 0, 1, line, "writeback");
  ack = find_packet(F_WB_ACK, 0, 1, line);
  if (ack.hdr.stale) tb_fail("writeback from the owner answered stale");
  drain("writeback");
  if (!sockets[0].ctrl_writebacks.exists(line))
    tb_fail("writeback: the home never wrote its socket");
  run_op(2, 0, OP_LOAD, line, "read after writeback");
  run_op(0, 0, OP_LOAD, line, "local read after writeback");
  drain("writeback");
endtask

task automatic test_merged_reads();
  line_addr_t line;
  tb_hold hold;
  tb_cop reads[4];
  start_machine(ROUTE_BOTH);
  line = tb_line(0, 21);
  hold = fabric.hold(F_DATA_S, 1, 0, line, 1);
  for (int c = 0; c < 4; c++) reads[c] = issue(1, c, OP_LOAD, line);
  wait_held(hold, "merged reads");
  wait_cycles(200);
  fabric.release_hold(hold);
  for (int c = 0; c < 4; c++) wait_op(reads[c], "merged read");
  if (count_packets(F_RD_SHARED, 1, 0, line) != 1)
    tb_fail($sformatf(
            "merged reads: %0d RdShared packets, expected 1", count_packets(F_RD_SHARED, 1, 0, line)
            ));
  drain("merged reads");
endtask

task automatic test_reset_first_access();
  logic [APB_DATA_W-1:0] data;
  line_addr_t line;
  tb_cop op;
  line = tb_line(0, 3);
  machine_reset(8, 1);
  for (int n = 0; n < NODES; n++) sockets[n].early_credits = 1;

  // First cycle after reset: APB read, socket credits, an idle fabric flit and
  // a socket request waiting for credit
  op = issue(1, 0, OP_LOAD, line);
  apb_read_now(2, REG_ID, data);
  if (data !== BNC_ID_VALUE)
    tb_fail($sformatf("APB read in the first cycle after reset returned %h", data));
  bring_up(ROUTE_BOTH);
  wait_op(op, "first request after enable");
  drain("first access");
endtask

task automatic test_latency();
  int worst_request;
  int worst_home;
  start_machine(ROUTE_BOTH);
  measure = 1;
  for (int home = 0; home < NODES; home++)
    for (int n = 0; n < NODES; n++)
      for (int p = 0; p < FAB_PORTS; p++) begin
        if (n == home) continue;
        run_op(n, 0, OP_LOAD, line_on_port(home, 200 + 16 * n, p), "latency read");
        wait_cycles(60);
      end
  measure = 0;
  worst_request = 0;
  worst_home = 0;
  for (int n = 0; n < NODES; n++)
    for (int p = 0; p < FAB_PORTS; p++) begin
      $display("node %0d port %0d: request path %0d, home path %0d cycles", n, p,
               request_path_max[n][p], home_path_max[n][p]);
      if (request_path_max[n][p] > worst_request) worst_request = request_path_max[n][p];
      if (home_path_max[n][p] > worst_home) worst_home = home_path_max[n][p];
      if (request_path_max[n][p] == 0 || home_path_max[n][p] == 0)
        tb_fail($sformatf("node %0d port %0d: a path was never measured", n, p));
    end
  $display("request path worst %0d of %0d cycles, home path worst %0d of %0d cycles",
           worst_request, REQUEST_PATH_LIMIT, worst_home, HOME_PATH_LIMIT);
  if (worst_request > REQUEST_PATH_LIMIT)
    tb_fail($sformatf("request path %0d cycles, over %0d", worst_request, REQUEST_PATH_LIMIT));
  if (worst_home > HOME_PATH_LIMIT)
    tb_fail($sformatf("home path %0d cycles, over %0d", worst_home, HOME_PATH_LIMIT));
  drain("latency");
endtask

// Fail a random test whose traffic missed a kind of stimulus it must reach
function automatic void require_count(string what, longint unsigned count);
  if (count == 0) tb_fail($sformatf("random traffic never reached: %s", what));
endfunction

// Report and check what random traffic drove at every socket and the switch
function automatic void check_stimulus(bit crc);
  string kinds[3] = '{"loads", "stores", "evictions"};
  string channels[4] = '{"REQ", "SNP", "RSP", "DAT"};
  longint unsigned ctrl_writebacks;
  longint unsigned ctrl_snoops;
  ctrl_writebacks = 0;
  ctrl_snoops = 0;
  for (int n = 0; n < NODES; n++) begin
    tb_socket socket;
    socket = sockets[n];
    $display(
        "node %0d: %0d operations, %0d requests, %0d snoops answered, %0d use-once, %0d poisoned lines sent",
        n, socket.ops_done, socket.requests_sent, socket.snoops_answered, socket.use_once,
        socket.poisoned_sent);
    $display("node %0d: local %0d/%0d/%0d remote %0d/%0d/%0d loads/stores/evictions", n,
             socket.ops_issued[1][0], socket.ops_issued[1][1], socket.ops_issued[1][2],
             socket.ops_issued[0][0], socket.ops_issued[0][1], socket.ops_issued[0][2]);
    $display(
        "node %0d: socket sent RdShared %0d RdOwn %0d Upgrade %0d WbMtoI %0d Evict %0d SnpInv %0d SnpData %0d",
        n, socket.sent_count(SL_RD_SHARED), socket.sent_count(SL_RD_OWN),
        socket.sent_count(SL_UPGRADE), socket.sent_count(SL_WB_MTOI), socket.sent_count(SL_EVICT),
        socket.sent_count(SL_SNP_INV), socket.sent_count(SL_SNP_DATA));
    $display(
        "node %0d: controller sent RdShared %0d RdOwn %0d WbMtoI %0d WbMtoS %0d SnpInv %0d SnpData %0d",
        n, socket.received_count(SL_RD_SHARED), socket.received_count(SL_RD_OWN),
        socket.received_count(SL_WB_MTOI), socket.received_count(SL_WB_MTOS),
        socket.received_count(SL_SNP_INV), socket.received_count(SL_SNP_DATA));
    $display("node %0d: edges without credit, controller REQ %0d SNP %0d RSP %0d DAT %0d, socket REQ %0d SNP %0d RSP %0d DAT %0d",
             n, socket.ctrl_starved[0], socket.ctrl_starved[1], socket.ctrl_starved[2],
             socket.ctrl_starved[3], socket.socket_starved[0], socket.socket_starved[1],
             socket.socket_starved[2], socket.socket_starved[3]);
    for (int local_line = 0; local_line < 2; local_line++)
      foreach (kinds[k])
        require_count($sformatf("node %0d %s %s", n, local_line ? "local" : "remote", kinds[k]),
                      socket.ops_issued[local_line][k]);
    require_count($sformatf("node %0d RdShared", n), socket.sent_count(SL_RD_SHARED));
    require_count($sformatf("node %0d RdOwn", n), socket.sent_count(SL_RD_OWN));
    require_count($sformatf("node %0d Upgrade", n), socket.sent_count(SL_UPGRADE));
    require_count($sformatf("node %0d WbMtoI", n), socket.sent_count(SL_WB_MTOI));
    require_count($sformatf("node %0d Evict", n), socket.sent_count(SL_EVICT));
    require_count($sformatf("node %0d socket snoops", n),
                  socket.sent_count(SL_SNP_INV) + socket.sent_count(SL_SNP_DATA));
    require_count($sformatf("node %0d controller reads of local lines", n),
                  socket.received_count(SL_RD_SHARED) + socket.received_count(SL_RD_OWN));
    require_count($sformatf("node %0d controller snoops", n),
                  socket.received_count(SL_SNP_INV) + socket.received_count(SL_SNP_DATA));
    foreach (channels[ch])
      require_count($sformatf("node %0d controller out of %s credit", n, channels[ch]),
                    socket.ctrl_starved[ch]);
    ctrl_writebacks += socket.received_count(SL_WB_MTOI) + socket.received_count(SL_WB_MTOS);
    ctrl_snoops += socket.received_count(SL_SNP_INV);
  end
  require_count("controller writebacks to a home socket", ctrl_writebacks);
  $display("switch: %0d packets, overtakes REQ %0d FWD %0d RSP %0d", fabric.packets,
           fabric.overtakes[0], fabric.overtakes[1], fabric.overtakes[2]);
  for (int v = 0; v < FAB_VNETS; v++)
    require_count($sformatf("switch reordering on network %0d", v), fabric.overtakes[v]);
  $display("%0d loads and %0d ownership grants checked, %0d writes, worst operation %0d cycles",
           model.loads_checked, model.grants_checked, model.writes, model.worst);
  require_count("ownership grants with data checked", model.grants_checked);
  if (crc) begin
    longint unsigned corrupted;
    corrupted = 0;
    for (int n = 0; n < NODES; n++)
      for (int p = 0; p < FAB_PORTS; p++)
        corrupted += fabric.ports[n][p].corrupted + longint'(up_corrupted[n][p]);
    require_count("CRC errors", corrupted);
  end
endfunction

// Have each core of a CI form evict one remote line in five just after
// loading it. The shorter runs can otherwise end with a socket that never
// held a line alone in S or E when it evicted it, so it sent no Evict.
function automatic void ci_clean_evictions();
  if (!long_form) for (int n = 0; n < NODES; n++) sockets[n].clean_evict_pct = 20;
endfunction

task automatic test_random(int ops, bit clean_evictions = 1);
  line_addr_t all[$];
  line_addr_t hot[$];
  tight_credits();
  start_machine(ROUTE_BOTH);
  stress_models();
  if (clean_evictions) ci_clean_evictions();
  traffic_lines(6, 40, all, hot);
  random_traffic(ops, all);
  drain("random traffic");
  final_sweep(hot);
  check_stimulus(0);
endtask

// The other three nodes read, take and write back a few dozen lines of node 1
// while node 1's own cores use the same lines. At the minimum pool size the
// PutMs that wait behind busy lines compete with the home's own reservations.
task automatic test_home_contention(int ops);
  line_addr_t lines[$];
  tb_rng pick;
  int count;
  int reached[string];
  start_machine(ROUTE_BOTH);
  stress_models();
  fabric.latency_min = '{20, 20, 20};
  fabric.latency_max = '{20, 20, 20};

  // Draw the lines and start every socket on them
  pick  = new(seed + 41);
  count = 24 + int'(pick.below(9));
  for (int i = 0; i < count; i++) lines.push_back(tb_line(1, i));
  $display("home contention: %0d lines of node 1, %0d operations per other node, %0d at node 1",
           count, ops, ops / 2);
  for (int n = 0; n < NODES; n++) begin
    sockets[n].random_lines = lines;
    sockets[n].random_ops_left = n == 1 ? ops / 2 : ops;
    sockets[n].writeback_pct = n == 1 ? 0 : 40;
    sockets[n].random_on = 1;
  end
  drain("home contention");

  // Check the traffic reached the home's cases
  reached["RdShared at node 1"] = 0;
  reached["RdOwn at node 1"] = 0;
  reached["PutM at node 1"] = 0;
  reached["forwards from node 1"] = 0;
  foreach (fabric.log[i]) begin
    if (int'(fabric.log[i].hdr.dst) == 1 && fabric.log[i].hdr.opcode == F_RD_SHARED)
      reached["RdShared at node 1"]++;
    if (int'(fabric.log[i].hdr.dst) == 1 && fabric.log[i].hdr.opcode == F_RD_OWN)
      reached["RdOwn at node 1"]++;
    if (int'(fabric.log[i].hdr.dst) == 1 && fabric.log[i].hdr.opcode == F_PUTM)
      reached["PutM at node 1"]++;
    if (int'(fabric.log[i].hdr.src) == 1 &&
        fabric.log[i].hdr.opcode inside {F_FWD_RD_SHARED, F_FWD_RD_OWN})
      reached["forwards from node 1"]++;
  end
  reached["socket snoops at node 1"] = int'(sockets[1].sent_count(SL_SNP_DATA) +
                                            sockets[1].sent_count(SL_SNP_INV));
  foreach (reached[what]) $display("stimulus: %0d %s", reached[what], what);
  foreach (reached[what])
    if (reached[what] == 0) tb_fail($sformatf("home contention reached no %s", what));
  final_sweep(lines);
endtask

// Each controller logs every poisoned line its socket and the switch sent it
task automatic check_poison_log(line_addr_t first_line[NODES], bit first_from_fabric[NODES],
                                bit check_first);
  for (int n = 0; n < NODES; n++) begin
    logic [PA_W-1:0] addr;
    logic [31:0] count;
    logic [31:0] detail;
    logic [31:0] status;
    longint unsigned expected;
    expected = sockets[n].poisoned_sent + fabric.poisoned_to[n];
    read_err_log(n, ERR_POISON, addr, count, detail);
    read_reg(n, REG_ERR_STATUS, status);
    $display("node %0d: POISON count %0d, expected %0d (%0d from the socket, %0d from the fabric), address %h detail %h",
             n, count, expected, sockets[n].poisoned_sent, fabric.poisoned_to[n], addr, detail);
    if (longint'(count) != expected)
      tb_fail($sformatf("node %0d POISON count %0d, %0d poisoned lines were sent to it", n, count,
                        expected));
    if (status[int'(ERR_POISON)] != (expected != 0))
      tb_fail($sformatf("node %0d ERR_STATUS %h after %0d poisoned lines", n, status, expected));
    if (check_first && expected != 0 &&
        (line_of(addr) != first_line[n] || detail[0] != first_from_fabric[n]))
      tb_fail($sformatf("node %0d POISON log address %h detail %h, first poisoned line %h from the %s",
                        n, addr, detail, first_line[n], first_from_fabric[n] ? "fabric" : "socket"));
  end
endtask

function automatic void expect_poison(fab_op_e opcode, int src, int dst, line_addr_t line,
                                      tb_poison_t poison, string what);
  tb_pkt packet;
  packet = find_packet(opcode, src, dst, line);
  if (packet == null) tb_fail($sformatf("%s: no %s from %0d to %0d", what, opcode.name(), src, dst));
  if ({packet.poison[1], packet.poison[0]} != poison)
    tb_fail($sformatf("%s: %s from %0d to %0d carries poison %b, expected %b", what,
                      opcode.name(), src, dst, {packet.poison[1], packet.poison[0]}, poison));
endfunction

// Poison from home memory and from a core store reaches every reader with
// its beats, across the fabric and through writebacks
task automatic test_poison();
  line_addr_t memory_line;
  line_addr_t stored_line;
  line_addr_t first_line[NODES];
  bit first_from_fabric[NODES];
  tb_cop store;
  start_machine(ROUTE_BOTH);
  for (int n = 0; n < NODES; n++) allowed_errors[n][int'(ERR_POISON)] = 1;

  // Poisoned memory beat, read remotely and locally, then overwritten
  memory_line = tb_line(0, 70);
  sockets[0].poison_line(memory_line, 2'b10);
  run_op(1, 0, OP_LOAD, memory_line, "remote read of poisoned memory");
  expect_poison(F_DATA_S, 0, 1, memory_line, 2'b10, "remote read of poisoned memory");
  run_op(2, 0, OP_LOAD, memory_line, "second remote read of poisoned memory");
  run_op(0, 1, OP_LOAD, memory_line, "local read of poisoned memory");
  run_op(3, 0, OP_STORE, memory_line, "remote write over poisoned memory");
  expect_poison(F_DATA_M, 0, 3, memory_line, 2'b10, "remote write over poisoned memory");
  run_op(0, 0, OP_LOAD, memory_line, "local read after the write");

  // Poisoned store forwarded to a reader and sent home
  stored_line = tb_line(0, 72);
  store = issue(1, 0, OP_STORE, stored_line);
  store.poison = 2'b01;
  wait_op(store, "poisoned store");
  run_op(2, 0, OP_LOAD, stored_line, "three-hop read of poisoned data");
  expect_poison(F_DATA_S, 1, 2, stored_line, 2'b01, "three-hop read of poisoned data");
  expect_poison(F_HOME_DATA, 1, 0, stored_line, 2'b01, "three-hop read of poisoned data");
  run_op(0, 0, OP_LOAD, stored_line, "local read after the home data");

  // Poisoned store written back by its owner
  store = issue(3, 0, OP_STORE, stored_line);
  store.poison = 2'b11;
  wait_op(store, "second poisoned store");
  run_op(3, 0, OP_EVICT, stored_line, "writeback of poisoned data");
  wait_packet(F_PUTM, 3, 0, stored_line, "writeback of poisoned data");
  expect_poison(F_PUTM, 3, 0, stored_line, 2'b11, "writeback of poisoned data");
  drain("poisoned writeback");
  for (int n = 0; n < NODES; n++) run_op(n, 2, OP_LOAD, stored_line, "read after the writeback");
  drain("poison");
  $display("%0d loads and grants returned poisoned data", model.poisoned_seen);
  for (int n = 0; n < NODES; n++) begin
    first_line[n] = memory_line;
    first_from_fabric[n] = n != 0;
  end
  check_poison_log(first_line, first_from_fabric, 1);
endtask

// Random traffic whose stores write poisoned beats now and then
task automatic test_random_poison();
  line_addr_t all[$];
  line_addr_t hot[$];
  line_addr_t first_line[NODES];
  bit first_from_fabric[NODES];
  tight_credits();
  start_machine(ROUTE_BOTH);
  stress_models();
  for (int n = 0; n < NODES; n++) begin
    sockets[n].poison_pct = 10;
    allowed_errors[n][int'(ERR_POISON)] = 1;
  end
  ci_clean_evictions();
  traffic_lines(6, 40, all, hot);
  random_traffic(test_length(350, 1000), all);
  drain("random traffic with poison");
  final_sweep(hot);
  $display("%0d loads and grants returned poisoned data", model.poisoned_seen);
  require_count("loads of poisoned data", model.poisoned_seen);
  check_poison_log(first_line, first_from_fabric, 0);
  check_stimulus(0);
endtask

// Reset the machine, then in the first cycle after reset an APB read on
// every node, socket credits and an idle fabric flit on every input, and a
// socket request queued on every socket
task automatic reset_with_first_access(int cycles, output tb_cop first_ops[NODES]);
  machine_reset(cycles, 1);
  for (int n = 0; n < NODES; n++) first_ops[n] = issue(n, 0, OP_LOAD, tb_line((n + 1) % NODES, 3));
  for (int n = 0; n < NODES; n++) begin
    fork
      automatic int node = n;
      begin
        logic [APB_DATA_W-1:0] data;
        apb_read_now(node, REG_ID, data);
        if (data !== BNC_ID_VALUE)
          tb_fail($sformatf("node %0d APB read in the first cycle after reset returned %h", node, data));
      end
    join_none
  end
  wait fork;
  tb_note("first-cycle accesses answered");
endtask

task automatic test_reset_mid_traffic();
  line_addr_t all[$];
  line_addr_t hot[$];
  tb_cop first_ops[NODES];
  start_machine(ROUTE_BOTH);
  stress_models();
  traffic_lines(6, 20, all, hot);
  random_traffic(4000, all);
  wait_cycles(2000 + int'(seed % 1000));
  tb_note("reset of the whole machine in mid-traffic");
  reset_with_first_access(10, first_ops);
  stress_models();
  bring_up(ROUTE_BOTH);
  foreach (first_ops[n]) wait_op(first_ops[n], "first request after the reset");
  random_traffic(test_length(200, 600), all);
  drain("traffic after reset");
  final_sweep(hot);

  // Second reset in mid-traffic, at another point
  random_traffic(3000, all);
  wait_cycles(700 + int'(seed % 300));
  tb_note("second reset of the whole machine in mid-traffic");
  reset_with_first_access(10, first_ops);
  stress_models();
  bring_up(ROUTE_BOTH);
  foreach (first_ops[n]) wait_op(first_ops[n], "first request after the second reset");
  random_traffic(test_length(150, 400), all);
  drain("traffic after the second reset");
  final_sweep(hot);
endtask

// R2: a read issued after an Inv must not merge into the old entry
task automatic test_inv_merge();
  line_addr_t line;
  tb_hold hold;
  tb_cop early;
  tb_cop late;
  start_machine(ROUTE_BOTH);
  line  = tb_line(0, 23);
  hold  = fabric.hold(F_DATA_S, 1, 0, line, 1);
  early = issue(1, 0, OP_LOAD, line);
  wait_held(hold, "read before the Inv");
  run_op(2, 0, OP_STORE, line, "write that sends the Inv");
  expect_packet(F_INV, 0, 1, line, "write that sends the Inv");
  late = issue(1, 1, OP_LOAD, line);
  wait_cycles(200);
  fabric.release_hold(hold);
  wait_op(early, "read before the Inv");
  wait_op(late, "read after the Inv");
  drain("inv merge");
endtask

// R5, writeback first: the forward is served from the writeback entry
task automatic test_wb_cross_wb_first();
  line_addr_t line;
  tb_hold hold;
  tb_cop writer;
  tb_pkt ack;
  longint unsigned snoops_before;
  start_machine(ROUTE_BOTH);
  line = tb_line(0, 25);
  run_op(1, 0, OP_STORE, line, "owner write");
  hold   = fabric.hold(F_FWD_RD_OWN, 1, 0, line, 1);
  writer = issue(2, 0, OP_STORE, line);
  wait_held(hold, "forward to the owner");
  snoops_before = sockets[1].snoops_answered;
  run_op(1, 0, OP_EVICT, line, "owner writeback");
  wait_cycles(200);
  fabric.release_hold(hold);
  wait_op(writer, "write served from the writeback entry");
  expect_packet(F_PUTM, 1, 0, line, "writeback before forward");
  ack = find_packet(F_WB_ACK, 0, 1, line);
  if (ack == null || !ack.hdr.stale) tb_fail("writeback before forward: no stale WbAck");
  expect_packet(F_DATA_M, 1, 2, line, "writeback before forward");
  if (sockets[1].snoops_answered != snoops_before)
    tb_fail("writeback before forward: the socket was snooped");
  final_sweep('{line});
endtask

// R5, snoop first: the socket answers with data and its WbMtoI sends no PutM
task automatic test_wb_cross_snoop_first();
  line_addr_t line;
  start_machine(ROUTE_BOTH);
  line = tb_line(0, 27);
  run_op(1, 0, OP_STORE, line, "owner write");
  sockets[1].wb_on_snoop = 1;
  sockets[1].wb_on_snoop_line = line;
  run_op(2, 0, OP_STORE, line, "write that forwards to the owner");
  if (sockets[1].wb_on_snoop) tb_fail("snoop first: the owner was never snooped");
  drain("snoop first");
  expect_no_packet(F_PUTM, 1, 0, line, "snoop crossing a writeback");
  final_sweep('{line});
endtask

// R6: remote read of a GONE line against a local write
task automatic test_race_gone_read();
  line_addr_t line;
  tb_hold hold;
  tb_cop reader;
  tb_cop writer;
  start_machine(ROUTE_BOTH);
  line = tb_line(0, 29);
  run_op(1, 0, OP_STORE, line, "owner write");
  hold   = fabric.hold(F_HOME_DATA, 0, 0, line, 1);
  reader = issue(2, 0, OP_LOAD, line);
  wait_held(hold, "owner data to the home");
  writer = issue(0, 0, OP_STORE, line);
  wait_cycles(200);
  fabric.release_hold(hold);
  wait_op(reader, "remote read");
  wait_op(writer, "local write");
  if (sockets[0].ctrl_writebacks.exists(line))
    tb_fail("GONE read race: the home wrote its socket instead of serving the waiting snoop");
  final_sweep('{line});
endtask

// Decision 1: an Upgrade crossing an RLD recall of the same line
task automatic test_upgrade_recall();
  line_addr_t line;
  tb_cop store;
  start_machine(ROUTE_BOTH);
  line = tb_line(0, 37);
  for (int round = 0; round < 4; round++) begin
    run_op(1, 0, OP_LOAD, line, "shared copy");
    store = issue(1, 0, OP_STORE, line);
    for (int i = 0; i < 18; i++)
    void'(issue(1, 1 + i % 3, OP_LOAD, same_rld_set(line, i + round * 18)));
    wait_op(store, "upgrade crossing a recall");
    drain("upgrade crossing a recall");
    run_op(1, 0, OP_EVICT, line, "drop");
  end
  $display("node 1: %0d grants without data, %0d snoops answered", sockets[1].dataless_grants,
           sockets[1].snoops_answered);
  final_sweep('{line});
endtask

// Decision 2: a request waits behind the node's own PutM
task automatic test_request_behind_putm();
  line_addr_t line;
  tb_hold hold;
  tb_cop store;
  int first;
  int filled;
  start_machine(ROUTE_BOTH);

  // Writeback entry
  line = tb_line(0, 31);
  run_op(1, 0, OP_STORE, line, "write");
  hold = fabric.hold(F_PUTM, 0, 0, line, 1);
  run_op(1, 0, OP_EVICT, line, "writeback");
  wait_held(hold, "PutM");
  first = fabric.log.size();
  store = issue(1, 1, OP_STORE, line);
  wait_cycles(300);
  if (count_packets_from(first, F_RD_OWN, 1, 0, line) != 0 ||
      count_packets_from(first, F_UPGRADE, 1, 0, line) != 0)
    tb_fail("request sent while the node's own PutM was unacked");
  fabric.release_hold(hold);
  wait_op(store, "request behind a PutM");

  // Recall entry: read lines of the same RLD set until the line is recalled
  line = tb_line(0, 35);
  run_op(1, 0, OP_STORE, line, "write");
  hold = fabric.hold(F_PUTM, 0, 0, line, 1);
  filled = 0;
  while (hold.held.size() == 0 && filled < 4 * int'(DIR_WAYS)) begin
    for (int i = 0; i < 3; i++) void'(issue(1, 1 + i, OP_LOAD, same_rld_set(line, filled + i)));
    filled += 3;
    drain("set fill");
  end
  if (hold.held.size() == 0)
    tb_fail($sformatf("recall: %0d reads of the set never recalled the modified line", filled));
  first = fabric.log.size();
  store = issue(1, 0, OP_STORE, line);
  wait_cycles(300);
  if (count_packets_from(first, F_RD_OWN, 1, 0, line) != 0)
    tb_fail("request sent while the recall's PutM was unacked");
  fabric.release_hold(hold);
  wait_op(store, "request behind a recall");
  final_sweep('{tb_line(0, 31), line});
endtask

// Decision 3: an Inv after DataS but before the deferred response
task automatic test_inv_before_deferred();
  line_addr_t line;
  tb_cop reader;
  longint unsigned use_once_before;
  start_machine(ROUTE_BOTH);
  line = tb_line(0, 33);

  // Fill the socket's data buffers so the controller holds no data credit
  sockets[1].rx_hold[3] = 1;
  for (int i = 0; i < 8; i++) void'(issue(1, 2 + i % 2, OP_LOAD, tb_line(2, 300 + i)));
  for (int waited = 0; sockets[1].granted[3] != 0; waited++) begin
    if (waited > watchdog_limit) tb_fail("the controller never used its data credits");
    @(posedge clk);
  end
  use_once_before = sockets[1].use_once;
  reader = issue(1, 0, OP_LOAD, line);
  for (int waited = 0; find_packet(F_DATA_S, 0, 1, line) == null; waited++) begin
    if (waited > watchdog_limit) tb_fail("DataS never sent");
    @(posedge clk);
  end
  wait_cycles(40);
  run_op(2, 0, OP_STORE, line, "write after DataS");
  sockets[1].rx_hold[3] = 0;
  wait_op(reader, "read with a held deferred response");
  if (sockets[1].use_once == use_once_before)
    tb_fail("deferred response after the Inv did not grant I");
  if (sockets[1].core_state(0, line) != MESI_I) tb_fail("the use-once grant was cached");
  run_op(1, 1, OP_LOAD, line, "read after the Inv");
  drain("inv before deferred response");
endtask

// Decision 4: requests in full RLD sets against readers at the home
task automatic test_recall_forward_cycle();
  line_addr_t targets[3];
  tb_hold hold;
  start_machine(ROUTE_BOTH);
  hold = fabric.hold(F_PUTM, 0, 1, '0, 64);
  hold.any_line = 1;
  hold.dst = -1;
  for (int s = 0; s < 3; s++) begin
    targets[s] = tb_line(0, 50 + s);
    for (int i = 0; i < 16; i++) void'(issue(1, i % 4, OP_STORE, same_rld_set(targets[s], i)));
  end
  drain("set fill");
  for (int s = 0; s < 3; s++) begin
    void'(issue(1, s, OP_STORE, targets[s]));
    for (int n = 0; n < NODES; n++)
    if (n != 1) for (int c = 0; c < 4; c++) void'(issue(n, c, OP_LOAD, targets[(s+c)%3]));
  end
  wait_cycles(2000);
  tb_note($sformatf("%0d PutM held", hold.held.size()));
  fabric.release_hold(hold);
  drain("recall and forward cycle");
  final_sweep('{targets[0], targets[1], targets[2]});
endtask

// A controller message on node n's socket link in this cycle
function automatic bit ctrl_msg_sent(int n, sl_op_e opcode, line_addr_t line);
  sl_flit_t flit;
  if (sl_tx_valid[n] !== 1'b1) return 0;
  flit = sl_tx_flit[n];
  for (int s = 0; s < SL_MSG_SLOTS; s++)
  if (flit.msg[s].valid && flit.msg[s].opcode == opcode && line_of(flit.msg[s].addr) == line)
    return 1;
  return 0;
endfunction

// Decision 5: the home's WbMtoS crossing a socket snoop for a local write.
// The local write is issued when the WbMtoS leaves the controller, so its
// snoop travels toward the controller while the WbMtoS is still on the wire.
task automatic test_home_wb_cross_snoop();
  longint unsigned crossed;
  wire_delay[0] = 12;
  sockets[0].wire_delay = wire_delay[0];
  start_machine(ROUTE_BOTH);
  for (int k = 0; k < 24; k++) begin
    line_addr_t line;
    tb_cop reader;
    tb_cop writer;
    longint unsigned crossed_before;
    line = tb_line(0, 60 + k);
    run_op(1, 0, OP_STORE, line, "owner write");
    crossed_before = sockets[0].wb_while_snoop_open;
    reader = issue(2, 0, OP_LOAD, line);
    for (int waited = 0; !ctrl_msg_sent(0, SL_WB_MTOS, line); waited++) begin
      if (waited > watchdog_limit) tb_fail("home writeback crossing a snoop: no WbMtoS to the socket");
      @(posedge clk);
    end
    wait_cycles(k % 4);
    writer = issue(0, 0, OP_STORE, line);
    wait_op(reader, "remote read");
    wait_op(writer, "local write");
    if (sockets[0].wb_while_snoop_open == crossed_before)
      tb_fail($sformatf("home writeback crossing a snoop: round %0d did not cross", k));
    run_op(3, 0, OP_LOAD, line, "read after the race");
  end
  drain("home writeback crossing a snoop");
  crossed = sockets[0].wb_while_snoop_open;
  $display("socket 0 received %0d controller writebacks while its own snoop was open", crossed);
endtask

// Each build compiles only the tests it runs, named by its define in
// dv/top/test.mk, because a task that no case calls is left out of the C++
task automatic run_test(string name);
  case (name)
`ifdef BNC_TB_SMALL
    "top_remote_read": test_remote_read();
    "top_remote_write": test_remote_write();
    "top_upgrade": test_upgrade();
    "top_three_hop": test_three_hop();
    "top_inv_sharers": test_inv_sharers();
    "top_writeback": test_writeback();
    "top_merged_reads": test_merged_reads();
    "top_reset_first_access": test_reset_first_access();
    "top_latency": test_latency();
    "top_random_1", "top_random_2", "top_random_3": test_random(test_length(500, 1500));
    "top_random_4", "top_random_5", "top_random_6", "top_random_7":
    test_random(test_length(500, 1500));
    "top_home_contention": test_home_contention(test_length(400, 1500));
    "top_reset_mid_traffic": test_reset_mid_traffic();
    "top_poison": test_poison();
    "top_random_poison": test_random_poison();
    "top_inv_merge": test_inv_merge();
    "top_wb_cross_wb_first": test_wb_cross_wb_first();
    "top_wb_cross_snoop_first": test_wb_cross_snoop_first();
    "top_race_gone_read": test_race_gone_read();
    "top_upgrade_recall": test_upgrade_recall();
    "top_request_behind_putm": test_request_behind_putm();
    "top_inv_before_deferred": test_inv_before_deferred();
    "top_recall_forward_cycle": test_recall_forward_cycle();
    "top_home_wb_cross_snoop": test_home_wb_cross_snoop();
    "top_vector_skip_home": test_vector_skip_home();
    "top_vector_upgrade": test_vector_upgrade();
    "top_overflow_inv": test_overflow_inv();
    "top_decode_fabric": test_decode_fabric();
    "top_decode_error": test_decode_error();
    "top_ecc_exd": test_ecc_exd();
    "top_ecc_rld": test_ecc_rld();
    "top_random_crc", "top_random_crc_2": test_random_crc();
    "top_crc_replay_full": test_crc_replay_full();
    "top_ucs_pool_fill": test_ucs_pool_fill();
    "top_ucs_silent_coherent": test_ucs_silent_coherent();
    "top_ucs_int_order": test_ucs_int_order();
    "top_ucs_error_logs": test_ucs_error_logs();
`endif
`ifdef BNC_TB_FULL
    "top_random_full": test_random(1500, 0);
`endif
    default: begin
      bit found;
      run_race_test(name, found);
      if (!found) run_uc_test(name, found);
      if (!found) run_evict_test(name, found);
      if (!found) tb_fail($sformatf("unknown test %s, or not one of this build", name));
    end
  endcase

  // No error may be logged by coherent traffic
  check_error_status();
endtask
