// Tracker fabric packets

module bnc_rrt_send
  import bnc_pkg::*;
  import bnc_rrt_pkg::*;
#(
    parameter int unsigned RRT_ENTRIES = 128,
    parameter int unsigned IDX_W = 8,
    localparam int unsigned Entries = RRT_ENTRIES + WB_ENTRIES,
    localparam int unsigned IdxW = $clog2(Entries),
    localparam int unsigned WbIdxW = $clog2(WB_ENTRIES),
    localparam int unsigned WbBase = RRT_ENTRIES,
    localparam int unsigned CtxW = $bits(rld_ctx_e) + IdxW
) (
    input logic clk,
    input logic rst_n,
    bnc_cfg_if.unit cfg,
    bnc_pkt_if.src fab_req,
    bnc_pkt_if.dst fab_rsp,
    bnc_lb_ctl_if.client lb,
    bnc_dir_if.client rld,
    bnc_rrt_view_if.reader view,
    input logic [CtxW-1:0] ctx_out_data,
    input logic ctx_out_valid,
    output logic event_read_q,
    output logic [IDX_W-1:0] fast_idx,
    input logic [LOOK_SLOTS-1:0] look_bound,
    input logic [IDX_W-1:0] look_entry[LOOK_SLOTS],
    input logic look_hit,
    input logic pkt_load_ok,
    output logic pkt_valid_q,
    input logic res_fast,
    // Only some fields of the resolving item are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input item_t res_item_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [IDX_W-1:0] res_new_idx,
    input logic res_req,
    output logic rsp_fast,
    output entry_rsp_t rsp_data,
    output logic [Entries-1:0] rsp_vec,
    output logic send_fire,
    output logic [Entries-1:0] send_onehot,
    input logic [STOCK_W-1:0] stock_q,
    output logic stock_use
);


  logic [Entries-1:0] want_send;
  typedef logic [IDX_W-1:0] idx_t;


  // ---------------------------------------------------------------------
  // Fabric responses
  // ---------------------------------------------------------------------

  logic rsp_valid_q;
  // The release fields of a received packet concern only the packet layer
  /* verilator lint_off UNUSEDSIGNAL */
  pkt_t rsp_pkt_q;
  /* verilator lint_on UNUSEDSIGNAL */
  idx_t rsp_idx;
  logic rsp_in_range;

  assign fab_rsp.ready = rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= fab_rsp.valid;
    end
  end

  always_ff @(posedge clk) begin
    rsp_pkt_q <= fab_rsp.pkt;
  end

  always_comb begin
    rsp_data.opcode   = rsp_pkt_q.hdr.opcode;
    rsp_data.ack_cnt  = rsp_pkt_q.hdr.ack_cnt;
    rsp_data.stale    = rsp_pkt_q.hdr.stale;
    rsp_data.has_data = rsp_pkt_q.has_data;
    rsp_data.buffer   = rsp_pkt_q.buffer;
  end

  always_comb begin
    rsp_vec = '0;
    rsp_in_range = 1'b0;
    rsp_idx = '0;
    if (rsp_pkt_q.hdr.req_txn >= txn_t'(WB_TXN_BASE)) begin
      rsp_in_range = (rsp_pkt_q.hdr.req_txn < txn_t'(WB_TXN_BASE + WB_ENTRIES));
      rsp_idx = idx_t'(WbBase) + idx_t'(rsp_pkt_q.hdr.req_txn - txn_t'(WB_TXN_BASE));
    end else begin
      rsp_in_range = (rsp_pkt_q.hdr.req_txn < txn_t'(RRT_ENTRIES));
      rsp_idx = idx_t'(rsp_pkt_q.hdr.req_txn);
    end
    if (rsp_valid_q && rsp_in_range) begin
      rsp_vec[rsp_idx] = 1'b1;
    end
  end

  // Cancel the reservation of a grant that brought no data, from a flop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lb.cancel_valid <= 1'b0;
    end else begin
      lb.cancel_valid <= rsp_valid_q && rsp_in_range && view.is_req[rsp_idx] &&
          (rsp_pkt_q.hdr.opcode inside {F_GRANT_M, F_ERR_RSP}) && !rsp_pkt_q.has_data;
    end
  end

  assign lb.cancel_class = LB_CLS_RRT;

  // ---------------------------------------------------------------------
  // Request packets
  // ---------------------------------------------------------------------

  logic send_found;
  idx_t send_idx;
  pkt_t pkt_q;
  pkt_t send_pkt;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      want_send[e] = view.valid_q[e] && !view.has_prev_q[e] &&
          (((view.state_q[e] == ST_SEND) && (stock_q != '0) && view.way_ok_q[e] && !view.rld_pending_q[e]) ||
           (view.state_q[e] == ST_WB_PUTM));
    end
  end

  // Search above the last read sent first
  // The pointer moves only on read sends, so a waiting read is passed over by
  // at most RRT_ENTRIES - 1 others and a refilled lower entry cannot starve it.
  idx_t               last_read_q;
  logic [Entries-1:0] above_last;
  logic               above_found;
  logic [Entries-1:0] above_onehot;
  idx_t               above_idx;
  logic               any_found;
  logic [Entries-1:0] any_onehot;
  idx_t               any_idx;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      above_last[e] = (idx_t'(e) > last_read_q);
    end
  end

  bnc_ffs #(
      .N(Entries)
  ) u_send_above_pick (
      .request(want_send & above_last),
      .found  (above_found),
      .onehot (above_onehot),
      .index  (above_idx)
  );

  bnc_ffs #(
      .N(Entries)
  ) u_send_pick (
      .request(want_send),
      .found  (any_found),
      .onehot (any_onehot),
      .index  (any_idx)
  );

  assign send_found  = any_found;
  assign send_onehot = above_found ? above_onehot : any_onehot;
  assign send_idx    = above_found ? above_idx : any_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_read_q <= idx_t'(Entries - 1);
    end else if (send_fire && (send_idx < idx_t'(RRT_ENTRIES))) begin
      last_read_q <= send_idx;
    end
  end

  // Send a request whose early lookup answers now, straight from the answer
  logic                  look_rsp;
  logic     [LOOK_W-1:0] look_rsp_slot;
  rld_ctx_e              ctx_out_kind;
  // A lookup's context holds its slot in the low bits of the index
  /* verilator lint_off UNUSEDSIGNAL */
  idx_t                  ctx_out_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  fast_hit;

  assign {ctx_out_kind, ctx_out_idx} = ctx_out_data;
  assign look_rsp = rld.rsp_valid && ctx_out_valid && (ctx_out_kind == CTX_LOOK);
  assign look_rsp_slot = LOOK_W'(ctx_out_idx);
  assign fast_idx = look_entry[look_rsp_slot];
  // A way left at I by a snoop holds no copy to upgrade, as in the entry's
  // own directory result
  assign fast_hit = rld.rsp_hit && !rld.rsp_unknown && !rld.rsp_marked && ((rld.rsp_state[$bits(
      rld_perm_e
  )-1:0] != RLD_INVALID) || view.held_q[fast_idx]);
  assign rsp_fast = look_rsp && look_bound[look_rsp_slot] && !rld.rsp_full &&
      view.valid_q[fast_idx] && (view.state_q[fast_idx] == ST_SEND) && !view.has_prev_q[fast_idx] &&
      view.rld_pending_q[fast_idx] && (stock_q != '0) && pkt_load_ok && !res_fast;

  assign send_fire = send_found && pkt_load_ok && !res_req && !rsp_fast;


  function automatic fab_op_e request_opcode(input req_op_e op, input logic hit, input logic inv);
    if (op == REQ_RD_SHARED) return F_RD_SHARED;
    if ((op == REQ_UPGRADE) && hit && !inv) return F_UPGRADE;
    return F_RD_OWN;
  endfunction

  always_comb begin
    send_pkt = '0;
    send_pkt.hdr.src = cfg.node_id;
    send_pkt.hdr.req_node = cfg.node_id;
    if (res_fast) begin
      send_pkt.hdr.opcode  = (res_item_q.opcode == SL_RD_SHARED) ? F_RD_SHARED :
          ((res_item_q.opcode == SL_UPGRADE) && look_hit) ? F_UPGRADE : F_RD_OWN;
      send_pkt.hdr.dst = res_item_q.home;
      send_pkt.hdr.req_txn = txn_t'(res_new_idx);
      send_pkt.hdr.addr = pa_of(res_item_q.line);
    end else if (rsp_fast) begin
      send_pkt.hdr.opcode  = request_opcode(view.op_q[fast_idx], fast_hit, view.inv_q[fast_idx]);
      send_pkt.hdr.dst     = view.home_q[fast_idx];
      send_pkt.hdr.req_txn = txn_t'(fast_idx);
      send_pkt.hdr.addr    = pa_of(view.line_q[fast_idx]);
    end else begin
      send_pkt.hdr.dst  = view.home_q[send_idx];
      send_pkt.hdr.addr = pa_of(view.line_q[send_idx]);
      if (view.state_q[send_idx] == ST_WB_PUTM) begin
        send_pkt.hdr.opcode   = F_PUTM;
        send_pkt.hdr.req_txn  = txn_t'(WB_TXN_BASE) + txn_t'(WbIdxW'(send_idx - idx_t'(WbBase)));
        send_pkt.has_data     = 1'b1;
        send_pkt.buffer       = view.buffer_q[send_idx];
        send_pkt.buffer_class = LB_CLS_RRT;
      end else begin
        send_pkt.hdr.opcode =
            request_opcode(view.op_q[send_idx], view.rld_hit_q[send_idx], view.inv_q[send_idx]);
        send_pkt.hdr.req_txn = txn_t'(send_idx);
      end
    end
  end

  assign stock_use = res_fast || rsp_fast || (send_fire && (view.state_q[send_idx] == ST_SEND));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pkt_valid_q  <= 1'b0;
      event_read_q <= 1'b0;
    end else begin
      if (res_fast || rsp_fast || send_fire) begin
        pkt_valid_q <= 1'b1;
      end else if (fab_req.ready) begin
        pkt_valid_q <= 1'b0;
      end
      event_read_q <= stock_use;
    end
  end

  always_ff @(posedge clk) begin
    if (res_fast || rsp_fast || send_fire) begin
      pkt_q <= send_pkt;
    end
  end

  assign fab_req.valid = pkt_valid_q;
  assign fab_req.pkt   = pkt_q;


endmodule
