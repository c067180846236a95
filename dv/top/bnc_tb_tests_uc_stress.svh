// Uncached stress, silent node, interrupt order and error log tests

// Operations the target socket held at once, from "Target node"
int ucs_target_ops_max[NODES];
int ucs_target_reads_max[NODES];

// Interrupts checked against the registers of their source at the target
int ucs_taken[NODES][NODES];
longint unsigned ucs_int_checked;
bit ucs_int_on;

// Check at every target that its socket never holds more than eight
// operations or more than one UcRd. The socket model is sampled on the
// falling edge, after its step of the cycle.
task automatic ucs_target_monitor();
  foreach (ucs_target_ops_max[t]) begin
    ucs_target_ops_max[t]   = 0;
    ucs_target_reads_max[t] = 0;
  end
  forever begin
    @(negedge clk);
    if (!rst_n) continue;
    for (int t = 0; t < NODES; t++) begin
      int reads;
      reads = 0;
      foreach (sockets[t].uc_target_q[i]) if (sockets[t].uc_target_q[i].opcode == SL_UC_RD) reads++;
      if (sockets[t].uc_target_q.size() > ucs_target_ops_max[t])
        ucs_target_ops_max[t] = sockets[t].uc_target_q.size();
      if (reads > ucs_target_reads_max[t]) ucs_target_reads_max[t] = reads;
      if (sockets[t].uc_target_q.size() > 8)
        tb_fail($sformatf("node %0d has %0d uncached operations outstanding on its socket",
                          t, sockets[t].uc_target_q.size()));
      if (reads > 1)
        tb_fail($sformatf("node %0d has %0d UcRd outstanding on its socket", t, reads));
    end
  end
endtask

task automatic start_ucs_machine();
  start_uc_machine(ROUTE_BOTH);
  fork
    ucs_target_monitor();
  join_none
  for (int n = 0; n < NODES; n++) sockets[n].uc_window = 8;
endtask

