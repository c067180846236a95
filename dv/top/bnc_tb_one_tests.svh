// One-controller test cases

// Read a line by each sharer in turn, node 0 being the socket
task automatic share_line(line_addr_t line, int sharers[$], string what);
  foreach (sharers[i]) run_op(sharers[i], OP_LOAD, line, what);
endtask

// Write from a node model and check the vector-mode invalidation it causes
task automatic vector_write(int home, int writer, line_addr_t line, int sharers[$], string what);
  longint unsigned since;
  bit expected[MAX_NODES];
  bit seen[MAX_NODES];
  int expected_count;
  int seen_count;
  tb_pkt grant;
  since = tb_cycle;
  run_op(writer, OP_STORE, line, what);
  vector_targets(home, writer, sharers, expected, expected_count);
  inv_targets_seen(home, writer, 0, line, since, seen, seen_count);
  check_targets(what, expected, seen);
  grant = null;
  foreach (fabric.log[i])
    if (fabric.log[i].arrived >= since && fabric.log[i].hdr.opcode inside {F_DATA_M, F_GRANT_M} &&
        int'(fabric.log[i].hdr.dst) == writer && line_of(
            fabric.log[i].hdr.addr
        ) == line)
      grant = fabric.log[i];
  if (grant == null) tb_fail($sformatf("%s: no grant to node %0d", what, writer));
  if (int'(grant.hdr.ack_cnt) != seen_count)
    tb_fail($sformatf("%s: ack count %0d with %0d Invs sent", what, grant.hdr.ack_cnt, seen_count));
  tb_note($sformatf("%s: %0d Invs, ack count %0d", what, seen_count, grant.hdr.ack_cnt));
endtask

// Every node reads the line, which must hold the last write
// A node model never requests a line it homes itself
task automatic sweep_all(line_addr_t line);
  void'(socket.push_op(3, OP_LOAD, line));
  foreach (fnodes[k])
    if (int'(tb_home_of(line)) != fnodes[k].node) void'(fnodes[k].push_op(OP_LOAD, line));
  drain("read sweep");
endtask

task automatic sweep_lines(line_addr_t lines[$]);
  foreach (lines[i]) begin
    void'(socket.push_op(i % 4, OP_LOAD, lines[i]));
    foreach (fnodes[k])
      if (int'(tb_home_of(lines[i])) != fnodes[k].node)
        void'(fnodes[k].push_op(OP_LOAD, lines[i]));
  end
  drain("final read sweep");
endtask

// ---------------------------------------------------------------------
// Pair vector and decode cases
// ---------------------------------------------------------------------

// Vector invalidation skips the home, the requester and nodes at or above
// the node count, for a request and for an eviction
task automatic test_vector_skip_home();
  line_addr_t line;
  line_addr_t evicted;
  bit expected[MAX_NODES];
  bit seen[MAX_NODES];
  int expected_count;
  int seen_count;
  longint unsigned since;
  setup_nodes(11);
  start_machine();

  // Mark the home's own pair through node 1 and the pair of node 11 through node 10
  line = tb_line(0, 70);
  share_line(line, '{1, 4, 6, 7, 10}, "sharers of line 70");
  vector_write(0, 5, line, '{1, 4, 6, 7, 10}, "write from node 5");
  sweep_all(line);

  // Write from a node whose partner shares
  line = tb_line(0, 72);
  share_line(line, '{1, 4, 6, 7, 9}, "sharers of line 72");
  vector_write(0, 8, line, '{1, 4, 6, 7, 9}, "write from node 8");
  sweep_all(line);

  // Fill the line's export directory set until it is evicted
  evicted = tb_line(0, 80);
  share_line(evicted, '{3, 4, 5, 6, 10}, "sharers of line 80");
  since = tb_cycle;
  for (int k = 1; k <= 2 * DIR_WAYS; k++)
    run_op(7, OP_LOAD, tb_line(0, 80 + k * int'(EXD_SETS)), "set fill");
  drain("set fill");
  vector_targets(0, -1, '{3, 4, 5, 6, 10}, expected, expected_count);
  inv_targets_seen(0, -1, 1, evicted, since, seen, seen_count);
  if (seen_count == 0)
    tb_fail($sformatf(
            "line %h was never back-invalidated after %0d allocations in its set",
            evicted,
            2 * DIR_WAYS
            ));
  check_targets("back-invalidation", expected, seen);
  for (int n = 0; n < MAX_NODES; n++)
    if (expected[n] && count_packets(F_INV_ACK, n, 0, evicted) == 0)
      tb_fail($sformatf("back-invalidation: no InvAck from node %0d", n));
  if (fnode(3).state_of(evicted) != MESI_I) tb_fail("back-invalidation: node 3 kept its copy");
  run_op(1, OP_LOAD, evicted, "read after the eviction");
  sweep_all(evicted);
endtask

// An Upgrade from a node whose pair bit is set again after it was invalidated
task automatic delayed_upgrade(line_addr_t line, int requester, int partner, int writer);
  tb_hold hold;
  tb_cop late;
  longint unsigned released;
  tb_pkt data;
  int rereaders[$];
  string what;
  what = $sformatf("delayed Upgrade from node %0d", requester);
  share_line(line, '{requester, 4, 5, 6, 7}, "sharers");
  hold = fabric.hold(F_UPGRADE, DUT, 0, line, 1);
  late = fnode(requester).push_op(OP_STORE, line);
  wait_held(hold, what);
  run_op(writer, OP_STORE, line, $sformatf("write that invalidates node %0d", requester));
  if (count_packets(F_INV, DUT, requester, line) == 0)
    tb_fail($sformatf("node %0d was not invalidated", requester));
  rereaders = '{partner, 4, 5, 6, 7};
  foreach (rereaders[i]) if (rereaders[i] == requester) rereaders[i] = 10;
  share_line(line, rereaders, "rereaders");
  released = tb_cycle;
  fabric.release_hold(hold);
  wait_op(late, what);
  expect_no_packet(F_GRANT_M, DUT, requester, line, what);
  data = find_packet(F_DATA_M, -1, requester, line);
  if (data == null || data.arrived < released)
    tb_fail($sformatf("%s: no DataM after the release", what));
  sweep_all(line);
endtask

task automatic test_vector_upgrade();
  setup_nodes(12);
  start_machine();
  delayed_upgrade(tb_line(0, 90), 5, 4, 9);
  delayed_upgrade(tb_line(0, 92), 2, 3, 8);
endtask

// Pointer overflow, then a write that invalidates a partner that never shared:
// node 3 at the controller's home, and the controller at home 2
task automatic test_overflow_inv();
  line_addr_t line;
  longint unsigned snoops_before;
  setup_nodes(12);
  start_machine();
  line = tb_line(0, 94);
  share_line(line, '{2, 4, 5, 6, 7}, "sharers at home 0");
  vector_write(0, 8, line, '{2, 4, 5, 6, 7}, "write after overflow at home 0");
  if (count_packets(F_INV_ACK, 3, 8, line) != 1)
    tb_fail("node 3, which never shared, did not ack its Inv exactly once");
  sweep_all(line);

  line = tb_line(2, 95);
  share_line(line, '{1, 4, 5, 6, 7}, "sharers at home 2");
  snoops_before = socket.snoops_answered;
  vector_write(2, 8, line, '{1, 4, 5, 6, 7}, "write after overflow at home 2");
  if (count_packets(F_INV_ACK, DUT, 8, line) != 1)
    tb_fail("the controller, which never shared, did not ack its Inv exactly once");
  if (socket.snoops_answered != snoops_before)
    tb_fail("the controller snooped its socket for a line it never held");
  sweep_all(line);
endtask

// A fabric request refused at the home: not homed there, and firewall
task automatic test_decode_fabric();
  line_addr_t line;
  logic [PA_W-1:0] addr;
  logic [31:0] count;
  logic [31:0] detail;
  logic [31:0] status;
  tb_fnode agent;
  setup_nodes(6);
  firewall_of[0] = 64'hFFFF_FFFF & ~(64'h1 << 5);
  allowed_errors = 1 << int'(ERR_DECODE);
  start_machine();

  // Send a line of home 2 to node 0
  line = tb_line(2, 96);
  agent = fnode(4);
  agent.error_ok[line] = 1;
  agent.dst_override[line] = DUT;
  run_op(4, OP_LOAD, line, "request to a node that is not the home");
  expect_packet(F_ERR_RSP, DUT, 4, line, "request to a node that is not the home");
  if (count_packets(F_DATA_S, -1, 4, line) != 0) tb_fail("refused request was granted");
  read_err_log(ERR_DECODE, addr, count, detail);
  tb_note($sformatf("not homed: log address %h count %0d detail %h", addr, count, detail));
  if (addr != pa_of(line) || count != 1 || detail[12:8] != 5'd4 || !detail[16])
    tb_fail($sformatf("not homed: log address %h count %0d detail %h", addr, count, detail));
  apb_write(REG_ERR_STATUS, 32'h1 << int'(ERR_DECODE));
  apb_write(REG_ERR_LOG_BASE + APB_ADDR_W'(int'(ERR_DECODE) * ERR_LOG_STRIDE + ERR_LOG_COUNT), 0);

  // Send a line of home 0 from node 5, which the firewall excludes
  line = tb_line(0, 97);
  agent = fnode(5);
  agent.error_ok[line] = 1;
  run_op(5, OP_STORE, line, "request outside the firewall");
  expect_packet(F_ERR_RSP, DUT, 5, line, "request outside the firewall");
  if (count_packets(F_DATA_M, -1, 5, line) != 0 || count_packets(F_GRANT_M, -1, 5, line) != 0)
    tb_fail("request outside the firewall was granted");
  read_err_log(ERR_DECODE, addr, count, detail);
  if (addr != pa_of(line) || count != 1 || detail[1:0] != 2'd2 || detail[12:8] != 5'd5 ||
      !detail[16])
    tb_fail($sformatf("firewall: log address %h count %0d detail %h", addr, count, detail));
  apb_read(REG_ERR_STATUS, status);
  if (!status[int'(ERR_DECODE)]) tb_fail("firewall: ERR_STATUS.DECODE not set");

  // Check traffic goes on
  run_op(1, OP_LOAD, line, "read by a permitted node");
  drain("decode on the fabric");
endtask

// ---------------------------------------------------------------------
// Cases run on every parameter set
// ---------------------------------------------------------------------

// Home side: each home state and request kind from node models
task automatic test_home();
  line_addr_t line;
  tb_pkt grant;
  setup_nodes(TB_NODES);
  start_machine();
  line = tb_line(0, 11);

  // Read a HOME line, then add a second sharer
  run_op(1, OP_LOAD, line, "read of a HOME line");
  expect_packet(F_DATA_S, DUT, 1, line, "read of a HOME line");
  run_op(2, OP_LOAD, line, "read of a FRESH line");
  expect_packet(F_DATA_S, DUT, 2, line, "read of a FRESH line");

  // Upgrade from a listed sharer gets GrantM and invalidates the other
  run_op(1, OP_STORE, line, "Upgrade of a FRESH line");
  expect_packet(F_UPGRADE, 1, DUT, line, "Upgrade of a FRESH line");
  grant = find_packet(F_GRANT_M, DUT, 1, line);
  if (grant == null) tb_fail("Upgrade from a listed sharer got no GrantM");
  if (grant.hdr.ack_cnt != 1)
    tb_fail($sformatf("Upgrade: ack count %0d, expected 1", grant.hdr.ack_cnt));
  expect_packet(F_INV, DUT, 2, line, "Upgrade of a FRESH line");
  expect_packet(F_INV_ACK, 2, 1, line, "Upgrade of a FRESH line");

  // Read a GONE line: the owner sends the data and the line home
  run_op(3, OP_LOAD, line, "read of a GONE line");
  expect_packet(F_FWD_RD_SHARED, DUT, 1, line, "read of a GONE line");
  expect_packet(F_DATA_S, 1, 3, line, "read of a GONE line");
  expect_packet(F_HOME_DATA, 1, DUT, line, "read of a GONE line");

  // Write from a new owner invalidates both sharers
  run_op(2, OP_STORE, line, "write of a FRESH line");
  grant = find_packet(F_DATA_M, DUT, 2, line);
  if (grant == null || grant.hdr.ack_cnt != 2)
    tb_fail("write of a FRESH line: no DataM with ack count 2");

  // Write from a third node while the line is GONE
  run_op(3, OP_STORE, line, "write of a GONE line");
  expect_packet(F_FWD_RD_OWN, DUT, 2, line, "write of a GONE line");
  expect_packet(F_DATA_M, 2, 3, line, "write of a GONE line");

  // Write the line back and read it at the socket
  run_op(3, OP_EVICT, line, "writeback");
  expect_packet(F_PUTM, 3, DUT, line, "writeback");
  grant = find_packet(F_WB_ACK, DUT, 3, line);
  if (grant == null || grant.hdr.stale) tb_fail("writeback: no WbAck, or a stale one");
  run_op(DUT, OP_LOAD, line, "socket read after the writeback");
  sweep_all(line);
endtask

// Requester side: the socket reads and writes lines homed by node models,
// with more reads in flight than the tracker has entries
task automatic test_remote();
  line_addr_t line;
  line_addr_t filled[$];
  int most_open;
  setup_nodes(TB_NODES);
  start_machine();
  line = tb_line(1, 21);
  run_op(DUT, OP_LOAD, line, "remote read");
  expect_packet(F_RD_SHARED, DUT, 1, line, "remote read");
  if (socket.core_state(0, line) != MESI_S) tb_fail("remote read not granted in S");
  run_op(DUT, OP_STORE, line, "remote Upgrade");
  expect_packet(F_UPGRADE, DUT, 1, line, "remote Upgrade");
  run_op(2, OP_LOAD, line, "read of a line the controller owns");
  expect_packet(F_FWD_RD_SHARED, 1, DUT, line, "read of a line the controller owns");
  expect_packet(F_DATA_S, DUT, 2, line, "read of a line the controller owns");
  run_op(DUT, OP_STORE, tb_line(2, 22), "remote write");
  expect_packet(F_RD_OWN, DUT, 2, tb_line(2, 22), "remote write");

  fill_tracker(most_open);

  // Fill one remote-line directory set past its ways, so victims are recalled
  for (int k = 0; k < DIR_WAYS + 8; k++) begin
    line = tb_line(2, 'h40 + k * int'(RLD_SETS));
    void'(socket.push_op(k % 4, k % 3 == 0 ? OP_STORE : OP_LOAD, line));
    filled.push_back(line);
  end
  drain("remote-line directory set fill");
  check_set_held("remote-line directory set", filled, 1);
  sweep_lines(filled);

  // Check the tracker filled, after the set fill has run
  if (most_open != reads_open_limit())
    tb_fail($sformatf("at most %0d reads were open on the fabric, where %0d can be", most_open,
                      reads_open_limit()));
endtask

// Reads that can be open on the fabric at once: the tracker entries, or the
// pool's RRT class minimum and shared part less the link agent's WbMtoI stock
function automatic int reads_open_limit();
  int shared;
  int pool_reads;
  shared = int'(LB_ENTRIES) - 3 * (int'(LB_ENTRIES) / 8) - 2 * (int'(LB_ENTRIES) / 32) - 35;
  pool_reads = int'(LB_ENTRIES) / 8 + shared;
  return pool_reads < int'(RRT_ENTRIES) ? pool_reads : int'(RRT_ENTRIES);
endfunction

// Wait until no packet has crossed the fabric for a while. The home evicts
// directory victims on its own, after the requests that displaced them have
// completed, so a drained machine may still have back-invalidations to send.
task automatic settle_fabric(string what);
  int last;
  int quiet;
  longint unsigned start;
  last = -1;
  quiet = 0;
  start = tb_cycle;
  while (quiet < 1000) begin
    @(posedge clk);
    quiet = (fabric.log.size() == last && all_idle()) ? quiet + 1 : 0;
    last = fabric.log.size();
    if (tb_cycle - start > 50000) tb_fail($sformatf("%s: the fabric did not settle", what));
  end
  tb_note($sformatf("%s: fabric quiet after %0d cycles", what, tb_cycle - start));
endtask

// Check at most DIR_WAYS lines of one directory set are still held where the
// directory must track them: in the socket, or in the node models
function automatic void check_set_held(string what, line_addr_t lines[$], bit in_socket);
  int held;
  held = 0;
  foreach (lines[i]) begin
    bit found;
    found = 0;
    if (in_socket) begin
      for (int c = 0; c < 4; c++) if (socket.core_state(c, lines[i]) != MESI_I) found = 1;
    end else begin
      foreach (fnodes[k]) if (fnodes[k].state_of(lines[i]) != MESI_I) found = 1;
    end
    held += int'(found);
  end
  tb_note($sformatf("%s: %0d of %0d lines still held", what, held, lines.size()));
  if (held > DIR_WAYS)
    tb_fail($sformatf("%s: %0d lines held in a %0d-way set", what, held, DIR_WAYS));
endfunction

// Stream four times as many reads as the tracker holds while the switch holds
// every response long enough for the tracker to fill. Reads that are open on
// the fabric (request sent, data not yet back) each hold a tracker entry and
// a pool buffer, so their count must reach reads_open_limit() and never pass
// it.
task automatic fill_tracker(output int most);
  int latency_min[FAB_VNETS];
  int latency_max[FAB_VNETS];
  bit streamed[line_addr_t];
  bit sent[line_addr_t];
  bit open_reads[line_addr_t];
  int reached_at;
  longint unsigned start;
  latency_min = fabric.latency_min;
  latency_max = fabric.latency_max;
  fabric.latency_min[int'(VN_RSP)] = 16 * int'(RRT_ENTRIES);
  fabric.latency_max[int'(VN_RSP)] = 16 * int'(RRT_ENTRIES);
  for (int k = 0; k < 4 * int'(RRT_ENTRIES); k++) begin
    line_addr_t line;
    line = tb_line(1 + k % 3, 'h1000 + k);
    socket.stream_lines.push_back(line);
    streamed[line] = 1;
  end
  socket.stream_window = 2 * int'(RRT_ENTRIES);
  most = 0;
  reached_at = -1;
  start = tb_cycle;

  // Count the reads open on the fabric every cycle
  while (socket.stream_lines.size() != 0 || sent.size() < streamed.size() || open_reads.size() != 0)
  begin
    @(negedge clk);
    for (int p = 0; p < FAB_PORTS; p++) begin
      fab_flit_t tx_flit;
      fab_flit_t rx_flit;
      line_addr_t line;
      tx_flit = fab_flit_t'(fab_tx_flit[p]);
      rx_flit = fab_flit_t'(fab_rx_flit[p]);
      line = line_of(tx_flit.sb.hdr.addr);
      if (fab_tx_valid[p] && tx_flit.sb.ftype == FT_CTRL && tx_flit.sb.hdr.opcode == F_RD_SHARED &&
          streamed.exists(line) && !sent.exists(line)) begin
        sent[line] = 1;
        open_reads[line] = 1;
      end
      line = line_of(rx_flit.sb.hdr.addr);
      if (fab_rx_valid[p] && rx_flit.sb.ftype inside {FT_CTRL, FT_DHEAD} &&
          rx_flit.sb.hdr.opcode inside {F_DATA_S, F_DATA_M, F_GRANT_M, F_ERR_RSP})
        open_reads.delete(line);
    end
    if (open_reads.size() > most) begin
      most = open_reads.size();
      if (most == reads_open_limit()) reached_at = int'(tb_cycle - start);
    end
    if (open_reads.size() > reads_open_limit())
      tb_fail($sformatf("%0d reads open on the fabric, where %0d can be", open_reads.size(),
                        reads_open_limit()));
    if (tb_cycle - start > 200000) tb_fail("tracker fill: the stream did not finish");
    if ((tb_cycle - start) % 512 == 0)
      tb_note($sformatf(
              "tracker fill: %0d reads done, %0d outstanding at the socket, %0d open on the fabric",
              socket.stream_done,
              socket.stream_outstanding,
              open_reads.size()
              ));
  end
  fabric.latency_min = latency_min;
  fabric.latency_max = latency_max;
  drain("reads past the tracker size");
  tb_note($sformatf("%0d streamed reads done, at most %0d of %0d reads open on the fabric",
                    socket.stream_done, most, reads_open_limit()));
  if (reached_at >= 0)
    tb_note($sformatf("%0d reads open %0d cycles into the stream", reads_open_limit(), reached_at));
endtask

// A request refused by the firewall, to a HOME line of a set full of idle
// exported lines, must take no victim
task automatic test_refused_victim();
  line_addr_t lines[$];
  line_addr_t target;
  int count;
  tb_fnode agent;
  setup_nodes(6);
  firewall_of[0] = 64'hFFFF_FFFF & ~(64'h1 << 5);
  allowed_errors = 1 << int'(ERR_DECODE);
  start_machine();

  // Fill one set with idle exported lines
  for (int k = 0; k < DIR_WAYS; k++) begin
    lines.push_back(tb_line(0, 'h45 + k * int'(EXD_SETS)));
    run_op(1 + k % 4, OP_LOAD, lines[k], "set fill");
  end
  tb_note($sformatf("%0d idle exported lines in one set", lines.size()));

  // Send a RdOwn from the excluded node to a HOME line of the set
  target = tb_line(0, 'h45 + DIR_WAYS * int'(EXD_SETS));
  agent = fnode(5);
  agent.error_ok[target] = 1;
  run_op(5, OP_STORE, target, "refused request in a full set");
  expect_packet(F_ERR_RSP, DUT, 5, target, "refused request in a full set");
  if (count_packets(F_DATA_M, -1, 5, target) != 0) tb_fail("refused request was granted");

  // Check no holder of the set lost its line
  count = 0;
  foreach (lines[i])
    count += count_packets(F_INV, DUT, -1, lines[i]) +
        count_packets(F_FWD_RD_OWN, DUT, -1, lines[i]) +
        count_packets(F_FWD_RD_SHARED, DUT, -1, lines[i]);
  tb_note($sformatf("%0d invalidations or recalls of the set after the refusal", count));
  if (count != 0)
    tb_fail($sformatf("refused request took a victim: %0d invalidations or recalls", count));

  // Check every line in a read sweep, in which the firewall refuses node 5
  foreach (lines[i]) agent.error_ok[lines[i]] = 1;
  sweep_lines(lines);
endtask

// Export directory set fill from many nodes at once, so evictions queue
task automatic test_evict();
  line_addr_t lines[$];
  int count;
  setup_nodes(NUM_NODES > 8 ? 8 : int'(NUM_NODES));
  start_machine();
  for (int k = 0; k < 3 * DIR_WAYS; k++) begin
    line_addr_t line;
    line = tb_line(0, 'h33 + k * int'(EXD_SETS));
    lines.push_back(line);
    void'(fnodes[k%fnodes.size()].push_op(k % 4 == 0 ? OP_STORE : OP_LOAD, line));
  end
  drain("export directory set fill");
  settle_fabric("export directory set fill");
  count = 0;
  foreach (lines[i])
    count += count_packets(F_INV, DUT, -1, lines[i]) + count_packets(F_FWD_RD_OWN, DUT, -1, lines[i]);
  tb_note($sformatf("%0d lines in one set, %0d back-invalidations", lines.size(), count));
  check_set_held("export directory set", lines, 0);
  if (count < 2 * DIR_WAYS - 1)
    tb_fail($sformatf(
            "%0d lines in a %0d-way set caused only %0d back-invalidations",
            lines.size(),
            DIR_WAYS,
            count
            ));
  sweep_lines(lines);
endtask

// Random traffic from the socket and every node model over lines of every home
task automatic random_lines(int hot, int wide, output line_addr_t all[$],
                            output line_addr_t hot_lines[$]);
  all.delete();
  hot_lines.delete();
  for (int h = 0; h < TB_NODES; h++) begin
    for (int i = 0; i < hot; i++) begin
      all.push_back(tb_line(h, i));
      hot_lines.push_back(tb_line(h, i));
    end
    for (int i = 0; i < wide; i++) all.push_back(tb_line(h, 64 + int'(stimulus.below(1 << 16))));
  end
endtask

task automatic start_random(int ops, line_addr_t lines[$]);
  socket.random_lines = lines;
  socket.random_ops_left = ops;
  socket.random_on = 1;
  foreach (fnodes[k]) begin
    fnodes[k].random_lines.delete();
    foreach (lines[i])
      if (int'(tb_home_of(lines[i])) != fnodes[k].node) fnodes[k].random_lines.push_back(lines[i]);
    fnodes[k].random_ops_left = fnodes.size() > 7 ? ops * 7 / (4 * fnodes.size()) : ops / 4;
    fnodes[k].random_on = 1;
  end
endtask

// Packets of one opcode in the fabric log, from and to a node or any (-1)
function automatic int count_kind(fab_op_e opcode, int src, int dst);
  int count;
  count = 0;
  foreach (fabric.log[i])
  if (fabric.log[i].hdr.opcode == opcode && (src < 0 || int'(fabric.log[i].hdr.src) == src) &&
      (dst < 0 || int'(fabric.log[i].hdr.dst) == dst))
    count++;
  return count;
endfunction

// Write and evict hot lines of the controller's home from node models
// until the least count of PutM has reached the home. Under random traffic a
// forward can take the line between a pair's store and its eviction, so each
// pair waits for its eviction and another follows. Once the random traffic
// has drained the next pair always ends in a PutM.
task automatic putm_pairs(line_addr_t hot[$], int least);
  line_addr_t home_lines[$];
  foreach (hot[i]) if (int'(tb_home_of(hot[i])) == DUT) home_lines.push_back(hot[i]);
  if (home_lines.size() == 0) tb_fail("no hot line of the controller's home for the PutM pairs");
  while (count_kind(F_PUTM, -1, DUT) < least) begin
    tb_fnode writer;
    line_addr_t line;
    tb_cop evict;
    writer = fnodes[stimulus.below(fnodes.size())];
    line = home_lines[stimulus.below(home_lines.size())];
    void'(writer.push_op(OP_STORE, line));
    evict = writer.push_op(OP_EVICT, line);
    wait_op(evict, "PutM pair");
    wait_cycles(int'(stimulus.below(400)));
  end
endtask

// Random traffic with every node of the build
task automatic test_random();
  line_addr_t all[$];
  line_addr_t hot[$];
  int reached[string];
  int last_node_requests;
  setup_nodes(int'(NUM_NODES));
  start_machine();
  stress_models();
  random_lines(6, 30, all, hot);
  start_random(1500, all);

  // Cross the random traffic with writebacks to the home
  putm_pairs(hot, 2);
  drain("random traffic");
  $display("socket: %0d operations, %0d requests, %0d snoops answered, %0d use-once",
           socket.ops_done, socket.requests_sent, socket.snoops_answered, socket.use_once);

  // Check the controller was requester, home and sharer
  reached["RdShared sent"] = count_kind(F_RD_SHARED, DUT, -1);
  reached["RdOwn or Upgrade sent"] = count_kind(F_RD_OWN, DUT, -1) + count_kind(F_UPGRADE, DUT, -1);
  reached["PutM sent"] = count_kind(F_PUTM, DUT, -1);
  reached["RdShared at the home"] = count_kind(F_RD_SHARED, -1, DUT);
  reached["RdOwn or Upgrade at the home"] = count_kind(F_RD_OWN, -1, DUT) +
      count_kind(F_UPGRADE, -1, DUT);
  reached["PutM at the home"] = count_kind(F_PUTM, -1, DUT);
  reached["Inv at the home's sharers"] = count_kind(F_INV, DUT, -1);
  reached["forwards from the home"] = count_kind(F_FWD_RD_SHARED, DUT, -1) +
      count_kind(F_FWD_RD_OWN, DUT, -1);
  reached["Inv to the controller"] = count_kind(F_INV, -1, DUT);
  reached["forwards to the controller"] = count_kind(F_FWD_RD_SHARED, -1, DUT) +
      count_kind(F_FWD_RD_OWN, -1, DUT);
  last_node_requests = count_kind(F_RD_SHARED, node_count - 1, DUT) +
      count_kind(F_RD_OWN, node_count - 1, DUT) + count_kind(F_UPGRADE, node_count - 1, DUT);
  foreach (reached[what]) $display("stimulus: %0d %s", reached[what], what);
  foreach (reached[what])
    if (reached[what] == 0) tb_fail($sformatf("random traffic reached no %s", what));
  $display("stimulus: %0d requests at the home from node %0d", last_node_requests,
           node_count - 1);
  if (last_node_requests == 0)
    tb_fail($sformatf("node %0d sent no request to the controller's home", node_count - 1));

  sweep_lines(hot);
  $display("%0d loads checked, %0d writes, worst operation %0d cycles", model.loads_checked,
           model.writes, model.worst);
endtask

// Print the busy home tracker entries, the pool's class usage and the
// packet layer's request credit state
task automatic dump_home();
  $display("[%0d] pool usage by class: RRT %0d HT %0d ISE %0d UC %0d UC read %0d UC target %0d",
           tb_cycle, u_node.u_lbp.u_alloc.usage[0], u_node.u_lbp.u_alloc.usage[1],
           u_node.u_lbp.u_alloc.usage[2], u_node.u_lbp.u_alloc.usage[3],
           u_node.u_lbp.u_alloc.usage[4], u_node.u_lbp.u_alloc.usage[5]);
  $display("  fpl stock HT %0d UC %0d, port 0 REQ open %0d pending %0d, port 1 open %0d pending %0d",
           u_node.u_fpl.u_pool.stock_ht_q, u_node.u_fpl.u_pool.stock_uc_q,
           u_node.u_fpl.g_port[0].u_rx.req_open, u_node.u_fpl.g_port[0].u_rx.req_pending_q,
           u_node.u_fpl.g_port[1].u_rx.req_open, u_node.u_fpl.g_port[1].u_rx.req_pending_q);
  for (int e = 0; e < 64 + int'(EVICT_ENTRIES); e++) begin
    if (u_node.u_ht.ent.valid[e]) begin
      $display(
          "  entry %0d line %0h kind %s node %0d phase %s linked %0b tail %0b next %0b/%0d way %0b",
          e, u_node.u_ht.ent.lines[e], u_node.u_ht.ent.kind[e].name(), u_node.u_ht.ent.req_node[e],
          u_node.u_ht.ent.phase[e].name(), u_node.u_ht.ent.linked[e], u_node.u_ht.ent.tail[e],
          u_node.u_ht.ent.next_valid[e], u_node.u_ht.ent.next[e], u_node.u_ht.ent.has_way[e]);
      $display(
          "    resv %0b/%0b/%0b buf %0b/%0b sock %0b/%0b rsp %0b fwd %0b inv %h acks %0d data %0b snp %0b free %0b side %0b",
          u_node.u_ht.ent.need_reserve[e], u_node.u_ht.ent.has_reserve[e],
          u_node.u_ht.ent.cancel_pend[e], u_node.u_ht.ent.need_buffer[e],
          u_node.u_ht.ent.buf_held[e], u_node.u_ht.ent.sock_pend[e], u_node.u_ht.ent.sock_wait[e],
          u_node.u_ht.ent.rsp_pend[e], u_node.u_ht.ent.fwd_pend[e], u_node.u_ht.ent.inv_mask[e],
          u_node.u_ht.ent.acks_wait[e], u_node.u_ht.ent.data_wait[e], u_node.u_ht.ent.snp_pend[e],
          u_node.u_ht.ent.free_pend[e], u_node.u_ht.ent.side[e]);
    end
  end
endtask

// Node models read, take and write back a few dozen lines of the
// controller's home while the socket's cores use the same lines. The switch
// delays forwards, as a remote owner does while it snoops its socket, so
// PutMs that cross a forward wait behind their line's read at the home and
// compete with the home's own reservations at the minimum pool size.
task automatic test_home_contention();
  line_addr_t lines[$];
  int count;
  int rounds;
  int node_ops;
  int depth;
  int fwd_latency;
  int socket_pct;
  int store_pct;
  int evict_pct;
  int reached[string];
  setup_nodes(TB_NODES);
  start_machine();
  if (!$value$plusargs("fwd_latency=%d", fwd_latency)) fwd_latency = 200;
  fabric.latency_min = '{20, fwd_latency, 20};
  fabric.latency_max = '{20, fwd_latency, 20};
  socket.mem_latency = 30;

  // Draw the lines and the operation counts
  count = 24 + int'(stimulus.below(9));
  for (int i = 0; i < count; i++) lines.push_back(tb_line(DUT, i));
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
  if (!$value$plusargs("ops=%d", node_ops)) node_ops = 300;
  if (!$value$plusargs("depth=%d", depth)) depth = 4;
  if (!$value$plusargs("socket_pct=%d", socket_pct)) socket_pct = 0;
  if (!$value$plusargs("store_pct=%d", store_pct)) store_pct = 35;
  if (!$value$plusargs("evict_pct=%d", evict_pct)) evict_pct = 25;
  $display("home contention: %0d lines, %0d write-back rounds, then %0d operations per node model",
           count, rounds, node_ops);

  // Report the home tracker's state if the traffic stalls
  fork
    begin
      while (!(model.outstanding() != 0 &&
               tb_cycle - model.last_progress > longint'(watchdog_limit - 200)))
        @(posedge clk);
      dump_home();
    end
  join_none

  // Let the socket's cores run beside every round
  socket.random_lines = lines;
  socket.random_ops_left = socket_pct != 0 ? (rounds * count + 3 * node_ops) * socket_pct / 100 :
                                             (rounds * count + 3 * node_ops) / 6;
  socket.random_on = 1;

  // Take every line at one node, then read it from the next node while its
  // owner writes it back
  for (int round = 0; round < rounds; round++) begin
    tb_cop ops[$];
    foreach (lines[i]) ops.push_back(fnodes[(i + round) % fnodes.size()].push_op(OP_STORE, lines[i]));
    foreach (ops[i]) wait_op(ops[i], "store of a round");
    ops.delete();
    foreach (lines[i])
      ops.push_back(fnodes[(i + round + 1) % fnodes.size()].push_op(OP_LOAD, lines[i]));
    wait_cycles(8);
    foreach (lines[i]) ops.push_back(fnodes[(i + round) % fnodes.size()].push_op(OP_EVICT, lines[i]));
    foreach (ops[i]) wait_op(ops[i], "read and write-back of a round");
    $display("[%0d] round %0d done, %0d PutM at the home so far", tb_cycle, round,
             count_kind(F_PUTM, -1, DUT));
  end

  // Random loads, stores and evictions of the same lines
  foreach (fnodes[k]) begin
    fnodes[k].random_lines = lines;
    fnodes[k].random_ops_left = node_ops;
    fnodes[k].random_depth = depth;
    fnodes[k].store_pct = store_pct;
    fnodes[k].evict_pct = evict_pct;
    fnodes[k].random_on = 1;
  end
  drain("home contention");

  // Check the traffic reached the home's cases
  reached["RdShared at the home"] = count_kind(F_RD_SHARED, -1, DUT);
  reached["RdOwn at the home"] = count_kind(F_RD_OWN, -1, DUT);
  reached["PutM at the home"] = count_kind(F_PUTM, -1, DUT);
  reached["forwards from the home"] = count_kind(F_FWD_RD_SHARED, DUT, -1) +
      count_kind(F_FWD_RD_OWN, DUT, -1);
  reached["Invs from the home"] = count_kind(F_INV, DUT, -1);
  // Every line is local, so every socket request is a snoop
  reached["socket snoops"] = int'(socket.requests_sent);
  foreach (reached[what]) $display("stimulus: %0d %s", reached[what], what);
  foreach (reached[what])
    if (reached[what] == 0) tb_fail($sformatf("home contention reached no %s", what));

  sweep_lines(lines);
  $display("%0d loads checked, %0d writes, worst operation %0d cycles", model.loads_checked,
           model.writes, model.worst);
endtask

// Node models read, take and write back a few dozen lines of the
// controller's home at a fixed fabric latency while the socket's cores use
// the same lines. An owner holds each forward for a while and often writes
// the line back meanwhile, so its PutM waits at the home behind the read
// that the forward serves and behind the reads linked after it.
task automatic test_home_held_forwards();
  line_addr_t lines[$];
  int count;
  int node_ops;
  int depth;
  int hold_min;
  int hold_max;
  int putm_pct;
  int socket_pct;
  int store_pct;
  int evict_pct;
  int reached[string];
  longint unsigned held;
  longint unsigned putms_on_hold;
  int putm_peak;
  int usage_peak;
  setup_nodes(TB_NODES);
  start_machine();
  fabric.latency_min = '{20, 20, 20};
  fabric.latency_max = '{20, 20, 20};
  socket.mem_latency = 30;

  // Draw the lines and read the stimulus settings
  count = 24 + int'(stimulus.below(9));
  for (int i = 0; i < count; i++) lines.push_back(tb_line(DUT, i));
  if (!$value$plusargs("ops=%d", node_ops)) node_ops = 800;
  if (!$value$plusargs("depth=%d", depth)) depth = 16;
  if (!$value$plusargs("hold_min=%d", hold_min)) hold_min = 100;
  if (!$value$plusargs("hold_max=%d", hold_max)) hold_max = 400;
  if (!$value$plusargs("putm_pct=%d", putm_pct)) putm_pct = 100;
  if (!$value$plusargs("socket_pct=%d", socket_pct)) socket_pct = 25;
  if (!$value$plusargs("store_pct=%d", store_pct)) store_pct = 50;
  if (!$value$plusargs("evict_pct=%d", evict_pct)) evict_pct = 10;
  $display("home held forwards: %0d lines, %0d operations per node model, forwards held %0d to %0d cycles, %0d %% written back",
           count, node_ops, hold_min, hold_max, putm_pct);

  // Report the home tracker's state if the traffic stalls
  fork
    begin
      while (!(model.outstanding() != 0 &&
               tb_cycle - model.last_progress > longint'(watchdog_limit - 200)))
        @(posedge clk);
      dump_home();
    end
  join_none

  // Report progress, and the home's state once the controller falls silent
  fork
    begin
      int seen;
      int sent;
      bit dumped;
      seen = 0;
      dumped = 0;
      forever begin
        wait_cycles(5000);
        sent = 0;
        for (; seen < fabric.log.size(); seen++)
          if (int'(fabric.log[seen].hdr.src) == DUT) sent++;
        $display("[%0d] %0d operations done, %0d packets from the controller in 5000 cycles, %0d PutMs held, %0d HT buffers in use",
                 tb_cycle, model.completed, sent, u_node.u_ht.u_intake.putm_held,
                 u_node.u_lbp.u_alloc.usage[1]);
        if (sent == 0 && model.outstanding() != 0 && !dumped) begin
          dump_home();
          dumped = 1;
        end
      end
    end
  join_none

  // Record the most PutMs held in home tracker entries and the most HT buffers
  fork
    forever begin
      @(posedge clk);
      if (int'(u_node.u_ht.u_intake.putm_held) > putm_peak) begin
        putm_peak = int'(u_node.u_ht.u_intake.putm_held);
        $display("[%0d] %0d PutMs held in home tracker entries, %0d HT buffers in use", tb_cycle,
                 putm_peak, u_node.u_lbp.u_alloc.usage[1]);
      end
      if (int'(u_node.u_lbp.u_alloc.usage[1]) > usage_peak)
        usage_peak = int'(u_node.u_lbp.u_alloc.usage[1]);
    end
  join_none

  // Run the socket's cores and the node models on the same lines
  socket.random_lines = lines;
  socket.random_ops_left = 3 * node_ops * socket_pct / (100 - socket_pct);
  socket.random_on = 1;
  foreach (fnodes[k]) begin
    fnodes[k].fwd_hold_min = hold_min;
    fnodes[k].fwd_hold_max = hold_max;
    fnodes[k].fwd_putm_pct = putm_pct;
    fnodes[k].random_lines = lines;
    fnodes[k].random_ops_left = node_ops;
    fnodes[k].random_depth = depth;
    fnodes[k].store_pct = store_pct;
    fnodes[k].evict_pct = evict_pct;
    fnodes[k].random_on = 1;
  end
  drain("home held forwards");

  // Check the traffic reached the home's cases
  held = 0;
  putms_on_hold = 0;
  foreach (fnodes[k]) begin
    held += fnodes[k].forwards_held;
    putms_on_hold += fnodes[k].putms_on_hold;
  end
  reached["RdShared at the home"] = count_kind(F_RD_SHARED, -1, DUT);
  reached["RdOwn at the home"] = count_kind(F_RD_OWN, -1, DUT);
  reached["PutM at the home"] = count_kind(F_PUTM, -1, DUT);
  reached["forwards held"] = int'(held);
  reached["PutMs sent under a held forward"] = int'(putms_on_hold);
  reached["socket snoops"] = int'(socket.requests_sent);
  foreach (reached[what]) $display("stimulus: %0d %s", reached[what], what);
  foreach (reached[what])
    if (reached[what] == 0) tb_fail($sformatf("home held forwards reached no %s", what));

  $display("at most %0d PutMs held in home tracker entries and %0d HT buffers in use", putm_peak,
           usage_peak);

  sweep_lines(lines);
  $display("%0d loads checked, %0d writes, worst operation %0d cycles", model.loads_checked,
           model.writes, model.worst);
endtask

// ---------------------------------------------------------------------
// Reset of the controller alone
// ---------------------------------------------------------------------

// Line of one home whose address hash picks the port
function automatic line_addr_t line_on_port(int home, int index, int port);
  for (int i = index;; i++) if (^tb_line(home, i) == port[0]) return tb_line(home, i);
endfunction

// Remote line of a home other than node 0 whose address hash picks the port
function automatic line_addr_t remote_line_on_port(int index, int port);
  for (int i = index;; i++) begin
    line_addr_t line;
    line = tb_line(1 + i % 3, i);
    if (^line == port[0]) return line;
  end
endfunction

// The controller alone is reset in mid-traffic (random, or streams of reads),
// with junk on every input and an APB access held open. The switch and the
// node models keep their state.
// The controller must come out as after a machine reset, both ends of its
// links must fail within LIMIT + 1 replay timeouts of the new enable, no
// sequenced flit may cross, and lines that never met node 0 go on working.
task automatic test_reset_alone(bit random_traffic);
  localparam int TIMEOUT = 200;
  localparam int LIMIT = 4;
  line_addr_t all[$];
  line_addr_t hot[$];
  logic [APB_DATA_W-1:0] data;
  logic [PA_W-1:0] addr;
  logic [31:0] count;
  logic [31:0] detail;
  tb_cop first[FAB_PORTS];
  tb_cop home_reads[FAB_PORTS];
  longint unsigned replays_before[FAB_PORTS];
  tb_cop fresh[$];
  longint unsigned accepted_before[FAB_PORTS];
  longint unsigned reset_at;
  longint unsigned enabled_at;
  longint unsigned snoops_before;
  int packets_before;
  setup_nodes(NUM_NODES > 8 ? 8 : int'(NUM_NODES));
  start_machine();

  // Run random traffic, or streams of remote reads and home reads
  if (random_traffic) begin
    stress_models();
    fabric.cross_ports = 0;
    random_lines(6, 20, all, hot);
    start_random(3000, all);
    wait_cycles(1500 + int'(seed % 1000));
  end else begin
    for (int k = 0; k < 400; k++) socket.stream_lines.push_back(tb_line(1 + k % 3, 'h3000 + k));
    socket.stream_window = 32;
    foreach (fnodes[k])
      for (int i = 0; i < 40; i++) void'(fnodes[k].push_op(OP_LOAD, tb_line(0, 'h5000 + 64 * k + i)));
    wait_cycles(300 + int'(seed % 100));
  end
  tb_note($sformatf("controller reset alone with %0d operations open", model.outstanding()));

  // Stop new traffic and let the switch see the controller's gap without failing
  foreach (fnodes[k]) fnodes[k].random_on = 0;
  fabric.strict = 0;
  reset_at = tb_cycle;

  // Reset the controller with junk flits on its inputs and an APB access held open.
  // Take the switch's counts at the falling edge, after it has taken the
  // controller's last flit before the reset; sampled at the rising edge they
  // could miss that flit, depending on which process ran first.
  @(negedge clk);
  for (int p = 0; p < FAB_PORTS; p++) accepted_before[p] = fabric.ports[DUT][p].accepted;
  packets_before = fabric.log.size();
  junk_inputs = 1;
  rst_n = 0;
  psel = 1;
  penable = 0;
  pwrite = 0;
  paddr = REG_ID;
  @(negedge clk);
  penable = 1;
  repeat (20) @(negedge clk);
  psel = 0;
  penable = 0;
  // Drive idle inputs in the last reset cycle, since the socket model's first
  // flit after reset is registered one cycle late
  junk_inputs = 0;
  @(negedge clk);
  socket.reset();
  socket.early_credits = 1;
  enable_written = 0;
  rst_n = 1;

  // Present the socket's first credits and a junk flit on each fabric port at
  // the first edge after reset
  begin
    bit valid;
    sl_flit_t flit;
    drive_junk();
    socket.first_flit(valid, flit);
    sl_rx_valid <= valid;
    sl_rx_flit  <= flit;
  end

  // Start an APB read and a socket read on each port in the first cycle after reset
  for (int p = 0; p < FAB_PORTS; p++)
    first[p] = socket.push_op(p, OP_LOAD, remote_line_on_port(7000 + 10 * p, p));
  apb_access(0, REG_ID, '0, data);
  if (data !== BNC_ID_VALUE)
    tb_fail($sformatf("APB read in the first cycle after reset returned %h", data));

  // Check the registers hold their reset values
  apb_read(REG_STATUS, data);
  if (data[STATUS_ENABLED_BIT] !== 1'b0) tb_fail("STATUS.ENABLED survived the reset");
  apb_read(REG_ERR_STATUS, data);
  if (data != 0) tb_fail($sformatf("inputs seen in reset logged errors, ERR_STATUS %h", data));
  apb_read(REG_LINK_STATUS, data);
  if (data != 0) tb_fail($sformatf("LINK_STATUS %h after reset", data));
  apb_read(REG_LINK_CTRL, data);
  if (data[LINK_TIMEOUT_LSB+:LINK_TIMEOUT_W] != LINK_TIMEOUT_RESET ||
      data[LINK_LIMIT_LSB+:LINK_LIMIT_W] != LINK_LIMIT_RESET)
    tb_fail($sformatf("LINK_CTRL %h after reset", data));

  // Enable again with a short replay timer and the link interrupt
  apb_write(REG_LINK_CTRL, 32'(TIMEOUT) << LINK_TIMEOUT_LSB | 32'(LIMIT) << LINK_LIMIT_LSB);
  apb_write(REG_ERR_ENABLE, 32'h1 << int'(ERR_LINK_FATAL));
  snoops_before = socket.snoops_answered;
  bring_up();
  enabled_at = tb_cycle;
  for (int p = 0; p < FAB_PORTS; p++) begin
    replays_before[p] = fabric.ports[DUT][p].timer_replays;
    home_reads[p] = fnode(1).push_op(OP_LOAD, line_on_port(0, 9100 + 10 * p, p));
  end

  // Check both ports fail within LIMIT + 1 replay timeouts of the enable
  forever begin
    apb_read(REG_LINK_STATUS, data);
    if (data[LINK_STATUS_FAILED_BIT] && data[LINK_STATUS_PORT_STRIDE+LINK_STATUS_FAILED_BIT]) break;
    if (tb_cycle - enabled_at > longint'((LIMIT + 1) * TIMEOUT))
      tb_fail($sformatf(
              "LINK_STATUS %h: the links have not failed %0d cycles after the enable",
              data,
              tb_cycle - enabled_at
              ));
  end
  tb_note($sformatf("both links failed %0d cycles after the enable", tb_cycle - enabled_at));
  if (data[LINK_STATUS_UP_BIT] || data[LINK_STATUS_PORT_STRIDE+LINK_STATUS_UP_BIT])
    tb_fail($sformatf("LINK_STATUS %h: a failed port still reports UP", data));
  apb_read(REG_ERR_STATUS, data);
  if (!data[int'(ERR_LINK_FATAL)]) tb_fail($sformatf("ERR_STATUS %h without LINK_FATAL", data));
  read_err_log(ERR_LINK_FATAL, addr, count, detail);
  tb_note($sformatf("LINK_FATAL log count %0d detail %h", count, detail));
  if (count == 0) tb_fail("no LINK_FATAL log entry");
  wait_cycles(4);
  if (irq_err !== 1'b1) tb_fail("irq_err not raised by the enabled LINK_FATAL class");

  // Check the switch side replays its stored flits with no ack, past the limit
  for (int p = 0; p < FAB_PORTS; p++) begin
    tb_fab_link link;
    link = fabric.ports[DUT][p];
    for (int waited = 0; link.timer_replays < replays_before[p] + LIMIT; waited++) begin
      if (waited > (LIMIT + 1) * link.replay_timeout)
        tb_fail($sformatf(
                "switch port %0d: %0d timer replays since the enable, %0d flits stored",
                p,
                link.timer_replays - replays_before[p],
                link.replay.size()
                ));
      @(posedge clk);
    end
    if (link.replay.size() == 0) tb_fail($sformatf("switch port %0d: its flits were acked", p));
  end

  // Run traffic between node models on lines that never met node 0
  for (int i = 0; i < 24; i++) begin
    line_addr_t line;
    tb_fnode users[$];
    line = tb_line(1 + i % 3, 9000 + i);
    foreach (fnodes[k]) if (fnodes[k].node != 1 + i % 3) users.push_back(fnodes[k]);
    fresh.push_back(users[i%users.size()].push_op(OP_LOAD, line));
    fresh.push_back(users[(i+1)%users.size()].push_op(OP_STORE, line));
    fresh.push_back(users[i%users.size()].push_op(OP_LOAD, line));
  end
  foreach (fresh[i]) wait_op(fresh[i], "traffic that never meets node 0");
  tb_note($sformatf("%0d operations on lines that never met node 0 done", fresh.size()));

  // Check nothing crossed a link of the controller since its reset
  for (int p = 0; p < FAB_PORTS; p++)
    if (fabric.ports[DUT][p].accepted != accepted_before[p])
      tb_fail($sformatf(
              "port %0d: the switch accepted %0d flits from the controller after its reset (reset at cycle %0d, enabled at %0d, last one %s seq %0d at cycle %0d)",
              p,
              fabric.ports[DUT][p].accepted - accepted_before[p],
              reset_at,
              enabled_at,
              fabric.ports[DUT][p].last_accepted.sb.ftype.name(),
              fabric.ports[DUT][p].last_accepted.sb.seq,
              fabric.ports[DUT][p].last_accepted_at
              ));
  for (int i = packets_before; i < fabric.log.size(); i++)
    if (int'(fabric.log[i].hdr.src) == DUT)
      tb_fail($sformatf("%s crossed after the reset", fabric.log[i].describe()));
  apb_read(REG_EVENT_BASE + APB_ADDR_W'(4 * int'(EV_HOME_REQ)), data);
  if (data != 0) tb_fail($sformatf("%0d home requests reached the controller after its reset", data));
  if (socket.snoops_answered != snoops_before) tb_fail("the socket was snooped after the reset");
  for (int p = 0; p < FAB_PORTS; p++) begin
    if (first[p].done) tb_fail($sformatf("the remote read on port %0d completed", p));
    if (home_reads[p].done) tb_fail($sformatf("a read of a home-0 line on port %0d completed", p));
  end
  $display("switch side after the reset: port 0 %0d timer replays, port 1 %0d timer replays",
           fabric.ports[DUT][0].timer_replays, fabric.ports[DUT][1].timer_replays);
  allowed_errors = 1 << int'(ERR_LINK_CRC) | 1 << int'(ERR_LINK_FATAL);
endtask

// ---------------------------------------------------------------------
// Home-only throughput
// ---------------------------------------------------------------------

// Node models offer RdShared, RdOwn and Upgrade to the controller's home at
// 0.45 requests per cycle. The backlog must not grow over the window.
task automatic test_home_throughput();
  localparam real OFFERED = 0.45;
  localparam int WARM_UP = 2000;
  localparam int WINDOW = 8000;
  localparam int LINES = 4096;
  localparam int BACKLOG_SLACK = 64;
  real due;
  longint unsigned offered;
  longint unsigned start[4];
  longint unsigned backlog_start;
  longint unsigned backlog_end;
  longint unsigned ops_start[8];
  longint unsigned ops_window;
  longint unsigned done_window;
  real ops_per_request;
  real rate;
  tb_legs loaded;
  setup_nodes(int'(NUM_NODES));
  start_machine();
  fabric.keep_log = 0;
  watchdog_limit = 50000;
  loaded = new("loaded home");
  loaded.home_only = 1;
  legs = loaded;
  due = 0.0;
  offered = 0;
  backlog_start = 0;
  start = '{0, 0, 0, 0};
  for (int cycle = 0; cycle < WARM_UP + WINDOW; cycle++) begin
    @(negedge clk);
    if (cycle == WARM_UP) begin
      start = '{fnode_total(0), fnode_total(1), fnode_total(2), offered};
      backlog_start = offered - start[0];
      ops_start = exd_ops;
      loaded.counting = 1;
    end

    // Offer the next requests at the set rate
    due += OFFERED;
    while (due >= 1.0) begin
      if (!offer_home_request(LINES)) break;
      offered++;
      due -= 1.0;
    end
  end
  loaded.counting = 0;
  backlog_end = offered - fnode_total(0);
  rate = real'(fnode_total(0) - start[0]) / real'(WINDOW);
  $display("home throughput: offered %0.3f, sustained %0.3f requests per cycle",
           real'(offered - start[3]) / real'(WINDOW), rate);
  $display("window: %0d forwards served by owners, %0d Invs acked", fnode_total(1) - start[1],
           fnode_total(2) - start[2]);
  $display("backlog %0d at the start of the window, %0d at the end", backlog_start, backlog_end);

  // Report export directory operations per request over the window
  ops_window = 0;
  foreach (exd_ops[code]) ops_window += exd_ops[code] - ops_start[code];
  done_window = fnode_total(0) - start[0];
  ops_per_request = done_window == 0 ? 0.0 : real'(ops_window) / real'(done_window);
  $display("directory: %0.3f operations per request (%0d operations, %0d requests done)",
           ops_per_request, ops_window, done_window);
  $display("directory operations: %0d apply, %0d allocate, %0d mark, %0d update, %0d unmark, %0d lookup",
           exd_ops[int'(DIR_APPLY)] - ops_start[int'(DIR_APPLY)],
           exd_ops[int'(DIR_ALLOCATE)] - ops_start[int'(DIR_ALLOCATE)],
           exd_ops[int'(DIR_MARK)] - ops_start[int'(DIR_MARK)],
           exd_ops[int'(DIR_UPDATE)] - ops_start[int'(DIR_UPDATE)],
           exd_ops[int'(DIR_UNMARK)] - ops_start[int'(DIR_UNMARK)],
           exd_ops[int'(DIR_LOOKUP)] - ops_start[int'(DIR_LOOKUP)]);
  if (done_window == 0) tb_fail("no home request finished in the window");

  // Requests still open at the end may have sent operations in the window,
  // so at most two per request allows for the backlog as well
  if (ops_window > 2 * (done_window + backlog_end))
    tb_fail($sformatf(
            "%0d directory operations for %0d requests done and %0d open, more than two each",
            ops_window,
            done_window,
            backlog_end
            ));
  if (backlog_end > backlog_start + BACKLOG_SLACK)
    tb_fail($sformatf(
            "backlog grew from %0d to %0d requests, sustained %0.3f of %0.2f per cycle",
            backlog_start,
            backlog_end,
            rate,
            OFFERED
            ));
  drain("home throughput");
  legs = null;
  $display("home legs of the RdShared requests that arrived in the window, at the controller ports");
  loaded.report();
endtask

// Unloaded round trip of one remote read, from its request flit leaving the
// controller's port to the first flit of its data arriving back
task automatic measure_round_trip(line_addr_t line, output int cycles);
  tb_cop op;
  longint unsigned sent_at;
  bit sent;
  sent = 0;
  sent_at = 0;
  cycles = -1;
  op = socket.push_op(0, OP_LOAD, line);
  for (int waited = 0; cycles < 0; waited++) begin
    @(negedge clk);
    for (int p = 0; p < FAB_PORTS; p++) begin
      fab_flit_t out_flit;
      fab_flit_t in_flit;
      out_flit = fab_flit_t'(fab_tx_flit[p]);
      in_flit  = fab_flit_t'(fab_rx_flit[p]);
      if (!sent && fab_tx_valid[p] && out_flit.sb.ftype == FT_CTRL &&
          out_flit.sb.hdr.opcode == F_RD_SHARED && line_of(out_flit.sb.hdr.addr) == line) begin
        sent = 1;
        sent_at = tb_cycle;
      end
      if (sent && fab_rx_valid[p] && in_flit.sb.ftype == FT_DHEAD &&
          in_flit.sb.hdr.opcode == F_DATA_S && line_of(in_flit.sb.hdr.addr) == line)
        cycles = int'(tb_cycle - sent_at);
    end
    if (waited > 4000) tb_fail($sformatf("round trip of line %h not seen", line));
  end
  wait_op(op, "round trip read");
endtask

// Remote reads streamed from the socket to the three homes as fast as the
// link agent takes them, with the switch latency set for a 240-cycle round trip
task automatic test_req_throughput();
  localparam real TARGET = 0.45;
  localparam int ROUND_TRIP = 240;
  localparam int PROBE_LATENCY = 100;
  localparam int WARM_UP = 2000;
  localparam int WINDOW = 8000;
  localparam int LINES = 6000;
  int measured;
  int probed;
  int req_latency;
  int rsp_latency;
  longint unsigned reads_start;
  longint unsigned data_beats;
  longint unsigned slots_out;
  longint unsigned slots_in;
  longint unsigned flits_out[FAB_PORTS];
  longint unsigned flits_in[FAB_PORTS];
  longint unsigned rsp_waits[FAB_PORTS];
  longint unsigned occupancy;
  longint unsigned allocations;
  longint unsigned in_state[bnc_rrt_pkg::ST_DONE+1];
  longint unsigned asked_at[line_addr_t];
  longint unsigned sent_at[line_addr_t];
  longint unsigned request_path;
  longint unsigned round_trips;
  longint unsigned requests_seen;
  longint unsigned data_seen;
  longint unsigned send_no_way;
  longint unsigned send_rld_pending;
  longint unsigned stock_empty;
  longint unsigned rld_ops[8];
  longint unsigned rld_total;
  longint unsigned reads;
  longint unsigned resolve_busy;
  longint unsigned rld_port_full;
  longint unsigned rsp_open_sum[FAB_PORTS];
  int rsp_open_most[FAB_PORTS];
  real rate;
  real lifetime;
  tb_legs unloaded;
  tb_legs loaded;
  setup_nodes(TB_NODES);
  socket.rx_capacity = '{16, 16, 16, 16};
  start_machine();
  fabric.keep_log = 0;
  tb_note("socket offers 16 credits on every channel");

  // Set the switch latency for the round trip, then measure it again
  fabric.latency_min = '{PROBE_LATENCY, PROBE_LATENCY, PROBE_LATENCY};
  fabric.latency_max = fabric.latency_min;
  measure_round_trip(tb_line(1, 'h100), measured);
  req_latency = PROBE_LATENCY + (ROUND_TRIP - measured) / 2;
  rsp_latency = PROBE_LATENCY + (ROUND_TRIP - measured) - (ROUND_TRIP - measured) / 2;
  if (req_latency < 0 || rsp_latency < 0)
    tb_fail($sformatf("round trip of %0d cycles at switch latency %0d leaves no room for %0d",
                      measured, PROBE_LATENCY, ROUND_TRIP));
  fabric.latency_min = '{req_latency, req_latency, rsp_latency};
  fabric.latency_max = fabric.latency_min;
  unloaded = new("unloaded");
  unloaded.counting = 1;
  legs = unloaded;
  measure_round_trip(tb_line(3, 'h102), probed);
  measure_round_trip(tb_line(2, 'h101), measured);
  legs = null;
  tb_note($sformatf("switch latency %0d on REQ and FWD, %0d on RSP: round trip %0d cycles (%0d to node 3)",
                    req_latency, rsp_latency, measured, probed));
  if (measured != ROUND_TRIP)
    tb_fail($sformatf("round trip is %0d cycles, not %0d", measured, ROUND_TRIP));

  // Stream reads of new lines, spread over the homes and ports
  for (int k = 0; k < LINES; k++) socket.stream_lines.push_back(tb_line(1 + k % 3, 'h1000 + k));
  socket.stream_window = RRT_ENTRIES * 4;
  watchdog_limit = 50000;

  // A request waits for an entry once its REQ credit comes back later than
  // unloaded
  loaded = new("loaded");
  loaded.held_after = int'(unloaded.mean(LEG_DISPATCH)) + 2;
  legs = loaded;

  // Count over the window
  wait_cycles(WARM_UP);
  tb_note($sformatf("window starts with %0d reads done", socket.stream_done));
  reads_start = socket.stream_done;
  data_beats = 0;
  slots_out = 0;
  slots_in = 0;
  flits_out = '{0, 0};
  flits_in = '{0, 0};
  rsp_waits = '{0, 0};
  // The tracker's occupancy comes from the counters of its bound checker,
  // read between clock edges
  @(negedge clk);
  occupancy = u_node.u_rrt.u_bnc_rrt_stat_chk.busy_sum;
  allocations = u_node.u_rrt.u_bnc_rrt_stat_chk.allocations;
  foreach (in_state[state]) in_state[state] = u_node.u_rrt.u_bnc_rrt_stat_chk.state_sum[state];
  send_no_way = u_node.u_rrt.u_bnc_rrt_stat_chk.send_no_way_sum;
  send_rld_pending = u_node.u_rrt.u_bnc_rrt_stat_chk.send_pending_sum;
  stock_empty = u_node.u_rrt.u_bnc_rrt_stat_chk.stock_empty_sum;
  resolve_busy = u_node.u_rrt.u_bnc_rrt_stat_chk.resolve_busy_sum;
  loaded.counting = 1;
  request_path = 0;
  round_trips = 0;
  requests_seen = 0;
  data_seen = 0;
  rld_ops = '{default: 0};
  rld_port_full = 0;
  rsp_open_sum = '{0, 0};
  rsp_open_most = '{0, 0};
  for (int cycle = 0; cycle < WINDOW; cycle++) begin
    sl_flit_t out_flit;
    sl_flit_t in_flit;
    @(negedge clk);
    out_flit = sl_flit_t'(sl_tx_flit);
    in_flit  = sl_flit_t'(sl_rx_flit);
    if (sl_tx_valid) begin
      data_beats += longint'(out_flit.dat.valid);
      foreach (out_flit.msg[m]) slots_out += longint'(out_flit.msg[m].valid);
    end
    if (sl_rx_valid)
      foreach (in_flit.msg[m]) begin
        slots_in += longint'(in_flit.msg[m].valid);
        if (in_flit.msg[m].valid && in_flit.msg[m].opcode == SL_RD_SHARED)
          asked_at[line_of(in_flit.msg[m].addr)] = tb_cycle;
      end
    for (int p = 0; p < FAB_PORTS; p++) begin
      fab_flit_t tx_flit;
      fab_flit_t rx_flit;
      tx_flit = fab_flit_t'(fab_tx_flit[p]);
      rx_flit = fab_flit_t'(fab_rx_flit[p]);
      flits_out[p] += longint'(fab_tx_valid[p] && tx_flit.sb.ftype != FT_IDLE);
      flits_in[p] += longint'(fab_rx_valid[p] && rx_flit.sb.ftype != FT_IDLE);
      rsp_waits[p] += longint'(rsp_held_for_credit(p));
      if (fab_tx_valid[p] && tx_flit.sb.ftype == FT_CTRL && tx_flit.sb.hdr.opcode == F_RD_SHARED)
      begin
        line_addr_t line;
        line = line_of(tx_flit.sb.hdr.addr);
        sent_at[line] = tb_cycle;
        if (asked_at.exists(line)) begin
          request_path += tb_cycle - asked_at[line];
          requests_seen++;
        end
      end
      if (fab_rx_valid[p] && rx_flit.sb.ftype == FT_DHEAD && rx_flit.sb.hdr.opcode == F_DATA_S &&
          sent_at.exists(line_of(rx_flit.sb.hdr.addr))) begin
        round_trips += tb_cycle - sent_at[line_of(rx_flit.sb.hdr.addr)];
        data_seen++;
      end
    end
    if (u_node.rld_rrt.req_valid && u_node.rld_rrt.req_ready) rld_ops[u_node.rld_rrt.req_op]++;
    rld_port_full += longint'(!u_node.rld_rrt.req_ready);
    for (int p = 0; p < FAB_PORTS; p++) begin
      int open;
      open = fabric.ports[DUT][p].credits(int'(VN_RSP));
      rsp_open_sum[p] += longint'(open);
      if (open > rsp_open_most[p]) rsp_open_most[p] = open;
    end
    if (cycle % 2000 == 1999)
      tb_note($sformatf("%0d reads in %0d cycles of the window", socket.stream_done - reads_start,
                        cycle + 1));
  end

  loaded.counting = 0;

  // Take the checker's counts over the window
  occupancy = u_node.u_rrt.u_bnc_rrt_stat_chk.busy_sum - occupancy;
  allocations = u_node.u_rrt.u_bnc_rrt_stat_chk.allocations - allocations;
  foreach (in_state[state])
    in_state[state] = u_node.u_rrt.u_bnc_rrt_stat_chk.state_sum[state] - in_state[state];
  send_no_way = u_node.u_rrt.u_bnc_rrt_stat_chk.send_no_way_sum - send_no_way;
  send_rld_pending = u_node.u_rrt.u_bnc_rrt_stat_chk.send_pending_sum - send_rld_pending;
  stock_empty = u_node.u_rrt.u_bnc_rrt_stat_chk.stock_empty_sum - stock_empty;
  resolve_busy = u_node.u_rrt.u_bnc_rrt_stat_chk.resolve_busy_sum - resolve_busy;

  // Report
  rate = real'(socket.stream_done - reads_start) / real'(WINDOW);
  reads = socket.stream_done - reads_start;
  rld_total = 0;
  foreach (rld_ops[op]) rld_total += rld_ops[op];
  lifetime = allocations == 0 ? 0.0 : real'(occupancy) / real'(allocations);
  $display("requester throughput: %0.3f reads per cycle (target %0.2f)", rate, TARGET);
  $display("socket data channel to the socket: %0.3f beats per cycle", real'(data_beats) / WINDOW);
  $display("socket message slots: %0.3f of 4 used toward the socket, %0.3f from it",
           real'(slots_out) / WINDOW, real'(slots_in) / WINDOW);
  for (int p = 0; p < FAB_PORTS; p++)
    $display("fabric port %0d: %0.3f flits per cycle out, %0.3f in, RSP held for credit %0.3f",
             p, real'(flits_out[p]) / WINDOW, real'(flits_in[p]) / WINDOW,
             real'(rsp_waits[p]) / WINDOW);
  $display("RRT: %0.1f entries busy on average, mean entry lifetime %0.1f cycles",
           real'(occupancy) / WINDOW, lifetime);
  $display("RRT entries by state: wait %0.1f, send %0.1f, grant %0.1f, cmp %0.1f, release %0.1f, done %0.1f",
           real'(in_state[bnc_rrt_pkg::ST_WAIT]) / WINDOW, real'(in_state[bnc_rrt_pkg::ST_SEND]) / WINDOW,
           real'(in_state[bnc_rrt_pkg::ST_GRANT]) / WINDOW, real'(in_state[bnc_rrt_pkg::ST_CMP]) / WINDOW,
           real'(in_state[bnc_rrt_pkg::ST_RELEASE]) / WINDOW, real'(in_state[bnc_rrt_pkg::ST_DONE]) / WINDOW);
  $display("entries in send without their way %0.1f, with a directory operation open %0.1f; no buffer stock in %0.3f of cycles",
           real'(send_no_way) / WINDOW, real'(send_rld_pending) / WINDOW,
           real'(stock_empty) / WINDOW);
  $display("RLD operations from the RRT per cycle: lookup %0.3f, allocate %0.3f, update %0.3f, clear %0.3f, unmark %0.3f",
           real'(rld_ops[DIR_LOOKUP]) / WINDOW, real'(rld_ops[DIR_ALLOCATE]) / WINDOW,
           real'(rld_ops[DIR_UPDATE]) / WINDOW, real'(rld_ops[DIR_CLEAR]) / WINDOW,
           real'(rld_ops[DIR_UNMARK]) / WINDOW);
  $display("RLD operations per read %0.3f, request port of the RRT full in %0.3f of cycles (%0d cycles), RRT resolve stage busy in %0.3f",
           reads == 0 ? 0.0 : real'(rld_total) / real'(reads), real'(rld_port_full) / WINDOW,
           rld_port_full, real'(resolve_busy) / WINDOW);
  for (int p = 0; p < FAB_PORTS; p++)
    $display("fabric port %0d RSP credit seen by the switch: %0.1f open on average, %0d at most",
             p, real'(rsp_open_sum[p]) / WINDOW, rsp_open_most[p]);
  $display("mean socket request to fabric request %0.1f cycles, loaded fabric round trip %0.1f",
           requests_seen == 0 ? 0.0 : real'(request_path) / requests_seen,
           data_seen == 0 ? 0.0 : real'(round_trips) / data_seen);
  if (rate < TARGET)
    tb_fail($sformatf("%0.3f reads per cycle, below the target of %0.2f", rate, TARGET));
  socket.stream_lines.delete();
  drain("requester throughput");
  legs = null;
  $display("read legs of the reads requested in the window, at the controller ports");
  unloaded.report();
  loaded.report();
endtask

// The switch holds a ready RSP packet for the controller's port for want of
// credit
function automatic bit rsp_held_for_credit(int port);
  tb_pkt_queue queue;
  queue = fabric.egress[fabric.slot(DUT, port, int'(VN_RSP))];
  foreach (queue.items[i])
  if (queue.items[i].ready_at <= tb_cycle)
    return !fabric.ports[DUT][port].can_send(int'(VN_RSP), queue.items[i].flits());
  return 0;
endfunction

// Sum of one statistic over the node models: completed requests, forwards
// served or Invs acked
function automatic longint unsigned fnode_total(int which);
  longint unsigned count;
  count = 0;
  foreach (fnodes[k])
    count += which == 0 ? fnodes[k].requests_done :
        (which == 1 ? fnodes[k].forwards_served : fnodes[k].invs_acked);
  return count;
endfunction

// Pick a node model and a line it can send a request for. A line in S gets
// an Upgrade, a line in I a RdShared or RdOwn. A line in M is passed over.
function automatic bit offer_home_request(int lines);
  for (int tries = 0; tries < 16; tries++) begin
    tb_fnode agent;
    line_addr_t line;
    mesi_e state;
    agent = fnodes[stimulus.below(fnodes.size())];
    line  = tb_line(0, stimulus.below(lines));
    if (agent.busy(line)) continue;
    state = agent.state_of(line);
    if (state == MESI_M) continue;
    if (state == MESI_S) void'(agent.push_op(OP_STORE, line));
    else void'(agent.push_op(stimulus.chance(60) ? OP_LOAD : OP_STORE, line));
    return 1;
  end
  return 0;
endfunction

// ---------------------------------------------------------------------
// Test selection
// ---------------------------------------------------------------------

task automatic run_test(string name);
  string name_case;
  if (!$value$plusargs("case=%s", name_case)) name_case = name;
  case (name_case)
    "home": test_home();
    "remote": test_remote();
    "evict": test_evict();
    "random": test_random();
    "reset_alone": test_reset_alone(1);
    "reset_alone_stream": test_reset_alone(0);
    "vector_skip_home": test_vector_skip_home();
    "vector_upgrade": test_vector_upgrade();
    "overflow_inv": test_overflow_inv();
    "decode_fabric": test_decode_fabric();
    "refused_victim": test_refused_victim();
    "home_throughput": test_home_throughput();
    "req_throughput": test_req_throughput();
    "cross_inv_data": test_cross_inv_data();
    "cross_regrant_wb": test_cross_regrant_wb();
    "cross_wb_stale": test_cross_wb_stale(10, 10);
    "cross_wb_stale_light": test_cross_wb_stale(4, 3);
    "cross_putm_error": test_cross_putm_error();
    "cross_compack_forward": test_cross_compack_forward();
    "cross_compack_recall": test_cross_compack_recall();
    "cross_set_stress": test_cross_set_stress();
    "home_contention": test_home_contention();
    "home_held_forwards": test_home_held_forwards();
    "cross_parked_forward": test_cross_parked_forward();
    "exd_victim_burst": test_exd_victim_burst();
    default: begin
      bit found;
      run_link_case(name_case, found);
      if (!found) run_credit_case(name_case, found);
      if (!found) tb_fail($sformatf("unknown case %s", name_case));
    end
  endcase

  // Check no error was logged by coherent traffic
  check_error_status();
endtask
