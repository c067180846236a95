// Remote request tracker unit test

module tb_rrt;
  import bnc_pkg::*;

  parameter int unsigned RRT_ENTRIES = 16;

  localparam int unsigned RLD_SET_W = 2;
  localparam int unsigned RLD_SETS = 1 << RLD_SET_W;
  localparam int unsigned RLD_WAYS = 4;
  localparam int unsigned RLD_LATENCY = 4;
  localparam int unsigned LINES = 40;
  localparam int unsigned RANDOM_LINES = 24;
  localparam int unsigned FAIR_POOL = 6;
  localparam int unsigned WATCHDOG = 20000;
  localparam node_t HOME = 5'd3;
  localparam node_t SELF = 5'd1;
  localparam node_t OTHER = 5'd7;

  localparam logic [2:0] PROBE_MISS = 3'd0;
  localparam logic [2:0] PROBE_PARKED = 3'd1;
  localparam logic [2:0] PROBE_WRITEBACK = 3'd2;
  localparam logic [2:0] PROBE_INV_MARKED = 3'd3;
  localparam logic [2:0] PROBE_RETRY = 3'd4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  string test_name;
  int unsigned cycle = 0;
  int unsigned last_progress = 0;
  int unsigned errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - last_progress > WATCHDOG) begin
      $display("FAIL %s: watchdog, no progress for %0d cycles", test_name, WATCHDOG);
      dump_entries();
      $fatal(1);
    end
  end

  // Writeback polls, for the stop report
  int polls_issued = 0;
  int last_poll_cycle = -1;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_dirq.bubble_poll) begin
      polls_issued++;
      last_poll_cycle = cycle;
    end
  end

  // Print the open entries when the run stops
  function automatic void dump_entries();
    $display("  %0d polls issued, the last at cycle %0d", polls_issued, last_poll_cycle);
    $display("  recall tokens %0d, reserved %0d, socket requests queued %0d", u_dut.tokens_q,
             u_dut.reserved_q, req_queue.size());
    $display("  resolve valid %0b kind %s line %0d op %s, bubble pick %0b entry %0d, polls wanted %b",
             u_dut.res_valid_q, u_dut.res_item_q.kind.name(), line_index(u_dut.res_item_q.line),
             u_dut.res_item_q.opcode.name(), u_dut.u_dirq.pick_valid_q, u_dut.u_dirq.pick_idx_q,
             u_dut.u_dirq.want_bubble_poll);
    $display("  victims in %0d out %0d queued %0b, writeback victims clear %b",
             u_dut.u_dirq.victim_in_q, u_dut.u_dirq.victim_out_q, u_dut.victim_valid,
             u_dut.u_dirq.victims_clear_q);
    for (int e = 0; e < RRT_ENTRIES + WB_ENTRIES; e++) begin
      if (u_dut.u_table.valid_q[e]) begin
        $display("  entry %0d kind %s state %s op %s line %0d tag %0d prev %0b next %0b/%0d",
                 e, u_dut.u_table.kind_q[e].name(), u_dut.u_table.state_q[e].name(),
                 u_dut.u_table.op_q[e].name(), line_index(u_dut.u_table.line_q[e]),
                 u_dut.u_table.tag_q[e], u_dut.u_table.has_prev_q[e],
                 u_dut.u_table.has_next_q[e], u_dut.u_table.next_q[e]);
        $display("    todo %0b pending %0b retry %0b way_ok %0b token %0b inv %0b buf_held %0b",
                 u_dut.u_table.rld_todo_q[e], u_dut.u_table.rld_pending_q[e],
                 u_dut.u_table.full_retry_q[e], u_dut.u_table.way_ok_q[e],
                 u_dut.u_table.token_q[e], u_dut.u_table.inv_q[e], u_dut.u_table.buf_held_q[e]);
        if (e >= RRT_ENTRIES) begin
          automatic int w = rld_find(u_dut.u_table.line_q[e]);
          $display("    hold sequence %0d, directory way %0d%s", u_dut.u_dirq.hold_seq_q[e-RRT_ENTRIES],
                   w, (w >= 0 && rld_row[set_of(u_dut.u_table.line_q[e])][w].marked) ? " marked" : "");
        end
      end
    end
  endfunction

  function automatic void fail(input string reason);
    errors++;
    $display("FAIL %s: %s (cycle %0d)", test_name, reason, cycle);
    $fatal(1);
  endfunction

  bnc_cfg_if cfg ();
  bnc_sreq_if req ();
  bnc_wb_token_if wb_token ();
  bnc_rrt_look_if look ();
  bnc_scmp_if cmp ();
  bnc_pkt_if fab_req ();
  bnc_pkt_if fab_rsp ();
  bnc_dir_if #(.STATE_W(7)) rld ();
  bnc_rrt_probe_if probe ();
  bnc_sl_txn_if recall ();
  bnc_lb_ctl_if lb ();
  bnc_err_if err ();

  bnc_rrt #(
      .RRT_ENTRIES(RRT_ENTRIES)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .req    (req),
      .wb_token(wb_token),
      .look   (look),
      .cmp    (cmp),
      .fab_req(fab_req),
      .fab_rsp(fab_rsp),
      .rld    (rld),
      .probe  (probe),
      .recall (recall),
      .lb     (lb),
      .err    (err)
  );

  assign cfg.enable = 1'b1;
  assign cfg.node_id = SELF;
  assign cfg.node_count = 6'd8;
  assign cfg.route = '0;
  assign cfg.replay_timeout = '0;
  assign cfg.replay_limit = '0;
  assign cfg.running = rst_n;

  // Lines in a few directory sets so that sets fill up
  function automatic line_addr_t line_n(input int n);
    return line_addr_t'(40'h12_3450_0000) + line_addr_t'(n);
  endfunction

  function automatic int set_of(input line_addr_t line);
    return int'(line[RLD_SET_W-1:0]);
  endfunction

  // ---------------------------------------------------------------------
  // Line buffer pool stand-in
  // ---------------------------------------------------------------------

  int reservations[4];
  bit buffer_used[256];
  lb_class_e buffer_class[256];
  int buffer_version[256];
  line_addr_t buffer_line[256];
  int buffers_out = 0;

  function automatic lb_id_t pool_alloc(input lb_class_e cls, input line_addr_t line,
                                        input int version);
    if (reservations[cls] <= 0) fail($sformatf("allocation in class %0d without reservation", cls));
    reservations[cls]--;
    for (int id = 1; id < 150; id++) begin
      if (!buffer_used[id]) begin
        buffer_used[id] = 1'b1;
        buffer_class[id] = cls;
        buffer_line[id] = line;
        buffer_version[id] = version;
        buffers_out++;
        return lb_id_t'(id);
      end
    end
    fail("pool empty");
    return '0;
  endfunction

  function automatic void pool_free(input lb_id_t id, input lb_class_e cls, input string who);
    if (!buffer_used[id]) fail($sformatf("%s frees buffer %0d that is not allocated", who, id));
    if (buffer_class[id] != cls) fail($sformatf("%s frees buffer %0d in the wrong class", who, id));
    buffer_used[id] = 1'b0;
    buffers_out--;
  endfunction

  bit recall_alloc_pending = 0;
  lb_id_t recall_alloc_id;

  // Limit the buffers in use when a case sets a pool size
  int pool_cap = 0;

  // Answer each reservation request in the next cycle, as the pool does
  lb_class_e grant_class_q;

  assign lb.alloc_grant = lb.alloc_valid;
  assign lb.alloc_id = recall_alloc_id;

  always @(posedge clk) begin
    if (rst_n && lb.reserve_grant) reservations[grant_class_q]++;
    lb.reserve_grant <= rst_n && lb.reserve_valid && ($urandom_range(9) != 0) &&
        ((pool_cap == 0) || (reservations[LB_CLS_RRT] + buffers_out < pool_cap));
    grant_class_q <= lb.reserve_class;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (lb.cancel_valid) begin
        if (reservations[lb.cancel_class] <= 0) fail("cancel without reservation");
        reservations[lb.cancel_class]--;
      end
      if (lb.free_valid) begin
        pool_free(lb.free_id, lb.free_class, "tracker");
      end
      if (lb.alloc_valid && lb.alloc_grant) begin
        if (reservations[lb.alloc_class] <= 0) fail("recall allocation without reservation");
        reservations[lb.alloc_class]--;
        if (buffer_used[recall_alloc_id]) fail("recall buffer handed out twice");
        buffer_used[recall_alloc_id]  = 1'b1;
        buffer_class[recall_alloc_id] = lb.alloc_class;
        buffers_out++;
      end
    end
  end

  // Keep the next allocation ID ready, as the pool does
  initial recall_alloc_id = 8'd200;

  // ---------------------------------------------------------------------
  // Socket model
  // ---------------------------------------------------------------------

  typedef enum int {
    SK_I,
    SK_S,
    SK_M
  } sock_state_e;

  sock_state_e sock_state[LINES];
  int sock_version[LINES];
  int sock_reads[LINES];
  bit sock_own[LINES];
  bit sock_wb[LINES];
  bit sock_busy[LINES];
  int min_version[LINES];
  int next_version = 1000;

  typedef struct {
    sl_op_e op;
    sl_tag_t tag;
    int line;
    lb_id_t buffer;
    int min_version;
    int look_cycle;
  } sock_req_t;

  sock_req_t req_queue[$];
  sock_req_t tag_open[int];
  int completed_tags = 0;
  int issued_tags = 0;
  int next_tag = 0;
  int first_req_cycle = -1;
  int first_pkt_cycle = -1;

  function automatic int line_index(input line_addr_t line);
    return int'(line - line_n(0));
  endfunction

  // Issue a socket request
  function automatic void sock_issue(input sl_op_e op, input int line, input sl_tag_t tag);
    sock_req_t r;
    r.op = op;
    r.tag = tag;
    r.line = line;
    r.buffer = '0;
    r.min_version = min_version[line];
    r.look_cycle = -1;
    if (op == SL_WB_MTOI) begin
      reservations[LB_CLS_RRT]++;
      r.buffer = pool_alloc(LB_CLS_RRT, line_n(line), sock_version[line]);
      sock_wb[line] = 1'b1;
      wb_epoch[line] = serves[line];
      if (sock_version[line] > min_version[line]) min_version[line] = sock_version[line];
    end
    if (op inside {SL_RD_SHARED}) sock_reads[line]++;
    if (op inside {SL_RD_OWN, SL_UPGRADE}) sock_own[line] = 1'b1;
    if (op inside {SL_WB_MTOI, SL_EVICT}) sock_busy[line] = 1'b1;
    if (tag_open.exists(int'(tag))) fail("tag reused while open");
    tag_open[int'(tag)] = r;
    req_queue.push_back(r);
    issued_tags++;
  endfunction

  logic req_valid_q = 1'b0;
  sock_req_t req_head;

  assign req.valid = req_valid_q;
  assign req.opcode = req_head.op;
  assign req.tag = req_head.tag;
  assign req.addr = pa_of(line_n(req_head.line));
  assign req.home = HOME;
  assign req.info = '0;
  assign req.has_data = (req_head.op == SL_WB_MTOI);
  assign req.buffer = req_head.buffer;

  bit drive_at_reset_exit = 0;

  // ---------------------------------------------------------------------
  // Writeback tokens, reserved as the link agent does: one for each queued
  // WbMtoI and token_spare more for REQ credits the socket would hold
  // ---------------------------------------------------------------------

  int token_spare = 0;
  int tokens_held = 0;
  int tokens_given_back = 0;
  bit token_give_random = 0;
  logic token_ask_q = 1'b0;
  logic token_give_back_q = 1'b0;

  assign wb_token.ask = token_ask_q;
  assign wb_token.give_back = token_give_back_q;

  function automatic int queued_wb();
    int count = 0;
    foreach (req_queue[i]) if (sl_takes_wb_token(req_queue[i].op)) count++;
    return count;
  endfunction

  // Decide on the falling edge, when the request queue has settled
  always @(negedge clk) begin
    if (!rst_n) begin
      token_ask_q <= 1'b0;
      token_give_back_q <= 1'b0;
    end else begin
      automatic int waiting = queued_wb();
      automatic bit give = (tokens_held > waiting + token_spare) ||
          (token_give_random && (tokens_held > waiting) && ($urandom_range(15) == 0));
      if (give) begin
        tokens_held--;
        tokens_given_back++;
      end
      token_give_back_q <= give;
      token_ask_q <= !give && (tokens_held < waiting + token_spare);
    end
  end

  // Each request class has a ready of its own
  logic req_ready;

  assign req_ready = sl_takes_wb_token(req.opcode) ? wb_token.spend_ready : req.ready;

  // The queued WbMtoI at the head holds the oldest reservation
  function automatic bit wb_covered();
    return tokens_held > 0;
  endfunction

  // Offer every request as soon as its lookup has left, for directed streams,
  // or hold requests back after their lookups
  bit req_steady = 0;
  bit req_hold = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      tokens_held = 0;
      req_valid_q <= drive_at_reset_exit && (req_queue.size() != 0) &&
          !sl_takes_wb_token(req_queue[0].op);
      if (req_queue.size() != 0) req_head <= req_queue[0];
    end else begin
      tokens_held += int'(wb_token.ask && wb_token.grant);
      if (req_valid_q && req_ready && sl_takes_wb_token(req.opcode)) tokens_held--;
      if (tokens_held < 0) fail("WbMtoI taken without a reserved token");
      if (req_valid_q && req_ready) begin
        if (first_req_cycle < 0) first_req_cycle = cycle;
        void'(req_queue.pop_front());
        last_progress <= cycle;
      end
      if (!(req_valid_q && !req_ready)) begin
        if (!req_hold && (req_queue.size() != 0) && (req_queue[0].look_cycle >= 0) &&
            (!sl_takes_wb_token(req_queue[0].op) || wb_covered()) &&
            (cycle - req_queue[0].look_cycle >= 2) && (req_steady || ($urandom_range(3) != 0))) begin
          req_valid_q <= 1'b1;
          req_head <= req_queue[0];
        end else begin
          req_valid_q <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Early lookups, two cycles ahead of each request as the link agent sends them
  // ---------------------------------------------------------------------

  // Random runs also skip lookups and send lookups of refused requests,
  // whose lines lie outside the traffic's lines
  bit look_random = 0;
  bit skip_next_look = 0;
  logic look_valid_q = 1'b0;
  sl_tag_t look_tag_q;
  line_addr_t look_line_q;
  logic drop_valid_q = 1'b0;
  sl_tag_t drop_tag_q;
  int refused_due[$];
  sl_tag_t refused_tag[$];
  int next_refused = 500;
  // Refused lookups of one line on consecutive cycles, for a directed case
  int forced_refused = 0;
  int forced_refused_line;
  int looks_sent = 0;

  assign look.look_valid = look_valid_q;
  assign look.look_tag = look_tag_q;
  assign look.look_addr = pa_of(look_line_q);
  assign look.drop_valid = drop_valid_q;
  assign look.drop_tag = drop_tag_q;

  always @(posedge clk) begin
    look_valid_q <= 1'b0;
    drop_valid_q <= 1'b0;
    if (!rst_n) begin
      refused_due.delete();
      refused_tag.delete();
    end else begin
      automatic int next = -1;
      foreach (req_queue[i]) if (next < 0 && req_queue[i].look_cycle < 0) next = i;
      if ((refused_due.size() != 0) && (refused_due[0] <= cycle)) begin
        drop_valid_q <= 1'b1;
        drop_tag_q <= refused_tag.pop_front();
        void'(refused_due.pop_front());
      end
      if (forced_refused > 0 || (look_random && ($urandom_range(15) == 0))) begin
        look_valid_q <= 1'b1;
        look_tag_q <= sl_tag_t'(next_refused);
        look_line_q <= line_n(forced_refused > 0 ? forced_refused_line : LINES + $urandom_range(7));
        if (forced_refused > 0) forced_refused--;
        refused_tag.push_back(sl_tag_t'(next_refused));
        refused_due.push_back(cycle + 2);
        next_refused = (next_refused == 1023) ? 500 : next_refused + 1;
      end else if (next >= 0) begin
        req_queue[next].look_cycle = cycle;
        if (skip_next_look) begin
          skip_next_look = 0;
        end else if ((req_queue[next].op inside {SL_RD_SHARED, SL_RD_OWN, SL_UPGRADE}) &&
            !(look_random && ($urandom_range(7) == 0))) begin
          look_valid_q <= 1'b1;
          look_tag_q <= req_queue[next].tag;
          look_line_q <= line_n(req_queue[next].line);
          looks_sent++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Link agent completions
  // ---------------------------------------------------------------------

  typedef struct {
    sl_tag_t tag;
    line_addr_t line;
    mesi_e state;
    logic has_data;
    logic keep;
    lb_id_t buffer;
    logic error;
    int due;
  } cmp_rec_t;

  cmp_rec_t cmp_pending[$];
  cmp_rec_t cmp_done[$];

  // Recalls that the engine has taken and not yet snooped
  typedef struct {
    sl_tag_t tag;
    line_addr_t line;
  } recall_sent_t;

  bit recall_sent_hold = 0;
  recall_sent_t recall_unsent[$];
  bit cmp_hold = 0;
  // Hold back the completion of one tag alone
  bit cmp_hold_one = 0;
  sl_tag_t cmp_hold_tag;
  // Hold back the sent pulses, as a link agent whose data channel has no credit
  bit sent_hold = 0;
  int cmp_accepted = 0;
  logic cmp_ready_q = 1'b0;
  logic sent_q = 1'b0;
  sl_tag_t sent_tag_q;

  // The link agent queues up to four completions that may carry data, and
  // the queue drains only while the socket returns DAT credit
  localparam int DataQueueDepth = 4;
  bit data_hold = 0;
  int data_queued = 0;
  logic data_room_q = 1'b0;
  logic cmp_may_data;

  assign cmp_may_data = cmp.has_data || cmp.error;
  assign cmp.ready = cmp_ready_q && !(cmp_hold_one && (cmp.tag == cmp_hold_tag))
      && !(cmp_may_data && (data_queued == DataQueueDepth));
  assign cmp.sent = sent_q;
  assign cmp.sent_tag = sent_tag_q;
  assign cmp.data_room = data_room_q;

  // Pending Inv snoops, applied once every earlier completion of the line is sent
  int snoop_wait[LINES];
  bit snoop_pending[LINES];

  function automatic int line_pending_cmps(input int line);
    int n = 0;
    foreach (cmp_pending[i]) if (line_index(cmp_pending[i].line) == line) n++;
    return n;
  endfunction

  // Check a completion when it is accepted
  function automatic void cmp_check(input cmp_rec_t c);
    sock_req_t r;
    int line;
    if (!tag_open.exists(int'(c.tag))) fail($sformatf("completion for unknown tag %0d", c.tag));
    r = tag_open[int'(c.tag)];
    line = r.line;
    if (line_n(line) != c.line) fail("completion address differs from the request");
    if (c.error && (c.has_data || (c.state != MESI_I) || (err_sent[line] == 0))) begin
      fail("error completion with data, a grant, or no ErrRsp from the home");
    end
    unique case (r.op)
      SL_RD_SHARED: begin
        if (!c.error && !(c.state inside {MESI_S, MESI_I})) fail("read granted other than S or I");
        if (!c.error && !c.has_data) fail("read completed without data");
      end
      SL_RD_OWN, SL_UPGRADE: begin
        if (!c.error && (c.state != MESI_M)) fail("ownership request granted other than M");
        if ((r.op == SL_RD_OWN) && !c.error && !c.has_data) fail("RdOwn completed without data");
      end
      default: begin
        if (c.has_data || (c.state != MESI_I)) fail("writeback or evict completion with data");
      end
    endcase
    if (c.has_data) begin
      if (!buffer_used[c.buffer]) fail("completion reads a free buffer");
      if (buffer_line[c.buffer] != c.line) fail("completion data belongs to another line");
      if (buffer_version[c.buffer] < r.min_version) begin
        fail($sformatf(
             "stale data for tag %0d: version %0d older than %0d",
             c.tag,
             buffer_version[c.buffer],
             r.min_version
             ));
      end
      if ((c.state == MESI_S) && (buffer_version[c.buffer] < min_version[line])) begin
        fail($sformatf("line %0d granted S with data older than an acked Inv", line));
      end
    end
  endfunction

  // Apply a sent completion to the socket
  function automatic void cmp_apply(input cmp_rec_t c);
    sock_req_t r;
    int line;
    r = tag_open[int'(c.tag)];
    line = r.line;
    tag_open.delete(int'(c.tag));
    completed_tags++;
    unique case (r.op)
      SL_RD_SHARED: begin
        sock_reads[line]--;
        if (c.state == MESI_S && sock_state[line] == SK_I && !snoop_pending[line]) begin
          sock_state[line]   = SK_S;
          sock_version[line] = buffer_version[c.buffer];
        end
      end
      SL_RD_OWN, SL_UPGRADE: begin
        sock_own[line] = 1'b0;
        if (!c.error) begin
          sock_state[line] = SK_M;
          if (c.has_data) sock_version[line] = buffer_version[c.buffer];
          // The core writes the line at once
          sock_version[line] = next_version++;
          last_write[line]   = sock_version[line];
        end else if (r.op == SL_RD_OWN) begin
          sock_state[line] = SK_I;
        end
        // A refused Upgrade leaves the socket the S copy it upgraded from,
        // as the socket model of the top-level testbench keeps it
      end
      SL_WB_MTOI: begin
        sock_wb[line] = 1'b0;
        sock_busy[line] = 1'b0;
        sock_state[line] = SK_I;
      end
      default: begin
        sock_busy[line]  = 1'b0;
        sock_state[line] = SK_I;
      end
    endcase
    if (c.has_data && !c.keep) pool_free(c.buffer, LB_CLS_RRT, "link agent");
    cmp_done.push_back(c);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cmp_ready_q <= 1'b0;
      sent_q <= 1'b0;
      data_queued <= 0;
      data_room_q <= 1'b0;
    end else begin
      cmp_ready_q <= !cmp_hold && ($urandom_range(4) != 0);

      // Model the data queue and its room flag
      begin
        bit data_pop;
        data_pop = (data_queued > 0) && !data_hold && ($urandom_range(1) == 0);
        data_queued <= data_queued + int'(cmp.valid && cmp.ready && cmp_may_data) - int'(data_pop);
        data_room_q <= (data_queued + int'(cmp.valid && cmp_may_data)) < DataQueueDepth - 1;
      end

      if (cmp.valid && cmp.ready) begin
        cmp_rec_t c;
        c.tag = cmp.tag;
        c.line = line_of(cmp.addr);
        c.state = cmp.state;
        c.has_data = cmp.has_data;
        c.keep = cmp.keep_buffer;
        c.buffer = cmp.buffer;
        c.error = cmp.error;
        c.due = cycle + 2 + $urandom_range(6);
        foreach (recall_unsent[i]) begin
          if (recall_unsent[i].line == c.line && (c.has_data || c.state != MESI_I))
            fail($sformatf("grant of line %h handed over while its recall waits to snoop", c.line));
        end
        cmp_check(c);
        cmp_pending.push_back(c);
        cmp_accepted++;
        last_progress <= cycle;
      end
      sent_q <= 1'b0;
      if (!sent_hold && (cmp_pending.size() != 0) && (cmp_pending[0].due <= cycle)) begin
        cmp_rec_t c;
        c = cmp_pending.pop_front();
        cmp_apply(c);
        sent_q <= 1'b1;
        sent_tag_q <= c.tag;
      end
      // Snoop out copies once their completions are sent
      for (int l = 0; l < LINES; l++) begin
        if (snoop_pending[l] && line_pending_cmps(l) == 0) begin
          snoop_pending[l] = 1'b0;
          if (sock_state[l] == SK_S) sock_state[l] = SK_I;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Remote-line directory stand-in
  // ---------------------------------------------------------------------

  typedef struct {
    bit valid;
    line_addr_t line;
    logic [6:0] state;
    bit busy;
    bit marked;
  } rld_way_t;

  rld_way_t rld_row[RLD_SETS][RLD_WAYS];
  int rld_victim_ptr[RLD_SETS];

  typedef struct {
    int due;
    logic hit;
    logic marked;
    logic victim_valid;
    line_addr_t victim_line;
    logic [6:0] victim_state;
    logic [6:0] state;
    logic full;
    txn_t id;
  } rld_rsp_t;

  rld_rsp_t rld_rsp_q[$];
  bit rld_stall = 0;
  bit rld_steady = 0;
  int rld_ready_period = 0;
  bit rld_rsp_hold = 0;
  int fast_sends = 0;

  // The directory port promises answers in request order, not a latency
  int rld_latency = RLD_LATENCY;

  // Count requests sent straight from a lookup's answer
  always @(posedge clk) if (rst_n && u_dut.u_send.rsp_fast) fast_sends++;

  logic rld_ready_q = 1'b0;

  assign rld.req_ready = rld_ready_q;

  function automatic int rld_find(input line_addr_t line);
    int s = set_of(line);
    for (int w = 0; w < RLD_WAYS; w++) begin
      if (rld_row[s][w].valid && rld_row[s][w].line == line) return w;
    end
    return -1;
  endfunction

  function automatic bit rld_holds(input int line);
    return rld_find(line_n(line)) >= 0;
  endfunction

  // Recalls the model expects, by line
  bit recall_expected[LINES];

  // Lines whose way an early lookup installed
  bit look_installed [LINES];

  // Lines whose way the snoop engine stand-in left at I
  bit snooped_out[LINES];

  // Lines whose way at I an allocation other than a lookup hit
  bit alloc_hit_empty[LINES];

  // Cycle of each line's last opening resolve and last early lookup
  int open_cycle[LINES];
  int look_cycle[LINES];

  function automatic rld_rsp_t rld_apply(input dir_op_e op, input line_addr_t line,
                                         input logic [6:0] state);
    rld_rsp_t r;
    int s = set_of(line);
    int w = rld_find(line);
    r = '{default: 0};
    r.hit = (w >= 0);
    r.marked = (w >= 0) && rld_row[s][w].marked;
    if (w >= 0) r.state = rld_row[s][w].state;
    unique case (op)
      DIR_ALLOCATE: begin
        if (w >= 0) begin
          if (!u_dut.u_dirq.look_issue && (rld_row[s][w].state[1:0] == RLD_INVALID) &&
              (line_index(line) < LINES))
            alloc_hit_empty[line_index(line)] = 1'b1;
          rld_row[s][w].busy = 1'b1;
        end else begin
          int free_way = -1;
          for (int v = 0; v < RLD_WAYS; v++) if (!rld_row[s][v].valid && free_way < 0) free_way = v;
          if (free_way < 0) begin
            for (int k = 0; k < RLD_WAYS; k++) begin
              int v = (rld_victim_ptr[s] + k) % RLD_WAYS;
              if (free_way < 0 && !rld_row[s][v].busy && !rld_row[s][v].marked) free_way = v;
            end
            if (free_way >= 0) begin
              r.victim_valid = 1'b1;
              r.victim_line = rld_row[s][free_way].line;
              r.victim_state = rld_row[s][free_way].state;
              rld_victim_ptr[s] = (free_way + 1) % RLD_WAYS;
              recall_expected[line_index(r.victim_line)] = 1'b1;
              // A victim that meets a writeback of its line adds no PutM of its own
              if (!putm_open[line_index(
                      r.victim_line
                  )] && !sock_wb[line_index(
                      r.victim_line
                  )]) begin
                wb_epoch[line_index(r.victim_line)] = serves[line_index(r.victim_line)];
              end
            end
          end
          if (free_way < 0) begin
            r.full = 1'b1;
          end else begin
            rld_row[s][free_way] = '{valid: 1, line: line, state: state, busy: 1, marked: 0};
            if (u_dut.u_dirq.look_issue) look_installed[line_index(line)] = 1'b1;
          end
        end
        if (u_dut.u_dirq.look_issue && (line_index(line) >= 0) && (line_index(line) < LINES)) begin
          look_cycle[line_index(line)] = cycle;
        end
      end
      DIR_UPDATE: begin
        if (w >= 0) begin
          rld_row[s][w].state = state;
          rld_row[s][w].busy  = 1'b0;
        end
      end
      DIR_CLEAR:  if (w >= 0) rld_row[s][w].valid = 1'b0;
      DIR_UNMARK: if (w >= 0) rld_row[s][w].busy = 1'b0;
      default: begin
      end
    endcase
    return r;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rld_ready_q <= 1'b0;
      rld_rsp_q.delete();
    end else begin
      if (rld_ready_period > 0) rld_ready_q <= !rld_stall && ((cycle % rld_ready_period) == 0);
      else rld_ready_q <= !rld_stall && (rld_steady || ($urandom_range(7) != 0));
      if (u_dut.res_new && !u_dut.res_link && (line_index(u_dut.res_item_q.line) >= 0) &&
          (line_index(u_dut.res_item_q.line) < LINES)) begin
        open_cycle[line_index(u_dut.res_item_q.line)] = cycle;
      end
      if (rld.req_valid && rld.req_ready) begin
        rld_rsp_t r;
        r = rld_apply(rld.req_op, rld.req_line, rld.req_state);
        r.due = cycle + rld_latency;
        r.id = rld.req_id;
        rld_rsp_q.push_back(r);
      end
    end
  end

  rld_rsp_t rld_head;
  logic rld_rsp_valid;
  always_comb begin
    rld_rsp_valid = rst_n && !rld_rsp_hold && (rld_rsp_q.size() != 0) && (rld_rsp_q[0].due <= cycle);
    rld_head = (rld_rsp_q.size() != 0) ? rld_rsp_q[0] : '{default: 0};
  end

  assign rld.rsp_valid = rld_rsp_valid;
  assign rld.rsp_id = rld_head.id;
  assign rld.rsp_hit = rld_head.hit;
  assign rld.rsp_unknown = 1'b0;
  assign rld.rsp_way = '0;
  assign rld.rsp_state = rld_head.state;
  assign rld.rsp_marked = rld_head.marked;
  assign rld.rsp_victim_valid = rld_head.victim_valid;
  assign rld.rsp_victim_line = rld_head.victim_line;
  assign rld.rsp_victim_state = rld_head.victim_state;
  assign rld.rsp_full = rld_head.full;

  // Forward probe fired in the cycle the directory hands back a victim of the
  // line, decided here before the response leaves the queue
  int victim_probe_line = -1;
  bit victim_probe_fired = 0;
  logic victim_probe_sel = 1'b0;
  fab_hdr_t victim_hdr_q;

  always @(posedge clk) begin
    if (victim_probe_sel && probe.probe_valid && probe.probe_ready) victim_probe_sel <= 1'b0;
    if (rst_n && (victim_probe_line >= 0) && rld_rsp_valid && rld_head.victim_valid &&
        (rld_head.victim_line == line_n(victim_probe_line))) begin
      fab_hdr_t h;
      h = '0;
      h.opcode = F_FWD_RD_OWN;
      h.dst = SELF;
      h.src = HOME;
      h.req_node = OTHER;
      h.req_txn = 8'd43;
      h.home_txn = 8'd10;
      h.addr = pa_of(line_n(victim_probe_line));
      victim_hdr_q <= h;
      victim_probe_sel <= 1'b1;
      probe_valid_q <= 1'b1;
      probe_answered <= 1'b0;
      victim_probe_line = -1;
      victim_probe_fired = 1;
    end
    if (rld_rsp_valid) void'(rld_rsp_q.pop_front());
  end

  // Snoop-pending mark of the snoop engine
  function automatic void rld_mark(input int line, input bit value);
    int w = rld_find(line_n(line));
    if (w >= 0) rld_row[set_of(line_n(line))][w].marked = value;
  endfunction

  // ---------------------------------------------------------------------
  // Fabric and home stand-in
  // ---------------------------------------------------------------------

  int mem_version[LINES];
  int err_sent[LINES];
  bit home_owner[LINES];
  int serves[LINES];
  bit putm_wait_serve[LINES];
  bit fwd_pending[LINES];
  bit fwd_parked[LINES];
  int last_write[LINES];
  int forwards_done = 0;
  int kept_serves = 0;
  int wb_epoch[LINES];
  bit inject_errors = 0;
  bit sharer[LINES];
  bit fab_read_out[LINES];
  bit fab_own_out[LINES];
  bit putm_open[LINES];
  pkt_t fab_log[$];
  bit auto_home = 1;
  bit wback_stale = 0;
  int reads_sent = 0;
  int remote_reads = 0;

  typedef struct {
    int   due;
    int   version;
    pkt_t pkt;
  } rsp_item_t;

  rsp_item_t rsp_queue[$];
  logic fab_req_ready_q = 1'b0;

  assign fab_req.ready = fab_req_ready_q;

  function automatic void home_queue(input pkt_t p, input int delay, input int version = -1);
    rsp_item_t item;
    item.due = cycle + delay;
    item.pkt = p;
    item.version = (version < 0) ? mem_version[line_index(line_of(p.hdr.addr))] : version;
    rsp_queue.push_back(item);
  endfunction

  function automatic pkt_t rsp_pkt(input fab_op_e op, input txn_t txn, input int line,
                                   input int acks);
    pkt_t p;
    p = '0;
    p.hdr.opcode = op;
    p.hdr.dst = SELF;
    p.hdr.src = HOME;
    p.hdr.req_node = SELF;
    p.hdr.req_txn = txn;
    p.hdr.addr = pa_of(line_n(line));
    p.hdr.ack_cnt = ack_cnt_t'(acks);
    return p;
  endfunction

  // Answer a request as the home
  function automatic void home_answer(input pkt_t p);
    int line = line_index(line_of(p.hdr.addr));
    int acks = $urandom_range(2);
    int delay = 4 + $urandom_range(30);
    unique case (p.hdr.opcode)
      F_RD_SHARED: begin
        // A few reads meet a home that refuses the line
        if (inject_errors && ($urandom_range(49) == 0)) begin
          home_queue(rsp_pkt(F_ERR_RSP, p.hdr.req_txn, line, 0), delay);
          err_sent[line]++;
        end else begin
          home_queue(rsp_pkt(F_DATA_S, p.hdr.req_txn, line, 0), delay);
          sharer[line] = 1'b1;
        end
      end
      F_RD_OWN, F_UPGRADE: begin
        if ((p.hdr.opcode == F_UPGRADE) && sharer[line] && ($urandom_range(1) == 0)) begin
          home_queue(rsp_pkt(F_GRANT_M, p.hdr.req_txn, line, acks), delay);
        end else begin
          home_queue(rsp_pkt(F_DATA_M, p.hdr.req_txn, line, acks), delay);
        end
        home_owner[line] = 1'b1;
        for (int a = 0; a < acks; a++) begin
          home_queue(rsp_pkt(F_INV_ACK, p.hdr.req_txn, line, 0), 2 + $urandom_range(40));
        end
        sharer[line] = 1'b0;
      end
      F_PUTM: begin
        pkt_t ack;
        ack = rsp_pkt(F_WB_ACK, p.hdr.req_txn, line, 0);
        // A PutM from a node the home no longer lists as owner is stale
        ack.hdr.stale = wback_stale || !home_owner[line];
        if (!ack.hdr.stale) mem_version[line] = buffer_version[p.buffer];
        if (!ack.hdr.stale) home_owner[line] = 1'b0;
        if ($test$plusargs("trace"))
          $display("%0d home PutM line %0d version %0d", cycle, line, buffer_version[p.buffer]);
        home_queue(ack, delay);
      end
      default: fail("unexpected request opcode");
    endcase
  endfunction

  // Check a request packet against the protocol rules
  function automatic void fab_check(input pkt_t p);
    int line = line_index(line_of(p.hdr.addr));
    if (p.hdr.dst != HOME) fail("request to the wrong home");
    if (p.hdr.src != SELF || p.hdr.req_node != SELF) fail("request with the wrong source");
    if (p.hdr.opcode inside {F_RD_SHARED, F_RD_OWN, F_UPGRADE}) begin
      if (fab_read_out[line]) fail($sformatf("second request out for line %0d", line));
      if (putm_open[line]) fail($sformatf("request for line %0d overtakes its PutM", line));
      if (p.hdr.req_txn >= txn_t'(RRT_ENTRIES)) fail("request from a writeback entry number");
      fab_read_out[line] = 1'b1;
      reads_sent++;
      if (reservations[LB_CLS_RRT] <= 0) fail("request sent without a pool reservation");
    end
    if (p.hdr.opcode == F_UPGRADE) begin
      automatic int w = rld_find(line_of(p.hdr.addr));
      if (w < 0) fail("Upgrade sent after a directory miss");
      else if (snooped_out[line] && (rld_row[set_of(line_of(p.hdr.addr))][w].state[1:0] == RLD_INVALID))
        fail($sformatf("Upgrade of line %0d sent after the snoop engine left its way at I", line));
    end
    if (p.hdr.opcode inside {F_RD_OWN, F_UPGRADE}) fab_own_out[line] = 1'b1;
    if (p.hdr.opcode == F_PUTM) begin
      if (!p.has_data) fail("PutM without data");
      if (p.hdr.req_txn < txn_t'(128)) fail("PutM from a request entry number");
      if (putm_open[line]) fail("two PutM open for one line");
      if (!buffer_used[p.buffer]) fail("PutM reads a free buffer");
      if (p.release_buffer) fail("PutM gives up the buffer it keeps until the WbAck");
      if (p.buffer_class != buffer_class[p.buffer]) fail("PutM names another buffer class");
      putm_open[line] = 1'b1;
    end
  endfunction

  pkt_t rsp_head;
  logic rsp_valid;
  always_comb begin
    rsp_valid = rst_n && (rsp_queue.size() != 0) && (rsp_queue[0].due <= cycle);
    rsp_head  = (rsp_queue.size() != 0) ? rsp_queue[0].pkt : '0;
  end

  assign fab_rsp.valid = rsp_valid;
  assign fab_rsp.pkt   = rsp_head;

  // Data responses take a buffer against the tracker's reservation
  always @(posedge clk) begin
    if (!rst_n) begin
      fab_req_ready_q <= 1'b0;
    end else begin
      fab_req_ready_q <= ($urandom_range(5) != 0);
      if (fab_req.valid && first_pkt_cycle < 0) first_pkt_cycle = cycle;
      if (fab_req.valid && fab_req.ready) begin
        fab_check(fab_req.pkt);
        fab_log.push_back(fab_req.pkt);
        if (auto_home) home_answer(fab_req.pkt);
        last_progress <= cycle;
      end
      if (rsp_valid && fab_rsp.ready) begin
        rsp_item_t item;
        int line;
        item = rsp_queue.pop_front();
        line = line_index(line_of(item.pkt.hdr.addr));
        if (item.pkt.hdr.opcode inside {F_DATA_S, F_DATA_M, F_GRANT_M, F_ERR_RSP}) begin
          fab_read_out[line] = 1'b0;
          fab_own_out[line]  = 1'b0;
        end
        if ((item.pkt.hdr.opcode == F_ERR_RSP) && (item.pkt.hdr.req_txn >= txn_t'(128))) begin
          putm_open[line] = 1'b0;
          putm_wait_serve[line] = 1'b0;
        end
        if (item.pkt.hdr.opcode == F_WB_ACK) begin
          putm_open[line] = item.pkt.hdr.stale && (serves[line] == wb_epoch[line]);
          if ($test$plusargs("trace")) begin
            $display("%0d wback line %0d stale %0d serves %0d epoch %0d", cycle, line,
                     item.pkt.hdr.stale, serves[line], wb_epoch[line]);
          end
          putm_wait_serve[line] = putm_open[line];
        end
        last_progress <= cycle;
      end
      if (err.event_pulse[EV_REMOTE_READ]) remote_reads++;
    end
  end

  // Allocate the data buffer as the packet layer does, a cycle ahead
  always @(negedge clk) begin
    if (rsp_valid && rsp_queue[0].pkt.hdr.opcode inside {F_DATA_S, F_DATA_M} &&
        !rsp_queue[0].pkt.has_data) begin
      automatic int line = line_index(line_of(rsp_queue[0].pkt.hdr.addr));
      rsp_queue[0].pkt.has_data = 1'b1;
      rsp_queue[0].pkt.buffer   = pool_alloc(LB_CLS_RRT, line_n(line), rsp_queue[0].version);
    end
  end

  // ---------------------------------------------------------------------
  // Snoop engine stand-in
  // ---------------------------------------------------------------------

  logic probe_valid_q = 1'b0;
  fab_hdr_t probe_hdr_q;
  logic [2:0] probe_result_q;
  lb_id_t probe_buffer_q;
  bit probe_answered = 0;
  fab_hdr_t releases[$];
  logic served_valid_q = 1'b0;
  line_addr_t served_queue[$];
  line_addr_t served_line_q;

  assign probe.probe_valid = probe_valid_q;
  assign probe.probe_hdr = victim_probe_sel ? victim_hdr_q : probe_hdr_q;
  assign probe.release_ready = rst_n;
  assign probe.served_valid = served_valid_q;
  assign probe.served_line = served_line_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      probe_valid_q  <= 1'b0;
      served_valid_q <= 1'b0;
    end else begin
      if (probe_valid_q && probe.probe_ready) probe_valid_q <= 1'b0;
      if (probe.result_valid) begin
        probe_result_q <= probe.result;
        probe_buffer_q <= probe.result_buffer;
        probe_answered <= 1'b1;
      end
      if (probe.release_valid && probe.release_ready) begin
        releases.push_back(probe.release_hdr);
        last_progress <= cycle;
      end
      served_valid_q <= 1'b0;
      if (served_queue.size() != 0) begin
        served_valid_q <= 1'b1;
        served_line_q  <= served_queue.pop_front();
      end
    end
  end

  // Probes resolved while a recall of their line, answered without data,
  // still held its empty buffer, and those of them in the cycle of its free
  int empty_recall_met = 0;
  int empty_recall_freed = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_res.res_probe) begin
      for (int e = RRT_ENTRIES; e < RRT_ENTRIES + WB_ENTRIES; e++) begin
        if (u_dut.view.valid_q[e] && u_dut.view.kind_q[e] == bnc_rrt_pkg::KIND_RECALL &&
            u_dut.view.line_q[e] == u_dut.u_res.res_item_q.line && u_dut.view.buf_held_q[e] &&
            !u_dut.view.rc_data_q[e] && u_dut.view.state_q[e] == bnc_rrt_pkg::ST_WB_END) begin
          empty_recall_met++;
          if (u_dut.ev.free_vec[e]) empty_recall_freed++;
        end
      end
    end
  end

  task automatic send_probe(input fab_op_e op, input int line, output logic [2:0] result,
                            output lb_id_t buffer);
    fab_hdr_t h;
    h = '0;
    h.opcode = op;
    h.dst = SELF;
    h.src = HOME;
    h.req_node = OTHER;
    h.req_txn = 8'd42;
    h.home_txn = 8'd9;
    h.addr = pa_of(line_n(line));
    @(posedge clk);
    probe_hdr_q <= h;
    probe_valid_q <= 1'b1;
    probe_answered <= 1'b0;
    do @(posedge clk); while (!probe_answered);
    result = probe_result_q;
    buffer = probe_buffer_q;
  endtask

  task automatic pulse_served(input int line);
    served_queue.push_back(line_n(line));
    wait_cycles(2);
  endtask

  // Recall snoops answered from the socket model
  typedef struct {
    int due;
    sl_tag_t tag;
    int line;
    lb_id_t buffer;
    bit early;
    bit data;
    int version;
  } recall_item_t;

  recall_item_t recall_queue[$];
  int recalls_seen = 0;
  int recall_data = 0;
  logic recall_rsp_valid;
  recall_item_t recall_head;
  logic recall_has_data_q;

  // Draw the recall ready once a cycle, so that it holds still within the cycle
  bit recall_hold = 0;

  // A directed case can have the socket answer a recall snoop as it takes it,
  // and hold the answer on its way back
  bit recall_answer_early = 0;
  bit recall_rsp_hold = 0;
  logic recall_ready_q = 1'b0;

  always @(posedge clk) recall_ready_q <= !recall_hold && ($urandom_range(3) != 0);

  assign recall.req_ready = rst_n && recall_ready_q;

  // The engine reports each recall's snoop as sent in the cycle after it
  // takes the recall, unless a directed case holds the snoop in the engine,
  // as if it waited for the CompAck table. No grant of the line may reach
  // the link agent before that report.
  logic recall_sent_valid_q = 1'b0;
  sl_tag_t recall_sent_tag_q;

  assign probe.recall_sent_valid = recall_sent_valid_q;
  assign probe.recall_sent_tag = recall_sent_tag_q;

  always @(posedge clk) begin
    recall_sent_valid_q <= 1'b0;
    if (!rst_n) begin
      recall_unsent.delete();
    end else begin
      if (recall.req_valid && recall.req_ready)
        recall_unsent.push_back('{tag: recall.req_tag, line: line_of(recall.req_addr)});
      if (!recall_sent_hold && recall_unsent.size() != 0) begin
        recall_sent_t item;
        item = recall_unsent.pop_front();
        recall_sent_valid_q <= 1'b1;
        recall_sent_tag_q <= item.tag;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      recall_queue.delete();
    end else if (recall.req_valid && recall.req_ready) begin
      recall_item_t item;
      if (recall.req_opcode != SL_SNP_INV) fail("recall is not SnpInv");
      item.due = cycle + 3 + $urandom_range(10);
      item.tag = recall.req_tag;
      item.line = line_index(line_of(recall.req_addr));
      item.buffer = recall.req_buffer;
      item.early = recall_answer_early;
      item.data = (sock_state[item.line] == SK_M) || sock_wb[item.line];
      item.version = sock_version[item.line];
      if (recall_answer_early) sock_state[item.line] = SK_I;
      if (!recall_expected[item.line]) fail("recall of a line the directory did not give up");
      if (!buffer_used[item.buffer]) fail("recall without a buffer");
      recall_queue.push_back(item);
      recalls_seen++;
      last_progress <= cycle;
    end
  end

  function automatic bit recall_queued(input int line);
    foreach (recall_queue[i]) begin
      if (recall_queue[i].line == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  always_comb begin
    recall_rsp_valid = rst_n && !recall_rsp_hold && (recall_queue.size() != 0) &&
        (recall_queue[0].due <= cycle);
    recall_head = (recall_queue.size() != 0) ? recall_queue[0] : '{default: 0};
  end

  // The socket answers with data when it holds M or has a writeback out
  always @(negedge clk) begin
    if (recall_rsp_valid) begin
      automatic int line = recall_head.line;
      recall_has_data_q = recall_head.early ? recall_head.data :
          ((sock_state[line] == SK_M) || sock_wb[line]);
    end
  end

  assign recall.rsp_valid = recall_rsp_valid;
  assign recall.rsp_opcode = recall_has_data_q ? SL_CMP : SL_RSP_I;
  assign recall.rsp_tag = recall_head.tag;
  assign recall.rsp_state = MESI_I;
  assign recall.rsp_has_data = recall_has_data_q;
  assign recall.rsp_poison = 1'b0;
  assign recall.rsp_buffer = recall_head.buffer;

  always @(posedge clk) begin
    if (recall_rsp_valid && recall.rsp_ready) begin
      recall_item_t item;
      int line;
      item = recall_queue.pop_front();
      line = item.line;
      recall_expected[line] = 1'b0;
      if ($test$plusargs("trace"))
        $display(
            "%0d recall line %0d data %0d version %0d",
            cycle,
            line,
            recall_has_data_q,
            sock_version[line]
        );
      if (recall_has_data_q) begin
        buffer_line[item.buffer] = line_n(line);
        buffer_version[item.buffer] = item.early ? item.version : sock_version[line];
        recall_data++;
      end
      if (!item.early) sock_state[line] = SK_I;
    end
  end

  // ---------------------------------------------------------------------
  // Test helpers
  // ---------------------------------------------------------------------

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_idle(input int limit);
    int start = cycle;
    while ((tag_open.size() != 0) || (req_queue.size() != 0) || (rsp_queue.size() != 0) ||
           (cmp_pending.size() != 0) || (recall_queue.size() != 0)) begin
      @(posedge clk);
      if (cycle - start > limit) fail("traffic did not drain");
    end
    wait_cycles(40);
  endtask

  function automatic sl_tag_t new_tag();
    do next_tag = (next_tag + 1) % 500; while (tag_open.exists(next_tag));
    return sl_tag_t'(next_tag);
  endfunction

  task automatic wait_pkt(input fab_op_e op, input int line, output pkt_t p, input int limit = 400);
    int start = cycle;
    forever begin
      foreach (fab_log[i]) begin
        if (fab_log[i].hdr.opcode == op && line_of(fab_log[i].hdr.addr) == line_n(line)) begin
          p = fab_log[i];
          fab_log.delete(i);
          return;
        end
      end
      @(posedge clk);
      if (cycle - start > limit) fail($sformatf("no %s for line %0d", op.name(), line));
    end
  endtask

  function automatic bit pkt_seen(input int line);
    foreach (fab_log[i]) if (line_of(fab_log[i].hdr.addr) == line_n(line)) return 1'b1;
    return 1'b0;
  endfunction

  task automatic wait_cmp(input sl_tag_t tag, output cmp_rec_t c, input int limit = 600);
    int start = cycle;
    forever begin
      foreach (cmp_done[i]) begin
        if (cmp_done[i].tag == tag) begin
          c = cmp_done[i];
          cmp_done.delete(i);
          return;
        end
      end
      @(posedge clk);
      if (cycle - start > limit) fail($sformatf("no completion for tag %0d", tag));
    end
  endtask

  task automatic respond(input fab_op_e op, input pkt_t req_pkt, input int acks = 0,
                         input bit stale = 0, input int version = -1);
    pkt_t p;
    int   line = line_index(line_of(req_pkt.hdr.addr));
    p = rsp_pkt(op, req_pkt.hdr.req_txn, line, acks);
    p.hdr.stale = stale;
    if (op == F_WB_ACK && !stale) mem_version[line] = buffer_version[req_pkt.buffer];
    home_queue(p, 1, version);
  endtask

  // Give the socket a line in the given state through the tracker
  task automatic establish(input int line, input sl_op_e op);
    sl_tag_t t = new_tag();
    cmp_rec_t c;
    pkt_t p;
    bit saved = auto_home;
    auto_home = 1;
    sock_issue(op, line, t);
    wait_cmp(t, c);
    auto_home = saved;
    fab_log.delete();
  endtask

  task automatic reset_all();
    rst_n <= 1'b0;
    wait_cycles(4);
    reset_all_models();
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  function automatic void reset_all_models();
    completed_tags = 0;
    issued_tags = 0;
    first_req_cycle = -1;
    first_pkt_cycle = -1;
    recalls_seen = 0;
    reads_sent = 0;
    remote_reads = 0;
    forwards_done = 0;
    kept_serves = 0;
    probe_valid_q = 1'b0;
    skip_next_look = 0;
    for (int l = 0; l < LINES; l++) begin
      look_installed[l] = 1'b0;
      alloc_hit_empty[l] = 1'b0;
      snooped_out[l] = 1'b0;
      open_cycle[l] = -1;
      look_cycle[l] = -1;
      sock_state[l] = SK_I;
      sock_reads[l] = 0;
      sock_own[l] = 0;
      sock_wb[l] = 0;
      sock_busy[l] = 0;
      sock_version[l] = 0;
      min_version[l] = 0;
      mem_version[l] = 0;
      err_sent[l] = 0;
      home_owner[l] = 0;
      serves[l] = 0;
      putm_wait_serve[l] = 0;
      fwd_pending[l] = 0;
      fwd_parked[l] = 0;
      last_write[l] = 0;
      wb_epoch[l] = 0;
      sharer[l] = 0;
      fab_read_out[l] = 0;
      fab_own_out[l] = 0;
      putm_open[l] = 0;
      snoop_pending[l] = 0;
      recall_expected[l] = 0;
    end
    for (int s = 0; s < RLD_SETS; s++) begin
      rld_victim_ptr[s] = 0;
      for (int w = 0; w < RLD_WAYS; w++) rld_row[s][w] = '{default: 0};
    end
    for (int id = 0; id < 256; id++) buffer_used[id] = 0;
    for (int c = 0; c < 4; c++) reservations[c] = 0;
    buffers_out = 0;
    req_queue.delete();
    tag_open.delete();
    cmp_pending.delete();
    cmp_done.delete();
    rsp_queue.delete();
    fab_log.delete();
    releases.delete();
    recall_queue.delete();
    auto_home = 1;
    wback_stale = 0;
    inject_errors = 0;
    cmp_hold = 0;
    cmp_hold_one = 0;
    data_hold = 0;
    rld_stall = 0;
    rld_steady = 0;
    rld_ready_period = 0;
    rld_rsp_hold = 0;
    rld_latency = RLD_LATENCY;
    req_steady = 0;
    req_hold = 0;
    recall_hold = 0;
    recall_answer_early = 0;
    recall_rsp_hold = 0;
    recall_sent_hold = 0;
    recall_unsent.delete();
  endfunction

  // The pool hands out a fresh recall buffer ID after every allocation
  always @(negedge clk) begin
    if (buffer_used[recall_alloc_id]) begin
      for (int id = 255; id >= 150; id--) begin
        if (!buffer_used[id]) recall_alloc_id = lb_id_t'(id);
      end
    end
  end

  `include "tb_rrt_cases.svh"

endmodule
