// Uncached path unit testbench

module tb_ucm;
  import bnc_pkg::*;

  // Figures from the specification
  localparam int unsigned NodeId = 2;
  localparam int unsigned TargetTagBase = 128;
  localparam int unsigned TargetTags = 8;
  localparam int unsigned TimeoutReset = 8192;
  localparam int unsigned TimeoutSlack = 64;
  localparam int unsigned RequestCredits = 8;

  // Testbench knobs
  localparam int unsigned Registers = 4;
  localparam int unsigned RefusedRegister = 3;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned StallCycles = 5000;

  // Address regions, chosen by bits 45:40
  localparam logic [5:0] RegionLocalUc = 6'h01;
  localparam logic [5:0] RegionLocalCoherent = 6'h02;
  localparam logic [5:0] RegionElsewhere = 6'h03;
  localparam logic [5:0] RegionOddFirewall = 6'h04;
  localparam logic [5:0] RegionNoMatch = 6'h05;
  localparam logic [5:0] RegionRemote = 6'h10;

  typedef enum int {
    KIND_READ,
    KIND_WRITE,
    KIND_MESSAGE
  } kind_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  bnc_cfg_if cfg ();
  bnc_sreq_if req ();
  bnc_scmp_if cmp ();
  bnc_pkt_if fab_req ();
  bnc_pkt_if fab_rsp_in ();
  bnc_pkt_if fab_req_in ();
  bnc_pkt_if fab_rsp ();
  bnc_amap_if amap ();
  bnc_uc_sock_if sock ();
  bnc_lb_ctl_if lb ();
  bnc_err_if err ();

  bnc_ucm u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .req       (req),
      .cmp       (cmp),
      .fab_req   (fab_req),
      .fab_rsp_in(fab_rsp_in),
      .fab_req_in(fab_req_in),
      .fab_rsp   (fab_rsp),
      .amap      (amap),
      .sock      (sock),
      .lb        (lb),
      .err       (err)
  );

  // -----------------------------------------------------------------
  // Run state
  // -----------------------------------------------------------------

  string test_name = "tb_ucm";
  longint cycle = 0;
  longint last_progress = 0;
  int unsigned errors = 0;
  int unsigned seed = 1;

  int unsigned ready_percent = 100;
  int unsigned grant_percent = 100;
  int unsigned answer_delay_max = 4;
  int unsigned socket_delay_max = 4;
  logic [UC_TIMEOUT_W-1:0] timeout_cycles = UC_TIMEOUT_W'(TimeoutReset);

  task automatic fail(input string what);
    $display("FAIL %s: cycle %0d: %s", test_name, cycle, what);
    errors++;
  endtask

  task automatic check(input bit ok, input string what);
    if (!ok) fail(what);
  endtask

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic pa_t make_addr(input logic [5:0] region, input int unsigned node,
                                    input int unsigned register);
    return {region, 23'(node), 11'h0, 3'(register), 3'b000};
  endfunction

  function automatic int unsigned register_of(input pa_t addr);
    return int'(addr[5:3]);
  endfunction

  function automatic logic [63:0] merge(input logic [63:0] old, input logic [63:0] data,
                                        input logic [7:0] enables);
    logic [63:0] result = old;
    for (int b = 0; b < 8; b++) if (enables[b]) result[b*8+:8] = data[b*8+:8];
    return result;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL %s: watchdog after %0d cycles", test_name, cycle);
      $fatal(1);
    end
    if (cycle - last_progress > StallCycles) begin
      $display("FAIL %s: watchdog, no progress since cycle %0d", test_name, last_progress);
      $fatal(1);
    end
  end

  // Configuration
  assign cfg.enable = 1'b1;
  assign cfg.node_id = node_t'(NodeId);
  assign cfg.node_count = NODE_COUNT_W'(MAX_NODES);
  assign cfg.route = '0;
  assign cfg.replay_timeout = '0;
  assign cfg.replay_limit = '0;
  assign cfg.running = rst_n;
  assign cfg.uc_timeout = timeout_cycles;

  // -----------------------------------------------------------------
  // Address map of the target, per the specification's rules
  // -----------------------------------------------------------------

  // Region 1 is uncached and homed here, 2 coherent and homed here, 3
  // uncached and homed on node 5, 4 uncached and homed here with a firewall
  // that refuses odd nodes, and every other region matches no range
  task automatic map_model(input pa_t addr, input node_t src, output amap_status_e status,
                           output logic uncached);
    logic [5:0] region = addr[45:40];
    uncached = region != RegionLocalCoherent;
    case (region)
      RegionLocalUc, RegionLocalCoherent: status = AMAP_LOCAL;
      RegionElsewhere: status = AMAP_OK;
      RegionOddFirewall: status = src[0] ? AMAP_FIREWALL : AMAP_LOCAL;
      default: status = AMAP_NO_MATCH;
    endcase
  endtask

  logic  map_s1_valid = 1'b0;
  pa_t   map_s1_addr;
  node_t map_s1_src;

  always @(posedge clk) begin
    amap_status_e status;
    logic uncached;
    map_model(map_s1_addr, map_s1_src, status, uncached);
    amap.result_valid <= map_s1_valid;
    amap.result_status <= status;
    amap.result_uncached <= uncached;
    amap.result_home <= node_t'(NodeId);
    map_s1_valid <= rst_n && amap.lookup_valid;
    map_s1_addr <= amap.lookup_addr;
    map_s1_src <= amap.lookup_src;
  end

  // -----------------------------------------------------------------
  // Line buffer pool model
  // -----------------------------------------------------------------

  // Classes UC and UC_RD as the pool counts them: reservations, and buffers
  // handed over with a reservation behind them. Write data is held in class
  // UC and read data in class UC_RD.
  int usage = 0;
  int read_usage = 0;
  bit buffer_used[256];
  lb_class_e buffer_class_of[256];
  logic [63:0] buffer_data[256];

  function automatic int take_buffer(input lb_class_e cls);
    int start = $urandom_range(255, 0);
    for (int i = 0; i < 256; i++) begin
      int id = (start + i) % 256;
      if (!buffer_used[id]) begin
        buffer_used[id] = 1'b1;
        buffer_class_of[id] = cls;
        return id;
      end
    end
    return -1;
  endfunction

  task automatic give_back(input int id, input lb_class_e cls, input string who);
    if (id < 0 || id > 255 || !buffer_used[id]) begin
      fail($sformatf("%s frees buffer %0d, not in use", who, id));
    end else begin
      buffer_used[id] = 1'b0;
      if (cls != buffer_class_of[id])
        fail($sformatf("%s frees buffer %0d in class %s, held in %s", who, id, cls.name(),
                       buffer_class_of[id].name()));
    end
    if (cls == LB_CLS_UC_RD) read_usage--;
    else usage--;
    if (usage < 0 || read_usage < 0) fail($sformatf("%s takes class %s below zero", who, cls.name()));
  endtask

  int next_alloc_id = 0;
  bit alloc_taken = 1'b0;
  bit grant_roll = 1'b1;

  lb_class_e grant_class_q;

  // Answer a reservation request in the next cycle, as the pool does
  always @(posedge clk) begin
    lb.reserve_grant <= rst_n && lb.reserve_valid && grant_roll;
    grant_class_q    <= lb.reserve_class;
  end

  assign lb.alloc_grant = rst_n && grant_roll && lb.alloc_valid && next_alloc_id >= 0;
  assign lb.alloc_id = lb_id_t'(next_alloc_id);

  // Keep the next buffer number aside until the unit takes it
  always @(negedge clk) begin
    grant_roll = chance(grant_percent);
    if (alloc_taken) next_alloc_id = -1;
    alloc_taken = 1'b0;
    if (next_alloc_id < 0) next_alloc_id = take_buffer(LB_CLS_UC_RD);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (lb.reserve_grant) begin
        check(grant_class_q == LB_CLS_UC_RD, "reservation outside class UC_RD");
        read_usage++;
      end
      if (lb.alloc_valid && lb.alloc_grant) begin
        check(lb.alloc_class == LB_CLS_UC_RD, "allocation outside class UC_RD");
        check(read_usage > 0, "allocation without a reservation");
        alloc_taken = 1'b1;
      end
      if (lb.free_valid) begin
        give_back(int'(lb.free_id), lb.free_class, "the unit");
      end
      if (lb.cancel_valid) begin
        check(lb.cancel_class == LB_CLS_UC_RD, "cancel outside class UC_RD");
        read_usage--;
        if (read_usage < 0) fail("cancel takes class UC_RD below zero");
      end
    end
  end

  // -----------------------------------------------------------------
  // Error reports
  // -----------------------------------------------------------------

  typedef struct {
    err_class_e err_class;
    pa_t addr;
    logic [31:0] detail;
  } report_t;

  report_t reports_expected[$];
  int unsigned reports_seen = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      check(err.event_pulse == '0, "event pulse from the uncached unit");
      if (err.err_valid) begin
        automatic int found = -1;
        reports_seen++;
        foreach (reports_expected[i]) begin
          if (found < 0 && reports_expected[i].err_class == err.err_class
              && reports_expected[i].addr == err.err_addr
              && reports_expected[i].detail == err.err_detail)
            found = i;
        end
        if (found < 0)
          fail($sformatf(
               "unexpected report class %s address %h detail %h",
               err.err_class.name(),
               err.err_addr,
               err.err_detail
               ));
        else reports_expected.delete(found);
      end
    end
  end

  // -----------------------------------------------------------------
  // Source side: the link agent's dispatch and the socket's completions
  // -----------------------------------------------------------------

  typedef struct {
    int tag;
    kind_e kind;
    int unsigned dest;
    pa_t addr;
    logic [7:0] info;
    logic [63:0] data;
    bit expect_error;
    logic [63:0] expect_value;
    longint issued;
    longint completed;
  } source_op_t;

  source_op_t source_ops[int];
  bit tag_owed[256];
  logic [63:0] source_ref[32][Registers];
  bit dead[32];
  int unsigned source_issued = 0;
  int unsigned source_completed = 0;

  // Socket-order queue of every destination, as the targets must see it
  source_op_t dest_queue[32][$];

  function automatic int free_tag();
    int start = $urandom_range(255, 0);
    for (int i = 0; i < 256; i++) begin
      int t = (start + i) % 256;
      if (!tag_owed[t]) return t;
    end
    return -1;
  endfunction

  // Write buffers follow their operations in write order, as the link agent
  // hands them over once the socket's data is in
  typedef struct {
    int tag;
    int buffer;
    pa_t addr;
    int unsigned dest;
    longint due;
  } write_data_t;

  write_data_t data_queue[$];
  int unsigned data_delay_max = 0;
  bit data_held = 0;
  bit req_busy = 0;

  task automatic req_acquire();
    while (req_busy) @(negedge clk);
    req_busy = 1'b1;
  endtask

  // Offer each write buffer once it is due, between the operations
  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && !req_busy && !data_held && data_queue.size() > 0 && data_queue[0].due <= cycle)
      begin
        write_data_t item;
        item = data_queue.pop_front();
        req_busy = 1'b1;
        req.valid = 1'b1;
        req.opcode = SL_UC_WR;
        req.tag = sl_tag_t'(item.tag);
        req.addr = item.addr;
        req.home = node_t'(item.dest);
        req.info = '0;
        req.has_data = 1'b1;
        req.buffer = lb_id_t'(item.buffer);
        do @(posedge clk); while (!req.ready && rst_n);
        @(negedge clk);
        req.valid = 1'b0;
        req.has_data = 1'b0;
        req_busy = 1'b0;
      end
    end
  end

  task automatic source_issue(input kind_e kind, input int unsigned dest,
                              input int unsigned register, input logic [7:0] info,
                              input logic [63:0] data, output int tag);
    source_op_t op;
    int buffer = 0;
    tag = free_tag();
    while (tag < 0) begin
      @(negedge clk);
      tag = free_tag();
    end
    op.tag = tag;
    op.kind = kind;
    op.dest = dest;
    op.addr = make_addr(RegionRemote, dest, register);
    op.info = info;
    op.data = data;
    op.expect_error = 1'b0;
    op.expect_value = '0;
    op.completed = -1;

    // Work out the outcome from socket order alone
    if (dead[dest] || (register == RefusedRegister && kind != KIND_MESSAGE)) begin
      op.expect_error = 1'b1;
    end else if (kind == KIND_WRITE) begin
      source_ref[dest][register] = merge(source_ref[dest][register], data, info);
    end else if (kind == KIND_READ) begin
      op.expect_value = source_ref[dest][register];
    end
    if (dead[dest]) begin
      reports_expected.push_back('{ERR_TIMEOUT, op.addr, 32'h100 | dest});
    end

    // Hand a write its data buffer from the link agent's UC stock
    if (kind == KIND_WRITE) begin
      buffer = take_buffer(LB_CLS_UC);
      buffer_data[buffer] = data;
      usage++;
    end

    tag_owed[tag] = 1'b1;
    @(negedge clk);
    if (source_credits == 0) credit_waits++;
    while (source_credits == 0) @(negedge clk);
    req_acquire();
    req.valid = 1'b1;
    req.opcode = kind == KIND_READ ? SL_UC_RD : kind == KIND_WRITE ? SL_UC_WR : SL_INT_MSG;
    req.tag = sl_tag_t'(tag);
    req.addr = op.addr;
    req.home = node_t'(dest);
    req.info = info;
    req.has_data = 1'b0;
    req.buffer = '0;
    do @(posedge clk); while (!req.ready);
    op.issued = cycle;
    source_ops[tag] = op;
    dest_queue[dest].push_back(op);
    source_issued++;
    last_progress = cycle;
    if (kind == KIND_WRITE) begin
      data_queue.push_back('{tag: tag, buffer: buffer, addr: op.addr, dest: dest,
                             due: cycle + longint'($urandom_range(data_delay_max, 0))});
    end
    @(negedge clk);
    req.valid = 1'b0;
    req_busy = 1'b0;
  endtask

  // Socket REQ credits of the link agent. An operation keeps its credit
  // until the unit reports its entry freed.
  int source_credits = RequestCredits;
  int unsigned credit_waits = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      source_credits = RequestCredits;
    end else begin
      source_credits += int'(sock.source_freed);
      if (req.valid && req.ready && !req.has_data) source_credits--;
      check(source_credits >= 0 && source_credits <= int'(RequestCredits), $sformatf(
            "%0d REQ credits after the freed count, %0d given", source_credits, RequestCredits));
    end
  end

  // Completions, taken with random backpressure. The link agent queues up to
  // four completions that may carry data, and that queue drains only while
  // the socket returns DAT credit.
  localparam int DataQueueDepth = 4;
  bit data_hold = 0;
  int data_queued = 0;
  logic cmp_may_data;

  assign cmp_may_data = cmp.has_data || cmp.error;

  always @(negedge clk)
    cmp.ready = chance(ready_percent) && !(cmp_may_data && data_queued == DataQueueDepth);

  always @(posedge clk) begin
    if (!rst_n) begin
      data_queued <= 0;
      cmp.data_room <= 1'b0;
    end else begin
      data_queued <= data_queued + int'(cmp.valid && cmp.ready && cmp_may_data)
          - int'(data_queued > 0 && !data_hold && chance(50));
      cmp.data_room <= (data_queued + int'(cmp.valid && cmp_may_data)) < DataQueueDepth - 1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && cmp.valid && cmp.ready) begin
      automatic int tag = int'(cmp.tag);
      if (!source_ops.exists(tag)) begin
        fail($sformatf("completion of tag %0d, which has none owed", tag));
      end else begin
        automatic source_op_t op = source_ops[tag];
        check(cmp.addr == op.addr && cmp.state == MESI_I && !cmp.keep_buffer, $sformatf(
              "completion of tag %0d names address %h state %0d", tag, cmp.addr, cmp.state));
        if (op.kind != KIND_READ) begin
          check(!cmp.has_data && !cmp.error, $sformatf(
                "posted tag %0d completes with data or error", tag));
        end else if (op.expect_error) begin
          check(cmp.error && !cmp.has_data, $sformatf(
                "failed read tag %0d completes without error", tag));
        end else begin
          check(cmp.has_data && !cmp.error && cmp.buffer_class == LB_CLS_UC_RD, $sformatf(
                "read tag %0d completes without data", tag));
          if (cmp.has_data) begin
            check(buffer_data[cmp.buffer] == op.expect_value, $sformatf(
                  "read tag %0d of %h returns %h, expected %h",
                  tag,
                  op.addr,
                  buffer_data[cmp.buffer],
                  op.expect_value
                  ));
          end
        end
        if (cmp.has_data) give_back(int'(cmp.buffer), cmp.buffer_class, "the link agent");
        source_ops.delete(tag);
        tag_owed[tag] = 1'b0;
        source_completed++;
        last_progress = cycle;
      end
    end
  end

  // -----------------------------------------------------------------
  // Remote targets answering the source
  // -----------------------------------------------------------------

  typedef struct {
    longint due;
    fab_hdr_t hdr;
    logic [63:0] value;
  } answer_t;

  answer_t answers[$];
  logic [63:0] remote_reg[32][Registers];
  bit remote_busy[32];
  int unsigned remote_packets[32];
  int unsigned answers_delivered[32];
  int unsigned remote_delay[32];
  fab_hdr_t dropped[32];
  logic [7:0] remote_vector[32][$];

  always @(negedge clk) fab_req.ready = chance(ready_percent);

  always @(posedge clk) begin
    if (rst_n && fab_req.valid && fab_req.ready) begin
      automatic fab_hdr_t hdr = fab_req.pkt.hdr;
      automatic int unsigned dest = int'(hdr.dst);
      last_progress = cycle;
      remote_packets[dest]++;
      check(hdr.src == node_t'(NodeId) && hdr.req_node == node_t'(NodeId) && !hdr.to_home,
            $sformatf("request to %0d names source %0d", dest, hdr.src));
      check(!remote_busy[dest], $sformatf("second request outstanding to node %0d", dest));
      if (dest_queue[dest].size() == 0) begin
        fail($sformatf("request to node %0d that the socket never sent", dest));
      end else begin
        automatic source_op_t op = dest_queue[dest].pop_front();
        automatic
        kind_e
        kind = hdr.opcode == F_UC_RD ? KIND_READ : hdr.opcode == F_UC_WR ? KIND_WRITE
            : KIND_MESSAGE;
        answer_t answer;
        automatic int unsigned register = register_of(hdr.addr);
        check(source_ops.exists(op.tag) || op.kind != KIND_READ, "packet of a completed read");
        check(kind == op.kind && hdr.addr == op.addr && hdr.info == op.info, $sformatf(
              "node %0d gets %s %h, socket order expects tag %0d %h",
              dest,
              hdr.opcode.name(),
              hdr.addr,
              op.tag,
              op.addr
              ));
        check(fab_req.pkt.has_data == (kind == KIND_WRITE), "write data flag");
        if (kind == KIND_WRITE) begin
          check(fab_req.pkt.release_buffer && fab_req.pkt.buffer_class == LB_CLS_UC,
                "write buffer not released in class UC");
          check(buffer_data[fab_req.pkt.buffer] == op.data, "write data");
        end
        answer.hdr = '{
            opcode: F_UC_ACK,
            dst: node_t'(NodeId),
            src: node_t'(dest),
            req_node: hdr.req_node,
            req_txn: hdr.req_txn,
            home_txn: '0,
            to_home: 1'b0,
            addr: hdr.addr,
            ack_cnt: '0,
            stale: 1'b0,
            info: '0
        };
        answer.value = '0;
        if (dead[dest]) begin
          dropped[dest] = answer.hdr;
          if (kind == KIND_READ) dropped[dest].opcode = F_UC_DATA;
        end else begin
          if (kind != KIND_MESSAGE && register == RefusedRegister) begin
            answer.hdr.opcode = F_UC_ERR;
          end else if (kind == KIND_WRITE) begin
            remote_reg[dest][register] =
                merge(remote_reg[dest][register], buffer_data[fab_req.pkt.buffer], hdr.info);
          end else if (kind == KIND_READ) begin
            answer.hdr.opcode = F_UC_DATA;
            answer.value = remote_reg[dest][register];
          end else begin
            remote_vector[dest].push_back(hdr.info);
          end
          answer.due = cycle + remote_delay[dest] + $urandom_range(answer_delay_max, 1);
          remote_busy[dest] = 1'b1;
          answers.push_back(answer);
        end
        // The packet layer frees a sent write buffer
        if (kind == KIND_WRITE)
          give_back(int'(fab_req.pkt.buffer), fab_req.pkt.buffer_class, "the packet layer");
      end
    end
  end

  // Present the answers whose time has come, one at a time
  bit answer_presenting = 1'b0;
  int answer_index;

  task automatic send_answer(input fab_hdr_t hdr, input logic [63:0] value);
    int buffer = 0;
    if (hdr.opcode == F_UC_DATA) begin
      buffer = take_buffer(LB_CLS_UC_RD);
      buffer_data[buffer] = value;
    end
    fab_rsp_in.valid = 1'b1;
    fab_rsp_in.pkt = '{
        hdr: hdr,
        has_data: hdr.opcode == F_UC_DATA,
        buffer: lb_id_t'(buffer),
        release_buffer: 1'b0,
        buffer_class: LB_CLS_UC
    };
  endtask

  always @(negedge clk) begin
    if (rst_n && !answer_presenting) begin
      answer_index = -1;
      foreach (answers[i]) if (answer_index < 0 && answers[i].due <= cycle) answer_index = i;
      if (answer_index >= 0) begin
        send_answer(answers[answer_index].hdr, answers[answer_index].value);
        answers.delete(answer_index);
        answer_presenting = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && fab_rsp_in.valid && fab_rsp_in.ready) begin
      remote_busy[int'(fab_rsp_in.pkt.hdr.src)] = 1'b0;
      answers_delivered[int'(fab_rsp_in.pkt.hdr.src)]++;
      answer_presenting = 1'b0;
      last_progress = cycle;
      #1 fab_rsp_in.valid = 1'b0;
    end
  end

  // -----------------------------------------------------------------
  // Target side: remote sources, the local socket and the answers
  // -----------------------------------------------------------------

  typedef struct {
    kind_e kind;
    pa_t addr;
    logic [7:0] info;
    logic [63:0] data;
    txn_t txn;
    bit ok;
    logic [63:0] expect_value;
  } target_op_t;

  target_op_t target_ops[32];
  bit source_busy[32];
  logic [63:0] local_reg[Registers];
  logic [63:0] local_ref[Registers];
  int unsigned target_sent = 0;
  int unsigned target_answered = 0;
  int unsigned socket_messages = 0;
  fab_hdr_t request_queue[$];
  lb_id_t request_buffer[$];

  // Socket-side expectation in arrival order
  typedef struct {
    int unsigned src;
    target_op_t  op;
  } socket_expect_t;

  socket_expect_t socket_expect[$];

  task automatic target_send(input int unsigned src, input kind_e kind, input logic [5:0] region,
                             input int unsigned register, input logic [7:0] info,
                             input logic [63:0] data);
    target_op_t op;
    fab_hdr_t hdr;
    int buffer = 0;
    while (source_busy[src]) @(negedge clk);
    op.kind = kind;
    op.addr = make_addr(region, NodeId, register);
    op.info = info;
    op.data = data;
    op.txn = txn_t'($urandom_range(7, 0));
    op.ok = 1'b0;
    op.expect_value = '0;
    // Hand a write the buffer the packet layer received it in
    if (kind == KIND_WRITE) begin
      buffer = take_buffer(LB_CLS_UC_TGT);
      buffer_data[buffer] = data;
      usage++;
    end
    hdr = '{
        opcode: kind == KIND_READ ? F_UC_RD : kind == KIND_WRITE ? F_UC_WR : F_INT_MSG,
        dst: node_t'(NodeId),
        src: node_t'(src),
        req_node: node_t'(src),
        req_txn: op.txn,
        home_txn: '0,
        to_home: 1'b0,
        addr: op.addr,
        ack_cnt: '0,
        stale: 1'b0,
        info: info
    };
    source_busy[src] = 1'b1;
    target_ops[src] = op;
    request_queue.push_back(hdr);
    request_buffer.push_back(lb_id_t'(buffer));
    target_sent++;
  endtask

  // Requests from the fabric, in order
  always @(negedge clk) begin
    if (rst_n && !fab_req_in.valid && request_queue.size() > 0) begin
      fab_req_in.valid = 1'b1;
      fab_req_in.pkt = '{
          hdr: request_queue[0],
          has_data: request_queue[0].opcode == F_UC_WR,
          buffer: request_buffer[0],
          release_buffer: 1'b0,
          buffer_class: LB_CLS_UC_TGT
      };
    end
  end

  always @(posedge clk) begin
    if (rst_n && fab_req_in.valid && fab_req_in.ready) begin
      automatic fab_hdr_t hdr = fab_req_in.pkt.hdr;
      automatic int unsigned src = int'(hdr.src);
      automatic target_op_t op = target_ops[src];
      amap_status_e status;
      logic uncached;
      logic kind_ok;
      logic [31:0] detail;
      automatic int unsigned register = register_of(hdr.addr);
      request_queue.pop_front();
      request_buffer.pop_front();
      last_progress = cycle;

      // Decide the outcome from the map rules, in arrival order
      map_model(hdr.addr, hdr.src, status, uncached);
      kind_ok = op.kind == KIND_MESSAGE || uncached;
      op.ok = status == AMAP_LOCAL && kind_ok;
      detail = 32'(status) | (32'(status == AMAP_LOCAL && !kind_ok) << 2) | (32'(src) << 8)
          | 32'h1_0000;
      if (!op.ok) begin
        reports_expected.push_back('{ERR_DECODE, hdr.addr, detail});
      end else if (op.kind == KIND_WRITE) begin
        local_ref[register] = merge(local_ref[register], op.data, op.info);
      end else if (op.kind == KIND_READ) begin
        op.expect_value = local_ref[register];
      end
      target_ops[src] = op;
      if (op.ok) socket_expect.push_back('{src, op});
      #1 fab_req_in.valid = 1'b0;
    end
  end

  // The local socket performs what it is asked in the order it is asked
  typedef struct {
    longint  due;
    sl_tag_t tag;
  } socket_answer_t;

  socket_answer_t socket_answers[$];
  bit socket_tag_busy[TargetTags];

  always @(negedge clk) sock.req_ready = chance(ready_percent);

  always @(posedge clk) begin
    if (rst_n && sock.req_valid && sock.req_ready) begin
      automatic int offset = int'(sock.req_tag) - int'(TargetTagBase);
      last_progress = cycle;
      if (offset < 0 || offset >= int'(TargetTags)) begin
        fail($sformatf("socket request tag %0d outside the target's tags", sock.req_tag));
      end else if (socket_tag_busy[offset]) begin
        fail($sformatf("socket request tag %0d reused while outstanding", sock.req_tag));
      end else if (socket_expect.size() == 0) begin
        fail("socket request that no fabric request asked for");
      end else begin
        automatic socket_expect_t expect_op = socket_expect.pop_front();
        automatic
        sl_op_e
        opcode = expect_op.op.kind == KIND_READ ? SL_UC_RD
            : expect_op.op.kind == KIND_WRITE ? SL_UC_WR : SL_INT_MSG;
        automatic int unsigned register = register_of(sock.req_addr);
        check(
            sock.req_opcode == opcode && sock.req_addr == expect_op.op.addr
              && sock.req_info == expect_op.op.info
              && sock.req_has_data == (expect_op.op.kind == KIND_WRITE),
            $sformatf(
            "socket gets %s %h, arrival order expects %s %h from node %0d",
            sock.req_opcode.name(),
            sock.req_addr,
            opcode.name(),
            expect_op.op.addr,
            expect_op.src
            ));
        if (sock.req_opcode == SL_UC_WR) begin
          local_reg[register] =
              merge(local_reg[register], buffer_data[sock.req_buffer], sock.req_info);
        end else if (sock.req_opcode == SL_UC_RD) begin
          check(buffer_used[sock.req_buffer], "read into a buffer the unit does not hold");
          buffer_data[sock.req_buffer] = local_reg[register];
        end else begin
          socket_messages++;
        end
        socket_tag_busy[offset] = 1'b1;
        socket_answers.push_back('{cycle + $urandom_range(socket_delay_max, 1), sock.req_tag});
      end
    end
  end

  // Answer in any order once due, one a cycle
  always @(negedge clk) begin
    automatic int pick = -1;
    sock.rsp_valid = 1'b0;
    if (rst_n) begin
      foreach (socket_answers[i]) begin
        if (pick < 0 && socket_answers[i].due <= cycle && chance(70)) pick = i;
      end
      if (pick >= 0) begin
        sock.rsp_valid = 1'b1;
        sock.rsp_tag = socket_answers[pick].tag;
        socket_tag_busy[int'(socket_answers[pick].tag)-int'(TargetTagBase)] = 1'b0;
        socket_answers.delete(pick);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && sock.rsp_valid) check(sock.rsp_ready, "socket answer not taken");
  end

  // Answers of the target to the sources
  always @(negedge clk) fab_rsp.ready = chance(ready_percent);

  always @(posedge clk) begin
    if (rst_n && fab_rsp.valid && fab_rsp.ready) begin
      automatic fab_hdr_t hdr = fab_rsp.pkt.hdr;
      automatic int unsigned src = int'(hdr.dst);
      automatic target_op_t op = target_ops[src];
      automatic
      fab_op_e
      expect_opcode = !op.ok ? F_UC_ERR : op.kind == KIND_READ ? F_UC_DATA : F_UC_ACK;
      last_progress = cycle;
      if (!source_busy[src]) begin
        fail($sformatf("answer to node %0d, which has nothing outstanding", src));
      end else begin
        check(
            hdr.opcode == expect_opcode && hdr.src == node_t'(NodeId)
              && hdr.req_node == node_t'(src) && hdr.req_txn == op.txn && hdr.addr == op.addr
              && !hdr.to_home,
            $sformatf(
            "node %0d gets %s %h, expected %s %h",
            src,
            hdr.opcode.name(),
            hdr.addr,
            expect_opcode.name(),
            op.addr
            ));
        check(fab_rsp.pkt.has_data == (expect_opcode == F_UC_DATA), "answer data flag");
        if (fab_rsp.pkt.has_data) begin
          check(fab_rsp.pkt.release_buffer && fab_rsp.pkt.buffer_class == LB_CLS_UC_RD,
                "read buffer not released in class UC_RD");
          check(buffer_data[fab_rsp.pkt.buffer] == op.expect_value, $sformatf(
                "node %0d reads %h as %h, expected %h",
                src,
                op.addr,
                buffer_data[fab_rsp.pkt.buffer],
                op.expect_value
                ));
          give_back(int'(fab_rsp.pkt.buffer), fab_rsp.pkt.buffer_class, "the packet layer");
        end
        source_busy[src] = 1'b0;
        target_answered++;
      end
    end
  end

  // -----------------------------------------------------------------
  // Common steps
  // -----------------------------------------------------------------

  task automatic idle_inputs();
    req.valid = 1'b0;
    req.opcode = SL_UC_RD;
    req.tag = '0;
    req.addr = '0;
    req.home = '0;
    req.info = '0;
    req.has_data = 1'b0;
    req.buffer = '0;
    fab_rsp_in.valid = 1'b0;
    fab_rsp_in.pkt = '0;
    fab_req_in.valid = 1'b0;
    fab_req_in.pkt = '0;
    sock.rsp_valid = 1'b0;
    sock.rsp_tag = '0;
  endtask

  // Forget everything in flight, as a reset does
  task automatic clear_models();
    source_ops.delete();
    data_queue.delete();
    data_held = 1'b0;
    req_busy = 1'b0;
    answers.delete();
    socket_answers.delete();
    socket_expect.delete();
    request_queue.delete();
    request_buffer.delete();
    reports_expected.delete();
    answer_presenting = 1'b0;
    for (int n = 0; n < 32; n++) begin
      dest_queue[n].delete();
      remote_busy[n] = 1'b0;
      source_busy[n] = 1'b0;
      dead[n] = 1'b0;
      remote_delay[n] = 0;
      for (int r = 0; r < Registers; r++) begin
        source_ref[n][r] = remote_reg[n][r];
      end
    end
    for (int t = 0; t < 256; t++) begin
      tag_owed[t] = 1'b0;
      buffer_used[t] = 1'b0;
    end
    for (int t = 0; t < TargetTags; t++) socket_tag_busy[t] = 1'b0;
    for (int r = 0; r < Registers; r++) local_ref[r] = local_reg[r];
    next_alloc_id = -1;
    alloc_taken = 1'b0;
    usage = 0;
    read_usage = 0;
  endtask

  task automatic start(input int unsigned case_seed);
    void'($urandom(case_seed));
    idle_inputs();
    clear_models();
    for (int n = 0; n < 32; n++) begin
      for (int r = 0; r < Registers; r++) begin
        remote_reg[n][r] = {$urandom(), $urandom()};
        source_ref[n][r] = remote_reg[n][r];
      end
    end
    for (int r = 0; r < Registers; r++) begin
      local_reg[r] = {$urandom(), $urandom()};
      local_ref[r] = local_reg[r];
    end
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    last_progress = cycle;
  endtask

  // Posted operations complete before they are sent, so also wait for every
  // destination to have seen and answered its operations
  function automatic bit remote_pending();
    for (int n = 0; n < 32; n++) if (dest_queue[n].size() != 0 || remote_busy[n]) return 1'b1;
    return 1'b0;
  endfunction

  task automatic drain(input string what);
    longint limit = cycle + 3 * longint'(timeout_cycles) + 20000;
    while ((source_ops.size() != 0 || remote_pending() || answers.size() != 0 || answer_presenting
            || request_queue.size() != 0 || target_answered != target_sent
            || socket_answers.size() != 0) && cycle < limit) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    check(source_ops.size() == 0, $sformatf(
          "%s: %0d socket operations never completed", what, source_ops.size()));
    check(target_answered == target_sent, $sformatf(
          "%s: %0d of %0d fabric requests answered", what, target_answered, target_sent));
    check(reports_expected.size() == 0, $sformatf(
          "%s: %0d expected reports missing", what, reports_expected.size()));
    check(usage == 0, $sformatf("%s: class UC holds %0d after the drain", what, usage));
    check(read_usage == 0, $sformatf("%s: class UC_RD holds %0d after the drain", what,
          read_usage));
    check(source_credits == int'(RequestCredits), $sformatf(
          "%s: %0d of %0d REQ credits given back", what, source_credits, RequestCredits));
    $display("  %s: %0d socket operations, %0d fabric requests, %0d reports, %0d waits for REQ credit",
             what, source_completed, target_answered, reports_seen, credit_waits);
  endtask

  function automatic kind_e random_kind();
    int unsigned roll = $urandom_range(9, 0);
    return roll < 4 ? KIND_READ : roll < 8 ? KIND_WRITE : KIND_MESSAGE;
  endfunction

  // Random operations on both sides at once
  task automatic random_traffic(input int unsigned operations, input int unsigned dests);
    int unsigned dest_list[6] = '{0, 1, 3, 4, 5, 6};
    fork
      begin
        for (int i = 0; i < operations; i++) begin
          int tag;
          int unsigned dest = dest_list[$urandom_range(dests-1, 0)];
          int unsigned register = $urandom_range(Registers - 1, 0);
          if (register == RefusedRegister && chance(70)) register = 0;
          source_issue(random_kind(), dest, register, 8'($urandom_range(255, 1)), {
                       $urandom(), $urandom()}, tag);
          if (chance(30)) repeat ($urandom_range(6, 1)) @(negedge clk);
        end
      end
      begin
        for (int i = 0; i < operations; i++) begin
          int unsigned src = dest_list[$urandom_range(5, 0)];
          int unsigned roll = $urandom_range(19, 0);
          logic [5:0] region = roll < 14 ? RegionLocalUc : roll < 16 ? RegionLocalCoherent
              : roll == 16 ? RegionElsewhere : roll == 17 ? RegionOddFirewall : RegionNoMatch;
          target_send(src, random_kind(), region, $urandom_range(Registers - 1, 0),
                      8'($urandom_range(255, 1)), {$urandom(), $urandom()});
          if (chance(30)) repeat ($urandom_range(6, 1)) @(negedge clk);
        end
      end
    join
  endtask

  // -----------------------------------------------------------------
  // Cases
  // -----------------------------------------------------------------

  task automatic wait_completed(input int tag);
    while (source_ops.exists(tag)) @(posedge clk);
  endtask

  task automatic case_write_read();
    int write_tag;
    int read_tag;
    longint write_done;
    int unsigned delivered;
    $display("tb_ucm: a write then a read of the same remote register");
    remote_delay[1] = 200;
    delivered = answers_delivered[1];
    source_issue(KIND_WRITE, 1, 0, 8'hFF, 64'h0123_4567_89AB_CDEF, write_tag);
    source_issue(KIND_READ, 1, 0, 8'hFF, '0, read_tag);
    wait_completed(write_tag);
    write_done = cycle;
    check(answers_delivered[1] == delivered, "the posted write waited for its target");
    wait_completed(read_tag);
    check(cycle - write_done > 300, "the read finished before the write was answered");
    source_issue(KIND_WRITE, 1, 1, 8'h0F, 64'hFFFF_FFFF_FFFF_FFFF, write_tag);
    source_issue(KIND_READ, 1, 1, 8'hFF, '0, read_tag);
    source_issue(KIND_MESSAGE, 1, 2, 8'h42, '0, read_tag);
    remote_delay[1] = 0;
    drain("write then read");
    check(remote_vector[1].size() > 0 && remote_vector[1][$] == 8'h42, "message vector");
  endtask

  task automatic case_message_behind_write();
    int write_tag;
    int message_tag;
    int unsigned sent;
    $display("tb_ucm: a message behind a write whose data has not arrived");
    sent = remote_packets[5];
    data_held = 1'b1;
    source_issue(KIND_WRITE, 5, 0, 8'hFF, 64'hA5A5_5A5A_0F0F_F0F0, write_tag);
    source_issue(KIND_MESSAGE, 5, 2, 8'h37, '0, message_tag);
    repeat (40) @(posedge clk);
    check(!source_ops.exists(message_tag), "the message waited for the write's data to complete");
    check(source_ops.exists(write_tag), "the write completed before its data arrived");
    check(remote_packets[5] == sent, "node 5 got a request before the write's data arrived");
    data_held = 1'b0;
    drain("message behind a write");
    check(remote_packets[5] == sent + 2 && remote_vector[5].size() > 0
          && remote_vector[5][$] == 8'h37, "the write and then the message reach node 5");
  endtask

  task automatic case_parallel();
    int slow_tag;
    int fast_tag;
    $display("tb_ucm: destinations proceed in parallel");
    remote_delay[3] = 400;
    source_issue(KIND_READ, 3, 0, 8'hFF, '0, slow_tag);
    source_issue(KIND_READ, 4, 0, 8'hFF, '0, fast_tag);
    wait_completed(fast_tag);
    check(source_ops.exists(slow_tag), "the read of a fast node waited for a slow one");
    remote_delay[3] = 0;
    drain("parallel destinations");
  endtask

  task automatic case_reads_limited();
    int tag;
    $display("tb_ucm: reads to many slow nodes and writes behind them");
    for (int n = 0; n < 6; n++) if (n != NodeId) remote_delay[n] = 150;
    for (int n = 0; n < 7; n++) begin
      if (n != NodeId) source_issue(KIND_READ, n, 0, 8'hFF, '0, tag);
    end
    source_issue(KIND_WRITE, 0, 1, 8'hFF, 64'h55, tag);
    source_issue(KIND_READ, 0, 1, 8'hFF, '0, tag);
    for (int n = 0; n < 6; n++) remote_delay[n] = 0;
    drain("reads limited");
  endtask

  task automatic case_refused_remote();
    int tag;
    $display("tb_ucm: operations refused by the target");
    source_issue(KIND_READ, 5, RefusedRegister, 8'hFF, '0, tag);
    source_issue(KIND_WRITE, 5, RefusedRegister, 8'hFF, 64'h77, tag);
    source_issue(KIND_READ, 5, 0, 8'hFF, '0, tag);
    drain("refused by the target");
  endtask

  task automatic case_timeout();
    int first;
    int tag;
    longint issued;
    int unsigned packets;
    $display("tb_ucm: a node that does not answer");
    timeout_cycles = 300;
    dead[6] = 1'b1;
    source_issue(KIND_READ, 6, 0, 8'hFF, '0, first);
    issued = cycle;
    wait_completed(first);
    check(cycle - issued >= 300 && cycle - issued <= 300 + TimeoutSlack, $sformatf(
          "timed-out read completed after %0d cycles", cycle - issued));

    // The node is silent: later operations fail at once without a packet
    packets = remote_packets[6];
    source_issue(KIND_WRITE, 6, 1, 8'hFF, 64'h99, tag);
    source_issue(KIND_READ, 6, 1, 8'hFF, '0, tag);
    issued = cycle;
    wait_completed(tag);
    check(cycle - issued < 40, "an operation to a silent node waited");
    check(remote_packets[6] == packets, "a packet went to a silent node");
    dest_queue[6].delete();
    source_issue(KIND_READ, 4, 2, 8'hFF, '0, tag);
    wait_completed(tag);

    // The late answer makes the node usable again
    dead[6] = 1'b0;
    repeat (5) @(negedge clk);
    answers.push_back('{cycle, dropped[6], 64'hDEAD});
    remote_busy[6] = 1'b1;
    repeat (20) @(negedge clk);
    source_issue(KIND_READ, 6, 2, 8'hFF, '0, tag);
    wait_completed(tag);
    check(remote_packets[6] == packets + 1, "no packet after the late answer");
    timeout_cycles = UC_TIMEOUT_W'(TimeoutReset);
    drain("timeout");
  endtask

  // Random traffic while one node stops answering. Its first operation, a
  // read, times out, and every later one fails at once as the node is silent.
  task automatic case_random_silent();
    int first;
    longint limit;
    $display("tb_ucm: random traffic with a node that stops answering");
    timeout_cycles = 300;
    dead[5] = 1'b1;
    source_issue(KIND_READ, 5, 0, 8'hFF, '0, first);
    random_traffic(400, 6);
    limit = cycle + 20000;
    while (source_ops.size() != 0 && cycle < limit) @(posedge clk);
    check(source_ops.size() == 0, "operations left after the silent node's traffic");

    // Its late answer makes the node usable again
    dest_queue[5].delete();
    dead[5] = 1'b0;
    answers.push_back('{cycle, dropped[5], 64'hDEAD});
    remote_busy[5] = 1'b1;
    repeat (20) @(negedge clk);
    random_traffic(100, 6);
    timeout_cycles = UC_TIMEOUT_W'(TimeoutReset);
    drain("random with a silent node");
  endtask

  task automatic case_target();
    $display("tb_ucm: target checks and performs requests");
    target_send(0, KIND_WRITE, RegionLocalUc, 0, 8'hFF, 64'h1111_2222_3333_4444);
    target_send(1, KIND_READ, RegionLocalUc, 0, 8'hFF, '0);
    target_send(3, KIND_MESSAGE, RegionLocalCoherent, 1, 8'h17, '0);
    target_send(4, KIND_READ, RegionLocalCoherent, 1, 8'hFF, '0);
    target_send(5, KIND_WRITE, RegionLocalCoherent, 1, 8'hFF, 64'h1);
    target_send(6, KIND_READ, RegionElsewhere, 0, 8'hFF, '0);
    target_send(7, KIND_READ, RegionOddFirewall, 0, 8'hFF, '0);
    target_send(8, KIND_WRITE, RegionOddFirewall, 2, 8'h3C, 64'hABCD_EF01_2345_6789);
    target_send(9, KIND_MESSAGE, RegionNoMatch, 0, 8'h01, '0);
    target_send(10, KIND_READ, RegionOddFirewall, 2, 8'hFF, '0);
    drain("target");
    check(socket_messages == 1, $sformatf("%0d messages reached the socket", socket_messages));
  endtask

  // The link agent's data queue stays full, as while the socket returns no
  // DAT credit, and read completions wait in the unit. A UcWr and an IntMsg
  // must still get their Cmps within the hand-over bound.
  task automatic case_posted_behind_data();
    localparam int HandOverBound = SL_FIRST_RSP_BOUND - 55;
    int unsigned readers[4] = '{0, 1, 3, 4};
    int read_tags[4];
    int tag;
    longint issued;
    $display("tb_ucm: a UcWr and an IntMsg while the data queue is full");
    data_hold = 1;
    foreach (readers[i]) source_issue(KIND_READ, readers[i], 0, 8'hFF, '0, read_tags[i]);
    repeat (100) @(posedge clk);
    $display("  %0d completions with data queued, data offered %0d", data_queued,
             cmp.valid && cmp_may_data);
    check(data_queued >= DataQueueDepth - 1, "the data queue did not fill");
    for (int round = 0; round < 2; round++) begin
      string name;
      name = (round == 0) ? "UcWr" : "IntMsg";
      source_issue(round == 0 ? KIND_WRITE : KIND_MESSAGE, 5, 1, 8'hFF, 64'h5A5A, tag);
      issued = cycle;
      while (source_ops.exists(tag) && cycle - issued < 200) @(posedge clk);
      if (source_ops.exists(tag) || cycle - issued > HandOverBound) begin
        fail($sformatf("%s Cmp handed over %0d cycles after the unit took it, bound %0d", name,
                       source_ops.exists(tag) ? -1 : cycle - issued, HandOverBound));
      end else begin
        $display("  %s Cmp handed over %0d cycles after the unit took it", name, cycle - issued);
      end
    end
    data_hold = 0;
    drain("posted operations behind data");
  endtask

  task automatic case_reset();
    $display("tb_ucm: reset in mid-traffic");
    ready_percent = 70;
    fork
      random_traffic(60, 6);
      begin
        repeat (150) @(posedge clk);
      end
    join_any
    disable fork;

    // Reset with traffic in flight. Nothing leaves and nothing is taken.
    @(negedge clk);
    idle_inputs();
    rst_n = 1'b0;
    @(posedge clk);
    repeat (3) begin
      @(negedge clk);
      check(!cmp.valid && !fab_req.valid && !fab_rsp.valid && !sock.req_valid,
            "output valid in reset");
      check(!req.ready && !fab_rsp_in.ready && !fab_req_in.ready && !sock.rsp_ready,
            "input taken in reset");
      check(
          !lb.reserve_valid && !lb.alloc_valid && !lb.free_valid && !lb.cancel_valid
            && !err.err_valid,
          "pool or report request in reset");
    end
    clear_models();
    target_sent = 0;
    target_answered = 0;

    // Traffic again from the first cycle after reset
    rst_n = 1'b1;
    last_progress = cycle;
    ready_percent = 100;
    fork
      begin
        int tag;
        source_issue(KIND_WRITE, 1, 0, 8'hFF, 64'h2468, tag);
      end
      target_send(3, KIND_WRITE, RegionLocalUc, 0, 8'hFF, 64'h1357);
    join
    random_traffic(100, 6);
    drain("after reset");
  endtask

  // -----------------------------------------------------------------
  // Run
  // -----------------------------------------------------------------

  initial begin
    void'($value$plusargs("test=%s", test_name));
    idle_inputs();
    $display("tb_ucm: %s", test_name);
    case (test_name)
      "ucm_directed": begin
        start(11);
        case_write_read();
        case_message_behind_write();
        case_parallel();
        case_reads_limited();
        case_refused_remote();
        case_timeout();
        case_target();
      end
      "ucm_random_1": begin
        start(21);
        $display("tb_ucm: random traffic, no backpressure");
        random_traffic(800, 6);
        drain("random");
        $display("tb_ucm: random traffic with backpressure and a short pool");
        ready_percent = 60;
        grant_percent = 50;
        answer_delay_max = 40;
        socket_delay_max = 30;
        data_delay_max = 30;
        random_traffic(800, 6);
        drain("random with backpressure");
        case_random_silent();
      end
      "ucm_random_2": begin
        start(37);
        $display("tb_ucm: random traffic to two destinations, slow answers");
        ready_percent = 80;
        grant_percent = 80;
        answer_delay_max = 120;
        socket_delay_max = 60;
        data_delay_max = 80;
        random_traffic(600, 2);
        drain("random, two destinations");
      end
      "ucm_reset": begin
        start(53);
        case_reset();
      end
      "ucm_posted_behind_data": begin
        start(61);
        case_posted_behind_data();
      end
      default: fail($sformatf("no test named %s", test_name));
    endcase

    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d mismatches", test_name, errors);
      $fatal(1);
    end
  end

endmodule
