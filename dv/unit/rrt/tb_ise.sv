// Incoming snoop engine unit test

module tb_ise;
  import bnc_pkg::*;
  import bnc_ise_pkg::*;

  localparam int unsigned WATCHDOG = 5000;
  localparam node_t SELF = 5'd2;
  localparam node_t HOME = 5'd6;
  localparam node_t REQUESTER = 5'd9;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  string test_name = "ise_directed";
  int unsigned cycle = 0;
  int unsigned last_progress = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - last_progress > WATCHDOG) begin
      $display("FAIL %s: watchdog, no progress for %0d cycles", test_name, WATCHDOG);
      $fatal(1);
    end
  end

  function automatic void fail(input string reason);
    $display("FAIL %s: %s (cycle %0d)", test_name, reason, cycle);
    $fatal(1);
  endfunction

  bnc_cfg_if cfg ();
  bnc_pkt_if fab_fwd ();
  bnc_pkt_if fab_rsp_out ();
  bnc_dir_if #(.STATE_W(7)) rld ();
  bnc_rrt_probe_if probe ();
  bnc_sl_txn_if recall ();
  bnc_sl_txn_if sock ();
  bnc_cat_if cat ();
  bnc_lb_ctl_if lb ();
  bnc_read_done_if sent ();
  bnc_err_if err ();

  bnc_ise u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .fab_fwd    (fab_fwd),
      .fab_rsp_out(fab_rsp_out),
      .rld        (rld),
      .probe      (probe),
      .recall     (recall),
      .sock       (sock),
      .cat        (cat),
      .lb         (lb),
      .sent       (sent),
      .err        (err)
  );

  assign cfg.enable = 1'b1;
  assign cfg.node_id = SELF;
  assign cfg.node_count = 6'd16;
  assign cfg.route = '0;
  assign cfg.replay_timeout = '0;
  assign cfg.replay_limit = '0;
  assign cfg.running = rst_n;

  function automatic line_addr_t line_n(input int n);
    return line_addr_t'(40'h0A_0000_0100) + line_addr_t'(n);
  endfunction

  // ---------------------------------------------------------------------
  // Pool
  // ---------------------------------------------------------------------

  int reserved = 0;

  // Class minimum of the smallest pool (one eighth of 64 buffers), which idle
  // entries must not exceed so that they never hold the shared part
  localparam int IdleReserveMax = 8;
  bit used[256];
  lb_id_t next_id;

  always @(posedge clk) lb.reserve_grant <= rst_n && lb.reserve_valid;
  assign lb.alloc_grant = lb.alloc_valid;
  assign lb.alloc_id = next_id;

  always @(negedge clk) begin
    for (int id = 255; id > 0; id--) if (!used[id]) next_id = lb_id_t'(id);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (lb.reserve_grant) reserved++;
      if (lb.alloc_valid) begin
        if (reserved <= 0) fail("allocation without reservation");
        reserved--;
        used[next_id] = 1'b1;
      end
      if (lb.free_valid) begin
        if (!used[lb.free_id]) fail("free of a buffer not allocated");
        used[lb.free_id] = 1'b0;
        reserved++;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Remote-line directory: lines present, marks, in-order answers
  // ---------------------------------------------------------------------

  bit present[int];
  bit mark[int];
  logic [6:0] perm[int];
  typedef struct {
    int   due;
    txn_t id;
    logic hit;
    int   line;
  } rld_rsp_t;
  rld_rsp_t rld_q[$];
  string rld_ops[$];

  // Directory operations not yet answered, and lines whose job has sent a
  // response. A response lets the home grant the line again, after which a
  // request entry owns the way, so the engine must have finished with the
  // directory by then.
  int rld_open[int];
  bit responded[int];
  // Lines that a request entry taken under the mark is granted again as
  // soon as the first response leaves, and released with M
  bit regrant[int];

  // Refuse a third of the directory requests, which must then hold
  logic rld_ready_q = 1'b0;
  bit rld_stall = 0;
  bit ports_open = 0;
  logic rld_waiting_q = 1'b0;
  logic [$bits(rld.req_id)-1:0] rld_id_q;
  logic [$bits(rld.req_line)-1:0] rld_line_q;

  assign rld.req_ready = rst_n && rld_ready_q;

  always @(posedge clk) begin
    rld_ready_q <= !rld_stall && (ports_open || ($urandom_range(2) != 0));
    if (rst_n && rld_waiting_q &&
        (!rld.req_valid || rld.req_id != rld_id_q || rld.req_line != rld_line_q))
      fail("directory request changed before it was taken");
    rld_waiting_q <= rst_n && rld.req_valid && !rld.req_ready;
    rld_id_q <= rld.req_id;
    rld_line_q <= rld.req_line;
  end

  always @(posedge clk) begin
    if (rld.req_valid && rld.req_ready) begin
      automatic int l = int'(rld.req_line - line_n(0));
      automatic rld_rsp_t r;
      r.due  = cycle + 3;
      r.id   = rld.req_id;
      r.hit  = present.exists(l) && present[l];
      r.line = l;
      rld_ops.push_back($sformatf("%s %0d", rld.req_op.name(), l));
      if (responded.exists(l))
        fail($sformatf("%s of line %0d after its job's response", rld.req_op.name(), l));
      rld_open[l] = rld_open.exists(l) ? rld_open[l] + 1 : 1;
      unique case (rld.req_op)
        DIR_MARK:   if (r.hit) mark[l] = 1'b1;
        DIR_UNMARK: mark[l] = 1'b0;
        DIR_CLEAR: begin
          present[l] = 1'b0;
          mark[l] = 1'b0;
        end
        DIR_UPDATE: if (r.hit) perm[l] = rld.req_state;
        default: begin
        end
      endcase
      rld_q.push_back(r);
    end
  end

  // Answer from flops so the engine never samples a queue mid-update
  logic rld_rsp_valid_q = 1'b0;
  txn_t rld_rsp_id_q;
  logic rld_rsp_hit_q;
  assign rld.rsp_valid = rld_rsp_valid_q;
  assign rld.rsp_id = rld_rsp_id_q;
  assign rld.rsp_hit = rld_rsp_hit_q;
  assign rld.rsp_unknown = 1'b0;
  assign rld.rsp_way = '0;
  assign rld.rsp_state = '0;
  assign rld.rsp_marked = 1'b0;
  assign rld.rsp_victim_valid = 1'b0;
  assign rld.rsp_victim_line = '0;
  assign rld.rsp_victim_state = '0;
  assign rld.rsp_full = 1'b0;

  always @(posedge clk) begin
    rld_rsp_valid_q <= 1'b0;
    if (rld_q.size() != 0 && rld_q[0].due <= cycle) begin
      automatic rld_rsp_t r = rld_q.pop_front();
      rld_open[r.line]--;
      rld_rsp_valid_q <= 1'b1;
      rld_rsp_id_q <= r.id;
      rld_rsp_hit_q <= r.hit;
    end
  end

  // ---------------------------------------------------------------------
  // Tracker probe answers, scripted per line
  // ---------------------------------------------------------------------

  logic [2:0] probe_answer[int];
  bit kept_on_snoop[int];
  lb_id_t wb_buffer;
  int probes = 0;
  logic result_valid_q = 1'b0;
  var type (probe.result) result_q;
  int result_delay_q = 0;
  int probe_latency = 2;
  bit probe_open = 0;
  int served_count = 0;
  int served_cycle = 0;
  bit probe_seen_mark = 0;

  // The tracker fills the writeback buffer with new data once the forward
  // is reported served
  int wb_generation = 0;

  assign probe.probe_ready = rst_n;
  assign probe.result_valid = result_valid_q;
  assign probe.result = result_q;
  assign probe.result_buffer = wb_buffer;
  assign probe.result_dirty = 1'b1;

  always @(posedge clk) begin
    result_valid_q <= 1'b0;
    if (probe.probe_valid && probe.probe_ready) begin
      automatic int l = int'(line_of(probe.probe_hdr.addr) - line_n(0));
      probes++;
      if (probe_open) fail("second probe while the first is still answered");
      probe_open = 1;
      // The mark must be in place before the tracker is asked
      if (present.exists(l) && present[l] && !mark[l]) fail("probe before the snoop-pending mark");
      result_q <= type (probe.result)'(probe_answer.exists(l) ? probe_answer[l] : 3'd0);
      if (probe_answer.exists(l) && probe_answer[l] == 3'd4) probe_answer[l] = 3'd0;
      result_delay_q <= probe_latency;
    end
    if (result_delay_q != 0) begin
      result_delay_q <= result_delay_q - 1;
      if (result_delay_q == 1) result_valid_q <= 1'b1;
    end
    if (result_valid_q) probe_open = 0;
    if (rst_n && probe.served_valid) begin
      served_count++;
      served_cycle = cycle;
      wb_generation++;
    end
  end

  logic release_valid_q = 1'b0;
  fab_hdr_t release_hdr_q;
  assign probe.release_valid = release_valid_q;
  assign probe.release_hdr   = release_hdr_q;

  always @(posedge clk) if (release_valid_q && probe.release_ready) release_valid_q <= 1'b0;

  // ---------------------------------------------------------------------
  // CompAck table and socket
  // ---------------------------------------------------------------------

  int cat_busy_until[int];
  logic cat_valid_q = 1'b0;
  logic cat_busy_q = 1'b0;
  assign cat.result_valid = cat_valid_q;
  assign cat.result_busy  = cat_busy_q;

  always @(posedge clk) begin
    cat_valid_q <= cat.query_valid;
    if (cat.query_valid) begin
      automatic int l = int'(cat.query_line - line_n(0));
      cat_busy_q <= cat_busy_until.exists(l) && (cycle < cat_busy_until[l]);
    end
  end

  mesi_e sock_state[int];
  typedef struct {
    int due;
    sl_tag_t tag;
    logic data;
    mesi_e state;
  } snp_t;
  snp_t snp_q[$];
  int snoops = 0;
  int snoop_cycle[int];
  bit snoop_drop[int];
  // Lines whose socket has a WbMtoI out, so it answers every snoop with the
  // data in state I
  bit wb_out[int];

  assign sock.req_ready = rst_n;

  always @(posedge clk) begin
    if (sock.req_valid && sock.req_ready) begin
      automatic int   l = int'(line_of(sock.req_addr) - line_n(0));
      automatic snp_t s;
      snoops++;
      snoop_cycle[l] = cycle;
      snoop_drop[l] = sock.req_tag[SL_SNOOP_DROP_BIT];
      if (cat_busy_until.exists(l) && cycle < cat_busy_until[l])
        fail("snoop of a line in the CompAck table");
      if (sock.req_tag < sl_tag_t'(512)) fail("snoop tag below 512");
      s.due  = cycle + 4;
      s.tag  = sock.req_tag;
      s.data = (sock_state.exists(l) && (sock_state[l] == MESI_M)) || wb_out.exists(l);
      // A writeback completed ahead of this snoop left its data in the tracker
      if (kept_on_snoop.exists(l)) probe_answer[l] = 3'd2;
      if (s.data && !sock.req_tag[SL_SNOOP_DROP_BIT] && !used[sock.req_buffer] &&
          sock.req_buffer < 150)
        fail("snoop data into a free buffer");
      if (sock.req_opcode == SL_SNP_INV || wb_out.exists(l)) sock_state[l] = MESI_I;
      else if (s.data) sock_state[l] = MESI_S;
      s.state = sock_state.exists(l) ? sock_state[l] : MESI_I;
      snp_q.push_back(s);
    end
  end

  logic snp_valid_q = 1'b0;
  sl_tag_t snp_tag_q;
  logic snp_data_q;
  mesi_e snp_state_q;
  assign sock.rsp_valid = snp_valid_q;
  assign sock.rsp_opcode = snp_data_q ? SL_CMP : SL_RSP_I;
  assign sock.rsp_tag = snp_tag_q;
  assign sock.rsp_state = snp_state_q;
  assign sock.rsp_has_data = snp_data_q;
  assign sock.rsp_poison = 1'b0;
  assign sock.rsp_buffer = '0;

  always @(posedge clk) begin
    snp_valid_q <= 1'b0;
    if (snp_q.size() != 0 && snp_q[0].due <= cycle) begin
      automatic snp_t answer = snp_q.pop_front();
      snp_valid_q <= 1'b1;
      snp_tag_q <= answer.tag;
      snp_data_q <= answer.data;
      snp_state_q <= answer.state;
    end
  end

  // ---------------------------------------------------------------------
  // Fabric
  // ---------------------------------------------------------------------

  logic fwd_valid_q = 1'b0;
  fab_hdr_t fwd_hdr_q;
  pkt_t out_log[$];

  // The packet layer reads a data packet once the fabric gives it credit,
  // read_delay cycles after it took the packet, and then reports the read
  typedef struct {
    int     due;
    lb_id_t buffer;
    bit     release_buffer;
    int     generation;
  } read_t;
  read_t read_q[$];
  int read_delay = 4;
  int late_reads = 0;
  logic [FAB_PORTS-1:0] sent_valid_q = '0;
  lb_id_t sent_buffer_q[FAB_PORTS];

  assign sent.valid = sent_valid_q;
  for (genvar p = 0; p < FAB_PORTS; p++) begin : g_sent
    assign sent.buffer[p] = sent_buffer_q[p];
  end

  always @(posedge clk) begin
    sent_valid_q <= '0;
    if (read_q.size() != 0 && read_q[0].due <= cycle) begin
      automatic read_t r = read_q.pop_front();
      automatic int port = $urandom_range(FAB_PORTS - 1);
      if (r.buffer == wb_buffer && r.generation != wb_generation)
        fail("packet layer read a writeback buffer that the tracker had reused");
      if (r.buffer == wb_buffer && read_delay > 32) late_reads++;
      if (r.release_buffer) begin
        if (!used[r.buffer]) fail("release of a buffer not allocated");
        used[r.buffer] = 1'b0;
        reserved++;
      end
      sent_valid_q[port] <= 1'b1;
      sent_buffer_q[port] <= r.buffer;
    end
  end

  assign fab_fwd.valid = fwd_valid_q;
  assign fab_fwd.pkt = '{
          hdr: fwd_hdr_q,
          has_data: 1'b0,
          buffer: '0,
          release_buffer: 1'b0,
          buffer_class: LB_CLS_ISE
      };
  assign fab_rsp_out.ready = rst_n && ($urandom_range(3) != 0);

  always @(posedge clk) begin
    if (fwd_valid_q && fab_fwd.ready) begin
      fwd_valid_q   <= 1'b0;
      last_progress <= cycle;
    end
    if (fab_rsp_out.valid && fab_rsp_out.ready) begin
      // Free a released buffer as the packet layer does once it has read it
      if (fab_rsp_out.pkt.release_buffer) begin
        if (!fab_rsp_out.pkt.has_data) fail("buffer released by a packet without data");
        if (fab_rsp_out.pkt.buffer_class != LB_CLS_ISE)
          fail("snoop buffer released in another class");
        if (fab_rsp_out.pkt.buffer == wb_buffer)
          fail("a lent writeback buffer released by the snoop engine");
      end
      if (fab_rsp_out.pkt.has_data && !used[fab_rsp_out.pkt.buffer] &&
          fab_rsp_out.pkt.buffer != wb_buffer)
        fail("data from a free buffer");
      if (fab_rsp_out.pkt.has_data) begin
        automatic read_t r;
        r.due = cycle + read_delay;
        r.buffer = fab_rsp_out.pkt.buffer;
        r.release_buffer = fab_rsp_out.pkt.release_buffer;
        r.generation = wb_generation;
        read_q.push_back(r);
      end
      begin
        automatic int l = int'(line_of(fab_rsp_out.pkt.hdr.addr) - line_n(0));
        if (rld_open.exists(l) && rld_open[l] != 0)
          fail($sformatf("%s of line %0d before its directory update was answered",
                         fab_rsp_out.pkt.hdr.opcode.name(), l));
        responded[l] = 1'b1;
        if (regrant.exists(l)) begin
          perm[l] = {NODE_W'(0), RLD_MODIFIED};
          sock_state[l] = MESI_M;
          regrant.delete(l);
        end
      end
      out_log.push_back(fab_rsp_out.pkt);
      last_progress <= cycle;
    end
  end

  logic recall_valid_q = 1'b0;
  sl_tag_t recall_tag_q;
  line_addr_t recall_line_q;
  lb_id_t recall_buffer_q;
  bit recall_answered = 0;
  logic recall_data_q;

  assign recall.req_valid = recall_valid_q;
  assign recall.req_opcode = SL_SNP_INV;
  assign recall.req_tag = recall_tag_q;
  assign recall.req_addr = pa_of(recall_line_q);
  assign recall.req_has_data = 1'b0;
  assign recall.req_buffer = recall_buffer_q;
  assign recall.rsp_ready = rst_n;

  always @(posedge clk) begin
    if (recall_valid_q && recall.req_ready) recall_valid_q <= 1'b0;
    if (recall.rsp_valid) begin
      if (recall.rsp_tag != recall_tag_q) fail("recall answered with another tag");
      if (recall.rsp_has_data && recall.rsp_buffer != recall_buffer_q)
        fail("recall data in another buffer");
      recall_data_q   <= recall.rsp_has_data;
      recall_answered <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // Record error reports
  pa_t err_addr_log[$];
  logic [31:0] err_detail_log[$];

  always @(posedge clk) begin
    if (rst_n && err.err_valid) begin
      if (err.err_class != ERR_POISON) fail("snoop engine error logged with the wrong class");
      err_addr_log.push_back(err.err_addr);
      err_detail_log.push_back(err.err_detail);
    end
  end

  task automatic send_fwd(input fab_op_e op, input int line, input bit to_home = 0);
    fab_hdr_t h;
    h = '0;
    h.opcode = op;
    h.dst = SELF;
    h.src = HOME;
    h.req_node = to_home ? HOME : REQUESTER;
    h.req_txn = 8'd17;
    h.home_txn = 8'd33;
    h.to_home = to_home;
    h.addr = pa_of(line_n(line));
    @(posedge clk);
    responded.delete(line);
    fwd_hdr_q   <= h;
    fwd_valid_q <= 1'b1;
    @(posedge clk);
    while (fwd_valid_q) @(posedge clk);
  endtask

  task automatic expect_out(input fab_op_e op, input node_t dst, input bit to_home, input bit data,
                            input int limit = 300);
    automatic int start = cycle;
    forever begin
      foreach (out_log[i]) begin
        if (out_log[i].hdr.opcode == op && out_log[i].hdr.dst == dst) begin
          if (out_log[i].hdr.to_home != to_home)
            fail($sformatf("%s with the wrong to_home", op.name()));
          if (out_log[i].has_data != data)
            fail($sformatf("%s with the wrong data flag", op.name()));
          if (to_home && out_log[i].hdr.home_txn != 8'd33)
            fail("home response with the wrong home_txn");
          if (!to_home && out_log[i].hdr.req_txn != 8'd17) fail("response with the wrong req_txn");
          if (op == F_DATA_S && out_log[i].release_buffer)
            fail("DataS releases a buffer that the HomeData still reads");
          out_log.delete(i);
          return;
        end
      end
      @(posedge clk);
      if (cycle - start > limit) fail($sformatf("no %s to node %0d", op.name(), dst));
    end
  endtask

  task automatic settle(input string what);
    wait_cycles(80);
    if (out_log.size() != 0)
      fail($sformatf("%s: unexpected response %s", what, out_log[0].hdr.opcode.name()));
    if (u_dut.valid_q != '0) fail($sformatf("%s: engine entries left busy", what));
    for (int id = 1; id < 256; id++) begin
      if (used[id] && id != int'(wb_buffer) && id != int'(recall_buffer_q))
        fail($sformatf("%s: buffer %0d not freed", what, id));
    end
  endtask

  // Count cycles that entries spend on the directory order
  int order_cycles = 0;

  always @(posedge clk) begin
    for (int e = 0; e < 16; e++) begin
      if (u_dut.valid_q[e] && (u_dut.state_q[e] inside {JS_UPDATE, JS_UNMARK, JS_DIR_WAIT}))
        order_cycles++;
    end
  end

  // Measure the directory order of one job, sent alone with the RLD ready
  task automatic measure_order(input string what, input fab_op_e op, input int line,
                               input fab_op_e rsp, input bit data, output int added,
                               output int total);
    automatic int start;
    order_cycles = 0;
    start = cycle;
    send_fwd(op, line);
    expect_out(rsp, REQUESTER, 0, data);
    total = cycle - start;
    added = order_cycles;
    if (op == F_FWD_RD_SHARED) expect_out(F_HOME_DATA, HOME, 1, 1);
    settle(what);
    if (mark[line]) fail($sformatf("%s: mark left after the response", what));
    $display("%s: %0d cycles in the directory order, first response %0d cycles after the forward",
             what, added, total);
  endtask

  // Report the cost of the directory order
  task automatic run_order_cost();
    localparam int Rounds = 4;
    int added;
    int total;
    int sum_fwd = 0;
    int sum_inv = 0;
    int sum_inv_marked = 0;
    ports_open = 1;
    for (int round = 0; round < Rounds; round++) begin
      automatic int base = 40 + 4 * round;

      $display("case cost-fwd-own %0d: FwdRdOwn of an M line", round);
      present[base] = 1;
      sock_state[base] = MESI_M;
      measure_order("cost-fwd-own", F_FWD_RD_OWN, base, F_DATA_M, 1, added, total);
      if (added == 0) fail("FwdRdOwn with a mark hit spent no cycle on the directory");
      sum_fwd += added;

      $display("case cost-fwd-shared %0d: FwdRdShared of an M line", round);
      present[base+1] = 1;
      sock_state[base+1] = MESI_M;
      measure_order("cost-fwd-shared", F_FWD_RD_SHARED, base + 1, F_DATA_S, 1, added, total);
      if (added == 0) fail("FwdRdShared with a mark hit spent no cycle on the directory");
      sum_fwd += added;

      $display("case cost-inv %0d: Inv of an S line", round);
      present[base+2] = 1;
      sock_state[base+2] = MESI_S;
      measure_order("cost-inv", F_INV, base + 2, F_INV_ACK, 0, added, total);
      if (added == 0) fail("Inv with a mark hit spent no cycle on the directory");
      sum_inv += added;

      $display("case cost-inv-marked %0d: Inv that marks a tracker entry", round);
      present[base+3] = 1;
      sock_state[base+3] = MESI_S;
      probe_answer[base+3] = 3'd3;
      measure_order("cost-inv-marked", F_INV, base + 3, F_INV_ACK, 0, added, total);
      if (added == 0) fail("Inv that marked a tracker entry spent no cycle on the directory");
      sum_inv_marked += added;
    end
    $display("directory order cost (RLD model answers 4 cycles after it takes a request): %0.1f cycles per forward, %0.1f per Inv whose mark hit, %0.1f per Inv that marked a tracker entry",
             real'(sum_fwd) / (2 * Rounds), real'(sum_inv) / Rounds,
             real'(sum_inv_marked) / Rounds);
  endtask

  // Wait for an entry to reach a state, or to leave it
  task automatic wait_entry(input int e, input job_state_e state, input string what);
    automatic int start = cycle;
    while (!(u_dut.valid_q[e] && u_dut.state_q[e] == state)) begin
      @(posedge clk);
      if (cycle - start > 1000) fail($sformatf("case setup: %s", what));
    end
  endtask

  task automatic wait_entry_left(input int e, input job_state_e state, input string what);
    automatic int start = cycle;
    while (u_dut.valid_q[e] && u_dut.state_q[e] == state) begin
      @(posedge clk);
      if (cycle - start > 1000) fail($sformatf("case setup: %s", what));
    end
  endtask

  function automatic bit entry_has(input int e, input int line);
    return u_dut.valid_q[e] && line_of(u_dut.hdr_q[e].addr) == line_n(line);
  endfunction

  // A forward parks in a request entry, and the forward that the tracker
  // releases lands in a lower entry while the directory port is held. The
  // released job's mark would then reach the directory ahead of an unmark
  // of the parked job, and the line must stay marked throughout.
  task automatic run_park_order();
    localparam int Holder = 60;
    localparam int Lender = 61;
    localparam int Parked = 62;
    ports_open = 1;

    $display("case park-order: a released forward's mark overtakes the parked job at the directory");

    // Entry 0 waits for the CompAck table, then holds the port
    present[Holder] = 1;
    sock_state[Holder] = MESI_M;
    cat_busy_until[Holder] = 32'h7fff_ffff;
    send_fwd(F_FWD_RD_OWN, Holder);
    wait_entry(0, JS_CAT_WAIT, "first forward not waiting for the CompAck table in entry 0");

    // Entry 1 is served from a writeback and drains slowly, keeping its
    // reservation for the released forward
    read_delay = 300;
    probe_answer[Lender] = 3'd2;
    send_fwd(F_FWD_RD_OWN, Lender);
    expect_out(F_DATA_M, REQUESTER, 0, 1);
    read_delay = 4;
    if (!entry_has(1, Lender)) fail("case setup: writeback forward not in entry 1");

    // Entry 2 marks its line and is told to park after a slow probe
    present[Parked] = 1;
    sock_state[Parked] = MESI_M;
    probe_answer[Parked] = 3'd1;
    probe_latency = 60;
    send_fwd(F_FWD_RD_OWN, Parked);
    wait_entry(2, JS_PROBE_WAIT, "parking forward not probing in entry 2");
    probe_latency = 2;
    if (!mark[Parked]) fail("case setup: parking forward's line not marked");

    // Hold the port, and let entry 0's update wait there
    rld_stall = 1;
    wait_cycles(3);
    cat_busy_until[Holder] = 0;
    wait_entry(0, JS_UPDATE, "first forward's update not offered");
    wait_cycles(2);
    if (!rld.req_valid || rld.req_ready || rld.req_line != line_n(Holder))
      fail("case setup: first forward's update not held at the port");

    // Park, then release the forward once entry 1 has been freed
    wait_entry_left(2, JS_PROBE_WAIT, "parking forward's probe not answered");
    probe_answer[Parked] = 3'd0;
    begin
      automatic int start = cycle;
      while (u_dut.valid_q[1]) begin
        @(posedge clk);
        if (cycle - start > 1000) fail("case setup: writeback forward not finished");
      end
    end
    release_hdr_q <= '{
        opcode: F_FWD_RD_OWN,
        dst: SELF,
        src: HOME,
        req_node: REQUESTER,
        req_txn: 8'd17,
        home_txn: 8'd33,
        to_home: 1'b0,
        addr: pa_of(line_n(Parked)),
        ack_cnt: '0,
        stale: 1'b0,
        info: '0
    };
    responded.delete(Parked);
    release_valid_q <= 1'b1;
    wait_entry(1, JS_MARK, "released forward not marking in entry 1");
    if (!entry_has(1, Parked)) fail("case setup: released forward not in entry 1");
    if (!mark[Parked]) fail("parked forward's line unmarked before its release was served");

    // Open the port: entry 0 goes first, then the lower entries in turn
    wait_cycles(4);
    rld_stall = 0;
    expect_out(F_DATA_M, REQUESTER, 0, 1);
    expect_out(F_DATA_M, REQUESTER, 0, 1);
    settle("park-order");
    if (!snoop_cycle.exists(Parked)) fail("released forward did not snoop the socket");
    if (mark[Parked] || mark[Holder]) fail("a mark outlived its forward's response");
    if (perm[Parked][1:0] != RLD_INVALID) fail("owned-away line left with a permission");
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    wb_buffer = 8'd77;
    recall_buffer_q = 8'd88;
    wait_cycles(4);
    rst_n <= 1'b1;
    wait_cycles(30);

    if (test_name == "ise_park_order") begin
      run_park_order();
      $display("PASS %s", test_name);
      $finish;
      forever @(posedge clk);
    end

    if (test_name == "ise_dir_order_cost") begin
      run_order_cost();
      if ($countones(~u_dut.valid_q & u_dut.reserved_q) > IdleReserveMax)
        fail("idle entries hold more pool reservations than the class minimum after the cases");
      $display("PASS %s", test_name);
      $finish;
      // Hold here, because $finish takes effect only at the end of the step
      forever @(posedge clk);
    end

    $display("case idle-reserve: idle entries hold at most %0d pool reservations", IdleReserveMax);
    if (reserved > IdleReserveMax)
      fail($sformatf("idle engine holds %0d pool reservations", reserved));

    $display("case fwd-shared: snoop with SnpData, DataS to the requester, the line to the home");
    present[1] = 1;
    sock_state[1] = MESI_M;
    send_fwd(F_FWD_RD_SHARED, 1);
    expect_out(F_DATA_S, REQUESTER, 0, 1);
    expect_out(F_HOME_DATA, HOME, 1, 1);
    settle("fwd-shared");
    if (!present[1] || mark[1]) fail("shared line not kept unmarked in the directory");
    if (sock_state[1] != MESI_S) fail("SnpData not used for FwdRdShared");
    if (perm[1][1:0] != RLD_SHARED) fail("shared line not left with S after the socket kept S");

    $display("case fwd-shared-wb-out: the socket answers FwdRdShared's snoop in state I, its WbMtoI out");
    present[21] = 1;
    perm[21] = {NODE_W'(0), RLD_MODIFIED};
    sock_state[21] = MESI_I;
    wb_out[21] = 1;
    send_fwd(F_FWD_RD_SHARED, 21);
    expect_out(F_DATA_S, REQUESTER, 0, 1);
    expect_out(F_HOME_DATA, HOME, 1, 1);
    settle("fwd-shared-wb-out");
    if (!snoop_cycle.exists(21)) fail("forward with the writeback out did not snoop the socket");
    if (mark[21]) fail("forward with the writeback out left the mark");
    if (present[21] && perm[21][1:0] != RLD_INVALID)
      fail("shared forward answered in state I left the written-back line with a permission");
    wb_out.delete(21);

    $display("case fwd-own: snoop with SnpInv, DataM to the requester, line cleared");
    present[2] = 1;
    sock_state[2] = MESI_M;
    send_fwd(F_FWD_RD_OWN, 2);
    expect_out(F_DATA_M, REQUESTER, 0, 1);
    settle("fwd-own");
    if (present[2] && perm[2][1:0] != RLD_INVALID) fail("owned-away line left with a permission");

    $display("case fwd-writeback: a forward served from a writeback entry");
    probe_answer[3] = 3'd2;
    send_fwd(F_FWD_RD_OWN, 3);
    expect_out(F_DATA_M, REQUESTER, 0, 1);
    if (served_count != 0) fail("served signalled before the packet layer read the buffer");
    wait_cycles(60);
    if (served_count != 1) fail("served not signalled");
    if (snoop_cycle.exists(3)) fail("socket snooped for a forward served from a writeback");
    settle("fwd-writeback");

    $display("case fwd-writeback-late: the fabric holds the data packet back for 100 cycles");
    read_delay = 100;
    probe_answer[12] = 3'd2;
    begin
      automatic int taken;
      send_fwd(F_FWD_RD_OWN, 12);
      expect_out(F_DATA_M, REQUESTER, 0, 1);
      taken = cycle;
      wait_cycles(150);
      if (served_count != 2) fail("served not signalled after the late read");
      if (served_cycle < taken + 100) fail("served signalled before the packet layer read the buffer");
      if (late_reads != 1) fail("the late read was not made");
    end
    read_delay = 4;
    settle("fwd-writeback-late");

    $display("case fwd-parked: a parked forward takes no snoop and comes back on release");
    present[4] = 1;
    sock_state[4] = MESI_M;
    probe_answer[4] = 3'd1;
    send_fwd(F_FWD_RD_OWN, 4);
    settle("fwd-parked");
    if (snoop_cycle.exists(4)) fail("parked forward snooped the socket");
    if (!mark[4]) fail("parked forward's line unmarked before the forward was served");
    probe_answer[4]   = 3'd0;
    cat_busy_until[4] = cycle + 60;
    release_hdr_q <= '{
        opcode: F_FWD_RD_OWN,
        dst: SELF,
        src: HOME,
        req_node: REQUESTER,
        req_txn: 8'd17,
        home_txn: 8'd33,
        to_home: 1'b0,
        addr: pa_of(line_n(4)),
        ack_cnt: '0,
        stale: 1'b0,
        info: '0
    };
    responded.delete(4);
    release_valid_q <= 1'b1;
    expect_out(F_DATA_M, REQUESTER, 0, 1);
    if (snoop_cycle[4] < cat_busy_until[4]) fail("released forward snooped before the CompAck");
    settle("fwd-release");
    if (mark[4]) fail("released forward left the mark");

    $display("case fwd-retry: a retry answer is probed again");
    present[5] = 1;
    sock_state[5] = MESI_M;
    probe_answer[5] = 3'd4;
    send_fwd(F_FWD_RD_SHARED, 5);
    expect_out(F_DATA_S, REQUESTER, 0, 1);
    expect_out(F_HOME_DATA, HOME, 1, 1);
    settle("fwd-retry");

    $display("case fwd-pair: two forwards probe one at a time while the first is answered slowly");
    probe_latency = 10;
    present[13] = 1;
    sock_state[13] = MESI_M;
    present[14] = 1;
    sock_state[14] = MESI_M;
    begin
      automatic int probes_before = probes;
      send_fwd(F_FWD_RD_SHARED, 13);
      send_fwd(F_FWD_RD_SHARED, 14);
      expect_out(F_DATA_S, REQUESTER, 0, 1);
      expect_out(F_DATA_S, REQUESTER, 0, 1);
      expect_out(F_HOME_DATA, HOME, 1, 1);
      expect_out(F_HOME_DATA, HOME, 1, 1);
      if (probes - probes_before != 2) fail("the two forwards were not probed once each");
    end
    probe_latency = 2;
    settle("fwd-pair");

    $display("case fwd-kept: a snoop answered without data is served from the kept writeback");
    present[17] = 1;
    sock_state[17] = MESI_I;
    kept_on_snoop[17] = 1;
    begin
      automatic int probes_before = probes;
      automatic int served_before = served_count;
      send_fwd(F_FWD_RD_OWN, 17);
      expect_out(F_DATA_M, REQUESTER, 0, 1);
      wait_cycles(60);
      if (!snoop_cycle.exists(17)) fail("kept forward did not snoop the socket first");
      if (probes - probes_before != 2) fail("kept forward not probed again after the answer");
      if (served_count != served_before + 1) fail("kept forward not reported served");
    end
    settle("fwd-kept");
    if (mark[17]) fail("kept forward left the mark");
    if (present[17] && perm[17][1:0] != RLD_INVALID) fail("kept forward left the line with a permission");

    $display("case fwd-kept-shared: the same for FwdRdShared, DataS and the line to the home");
    present[18] = 1;
    sock_state[18] = MESI_I;
    kept_on_snoop[18] = 1;
    send_fwd(F_FWD_RD_SHARED, 18);
    expect_out(F_DATA_S, REQUESTER, 0, 1);
    expect_out(F_HOME_DATA, HOME, 1, 1);
    settle("fwd-kept-shared");
    if (mark[18]) fail("kept shared forward left the mark");
    if (present[18] && perm[18][1:0] != RLD_INVALID)
      fail("kept shared forward left the written-back line with a permission");

    $display("case fwd-writeback-shared: FwdRdShared served from a writeback held under the mark");
    present[20] = 1;
    perm[20] = {NODE_W'(0), RLD_MODIFIED};
    sock_state[20] = MESI_I;
    probe_answer[20] = 3'd2;
    send_fwd(F_FWD_RD_SHARED, 20);
    expect_out(F_DATA_S, REQUESTER, 0, 1);
    expect_out(F_HOME_DATA, HOME, 1, 1);
    settle("fwd-writeback-shared");
    if (snoop_cycle.exists(20)) fail("socket snooped for a shared forward served from a writeback");
    if (mark[20]) fail("shared forward served from a writeback left the mark");
    if (present[20] && perm[20][1:0] != RLD_INVALID)
      fail("shared forward served from a writeback left the line with a permission");

    $display("case fwd-lost: a snoop answered without data and nothing kept gets ErrRsp");
    present[19] = 1;
    sock_state[19] = MESI_I;
    send_fwd(F_FWD_RD_OWN, 19);
    expect_out(F_ERR_RSP, REQUESTER, 0, 0);
    settle("fwd-lost");
    if (mark[19]) fail("lost forward left the mark");
    if (err_addr_log.size() != 1 || err_addr_log[0] != pa_of(line_n(19)) || err_detail_log[0] != 32'd2)
      fail($sformatf("lost forward logged %0d errors, first at %h", err_addr_log.size(),
                     err_addr_log.size() > 0 ? err_addr_log[0] : '0));
    err_addr_log.delete();
    err_detail_log.delete();

    $display("case rld-hold: a refused directory request holds while a lower entry wants the port");
    present[15] = 1;
    sock_state[15] = MESI_M;
    present[16] = 1;
    sock_state[16] = MESI_M;
    send_fwd(F_FWD_RD_SHARED, 15);
    wait_cycles(8);
    rld_stall = 1;
    send_fwd(F_FWD_RD_SHARED, 16);
    wait_cycles(60);
    rld_stall = 0;
    expect_out(F_DATA_S, REQUESTER, 0, 1);
    expect_out(F_DATA_S, REQUESTER, 0, 1);
    expect_out(F_HOME_DATA, HOME, 1, 1);
    expect_out(F_HOME_DATA, HOME, 1, 1);
    settle("rld-hold");

    $display("case inv-miss: an Inv for a line the node never held is acked without a snoop");
    send_fwd(F_INV, 6);
    expect_out(F_INV_ACK, REQUESTER, 0, 0);
    settle("inv-miss");
    if (snoop_cycle.exists(6)) fail("Inv on a directory miss snooped the socket");

    $display("case inv-hit: an Inv snoops out the copy, acks the home when to_home is set");
    present[7] = 1;
    sock_state[7] = MESI_S;
    send_fwd(F_INV, 7, 1);
    expect_out(F_INV_ACK, HOME, 1, 0);
    settle("inv-hit");
    if (!snoop_cycle.exists(7)) fail("Inv on a hit did not snoop");
    if (present[7] && perm[7][1:0] != RLD_INVALID) fail("invalidated line left with a permission");

    $display("case inv-marked: an Inv that marks a tracker entry leaves the way to the tracker");
    present[8] = 1;
    sock_state[8] = MESI_S;
    probe_answer[8] = 3'd3;
    send_fwd(F_INV, 8);
    expect_out(F_INV_ACK, REQUESTER, 0, 0);
    settle("inv-marked");
    if (!present[8]) fail("Inv cleared a way that a tracker entry holds");

    $display("case inv-retry: an Inv that meets a recall still snooping waits and retries");
    present[11] = 1;
    sock_state[11] = MESI_S;
    probe_answer[11] = 3'd4;
    begin
      automatic int probes_before = probes;
      send_fwd(F_INV, 11);
      expect_out(F_INV_ACK, REQUESTER, 0, 0);
      if (probes - probes_before < 2) fail("Inv not probed again after a retry");
    end
    settle("inv-retry");

    $display("case inv-wb-out: an Inv whose socket answers with the data of its WbMtoI drops the data");
    present[22] = 1;
    perm[22] = {NODE_W'(0), RLD_MODIFIED};
    sock_state[22] = MESI_I;
    wb_out[22] = 1;
    send_fwd(F_INV, 22);
    expect_out(F_INV_ACK, REQUESTER, 0, 0);
    settle("inv-wb-out");
    if (!snoop_cycle.exists(22)) fail("Inv with the writeback out did not snoop the socket");
    if (!snoop_drop[22])
      fail("Inv's snoop, answered with data, named a buffer the engine does not own");
    if (present[22] && perm[22][1:0] != RLD_INVALID) fail("invalidated line left with a permission");
    wb_out.delete(22);

    $display("case fwd-own-regrant: a way granted again after the DataM keeps the tracker's M");
    present[23] = 1;
    perm[23] = {NODE_W'(0), RLD_MODIFIED};
    sock_state[23] = MESI_M;
    // The socket's RdOwn, taken under the mark, is granted and released
    regrant[23] = 1;
    send_fwd(F_FWD_RD_OWN, 23);
    expect_out(F_DATA_M, REQUESTER, 0, 1);
    settle("fwd-own-regrant");
    if (perm[23][1:0] != RLD_MODIFIED) fail("the engine overwrote the state of a way granted again");
    if (mark[23]) fail("the engine's mark outlived its response");

    $display("case fwd-shared-regrant: the same after DataS, with the Upgrade granted M");
    present[24] = 1;
    perm[24] = {NODE_W'(0), RLD_MODIFIED};
    sock_state[24] = MESI_M;
    regrant[24] = 1;
    send_fwd(F_FWD_RD_SHARED, 24);
    expect_out(F_DATA_S, REQUESTER, 0, 1);
    expect_out(F_HOME_DATA, HOME, 1, 1);
    settle("fwd-shared-regrant");
    if (perm[24][1:0] != RLD_MODIFIED) fail("the engine overwrote the state of a way granted again");
    if (mark[24]) fail("the engine's mark outlived its response");

    $display("case inv-regrant: the same after the InvAck");
    present[25] = 1;
    perm[25] = {NODE_W'(0), RLD_SHARED};
    sock_state[25] = MESI_S;
    regrant[25] = 1;
    send_fwd(F_INV, 25);
    expect_out(F_INV_ACK, REQUESTER, 0, 0);
    settle("inv-regrant");
    if (perm[25][1:0] != RLD_MODIFIED) fail("the engine overwrote the state of a way granted again");
    if (mark[25]) fail("the engine's mark outlived its response");

    $display("case fwd-home: a recall from the home's eviction buffer sends the line home");
    present[9] = 1;
    sock_state[9] = MESI_M;
    send_fwd(F_FWD_RD_OWN, 9, 1);
    expect_out(F_HOME_DATA, HOME, 1, 1);
    settle("fwd-home");

    $display("case recall: a directory victim is recalled into the tracker's buffer");
    sock_state[10] = MESI_M;
    used[recall_buffer_q] = 1'b1;
    recall_tag_q   <= sl_tag_t'(130);
    recall_line_q  <= line_n(10);
    recall_valid_q <= 1'b1;
    begin
      automatic int start = cycle;
      while (!recall_answered) begin
        @(posedge clk);
        if (cycle - start > 300) fail("recall not answered");
      end
    end
    if (!recall_data_q) fail("recall of an M line without data");
    settle("recall");

    if ($countones(~u_dut.valid_q & u_dut.reserved_q) > IdleReserveMax)
      fail("idle entries hold more pool reservations than the class minimum after the cases");
    $display("PASS %s", test_name);
    $finish;
  end

  always @(posedge clk) begin
    if ($test$plusargs("trace")) begin
      for (int e = 0; e < 16; e++)
      if (u_dut.valid_q[e])
        $display("%0d e%0d %s %s", cycle, e, u_dut.state_q[e].name(), u_dut.job_q[e].name());
      if (recall.req_valid) $display("%0d recall req ready %0d", cycle, recall.req_ready);
      if (sock.req_valid && sock.req_ready)
        $display("%0d snoop tag %0d line %0d", cycle, sock.req_tag, line_of(sock.req_addr) - line_n(0));
      if (sock.rsp_valid) $display("%0d snoop answer tag %0d", cycle, sock.rsp_tag);
      if (rld.req_valid)
        $display("%0d rld req id %h line %0d ready %0d", cycle, rld.req_id,
                 rld.req_line - line_n(0), rld.req_ready);
      if (rld.rsp_valid) $display("%0d rld rsp id %h", cycle, rld.rsp_id);
    end
  end

endmodule
