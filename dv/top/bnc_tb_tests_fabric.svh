// Top-level cases with node models, link errors, RAS and throughput

// Run one operation on a node model and wait for it
task automatic run_fop(int n, tb_op_kind_e kind, line_addr_t line, string what);
  tb_cop op;
  op = fnode(n).push_op(kind, line);
  wait_op(op, what);
endtask

// Read a line by real sharers and node models in turn
task automatic share_line(line_addr_t line, int sharers[$], string what);
  foreach (sharers[i]) begin
    if (sharers[i] < NODES) run_op(sharers[i], i % 4, OP_LOAD, line, what);
    else run_fop(sharers[i], OP_LOAD, line, what);
  end
endtask

// Write from a requester and check the vector-mode invalidation it causes
task automatic vector_write(int home, int writer, line_addr_t line, int sharers[$], string what);
  longint unsigned since;
  bit expected[MAX_NODES];
  bit seen[MAX_NODES];
  int expected_count;
  int seen_count;
  tb_pkt grant;
  since = tb_cycle;
  if (writer < NODES) run_op(writer, 0, OP_STORE, line, what);
  else run_fop(writer, OP_STORE, line, what);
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

// Every real node and node model reads the line, which must hold the last write
task automatic sweep_all(line_addr_t line);
  for (int n = 0; n < NODES; n++) void'(issue(n, 3, OP_LOAD, line));
  foreach (fnodes[k]) void'(fnodes[k].push_op(OP_LOAD, line));
  drain("read sweep");
endtask

