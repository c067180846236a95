// Socket link agent

module bnc_sla
  import bnc_pkg::*;
  import bnc_sla_pkg::*;
#(
    // The node count does not shape the link agent; it is kept for a uniform header
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_NODES = 32
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,

    input logic sl_rx_valid,
    input sl_flit_t sl_rx_flit,
    output logic sl_tx_valid,
    output sl_flit_t sl_tx_flit,

    bnc_cfg_if.unit cfg,
    bnc_amap_if.client amap,
    bnc_sreq_if.src rrt_req,
    bnc_wb_token_if.agent rrt_token,
    bnc_rrt_look_if.agent rrt_look,
    bnc_sreq_if.src ucm_req,
    bnc_scmp_if.dst rrt_cmp,
    bnc_scmp_if.dst ucm_cmp,
    bnc_sl_txn_if.target ht_sock,
    bnc_sl_txn_if.target ise_sock,
    bnc_uc_sock_if.target uc_sock,
    bnc_sl_txn_if.initiator sock_snp,
    output logic sock_snp_arriving,
    bnc_cat_if.table_port cat,
    bnc_lb_ctl_if.client lb,
    bnc_lb_wr_if.writer lb_wr,
    bnc_lb_rd_if.reader lb_rd,
    bnc_err_if.source err
);

  // Receive side to the request path
  logic req_valid;
  sla_req_t req_data;
  sla_age_t req_age;
  sla_age_t rsp_age;
  logic ack_backlog;
  logic req_pop;
  logic [2:0] req_done;
  logic [2:0] req_freed;
  logic [1:0] token_done;
  logic token_handed;
  logic rrt_take;
  logic wbuf_valid;
  sla_wbuf_t wbuf_data;
  logic wbuf_pop;
  logic data_poison;
  pa_t data_poison_addr;

  // Receive side to the transmit side
  sl_credit_t credit_in;
  sl_credit_t credit_return;
  logic [SL_MSG_SLOTS-1:0] ack_valid;
  sl_tag_t [SL_MSG_SLOTS-1:0] ack_tag;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SL_MSG_SLOTS-1:0] ack_hit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SL_MSG_SLOTS:0] owe_valid;
  sl_tag_t [SL_MSG_SLOTS:0] owe_tag;

  // Request path to the transmit side
  logic first_valid;
  sla_first_t first_data;
  logic first_pop;
  logic line_valid;
  sla_first_t line_data;
  logic line_pop;
  logic werr_valid;
  sla_cmp_t werr_data;
  pa_t werr_addr;
  sla_age_t werr_age;
  logic werr_ready;
  logic wdrop_valid;
  lb_id_t wdrop_id;
  lb_class_e wdrop_class;
  logic wdrop_ready;
  logic wbuf_filled;

  // CompAck table inserts
  logic cat_insert_valid;
  sl_tag_t cat_insert_tag;
  line_addr_t cat_insert_line;
  logic cat_insert_owned;
  logic cat_insert_use_once;
  logic cat_full;
  logic [1:0] cat_start_valid;
  sl_tag_t [1:0] cat_start_tag;
  sl_tag_t cat_send_tag;
  logic cat_send_use_once;
  line_addr_t cat_snoop_line;
  logic cat_snoop_held;
  logic cat_mark_valid;
  sl_tag_t cat_mark_tag;
  sl_tag_t [SLA_CAT_PROBES-1:0] cat_probe_tag;
  logic [SLA_CAT_PROBES-1:0] cat_probe_hit;

  // Transactions toward the socket
  logic ht_req_fire;
  logic ise_req_fire;
  logic stream_req_valid;
  logic stream_req_ready;
  // Only the uncached grant bit steers the stream
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] stream_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  // The one-hot grant is used instead
  /* verilator lint_off UNUSEDSIGNAL */
  logic [0:0] stream_grant_index;
  /* verilator lint_on UNUSEDSIGNAL */
  sla_rsp_t stream_rsp;
  logic stream_rsp_valid;
  logic stream_rsp_ready;
  logic stream_rsp_uc;
  sla_ht_t ht_req;
  sla_ht_t ht_answer;
  sla_snp_t ise_req;
  sla_snp_t snp_data;

  // A socket snoop's SNP credit is due when the home tracker answers it, so
  // that the credits bound the snoops open at the tracker. The answer is
  // registered first to keep the count off the answer's handshake path.
  logic snp_answered_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snp_answered_q <= 1'b0;
    end else begin
      snp_answered_q <= sock_snp.rsp_valid && sock_snp.rsp_ready;
    end
  end
  sla_rsp_t ht_rsp;
  sla_rsp_t ise_rsp;
  sla_cmp_t rrt_data;
  sla_cmp_t ucm_data;

  // Completion input queues
  localparam int InRrt = 0;
  localparam int InUcm = 1;
  logic [SLA_CMP_INPUTS-1:0] in_valid;
  logic [SLA_CMP_INPUTS-1:0] in_ready;
  sla_cmp_in_t [SLA_CMP_INPUTS-1:0] in_entry;
  logic [SLA_CMP_HEADS-1:0] in_head_valid;
  logic [SLA_CMP_HEADS-1:0] in_head_ready;
  sla_cmp_in_t [SLA_CMP_HEADS-1:0] in_head;
  sla_age_t [SLA_CMP_HEADS-1:0] in_head_age;
  logic [SLA_CMP_HEADS-1:0] in_head_use_once;
  sla_cmp_t [SLA_CMP_HEADS-1:0] head_data;
  pa_t [SLA_CMP_HEADS-1:0] head_addr;
  sl_tag_t [SLA_CMP_HEADS-1:0] head_tag;
  logic [SLA_CMP_HEADS-1:0] head_held;
  logic [SLA_CAT_WAITS-1:0] cat_wait_valid;
  line_addr_t [SLA_CAT_WAITS-1:0] cat_wait_line;
  logic [SLA_CAT_WAITS-1:0] cat_wait_owned;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SLA_CAT_WAITS-1:0] cat_wait_use_once;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cat_inv_query;

  assign ht_req_fire  = stream_req_valid && stream_req_ready;
  assign ise_req_fire = ise_sock.req_valid && ise_sock.req_ready;

  bnc_sla_rx u_rx (
      .clk             (clk),
      .rst_n           (rst_n),
      .running         (cfg.running),
      .sl_rx_valid     (sl_rx_valid),
      .sl_rx_flit      (sl_rx_flit),
      .req_valid       (req_valid),
      .req_data        (req_data),
      .req_age         (req_age),
      .req_pop         (req_pop),
      .req_done        (req_freed),
      .token_done      (token_done),
      .token_handed    (token_handed),
      .token           (rrt_token),
      .wbuf_valid      (wbuf_valid),
      .wbuf_data       (wbuf_data),
      .wbuf_pop        (wbuf_pop),
      .wbuf_filled     (wbuf_filled),
      .data_poison     (data_poison),
      .data_poison_addr(data_poison_addr),
      .credit_in       (credit_in),
      .credit_return   (credit_return),
      .rsp_age         (rsp_age),
      .ack_backlog     (ack_backlog),
      .ack_valid       (ack_valid),
      .ack_tag         (ack_tag),
      .owe_valid       (owe_valid),
      .owe_tag         (owe_tag),
      .ht_req_fire     (ht_req_fire),
      .ht_req_opcode   (ht_req.opcode),
      .ht_req_tag      (ht_req.tag),
      .ht_req_addr     (ht_req.addr),
      .ht_req_buffer   (ht_req.buffer),
      .ise_req_fire    (ise_req_fire),
      .ise_req_tag     (ise_sock.req_tag),
      .ise_req_addr    (ise_sock.req_addr),
      .ise_req_buffer  (ise_sock.req_buffer),
      .snp_valid       (sock_snp.req_valid),
      .snp_ready       (sock_snp.req_ready),
      .snp_data        (snp_data),
      .snp_arriving    (sock_snp_arriving),
      .snp_answered    (snp_answered_q),
      .ht_rsp_valid    (stream_rsp_valid),
      .ht_rsp_ready    (stream_rsp_ready),
      .ht_rsp          (stream_rsp),
      .ise_rsp_valid   (ise_sock.rsp_valid),
      .ise_rsp_ready   (ise_sock.rsp_ready),
      .ise_rsp         (ise_rsp),
      .wr_valid        (lb_wr.valid),
      .wr_ready        (lb_wr.ready),
      .wr_id           (lb_wr.id),
      .wr_beat         (lb_wr.beat),
      .wr_data         (lb_wr.data),
      .wr_poison       (lb_wr.poison),
      .reserve_valid   (lb.reserve_valid),
      .reserve_class   (lb.reserve_class),
      .reserve_grant   (lb.reserve_grant),
      .alloc_valid     (lb.alloc_valid),
      .alloc_class     (lb.alloc_class),
      .alloc_grant     (lb.alloc_grant),
      .alloc_id        (lb.alloc_id)
  );

  // Mark the tags of uncached reads as they enter the map
  localparam int UcCountW = $clog2(SLA_REQ_DEPTH + SLA_FIRST_DEPTH + 1) + 1;

  logic [SLA_SOCKET_TAGS-1:0] uc_read_q;
  logic uc_read_enter;
  logic uc_first_leave;
  logic uc_line_leave;
  logic [UcCountW-1:0] uc_first_owed_q;
  logic [UcCountW-1:0] uc_freed_q;
  logic [UcCountW-1:0] uc_spare;
  logic [1:0] uc_return;

  assign uc_read_enter = req_pop && req_data.opcode == SL_UC_RD;
  assign uc_first_leave = first_pop && uc_read_q[first_data.tag];
  assign uc_line_leave = line_pop && uc_read_q[line_data.tag];

  always_ff @(posedge clk) begin
    if (req_pop) uc_read_q[req_data.tag] <= req_data.opcode == SL_UC_RD;
  end

  // Hold back the REQ credit of a freed uncached operation while the first
  // response of an uncached read is still queued. The uncached unit can free
  // a read before its Defer leaves, and a Defer without a REQ credit behind
  // it would let the first-response queue fill and stall the map, error
  // lines included, behind RSP credit. The count is not per tag, so a
  // credit can be held a little longer than its own read needs.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      uc_first_owed_q <= '0;
      uc_freed_q <= '0;
    end else begin
      uc_first_owed_q <= uc_first_owed_q + UcCountW'(uc_read_enter)
          - UcCountW'(uc_first_leave) - UcCountW'(uc_line_leave);
      uc_freed_q <= uc_freed_q + UcCountW'(uc_sock.source_freed) - UcCountW'(uc_return);
    end
  end

  assign uc_spare = (uc_freed_q > uc_first_owed_q) ? uc_freed_q - uc_first_owed_q : '0;
  assign uc_return = (uc_spare > UcCountW'(2)) ? 2'd2 : uc_spare[1:0];

  // Return REQ credit for requests that leave dispatch and for uncached
  // operations that leave the uncached unit
  assign req_freed = req_done + 3'(uc_return);

  // A writeback handed to the RRT spends its token reservation
  assign token_handed = rrt_take && sl_takes_wb_token(rrt_req.opcode);

  // Socket snoops to the home tracker
  assign sock_snp.req_opcode = snp_data.opcode;
  assign sock_snp.req_tag = snp_data.tag;
  assign sock_snp.req_addr = snp_data.addr;
  assign sock_snp.req_has_data = 1'b0;
  assign sock_snp.req_buffer = '0;

  // Socket responses to the home tracker, the uncached target and the snoop
  // engine. The uncached target has tags of its own in the stream.
  assign stream_rsp_uc = sla_is_uc_tag(stream_rsp.tag);
  assign ht_rsp = stream_rsp;
  assign ht_sock.rsp_valid = stream_rsp_valid && !stream_rsp_uc;
  assign uc_sock.rsp_valid = stream_rsp_valid && stream_rsp_uc;
  assign stream_rsp_ready = stream_rsp_uc ? uc_sock.rsp_ready : ht_sock.rsp_ready;
  assign uc_sock.rsp_tag = stream_rsp.tag;
  assign ht_sock.rsp_opcode = ht_rsp.opcode;
  assign ht_sock.rsp_tag = ht_rsp.tag;
  assign ht_sock.rsp_state = ht_rsp.state;
  assign ht_sock.rsp_has_data = ht_rsp.has_data;
  assign ht_sock.rsp_poison = ht_rsp.poison;
  assign ht_sock.rsp_buffer = ht_rsp.buffer;
  assign ht_sock.rsp_error = 1'b0;
  assign ht_sock.rsp_addr = '0;
  assign ise_sock.rsp_opcode = ise_rsp.opcode;
  assign ise_sock.rsp_tag = ise_rsp.tag;
  assign ise_sock.rsp_state = ise_rsp.state;
  assign ise_sock.rsp_has_data = ise_rsp.has_data;
  assign ise_sock.rsp_poison = ise_rsp.poison;
  assign ise_sock.rsp_buffer = ise_rsp.buffer;
  assign ise_sock.rsp_error = 1'b0;
  assign ise_sock.rsp_addr = '0;

  bnc_sla_req u_req (
      .clk             (clk),
      .rst_n           (rst_n),
      .node_id         (cfg.node_id),
      .req_valid       (req_valid),
      .req_data        (req_data),
      .req_age         (req_age),
      .req_pop         (req_pop),
      .req_done        (req_done),
      .token_done      (token_done),
      .wbuf_valid      (wbuf_valid),
      .wbuf_data       (wbuf_data),
      .wbuf_pop        (wbuf_pop),
      .wbuf_filled     (wbuf_filled),
      .data_poison     (data_poison),
      .data_poison_addr(data_poison_addr),
      .first_valid     (first_valid),
      .first_data      (first_data),
      .first_pop       (first_pop),
      .line_valid      (line_valid),
      .line_data       (line_data),
      .line_pop        (line_pop),
      .cmp_tag         (head_tag),
      .cmp_held        (head_held),
      .werr_valid      (werr_valid),
      .werr_data       (werr_data),
      .werr_addr       (werr_addr),
      .werr_age        (werr_age),
      .werr_ready      (werr_ready),
      .wdrop_valid     (wdrop_valid),
      .wdrop_id        (wdrop_id),
      .wdrop_class     (wdrop_class),
      .wdrop_ready     (wdrop_ready),
      .amap            (amap),
      .rrt_req         (rrt_req),
      .rrt_spend_ready (rrt_token.spend_ready),
      .rrt_take        (rrt_take),
      .rrt_look        (rrt_look),
      .ucm_req         (ucm_req),
      .err             (err)
  );

  // Note which socket requests are reads, by tag, because a tracker
  // completion does not say what it completes. Both trackers can take a
  // request in one cycle, so each has its own write port.
  logic [SLA_SOCKET_TAGS-1:0] sock_acked_q;

  always_ff @(posedge clk) begin
    if (rrt_take) begin
      sock_acked_q[rrt_req.tag] <= sla_is_acked(rrt_req.opcode);
    end
    if (ucm_req.valid && ucm_req.ready && !ucm_req.has_data) begin
      sock_acked_q[ucm_req.tag] <= ucm_req.opcode == SL_UC_RD;
    end
  end

  // Complete a failed read with poisoned beats in place of its data
  logic rrt_read;
  logic rrt_failed_read;

  assign rrt_read = sock_acked_q[rrt_cmp.tag];
  assign rrt_failed_read = rrt_cmp.error && rrt_read;

  // Completions from the trackers
  assign rrt_data = '{
          tag: rrt_cmp.tag,
          state: rrt_cmp.state,
          error: rrt_cmp.error,
          ack: rrt_read,
          data: rrt_cmp.has_data || rrt_failed_read,
          word: 1'b0,
          read_pool: rrt_cmp.has_data,
          poison: rrt_failed_read,
          buffer: rrt_cmp.buffer,
          buffer_class: rrt_cmp.buffer_class,
          free: rrt_cmp.has_data && !rrt_cmp.keep_buffer,
          source: SLA_SRC_RRT
      };
  // Data from the uncached unit is one beat, poisoned for a failed read
  logic ucm_failed_read;

  assign ucm_failed_read = ucm_cmp.error && sock_acked_q[ucm_cmp.tag];
  assign ucm_data = '{
          tag: ucm_cmp.tag,
          state: ucm_cmp.state,
          error: ucm_cmp.error,
          ack: 1'b0,
          data: ucm_cmp.has_data || ucm_failed_read,
          word: 1'b1,
          read_pool: ucm_cmp.has_data,
          poison: ucm_failed_read,
          buffer: ucm_cmp.buffer,
          buffer_class: ucm_cmp.buffer_class,
          free: ucm_cmp.has_data,
          source: SLA_SRC_UCM
      };

  assign in_valid[InRrt] = rrt_cmp.valid;
  assign in_valid[InUcm] = ucm_cmp.valid;
  assign rrt_cmp.ready = in_ready[InRrt];
  assign ucm_cmp.ready = in_ready[InUcm];
  assign in_entry[InRrt] = '{cmp: rrt_data, addr: rrt_cmp.addr};
  assign in_entry[InUcm] = '{cmp: ucm_data, addr: ucm_cmp.addr};

  assign cat_inv_query = cat.query_valid && cat.query_inv;

  // Queue tracker completions ahead of the Defer and tag checks, Cmps and
  // completions with data apart, so that the ready to the tracker comes from
  // flops and the checks see only the queue heads
  logic [SLA_CMP_INPUTS-1:0] in_may_carry_data;
  logic [SLA_CMP_INPUTS-1:0] in_data_room;

  assign in_may_carry_data[InRrt] = rrt_cmp.has_data || rrt_cmp.error;
  assign in_may_carry_data[InUcm] = ucm_cmp.has_data || ucm_cmp.error;
  assign rrt_cmp.data_room = in_data_room[InRrt];
  assign ucm_cmp.data_room = in_data_room[InUcm];

  for (genvar source = 0; source < SLA_CMP_INPUTS; source++) begin : g_cmp_in
    localparam int First = source * SLA_CMP_KINDS;
    localparam int FirstWait = source * SLA_CMP_IN_WAITS;

    bnc_sla_cmp_in u_in (
        .clk              (clk),
        .rst_n            (rst_n),
        .in_valid         (in_valid[source]),
        .in_ready         (in_ready[source]),
        .in_entry         (in_entry[source]),
        .in_may_carry_data(in_may_carry_data[source]),
        .data_room        (in_data_room[source]),
        .rsp_age          (rsp_age),
        .inv_query        (cat_inv_query),
        .inv_line         (cat.query_line),
        .head_valid       (in_head_valid[First+:SLA_CMP_KINDS]),
        .head_ready       (in_head_ready[First+:SLA_CMP_KINDS]),
        .head             (in_head[First+:SLA_CMP_KINDS]),
        .head_age         (in_head_age[First+:SLA_CMP_KINDS]),
        .head_use_once    (in_head_use_once[First+:SLA_CMP_KINDS]),
        .wait_valid       (cat_wait_valid[FirstWait+:SLA_CMP_IN_WAITS]),
        .wait_line        (cat_wait_line[FirstWait+:SLA_CMP_IN_WAITS]),
        .wait_owned       (cat_wait_owned[FirstWait+:SLA_CMP_IN_WAITS]),
        .wait_use_once    (cat_wait_use_once[FirstWait+:SLA_CMP_IN_WAITS])
    );
  end

  for (genvar index = 0; index < SLA_CMP_HEADS; index++) begin : g_head
    assign head_data[index] = in_head[index].cmp;
    assign head_addr[index] = in_head[index].addr;
    assign head_tag[index]  = in_head[index].cmp.tag;
  end

  // Home tracker requests and snoop answers
  // Home tracker and uncached target requests enter one stream in turn
  bnc_rr_arb #(
      .N(2)
  ) u_stream_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    ({uc_sock.req_valid, ht_sock.req_valid}),
      .accept     (stream_req_valid && stream_req_ready),
      .grant      (stream_grant),
      .grant_index(stream_grant_index)
  );

  // Keep the offered request until it is taken
  logic stream_hold_q;
  logic stream_held_uc_q;
  logic stream_pick_uc;

  assign stream_pick_uc = stream_hold_q ? stream_held_uc_q : stream_grant[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_hold_q <= 1'b0;
    end else begin
      stream_hold_q <= stream_req_valid && !stream_req_ready;
    end
  end

  always_ff @(posedge clk) begin
    stream_held_uc_q <= stream_pick_uc;
  end

  assign stream_req_valid  = ht_sock.req_valid || uc_sock.req_valid;
  assign ht_sock.req_ready = stream_req_ready && !stream_pick_uc;
  assign uc_sock.req_ready = stream_req_ready && stream_pick_uc;

  always_comb begin
    if (stream_pick_uc) begin
      ht_req = '{
          opcode: uc_sock.req_opcode,
          tag: uc_sock.req_tag,
          addr: uc_sock.req_addr,
          state: MESI_I,
          has_data: uc_sock.req_has_data,
          poison: 1'b0,
          error: 1'b0,
          buffer: uc_sock.req_buffer,
          info: uc_sock.req_info,
          word: 1'b1
      };
    end else begin
      ht_req = '{
          opcode: ht_sock.req_opcode,
          tag: ht_sock.req_tag,
          addr: ht_sock.req_addr,
          state: MESI_I,
          has_data: ht_sock.req_has_data,
          poison: 1'b0,
          error: 1'b0,
          buffer: ht_sock.req_buffer,
          info: '0,
          word: 1'b0
      };
    end
  end
  assign ht_answer = '{
          opcode: sock_snp.rsp_opcode,
          tag: sock_snp.rsp_tag,
          addr: sock_snp.rsp_addr,
          state: sock_snp.rsp_state,
          has_data: sock_snp.rsp_has_data,
          poison: sock_snp.rsp_poison,
          error: sock_snp.rsp_error,
          buffer: sock_snp.rsp_buffer,
          info: '0,
          word: 1'b0
      };
  assign ise_req = '{
          opcode: ise_sock.req_opcode,
          tag: ise_sock.req_tag,
          addr: ise_sock.req_addr
      };

  bnc_sla_tx u_tx (
      .clk                (clk),
      .rst_n              (rst_n),
      .credit_in          (credit_in),
      .credit_return      (credit_return),
      .rsp_age            (rsp_age),
      .ack_backlog        (ack_backlog),
      .owe_valid          (owe_valid),
      .owe_tag            (owe_tag),
      .first_valid        (first_valid),
      .first_data         (first_data),
      .first_pop          (first_pop),
      .line_valid         (line_valid),
      .line_data          (line_data),
      .line_pop           (line_pop),
      .werr_valid         (werr_valid),
      .werr_data          (werr_data),
      .werr_addr          (werr_addr),
      .werr_age           (werr_age),
      .werr_ready         (werr_ready),
      .wdrop_valid        (wdrop_valid),
      .wdrop_id           (wdrop_id),
      .wdrop_class        (wdrop_class),
      .wdrop_ready        (wdrop_ready),
      .head_valid         (in_head_valid),
      .head_ready         (in_head_ready),
      .head_data          (head_data),
      .head_age           (in_head_age),
      .head_addr          (head_addr),
      .head_use_once      (in_head_use_once),
      .head_held          (head_held),
      .rrt_sent           (rrt_cmp.sent),
      .rrt_sent_tag       (rrt_cmp.sent_tag),
      .ucm_sent           (ucm_cmp.sent),
      .ucm_sent_tag       (ucm_cmp.sent_tag),
      .cat_insert_valid   (cat_insert_valid),
      .cat_insert_tag     (cat_insert_tag),
      .cat_insert_line    (cat_insert_line),
      .cat_insert_owned   (cat_insert_owned),
      .cat_insert_use_once(cat_insert_use_once),
      .cat_full           (cat_full),
      .cat_start_valid    (cat_start_valid),
      .cat_start_tag      (cat_start_tag),
      .cat_send_tag       (cat_send_tag),
      .cat_send_use_once  (cat_send_use_once),
      .cat_snoop_line     (cat_snoop_line),
      .cat_snoop_held     (cat_snoop_held),
      .cat_mark_valid     (cat_mark_valid),
      .cat_mark_tag       (cat_mark_tag),
      .cat_probe_tag      (cat_probe_tag),
      .cat_probe_hit      (cat_probe_hit),
      .ht_req_valid       (stream_req_valid),
      .ht_req_ready       (stream_req_ready),
      .ht_req             (ht_req),
      .ht_answer_valid    (sock_snp.rsp_valid),
      .ht_answer_ready    (sock_snp.rsp_ready),
      .ht_answer          (ht_answer),
      .ise_req_valid      (ise_sock.req_valid),
      .ise_req_ready      (ise_sock.req_ready),
      .ise_req            (ise_req),
      .rd_req_valid       (lb_rd.req_valid),
      .rd_req_ready       (lb_rd.req_ready),
      .rd_req_id          (lb_rd.req_id),
      .rd_req_beat        (lb_rd.req_beat),
      .rd_rsp_valid       (lb_rd.rsp_valid),
      .rd_rsp_ready       (lb_rd.rsp_ready),
      .rd_rsp_data        (lb_rd.rsp_data),
      .rd_rsp_poison      (lb_rd.rsp_poison),
      .free_valid         (lb.free_valid),
      .free_class         (lb.free_class),
      .free_id            (lb.free_id),
      .sl_tx_valid        (sl_tx_valid),
      .sl_tx_flit         (sl_tx_flit)
  );

  // Reservations are never returned unused
  assign lb.cancel_valid = 1'b0;
  assign lb.cancel_class = LB_CLS_RRT;

  bnc_sla_cat #(
      .ENTRIES(SLA_CAT_ENTRIES),
      .PROBES (SLA_CAT_PROBES),
      .WAITS  (SLA_CAT_WAITS)
  ) u_cat (
      .clk            (clk),
      .rst_n          (rst_n),
      .wait_valid     (cat_wait_valid),
      .wait_line      (cat_wait_line),
      .wait_owned     (cat_wait_owned),
      .insert_valid   (cat_insert_valid),
      .insert_tag     (cat_insert_tag),
      .insert_line    (cat_insert_line),
      .insert_owned   (cat_insert_owned),
      .insert_use_once(cat_insert_use_once),
      .full           (cat_full),
      .start_valid    (cat_start_valid),
      .start_tag      (cat_start_tag),
      .send_tag       (cat_send_tag),
      .send_use_once  (cat_send_use_once),
      .snoop_line     (cat_snoop_line),
      .snoop_held     (cat_snoop_held),
      .mark_valid     (cat_mark_valid),
      .mark_tag       (cat_mark_tag),
      .probe_tag      (cat_probe_tag),
      .probe_hit      (cat_probe_hit),
      .ack_valid      (ack_valid),
      .ack_tag        (ack_tag),
      .ack_hit        (ack_hit),
      .cat            (cat)
  );

endmodule
