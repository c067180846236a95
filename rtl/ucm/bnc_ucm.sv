// Uncached and message path

module bnc_ucm
  import bnc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    bnc_cfg_if.unit cfg,

    // Source side
    bnc_sreq_if.dst req,
    bnc_scmp_if.src cmp,
    bnc_pkt_if.src  fab_req,
    bnc_pkt_if.dst  fab_rsp_in,

    // Target side
    bnc_pkt_if.dst fab_req_in,
    bnc_pkt_if.src fab_rsp,
    bnc_amap_if.client amap,
    bnc_uc_sock_if.initiator sock,

    bnc_lb_ctl_if.client lb,
    bnc_err_if.source err
);

  logic src_reserve_valid;
  logic src_reserve_busy;
  logic src_reserve_answer;
  logic src_reserve_grant;
  logic src_cancel_valid;
  logic src_free_valid;
  lb_class_e src_free_class;
  lb_id_t src_free_id;
  logic [1:0] src_freed;
  logic src_err_valid;
  pa_t src_err_addr;
  logic [APB_DATA_W-1:0] src_err_detail;

  logic tgt_reserve_valid;
  logic tgt_reserve_busy;
  logic tgt_reserve_grant;
  logic tgt_alloc_valid;
  logic tgt_free_valid;
  logic tgt_free_ready;
  lb_id_t tgt_free_id;
  logic tgt_err_valid;
  logic tgt_err_ready;
  pa_t tgt_err_addr;
  logic [APB_DATA_W-1:0] tgt_err_detail;

  bnc_ucm_src u_src (
      .clk           (clk),
      .rst_n         (rst_n),
      .node_id       (cfg.node_id),
      .timeout       (cfg.uc_timeout),
      .req           (req),
      .cmp           (cmp),
      .fab_req       (fab_req),
      .fab_rsp       (fab_rsp_in),
      .reserve_valid (src_reserve_valid),
      .reserve_busy  (src_reserve_busy),
      .reserve_answer(src_reserve_answer),
      .reserve_grant (src_reserve_grant),
      .cancel_valid  (src_cancel_valid),
      .free_valid    (src_free_valid),
      .free_class    (src_free_class),
      .free_id       (src_free_id),
      .freed         (src_freed),
      .err_valid     (src_err_valid),
      .err_addr      (src_err_addr),
      .err_detail    (src_err_detail)
  );

  bnc_ucm_tgt u_tgt (
      .clk          (clk),
      .rst_n        (rst_n),
      .node_id      (cfg.node_id),
      .fab_req      (fab_req_in),
      .fab_rsp      (fab_rsp),
      .amap         (amap),
      .sock         (sock),
      .reserve_valid(tgt_reserve_valid),
      .reserve_busy (tgt_reserve_busy),
      .reserve_grant(tgt_reserve_grant),
      .alloc_valid  (tgt_alloc_valid),
      .alloc_grant  (lb.alloc_grant),
      .alloc_id     (lb.alloc_id),
      .free_valid   (tgt_free_valid),
      .free_ready   (tgt_free_ready),
      .free_id      (tgt_free_id),
      .err_valid    (tgt_err_valid),
      .err_ready    (tgt_err_ready),
      .err_addr     (tgt_err_addr),
      .err_detail   (tgt_err_detail)
  );

  assign sock.source_freed = src_freed;

  // Share the pool port, the target first for reservations and the source
  // first for frees, which it cannot hold back. Both sides reserve only for
  // reads, and the target frees only the write buffers that the packet layer
  // received in the UC target class. The tag of a reservation request names
  // the target, and each side asks again only once its request is answered.
  logic reserve_sent_valid;
  logic reserve_sent_target;
  logic reserve_answer_valid;
  logic reserve_answer_target;
  logic reserve_answer_grant;

  bnc_lbp_reserve #(
      .TAG_W(1)
  ) u_reserve (
      .clk          (clk),
      .rst_n        (rst_n),
      .ask_valid    (tgt_reserve_valid || src_reserve_valid),
      .ask_class    (LB_CLS_UC_RD),
      .ask_tag      (tgt_reserve_valid),
      .sent_valid   (reserve_sent_valid),
      .sent_tag     (reserve_sent_target),
      .answer_valid (reserve_answer_valid),
      .answer_tag   (reserve_answer_target),
      .answer_grant (reserve_answer_grant),
      .reserve_valid(lb.reserve_valid),
      .reserve_class(lb.reserve_class),
      .reserve_grant(lb.reserve_grant)
  );

  assign tgt_reserve_busy = (reserve_sent_valid && reserve_sent_target) ||
      (reserve_answer_valid && reserve_answer_target);
  assign src_reserve_busy = (reserve_sent_valid && !reserve_sent_target) ||
      (reserve_answer_valid && !reserve_answer_target);
  assign tgt_reserve_grant = reserve_answer_grant && reserve_answer_target;
  assign src_reserve_grant = reserve_answer_grant && !reserve_answer_target;
  assign src_reserve_answer = reserve_answer_valid && !reserve_answer_target;

  assign lb.alloc_valid = tgt_alloc_valid;
  assign lb.alloc_class = LB_CLS_UC_RD;
  assign lb.cancel_class = LB_CLS_UC_RD;
  assign tgt_free_ready = !src_free_valid;

  // Send frees and cancels from flops
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lb.free_valid   <= 1'b0;
      lb.cancel_valid <= 1'b0;
    end else begin
      lb.free_valid   <= src_free_valid || tgt_free_valid;
      lb.cancel_valid <= src_cancel_valid;
    end
  end

  always_ff @(posedge clk) begin
    lb.free_class <= src_free_valid ? src_free_class : LB_CLS_UC_TGT;
    lb.free_id    <= src_free_valid ? src_free_id : tgt_free_id;
  end

  // Register one report a cycle, timeouts first
  logic err_valid_q;
  err_class_e err_class_q;
  pa_t err_addr_q;
  logic [APB_DATA_W-1:0] err_detail_q;

  assign tgt_err_ready = !src_err_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid_q  <= 1'b0;
      err_class_q  <= ERR_TIMEOUT;
      err_addr_q   <= '0;
      err_detail_q <= '0;
    end else begin
      err_valid_q <= src_err_valid || tgt_err_valid;
      if (src_err_valid) begin
        err_class_q  <= ERR_TIMEOUT;
        err_addr_q   <= src_err_addr;
        err_detail_q <= src_err_detail;
      end else if (tgt_err_valid) begin
        err_class_q  <= ERR_DECODE;
        err_addr_q   <= tgt_err_addr;
        err_detail_q <= tgt_err_detail;
      end
    end
  end

  assign err.err_valid = err_valid_q;
  assign err.err_class = err_class_q;
  assign err.err_addr = err_addr_q;
  assign err.err_detail = err_detail_q;
  assign err.event_pulse = '0;

endmodule