// Decision 6: vector invalidation never names the home, the requester or a
// node at or above the node count, for a request and for an eviction
task automatic test_vector_skip_home();
  line_addr_t line;
  line_addr_t evicted;
  bit expected[MAX_NODES];
  bit seen[MAX_NODES];
  int expected_count;
  int seen_count;
  longint unsigned since;
  longint unsigned snoops_before;
  setup_nodes(11);
  start_machine(ROUTE_BOTH);

  // Request: node 1 marks the home's own pair, node 10 the pair that holds node 11
  line = tb_line(0, 70);
  share_line(line, '{1, 4, 6, 7, 10}, "sharers of a home-0 line");
  vector_write(0, 5, line, '{1, 4, 6, 7, 10}, "write from node 5");
  sweep_all(line);

  // Request at home 1, whose pair is marked by node 0
  line = tb_line(1, 72);
  share_line(line, '{0, 4, 6, 7, 9}, "sharers of a home-1 line");
  vector_write(1, 8, line, '{0, 4, 6, 7, 9}, "write from node 8");
  sweep_all(line);

  // Eviction: fill the line's export directory set at home 2 until it leaves
  evicted = tb_line(2, 80);
  share_line(evicted, '{3, 4, 5, 6, 10}, "sharers of a home-2 line");
  since = tb_cycle;
  snoops_before = sockets[3].snoops_answered;
  for (int k = 1; k <= 2 * DIR_WAYS; k++)
    run_fop(7, OP_LOAD, tb_line(2, 80 + k * int'(EXD_SETS)), "set fill at home 2");
  drain("set fill");
  vector_targets(2, -1, '{3, 4, 5, 6, 10}, expected, expected_count);
  inv_targets_seen(2, -1, 1, evicted, since, seen, seen_count);
  if (seen_count == 0)
    tb_fail(
        $sformatf(
        "line %h was never back-invalidated after %0d allocations in its set", evicted, 2 * DIR_WAYS
        ));
  check_targets("back-invalidation", expected, seen);
  for (int n = 0; n < MAX_NODES; n++)
    if (expected[n] && count_packets(F_INV_ACK, n, 2, evicted) == 0)
      tb_fail($sformatf("back-invalidation: no InvAck from node %0d", n));
  if (sockets[3].snoops_answered == snoops_before || sockets[3].core_state(0, evicted) != MESI_I)
    tb_fail("back-invalidation: node 3's socket kept its copy");
  run_op(1, 0, OP_LOAD, evicted, "read after the eviction");
  sweep_all(evicted);
endtask

// R4: an Upgrade from a node whose pair bit is set after it was invalidated
task automatic test_vector_upgrade();
  line_addr_t line;
  tb_hold hold;
  tb_cop late;
  longint unsigned released;
  setup_nodes(12);
  start_machine(ROUTE_BOTH);

  // Requester is node model 5, whose partner 4 marks the pair again
  line = tb_line(0, 90);
  share_line(line, '{4, 5, 6, 7, 8}, "sharers");
  hold = fabric.hold(F_UPGRADE, 0, 0, line, 1);
  late = fnode(5).push_op(OP_STORE, line);
  wait_held(hold, "Upgrade from node 5");
  run_fop(9, OP_STORE, line, "write that invalidates node 5");
  if (count_packets(F_INV, 0, 5, line) == 0) tb_fail("node 5 was not invalidated");
  share_line(line, '{4, 6, 7, 8, 10}, "rereaders");
  released = tb_cycle;
  fabric.release_hold(hold);
  wait_op(late, "delayed Upgrade from node 5");
  expect_no_packet(F_GRANT_M, 0, 5, line, "delayed Upgrade from node 5");
  if (find_packet(
          F_DATA_M, -1, 5, line
      ) == null || find_packet(
          F_DATA_M, -1, 5, line
      ).arrived < released)
    tb_fail("delayed Upgrade from node 5: no DataM after the release");
  sweep_all(line);

  // Requester is node 3's socket, whose partner 2 marks the pair again
  line = tb_line(0, 92);
  share_line(line, '{3, 4, 5, 6, 7}, "sharers");
  hold = fabric.hold(F_UPGRADE, 0, 0, line, 1);
  late = issue(3, 0, OP_STORE, line);
  wait_held(hold, "Upgrade from node 3");
  run_fop(8, OP_STORE, line, "write that invalidates node 3");
  if (count_packets(F_INV, 0, 3, line) == 0) tb_fail("node 3 was not invalidated");
  share_line(line, '{2, 4, 5, 6, 7}, "rereaders");
  released = tb_cycle;
  fabric.release_hold(hold);
  wait_op(late, "delayed Upgrade from node 3");
  expect_no_packet(F_GRANT_M, 0, 3, line, "delayed Upgrade from node 3");
  if (find_packet(
          F_DATA_M, -1, 3, line
      ) == null || find_packet(
          F_DATA_M, -1, 3, line
      ).arrived < released)
    tb_fail("delayed Upgrade from node 3: no DataM after the release");
  sweep_all(line);
endtask

// Pointer overflow, then a write that invalidates a partner that never shared
task automatic test_overflow_inv();
  line_addr_t line;
  longint unsigned snoops_before;
  setup_nodes(12);
  start_machine(ROUTE_BOTH);
  line = tb_line(0, 94);
  share_line(line, '{2, 4, 5, 6, 7}, "sharers");
  snoops_before = sockets[3].snoops_answered;
  vector_write(0, 8, line, '{2, 4, 5, 6, 7}, "write after overflow");
  if (count_packets(F_INV_ACK, 3, 8, line) != 1)
    tb_fail("node 3, which never shared, did not ack its Inv exactly once");
  if (sockets[3].snoops_answered != snoops_before)
    tb_fail("node 3 snooped its socket for a line it never held");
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
  allowed_errors[0] = 1 << int'(ERR_DECODE);
  start_machine(ROUTE_BOTH);

  // Line of home 2 sent to node 0
  line = tb_line(2, 96);
  agent = fnode(4);
  agent.error_ok[line] = 1;
  agent.dst_override[line] = 0;
  run_fop(4, OP_LOAD, line, "request to a node that is not the home");
  expect_packet(F_ERR_RSP, 0, 4, line, "request to a node that is not the home");
  if (count_packets(F_DATA_S, -1, 4, line) != 0) tb_fail("refused request was granted");
  read_err_log(0, ERR_DECODE, addr, count, detail);
  tb_note($sformatf("not homed: log address %h count %0d detail %h", addr, count, detail));
  if (addr != pa_of(line) || count != 1 || detail[12:8] != 5'd4 || !detail[16])
    tb_fail($sformatf("not homed: log address %h count %0d detail %h", addr, count, detail));
  apb_write(0, REG_ERR_STATUS, 32'h1 << int'(ERR_DECODE));
  apb_write(0, REG_ERR_LOG_BASE + APB_ADDR_W'(int'(ERR_DECODE) * ERR_LOG_STRIDE + ERR_LOG_COUNT),
            0);

  // Line of home 0 from node 5, which the range's firewall excludes
  line = tb_line(0, 97);
  agent = fnode(5);
  agent.error_ok[line] = 1;
  run_fop(5, OP_STORE, line, "request outside the firewall");
  expect_packet(F_ERR_RSP, 0, 5, line, "request outside the firewall");
  if (count_packets(F_DATA_M, -1, 5, line) != 0 || count_packets(F_GRANT_M, -1, 5, line) != 0)
    tb_fail("request outside the firewall was granted");
  read_err_log(0, ERR_DECODE, addr, count, detail);
  if (addr != pa_of(
          line
      ) || count != 1 || detail[1:0] != 2'd2 || detail[12:8] != 5'd5 || !detail[16])
    tb_fail($sformatf("firewall: log address %h count %0d detail %h", addr, count, detail));
  read_reg(0, REG_ERR_STATUS, status);
  if (!status[int'(ERR_DECODE)]) tb_fail("firewall: ERR_STATUS.DECODE not set");

  // Traffic goes on
  run_op(1, 0, OP_LOAD, line, "read by a permitted node");
  drain("decode on the fabric");
endtask

// Socket requests refused by the address map at the requester
task automatic decode_case(int n, tb_op_kind_e kind, line_addr_t line, int map_status, string what);
  logic [PA_W-1:0] addr;
  logic [31:0] count;
  logic [31:0] detail;
  longint unsigned errors_before;
  int packets_before;
  errors_before = sockets[n].errors_seen;
  packets_before = fabric.log.size();
  sockets[n].error_ok[line] = 1;
  run_op(n, 0, kind, line, what);
  if (sockets[n].errors_seen != errors_before + 1)
    tb_fail($sformatf("%s: the request was not completed with an error", what));
  if (sockets[n].errors_deferred != 0) tb_fail($sformatf("%s: refused after a Defer", what));
  for (int i = packets_before; i < fabric.log.size(); i++)
    if (line_of(fabric.log[i].hdr.addr) == line)
      tb_fail($sformatf("%s: %s sent for a refused request", what, fabric.log[i].describe()));
  wait_cycles(10);
  if (irq_err[n] !== 1'b1) tb_fail($sformatf("%s: irq_err not raised", what));
  read_err_log(n, ERR_DECODE, addr, count, detail);
  tb_note($sformatf("%s: log address %h count %0d detail %h", what, addr, count, detail));
  if (addr != pa_of(
          line
      ) || count != 1 || int'(detail[1:0]) != map_status || detail[2] || int'(detail[12:8]) != n ||
          detail[16])
    tb_fail($sformatf("%s: log address %h count %0d detail %h", what, addr, count, detail));
  apb_write(n, REG_ERR_STATUS, 32'h1 << int'(ERR_DECODE));
  apb_write(n, REG_ERR_LOG_BASE + APB_ADDR_W'(int'(ERR_DECODE) * ERR_LOG_STRIDE + ERR_LOG_COUNT),
            0);
  wait_cycles(4);
  if (irq_err[n] !== 1'b0) tb_fail($sformatf("%s: irq_err stays high after the clear", what));
endtask

task automatic test_decode_error();
  line_addr_t outside;
  line_addr_t local_line;
  firewall_of[2] = 64'hF & ~64'h2;
  allowed_errors[1] = 1 << int'(ERR_DECODE);
  start_machine(ROUTE_BOTH);
  apb_write(1, REG_ERR_ENABLE, 32'h1 << int'(ERR_DECODE));
  outside = line_of(pa_t'(1) << 40);
  local_line = tb_line(1, 77);
  sockets[1].force_remote[local_line] = 1;
  decode_case(1, OP_LOAD, outside, int'(AMAP_NO_MATCH), "read outside every range");
  decode_case(1, OP_STORE, local_line, int'(AMAP_LOCAL), "write of a local line");
  decode_case(1, OP_LOAD, tb_line(2, 78), int'(AMAP_FIREWALL), "read outside the firewall");

  // Permitted traffic goes on
  run_op(1, 1, OP_LOAD, tb_line(0, 79), "read after the refusals");
  run_op(3, 1, OP_LOAD, tb_line(2, 78), "permitted read of the firewalled range");
  drain("decode");
endtask

// Check one directory error log: count, set and one way, and the address
task automatic check_dir_log(int n, err_class_e class_id, int sets, line_addr_t line,
                             int expect_count, string what);
  logic [PA_W-1:0] addr;
  logic [31:0] count;
  logic [31:0] detail;
  logic [31:0] status;
  int set;
  set = int'(line) % sets;
  read_reg(n, REG_ERR_STATUS, status);
  read_err_log(n, class_id, addr, count, detail);
  tb_note($sformatf(
          "%s: status %h, log address %h count %0d detail %h", what, status, addr, count, detail));
  if (!status[int'(class_id)]) tb_fail($sformatf("%s: ERR_STATUS bit %0d not set", what, class_id));
  if (int'(count) != expect_count)
    tb_fail($sformatf("%s: count %0d, expected %0d", what, count, expect_count));
  if (int'(detail[15:0]) != set || $countones(detail[31:16]) != 1)
    tb_fail($sformatf("%s: detail %h, expected set %0d and one way", what, detail, set));
  if (class_id == ERR_DIR_CE && addr != pa_of(line))
    tb_fail($sformatf("%s: address %h, expected %h", what, addr, pa_of(line)));
  if (class_id == ERR_DIR_UE && line_of(addr) != line_addr_t'(set))
    tb_fail($sformatf("%s: address %h, expected set %0d alone", what, addr, set));
endtask

task automatic arm_injection(int n, int dir_bit, bit double_bit);
  logic [31:0] data;
  apb_write(n, REG_ERR_INJECT, (32'h1 << dir_bit) | (32'(double_bit) << INJECT_DOUBLE_BIT));
  read_reg(n, REG_ERR_INJECT, data);
  tb_note($sformatf("node %0d ERR_INJECT %h after arming", n, data));
endtask

task automatic check_injected(int n, string what);
  logic [31:0] data;
  read_reg(n, REG_ERR_INJECT, data);
  if (data[1:0] != 0) tb_fail($sformatf("%s: injection still armed (ERR_INJECT %h)", what, data));
endtask

// No grant of a line from its home since a cycle; poisoned read data is no grant
function automatic void expect_no_grant(int home, line_addr_t line, longint unsigned since,
                                        string what);
  foreach (fabric.log[i]) begin
    tb_pkt packet;
    packet = fabric.log[i];
    if (packet.arrived <= since || int'(packet.hdr.src) != home || line_of(packet.hdr.addr) != line)
      continue;
    if (packet.hdr.opcode == F_DATA_S && packet.poison[0] && packet.poison[1]) continue;
    if (packet.hdr.opcode inside {F_DATA_S, F_DATA_M, F_GRANT_M})
      tb_fail($sformatf("%s: %s", what, packet.describe()));
  end
endfunction

task automatic test_ecc_exd();
  line_addr_t corrected;
  line_addr_t dead;
  line_addr_t neighbour;
  line_addr_t absent;
  longint unsigned since;
  allowed_errors[0] = (1 << int'(ERR_DIR_CE)) | (1 << int'(ERR_DIR_UE));
  for (int n = 1; n < NODES; n++) allowed_errors[n] = 1 << int'(ERR_POISON);
  start_machine(ROUTE_BOTH);
  apb_write(0, REG_ERR_ENABLE, 32'h1 << int'(ERR_DIR_UE));

  // Single-bit error: corrected, logged once, traffic goes on
  corrected = tb_line(0, 100);
  arm_injection(0, INJECT_EXD_BIT, 0);
  run_op(1, 0, OP_LOAD, corrected, "read that allocates the injected way");
  check_injected(0, "single-bit injection");
  run_op(2, 0, OP_LOAD, corrected, "read that finds the correctable error");
  run_op(3, 0, OP_STORE, corrected, "write after the correction");
  sweep_all(corrected);
  check_dir_log(0, ERR_DIR_CE, int'(EXD_SETS), corrected, 1, "export directory CE");
  if (irq_err[0] !== 1'b0) tb_fail("irq_err raised for a class that is not enabled");

  // Double-bit error: the way dies, misses in its set are unknown
  dead = tb_line(0, 101);
  neighbour = tb_line(0, 101 + int'(EXD_SETS));
  absent = tb_line(0, 101 + 2 * int'(EXD_SETS));
  run_op(3, 0, OP_LOAD, neighbour, "line present before the injection");
  for (int n = 1; n < NODES; n++) begin
    sockets[n].error_ok[dead]   = 1;
    sockets[n].error_ok[absent] = 1;
  end
  arm_injection(0, INJECT_EXD_BIT, 1);
  run_op(1, 0, OP_LOAD, dead, "read that allocates the injected way");
  check_injected(0, "double-bit injection");
  since = tb_cycle;
  run_op(2, 0, OP_LOAD, dead, "read of the lost line");
  run_op(2, 1, OP_LOAD, absent, "read of an absent line in the set");
  run_op(3, 1, OP_STORE, dead, "write of the lost line");
  if (sockets[2].errors_deferred < 2 || sockets[3].errors_deferred < 1)
    tb_fail("requests to the set with a dead way were not completed with an error after Defer");
  expect_no_grant(0, dead, since, "lost line granted");
  expect_no_grant(0, absent, since, "line in a set with a dead way granted");
  run_op(2, 2, OP_LOAD, neighbour, "hit in the set with a dead way");
  check_dir_log(0, ERR_DIR_UE, int'(EXD_SETS), dead, 1, "export directory UE");
  wait_cycles(4);
  if (irq_err[0] !== 1'b1) tb_fail("irq_err not raised for an enabled UE");
  apb_write(0, REG_ERR_STATUS, 32'h1 << int'(ERR_DIR_UE));
  wait_cycles(4);
  if (irq_err[0] !== 1'b0) tb_fail("irq_err stays high after ERR_STATUS is cleared");
  drain("export directory ECC");
endtask

task automatic test_ecc_rld();
  line_addr_t corrected;
  line_addr_t upgraded;
  line_addr_t snooped;
  longint unsigned snoops_before;
  allowed_errors[1] = (1 << int'(ERR_DIR_CE)) | (1 << int'(ERR_DIR_UE));
  start_machine(ROUTE_BOTH);
  apb_write(1, REG_ERR_ENABLE, 32'h1 << int'(ERR_DIR_UE));

  // Single-bit error on node 1's copy, found by the Inv that a write sends
  corrected = tb_line(0, 110);
  arm_injection(1, INJECT_RLD_BIT, 0);
  run_op(1, 0, OP_LOAD, corrected, "read that allocates the injected way");
  check_injected(1, "single-bit injection");
  run_op(2, 0, OP_STORE, corrected, "write that invalidates node 1");
  sweep_all(corrected);
  check_dir_log(1, ERR_DIR_CE, int'(RLD_SETS), corrected, 1, "remote-line directory CE");

  // Double-bit error: an Upgrade of the lost line goes out as RdOwn
  upgraded = tb_line(0, 111);
  arm_injection(1, INJECT_RLD_BIT, 1);
  run_op(1, 0, OP_LOAD, upgraded, "read that allocates the injected way");
  check_injected(1, "double-bit injection");
  run_op(1, 0, OP_STORE, upgraded, "store to the lost line");
  if (count_packets(F_UPGRADE, 1, 0, upgraded) != 0)
    tb_fail("an Upgrade was sent for a line whose RLD lookup is unknown");
  expect_packet(F_RD_OWN, 1, 0, upgraded, "store to the lost line");

  // Double-bit error: an Inv of the lost line still snoops the socket
  snooped = tb_line(2, 112);
  arm_injection(1, INJECT_RLD_BIT, 1);
  run_op(1, 0, OP_LOAD, snooped, "read that allocates the injected way");
  check_injected(1, "second double-bit injection");
  snoops_before = sockets[1].snoops_answered;
  run_op(3, 0, OP_STORE, snooped, "write that invalidates the lost line");
  if (sockets[1].snoops_answered == snoops_before || sockets[1].core_state(0, snooped) != MESI_I)
    tb_fail("the Inv of a line with an unknown lookup did not snoop the socket");
  sweep_all(snooped);
  sweep_all(upgraded);
  check_dir_log(1, ERR_DIR_UE, int'(RLD_SETS), upgraded, 2, "remote-line directory UE");
  wait_cycles(4);
  if (irq_err[1] !== 1'b1) tb_fail("irq_err not raised for an enabled UE");
endtask

// Link error log and replay events after CRC injection
task automatic check_link_errors(int n, int expect_count, int first_port, bit expect_replay);
  logic [PA_W-1:0] addr;
  logic [31:0] count;
  logic [31:0] detail;
  logic [31:0] link;
  logic [31:0] replays;
  read_err_log(n, ERR_LINK_CRC, addr, count, detail);
  read_reg(n, REG_LINK_STATUS, link);
  read_reg(n, REG_EVENT_BASE + APB_ADDR_W'(int'(EV_REPLAY) * EVENT_STRIDE), replays);
  $display("node %0d: LINK_CRC count %0d (expected %0d), detail %h, replays %0d, LINK_STATUS %h",
           n, count, expect_count, detail, replays, link);
  if (int'(count) != expect_count)
    tb_fail(
        $sformatf(
        "node %0d LINK_CRC count %0d, %0d flits were corrupted towards it", n, count, expect_count
        ));
  if (expect_count != 0 && (addr != 0 || detail[1] || int'(detail[0]) != first_port))
    tb_fail($sformatf(
            "node %0d LINK_CRC log address %h detail %h, first error on port %0d",
            n,
            addr,
            detail,
            first_port
            ));
  if (expect_replay && replays == 0) tb_fail($sformatf("node %0d counted no replay", n));
  for (int p = 0; p < FAB_PORTS; p++)
    if (!link[p*LINK_STATUS_PORT_STRIDE+LINK_STATUS_UP_BIT] ||
        link[p*LINK_STATUS_PORT_STRIDE+LINK_STATUS_FAILED_BIT])
      tb_fail($sformatf("node %0d port %0d not up after the errors (LINK_STATUS %h)", n, p, link));
endtask

// CRC errors on idle, control and data flits in both directions under traffic
task automatic test_random_crc();
  line_addr_t all[$];
  line_addr_t hot[$];
  int injected;
  int first_port[NODES];
  longint unsigned first_at[NODES];
  expect_crc_errors = 1;
  tight_credits();
  start_machine(ROUTE_BOTH);
  stress_models();
  fabric.strict = 0;
  ci_clean_evictions();
  traffic_lines(6, 30, all, hot);
  random_traffic(test_length(450, 800), all);
  wait_cycles(10);
  injected = 0;
  for (int n = 0; n < NODES; n++) begin
    first_port[n] = -1;
    first_at[n]   = 0;
  end
  while (!all_idle()) begin
    wait_cycles(97);
    if (injected < 96) begin
      int n;
      int p;
      tb_corrupt_e kind;
      kind = tb_corrupt_e'(1 + injected % 3);
      n = (injected / 6) % NODES;
      p = injected % 2;
      if ((injected / 3) % 2 == 0) fabric.ports[n][p].inject(kind, injected % 4);
      else begin
        up_kind[n][p].push_back(kind);
        up_skip[n][p].push_back(injected % 4);
      end
      injected++;
    end
    for (int n = 0; n < NODES; n++)
    for (int p = 0; p < FAB_PORTS; p++)
    if (fabric.ports[n][p].corrupted != 0 && (first_port[n] < 0 ||
                                                fabric.ports[n][p].first_corrupted_at < first_at[n]))
    begin
      first_port[n] = p;
      first_at[n]   = fabric.ports[n][p].first_corrupted_at;
    end
    if (tb_cycle > 400000) tb_fail("traffic with CRC errors did not finish");
  end
  drain("traffic with CRC errors");
  final_sweep(hot);
  check_stimulus(1);
  for (int n = 0; n < NODES; n++) begin
    int down;
    int up;
    down = 0;
    up   = 0;
    for (int p = 0; p < FAB_PORTS; p++) begin
      down += int'(fabric.ports[n][p].corrupted);
      up += up_corrupted[n][p];
    end
    $display("node %0d: %0d flits corrupted towards it, %0d from it", n, down, up);
    check_link_errors(n, down, first_port[n], up != 0);
  end
endtask

// A data flit corrupted while the sender's replay buffer is full, and the nak lost
task automatic test_crc_replay_full();
  line_addr_t lines[$];
  tb_cop reads[$];
  tb_fab_link link;
  int most;
  bit armed;
  expect_crc_errors = 1;
  start_machine(ROUTE_PORT0);
  fabric.strict = 0;
  apb_write(0, REG_LINK_CTRL, (32'd256 << LINK_TIMEOUT_LSB) | (32'd16 << LINK_LIMIT_LSB));
  link = fabric.ports[0][0];
  link.hold_acks(1);
  for (int n = 1; n < NODES; n++)
    for (int i = 0; i < 12; i++) begin
      lines.push_back(tb_line(0, 120 + 16 * n + i));
      reads.push_back(issue(n, i % 4, OP_LOAD, lines[lines.size()-1]));
    end

  // Corrupt a data flit among the last that fill node 0's replay buffer
  most  = 0;
  armed = 0;
  for (int waited = 0; up_corrupted[0][0] == 0 || waited < 300; waited++) begin
    if (link.partner_unacked() > most) most = link.partner_unacked();
    if (most > int'(FAB_REPLAY_DEPTH))
      tb_fail($sformatf(
              "node 0 sent %0d flits without an ack, its replay buffer holds %0d",
              most,
              FAB_REPLAY_DEPTH
              ));
    if (!armed && link.partner_unacked() >= int'(FAB_REPLAY_DEPTH) - 3) begin
      up_kind[0][0].push_back(CORRUPT_DATA);
      up_skip[0][0].push_back(0);
      link.corrupt_nak = 1;
      armed = 1;
      tb_note(
          $sformatf(
          "replay buffer at %0d of %0d, corruption armed", link.partner_unacked(), FAB_REPLAY_DEPTH
          ));
    end
    if (waited > 4000) tb_fail($sformatf("node 0's replay buffer never filled (%0d flits)", most));
    @(posedge clk);
  end
  tb_note($sformatf(
          "%0d flits unacked at most, nak corrupted %0d, acks released", most, link.corrupted));
  if (link.corrupted != 1) tb_fail("the flit carrying the nak was never corrupted");
  link.hold_acks(0);
  foreach (reads[i]) wait_op(reads[i], "read through the replayed link");
  drain("replay buffer full");
  foreach (lines[i])
    if (count_packets(F_DATA_S, 0, -1, lines[i]) != 1)
      tb_fail($sformatf(
              "line %h: %0d DataS delivered, expected exactly one",
              lines[i],
              count_packets(
                  F_DATA_S, 0, -1, lines[i]
              )
              ));
  $display("switch port 0.0: %0d CRC errors seen, %0d naks sent, %0d duplicates dropped",
           link.crc_errors, link.naks_sent, link.duplicates);
  check_link_errors(0, 1, 0, 1);
endtask
