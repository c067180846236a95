// Home tracker decisions and output work

module bnc_ht_work
  import bnc_pkg::*;
  import bnc_ht_pkg::*;
#(
    parameter  int unsigned ENTRIES = 96,
    localparam int unsigned IndexW  = $clog2(ENTRIES)
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      live,
    input node_t                                     node_id,
    input logic                   [NODE_COUNT_W-1:0] node_count,
          bnc_ht_entry_if.work                       ent,
          bnc_ht_event_if.work                       ev,
          bnc_pkt_if.dst                             fab_rsp,
          bnc_pkt_if.src                             fab_fwd_out,
          bnc_pkt_if.src                             fab_rsp_out,
          bnc_sl_txn_if.initiator                    sock,
          bnc_sl_txn_if.target                       sock_snp,
    input logic                                      snp_arriving,
          bnc_lb_ctl_if.client                       lb
);

  typedef logic [IndexW-1:0] index_t;

  logic [ENTRIES-1:0] evict_range;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      evict_range[entry] = entry >= EVICT_BASE;
    end
  end

  logic                     write_block;
  logic                     write_hold;
  logic                     answer_hold;

  // Decision, from a directory answer or a waiting entry

  logic       [ENTRIES-1:0] want_decide;
  logic                     decide_pick_valid;
  index_t                   decide_pick;
  logic                     decide_applied;
  logic                     decide_own_answer;
  logic                     decide_unknown;
  ht_kind_e                 decide_kind;
  node_t                    decide_requester;
  logic                     read_take;
  logic                     read_done;
  logic                     read_use;
  logic                     read_valid_q;
  index_t                   read_index_q;
  ht_kind_e                 read_kind_q;
  node_t                    read_requester_q;
  exd_state_t               read_state_q;
  logic                     read_applied_q;
  logic                     read_own_answer_q;
  logic                     read_unknown_q;
  logic                     read_side_q;
  index_t                   read_host_q;
  logic                     bypass;
  logic                     now_valid;
  index_t                   now_index;
  exd_state_t               now_state;
  ht_plan_t                 now_plan;
  logic                     now_side;
  logic       [ENTRIES-1:0] deciding;

  // Leave out the entry whose decision is being written
  always_comb begin
    deciding = '0;
    if (ev.decide_valid) begin
      deciding[ev.decide_index] = 1'b1;
    end
  end

  assign want_decide = ent.want_decide & ~deciding;

  assign bypass = ev.rsp_head && !ent.state_known[ev.rsp_index] && !ent.amap_wait[ev.rsp_index] && !ev.decide_block;

  bnc_ht_pick #(
      .N(ENTRIES)
  ) u_decide_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (want_decide),
      .accept    (!read_valid_q || read_done),
      .load_valid(1'b0),
      .load_index('0),
      .valid     (decide_pick_valid),
      .index     (decide_pick)
  );

  // Read the picked entry's fields into the decision registers. They stay
  // unchanged while the entry waits in HP_DECIDE, and the entry is checked
  // again when the decision is made.
  assign read_done = !ev.rsp_new;
  assign read_take = decide_pick_valid && (!read_valid_q || read_done);
  // A victim on its way in holds back only the decision, not the pick. A
  // pick dropped in every blocked cycle starved the eviction entries when
  // allocating lookups answered once every six cycles.
  assign read_use  = read_valid_q && want_decide[read_index_q] && !ev.decide_block;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else if (read_take || read_done) begin
      read_valid_q <= read_take;
    end
  end

  always_ff @(posedge clk) begin
    if (read_take) begin
      read_index_q      <= decide_pick;
      read_kind_q       <= ent.kind[decide_pick];
      read_requester_q  <= ent.req_node[decide_pick];
      read_state_q      <= ent.state[decide_pick];
      read_applied_q    <= ent.applied[decide_pick];
      read_own_answer_q <= ent.own_answer[decide_pick];
      read_unknown_q    <= ent.unknown[decide_pick];
      read_side_q       <= ent.side[decide_pick];
      read_host_q       <= ent.host[decide_pick];
    end
  end

  // A directory answer takes the decision stage in its cycle and holds the
  // read entry back. Its request fields come with the answer, so the bypass
  // term gates only the writes and not the inputs of the decision.
  assign now_valid = ev.rsp_new ? bypass : read_use;
  assign now_index = ev.rsp_new ? ev.rsp_index : read_index_q;
  assign now_side  = !ev.rsp_new && read_side_q;

  always_comb begin
    decide_kind       = read_kind_q;
    decide_requester  = read_requester_q;
    now_state         = read_state_q;
    decide_applied    = read_applied_q;
    decide_own_answer = read_own_answer_q;
    decide_unknown    = read_unknown_q;
    if (ev.rsp_new) begin
      decide_kind       = ev.rsp_kind;
      decide_requester  = ev.rsp_req_node;
      now_state         = ev.dir_hit ? exd_state_t'(ev.dir_state) : ht_home_state();
      decide_applied    = ev.rsp_applied;
      decide_own_answer = 1'b1;
      decide_unknown    = ev.dir_unknown;
    end
  end

  bnc_ht_decide u_decide (
      .kind      (decide_kind),
      .state     (now_state),
      .applied   (decide_applied),
      .own_answer(decide_own_answer),
      .unknown   (decide_unknown),
      .refused   (ent.refused[now_index]),
      .requester (decide_requester),
      .home_node (node_id),
      .node_count(node_count),
      .plan      (now_plan)
  );

  // Write the decision into the entry in the next cycle. The entry is left
  // out of the decision pick meanwhile, and a snoop started beside a host
  // in that cycle takes the host's new state from the decision.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev.decide_valid <= 1'b0;
      ev.bypass       <= 1'b0;
      ev.side_apply   <= 1'b0;
    end else begin
      ev.decide_valid <= now_valid;
      ev.bypass       <= ev.rsp_new && bypass;
      ev.side_apply   <= now_valid && now_side;
    end
  end

  always_ff @(posedge clk) begin
    ev.decide_index   <= now_index;
    ev.decide_state   <= now_state;
    ev.plan           <= now_plan;
    ev.decide_unknown <= decide_unknown;
    ev.side_target    <= read_host_q;
  end

  // ---------------------------------------------------------------------
  // Work offered to the outputs
  // ---------------------------------------------------------------------

  logic [ENTRIES-1:0] run;
  logic [ENTRIES-1:0] socket_done;
  logic [ENTRIES-1:0] want_reserve;
  logic [ENTRIES-1:0] want_cancel;
  logic [ENTRIES-1:0] want_buffer;
  logic [ENTRIES-1:0] want_sock;
  logic [ENTRIES-1:0] want_rsp;
  logic [ENTRIES-1:0] want_fwd;
  logic [ENTRIES-1:0] want_snp;
  logic [ENTRIES-1:0] want_free;
  logic [ENTRIES-1:0] want_release;
  logic [ENTRIES-1:0] sock_write;
  logic [ENTRIES-1:0] want_side;

  // The request flops leave out the events of this cycle outside the entry.
  // A host whose request a side decision changes in this cycle sends
  // nothing, because its Invs, grant and data use may change.
  logic [ENTRIES-1:0] answer_here;
  logic [ENTRIES-1:0] side_hold;
  logic [ENTRIES-1:0] reserve_busy;

  always_comb begin
    answer_here = '0;
    side_hold   = '0;
    if (ev.rsp_mine) begin
      answer_here[ev.rsp_index] = 1'b1;
    end
    if (ev.side_apply) begin
      side_hold[ev.side_target] = 1'b1;
    end
  end

  assign want_reserve = ent.want_reserve & ~answer_here & ~reserve_busy;
  assign want_buffer  = ent.want_buffer & ~answer_here;
  assign want_cancel  = ent.want_cancel;
  assign want_sock    = ent.want_sock_read | ent.want_sock_write;
  assign want_side    = ent.want_side;
  assign want_rsp     = ent.want_rsp & ~side_hold;
  assign want_fwd     = ent.want_fwd & ~side_hold;
  assign want_snp     = ent.want_snp;
  assign want_free    = ent.want_free & ~side_hold;
  assign want_release = ent.want_release & ~ev.res_block;

  // The last entry on a line it holds without a way evicts the line
  assign ev.evict_self = ent.want_evict & ~ev.res_block;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      run[entry] = ent.valid[entry] && ent.phase[entry] == HP_RUN;
      socket_done[entry] = !ent.need_reserve[entry] && !ent.need_buffer[entry] && !ent.sock_pend[entry] &&
                           !ent.sock_wait[entry];
      sock_write[entry] = ent.sock_op[entry] inside {SL_WB_MTOI, SL_WB_MTOS};
      ev.drop_write[entry] = run[entry] && ent.sock_pend[entry] && sock_write[entry] &&
                             ent.snoop_behind[entry] && !ev.write_kept[entry];
      ev.work_done[entry] = run[entry] && socket_done[entry] && !ent.rsp_pend[entry] && !ent.fwd_pend[entry] &&
                         ent.inv_mask[entry] == '0 && ent.acks_wait[entry] == '0 && !ent.data_wait[entry] &&
                         !ent.snp_pend[entry] && (!ent.buf_held[entry] || ent.pass_data[entry]) &&
                         !ent.dir_wait[entry] &&
                         !ent.cancel_pend[entry] && !ent.has_reserve[entry] && !reserve_busy[entry];
    end
  end

  // Output picks and packets. A decided read asks for its buffer next, and
  // an entry that already holds its buffer asks for the socket next.
  logic decide_buffer;
  logic decide_sock;

  assign decide_buffer = ev.decide_valid && ev.plan.need_buffer && !ent.buf_held[ev.decide_index];
  assign decide_sock = ev.decide_valid && ev.plan.sock_pend &&
                       (!ev.plan.need_buffer || ent.buf_held[ev.decide_index]);

  bnc_ht_send #(
      .ENTRIES(ENTRIES)
  ) u_send (
      .clk              (clk),
      .rst_n            (rst_n),
      .live             (live),
      .node_id          (node_id),
      .want_reserve     (want_reserve),
      .want_buffer      (want_buffer),
      .want_free        (want_free),
      .want_cancel      (want_cancel),
      .want_sock        (want_sock),
      .want_snp         (want_snp),
      .want_rsp         (want_rsp),
      .want_fwd         (want_fwd),
      .want_sock_next   (ent.want_sock_next),
      .want_write_next  (ent.want_sock_write_next),
      .want_snp_next    (ent.want_snp_next),
      .buffer_load_valid(decide_buffer),
      .buffer_load_index(ev.decide_index),
      .buffer_run       (run[ev.buffer_index]),
      .sock_load_valid  (decide_sock),
      .sock_load_index  (ev.decide_index),
      .write_block      (write_block),
      .write_hold       (write_hold),
      .answer_hold      (answer_hold),
      .lines            (ent.lines),
      .buffer           (ent.buffer),
      .buf_held         (ent.buf_held),
      .sock_op          (ent.sock_op),
      .snp_state        (ent.snp_state),
      .snp_tag          (ent.snp_tag),
      .rsp_op           (ent.rsp_op),
      .req_node         (ent.req_node),
      .req_txn          (ent.req_txn),
      .ack_cnt          (ent.ack_cnt),
      .rsp_stale        (ent.rsp_stale),
      .rsp_data         (ent.rsp_data),
      .fwd_pend         (ent.fwd_pend),
      .fwd_op           (ent.fwd_op),
      .fwd_dst          (ent.fwd_dst),
      .to_home          (ent.to_home),
      .unknown          (ent.unknown),
      .inv_mask         (ent.inv_mask),
      .reserve_valid    (ev.reserve_valid),
      .reserve_index    (ev.reserve_index),
      .reserve_busy     (reserve_busy),
      .buffer_valid     (ev.buffer_valid),
      .buffer_index     (ev.buffer_index),
      .free_valid       (ev.free_valid),
      .free_index       (ev.free_index),
      .cancel_valid     (ev.cancel_valid),
      .cancel_index     (ev.cancel_index),
      .sock_valid       (ev.sock_valid),
      .sock_index       (ev.sock_index),
      .snp_valid        (ev.snp_valid),
      .snp_index        (ev.snp_index),
      .rsp_valid        (ev.rsp_valid),
      .rsp_pick         (ev.rsp_pick),
      .fwd_valid        (ev.fwd_valid),
      .fwd_pick         (ev.fwd_pick),
      .fwd_inv          (ev.fwd_inv),
      .fwd_mask         (ev.fwd_mask),
      .inv_onehot       (ev.inv_onehot),
      .inv_next         (ev.inv_next),
      .fwd_room         (ev.fwd_ready),
      .rsp_room         (ev.rsp_ready),
      .lb               (lb),
      .sock             (sock),
      .sock_snp         (sock_snp),
      .fab_rsp_out      (fab_rsp_out),
      .fab_fwd_out      (fab_fwd_out)
  );

  // Entry release without a directory write

  bnc_ht_pick #(
      .N(ENTRIES)
  ) u_release_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (want_release),
      .accept    (1'b1),
      .load_valid(1'b0),
      .load_index('0),
      .valid     (ev.release_valid),
      .index     (ev.release_index)
  );

  assign ev.handover = ev.release_valid && ent.next_valid[ev.release_index];

  // Keep socket writes away from a socket snoop. No write is first offered
  // while a snoop is in the link agent's input flop, waits at the input, is
  // held in the intake register or resolves, so no write is issued after a
  // snoop of its line has reached the controller.
  logic block_q;
  logic offer_free_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev.write_offer <= 1'b0;
      block_q        <= 1'b0;
      offer_free_q   <= 1'b1;
    end else begin
      ev.write_offer <= ev.sock_valid && sock.req_has_data && !sock.req_ready;
      block_q        <= !(ev.sock_valid && sock.req_has_data && !sock.req_ready) &&
                        (snp_arriving || sock_snp.req_valid || ev.snp_held);
      offer_free_q   <= !(ev.sock_valid && sock.req_has_data && !sock.req_ready);
    end
  end

  // Both holds act on the write already picked. A snoop in the link agent's
  // input flop is known only in its own cycle.
  // The offer flag reaches every entry, so the holds take a copy of their
  // own, and the block flop leaves out a write already offered.
  assign write_block = block_q;
  assign write_hold  = offer_free_q && snp_arriving;

  // Keep a write that waits at the port offered. It counts as issued, so a
  // snoop of its line that enters meanwhile waits behind it for its
  // completion instead of taking its data. Snoops are not held back for it,
  // because the socket may keep its only REQ buffer until one is answered.
  always_comb begin
    ev.write_kept = '0;
    if (ev.write_offer) begin
      ev.write_kept[ev.sock_index] = 1'b1;
    end
  end

  // Bound the wait of a socket write behind a stream of socket snoops.
  // Once a write has waited WRITE_WAIT_LIMIT cycles, new snoop answers are
  // held back until a write is offered. SNP credit returns only with an
  // answer, so the socket can then send at most its few remaining snoops,
  // and the block ends once they have entered their entries. The hold ends
  // at the offer and not at the take, because the socket may keep its REQ
  // credit until one of its snoops is answered.
  localparam int unsigned WaitW = $clog2(WRITE_WAIT_LIMIT + 1);

  logic             write_waiting;
  logic             write_offered;
  logic [WaitW-1:0] write_wait_q;
  logic             answer_hold_q;
  logic             answer_offer_q;

  assign write_waiting = |ent.want_sock_write && write_block;
  assign write_offered = ev.sock_valid && sock.req_has_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_wait_q   <= '0;
      answer_hold_q  <= 1'b0;
      answer_offer_q <= 1'b0;
    end else begin
      answer_offer_q <= sock_snp.rsp_valid && !sock_snp.rsp_ready;
      if (write_offered || !(|ent.want_sock_write)) begin
        write_wait_q  <= '0;
        answer_hold_q <= 1'b0;
      end else if (write_waiting) begin
        if (write_wait_q == WaitW'(WRITE_WAIT_LIMIT)) begin
          answer_hold_q <= 1'b1;
        end else begin
          write_wait_q <= write_wait_q + 1'b1;
        end
      end
    end
  end

  // An answer already offered stays offered
  assign answer_hold = answer_hold_q && !answer_offer_q;

  // Serve a waiting snoop beside an active entry that waits on the socket.
  // The chain is left alone while a new line resolves in either stage.
  logic side_valid;
  logic resolving;

  assign resolving = ev.res_valid || ev.lnk_valid;

  bnc_ht_pick #(
      .N(ENTRIES)
  ) u_side_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (want_side),
      .accept    (!resolving),
      .load_valid(1'b0),
      .load_index('0),
      .valid     (side_valid),
      .index     (ev.side_host)
  );

  assign ev.side_start = side_valid && !resolving;
  assign ev.side_snoop = ent.next[ev.side_host];

  // A side snoop's state change reaches its host entry

  assign ev.side_cleared = ev.side_apply && ev.plan.state.kind == EXD_INVALID && ev.decide_state.kind != EXD_INVALID;
  assign ev.handover_index = ent.next[ev.release_index];
  assign ev.evict_release = ev.release_valid && evict_range[ev.release_index];

  // ---------------------------------------------------------------------
  // Responses to the home
  // ---------------------------------------------------------------------

  // Register every response before any use. The port is always ready,
  // so the register never holds one back.
  logic    home_valid_q;
  fab_op_e home_opcode_q;
  index_t  home_index_q;
  lb_id_t  home_buffer_q;

  assign fab_rsp.ready = live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      home_valid_q <= 1'b0;
    end else begin
      home_valid_q <= fab_rsp.valid && fab_rsp.ready;
    end
  end

  always_ff @(posedge clk) begin
    home_opcode_q <= fab_rsp.pkt.hdr.opcode;
    home_index_q  <= fab_rsp.pkt.hdr.home_txn[IndexW-1:0];
    home_buffer_q <= fab_rsp.pkt.buffer;
  end

  assign ev.home_index = home_index_q;
  assign ev.home_ack = home_valid_q && home_opcode_q == F_INV_ACK;
  assign ev.home_data = home_valid_q && home_opcode_q == F_HOME_DATA;

  assign ev.sock_rsp_index = sock.rsp_tag[IndexW-1:0];
  assign ev.sock_rsp = sock.rsp_valid && sock.rsp_ready;

  // Handshakes seen by the entry table
  assign ev.reserve_grant = lb.reserve_grant;
  assign ev.alloc_grant = lb.alloc_grant;
  assign ev.alloc_id = lb.alloc_id;
  assign ev.sock_ready = sock.req_ready;
  assign ev.snp_ready = sock_snp.rsp_ready;
  assign ev.home_buffer = home_buffer_q;

  // Ports read only in part
  // verilator lint_off UNUSEDSIGNAL
  logic unused_ports;
  assign unused_ports = ^{sock.rsp_opcode, sock.rsp_state, sock.rsp_has_data, sock.rsp_poison,
                          sock.rsp_buffer, sock.rsp_addr, fab_rsp.pkt};
  // verilator lint_on UNUSEDSIGNAL

endmodule
