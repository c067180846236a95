// Uncached, interrupt, poison and RAS tests

// Uncached timeout register and the UcErr packet, from "Interface"
localparam logic [APB_ADDR_W-1:0] TB_REG_UC_TIMEOUT = 12'h028;
localparam int unsigned TB_F_UC_ERR = 25;

// Uncached requests in flight per source and destination, seen at the ports
bit uc_in_flight[NODES][MAX_NODES];
int uc_next_seq[NODES][FAB_PORTS];
longint unsigned uc_requests_seen;

// Each source sends an uncached operation to a destination only after the
// previous one to it has been answered. A replayed flit repeats an old
// sequence number, so only the first send of a flit counts.
task automatic uc_port_monitor();
  forever begin
    @(posedge clk);
    if (!rst_n) begin
      foreach (uc_in_flight[n, d]) uc_in_flight[n][d] = 0;
      foreach (uc_next_seq[n, p]) uc_next_seq[n][p] = 0;
      continue;
    end

    // Requests leaving a source
    for (int n = 0; n < NODES; n++) begin
      for (int p = 0; p < FAB_PORTS; p++) begin
        fab_flit_t flit;
        bit fresh;
        int dst;
        if (fab_tx_valid[n][p] !== 1'b1) continue;
        flit = fab_tx_flit[n][p];
        if (flit.sb.ftype == FT_IDLE) continue;
        fresh = int'(flit.sb.seq) == uc_next_seq[n][p];
        if (fresh) uc_next_seq[n][p] = (uc_next_seq[n][p] + 1) % 256;
        if (!fresh || !(flit.sb.ftype inside {FT_CTRL, FT_DHEAD}) ||
            !(flit.sb.hdr.opcode inside {F_UC_RD, F_UC_WR, F_INT_MSG}))
          continue;
        dst = int'(flit.sb.hdr.dst);
        if (uc_in_flight[n][dst])
          tb_fail($sformatf(
                  "node %0d sends %s at %h to node %0d before its previous operation there was answered",
                  n,
                  flit.sb.hdr.opcode.name(),
                  flit.sb.hdr.addr,
                  dst
                  ));
        uc_in_flight[n][dst] = 1;
        uc_requests_seen++;
      end
    end

    // Answers reaching a source with a good CRC
    for (int n = 0; n < NODES; n++) begin
      for (int p = 0; p < FAB_PORTS; p++) begin
        fab_flit_t flit;
        if (fab_rx_valid[n][p] !== 1'b1) continue;
        flit = fab_rx_flit[n][p];
        if (!(flit.sb.ftype inside {FT_CTRL, FT_DHEAD}) || tb_flit_crc(flit) != flit.sb.crc)
          continue;
        if (flit.sb.hdr.opcode inside {F_UC_DATA, F_UC_ACK} ||
            int'(flit.sb.hdr.opcode) == TB_F_UC_ERR)
          uc_in_flight[n][int'(flit.sb.hdr.src)] = 0;
      end
    end
  end
endtask

task automatic start_uc_machine(route_e route);
  uc_ranges = 1;
  start_machine(route);
  fork
    uc_port_monitor();
  join_none
endtask

function automatic tb_cop uc_op(int source, sl_op_e opcode, pa_t addr, logic [7:0] info,
                                longint unsigned data = 0, bit poison = 0);
  return sockets[source].push_uc(opcode, addr, info, data, poison);
endfunction

// Wait until the operation a source has just queued for a target is sent
// and answered at the source's fabric port, and then for the answer to pass
// the receive pipeline, so that no operation to that target is left ahead of
// the next one
task automatic wait_uc_answered(int source, int target, string what);
  for (int waited = 0; !uc_in_flight[source][target]; waited++) begin
    if (waited > watchdog_limit)
      tb_fail($sformatf("%s: node %0d sent nothing to node %0d", what, source, target));
    @(posedge clk);
  end
  for (int waited = 0; uc_in_flight[source][target]; waited++) begin
    if (waited > watchdog_limit)
      tb_fail($sformatf("%s: node %0d got no answer from node %0d", what, source, target));
    @(posedge clk);
  end
  wait_cycles(16);
endtask

function automatic void print_uc_counts();
  for (int n = 0; n < NODES; n++)
  $display(
      "node %0d: %0d uncached operations sent, %0d performed as target, %0d interrupts taken, %0d Defers of posted operations",
      n,
      sockets[n].uc_sent,
      sockets[n].uc_performed,
      sockets[n].interrupts.size(),
      sockets[n].uc_posted_defers
  );
  $display("%0d uncached operations performed in socket order, %0d reads checked, %0d failed",
           model.uc_performed_count, model.uc_reads_checked, model.uc_failed);
endfunction

// ---------------------------------------------------------------------
// Uncached write and read
// ---------------------------------------------------------------------

task automatic test_uc_write_read();
  pa_t reg_a;
  pa_t reg_b;
  tb_cop write;
  tb_cop read;
  tb_cop parallel[$];
  tb_hold hold;
  start_uc_machine(ROUTE_BOTH);

  // Write a whole word, then read it back
  reg_a = tb_uc_addr(2, 1, 5);
  write = uc_op(1, SL_UC_WR, reg_a, 8'hFF, 64'h0123_4567_89AB_CDEF);
  read  = uc_op(1, SL_UC_RD, reg_a, 8'hFF);
  wait_op(read, "read after write");
  if (!write.done || write.done_at > read.done_at)
    tb_fail("the posted write did not complete before the read behind it");
  if (read.result != 64'h0123_4567_89AB_CDEF)
    tb_fail($sformatf("read after write returned %h, written 0123456789abcdef", read.result));
  tb_note($sformatf("node 1 read %h back from node 2", read.result));

  // Partial writes merge into the register
  write = uc_op(1, SL_UC_WR, reg_a, 8'h0F, 64'hFFFF_FFFF_7654_3210);
  write = uc_op(1, SL_UC_WR, reg_a, 8'h30, 64'h0000_5A5A_0000_0000);
  read  = uc_op(1, SL_UC_RD, reg_a, 8'hFF);
  wait_op(read, "read after partial writes");
  if (read.result != 64'h0123_5A5A_7654_3210)
    tb_fail($sformatf(
            "read after partial writes returned %h, expected 01235a5a76543210", read.result));

  // Every ordered pair of nodes, one register each
  for (int s = 0; s < NODES; s++)
    for (int t = 0; t < NODES; t++) begin
      if (s == t) continue;
      void'(uc_op(s, SL_UC_WR, tb_uc_addr(t, s, 9), 8'hFF, 64'hA000_0000_0000_0000 | (s << 8) | t));
      parallel.push_back(uc_op(s, SL_UC_RD, tb_uc_addr(t, s, 9), 8'hFF));
    end
  foreach (parallel[i]) wait_op(parallel[i], "read after write of every pair");

  // A read to node 2 whose answer is held back does not stop node 3
  parallel.delete();
  hold  = fabric.hold(F_UC_DATA, 1, 1, '0, 1);
  reg_b = tb_uc_addr(3, 1, 6);
  read  = uc_op(1, SL_UC_RD, reg_a, 8'hFF);
  wait_held(hold, "UcData from node 2");
  parallel.push_back(uc_op(1, SL_UC_WR, reg_b, 8'hFF, 64'h1111_2222_3333_4444));
  parallel.push_back(uc_op(1, SL_UC_RD, reg_b, 8'hFF));
  foreach (parallel[i]) wait_op(parallel[i], "operations to node 3 beside a held read");
  if (read.done) tb_fail("the read to node 2 completed while its UcData was held");
  fabric.release_hold(hold);
  wait_op(read, "read to node 2 after the release");
  drain("uncached write and read");
  print_uc_counts();
endtask

// ---------------------------------------------------------------------
// Interrupt messages
// ---------------------------------------------------------------------

task automatic test_int_msg();
  int taken[NODES][NODES];
  start_uc_machine(ROUTE_BOTH);

  // Every ordered pair, two rounds, all sources at once
  for (int round = 0; round < 2; round++) begin
    for (int s = 0; s < NODES; s++)
    for (int t = 0; t < NODES; t++)
    if (s != t)
      void'(uc_op(s, SL_INT_MSG, tb_uc_addr(t, s, 64 + round), 8'(32 * round + 4 * s + t)));
    drain($sformatf("interrupt round %0d", round));
    tb_note($sformatf("interrupt round %0d delivered", round));
  end

  // Each target took each source's vectors once, in order
  foreach (taken[s, t]) taken[s][t] = 0;
  for (int t = 0; t < NODES; t++)
    foreach (sockets[t].interrupts[i]) begin
      sl_msg_t msg;
      int s;
      msg = sockets[t].interrupts[i];
      s   = int'(tb_uc_source(msg.addr));
      if (msg.info != 8'(32 * taken[s][t] + 4 * s + t))
        tb_fail($sformatf(
                "node %0d took vector %0d from node %0d, expected %0d",
                t,
                msg.info,
                s,
                32 * taken[s][t] + 4 * s + t
                ));
      taken[s][t]++;
    end
  foreach (taken[s, t])
    if (s != t && taken[s][t] != 2)
      tb_fail($sformatf("node %0d took %0d interrupts from node %0d, sent 2", t, taken[s][t], s));
  print_uc_counts();
endtask

// ---------------------------------------------------------------------
// Random uncached traffic
// ---------------------------------------------------------------------

task automatic test_uc_random();
  line_addr_t all[$];
  line_addr_t hot[$];
  tb_rng pick;
  line_addr_t first_line[NODES];
  bit first_from_fabric[NODES];
  longint unsigned pairs[NODES][NODES];
  start_uc_machine(ROUTE_BOTH);
  stress_models();
  for (int n = 0; n < NODES; n++) begin
    sockets[n].uc_window = 8;
    allowed_errors[n][int'(ERR_POISON)] = 1;
  end

  // Coherent traffic beside the uncached operations
  traffic_lines(4, 20, all, hot);
  random_traffic(300, all);

  pick = new(seed + 7);
  foreach (pairs[s, t]) pairs[s][t] = 0;
  for (int n = 0; n < NODES; n++)
    for (int i = 0; i < 160; i++) begin
      int target;
      int kind;
      logic [7:0] enables;
      pa_t addr;
      target = (n + 1 + int'(pick.below(NODES - 1))) % NODES;
      kind = int'(pick.below(10));
      addr = tb_uc_addr(target, n, pick.below(4));
      enables = 8'(pick.range(1, 255));
      pairs[n][target]++;
      if (kind < 4) void'(uc_op(n, SL_UC_WR, addr, enables, pick.next(), pick.chance(5)));
      else if (kind < 8) void'(uc_op(n, SL_UC_RD, addr, enables));
      else void'(uc_op(n, SL_INT_MSG, addr, 8'(pick.below(256))));
    end
  drain("random uncached traffic");
  final_sweep(hot);
  print_uc_counts();
  foreach (pairs[s, t])
    if (s != t && pairs[s][t] == 0)
      tb_fail($sformatf("no uncached operation from node %0d to node %0d", s, t));
  require_count("uncached reads checked", model.uc_reads_checked);
  require_count("uncached requests seen at the fabric ports", uc_requests_seen);
  check_poison_log(first_line, first_from_fabric, 0);
endtask

// ---------------------------------------------------------------------
// Uncached timeout and refusals
// ---------------------------------------------------------------------

// Error log of one class: status, address, count and detail under a mask
task automatic expect_log(int n, err_class_e class_id, pa_t addr, bit whole_addr, int count,
                          logic [31:0] detail_mask, logic [31:0] detail, string what);
  logic [PA_W-1:0] logged;
  logic [31:0] logged_count;
  logic [31:0] logged_detail;
  logic [31:0] status;
  read_reg(n, REG_ERR_STATUS, status);
  read_err_log(n, class_id, logged, logged_count, logged_detail);
  tb_note($sformatf(
          "%s: node %0d %s status %h address %h count %0d detail %h",
          what,
          n,
          class_id.name(),
          status,
          logged,
          logged_count,
          logged_detail
          ));
  if (!status[int'(class_id)])
    tb_fail($sformatf("%s: node %0d ERR_STATUS %h without %s", what, n, status, class_id.name()));
  if (int'(logged_count) != count)
    tb_fail($sformatf(
            "%s: node %0d %s count %0d, expected %0d", what, n, class_id.name(), logged_count, count
            ));
  if (whole_addr ? logged != addr : line_of(logged) != line_of(addr))
    tb_fail($sformatf(
            "%s: node %0d %s address %h, expected %h", what, n, class_id.name(), logged, addr));
  if ((logged_detail & detail_mask) != detail)
    tb_fail($sformatf(
            "%s: node %0d %s detail %h, expected %h under mask %h",
            what,
            n,
            class_id.name(),
            logged_detail,
            detail,
            detail_mask
            ));
endtask

// Clear a class's status bit and its count
task automatic clear_log(int n, err_class_e class_id);
  logic [31:0] count;
  logic [APB_ADDR_W-1:0] count_reg;
  count_reg = REG_ERR_LOG_BASE + APB_ADDR_W'(int'(class_id) * ERR_LOG_STRIDE + ERR_LOG_COUNT);
  apb_write(n, REG_ERR_STATUS, 32'h1 << int'(class_id));
  apb_write(n, count_reg, 32'h0);
  read_reg(n, count_reg, count);
  if (count != 0)
    tb_fail($sformatf("node %0d %s count reads %0d after a write", n, class_id.name(), count));
endtask

task automatic test_uc_timeout();
  localparam int unsigned TIMEOUT = 600;
  pa_t silent_reg;
  pa_t other_reg;
  pa_t refused;
  tb_cop write;
  tb_cop read;
  tb_cop late[$];
  tb_cop other;
  tb_hold hold;
  int waited;
  allowed_errors[1] = (1 << int'(ERR_TIMEOUT)) | (1 << int'(ERR_DECODE));
  allowed_errors[2] = 1 << int'(ERR_DECODE);
  start_uc_machine(ROUTE_BOTH);
  apb_write(1, TB_REG_UC_TIMEOUT, TIMEOUT);

  // A write that node 2 performs
  silent_reg = tb_uc_addr(2, 1, 3);
  write = uc_op(1, SL_UC_WR, silent_reg, 8'hFF, 64'hDEAD_BEEF_0000_0001);
  wait_uc_answered(1, 2, "write before the timeout");

  // Node 2 never sees the read, which times out with poisoned data
  hold = fabric.hold(F_UC_RD, 2, 1, '0, 1);
  sockets[1].error_ok[line_of(silent_reg)] = 1;
  read = uc_op(1, SL_UC_RD, silent_reg, 8'hFF);
  wait_held(hold, "UcRd to node 2");
  for (waited = 0; !read.done; waited++) begin
    if (waited > int'(TIMEOUT) + 2000) tb_fail("the read to a silent node never timed out");
    @(posedge clk);
  end
  if (!read.failed) tb_fail("the read to a silent node completed without an error");
  begin
    int took;
    took = int'(read.done_at - read.request_at) - 1;
    tb_note($sformatf("timed-out read completed %0d cycles after its request flit", took));
    if (took < int'(TIMEOUT) || took > int'(TIMEOUT) + 64)
      tb_fail($sformatf(
              "timed-out read completed after %0d cycles, expected %0d to %0d",
              took,
              TIMEOUT,
              TIMEOUT + 64
              ));
  end
  expect_log(1, ERR_TIMEOUT, silent_reg, 1, 1, 32'h11F, 32'h102, "read to a silent node");

  // Node 2 is silent: later operations to it complete at once as timed out
  late.push_back(uc_op(1, SL_INT_MSG, silent_reg, 8'd77));
  late.push_back(uc_op(1, SL_UC_RD, silent_reg, 8'hFF));
  late.push_back(uc_op(1, SL_UC_RD, silent_reg, 8'h0F));
  other = uc_op(1, SL_UC_RD, tb_uc_addr(3, 1, 3), 8'hFF);
  foreach (late[i]) wait_op(late[i], "operation to a silent node");
  wait_op(other, "read to node 3 while node 2 is silent");
  for (int i = 1; i < late.size(); i++)
    if (!late[i].failed || late[i].done_at - late[i].request_at > int'(TIMEOUT) / 2)
      tb_fail("a read to a silent node was not completed at once with an error");

  // A posted message to a silent node is dropped
  late[0].failed = 1;
  wait_cycles(100);
  if (count_packets(
          F_UC_RD, 1, 2, line_of(silent_reg)
      ) != 1 || count_packets(
          F_INT_MSG, 1, 2, line_of(silent_reg)
      ) != 0)
    tb_fail("node 1 sent an operation to node 2 while it was silent");
  expect_log(1, ERR_TIMEOUT, silent_reg, 1, 4, 32'h11F, 32'h102, "operations to a silent node");
  clear_log(1, ERR_TIMEOUT);

  // The late answer ends the silence and is dropped
  fabric.release_hold(hold);
  wait_packet(F_UC_DATA, 2, 1, line_of(silent_reg), "late UcData");
  wait_cycles(50);
  sockets[1].error_ok.delete(line_of(silent_reg));
  write = uc_op(1, SL_UC_WR, silent_reg, 8'hF0, 64'h5555_6666_0000_0000);
  read  = uc_op(1, SL_UC_RD, silent_reg, 8'hFF);
  wait_op(read, "read after the late answer");
  if (read.failed || read.result != 64'h5555_6666_0000_0001)
    tb_fail($sformatf(
            "read after the late answer returned %h (error %0d), expected 5555666600000001",
            read.result,
            read.failed
            ));

  // Refused at the source: a UcRd in a coherent range
  refused = pa_of(tb_line(2, 90));
  sockets[1].error_ok[line_of(refused)] = 1;
  read = uc_op(1, SL_UC_RD, refused, 8'hFF);
  wait_op(read, "UcRd in a coherent range");
  if (!read.failed) tb_fail("a UcRd in a coherent range was not refused");
  expect_log(1, ERR_DECODE, refused, 0, 1, 32'h1_1F07, 32'h0_0104, "UcRd in a coherent range");
  drain("uncached timeout");
  print_uc_counts();
endtask

// ---------------------------------------------------------------------
// Poison end to end
// ---------------------------------------------------------------------

// Wait until the home socket has applied one more controller writeback of a line
task automatic wait_home_write(int home, line_addr_t line, int previous, string what);
  for (int waited = 0;; waited++) begin
    if (sockets[home].ctrl_writebacks.exists(
            line
        ) && sockets[home].ctrl_writebacks[line] > previous &&
            !sockets[home].ctrl_request_open.exists(
            line
        ))
      break;
    if (waited > watchdog_limit) tb_fail($sformatf("%s: home never wrote line %h", what, line));
    @(posedge clk);
  end
endtask

function automatic int home_writes(int home, line_addr_t line);
  return sockets[home].ctrl_writebacks.exists(line) ? sockets[home].ctrl_writebacks[line] : 0;
endfunction

function automatic void expect_memory_poison(int home, line_addr_t line, tb_poison_t poison,
                                             string what);
  tb_sline entry;
  entry = sockets[home].get_line(line);
  tb_note($sformatf("%s: home memory of line %h poison %b", what, line, entry.memory_poison));
  if (entry.memory_poison != poison)
    tb_fail($sformatf(
            "%s: home memory of line %h holds poison %b, expected %b",
            what,
            line,
            entry.memory_poison,
            poison
            ));
endfunction

function automatic void expect_copy_poison(int n, line_addr_t line, tb_poison_t poison,
                                           string what);
  tb_sline entry;
  entry = sockets[n].get_line(line);
  if (entry.data_poison != poison)
    tb_fail($sformatf(
            "%s: node %0d holds line %h with poison %b, expected %b",
            what,
            n,
            line,
            entry.data_poison,
            poison
            ));
endfunction

task automatic test_poison_e2e();
  line_addr_t written;
  line_addr_t memory_line;
  line_addr_t shared;
  line_addr_t owned;
  int writes_before;
  line_addr_t first_line[NODES];
  bit first_from_fabric[NODES];
  tb_cop store;
  start_machine(ROUTE_BOTH);
  for (int n = 0; n < NODES; n++) allowed_errors[n][int'(ERR_POISON)] = 1;

  // Poisoned socket write reaches home memory through PutM and WbMtoI
  written = tb_line(0, 140);
  store = issue(1, 0, OP_STORE, written);
  store.poison = 2'b01;
  wait_op(store, "poisoned store");
  run_op(1, 0, OP_EVICT, written, "writeback of the poisoned line");
  wait_packet(F_PUTM, 1, 0, written, "writeback of the poisoned line");
  wait_home_write(0, written, 0, "writeback of the poisoned line");
  drain("poisoned writeback");
  expect_poison(F_PUTM, 1, 0, written, 2'b01, "writeback of the poisoned line");
  expect_memory_poison(0, written, 2'b01, "poisoned writeback");

  // Poisoned memory reaches a remote reader's socket
  memory_line = tb_line(0, 141);
  sockets[0].poison_line(memory_line, 2'b10);
  run_op(2, 0, OP_LOAD, memory_line, "read of poisoned memory");
  expect_poison(F_DATA_S, 0, 2, memory_line, 2'b10, "read of poisoned memory");
  expect_copy_poison(2, memory_line, 2'b10, "read of poisoned memory");

  // Three-hop read: the owner's poisoned data goes to the reader and home
  shared = tb_line(0, 142);
  store = issue(3, 0, OP_STORE, shared);
  store.poison = 2'b11;
  wait_op(store, "poisoned store at the owner");
  writes_before = home_writes(0, shared);
  run_op(2, 1, OP_LOAD, shared, "three-hop read of poisoned data");
  expect_poison(F_DATA_S, 3, 2, shared, 2'b11, "three-hop read of poisoned data");
  expect_poison(F_HOME_DATA, 3, 0, shared, 2'b11, "three-hop read of poisoned data");
  expect_copy_poison(2, shared, 2'b11, "three-hop read of poisoned data");
  wait_home_write(0, shared, writes_before, "home data of the three-hop read");
  drain("three-hop read");
  expect_memory_poison(0, shared, 2'b11, "home data of the three-hop read");

  // Three-hop write: the owner's poisoned data goes to the new owner
  owned = tb_line(0, 143);
  store = issue(3, 0, OP_STORE, owned);
  store.poison = 2'b10;
  wait_op(store, "poisoned store before the three-hop write");
  run_op(1, 1, OP_STORE, owned, "three-hop write over poisoned data");
  expect_poison(F_DATA_M, 3, 1, owned, 2'b10, "three-hop write over poisoned data");

  // Reads from home memory after the poison arrived there
  run_op(1, 2, OP_LOAD, written, "read of the written-back line");
  expect_copy_poison(1, written, 2'b01, "read of the written-back line");
  run_op(0, 2, OP_LOAD, memory_line, "local read of poisoned memory");
  drain("poison end to end");
  $display("%0d loads and grants returned poisoned data", model.poisoned_seen);

  // First poisoned line logged at each node
  first_line = '{written, written, memory_line, shared};
  first_from_fabric = '{1, 0, 1, 0};
  check_poison_log(first_line, first_from_fabric, 1);
endtask

// ---------------------------------------------------------------------
// CompAck behind write data
// ---------------------------------------------------------------------

task automatic compack_round(int hold, int ops, string what);
  line_addr_t home_lines[$];
  line_addr_t remote_lines[$];
  longint unsigned acks_before;
  acks_before = sockets[0].received_count(SL_COMP_ACK);
  for (int i = 0; i < 24; i++) home_lines.push_back(tb_line(0, 160 + i));
  for (int h = 1; h < NODES; h++)
    for (int i = 0; i < 8; i++) remote_lines.push_back(tb_line(h, 160 + i));
  sockets[0].wr_hold_cycles = hold;
  sockets[0].random_lines = remote_lines;
  sockets[0].store_pct = 70;
  sockets[0].evict_pct = 10;
  sockets[0].writeback_pct = 90;
  sockets[0].random_ops_left = ops;
  sockets[0].random_on = 1;
  for (int n = 1; n < NODES; n++) begin
    sockets[n].random_lines = home_lines;
    sockets[n].random_ops_left = ops;
    sockets[n].random_on = 1;
  end
  drain(what);
  $display(
      "%s: node 0 sent %0d WbMtoI, %0d completions passed held write beats, %0d CompAcks received",
      what, sockets[0].sent_count(SL_WB_MTOI), sockets[0].cmp_passed_wr, sockets[0].received_count(
      SL_COMP_ACK) - acks_before);
  require_count($sformatf("%s: CompAcks from node 0's controller", what), sockets[0].received_count(
                SL_COMP_ACK) - acks_before);
endtask

task automatic test_compack_hold();
  start_machine(ROUTE_BOTH);
  for (int n = 0; n < NODES; n++) begin
    sockets[n].mem_latency = 10;
    sockets[n].defer_pct   = 30;
  end

  // Write beats held behind their messages, completions passing them
  compack_round(24, 400, "write beats held");
  require_count("completions sent past held write beats", sockets[0].cmp_passed_wr);

  // Write beats at once, completions right behind them
  compack_round(0, 400, "write beats at once");
  require_count("writebacks from node 0", sockets[0].sent_count(SL_WB_MTOI));
endtask

// ---------------------------------------------------------------------
// Error logs, counters and irq_err over APB
// ---------------------------------------------------------------------

function automatic logic [APB_ADDR_W-1:0] event_reg(event_e event_id);
  return REG_EVENT_BASE + APB_ADDR_W'(int'(event_id) * EVENT_STRIDE);
endfunction

// Read every node's counters against the counts from the switch log
task automatic check_events(int reads[NODES], int home_requests[NODES], int evictions[NODES],
                            int replays[NODES], string what);
  for (int n = 0; n < NODES; n++) begin
    logic [31:0] count[4];
    int expected[4];
    expected = '{reads[n], home_requests[n], evictions[n], replays[n]};
    for (int e = 0; e < 4; e++) read_reg(n, event_reg(event_e'(e)), count[e]);
    $display("%s: node %0d EVENT %0d %0d %0d %0d, expected %0d %0d %0d %0d", what, n, count[0],
             count[1], count[2], count[3], expected[0], expected[1], expected[2], expected[3]);
    for (int e = 0; e < 4; e++) begin
      if (int'(count[e]) != expected[e])
        tb_fail($sformatf(
                "%s: node %0d EVENT[%0d] %0d, expected %0d", what, n, e, count[e], expected[e]));

      // Any write clears the counter
      apb_write(n, event_reg(event_e'(e)), 32'hFFFF_FFFF);
      read_reg(n, event_reg(event_e'(e)), count[e]);
      if (count[e] != 0)
        tb_fail($sformatf("%s: node %0d EVENT[%0d] reads %0d after a write", what, n, e, count[e]));
    end
  end
endtask

function automatic int packets_between(int first, fab_op_e opcode, int src, int dst);
  int count;
  count = 0;
  for (int i = first; i < fabric.log.size(); i++)
  if (fabric.log[i].hdr.opcode == opcode && (src < 0 || int'(fabric.log[i].hdr.src) == src) &&
        (dst < 0 || int'(fabric.log[i].hdr.dst) == dst))
    count++;
  return count;
endfunction

task automatic expect_irq(int n, bit level, string what);
  wait_cycles(4);
  if (irq_err[n] !== level)
    tb_fail($sformatf("%s: node %0d irq_err is %b, expected %b", what, n, irq_err[n], level));
endtask

task automatic test_ras_apb();
  int reads[NODES];
  int home_requests[NODES];
  int evictions[NODES];
  int replays[NODES];
  int first;
  line_addr_t line;
  line_addr_t victims[$];
  pa_t addr;
  tb_cop read;
  tb_hold hold;
  logic [31:0] status;
  logic [31:0] link;
  allowed_errors[0] = (1 << int'(ERR_DIR_CE)) | (1 << int'(ERR_DIR_UE)) | (1 << int'(ERR_POISON));
  allowed_errors[1] = (1 << int'(ERR_DIR_CE)) | (1 << int'(ERR_DIR_UE)) | (1 << int'(ERR_POISON)) |
      (1 << int'(ERR_DECODE));
  allowed_errors[2] = (1 << int'(ERR_POISON)) | (1 << int'(ERR_LINK_CRC));
  allowed_errors[3] = (1 << int'(ERR_POISON)) | (1 << int'(ERR_TIMEOUT)) |
      (1 << int'(ERR_LINK_FATAL)) | (1 << int'(ERR_LINK_CRC));
  start_uc_machine(ROUTE_BOTH);
  fabric.strict = 0;
  for (int n = 0; n < NODES; n++) begin
    apb_write(n, REG_ERR_ENABLE, 32'h7F);
    reads[n] = 0;
    home_requests[n] = 0;
    evictions[n] = 0;
    replays[n] = 0;
  end

  // Counters: reads from two nodes, then a full export directory set
  tb_note("event counters");
  first = fabric.log.size();
  for (int i = 0; i < 6; i++) void'(issue(1, i % 4, OP_LOAD, tb_line(0, 200 + i)));
  for (int i = 0; i < 3; i++) void'(issue(2, i % 4, OP_LOAD, tb_line(0, 210 + i)));
  drain("reads for the counters");
  reads[1] = packets_between(first, F_RD_SHARED, 1, -1);
  reads[2] = packets_between(first, F_RD_SHARED, 2, -1);
  home_requests[0] = packets_between(first, F_RD_SHARED, -1, 0);
  check_events(reads, home_requests, evictions, replays, "reads");
  first = fabric.log.size();
  for (int i = 0; i <= 16; i++) begin
    line = tb_line(0, 220 + i * int'(EXD_SETS));
    victims.push_back(line);
    run_op(1 + i % 3, i % 4, OP_LOAD, line, "read into one export directory set");
  end
  drain("full export directory set");
  reads = '{0, 0, 0, 0};
  for (int n = 1; n < NODES; n++) reads[n] = packets_between(first, F_RD_SHARED, n, -1);
  home_requests[0] = packets_between(first, F_RD_SHARED, -1, 0);
  evictions[0] = 0;
  foreach (victims[i])
    for (int k = first; k < fabric.log.size(); k++)
      if (line_of(
              fabric.log[k].hdr.addr
          ) == victims[i] && fabric.log[k].hdr.to_home && int'(fabric.log[k].hdr.src) == 0 &&
              fabric.log[k].hdr.opcode inside {F_INV, F_FWD_RD_OWN}) begin
        evictions[0]++;
        break;
      end
  if (evictions[0] != 1)
    tb_fail($sformatf("17 lines in one 16-way set gave %0d back-invalidated lines", evictions[0]));
  check_events(reads, home_requests, evictions, replays, "export directory eviction");
  evictions[0] = 0;

  // Correctable errors in both directories
  tb_note("correctable errors");
  line = tb_line(0, 240);
  arm_injection(0, INJECT_EXD_BIT, 0);
  run_op(1, 0, OP_LOAD, line, "read that allocates the injected export way");
  check_injected(0, "export directory injection");
  run_op(2, 0, OP_LOAD, line, "read that finds the export error");
  expect_log(0, ERR_DIR_CE, pa_of(line), 1, 1, 32'hFFFF, int'(line) % int'(EXD_SETS),
             "export directory CE");
  line = tb_line(0, 241);
  arm_injection(1, INJECT_RLD_BIT, 0);
  run_op(1, 0, OP_LOAD, line, "read that allocates the injected remote-line way");
  check_injected(1, "remote-line directory injection");
  run_op(3, 0, OP_STORE, line, "write that invalidates node 1");
  expect_log(1, ERR_DIR_CE, pa_of(line), 1, 1, 32'hFFFF, int'(line) % int'(RLD_SETS),
             "remote-line directory CE");

  // Raised, masked, raised again and cleared
  expect_irq(0, 1, "export directory CE");
  apb_write(0, REG_ERR_ENABLE, 32'h7F & ~(32'h1 << int'(ERR_DIR_CE)));
  expect_irq(0, 0, "CE masked");
  apb_write(0, REG_ERR_ENABLE, 32'h7F);
  expect_irq(0, 1, "CE enabled again");
  clear_log(0, ERR_DIR_CE);
  expect_irq(0, 0, "CE cleared");
  expect_irq(1, 1, "remote-line directory CE");
  clear_log(1, ERR_DIR_CE);
  expect_irq(1, 0, "CE cleared");

  // Uncorrectable errors log the set alone
  tb_note("uncorrectable errors");
  for (int n = 1; n < NODES; n++) sockets[n].error_ok[tb_line(0, 242)] = 1;
  arm_injection(0, INJECT_EXD_BIT, 1);
  run_op(1, 1, OP_LOAD, tb_line(0, 242), "read that allocates the dead export way");
  check_injected(0, "double export injection");
  run_op(2, 1, OP_LOAD, tb_line(0, 242), "read of the lost line");
  line = line_addr_t'(int'(tb_line(0, 242)) % int'(EXD_SETS));
  expect_log(0, ERR_DIR_UE, pa_of(line), 1, 1, 32'hFFFF, int'(line), "export directory UE");
  expect_irq(0, 1, "export directory UE");
  clear_log(0, ERR_DIR_UE);
  arm_injection(1, INJECT_RLD_BIT, 1);
  run_op(1, 2, OP_LOAD, tb_line(0, 243), "read that allocates the dead remote-line way");
  check_injected(1, "double remote-line injection");
  run_op(1, 2, OP_STORE, tb_line(0, 243), "store to the lost line");
  line = line_addr_t'(int'(tb_line(0, 243)) % int'(RLD_SETS));
  expect_log(1, ERR_DIR_UE, pa_of(line), 1, 1, 32'hFFFF, int'(line), "remote-line directory UE");
  clear_log(1, ERR_DIR_UE);
  drain("directory errors");
  for (int n = 0; n < NODES; n++) clear_log(n, ERR_POISON);

  // Poisoned memory logged at the home and the reader
  tb_note("poison");
  line = tb_line(0, 250);
  sockets[0].poison_line(line, 2'b01);
  run_op(2, 0, OP_LOAD, line, "read of poisoned memory");
  expect_log(0, ERR_POISON, pa_of(line), 1, 1, 32'h1, 32'h0, "poisoned memory at the home");
  expect_log(2, ERR_POISON, pa_of(line), 1, 1, 32'h1, 32'h1, "poisoned memory at the reader");

  // A second poisoned line counts but does not replace the first address
  sockets[0].poison_line(tb_line(0, 251), 2'b10);
  run_op(2, 1, OP_LOAD, tb_line(0, 251), "second read of poisoned memory");
  expect_log(2, ERR_POISON, pa_of(line), 1, 2, 32'h1, 32'h1, "second poisoned line");

  // Clearing the status arms the capture again
  apb_write(2, REG_ERR_STATUS, 32'h1 << int'(ERR_POISON));
  sockets[0].poison_line(tb_line(0, 252), 2'b11);
  run_op(2, 2, OP_LOAD, tb_line(0, 252), "read after the status was cleared");
  expect_log(2, ERR_POISON, pa_of(tb_line(0, 252)), 1, 3, 32'h1, 32'h1, "capture armed again");
  for (int n = 0; n < 3; n++) clear_log(n, ERR_POISON);

  // A bad CRC on a flit into node 2's port 1
  tb_note("link CRC error");
  fabric.ports[2][1].inject(CORRUPT_IDLE, 0);
  for (int waited = 0; fabric.ports[2][1].corrupted == 0; waited++) begin
    if (waited > 1000) tb_fail("the switch never corrupted the flit for node 2");
    @(posedge clk);
  end
  wait_cycles(100);
  expect_log(2, ERR_LINK_CRC, '0, 1, 1, 32'h3, 32'h1, "bad CRC into port 1");
  expect_irq(2, 1, "link CRC error");
  clear_log(2, ERR_LINK_CRC);

  // Node 3's port 0 fails at its first replay
  tb_note("link failure");
  apb_write(3, REG_LINK_CTRL,
            (32'(LINK_TIMEOUT_RESET) << LINK_TIMEOUT_LSB) | (32'd1 << LINK_LIMIT_LSB));
  up_kind[3][0].push_back(CORRUPT_CTRL);
  up_skip[3][0].push_back(0);
  line = line_on_port(1, 260, 0);
  run_op(3, 0, OP_LOAD, line, "read whose request is corrupted");
  for (int waited = 0; up_corrupted[3][0] == 0; waited++) begin
    if (waited > 2000) tb_fail("node 3's request flit was never corrupted");
    @(posedge clk);
  end
  wait_cycles(200);
  read_reg(3, REG_LINK_STATUS, link);
  if (!link[LINK_STATUS_FAILED_BIT] || link[LINK_STATUS_UP_BIT])
    tb_fail($sformatf("node 3 port 0 not failed after a replay at limit 1 (LINK_STATUS %h)", link));
  expect_log(3, ERR_LINK_FATAL, '0, 1, 1, 32'h3, 32'h2, "replay limit on port 0");
  expect_irq(3, 1, "link failure");
  drain("after the link failure");
  clear_log(3, ERR_LINK_FATAL);

  // Each nak from the switch caused one replay
  for (int n = 0; n < NODES; n++) begin
    logic [31:0] count;
    int naks;
    naks = 0;
    for (int p = 0; p < FAB_PORTS; p++) naks += int'(fabric.ports[n][p].naks_sent);
    read_reg(n, event_reg(EV_REPLAY), count);
    $display("node %0d: EVENT[3] %0d, the switch sent it %0d naks", n, count, naks);
    if (int'(count) != naks)
      tb_fail($sformatf("node %0d counted %0d replays after %0d naks", n, count, naks));
  end

  // Refused by the address map: a UcRd in a coherent range
  tb_note("decode error");
  addr = pa_of(tb_line(2, 253));
  sockets[1].error_ok[line_of(addr)] = 1;
  read = uc_op(1, SL_UC_RD, addr, 8'hFF);
  wait_op(read, "UcRd in a coherent range");
  expect_log(1, ERR_DECODE, addr, 0, 1, 32'h1_1F07, 32'h0_0104, "UcRd in a coherent range");
  expect_irq(1, 1, "decode error");
  clear_log(1, ERR_DECODE);
  expect_irq(1, 0, "decode error cleared");

  // Uncached timeout to a node that does not answer
  tb_note("uncached timeout");
  apb_write(3, TB_REG_UC_TIMEOUT, 400);
  hold = fabric.hold(F_UC_RD, 0, 1, '0, 1);
  addr = tb_uc_addr(0, 3, 1);
  sockets[3].error_ok[line_of(addr)] = 1;
  read = uc_op(3, SL_UC_RD, addr, 8'hFF);
  wait_op(read, "read that times out");
  expect_log(3, ERR_TIMEOUT, addr, 1, 1, 32'h11F, 32'h100, "uncached timeout");
  expect_irq(3, 1, "uncached timeout");
  fabric.release_hold(hold);
  wait_packet(F_UC_DATA, 0, 3, line_of(addr), "late UcData");
  clear_log(3, ERR_TIMEOUT);
  expect_irq(3, 0, "timeout cleared");

  // Every class logged here was cleared or is the link failure
  for (int n = 0; n < NODES; n++) begin
    read_reg(n, REG_ERR_STATUS, status);
    tb_note($sformatf("node %0d ERR_STATUS %h at the end", n, status));
  end
  apb_write(3, REG_ERR_STATUS, 32'hFF);
  for (int n = 0; n < NODES; n++) begin
    apb_write(n, REG_ERR_STATUS, 32'hFF);
    expect_irq(n, 0, "every class cleared");
  end
endtask

task automatic run_uc_test(string name, output bit found);
  found = 1;
  case (name)
`ifdef BNC_TB_SMALL
    "top_uc_write_read": test_uc_write_read();
    "top_uc_random": test_uc_random();
    "top_int_msg": test_int_msg();
    "top_uc_timeout": test_uc_timeout();
    "top_poison_e2e": test_poison_e2e();
    "top_compack_hold": test_compack_hold();
    "top_ras_apb": test_ras_apb();
`endif
    default: found = 0;
  endcase
endtask
