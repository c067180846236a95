// Fabric packet layer

module bnc_fpl
  import bnc_pkg::*;
#(
    // The route table always holds MAX_NODES entries, so the node count is not needed here
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_NODES = 32,
    /* verilator lint_on UNUSEDPARAM */
    parameter int REPLAY_DEPTH = FAB_REPLAY_DEPTH,
    parameter int REQ_DEPTH = FAB_RX_REQ_CREDITS,
    parameter int FWD_DEPTH = FAB_RX_FWD_CREDITS,
    parameter int RSP_DEPTH = FAB_RX_RSP_CREDITS,
    parameter int SPARES = lb_fpl_spares(LB_MAX_ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    bnc_cfg_if.fpl cfg,

    input  logic      fab0_rx_valid,
    input  fab_flit_t fab0_rx_flit,
    output logic      fab0_tx_valid,
    output fab_flit_t fab0_tx_flit,
    input  logic      fab1_rx_valid,
    input  fab_flit_t fab1_rx_flit,
    output logic      fab1_tx_valid,
    output fab_flit_t fab1_tx_flit,

    bnc_pkt_if.dst rrt_req,
    bnc_pkt_if.dst ht_fwd,
    bnc_pkt_if.dst ht_rsp,
    bnc_pkt_if.dst ise_rsp,
    bnc_pkt_if.dst ucm_req,
    bnc_pkt_if.dst ucm_rsp,

    bnc_pkt_if.src ht_req_in,
    bnc_pkt_if.src ht_rsp_in,
    bnc_pkt_if.src ise_fwd_in,
    bnc_pkt_if.src rrt_rsp_in,
    bnc_pkt_if.src ucm_req_in,
    bnc_pkt_if.src ucm_rsp_in,

    bnc_lb_ctl_if.client lb,
    bnc_lb_wr_if.writer  lb_wr0,
    bnc_lb_wr_if.writer  lb_wr1,
    bnc_lb_rd_if.reader  lb_rd0,
    bnc_lb_rd_if.reader  lb_rd1,

    bnc_read_done_if.reporter ise_read,

    bnc_err_if.source err
);

  localparam int SOURCES = 6;
  localparam int OUTPUTS = 6;
  localparam int PORTS = FAB_PORTS;
  localparam int StockW = $clog2(LB_FPL_STOCK + 1) + 1;
  localparam int SpareCountW = $clog2(SPARES + 1);

  // Output order: ht_req_in, ucm_req_in, ise_fwd_in, ht_rsp_in, ucm_rsp_in, rrt_rsp_in
  localparam int unsigned OUT_HT_REQ = 0;
  localparam int unsigned OUT_UCM_REQ = 1;
  localparam int unsigned OUT_ISE_FWD = 2;
  localparam int unsigned OUT_HT_RSP = 3;
  localparam int unsigned OUT_UCM_RSP = 4;
  localparam int unsigned OUT_RRT_RSP = 5;
  localparam vnet_e OutputVnet[OUTPUTS] = '{VN_REQ, VN_REQ, VN_FWD, VN_RSP, VN_RSP, VN_RSP};

  // The line address parity picks the port when a node is reached through both
  function automatic logic route_port(input route_e entry, input pa_t addr);
    case (entry)
      ROUTE_PORT1: return 1'b1;
      ROUTE_BOTH:  return ^line_of(addr);
      default:     return 1'b0;
    endcase
  endfunction

  function automatic int unsigned output_of(input vnet_e vnet, input fab_op_e opcode,
                                            input logic to_home);
    if (vnet == VN_REQ) begin
      return (opcode inside {F_RD_SHARED, F_RD_OWN, F_UPGRADE, F_PUTM}) ? OUT_HT_REQ : OUT_UCM_REQ;
    end
    if (vnet == VN_FWD) return OUT_ISE_FWD;
    if (to_home) return OUT_HT_RSP;
    if (opcode inside {F_UC_DATA, F_UC_ACK}) return OUT_UCM_RSP;
    return OUT_RRT_RSP;
  endfunction

  // -------------------------------------------------------------------------
  // Sources and routing
  // -------------------------------------------------------------------------

  logic [SOURCES-1:0] src_valid;
  pkt_t [SOURCES-1:0] src_pkt;
  logic [SOURCES-1:0] src_ready;
  logic [SOURCES-1:0] src_port;
  logic [PORTS-1:0][SOURCES-1:0] src_push;
  logic [PORTS-1:0][SOURCES-1:0] src_room;

  // Source order: rrt_req, ucm_req, ht_fwd, ht_rsp, ise_rsp, ucm_rsp
  assign src_valid = {
    ucm_rsp.valid, ise_rsp.valid, ht_rsp.valid, ht_fwd.valid, ucm_req.valid, rrt_req.valid
  };
  assign src_pkt = {ucm_rsp.pkt, ise_rsp.pkt, ht_rsp.pkt, ht_fwd.pkt, ucm_req.pkt, rrt_req.pkt};
  assign {ucm_rsp.ready, ise_rsp.ready, ht_rsp.ready, ht_fwd.ready, ucm_req.ready, rrt_req.ready} = src_ready;

  // Accept when both port queues of the source have room
  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      src_port[s]  = route_port(cfg.route[src_pkt[s].hdr.dst], src_pkt[s].hdr.addr);
      src_ready[s] = src_room[0][s] && src_room[1][s];
      for (int p = 0; p < PORTS; p++) begin
        src_push[p][s] = src_valid[s] && src_ready[s] && (src_port[s] == 1'(p));
      end
    end
  end

  // -------------------------------------------------------------------------
  // Ports
  // -------------------------------------------------------------------------

  logic        [PORTS-1:0]                 rx_valid;
  fab_flit_t   [PORTS-1:0]                 rx_flit;
  logic        [PORTS-1:0]                 tx_valid;
  fab_flit_t   [PORTS-1:0]                 tx_flit;
  logic        [PORTS-1:0]                 far_valid;
  seq_t        [PORTS-1:0]                 far_ack;
  logic        [PORTS-1:0]                 far_nak;
  fab_credit_t [PORTS-1:0][ FAB_VNETS-1:0] far_credit;
  seq_t        [PORTS-1:0]                 local_ack;
  logic        [PORTS-1:0]                 local_nak;
  logic        [PORTS-1:0]                 local_nak_taken;
  fab_credit_t [PORTS-1:0][ FAB_VNETS-1:0] local_credit;
  fab_credit_t [PORTS-1:0]                 req_window;
  logic        [PORTS-1:0]                 req_release_want;
  logic        [PORTS-1:0]                 req_release;
  logic        [PORTS-1:0]                 req_data_head;
  lb_class_e   [PORTS-1:0]                 req_data_class;
  logic        [PORTS-1:0][SpareCountW-1:0] spare_count;
  lb_id_t      [PORTS-1:0]                 spare_id;
  logic        [PORTS-1:0]                 spare_take;
  logic        [PORTS-1:0]                 rd_req_valid;
  logic        [PORTS-1:0]                 rd_req_ready;
  lb_id_t      [PORTS-1:0]                 rd_req_id;
  logic        [PORTS-1:0][BEAT_IDX_W-1:0] rd_req_beat;
  logic        [PORTS-1:0]                 rd_rsp_valid;
  logic        [PORTS-1:0]                 rd_rsp_ready;
  beat_t       [PORTS-1:0]                 rd_rsp_data;
  logic        [PORTS-1:0]                 rd_rsp_poison;
  logic        [PORTS-1:0]                 read_done;
  lb_id_t      [PORTS-1:0]                 read_id;
  logic        [PORTS-1:0]                 read_release;
  lb_class_e   [PORTS-1:0]                 read_class;
  logic        [PORTS-1:0]                 read_report;
  logic        [PORTS-1:0]                 wr_valid;
  logic        [PORTS-1:0]                 wr_ready;
  lb_id_t      [PORTS-1:0]                 wr_id;
  logic        [PORTS-1:0][BEAT_IDX_W-1:0] wr_beat;
  beat_t       [PORTS-1:0]                 wr_data;
  logic        [PORTS-1:0]                 wr_poison;
  logic        [PORTS-1:0][ FAB_VNETS-1:0] head_valid;
  pkt_t        [PORTS-1:0][ FAB_VNETS-1:0] head_pkt;
  logic        [PORTS-1:0][ FAB_VNETS-1:0] head_pop;
  logic        [PORTS-1:0]                 replay_start;
  logic        [PORTS-1:0]                 link_failed;
  logic        [PORTS-1:0]                 link_fail_pulse;
  logic        [PORTS-1:0]                 link_good;
  logic        [PORTS-1:0]                 link_error;
  logic        [PORTS-1:0]                 poison_error;
  pa_t         [PORTS-1:0]                 poison_error_addr;

  assign rx_valid = {fab1_rx_valid, fab0_rx_valid};
  assign rx_flit = {fab1_rx_flit, fab0_rx_flit};
  assign fab0_tx_valid = tx_valid[0];
  assign fab0_tx_flit = tx_flit[0];
  assign fab1_tx_valid = tx_valid[1];
  assign fab1_tx_flit = tx_flit[1];

  // Flatten the pool ports
  assign lb_rd0.req_valid = rd_req_valid[0];
  assign lb_rd0.req_id = rd_req_id[0];
  assign lb_rd0.req_beat = rd_req_beat[0];
  assign lb_rd0.rsp_ready = rd_rsp_ready[0];
  assign lb_rd1.req_valid = rd_req_valid[1];
  assign lb_rd1.req_id = rd_req_id[1];
  assign lb_rd1.req_beat = rd_req_beat[1];
  assign lb_rd1.rsp_ready = rd_rsp_ready[1];
  assign rd_req_ready = {lb_rd1.req_ready, lb_rd0.req_ready};
  assign rd_rsp_valid = {lb_rd1.rsp_valid, lb_rd0.rsp_valid};
  assign rd_rsp_data = {lb_rd1.rsp_data, lb_rd0.rsp_data};
  assign rd_rsp_poison = {lb_rd1.rsp_poison, lb_rd0.rsp_poison};

  assign lb_wr0.valid = wr_valid[0];
  assign lb_wr0.id = wr_id[0];
  assign lb_wr0.beat = wr_beat[0];
  assign lb_wr0.data = wr_data[0];
  assign lb_wr0.poison = wr_poison[0];
  assign lb_wr1.valid = wr_valid[1];
  assign lb_wr1.id = wr_id[1];
  assign lb_wr1.beat = wr_beat[1];
  assign lb_wr1.data = wr_data[1];
  assign lb_wr1.poison = wr_poison[1];
  assign wr_ready = {lb_wr1.ready, lb_wr0.ready};

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    bnc_fpl_tx #(
        .REPLAY_DEPTH(REPLAY_DEPTH)
    ) u_tx (
        .clk            (clk),
        .rst_n          (rst_n),
        .running        (cfg.running),
        .src_push       (src_push[p]),
        .src_pkt        (src_pkt),
        .src_room       (src_room[p]),
        .far_valid      (far_valid[p]),
        .far_ack        (far_ack[p]),
        .far_nak        (far_nak[p]),
        .far_credit     (far_credit[p]),
        .local_ack      (local_ack[p]),
        .local_nak      (local_nak[p]),
        .local_nak_taken(local_nak_taken[p]),
        .local_credit   (local_credit[p]),
        .rd_req_valid   (rd_req_valid[p]),
        .rd_req_ready   (rd_req_ready[p]),
        .rd_req_id      (rd_req_id[p]),
        .rd_req_beat    (rd_req_beat[p]),
        .rd_rsp_valid   (rd_rsp_valid[p]),
        .rd_rsp_ready   (rd_rsp_ready[p]),
        .rd_rsp_data    (rd_rsp_data[p]),
        .rd_rsp_poison  (rd_rsp_poison[p]),
        .read_done      (read_done[p]),
        .read_id        (read_id[p]),
        .read_release   (read_release[p]),
        .read_class     (read_class[p]),
        .read_report    (read_report[p]),
        .replay_timeout (cfg.replay_timeout),
        .replay_limit   (cfg.replay_limit),
        .replay_start   (replay_start[p]),
        .link_failed    (link_failed[p]),
        .link_fail_pulse(link_fail_pulse[p]),
        .tx_valid       (tx_valid[p]),
        .tx_flit        (tx_flit[p])
    );

    bnc_fpl_rx #(
        .REQ_DEPTH(REQ_DEPTH),
        .FWD_DEPTH(FWD_DEPTH),
        .RSP_DEPTH(RSP_DEPTH),
        .SPARES   (SPARES)
    ) u_rx (
        .clk              (clk),
        .rst_n            (rst_n),
        .running          (cfg.running),
        .rx_valid         (rx_valid[p]),
        .rx_flit          (rx_flit[p]),
        .far_valid        (far_valid[p]),
        .far_ack          (far_ack[p]),
        .far_nak          (far_nak[p]),
        .far_credit       (far_credit[p]),
        .local_ack        (local_ack[p]),
        .local_nak        (local_nak[p]),
        .local_nak_taken  (local_nak_taken[p]),
        .local_credit     (local_credit[p]),
        .req_window       (req_window[p]),
        .req_release_want (req_release_want[p]),
        .req_release      (req_release[p]),
        .req_data_head    (req_data_head[p]),
        .req_data_class   (req_data_class[p]),
        .spare_count      (spare_count[p]),
        .spare_id         (spare_id[p]),
        .spare_take       (spare_take[p]),
        .wr_valid         (wr_valid[p]),
        .wr_ready         (wr_ready[p]),
        .wr_id            (wr_id[p]),
        .wr_beat          (wr_beat[p]),
        .wr_data          (wr_data[p]),
        .wr_poison        (wr_poison[p]),
        .head_valid       (head_valid[p]),
        .head_pkt         (head_pkt[p]),
        .head_pop         (head_pop[p]),
        .link_good        (link_good[p]),
        .link_error       (link_error[p]),
        .poison_error     (poison_error[p]),
        .poison_error_addr(poison_error_addr[p])
    );
  end

  // -------------------------------------------------------------------------
  // Buffers held for received data
  // -------------------------------------------------------------------------

  // Each port keeps a few allocated buffers, and its receiver offers credit
  // on the data networks only against them. The pool learns a buffer's class
  // when it is freed, so the class given here is never used.
  logic [PORTS-1:0] spare_room;
  logic [PORTS-1:0] spare_push;
  logic             spare_port;
  logic             spare_priority_q;

  assign spare_port = (spare_room == 2'b11) ?
      ((spare_count[0] == spare_count[1]) ? spare_priority_q : (spare_count[1] < spare_count[0])) :
      spare_room[1];
  assign lb.alloc_valid = cfg.running && (|spare_room);
  assign lb.alloc_class = LB_CLS_RRT;

  always_comb begin
    spare_push = '0;
    spare_push[spare_port] = lb.alloc_valid && lb.alloc_grant;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spare_priority_q <= 1'b0;
    end else if (spare_push != '0) begin
      spare_priority_q <= !spare_port;
    end
  end

  // The credit rule keeps a buffer here for every data head, and
  // bnc_fpl_chk asserts it, so the valid outputs are not used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PORTS-1:0] spare_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar p = 0; p < PORTS; p++) begin : g_spare
    bnc_fifo #(
        .WIDTH($bits(lb_id_t)),
        .DEPTH(SPARES)
    ) u_spares (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (spare_push[p]),
        .in_ready (spare_room[p]),
        .in_data  (lb.alloc_id),
        .out_valid(spare_valid[p]),
        .out_ready(spare_take[p]),
        .out_data (spare_id[p]),
        .count    (spare_count[p])
    );
  end

  // -------------------------------------------------------------------------
  // Pool reservations held for requests with data
  // -------------------------------------------------------------------------

  // A request with data (PutM, UcWr) may arrive in any advertised request credit
  // pair, so one reservation in each of the two classes stands behind every pair.
  logic [StockW-1:0] stock_ht_q;
  logic [StockW-1:0] stock_uc_q;
  logic [StockW-1:0] stock_min;
  logic              reserve_ht;
  logic [StockW+1:0] window_total;
  logic [StockW+1:0] window_limit;

  assign stock_min = (stock_ht_q < stock_uc_q) ? stock_ht_q : stock_uc_q;
  assign reserve_ht = stock_ht_q <= stock_uc_q;
  assign lb.reserve_valid = cfg.running && ((stock_ht_q < StockW'(LB_FPL_STOCK)) ||
                                           (stock_uc_q < StockW'(LB_FPL_STOCK)));
  assign lb.reserve_class = reserve_ht ? LB_CLS_HT : LB_CLS_UC;

  assign window_total = (StockW + 2)'(req_window[0]) + (StockW + 2)'(req_window[1]);
  assign window_limit = (StockW + 2)'({stock_min, 1'b0});

  // Release at most one request credit per port and cycle
  always_comb begin
    req_release = '0;
    if (req_release_want[0] && (window_total + 1'b1 <= window_limit)) begin
      req_release[0] = 1'b1;
    end
    if (req_release_want[1] &&
        (window_total + (StockW + 2)'(req_release[0]) + 1'b1 <= window_limit)) begin
      req_release[1] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stock_ht_q <= '0;
      stock_uc_q <= '0;
    end else begin
      stock_ht_q <= stock_ht_q +
                    StockW'(lb.reserve_valid && lb.reserve_grant && reserve_ht) -
                    StockW'(req_data_head[0] && (req_data_class[0] == LB_CLS_HT)) -
                    StockW'(req_data_head[1] && (req_data_class[1] == LB_CLS_HT));
      stock_uc_q <= stock_uc_q +
                    StockW'(lb.reserve_valid && lb.reserve_grant && !reserve_ht) -
                    StockW'(req_data_head[0] && (req_data_class[0] == LB_CLS_UC)) -
                    StockW'(req_data_head[1] && (req_data_class[1] == LB_CLS_UC));
    end
  end

  // Nothing is dropped, so no reservation is ever cancelled
  assign lb.cancel_valid = 1'b0;
  assign lb.cancel_class = LB_CLS_HT;

  // -------------------------------------------------------------------------
  // Release of sent buffers
  // -------------------------------------------------------------------------

  // A buffer may go out in more than one packet (snoop data to the requester
  // and to the home), and those packets may leave on different ports. Count
  // the unread packets of every buffer from acceptance to the read of their
  // tail, and free a released buffer only when its count reaches zero.
  localparam int Buffers = LB_MAX_ENTRIES;
  localparam int SendCountW = 2;
  localparam int FreeDepth = 4;

  logic      [Buffers-1:0][SendCountW-1:0] sends_q;
  logic      [Buffers-1:0]                 release_pending_q;
  logic      [  PORTS-1:0]                 done_q;
  lb_id_t    [  PORTS-1:0]                 done_id_q;
  logic      [  PORTS-1:0]                 done_release_q;
  lb_class_e [  PORTS-1:0]                 done_class_q;
  logic      [  PORTS-1:0]                 done_report_q;
  logic      [SOURCES-1:0]                 src_accept_data;
  logic      [  PORTS-1:0]                 free_push;
  logic      [  PORTS-1:0]                 free_valid;
  logic      [  PORTS-1:0]                 free_pop;
  lb_id_t    [  PORTS-1:0]                 free_id;
  lb_class_e [  PORTS-1:0]                 free_class;
  logic                                    free_priority_q;
  logic                                    free_port;

  // The free queues never fill, and bnc_fpl_chk asserts it, so their ready
  // outputs are not used
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [  PORTS-1:0]                 free_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      src_accept_data[s] = src_valid[s] && src_ready[s] && src_pkt[s].has_data;
    end
  end

  // Register the reads so the count update starts from a flop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q <= '0;
    end else begin
      done_q <= read_done;
    end
  end

  always_ff @(posedge clk) begin
    done_id_q      <= read_id;
    done_release_q <= read_release;
    done_class_q   <= read_class;
    done_report_q  <= read_report;
  end

  // Tell the snoop engine when its packets have been read, since a buffer
  // it borrowed goes back to its owner then
  assign ise_read.valid  = done_q & done_report_q;
  assign ise_read.buffer = done_id_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sends_q           <= '0;
      release_pending_q <= '0;
    end else begin
      for (int b = 0; b < Buffers; b++) begin
        logic                  sent;
        logic [SendCountW-1:0] read;
        logic                  released;
        logic [SendCountW-1:0] left;
        sent     = 1'b0;
        read     = '0;
        released = 1'b0;
        for (int s = 0; s < SOURCES; s++) begin
          sent |= src_accept_data[s] && (src_pkt[s].buffer == lb_id_t'(b));
        end
        for (int p = 0; p < PORTS; p++) begin
          if (done_q[p] && (done_id_q[p] == lb_id_t'(b))) begin
            read = read + 1'b1;
            released |= done_release_q[p];
          end
        end
        left = sends_q[b] + SendCountW'(sent) - read;
        sends_q[b] <= left;
        if (read != '0 && left == '0) begin
          release_pending_q[b] <= 1'b0;
        end else if (released) begin
          release_pending_q[b] <= 1'b1;
        end
      end
    end
  end

  // Free from the port whose read left the buffer without unread packets.
  // When both ports read the same buffer in one cycle, port 0 frees it.
  for (genvar p = 0; p < PORTS; p++) begin : g_free
    logic                           both;
    logic                           sent;
    logic [         SendCountW-1:0] left;
    logic                           released;
    logic [$clog2(FreeDepth+1)-1:0] unused_free_count;

    assign both = done_q[1-p] && (done_id_q[1-p] == done_id_q[p]);
    always_comb begin
      sent = 1'b0;
      for (int s = 0; s < SOURCES; s++) begin
        sent |= src_accept_data[s] && (src_pkt[s].buffer == done_id_q[p]);
      end
    end
    assign left = sends_q[done_id_q[p]] + SendCountW'(sent) - SendCountW'(1) - SendCountW'(both);
    assign released = release_pending_q[done_id_q[p]] || done_release_q[p] ||
                      (both && done_release_q[1-p]);
    assign free_push[p] = done_q[p] && (left == '0) && released && !(both && (p == 1));

    // The tails of one port are at least two cycles apart and the ports
    // take turns at the pool
    bnc_fifo #(
        .WIDTH($bits(lb_id_t) + $bits(lb_class_e)),
        .DEPTH(FreeDepth)
    ) u_free (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (free_push[p]),
        .in_ready (free_ready[p]),
        .in_data  ({done_id_q[p], done_class_q[p]}),
        .out_valid(free_valid[p]),
        .out_ready(free_pop[p]),
        .out_data ({free_id[p], free_class[p]}),
        .count    (unused_free_count)
    );
  end

  // Take turns when both ports have a buffer to free
  assign free_port = (free_valid == 2'b11) ? free_priority_q : free_valid[1];

  always_comb begin
    free_pop = '0;
    free_pop[free_port] = free_valid[free_port];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_priority_q <= 1'b0;
    end else if (free_valid == 2'b11) begin
      free_priority_q <= !free_port;
    end
  end

  assign lb.free_valid = |free_valid;
  assign lb.free_class = free_class[free_port];
  assign lb.free_id    = free_id[free_port];

  // -------------------------------------------------------------------------
  // Dispatch to the consumers
  // -------------------------------------------------------------------------

  logic [OUTPUTS-1:0][PORTS-1:0] candidate;
  logic [OUTPUTS-1:0]            out_port;
  logic [OUTPUTS-1:0]            out_valid;
  pkt_t [OUTPUTS-1:0]            out_pkt;
  logic [OUTPUTS-1:0]            out_ready;
  logic [OUTPUTS-1:0]            hold_q;
  logic [OUTPUTS-1:0]            hold_port_q;
  logic [OUTPUTS-1:0]            priority_q;

  always_comb begin
    for (int o = 0; o < OUTPUTS; o++) begin
      for (int p = 0; p < PORTS; p++) begin
        candidate[o][p] = head_valid[p][OutputVnet[o]] && (output_of(
          OutputVnet[o],
          head_pkt[p][OutputVnet[o]].hdr.opcode,
          head_pkt[p][OutputVnet[o]].hdr.to_home
        ) == o);
      end

      // Keep an offered packet until it is taken
      if (hold_q[o]) begin
        out_port[o] = hold_port_q[o];
      end else if (candidate[o] == 2'b11) begin
        out_port[o] = priority_q[o];
      end else begin
        out_port[o] = candidate[o][1];
      end
      out_valid[o] = candidate[o][out_port[o]];
      out_pkt[o]   = head_pkt[out_port[o]][OutputVnet[o]];
    end
  end

  // Pop apart from the offer, because a consumer's ready may follow its valid
  always_comb begin
    head_pop = '0;
    for (int o = 0; o < OUTPUTS; o++) begin
      if (out_valid[o] && out_ready[o]) begin
        head_pop[out_port[o]][OutputVnet[o]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q      <= '0;
      hold_port_q <= '0;
      priority_q  <= '0;
    end else begin
      hold_q      <= out_valid & ~out_ready;
      hold_port_q <= out_port;
      for (int o = 0; o < OUTPUTS; o++) begin
        if (out_valid[o] && out_ready[o]) begin
          priority_q[o] <= !out_port[o];
        end
      end
    end
  end

  assign ht_req_in.valid = out_valid[OUT_HT_REQ];
  assign ht_req_in.pkt = out_pkt[OUT_HT_REQ];
  assign ucm_req_in.valid = out_valid[OUT_UCM_REQ];
  assign ucm_req_in.pkt = out_pkt[OUT_UCM_REQ];
  assign ise_fwd_in.valid = out_valid[OUT_ISE_FWD];
  assign ise_fwd_in.pkt = out_pkt[OUT_ISE_FWD];
  assign ht_rsp_in.valid = out_valid[OUT_HT_RSP];
  assign ht_rsp_in.pkt = out_pkt[OUT_HT_RSP];
  assign ucm_rsp_in.valid = out_valid[OUT_UCM_RSP];
  assign ucm_rsp_in.pkt = out_pkt[OUT_UCM_RSP];
  assign rrt_rsp_in.valid = out_valid[OUT_RRT_RSP];
  assign rrt_rsp_in.pkt = out_pkt[OUT_RRT_RSP];
  assign out_ready = {
    rrt_rsp_in.ready,
    ucm_rsp_in.ready,
    ht_rsp_in.ready,
    ise_fwd_in.ready,
    ucm_req_in.ready,
    ht_req_in.ready
  };

  // -------------------------------------------------------------------------
  // Status, errors and events
  // -------------------------------------------------------------------------

  localparam int ErrKinds = 3;
  localparam int ErrSources = PORTS * ErrKinds;
  localparam int ErrCountW = 16;
  localparam int ReplayCountW = 4;
  localparam int ERR_KIND_LINK = 0;
  localparam int ERR_KIND_FATAL = 1;
  localparam int ERR_KIND_POISON = 2;
  localparam err_class_e KindClass[ErrKinds] = '{ERR_LINK_CRC, ERR_LINK_FATAL, ERR_POISON};

  typedef err_class_e source_class_t[ErrSources];

  function automatic source_class_t source_classes();
    source_class_t classes;
    for (int e = 0; e < ErrSources; e++) begin
      classes[e] = KindClass[e%ErrKinds];
    end
    return classes;
  endfunction

  localparam source_class_t SourceClass = source_classes();

  // Count every error per port and kind until it is reported, one a cycle.
  // An error held behind others keeps the first address of its kind.
  logic       [        ErrSources-1:0]                 err_arrive;
  pa_t        [        ErrSources-1:0]                 err_arrive_addr;
  logic       [        ErrSources-1:0][APB_DATA_W-1:0] err_arrive_detail;
  logic       [        ErrSources-1:0][ ErrCountW-1:0] err_count_q;
  pa_t        [        ErrSources-1:0]                 err_addr_q;
  logic       [        ErrSources-1:0][APB_DATA_W-1:0] err_detail_held_q;
  logic       [        ErrSources-1:0]                 err_request;
  logic       [        ErrSources-1:0]                 err_grant;
  logic       [$clog2(ErrSources)-1:0]                 err_grant_index;
  logic                                                err_pick;
  logic                                                err_valid_q;
  err_class_e                                          err_class_q;
  pa_t                                                 err_addr_out_q;
  logic       [        APB_DATA_W-1:0]                 err_detail_q;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      for (int k = 0; k < ErrKinds; k++) begin
        err_arrive[p*ErrKinds+k] = 1'b0;
        err_arrive_addr[p*ErrKinds+k] = '0;
        err_arrive_detail[p*ErrKinds+k] = '0;
      end
      err_arrive[p*ErrKinds+ERR_KIND_LINK] = link_error[p];
      err_arrive_detail[p*ErrKinds+ERR_KIND_LINK] = APB_DATA_W'(p);
      err_arrive[p*ErrKinds+ERR_KIND_FATAL] = link_fail_pulse[p];
      err_arrive_detail[p*ErrKinds+ERR_KIND_FATAL] = APB_DATA_W'(2 + p);
      err_arrive[p*ErrKinds+ERR_KIND_POISON] = poison_error[p];
      err_arrive_addr[p*ErrKinds+ERR_KIND_POISON] = poison_error_addr[p];
      err_arrive_detail[p*ErrKinds+ERR_KIND_POISON] = APB_DATA_W'(1);
    end
    for (int e = 0; e < ErrSources; e++) begin
      err_request[e] = err_count_q[e] != '0;
    end
  end

  bnc_rr_arb #(
      .N(ErrSources)
  ) u_err_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (err_request),
      .accept     (err_pick),
      .grant      (err_grant),
      .grant_index(err_grant_index)
  );

  assign err_pick = |err_request;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_count_q       <= '0;
      err_addr_q        <= '0;
      err_detail_held_q <= '0;
      err_valid_q       <= 1'b0;
      err_class_q       <= ERR_LINK_CRC;
      err_addr_out_q    <= '0;
      err_detail_q      <= '0;
    end else begin
      err_valid_q <= err_pick;
      if (err_pick) begin
        err_class_q    <= SourceClass[err_grant_index];
        err_addr_out_q <= err_addr_q[err_grant_index];
        err_detail_q   <= err_detail_held_q[err_grant_index];
      end
      for (int e = 0; e < ErrSources; e++) begin
        logic taken;
        taken = err_pick && err_grant[e];
        if (err_arrive[e] && !taken && (err_count_q[e] != '1)) begin
          err_count_q[e] <= err_count_q[e] + 1'b1;
        end else if (!err_arrive[e] && taken) begin
          err_count_q[e] <= err_count_q[e] - 1'b1;
        end
        if (err_arrive[e] && ((err_count_q[e] == '0) || (taken && (err_count_q[e] == ErrCountW'(1))))) begin
          err_addr_q[e]        <= err_arrive_addr[e];
          err_detail_held_q[e] <= err_arrive_detail[e];
        end
      end
    end
  end

  // Count every replay, carrying those of a busy cycle into the next ones
  logic [ReplayCountW-1:0] replay_pending_q;
  logic [ReplayCountW-1:0] replay_total;
  logic                    replay_pulse;
  logic                    replay_event_q;

  assign replay_total = replay_pending_q + ReplayCountW'(replay_start[0]) +
                        ReplayCountW'(replay_start[1]);
  assign replay_pulse = replay_total != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replay_pending_q <= '0;
      replay_event_q   <= 1'b0;
    end else begin
      replay_pending_q <= replay_total - ReplayCountW'(replay_pulse);
      replay_event_q   <= replay_pulse;
    end
  end

  assign err.err_valid  = err_valid_q;
  assign err.err_class  = err_class_q;
  assign err.err_addr   = err_addr_out_q;
  assign err.err_detail = err_detail_q;
  always_comb begin
    err.event_pulse = '0;
    err.event_pulse[int'(EV_REPLAY)] = replay_event_q;
  end

  assign cfg.link_up = cfg.running ? (link_good & ~link_failed) : '0;
  assign cfg.link_failed = link_failed;

endmodule
