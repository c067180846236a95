// Home tracker output picks and packets

module bnc_ht_send
  import bnc_pkg::*;
#(
    parameter  int unsigned ENTRIES = 96,
    localparam int unsigned IndexW  = $clog2(ENTRIES)
) (
    input logic  clk,
    input logic  rst_n,
    input logic  live,
    input node_t node_id,

    // Work offered by the entries
    input logic [ENTRIES-1:0] want_reserve,
    input logic [ENTRIES-1:0] want_buffer,
    input logic [ENTRIES-1:0] want_free,
    input logic [ENTRIES-1:0] want_cancel,
    input logic [ENTRIES-1:0] want_sock,
    input logic [ENTRIES-1:0] want_snp,
    input logic [ENTRIES-1:0] want_rsp,
    input logic [ENTRIES-1:0] want_fwd,

    // Requests of the next cycle for the launched picks
    input logic [ENTRIES-1:0] want_sock_next,
    input logic [ENTRIES-1:0] want_write_next,
    input logic [ENTRIES-1:0] want_snp_next,

    // Entries known to ask next
    input logic              buffer_load_valid,
    input logic [IndexW-1:0] buffer_load_index,
    input logic              buffer_run,
    input logic              sock_load_valid,
    input logic [IndexW-1:0] sock_load_index,

    // Socket writes held back for a socket snoop, and snoop answers held
    // back for a waiting socket write
    input logic write_block,
    input logic write_hold,
    input logic answer_hold,

    // Entry fields
    input line_addr_t [ENTRIES-1:0] lines,
    input lb_id_t                   buffer   [ENTRIES],
    input logic       [ENTRIES-1:0] buf_held,
    input sl_op_e                   sock_op  [ENTRIES],
    input mesi_e                    snp_state[ENTRIES],
    input sl_tag_t                  snp_tag  [ENTRIES],
    input fab_op_e                  rsp_op   [ENTRIES],
    input node_t                    req_node [ENTRIES],
    input txn_t                     req_txn  [ENTRIES],
    input ack_cnt_t                 ack_cnt  [ENTRIES],
    input logic       [ENTRIES-1:0] rsp_stale,
    input logic       [ENTRIES-1:0] rsp_data,
    input logic       [ENTRIES-1:0] fwd_pend,
    input fab_op_e                  fwd_op   [ENTRIES],
    input node_t                    fwd_dst  [ENTRIES],
    input logic       [ENTRIES-1:0] to_home,
    input logic       [ENTRIES-1:0] unknown,
    input node_mask_t               inv_mask [ENTRIES],

    // Picks
    output logic                     reserve_valid,
    output logic       [ IndexW-1:0] reserve_index,
    output logic       [ENTRIES-1:0] reserve_busy,
    output logic                     buffer_valid,
    output logic       [ IndexW-1:0] buffer_index,
    output logic                     free_valid,
    output logic       [ IndexW-1:0] free_index,
    output logic                     cancel_valid,
    output logic       [ IndexW-1:0] cancel_index,
    output logic                     sock_valid,
    output logic       [ IndexW-1:0] sock_index,
    output logic                     snp_valid,
    output logic       [ IndexW-1:0] snp_index,
    output logic                     rsp_valid,
    output logic       [ IndexW-1:0] rsp_pick,
    output logic                     fwd_valid,
    output logic       [ IndexW-1:0] fwd_pick,
    output logic                     fwd_inv,
    output node_mask_t               fwd_mask,
    output node_mask_t               inv_onehot,
    output node_t                    inv_next,
    output logic                     fwd_room,
    output logic                     rsp_room,

    // Ports
    bnc_lb_ctl_if.client    lb,
    bnc_sl_txn_if.initiator sock,
    bnc_sl_txn_if.target    sock_snp,
    bnc_pkt_if.src          fab_rsp_out,
    bnc_pkt_if.src          fab_fwd_out
);

  typedef logic [IndexW-1:0] index_t;

  // Pool reservation and allocation. The reserve pick moves on every
  // cycle, because the pool answers a cycle after the request leaves. The
  // entry answered now is reported as the reserve event.
  logic   reserve_ask_valid;
  index_t reserve_ask_index;
  logic   reserve_sent_valid;
  index_t reserve_sent_index;
  // The entry table reads the grant straight from the port
  // verilator lint_off UNUSEDSIGNAL
  logic   reserve_answer_grant;
  // verilator lint_on UNUSEDSIGNAL

  bnc_ht_pick #(
      .N(ENTRIES)
  ) u_reserve_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (want_reserve),
      .accept    (1'b1),
      .load_valid(1'b0),
      .load_index('0),
      .valid     (reserve_ask_valid),
      .index     (reserve_ask_index)
  );

  bnc_lbp_reserve #(
      .TAG_W(IndexW)
  ) u_reserve (
      .clk          (clk),
      .rst_n        (rst_n),
      .ask_valid    (reserve_ask_valid),
      .ask_class    (LB_CLS_HT),
      .ask_tag      (reserve_ask_index),
      .sent_valid   (reserve_sent_valid),
      .sent_tag     (reserve_sent_index),
      .answer_valid (reserve_valid),
      .answer_tag   (reserve_index),
      .answer_grant (reserve_answer_grant),
      .reserve_valid(lb.reserve_valid),
      .reserve_class(lb.reserve_class),
      .reserve_grant(lb.reserve_grant)
  );

  always_comb begin
    reserve_busy = '0;
    if (reserve_sent_valid) begin
      reserve_busy[reserve_sent_index] = 1'b1;
    end
    if (reserve_valid) begin
      reserve_busy[reserve_index] = 1'b1;
    end
  end

  bnc_ht_pick #(
      .N(ENTRIES)
  ) u_buffer_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (want_buffer),
      .accept    (lb.alloc_grant),
      .load_valid(buffer_load_valid),
      .load_index(buffer_load_index),
      .valid     (buffer_valid),
      .index     (buffer_index)
  );

  bnc_ht_pick #(
      .N(ENTRIES)
  ) u_free_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (want_free),
      .accept    (1'b1),
      .load_valid(1'b0),
      .load_index('0),
      .valid     (free_valid),
      .index     (free_index)
  );

  bnc_ht_pick #(
      .N(ENTRIES)
  ) u_cancel_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (want_cancel),
      .accept    (1'b1),
      .load_valid(1'b0),
      .load_index('0),
      .valid     (cancel_valid),
      .index     (cancel_index)
  );

  assign lb.alloc_valid  = buffer_valid;
  assign lb.alloc_class  = LB_CLS_HT;
  assign lb.free_class   = LB_CLS_HT;
  assign lb.cancel_class = LB_CLS_HT;

  // Send frees and cancels from flops
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lb.free_valid   <= 1'b0;
      lb.cancel_valid <= 1'b0;
    end else begin
      lb.free_valid   <= free_valid;
      lb.cancel_valid <= cancel_valid;
    end
  end

  always_ff @(posedge clk) begin
    lb.free_id <= buffer[free_index];
  end

  // Socket requests. A decided entry whose buffer is granted now asks next.
  // A buffer taken during the lookup loads nothing, because its entry has
  // no socket request yet.
  logic   buffer_to_sock;
  logic   sock_next_valid;
  index_t sock_next_index;

  assign buffer_to_sock  = buffer_valid && lb.alloc_grant && buffer_run;
  assign sock_next_valid = buffer_to_sock || sock_load_valid;
  assign sock_next_index = buffer_to_sock ? buffer_index : sock_load_index;

  logic sock_pick_valid;
  logic sock_write;
  logic sock_pick_write;
  logic sock_held;

  // The pick keeps in flops whether its entry still asks and whether it
  // asks for a write, so the port valid is a few gates from flops
  bnc_ht_pick_launch #(
      .N(ENTRIES)
  ) u_sock_pick (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (want_sock),
      .request_next(want_sock_next),
      .mark_next   (want_write_next),
      .marked      (sock_pick_write),
      .accept      (sock.req_ready || sock_held),
      .taken       (sock_valid && sock.req_ready),
      .load_valid  (sock_next_valid),
      .load_index  (sock_next_index),
      .valid       (sock_pick_valid),
      .index       (sock_index)
  );

  // Hold a picked write back for a socket snoop, and pass it over so that
  // the pick moves on. The arrival flag comes straight from the link
  // agent's input flop and meets the pick's write flag in the last gates
  // before the port.
  assign sock_write        = sock_op[sock_index] inside {SL_WB_MTOI, SL_WB_MTOS};
  assign sock_held         = sock_pick_valid && sock_pick_write && (write_block || write_hold);
  assign sock_valid        = sock_pick_valid && !sock_held;

  assign sock.req_valid    = sock_valid;
  assign sock.req_opcode   = sock_op[sock_index];
  assign sock.req_tag      = sl_tag_t'(sock_index);
  assign sock.req_addr     = pa_of(lines[sock_index]);
  assign sock.req_has_data = sock_write;
  assign sock.req_buffer   = buffer[sock_index];
  assign sock.rsp_ready    = live;

  // Socket snoop answers. A held-back answer is passed over like a held
  // write.
  logic snp_pick_valid;
  logic snp_marked;

  bnc_ht_pick_launch #(
      .N(ENTRIES)
  ) u_snp_pick (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (want_snp),
      .request_next(want_snp_next),
      .mark_next   ('0),
      .marked      (snp_marked),
      .accept      (sock_snp.rsp_ready || answer_hold),
      .taken       (1'b0),
      .load_valid  (1'b0),
      .load_index  ('0),
      .valid       (snp_pick_valid),
      .index       (snp_index)
  );

  assign snp_valid             = snp_pick_valid && !answer_hold;
  assign sock_snp.rsp_valid    = snp_valid;
  assign sock_snp.rsp_opcode   = snp_state[snp_index] == MESI_S ? SL_RSP_S : SL_RSP_I;
  assign sock_snp.rsp_tag      = snp_tag[snp_index];
  assign sock_snp.rsp_state    = snp_state[snp_index];
  assign sock_snp.rsp_has_data = buf_held[snp_index];
  assign sock_snp.rsp_poison   = 1'b0;
  assign sock_snp.rsp_error    = unknown[snp_index] && snp_state[snp_index] == MESI_I;
  assign sock_snp.rsp_buffer   = buffer[snp_index];
  assign sock_snp.rsp_addr     = pa_of(lines[snp_index]);

  // Grants and write acks to the requester

  bnc_ht_pick #(
      .N(ENTRIES)
  ) u_rsp_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (want_rsp),
      .accept    (rsp_room),
      .load_valid(1'b0),
      .load_index('0),
      .valid     (rsp_valid),
      .index     (rsp_pick)
  );

  pkt_t rsp_pkt;
  logic rsp_out_valid_q;
  pkt_t rsp_out_q;

  always_comb begin
    rsp_pkt                = '0;
    rsp_pkt.hdr.opcode     = rsp_op[rsp_pick];
    rsp_pkt.hdr.dst        = req_node[rsp_pick];
    rsp_pkt.hdr.src        = node_id;
    rsp_pkt.hdr.req_node   = req_node[rsp_pick];
    rsp_pkt.hdr.req_txn    = req_txn[rsp_pick];
    rsp_pkt.hdr.home_txn   = txn_t'(rsp_pick);
    rsp_pkt.hdr.addr       = pa_of(lines[rsp_pick]);
    rsp_pkt.hdr.ack_cnt    = ack_cnt[rsp_pick];
    rsp_pkt.hdr.stale      = rsp_stale[rsp_pick];
    rsp_pkt.has_data       = rsp_data[rsp_pick];
    rsp_pkt.buffer         = buffer[rsp_pick];

    // Hand the line to the packet layer, which frees it once read
    rsp_pkt.release_buffer = rsp_data[rsp_pick];
    rsp_pkt.buffer_class   = LB_CLS_HT;
  end

  // Drive the port from an output register like the forward port. The
  // entry counts its response as sent when the register takes it, and the
  // packet carries its buffer, so the entry may be freed meanwhile.
  assign rsp_room = !rsp_out_valid_q || fab_rsp_out.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_out_valid_q <= 1'b0;
    end else if (rsp_room) begin
      rsp_out_valid_q <= rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_valid && rsp_room) begin
      rsp_out_q <= rsp_pkt;
    end
  end

  assign fab_rsp_out.valid = rsp_out_valid_q;
  assign fab_rsp_out.pkt   = rsp_out_q;

  // Forwards and invalidations
  logic inv_found;

  bnc_ht_pick #(
      .N(ENTRIES)
  ) u_fwd_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (want_fwd),
      .accept    (fwd_room),
      .load_valid(1'b0),
      .load_index('0),
      .valid     (fwd_valid),
      .index     (fwd_pick)
  );

  // The entry keeps the first node of its Inv mask in fwd_dst, so the
  // packet leaves without a search. The node after it is found here, for
  // the next Inv.
  assign fwd_mask = inv_mask[fwd_pick];
  assign fwd_inv  = !fwd_pend[fwd_pick];

  always_comb begin
    inv_onehot = '0;
    inv_onehot[fwd_dst[fwd_pick]] = 1'b1;
  end

  // verilator lint_off UNUSEDSIGNAL
  node_mask_t inv_next_onehot;
  // verilator lint_on UNUSEDSIGNAL

  bnc_ffs #(
      .N(MAX_NODES)
  ) u_inv_next (
      .request(fwd_mask & ~inv_onehot),
      .found  (inv_found),
      .onehot (inv_next_onehot),
      .index  (inv_next)
  );

  // Build the packet from the held pick into an output register, so the
  // port is driven from flops. The entry counts its forward or Inv as sent
  // when the register takes it.
  pkt_t fwd_pkt;
  logic fwd_out_valid_q;
  pkt_t fwd_out_q;

  always_comb begin
    fwd_pkt              = '0;
    fwd_pkt.hdr.opcode   = fwd_inv ? F_INV : fwd_op[fwd_pick];
    fwd_pkt.hdr.dst      = fwd_dst[fwd_pick];
    fwd_pkt.hdr.src      = node_id;
    fwd_pkt.hdr.req_node = to_home[fwd_pick] ? node_id : req_node[fwd_pick];
    fwd_pkt.hdr.req_txn  = to_home[fwd_pick] ? txn_t'(fwd_pick) : req_txn[fwd_pick];
    fwd_pkt.hdr.home_txn = txn_t'(fwd_pick);
    fwd_pkt.hdr.to_home  = to_home[fwd_pick];
    fwd_pkt.hdr.addr     = pa_of(lines[fwd_pick]);
  end

  assign fwd_room = !fwd_out_valid_q || fab_fwd_out.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fwd_out_valid_q <= 1'b0;
    end else if (fwd_room) begin
      fwd_out_valid_q <= fwd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fwd_valid && fwd_room) begin
      fwd_out_q <= fwd_pkt;
    end
  end

  assign fab_fwd_out.valid = fwd_out_valid_q;
  assign fab_fwd_out.pkt   = fwd_out_q;


  // The socket completion is read by the tracker itself
  // verilator lint_off UNUSEDSIGNAL
  logic unused_ports;
  assign unused_ports = ^{sock.rsp_valid, sock.rsp_opcode, sock.rsp_tag, sock.rsp_state, sock.rsp_has_data,
                          sock.rsp_poison, sock.rsp_buffer, sock_snp.req_valid, sock_snp.req_opcode,
                          sock_snp.req_tag, sock_snp.req_addr, sock_snp.req_has_data, sock_snp.req_buffer,
                          inv_found, snp_marked};
  // verilator lint_on UNUSEDSIGNAL

endmodule