// Reads of one source to one destination complete in socket order, and
// each within the completion bound of its request flit
function automatic void check_issue_order(tb_cop ops[$], string what);
  for (int i = 0; i < ops.size(); i++) begin
    if (!ops[i].done) tb_fail($sformatf("%s: operation %0d never completed", what, i));
    if (ops[i].done_at - ops[i].request_at > longint'(REQ_COMPLETION_BOUND))
      tb_fail($sformatf("%s: %s at %h took %0d cycles from its request", what,
                        ops[i].uc_opcode.name(), ops[i].addr, ops[i].done_at - ops[i].request_at));
    if (i > 0 && ops[i].done_at < ops[i-1].done_at)
      tb_fail($sformatf("%s: %s at %h completed at %0d, before the %s at %h ahead of it (%0d)", what,
                        ops[i].uc_opcode.name(), ops[i].addr, ops[i].done_at,
                        ops[i-1].uc_opcode.name(), ops[i-1].addr, ops[i-1].done_at));
  end
endfunction

function automatic void print_target_use();
  for (int t = 0; t < NODES; t++)
    $display("node %0d: at most %0d uncached operations and %0d UcRd on its socket, socket waited %0d cycles for REQ credit",
             t, ucs_target_ops_max[t], ucs_target_reads_max[t], sockets[t].socket_starved[SL_CH_REQ]);
endfunction

// ---------------------------------------------------------------------
// Posted writes to one slow target, reads behind them, every node at once
// ---------------------------------------------------------------------

task automatic test_ucs_pool_fill();
  localparam int ROUNDS = 40;
  tb_rng pick;
  tb_cop reads[NODES][NODES][$];
  longint unsigned reads_issued;
  start_ucs_machine();
  pick = new(seed + 11);
  sockets[0].uc_latency = 120;
  for (int n = 1; n < NODES; n++) sockets[n].uc_latency = 24;

  // Queue bursts of four UcWr and one UcRd per register, node 0 the slow target
  reads_issued = 0;
  for (int round = 0; round < ROUNDS; round++)
    for (int s = 0; s < NODES; s++) begin
      int target;
      pa_t addr;
      target = s == 0 ? 1 + round % (NODES - 1) : (round % 4 == 3 ? (s % (NODES - 1)) + 1 : 0);
      addr = tb_uc_addr(target, s, round % 4);
      for (int w = 0; w < 4; w++)
        void'(uc_op(s, SL_UC_WR, addr, w == 0 ? 8'hFF : 8'(pick.range(1, 255)), pick.next()));
      reads[s][target].push_back(uc_op(s, SL_UC_RD, addr, 8'(pick.range(1, 255))));
      reads_issued++;
    end
  tb_note($sformatf("%0d UcWr and %0d UcRd queued", 4 * reads_issued, reads_issued));

  // Report progress while the sources drain
  for (int waited = 0; !all_idle(); waited++) begin
    if (waited % 5000 == 0)
      tb_note($sformatf("%0d uncached operations performed, %0d reads checked",
                        model.uc_performed_count, model.uc_reads_checked));
    if (waited > 400000) tb_fail("slow-target traffic did not drain");
    @(posedge clk);
  end
  drain("slow-target traffic");
  print_uc_counts();
  print_target_use();

  foreach (reads[s, t])
    check_issue_order(reads[s][t], $sformatf("reads of node %0d at node %0d", s, t));
  if (model.uc_reads_checked != reads_issued || model.uc_failed != 0)
    tb_fail($sformatf("%0d of %0d reads checked, %0d failed", model.uc_reads_checked, reads_issued,
                      model.uc_failed));
  if (ucs_target_ops_max[0] < 2)
    tb_fail("node 0 never held operations of two sources at once");
  for (int s = 1; s < NODES; s++)
    require_count($sformatf("node %0d socket out of REQ credit behind the slow target", s),
                  sockets[s].socket_starved[SL_CH_REQ]);
endtask

// ---------------------------------------------------------------------
// Silent node beside coherent traffic from the same socket
// ---------------------------------------------------------------------

task automatic test_ucs_silent_coherent();
  localparam int unsigned TIMEOUT = 800;
  line_addr_t all[$];
  line_addr_t hot[$];
  int credit_before[NODES];
  tb_cop silent[$];
  tb_cop healthy[$];
  tb_cop full[$];
  tb_cop blocked;
  tb_cop read;
  tb_hold hold;
  pa_t first_addr;
  allowed_errors[1] = 1 << int'(ERR_TIMEOUT);
  start_ucs_machine();
  apb_write(1, TB_REG_UC_TIMEOUT, TIMEOUT);
  wait_cycles(200);
  for (int n = 0; n < NODES; n++) begin
    credit_before[n] = sockets[n].tx_credit[SL_CH_REQ];
    tb_note($sformatf("node %0d socket holds %0d REQ credits at rest", n, credit_before[n]));
    if (credit_before[n] > 4)
      tb_fail($sformatf("node %0d socket holds %0d unused REQ credits", n, credit_before[n]));
  end

  // Node 3 never sees the first operation; node 1 also runs coherent traffic
  tb_note("silent node with UC_TIMEOUT set");
  first_addr = tb_uc_addr(3, 1, 0);
  hold = fabric.hold(F_UC_WR, 3, 1, '0, 1);
  for (int i = 0; i < 4; i++) sockets[1].error_ok[line_of(tb_uc_addr(3, 1, i))] = 1;
  traffic_lines(4, 16, all, hot);
  random_traffic(250, all);
  for (int i = 0; i < 4; i++) begin
    silent.push_back(uc_op(1, SL_UC_WR, tb_uc_addr(3, 1, i), 8'hFF, 64'h3100_0000_0000_0000 + i));
    silent.push_back(uc_op(1, i % 2 ? SL_INT_MSG : SL_UC_RD, tb_uc_addr(3, 1, i), 8'(i)));
    healthy.push_back(uc_op(1, SL_UC_WR, tb_uc_addr(2, 1, i), 8'hFF, 64'h2100_0000_0000_0000 + i));
    healthy.push_back(uc_op(1, SL_UC_RD, tb_uc_addr(2, 1, i), 8'hFF));
  end
  wait_held(hold, "first UcWr to node 3");
  foreach (healthy[i]) wait_op(healthy[i], "operation to node 2 beside the silent node");
  foreach (silent[i]) begin
    for (int waited = 0; !silent[i].done; waited++) begin
      if (waited > int'(4 * TIMEOUT) + 2000)
        tb_fail($sformatf("operation %0d to the silent node never completed", i));
      @(posedge clk);
    end
  end

  // Every UcRd failed; the posted ones had a clean Cmp and were dropped
  foreach (silent[i]) begin
    if (silent[i].uc_opcode == SL_UC_RD && !silent[i].failed)
      tb_fail($sformatf("UcRd %0d to the silent node completed without an error", i));
    if (silent[i].uc_opcode != SL_UC_RD && silent[i].failed)
      tb_fail($sformatf("posted %s %0d to the silent node got an error completion",
                        silent[i].uc_opcode.name(), i));
    if (silent[i].uc_opcode != SL_UC_RD) silent[i].failed = 1;
  end
  wait_cycles(100);
  if (count_packets(F_UC_RD, 1, 3, line_of(first_addr)) != 0 ||
      count_packets(F_INT_MSG, 1, 3, line_of(tb_uc_addr(3, 1, 1))) != 0)
    tb_fail("node 1 sent an operation to node 3 while it was silent");
  expect_log(1, ERR_TIMEOUT, first_addr, 1, silent.size(), 32'h11F, 32'h103,
             "operations to the silent node");
  clear_log(1, ERR_TIMEOUT);
  drain("coherent traffic beside the silent node");

  // The late answer ends the silence
  fabric.release_hold(hold);
  wait_packet(F_UC_ACK, 3, 1, line_of(first_addr), "late UcAck");
  wait_cycles(50);
  for (int i = 0; i < 4; i++) sockets[1].error_ok.delete(line_of(tb_uc_addr(3, 1, i)));
  read = uc_op(1, SL_UC_RD, first_addr, 8'hFF);
  wait_op(read, "read after the late answer");
  if (read.failed) tb_fail("a read after the late answer failed");
  tb_note($sformatf("node 3 register 0 reads %h after the late write", read.result));

  // With the timeout off, eight waiting operations hold every REQ credit
  tb_note("silent node with UC_TIMEOUT at 0");
  apb_write(1, TB_REG_UC_TIMEOUT, 0);
  hold = fabric.hold(F_UC_WR, 3, 1, '0, 1);
  for (int i = 0; i < 8; i++)
    full.push_back(uc_op(1, SL_UC_WR, tb_uc_addr(3, 1, i % 4), 8'hFF, 64'h3200_0000_0000_0000 + i));
  wait_held(hold, "UcWr to node 3 with the timeout off");
  foreach (full[i]) wait_op(full[i], "posted write to the held node");
  wait_cycles(200);
  blocked = issue(1, 0, OP_LOAD, tb_line(2, 77));
  wait_cycles(1000);
  tb_note($sformatf("node 1 socket holds %0d REQ credits with eight operations waiting",
                    sockets[1].tx_credit[SL_CH_REQ]));
  if (sockets[1].tx_credit[SL_CH_REQ] != 0)
    tb_fail($sformatf("node 1 socket holds %0d REQ credits with eight uncached operations waiting",
                      sockets[1].tx_credit[SL_CH_REQ]));
  if (blocked.done) tb_fail("a coherent read completed with every REQ credit held");
  fabric.release_hold(hold);
  wait_op(blocked, "coherent read after the release");
  read = uc_op(1, SL_UC_RD, tb_uc_addr(3, 1, 3), 8'hFF);
  wait_op(read, "read behind the released writes");
  if (read.failed || read.result != 64'h3200_0000_0000_0007)
    tb_fail($sformatf("read behind the released writes returned %h (error %0d), expected 3200000000000007",
                      read.result, read.failed));
  drain("silent node");
  wait_cycles(200);

  // Every REQ credit came back
  for (int n = 0; n < NODES; n++)
    if (sockets[n].tx_credit[SL_CH_REQ] != credit_before[n])
      tb_fail($sformatf("node %0d socket holds %0d REQ credits at rest, %0d before the silent node",
                        n, sockets[n].tx_credit[SL_CH_REQ], credit_before[n]));
  expect_no_timeout(1);
  print_uc_counts();
  print_target_use();
  check_stimulus_silent();
endtask

task automatic expect_no_timeout(int n);
  logic [31:0] status;
  read_reg(n, REG_ERR_STATUS, status);
  if (status[int'(ERR_TIMEOUT)])
    tb_fail($sformatf("node %0d logged a timeout with UC_TIMEOUT at 0 (ERR_STATUS %h)", n, status));
endtask

function automatic void check_stimulus_silent();
  require_count("node 1 coherent requests", sockets[1].sent_count(SL_RD_SHARED) +
                sockets[1].sent_count(SL_RD_OWN));
  require_count("node 1 socket out of REQ credit", sockets[1].socket_starved[SL_CH_REQ]);
endfunction

// ---------------------------------------------------------------------
// Interrupt messages among uncached writes to the same destination
// ---------------------------------------------------------------------

function automatic longint unsigned ucs_value(int s, int t, int k);
  return 64'hA5 << 56 | longint'(s) << 48 | longint'(t) << 40 | longint'(k);
endfunction

// At each interrupt, the registers of its source hold exactly the writes
// queued ahead of it
task automatic ucs_interrupt_monitor();
  forever begin
    @(negedge clk);
    if (!ucs_int_on) continue;
    for (int t = 0; t < NODES; t++)
      while (ucs_int_seen(t) < sockets[t].interrupts.size()) begin
        sl_msg_t msg;
        int s;
        int k;
        msg = sockets[t].interrupts[ucs_int_seen(t)];
        s = int'(tb_uc_source(msg.addr));
        k = ucs_taken[s][t];
        ucs_taken[s][t]++;
        if (msg.info != 8'(k))
          tb_fail($sformatf("node %0d took vector %0d from node %0d, expected %0d", t, msg.info, s, k));
        for (int r = 0; r < 3; r++) begin
          pa_t addr;
          longint unsigned expected;
          longint unsigned held;
          addr = tb_uc_addr(t, s, r);
          expected = tb_uc_init(addr);
          for (int j = 0; j <= k; j++) if (j % 3 == r) expected = ucs_value(s, t, j);
          held = sockets[t].uc_regs.exists(addr) ? sockets[t].uc_regs[addr] : tb_uc_init(addr);
          if (held != expected)
            tb_fail($sformatf(
                    "node %0d took interrupt %0d from node %0d with register %0d at %h, the writes ahead of it leave %h",
                    t, k, s, r, held, expected));
        end
        ucs_int_checked++;
      end
  end
endtask

function automatic int ucs_int_seen(int t);
  int count;
  count = 0;
  for (int s = 0; s < NODES; s++) count += ucs_taken[s][t];
  return count;
endfunction

task automatic test_ucs_int_order();
  localparam int MESSAGES = 24;
  tb_cop ops[NODES][NODES][$];
  start_ucs_machine();
  stress_models();
  for (int n = 0; n < NODES; n++) sockets[n].uc_latency = 16;
  foreach (ucs_taken[s, t]) ucs_taken[s][t] = 0;
  ucs_int_checked = 0;
  ucs_int_on = 1;
  fork
    ucs_interrupt_monitor();
  join_none

  // Each source: UcWr k, IntMsg k, and every fourth message a UcRd, to every target
  for (int k = 0; k < MESSAGES; k++)
    for (int s = 0; s < NODES; s++)
      for (int t = 0; t < NODES; t++) begin
        if (s == t) continue;
        ops[s][t].push_back(uc_op(s, SL_UC_WR, tb_uc_addr(t, s, k % 3), 8'hFF, ucs_value(s, t, k)));
        ops[s][t].push_back(uc_op(s, SL_INT_MSG, tb_uc_addr(t, s, 16 + k), 8'(k)));
        if (k % 4 == 3) ops[s][t].push_back(uc_op(s, SL_UC_RD, tb_uc_addr(t, s, k % 3), 8'hFF));
      end
  drain("interrupts among uncached writes");
  wait_cycles(10);
  ucs_int_on = 0;
  print_uc_counts();
  print_target_use();
  // A posted operation completes once queued, so only the reads are in order
  foreach (ops[s, t]) begin
    tb_cop reads[$];
    if (s == t) continue;
    foreach (ops[s][t][i]) if (ops[s][t][i].uc_opcode == SL_UC_RD) reads.push_back(ops[s][t][i]);
    check_issue_order(reads, $sformatf("reads of node %0d at node %0d", s, t));
  end
  foreach (ucs_taken[s, t])
    if (s != t && ucs_taken[s][t] != MESSAGES)
      tb_fail($sformatf("node %0d took %0d interrupts from node %0d, sent %0d", t, ucs_taken[s][t], s,
                        MESSAGES));
  $display("%0d interrupts checked against the registers of their source", ucs_int_checked);
  if (ucs_int_checked != longint'(NODES * (NODES - 1) * MESSAGES))
    tb_fail($sformatf("%0d interrupts checked, %0d sent", ucs_int_checked,
                      NODES * (NODES - 1) * MESSAGES));
  require_count("UcRd checked", model.uc_reads_checked);
endtask

// ---------------------------------------------------------------------
// Uncached error logs and irq_err over APB
// ---------------------------------------------------------------------

// Program one address map range after enable. The range is new and carries
// no traffic until the test uses it, so no lookup sees it half written.
task automatic ucs_program_range(int n, int r, pa_t addr, int home, bit uncached,
                                 logic [31:0] firewall);
  logic [APB_ADDR_W-1:0] base;
  base = REG_AMAP_BASE + APB_ADDR_W'(r * AMAP_STRIDE);
  apb_write(n, base + APB_ADDR_W'(AMAP_REG_BASE), 32'(addr >> 20));
  apb_write(n, base + APB_ADDR_W'(AMAP_REG_LIMIT), 32'(addr >> 20));
  apb_write(n, base + APB_ADDR_W'(AMAP_REG_NODES_LO), 32'(home));
  apb_write(n, base + APB_ADDR_W'(AMAP_REG_NODES_HI), 32'h0);
  apb_write(n, base + APB_ADDR_W'(AMAP_REG_FIREWALL), firewall);
  apb_write(n, base + APB_ADDR_W'(AMAP_REG_CFG),
            32'((1 << AMAP_CFG_VALID_BIT) | (32'(uncached) << AMAP_CFG_UNCACHED_BIT)));
endtask

task automatic test_ucs_error_logs();
  logic [31:0] value;
  pa_t coherent;
  pa_t unmapped;
  pa_t own;
  pa_t fenced;
  pa_t poisoned;
  tb_cop op;
  tb_cop write;
  tb_cop read;
  allowed_errors[1] = (1 << int'(ERR_DECODE)) | (1 << int'(ERR_POISON));
  allowed_errors[2] = (1 << int'(ERR_DECODE)) | (1 << int'(ERR_POISON));
  start_ucs_machine();
  for (int n = 0; n < NODES; n++) apb_write(n, REG_ERR_ENABLE, 32'h7F);

  // UC_TIMEOUT reset value and field width
  tb_note("UC_TIMEOUT register");
  read_reg(1, TB_REG_UC_TIMEOUT, value);
  if (value != 8192) tb_fail($sformatf("UC_TIMEOUT reads %0d after reset, expected 8192", value));
  apb_write(1, TB_REG_UC_TIMEOUT, 32'hFFFF_FFFF);
  read_reg(1, TB_REG_UC_TIMEOUT, value);
  if (value != 32'h7FFF) tb_fail($sformatf("UC_TIMEOUT reads %h after all ones, expected 7fff", value));
  apb_write(1, TB_REG_UC_TIMEOUT, 8192);

  // Refused at the source: wrong kind, no range, homed on this node
  tb_note("DECODE at the source");
  coherent = pa_of(tb_line(2, 300));
  unmapped = TB_UC_BASE + (pa_t'(6) << TB_HOME_SHIFT) + (pa_t'(1) << TB_UC_SOURCE_SHIFT);
  own = tb_uc_addr(1, 1, 2);
  sockets[1].error_ok[line_of(coherent)] = 1;
  sockets[1].error_ok[line_of(unmapped)] = 1;
  sockets[1].error_ok[line_of(own)] = 1;
  op = uc_op(1, SL_UC_WR, coherent, 8'hFF, 64'h1);
  wait_op(op, "UcWr in a coherent range");
  if (!op.failed) tb_fail("a UcWr in a coherent range was not refused");
  expect_log(1, ERR_DECODE, coherent, 0, 1, 32'h1_1F07, 32'h0_0104, "UcWr in a coherent range");
  expect_irq(1, 1, "DECODE at the source");
  op = uc_op(1, SL_UC_RD, unmapped, 8'hFF);
  wait_op(op, "UcRd outside every range");
  if (!op.failed) tb_fail("a UcRd outside every range was not refused");
  expect_log(1, ERR_DECODE, coherent, 0, 2, 32'h1_1F07, 32'h0_0104, "second refusal keeps the first");

  // Clearing the status bit arms the capture and drops irq_err
  apb_write(1, REG_ERR_STATUS, 32'h1 << int'(ERR_DECODE));
  expect_irq(1, 0, "DECODE status cleared");
  op = uc_op(1, SL_UC_RD, own, 8'hFF);
  wait_op(op, "UcRd of this node's own range");
  if (!op.failed) tb_fail("a UcRd of this node's own range was not refused");
  expect_log(1, ERR_DECODE, own, 0, 3, 32'h1_1F03, 32'h0_0103, "UcRd of this node's own range");
  expect_irq(1, 1, "DECODE captured again");
  apb_write(1, REG_ERR_ENABLE, 32'h7F & ~(32'h1 << int'(ERR_DECODE)));
  expect_irq(1, 0, "DECODE masked");
  apb_write(1, REG_ERR_ENABLE, 32'h7F);
  expect_irq(1, 1, "DECODE enabled again");
  clear_log(1, ERR_DECODE);
  expect_irq(1, 0, "DECODE cleared");
  op = uc_op(1, SL_UC_RD, unmapped, 8'hFF);
  wait_op(op, "UcRd outside every range after the clear");
  expect_log(1, ERR_DECODE, unmapped, 0, 1, 32'h1_1F03, 32'h0_0101, "UcRd outside every range");
  clear_log(1, ERR_DECODE);

  // Refused at the target: node 2's firewall of a new range leaves out node 1
  tb_note("DECODE at the target");
  fenced = (pa_t'(3) << 32) + (pa_t'(2) << TB_HOME_SHIFT) + (pa_t'(1) << TB_UC_SOURCE_SHIFT);
  ucs_program_range(1, 8, fenced, 2, 1, 32'hF);
  ucs_program_range(2, 8, fenced, 2, 1, 32'hF & ~32'h2);
  sockets[1].error_ok[line_of(fenced)] = 1;
  read = uc_op(1, SL_UC_RD, fenced, 8'hFF);
  write = uc_op(1, SL_UC_WR, fenced + 64, 8'hFF, 64'h2);
  op = uc_op(1, SL_UC_RD, tb_uc_addr(2, 1, 5), 8'hFF);

  // Mark the posted write failed as soon as it has its Cmp, before the read
  // behind it can be performed at node 2. Its line is not in error_ok, so an
  // error flag on that Cmp fails in the socket model.
  wait_op(write, "UcWr refused by the target");
  write.failed = 1;
  wait_op(read, "UcRd refused by the target");
  wait_op(op, "UcRd of node 2 after two refusals");
  if (!read.failed) tb_fail("a UcRd refused by the target completed without an error");
  if (op.failed) tb_fail("a UcRd after the refusals failed");
  expect_packet(F_UC_ERR, 2, 1, line_of(fenced), "UcErr for the UcRd");
  expect_log(2, ERR_DECODE, fenced, 0, 2, 32'h1_1F07, 32'h1_0102, "refused by the target's firewall");
  expect_irq(2, 1, "DECODE at the target");
  read_reg(1, REG_ERR_STATUS, value);
  if (value[int'(ERR_DECODE)]) tb_fail("the source logged DECODE for a refusal at the target");
  clear_log(2, ERR_DECODE);
  expect_irq(2, 0, "target DECODE cleared");

  // A poisoned UcWr and the UcRd of its register, logged where each beat arrives
  tb_note("POISON on the uncached path");
  poisoned = tb_uc_addr(2, 1, 6);
  write = uc_op(1, SL_UC_WR, poisoned, 8'hFF, 64'h6666_0000_0000_0006, 1);
  read = uc_op(1, SL_UC_RD, poisoned, 8'hFF);
  wait_op(read, "read of the poisoned register");
  if (read.failed) tb_fail("the read of the poisoned register got an error");
  wait_cycles(50);
  expect_log(1, ERR_POISON, poisoned, 0, 2, 32'h1, 32'h0, "poisoned UcWr and UcData at the source");
  expect_log(2, ERR_POISON, poisoned, 0, 2, 32'h1, 32'h1, "poisoned UcWr and UcRd at the target");
  expect_irq(1, 1, "POISON at the source");
  expect_irq(2, 1, "POISON at the target");
  clear_log(1, ERR_POISON);
  clear_log(2, ERR_POISON);
  expect_irq(1, 0, "POISON cleared at the source");
  expect_irq(2, 0, "POISON cleared at the target");
  drain("uncached error logs");
  print_uc_counts();
endtask
