// Remote request tracker proof wrapper

module bnc_rrt_formal
  import bnc_pkg::*;
  import bnc_rrt_pkg::*;
#(
    parameter int unsigned RRT_ENTRIES = 16,
    parameter int unsigned LINE_BITS   = 1
) (
    input logic clk,
    input logic rst_n,

    // Socket requests and early lookups
    input logic    req_valid,
    input sl_op_e  req_opcode,
    input sl_tag_t req_tag,
    input pa_t     req_addr,
    input logic    req_has_data,
    input lb_id_t  req_buffer,
    input logic    token_ask,
    input logic    token_give_back,
    input logic    look_valid,
    input sl_tag_t look_tag,
    input pa_t     look_addr,
    input logic    drop_valid,
    input sl_tag_t drop_tag,

    // Completions, fabric and directory
    input logic                         cmp_ready,
    input logic                         cmp_data_room,
    input logic                         cmp_sent,
    input sl_tag_t                      cmp_sent_tag,
    input logic                         fab_req_ready,
    input logic                         fab_rsp_valid,
    input pkt_t                         fab_rsp_pkt,
    input logic                         rld_req_ready,
    input logic                         rld_rsp_valid,
    input logic                         rld_rsp_hit,
    input logic                         rld_rsp_unknown,
    input logic       [  DIR_WAY_W-1:0] rld_rsp_way,
    input logic       [RLD_STATE_W-1:0] rld_rsp_state,
    input logic                         rld_rsp_marked,
    input logic                         rld_rsp_victim_valid,
    input line_addr_t                   rld_rsp_victim_line,
    input logic       [RLD_STATE_W-1:0] rld_rsp_victim_state,
    input logic                         rld_rsp_full,

    // Snoop engine, recalls and pool
    input logic       probe_valid,
    input fab_hdr_t   probe_hdr,
    input logic       release_ready,
    input logic       served_valid,
    input line_addr_t served_line,
    input logic       recall_sent_valid,
    input sl_tag_t    recall_sent_tag,
    input logic       recall_req_ready,
    input logic       recall_rsp_valid,
    input sl_op_e     recall_rsp_opcode,
    input sl_tag_t    recall_rsp_tag,
    input mesi_e      recall_rsp_state,
    input logic       recall_rsp_has_data,
    input logic       recall_rsp_poison,
    input logic       recall_rsp_error,
    input lb_id_t     recall_rsp_buffer,
    input logic       reserve_grant,
    input logic       alloc_grant,
    input lb_id_t     alloc_id
);

  localparam int unsigned Entries = RRT_ENTRIES + WB_ENTRIES;

  bnc_cfg_if cfg ();
  bnc_sreq_if req ();
  bnc_wb_token_if wb_token ();
  bnc_rrt_look_if look ();
  bnc_scmp_if cmp ();
  bnc_pkt_if fab_req ();
  bnc_pkt_if fab_rsp ();
  bnc_dir_if #(.STATE_W(RLD_STATE_W)) rld ();
  bnc_rrt_probe_if probe ();
  bnc_sl_txn_if recall ();
  bnc_lb_ctl_if lb ();
  bnc_err_if err ();

  // Fixed configuration, node 0 of four
  assign cfg.enable = 1'b1;
  assign cfg.running = 1'b1;
  assign cfg.node_id = '0;
  assign cfg.node_count = NODE_COUNT_W'(4);
  assign cfg.route = '0;
  assign cfg.replay_timeout = '1;
  assign cfg.replay_limit = '1;
  assign cfg.uc_timeout = '1;

  // Drive the inputs from the free ports
  assign req.valid = req_valid;
  assign req.opcode = req_opcode;
  assign req.tag = req_tag;
  assign req.addr = req_addr;
  assign req.home = NODE_W'(1);
  assign req.info = '0;
  assign req.has_data = req_has_data;
  assign req.buffer = req_buffer;
  assign wb_token.ask = token_ask;
  assign wb_token.give_back = token_give_back;
  assign look.look_valid = look_valid;
  assign look.look_tag = look_tag;
  assign look.look_addr = look_addr;
  assign look.drop_valid = drop_valid;
  assign look.drop_tag = drop_tag;
  assign cmp.ready = cmp_ready;
  assign cmp.data_room = cmp_data_room;
  assign cmp.sent = cmp_sent;
  assign cmp.sent_tag = cmp_sent_tag;
  assign fab_req.ready = fab_req_ready;
  assign fab_rsp.valid = fab_rsp_valid;
  assign fab_rsp.pkt = fab_rsp_pkt;
  assign rld.req_ready = rld_req_ready;
  assign rld.rsp_valid = rld_rsp_valid;
  assign rld.rsp_id = '0;
  assign rld.rsp_hit = rld_rsp_hit;
  assign rld.rsp_unknown = rld_rsp_unknown;
  assign rld.rsp_way = rld_rsp_way;
  assign rld.rsp_state = rld_rsp_state;
  assign rld.rsp_marked = rld_rsp_marked;
  assign rld.rsp_victim_valid = rld_rsp_victim_valid;
  assign rld.rsp_victim_line = rld_rsp_victim_line;
  assign rld.rsp_victim_state = rld_rsp_victim_state;
  assign rld.rsp_full = rld_rsp_full;
  assign probe.probe_valid = probe_valid;
  assign probe.probe_hdr = probe_hdr;
  assign probe.release_ready = release_ready;
  assign probe.served_valid = served_valid;
  assign probe.served_line = served_line;
  assign probe.recall_sent_valid = recall_sent_valid;
  assign probe.recall_sent_tag = recall_sent_tag;
  assign recall.req_ready = recall_req_ready;
  assign recall.rsp_valid = recall_rsp_valid;
  assign recall.rsp_opcode = recall_rsp_opcode;
  assign recall.rsp_tag = recall_rsp_tag;
  assign recall.rsp_state = recall_rsp_state;
  assign recall.rsp_has_data = recall_rsp_has_data;
  assign recall.rsp_poison = recall_rsp_poison;
  assign recall.rsp_error = recall_rsp_error;
  assign recall.rsp_buffer = recall_rsp_buffer;
  assign recall.rsp_addr = '0;
  assign lb.reserve_grant = reserve_grant;
  assign lb.alloc_grant = alloc_grant;
  assign lb.alloc_id = alloc_id;

  bnc_rrt #(
      .RRT_ENTRIES(RRT_ENTRIES)
  ) u_rrt (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .req(req),
      .wb_token(wb_token),
      .look(look),
      .cmp(cmp),
      .fab_req(fab_req),
      .fab_rsp(fab_rsp),
      .rld(rld),
      .probe(probe),
      .recall(recall),
      .lb(lb),
      .err(err)
  );

