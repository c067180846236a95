// One-controller link and home cases

// ---------------------------------------------------------------------
// Port monitors
// ---------------------------------------------------------------------

// Replay starts seen at the controller's fabric ports: a sequenced flit that
// neither follows the newest one sent nor continues the flit of the cycle before
bit replay_watch = 0;
longint unsigned replay_starts[FAB_PORTS][$];
seq_t newest_seq[FAB_PORTS];
bit newest_valid[FAB_PORTS];
bit last_sequenced[FAB_PORTS];
seq_t last_seq[FAB_PORTS];

always @(posedge clk) begin
  if (rst_n && models_on) begin
    for (int p = 0; p < FAB_PORTS; p++) begin
      fab_flit_t flit;
      bit sequenced;
      flit = fab_tx_flit[p];
      sequenced = fab_tx_valid[p] === 1'b1 && flit.sb.ftype != FT_IDLE;
      if (sequenced) begin
        if (newest_valid[p] && flit.sb.seq != newest_seq[p] + seq_t'(1) &&
            !(last_sequenced[p] && flit.sb.seq == last_seq[p] + seq_t'(1))) begin
          if (replay_watch) replay_starts[p].push_back(tb_cycle);
        end else begin
          newest_seq[p]   = flit.sb.seq;
          newest_valid[p] = 1;
        end
        last_seq[p] = flit.sb.seq;
      end
      last_sequenced[p] = sequenced;
    end
  end else begin
    for (int p = 0; p < FAB_PORTS; p++) begin
      newest_valid[p]   = 0;
      last_sequenced[p] = 0;
    end
  end
end

// ---------------------------------------------------------------------
// Helpers
// ---------------------------------------------------------------------

// One APB transfer that returns pslverr instead of failing on it
task automatic apb_raw(bit write, logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] wdata,
                       output logic [APB_DATA_W-1:0] rdata, output logic error);
  @(negedge clk);
  psel = 1;
  penable = 0;
  pwrite = write;
  paddr = addr;
  pwdata = wdata;
  pstrb = '1;
  @(negedge clk);
  penable = 1;
  for (int waited = 0; pready !== 1'b1; waited++) begin
    if (waited > 64) tb_fail($sformatf("APB access to %h never ready", addr));
    @(negedge clk);
  end
  rdata = prdata;
  error = pslverr;
  @(negedge clk);
  psel = 0;
  penable = 0;
endtask

function automatic logic [APB_DATA_W-1:0] link_ctrl(int timeout, int limit);
  return 32'(timeout) << LINK_TIMEOUT_LSB | 32'(limit) << LINK_LIMIT_LSB;
endfunction

// Local lines of the controller shared by the socket and every node model
task automatic local_contention(int lines, int node_ops, int socket_ops, int store_pct,
                                int evict_pct);
  line_addr_t local_lines[$];
  for (int i = 0; i < lines; i++) local_lines.push_back(tb_line(DUT, i));
  socket.random_lines = local_lines;
  socket.random_ops_left = socket_ops;
  socket.store_pct = store_pct;
  socket.random_on = 1;
  foreach (fnodes[k]) begin
    fnodes[k].random_lines = local_lines;
    fnodes[k].random_ops_left = node_ops;
    fnodes[k].store_pct = store_pct;
    fnodes[k].evict_pct = evict_pct;
    fnodes[k].random_on = 1;
  end
  drain("local line traffic");
  $display("socket: %0d operations, %0d SnpInv and %0d SnpData sent, %0d controller reads",
           socket.ops_done, socket.sent_count(SL_SNP_INV), socket.sent_count(SL_SNP_DATA),
           socket.received_count(SL_RD_SHARED) + socket.received_count(SL_RD_OWN));
  $display("home: %0d RdShared, %0d RdOwn, %0d Upgrade, %0d PutM from node models",
           count_kind(F_RD_SHARED, -1, DUT), count_kind(F_RD_OWN, -1, DUT),
           count_kind(F_UPGRADE, -1, DUT), count_kind(F_PUTM, -1, DUT));
  if (socket.sent_count(SL_SNP_INV) + socket.sent_count(SL_SNP_DATA) == 0)
    tb_fail("the socket sent no snoop");
  if (count_kind(F_PUTM, -1, DUT) == 0 || count_kind(F_RD_OWN, -1, DUT) == 0)
    tb_fail("the node models sent no PutM or no RdOwn to the home");
  sweep_lines(local_lines);
  $display("%0d loads checked, %0d writes, worst operation %0d cycles", model.loads_checked,
           model.writes, model.worst);
endtask

// ---------------------------------------------------------------------
// Home side
// ---------------------------------------------------------------------

// The socket has one or two REQ buffers and keeps a controller read in one
// of them until its own snoop of the read's line is answered. Its snoops
// must still be answered within the completion bound.
task automatic test_snoop_req_buffers(int buffers);
  setup_nodes(TB_NODES);
  socket.rx_capacity[SL_CH_REQ] = buffers;
  socket.hold_read_behind_snoop = 1;
  socket.hold_behind_read = 1;
  watchdog_limit = 2 * REQ_COMPLETION_BOUND;
  start_machine();
  tb_note($sformatf("socket with %0d REQ buffers holds reads behind its snoops", buffers));
  local_contention(24, 600, 1200, 45, 20);
  $display("socket: controller reads held behind a snoop for %0d cycles", socket.read_hold_cycles);
  if (socket.read_hold_cycles == 0) tb_fail("no controller read met an open socket snoop");
endtask

// Cycles in which a socket snoop waits in the home tracker's intake while
// one of the tracker's socket writes waits at its port
longint unsigned snoop_meets_write;

always @(posedge clk) begin
  if (rst_n && u_node.u_ht.ev.write_offer && u_node.u_ht.ev.snp_held) snoop_meets_write++;
end

// The socket has one REQ buffer, returns its credit 0 to 20 cycles after
// the buffer is freed, and keeps a controller read in it until its own
// snoop of the read's line is answered. Its cores and the node models use
// 12 local and 12 remote lines, so the controller's socket writes wait
// for that buffer while the socket snoops. Every snoop must still be
// answered within the completion bound.
task automatic test_req_buffer_late();
  line_addr_t lines[$];
  line_addr_t local_lines[$];
  setup_nodes(TB_NODES);
  socket.rx_capacity[SL_CH_REQ] = 1;
  socket.req_return_max = 20;
  socket.hold_read_behind_snoop = 1;
  socket.hold_behind_read = 1;
  watchdog_limit = 2 * REQ_COMPLETION_BOUND;
  start_machine();
  tb_note("socket with one REQ buffer returned late holds reads behind its snoops");
  for (int i = 0; i < 12; i++) begin
    local_lines.push_back(tb_line(DUT, i));
    lines.push_back(tb_line(DUT, i));
    lines.push_back(tb_line(1 + i % (TB_NODES - 1), i));
  end
  snoop_meets_write = 0;
  start_random(1500, lines);
  drain("mixed traffic");
  $display("socket: %0d operations, %0d SnpInv and %0d SnpData sent, %0d WbMtoS and %0d WbMtoI received",
           socket.ops_done, socket.sent_count(SL_SNP_INV), socket.sent_count(SL_SNP_DATA),
           socket.received_count(SL_WB_MTOS), socket.received_count(SL_WB_MTOI));
  $display("socket: controller reads held behind a snoop for %0d cycles, %0d REQ credits returned late",
           socket.read_hold_cycles, socket.req_late);
  $display("home: a snoop waited in the intake beside a waiting socket write in %0d cycles",
           snoop_meets_write);
  if (socket.read_hold_cycles == 0) tb_fail("no controller read met an open socket snoop");
  if (socket.req_late == 0) tb_fail("no REQ credit was returned late");
  if (snoop_meets_write == 0) tb_fail("no socket snoop reached the intake while a socket write waited");
  sweep_lines(lines);
endtask

// The socket has one REQ buffer and keeps the controller's RdShared of a
// local line in it behind its own SnpInv of that line, which it holds back
// on the link until five WbMtoS of other lines wait behind the buffer, the
// last of them at the home tracker's port. The SnpInv must be answered
// within the completion bound, and then the read and the writes complete.
task automatic test_snoop_behind_write();
  line_addr_t held_line;
  line_addr_t written[$];
  tb_cop store;
  longint unsigned start;
  setup_nodes(TB_NODES);
  socket.rx_capacity[SL_CH_REQ] = 1;
  socket.hold_read_behind_snoop = 1;
  socket.hold_behind_read = 1;
  watchdog_limit = REQ_COMPLETION_BOUND;
  start_machine();
  held_line = tb_line(DUT, 40);
  for (int i = 0; i < 5; i++) written.push_back(tb_line(DUT, 41 + i));
  run_op(2, OP_LOAD, held_line, "node 2 shares the held line");
  foreach (written[i]) run_op(1, OP_STORE, written[i], "node 1 owns a written line");

  // Queue the socket's SnpInv without sending it
  socket.tx_hold[SL_CH_SNP] = 1;
  store = socket.push_op(0, OP_STORE, held_line);
  start = tb_cycle;
  while (!socket.get_line(held_line).snoop_out) begin
    @(posedge clk);
    if (tb_cycle - start > 1000) tb_fail("the socket did not start its SnpInv");
  end

  // The controller's RdShared takes the only REQ buffer and stays there
  void'(fnode(3).push_op(OP_LOAD, held_line));
  start = tb_cycle;
  while (socket.read_hold_cycles == 0) begin
    @(posedge clk);
    if (tb_cycle - start > 2000) tb_fail("the controller's RdShared was not held behind the SnpInv");
  end

  // Reads of the owned lines make the home write them to the socket
  foreach (written[i]) void'(fnode(2).push_op(OP_LOAD, written[i]));
  start = tb_cycle;
  while (!u_node.u_ht.ev.write_offer) begin
    @(posedge clk);
    if (tb_cycle - start > 4000) tb_fail("no socket write waited at the home tracker's port");
  end
  wait_cycles(50);
  if (!u_node.u_ht.ev.write_offer) tb_fail("the socket write at the home tracker's port was taken");
  tb_note($sformatf("socket write waiting at the home tracker's port at cycle %0d, SnpInv released",
                    tb_cycle));

  // Send the SnpInv
  socket.tx_hold[SL_CH_SNP] = 0;
  start = tb_cycle;
  wait_op(store, "socket store behind its held SnpInv");
  $display("socket store done %0d cycles after its SnpInv was released", tb_cycle - start);
  drain("held read and waiting writes");
  if (socket.received_count(SL_WB_MTOS) < 5) tb_fail("the socket received fewer than five WbMtoS");
  written.push_back(held_line);
  sweep_lines(written);
endtask

// Three node models read, take and write back many local lines while the
// socket's cores use the same lines, at a fixed fabric latency
task automatic test_home_many_lines();
  int lines;
  int latency;
  int node_ops;
  int socket_ops;
  int store_pct;
  int evict_pct;
  int memory;
  int buffers;
  int credit_hold;
  if (!$value$plusargs("lines=%d", lines)) lines = 28;
  if (!$value$plusargs("latency=%d", latency)) latency = 4;
  if (!$value$plusargs("node_ops=%d", node_ops)) node_ops = 1200;
  if (!$value$plusargs("socket_ops=%d", socket_ops)) socket_ops = 1200;
  if (!$value$plusargs("store_pct=%d", store_pct)) store_pct = 40;
  if (!$value$plusargs("evict_pct=%d", evict_pct)) evict_pct = 30;
  if (!$value$plusargs("mem_latency=%d", memory)) memory = socket.mem_latency;
  if (!$value$plusargs("req_buffers=%d", buffers)) buffers = socket.rx_capacity[SL_CH_REQ];
  if (!$value$plusargs("credit_hold=%d", credit_hold)) credit_hold = 0;
  setup_nodes(TB_NODES);
  watchdog_limit = 2 * REQ_COMPLETION_BOUND;
  socket.mem_latency = memory;
  socket.rx_capacity[SL_CH_REQ] = buffers;
  start_machine();
  fabric.latency_min = '{latency, latency, latency};
  fabric.latency_max = '{latency, latency, latency};
  fabric.credit_hold_pct = credit_hold;
  local_contention(lines, node_ops, socket_ops, store_pct, evict_pct);
endtask

// ---------------------------------------------------------------------
// First-response bounds
// ---------------------------------------------------------------------

// The socket writes back 32 remote lines held in M while every PutM takes
// 300 to 800 cycles to reach its home
task automatic test_wb_behind_writebacks();
  line_addr_t lines[$];
  tb_cop ops[$];
  int most;
  setup_nodes(TB_NODES);
  start_machine();
  for (int i = 0; i < 32; i++) lines.push_back(tb_line(1 + i % 3, 300 + i));
  foreach (lines[i]) ops.push_back(socket.push_op(i % 4, OP_STORE, lines[i]));
  foreach (ops[i]) wait_op(ops[i], "store");
  ops.delete();
  tb_note("32 remote lines held in M, PutM now takes 300 to 800 cycles");
  fabric.latency_min[VN_REQ] = 300;
  fabric.latency_max[VN_REQ] = 800;
  fabric.reorder = 1;
  foreach (lines[i]) ops.push_back(socket.push_op(i % 4, OP_EVICT, lines[i]));

  // Track the WbMtoIs sent that no WbAck has yet answered
  most = 0;
  while (!all_idle()) begin
    int open;
    @(posedge clk);
    open = int'(socket.sent_count(SL_WB_MTOI)) - count_kind(F_WB_ACK, -1, DUT);
    if (open > most) most = open;
  end
  drain("writebacks");
  $display("socket: %0d WbMtoI sent, %0d PutM at the homes, at most %0d WbMtoI without a WbAck",
           socket.sent_count(SL_WB_MTOI), count_kind(F_PUTM, DUT, -1), most);
  if (socket.sent_count(SL_WB_MTOI) < 32) tb_fail("fewer than 32 WbMtoI sent");
  // The controller returns REQ credit only with a writeback entry kept for
  // it, and one entry stays back for recalls
  if (most < int'(WB_ENTRIES) - 1)
    tb_fail($sformatf("at most %0d WbMtoI were open at once, fewer than the %0d writeback entries they may fill",
                      most, WB_ENTRIES - 1));
  fabric.latency_min[VN_REQ] = 4;
  fabric.latency_max[VN_REQ] = 4;
  sweep_lines(lines);
endtask

// An Evict and a WbMtoI queued behind 40 reads of remote lines whose homes
// answer after 600 cycles
task automatic test_cmp_behind_reads();
  line_addr_t clean;
  line_addr_t dirty;
  tb_cop evict;
  tb_cop writeback;
  setup_nodes(TB_NODES);
  start_machine();
  clean = tb_line(1, 500);
  dirty = tb_line(2, 501);
  evict = socket.push_op(1, OP_LOAD, clean);
  writeback = socket.push_op(2, OP_STORE, dirty);
  wait_op(evict, "load of the line to evict");
  wait_op(writeback, "store to the line to write back");
  fabric.latency_min[VN_REQ] = 300;
  fabric.latency_max[VN_REQ] = 300;
  fabric.latency_min[VN_RSP] = 300;
  fabric.latency_max[VN_RSP] = 300;
  for (int k = 0; k < 40; k++) socket.stream_lines.push_back(tb_line(1 + k % 3, 'h600 + k));
  socket.stream_window = 40;
  while (socket.stream_lines.size() != 0) @(posedge clk);
  tb_note("40 reads issued, Evict and WbMtoI follow");
  evict = socket.push_op(1, OP_EVICT, clean);
  writeback = socket.push_op(2, OP_EVICT, dirty);
  wait_op(evict, "Evict behind reads");
  wait_op(writeback, "WbMtoI behind reads");
  drain("reads");
  if (socket.sent_count(SL_EVICT) == 0 || socket.sent_count(SL_WB_MTOI) == 0)
    tb_fail("the Evict or the WbMtoI was not sent");
  fabric.latency_min = '{4, 4, 4};
  fabric.latency_max = '{4, 4, 4};
  sweep_lines('{clean, dirty});
endtask

// The socket offers few RSP credits and returns each up to 20 cycles late,
// under random traffic over lines of every home
task automatic test_rsp_credits_late(int credits);
  line_addr_t all[$];
  line_addr_t hot[$];
  setup_nodes(TB_NODES);
  socket.rx_capacity[SL_CH_RSP] = credits;
  socket.rsp_return_max = 20;
  start_machine();
  random_lines(6, 30, all, hot);
  start_random(1500, all);
  drain("random traffic");
  $display("socket: %0d operations, %0d RSP credits returned late, %0d Defers, %0d CompAcks sent",
           socket.ops_done, socket.rsp_late, socket.defers, socket.sent_count(SL_COMP_ACK));
  if (socket.rsp_late == 0) tb_fail("no RSP credit was returned late");
  sweep_lines(hot);
endtask

// ---------------------------------------------------------------------
// Merged reads meeting an Inv
// ---------------------------------------------------------------------

// The socket reads one remote line 4 to 16 times at once, and node 3 writes
// the line as the merged completions are handed over. The socket takes its
// data and responses in bursts, so completions wait in the controller.
task automatic test_merged_read_inv();
  longint unsigned use_once_before;
  setup_nodes(TB_NODES);
  socket.rx_capacity[SL_CH_RSP] = 1;
  socket.rx_capacity[3] = 2;
  socket.rsp_return_max = 20;
  socket.rx_stall_pct[3] = 40;
  socket.rx_burst_permille = 20;
  start_machine();
  use_once_before = socket.use_once;
  for (int round = 0; round < 52; round++) begin
    line_addr_t line;
    int reads;
    longint unsigned done_before;
    tb_cop store;
    line = tb_line(1 + round % 2, 700 + round);
    reads = 4 + round % 13;
    done_before = socket.stream_done;
    for (int k = 0; k < reads; k++) socket.stream_lines.push_back(line);
    socket.stream_window = reads;
    while (socket.stream_done == done_before) @(posedge clk);
    wait_cycles(round % 7 * 3);
    store = fnode(3).push_op(OP_STORE, line);
    wait_op(store, "write of the merged line");
    drain("merged reads");
    sweep_lines('{line});
  end
  $display("socket: %0d use-once grants", socket.use_once - use_once_before);
  if (socket.use_once == use_once_before) tb_fail("no Inv met a merged completion not yet sent");
endtask

// ---------------------------------------------------------------------
// Registers and link
// ---------------------------------------------------------------------

// An unaligned access reads 0 with pslverr and changes nothing
task automatic test_apb_unaligned();
  logic [APB_ADDR_W-1:0] firewall;
  logic [APB_DATA_W-1:0] data;
  logic error;
  setup_nodes(TB_NODES);
  start_machine();
  firewall = REG_AMAP_BASE + APB_ADDR_W'(5 * AMAP_STRIDE + AMAP_REG_FIREWALL);
  apb_write(firewall, 32'hA5A5_A5A5);
  for (int offset = 1; offset < 4; offset++) begin
    apb_raw(0, firewall + APB_ADDR_W'(offset), '0, data, error);
    tb_note($sformatf("read of %h: prdata %h pslverr %b", firewall + APB_ADDR_W'(offset), data,
                      error));
    if (error !== 1'b1 || data !== '0)
      tb_fail($sformatf("unaligned read of %h gave prdata %h pslverr %b, expected 0 and 1",
                        firewall + APB_ADDR_W'(offset), data, error));
    apb_raw(1, firewall + APB_ADDR_W'(offset), 32'h1234_5678, data, error);
    if (error !== 1'b1)
      tb_fail($sformatf("unaligned write of %h gave no pslverr", firewall + APB_ADDR_W'(offset)));
  end
  apb_read(firewall, data);
  if (data != 32'hA5A5_A5A5) tb_fail($sformatf("FIREWALL of range 5 reads %h after unaligned writes",
                                               data));
  apb_raw(0, REG_LINK_CTRL + APB_ADDR_W'(2), '0, data, error);
  if (error !== 1'b1 || data !== '0)
    tb_fail($sformatf("unaligned read of LINK_CTRL gave prdata %h pslverr %b", data, error));
  check_error_status();
endtask

// A read whose home never answers is logged as a request timeout after
// REQ_COMPLETION_BOUND cycles and not before. The specification gives no
// latest time, so the test allows 2,048 cycles past the bound.
task automatic test_req_timeout_log();
  line_addr_t line;
  tb_hold hold;
  tb_cop op;
  logic [APB_DATA_W-1:0] data;
  logic [PA_W-1:0] addr;
  logic [31:0] count;
  logic [31:0] detail;
  longint unsigned logged;
  longint unsigned age;
  setup_nodes(TB_NODES);
  allowed_errors = 1 << int'(ERR_TIMEOUT);
  watchdog_limit = 3 * REQ_COMPLETION_BOUND;
  socket.completion_bound = 4 * REQ_COMPLETION_BOUND;
  start_machine();
  line = tb_line(1, 900);
  hold = fabric.hold(F_RD_SHARED, 1, 0, line, 1);
  op = socket.push_op(0, OP_LOAD, line);
  wait_held(hold, "held RdShared");
  tb_note($sformatf("RdShared of line %h left the socket at cycle %0d and is held", line,
                    op.request_at));

  // Poll the error status until the timeout bit is set
  logged = 0;
  while (logged == 0) begin
    apb_read(REG_ERR_STATUS, data);
    if (data[int'(ERR_TIMEOUT)]) logged = tb_cycle;
    if (tb_cycle - op.request_at > longint'(REQ_COMPLETION_BOUND) + 2048)
      tb_fail($sformatf("no request timeout logged %0d cycles after the request",
                        tb_cycle - op.request_at));
  end
  age = logged - op.request_at;
  tb_note($sformatf("request timeout seen %0d cycles after the request left the socket", age));
  if (age < longint'(REQ_COMPLETION_BOUND))
    tb_fail($sformatf("request timeout logged %0d cycles after the request, before %0d", age,
                      REQ_COMPLETION_BOUND));
  read_err_log(ERR_TIMEOUT, addr, count, detail);
  if (addr != pa_of(line) || count != 1)
    tb_fail($sformatf("timeout log address %h count %0d", addr, count));

  fabric.release_hold(hold);
  wait_op(op, "read after its timeout");
  drain("timed-out read");
  sweep_lines('{line});
endtask

// Store one read on port 0 while the switch holds that port's ack, and
// return the replay starts seen in the window
task automatic stalled_replays(line_addr_t line, int window, output longint unsigned starts[$],
                               output tb_cop op);
  replay_starts[0].delete();
  replay_watch = 1;
  fabric.ports[DUT][0].hold_acks(1);
  op = socket.push_op(0, OP_LOAD, line);
  wait_cycles(window);
  starts = replay_starts[0];
endtask

task automatic release_acks(tb_cop op);
  fabric.ports[DUT][0].hold_acks(0);
  replay_watch = 0;
  wait_op(op, "read after the stall");
endtask

// The timer starts a new replay every LINK_CTRL.TIMEOUT cycles while the
// ack stays stalled
task automatic test_replay_period();
  int timeouts[3] = '{80, 203, 214};
  int index;
  setup_nodes(TB_NODES);
  allowed_errors = 1 << int'(ERR_LINK_CRC);
  start_machine();
  index = 0;
  foreach (timeouts[t]) begin
    longint unsigned starts[$];
    tb_cop op;
    apb_write(REG_LINK_CTRL, link_ctrl(timeouts[t], 0));
    stalled_replays(remote_line_on_port(20 + 40 * t, 0), 7 * timeouts[t], starts, op);
    if (starts.size() < 4)
      tb_fail($sformatf("TIMEOUT %0d: %0d replays in %0d cycles", timeouts[t], starts.size(),
                        7 * timeouts[t]));
    for (int i = 1; i < starts.size(); i++) begin
      tb_note($sformatf("TIMEOUT %0d: replay at %0d, %0d after the one before", timeouts[t],
                        starts[i], starts[i] - starts[i-1]));
      if (starts[i] - starts[i-1] != longint'(timeouts[t]))
        tb_fail($sformatf("TIMEOUT %0d: replays %0d cycles apart", timeouts[t],
                          starts[i] - starts[i-1]));
    end
    release_acks(op);
  end
  apb_write(REG_LINK_CTRL, link_ctrl(int'(LINK_TIMEOUT_RESET), int'(LINK_LIMIT_RESET)));
  check_error_status();
endtask

// A nak that arrives while no flit is stored starts no replay and does not
// count toward LINK_CTRL.LIMIT
task automatic test_nak_nothing_stored();
  logic [APB_DATA_W-1:0] data;
  setup_nodes(TB_NODES);
  fabric.strict = 0;
  start_machine();
  run_op(DUT, OP_LOAD, remote_line_on_port(60, 0), "read before the nak");
  apb_write(REG_LINK_CTRL, link_ctrl(LINK_TIMEOUT_RESET, 1));
  wait_cycles(200);
  apb_read(REG_EVENT_BASE + APB_ADDR_W'(3 * EVENT_STRIDE), data);
  replay_starts[0].delete();
  replay_watch = 1;

  // Corrupt one idle flit of port 0, so that the switch naks once
  corrupt_idle_out[0] = 1;
  wait_cycles(300);
  tb_note($sformatf("switch port 0 sent %0d naks", fabric.ports[DUT][0].naks_sent));
  if (fabric.ports[DUT][0].naks_sent != 1) tb_fail("the switch did not nak exactly once");
  if (replay_starts[0].size() != 0) tb_fail("the controller replayed with nothing stored");
  apb_read(REG_LINK_STATUS, data);
  if (data[LINK_STATUS_FAILED_BIT]) tb_fail($sformatf("LINK_STATUS %h: port 0 failed", data));
  apb_read(REG_EVENT_BASE + APB_ADDR_W'(3 * EVENT_STRIDE), data);
  if (data != 0) tb_fail($sformatf("EVENT[3] counted %0d replays", data));
  replay_watch = 0;
  run_op(DUT, OP_LOAD, remote_line_on_port(61, 0), "read after the nak");
  check_error_status();
endtask

// TIMEOUT lowered below the time the ack has already stood still
task automatic test_timeout_lowered();
  longint unsigned starts[$];
  longint unsigned written;
  tb_cop op;
  setup_nodes(TB_NODES);
  start_machine();
  apb_write(REG_LINK_CTRL, link_ctrl(2000, 0));
  stalled_replays(remote_line_on_port(80, 0), 123, starts, op);
  apb_write(REG_LINK_CTRL, link_ctrl(44, 0));
  written = tb_cycle;
  wait_cycles(200);
  starts = replay_starts[0];
  if (starts.size() == 0) tb_fail("no replay within 200 cycles of lowering TIMEOUT to 44");
  tb_note($sformatf("first replay %0d cycles after TIMEOUT was lowered", starts[0] - written));
  if (starts[0] > written + 8)
    tb_fail($sformatf("first replay %0d cycles after TIMEOUT was lowered to 44", starts[0] - written));
  release_acks(op);
  apb_write(REG_LINK_CTRL, link_ctrl(int'(LINK_TIMEOUT_RESET), int'(LINK_LIMIT_RESET)));
  check_error_status();
endtask

// LIMIT lowered below the replay count of a stall
task automatic test_limit_lowered();
  longint unsigned starts[$];
  longint unsigned written;
  logic [APB_DATA_W-1:0] data;
  tb_cop op;
  setup_nodes(TB_NODES);
  allowed_errors = 1 << int'(ERR_LINK_FATAL);
  start_machine();
  apb_write(REG_LINK_CTRL, link_ctrl(64, 0));
  stalled_replays(remote_line_on_port(100, 0), 64 * 10 + 40, starts, op);
  tb_note($sformatf("%0d replays with LIMIT 0, LIMIT now 3", starts.size()));
  if (starts.size() < 9) tb_fail($sformatf("only %0d replays before LIMIT was lowered", starts.size()));
  apb_write(REG_LINK_CTRL, link_ctrl(64, 3));
  written = tb_cycle;
  wait_cycles(2 * 64 + 16);
  apb_read(REG_LINK_STATUS, data);
  if (!data[LINK_STATUS_FAILED_BIT])
    tb_fail($sformatf("LINK_STATUS %h: port 0 not failed %0d cycles after LIMIT went to 3 with %0d replays",
                      data, tb_cycle - written, replay_starts[0].size()));
  apb_read(REG_ERR_STATUS, data);
  if (!data[int'(ERR_LINK_FATAL)]) tb_fail($sformatf("ERR_STATUS %h without LINK_FATAL", data));
  release_acks(op);
endtask

// ---------------------------------------------------------------------
// Writeback completion behind a full CompAck table
// ---------------------------------------------------------------------

// Send each held CompAck a fixed number of cycles after the socket model
// queued it, and watch the CompAck table fill
longint unsigned compack_queued_at[int];
bit compack_delay_on;
int cat_most;
int cat_full_cycles;

task automatic delay_compacks(int delay);
  while (compack_delay_on) begin
    int valid_count;
    @(posedge clk);
    valid_count = $countones(u_node.u_sla.u_cat.valid_q);
    if (valid_count > cat_most) cat_most = valid_count;
    if (valid_count == bnc_sla_pkg::SLA_CAT_ENTRIES) cat_full_cycles++;
    for (int i = 0; i < socket.held_compacks.size(); i++) begin
      int tag;
      tag = int'(socket.held_compacks[i].tag);
      if (!compack_queued_at.exists(tag)) begin
        compack_queued_at[tag] = tb_cycle;
      end else if (tb_cycle - compack_queued_at[tag] >= longint'(delay)) begin
        socket.send_msg(socket.held_compacks[i]);
        socket.held_compacks.delete(i);
        compack_queued_at.delete(tag);
        i--;
      end
    end
  end
endtask

// Count the request entries that wait to hand over a completion, and the
// writeback entries whose Cmp is ready
function automatic int rrt_in_state(bit writebacks);
  int count;
  count = 0;
  for (int e = 0; e < RRT_ENTRIES + bnc_pkg::WB_ENTRIES; e++) begin
    if (!u_node.u_rrt.valid_q[e]) continue;
    if (!writebacks && e < RRT_ENTRIES && u_node.u_rrt.state_q[e] == bnc_rrt_pkg::ST_CMP) count++;
    if (writebacks && e >= RRT_ENTRIES && u_node.u_rrt.view.wb_cmp_q[e]) count++;
  end
  return count;
endfunction

// Report what a WbMtoI still open after 56 cycles waits behind
task automatic note_writeback_wait(tb_cop writeback);
  wait_cycles(56);
  if (!writeback.done)
    tb_note($sformatf({"WbMtoI open for 56 cycles: %0d writeback Cmps ready, %0d request ",
                       "entries in ST_CMP, CompAck table holds %0d"}, rrt_in_state(1),
                      rrt_in_state(0), $countones(u_node.u_sla.u_cat.valid_q)));
endtask

// The socket streams reads of new remote lines and sends each CompAck 50
// cycles after its completion (+ack_delay=), inside SL_FIRST_RSP_BOUND, so
// that the CompAck table fills while the reads' data come back. With
// +ack_delay=0 no CompAck is held. A WbMtoI sent while the completions queue
// must still get its Cmp within the bound, which the socket model checks.
task automatic test_wb_behind_full_cat();
  localparam int READS = 3 * RRT_ENTRIES;
  int ack_delay;
  line_addr_t dirty;
  line_addr_t lines[$];
  longint unsigned issued_at;
  tb_cop store;
  tb_cop writeback;
  setup_nodes(TB_NODES);
  socket.rx_capacity = '{16, 16, 16, 16};
  start_machine();
  dirty = tb_line(2, 'h900);
  store = socket.push_op(2, OP_STORE, dirty);
  wait_op(store, "store to the line to write back");

  // Delay every CompAck of the streamed lines
  if (!$value$plusargs("ack_delay=%d", ack_delay)) ack_delay = 50;
  for (int k = 0; k < READS; k++) begin
    lines.push_back(tb_line(1 + k % 3, 'h1000 + k));
    if (ack_delay != 0) socket.compack_hold[lines[k]] = 1;
  end
  compack_delay_on = 1;
  cat_most = 0;
  cat_full_cycles = 0;
  fork
    delay_compacks(ack_delay);
  join_none

  // Stream the reads with a slow response network, so that the data come
  // back in a burst
  fabric.latency_min[VN_RSP] = 150;
  fabric.latency_max[VN_RSP] = 150;
  foreach (lines[k]) socket.stream_lines.push_back(lines[k]);
  socket.stream_window = RRT_ENTRIES;
  while (socket.stream_done < 16) @(posedge clk);
  tb_note($sformatf("%0d reads done, CompAck table holds %0d, WbMtoI follows", socket.stream_done,
                    $countones(u_node.u_sla.u_cat.valid_q)));
  issued_at = tb_cycle;
  writeback = socket.push_op(2, OP_EVICT, dirty);
  fork
    note_writeback_wait(writeback);
  join_none
  wait_op(writeback, "WbMtoI behind read completions");
  tb_note($sformatf("WbMtoI done %0d cycles after it was queued, CompAck table full in %0d cycles",
                    tb_cycle - issued_at, cat_full_cycles));
  while (socket.stream_lines.size() != 0 || socket.stream_outstanding != 0) @(posedge clk);
  compack_delay_on = 0;
  foreach (lines[k]) socket.release_compacks(lines[k]);
  fabric.latency_min = '{4, 4, 4};
  fabric.latency_max = '{4, 4, 4};
  drain("reads with late CompAcks");
  $display("socket: %0d reads, most CompAck table entries %0d of %0d, full in %0d cycles",
           socket.stream_done, cat_most, bnc_sla_pkg::SLA_CAT_ENTRIES, cat_full_cycles);
  if (socket.sent_count(SL_WB_MTOI) == 0) tb_fail("stimulus: the WbMtoI was not sent");
  if (cat_most != bnc_sla_pkg::SLA_CAT_ENTRIES) tb_fail("stimulus: the CompAck table never filled");
  sweep_lines('{dirty});
endtask

// ---------------------------------------------------------------------
// Inv meeting a victim whose answer waits in the RLD
// ---------------------------------------------------------------------

// Check each InvAck that the controller sends for one line as the switch
// takes it: the socket must no longer hold the line
line_addr_t inv_watch_line;
bit inv_watch_on;
int inv_watch_seen;
int inv_acks_watched;

task automatic watch_inv_acks();
  inv_watch_seen = fabric.log.size();
  while (inv_watch_on) begin
    @(posedge clk);
    for (; inv_watch_seen < fabric.log.size(); inv_watch_seen++) begin
      tb_pkt packet;
      tb_sline entry;
      packet = fabric.log[inv_watch_seen];
      if (packet.hdr.opcode != F_INV_ACK || int'(packet.hdr.src) != DUT ||
          line_of(packet.hdr.addr) != inv_watch_line)
        continue;
      inv_acks_watched++;
      entry = socket.get_line(inv_watch_line);
      if (entry.perm != MESI_I)
        tb_fail($sformatf("line %h: the controller sent InvAck while the socket holds %s",
                          inv_watch_line, entry.perm.name()));
    end
  end
endtask

// Each round the socket holds line X in S in a remote-line directory set
// whose other 15 ways belong to reads held at the switch. It then reads five
// new lines of one set of the next bank and a new line of X's set, which
// takes X's way as its victim while its answer waits behind the five
// (+row_reads=). Node 3 writes X at a lead that moves by one cycle a round,
// so that the Inv for X reaches the snoop engine across the victim's
// passage. The reference model
// fails the run if node 3 takes M while the socket still holds S, and the
// test if the controller's InvAck for X leaves while the socket holds X.
task automatic test_inv_victim_reorder();
  int rounds;
  int first_lead;
  int row_reads;
  int invs_before;
  setup_nodes(TB_NODES);
  socket.rx_capacity = '{16, 16, 16, 16};
  start_machine();
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 64;
  if (!$value$plusargs("first_lead=%d", first_lead)) first_lead = -16;
  if (!$value$plusargs("row_reads=%d", row_reads)) row_reads = 5;
  invs_before = count_kind(F_INV, -1, DUT);
  socket.stream_window = 2 * DIR_WAYS;
  inv_watch_on = 1;
  inv_acks_watched = 0;
  fork
    watch_inv_acks();
  join_none
  for (int round = 0; round < rounds; round++) begin
    int index;
    int lead;
    line_addr_t victim;
    line_addr_t fresh;
    line_addr_t lines[$];
    tb_hold hold;
    tb_cop load;
    tb_cop store;

    // Put X in S at the socket
    index = 'h400 + 8 * round;
    victim = rld_set_line(1, index, 0);
    inv_watch_line = victim;
    load = socket.push_op(0, OP_LOAD, victim);
    wait_op(load, "load of the line to take as victim");

    // Hold the reads that fill the other ways
    hold = fabric.hold(F_RD_SHARED, 2, 1, '0, DIR_WAYS - 1);
    for (int w = 1; w < DIR_WAYS; w++) socket.stream_lines.push_back(rld_set_line(2, index, w));
    for (int waited = 0; hold.held.size() != DIR_WAYS - 1; waited++) begin
      if (waited > watchdog_limit) tb_fail("the reads that fill the set never reached the switch");
      @(posedge clk);
    end
    wait_cycles(20);

    // Load one row of the next bank, then allocate in X's set, with the
    // write of X from node 3 leading or lagging
    for (int k = 0; k < row_reads; k++) lines.push_back(rld_set_line(3, index + 1, k));
    fresh = rld_set_line(3, index, DIR_WAYS);
    lines.push_back(fresh);
    lead = first_lead + round;
    if (lead > 0) begin
      store = fnode(3).push_op(OP_STORE, victim);
      wait_cycles(lead);
    end
    foreach (lines[k]) socket.stream_lines.push_back(lines[k]);
    if (lead <= 0) begin
      wait_cycles(-lead);
      store = fnode(3).push_op(OP_STORE, victim);
    end
    wait_op(store, "write of the victim line from node 3");

    // Let the held reads finish
    fabric.release_hold(hold);
    drain($sformatf("round %0d, lead %0d", round, lead));
  end
  inv_watch_on = 0;
  $display("%0d rounds, %0d Invs to the controller, %0d InvAcks checked, %0d snoops answered by the socket",
           rounds, count_kind(F_INV, -1, DUT) - invs_before, inv_acks_watched,
           socket.snoops_answered);
  if (count_kind(F_INV, -1, DUT) - invs_before < rounds)
    tb_fail("stimulus: node 3's writes sent fewer Invs than rounds");
endtask

// ---------------------------------------------------------------------
// Case selection
// ---------------------------------------------------------------------

task automatic run_link_case(string name_case, output bit found);
  found = 1;
  case (name_case)
    "snoop_req_buffer_1": test_snoop_req_buffers(1);
    "snoop_req_buffer_2": test_snoop_req_buffers(2);
    "req_buffer_late": test_req_buffer_late();
    "snoop_behind_write": test_snoop_behind_write();
    "home_many_lines": test_home_many_lines();
    "wb_behind_writebacks": test_wb_behind_writebacks();
    "cmp_behind_reads": test_cmp_behind_reads();
    "wb_behind_full_cat": test_wb_behind_full_cat();
    "inv_victim_reorder": test_inv_victim_reorder();
    "rsp_credit_1": test_rsp_credits_late(1);
    "rsp_credit_2": test_rsp_credits_late(2);
    "merged_read_inv": test_merged_read_inv();
    "apb_unaligned": test_apb_unaligned();
    "req_timeout_log": test_req_timeout_log();
    "replay_period": test_replay_period();
    "nak_nothing_stored": test_nak_nothing_stored();
    "timeout_lowered": test_timeout_lowered();
    "limit_lowered": test_limit_lowered();
    default: found = 0;
  endcase
endtask