`ifdef FORMAL
  logic started;

  // Start in reset
  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // Narrow the lines to LINE_BITS bits
  always_comb begin
    assume (line_of(req_addr) < line_addr_t'(1 << LINE_BITS));
    assume (line_of(look_addr) < line_addr_t'(1 << LINE_BITS));
    assume (line_of(fab_rsp_pkt.hdr.addr) < line_addr_t'(1 << LINE_BITS));
    assume (line_of(probe_hdr.addr) < line_addr_t'(1 << LINE_BITS));
    assume (rld_rsp_victim_line < line_addr_t'(1 << LINE_BITS));
    assume (served_line < line_addr_t'(1 << LINE_BITS));
  end

  // Narrow the tags, buffers and packet fields that the properties do not
  // read, which keeps the unrolled runs small
  always_comb begin
    assume (req_addr[LINE_OFFSET_W-1:0] == '0 && look_addr[LINE_OFFSET_W-1:0] == '0);
    assume (req_tag < sl_tag_t'(4) && look_tag < sl_tag_t'(4) && drop_tag < sl_tag_t'(4));
    assume (req_buffer == '0 && alloc_id < lb_id_t'(4) && recall_rsp_buffer == '0);
    assume (recall_rsp_tag < sl_tag_t'(4));
    assume (fab_rsp_pkt.hdr.src == NODE_W'(1) && fab_rsp_pkt.hdr.dst == '0);
    assume (fab_rsp_pkt.hdr.req_node == '0 && fab_rsp_pkt.hdr.home_txn == '0);
    assume (fab_rsp_pkt.hdr.info == '0 && fab_rsp_pkt.hdr.addr[LINE_OFFSET_W-1:0] == '0);
    assume (fab_rsp_pkt.hdr.ack_cnt < ack_cnt_t'(2));
    assume (fab_rsp_pkt.buffer == '0 && !fab_rsp_pkt.release_buffer);
    assume (fab_rsp_pkt.buffer_class == LB_CLS_RRT);
    assume (probe_hdr.src == NODE_W'(2) && probe_hdr.dst == '0 && probe_hdr.req_node == NODE_W'(2));
    assume (probe_hdr.req_txn == '0 && probe_hdr.home_txn == '0 && probe_hdr.info == '0);
    assume (probe_hdr.ack_cnt == '0 && probe_hdr.addr[LINE_OFFSET_W-1:0] == '0);
    assume (rld_rsp_way < DIR_WAY_W'(2));
  end

  // Follow the socket's tags at the ports: open from the request to its
  // completion, and handed to the link agent until it reports the
  // completion sent. The socket never reuses an open tag.
  localparam int unsigned Tags = 4;
  logic [Tags-1:0] open_q;
  logic [Tags-1:0] handed_q;
  logic req_fire;
  logic cmp_fire;

  assign req_fire = req.valid && req.ready;
  assign cmp_fire = cmp.valid && cmp.ready;

  // Count the writeback tokens reserved, as the link agent does, and give
  // back only one that no offered WbMtoI may spend
  logic [3:0] tokens_held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tokens_held_q <= '0;
    end else begin
      tokens_held_q <= tokens_held_q + 4'(wb_token.ask && wb_token.grant) -
          4'(wb_token.give_back) - 4'(req_fire && sl_takes_wb_token(req.opcode));
    end
  end

  always_comb begin
    if (token_give_back) begin
      assume (tokens_held_q > 4'(req_valid && sl_takes_wb_token(req_opcode)));
    end
  end

  always_comb begin
    assume (req_opcode inside {SL_RD_SHARED, SL_RD_OWN, SL_UPGRADE, SL_WB_MTOI, SL_EVICT});
    if (req_valid) assume (!open_q[req_tag[1:0]]);
    if (cmp_sent) assume (cmp_sent_tag < sl_tag_t'(Tags) && handed_q[cmp_sent_tag[1:0]]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q   <= '0;
      handed_q <= '0;
    end else begin
      if (req_fire) open_q[req.tag[1:0]] <= 1'b1;
      if (cmp_fire) begin
        open_q[cmp.tag[1:0]]   <= 1'b0;
        handed_q[cmp.tag[1:0]] <= 1'b1;
      end
      if (cmp_sent) handed_q[cmp_sent_tag[1:0]] <= 1'b0;
    end
  end

  // Check every completion answers an open request, so no read is
  // answered twice
  always_comb begin
    if (started && rst_n && cmp_fire) begin
      assert (cmp.tag < sl_tag_t'(Tags));
      assert (open_q[cmp.tag[1:0]]);
    end
  end

  // Check every merged read waits in exactly one list: each waiting slot
  // is the head of one entry's list or follows exactly one waiting slot
  // that is not a tail, and no list of an entry is empty
  logic [WAITERS-1:0] waiter_valid;
  logic [WAITERS-1:0] waiter_tail;
  logic [WAITERS-1:0] waiter_once;
  logic               empty_list;

  assign waiter_valid = u_rrt.waiter_valid_q;

  always_comb begin
    waiter_tail = '0;
    empty_list  = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      if (u_rrt.valid_q[e] && u_rrt.view.wl_any_q[e]) begin
        waiter_tail[u_rrt.view.wl_tail_q[e]] = 1'b1;
        if (!waiter_valid[u_rrt.view.wl_head_q[e]] || !waiter_valid[u_rrt.view.wl_tail_q[e]]) begin
          empty_list = 1'b1;
        end
      end
    end
    for (int w = 0; w < WAITERS; w++) begin
      automatic logic seen = 1'b0;
      automatic logic twice = 1'b0;
      for (int e = 0; e < Entries; e++) begin
        if (u_rrt.valid_q[e] && u_rrt.view.wl_any_q[e] && (u_rrt.view.wl_head_q[e] == WAITER_W'(w))) begin
          twice = twice || seen;
          seen  = 1'b1;
        end
      end
      for (int v = 0; v < WAITERS; v++) begin
        if (waiter_valid[v] && !waiter_tail[v] && (u_rrt.ev.waiter_next[v] == WAITER_W'(w))) begin
          twice = twice || seen;
          seen  = 1'b1;
        end
      end
      waiter_once[w] = seen && !twice;
    end
    if (started && rst_n) begin
      assert (!empty_list);
      assert ((waiter_valid & ~waiter_once) == '0);
    end
  end

  // Check one head entry and one sent owner per line
  logic heads_shared;
  logic owners_shared;
  logic sent_owner[Entries];

  always_comb begin
    heads_shared  = 1'b0;
    owners_shared = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      sent_owner[e] = u_rrt.is_req[e] && (u_rrt.state_q[e] inside {ST_GRANT, ST_CMP, ST_RELEASE});
    end
    for (int e = 0; e < Entries; e++) begin
      for (int f = e + 1; f < Entries; f++) begin
        if (u_rrt.valid_q[e] && u_rrt.valid_q[f] && (u_rrt.line_q[e] == u_rrt.line_q[f])) begin
          if (!u_rrt.has_prev_q[e] && !u_rrt.has_prev_q[f]) heads_shared = 1'b1;
          if (sent_owner[e] && sent_owner[f]) owners_shared = 1'b1;
        end
      end
    end
    if (started && rst_n) begin
      assert (!heads_shared);
      assert (!owners_shared);
    end
  end

  // Reach an entry linked behind another of its line, a merged read, a
  // granted request, a completion and a merged read answered
  logic linked_behind;
  logic granted;

  always_comb begin
    linked_behind = 1'b0;
    granted = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      if (u_rrt.valid_q[e] && u_rrt.has_prev_q[e]) linked_behind = 1'b1;
      if (u_rrt.valid_q[e] && u_rrt.state_q[e] == ST_GRANT) granted = 1'b1;
    end
    if (started && rst_n) begin
      cover (linked_behind);
      cover (u_rrt.res_merge);
      cover (cmp_fire);
      cover (cmp_fire && !u_rrt.u_cmp.cmp_is_owner);
      cover (granted);
    end
  end
`endif

endmodule
