// Socket request decode, map and dispatch

module bnc_sla_req
  import bnc_pkg::*;
  import bnc_sla_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input node_t node_id,

    // Request buffer
    input logic req_valid,
    input sla_req_t req_data,
    input sla_age_t req_age,
    output logic req_pop,
    output logic [2:0] req_done,
    output logic [1:0] token_done,

    // Write data buffers, and the pulse of each one filled
    input logic wbuf_valid,
    input sla_wbuf_t wbuf_data,
    output logic wbuf_pop,
    input logic wbuf_filled,

    // Poisoned line of a completion or snoop answer from the socket
    input logic data_poison,
    input pa_t  data_poison_addr,

    // First responses made here, messages and error lines apart
    output logic first_valid,
    output sla_first_t first_data,
    input logic first_pop,
    output logic line_valid,
    output sla_first_t line_data,
    input logic line_pop,
    input sl_tag_t [SLA_CMP_HEADS-1:0] cmp_tag,
    output logic [SLA_CMP_HEADS-1:0] cmp_held,

    // Error completion of a write whose data has arrived
    output logic werr_valid,
    output sla_cmp_t werr_data,
    output pa_t werr_addr,
    output sla_age_t werr_age,
    input logic werr_ready,

    // Buffer of a refused write, freed when the write leaves dispatch
    output logic wdrop_valid,
    output lb_id_t wdrop_id,
    output lb_class_e wdrop_class,
    input logic wdrop_ready,

    bnc_amap_if.client amap,
    bnc_sreq_if.src rrt_req,
    input logic rrt_spend_ready,
    output logic rrt_take,
    bnc_rrt_look_if.agent rrt_look,
    bnc_sreq_if.src ucm_req,
    bnc_err_if.source err
);

  localparam int FirstCountW = $clog2(SLA_FIRST_DEPTH + 1);
  localparam int DispCountW = $clog2(SLA_REQ_DEPTH + 1);
  localparam int WriteSeqW = $clog2(SLA_REQ_DEPTH) + 3;

  // Map stages
  logic s1_valid_q;
  sla_req_t s1_req_q;
  sla_age_t s1_age_q;
  logic s2_valid_q;
  sla_req_t s2_req_q;
  sla_age_t s2_age_q;
  logic [FirstCountW-1:0] first_count;
  logic [FirstCountW-1:0] line_count;
  logic [DispCountW-1:0] werr_count;
  logic [FirstCountW-1:0] in_map;

  // Enter the map only with room for a first response of every request in
  // it. The two queues share one table of open first responses.
  assign in_map = FirstCountW'(s1_valid_q) + FirstCountW'(s2_valid_q);
  assign req_pop = req_valid
      && (DispCountW'(first_count) + DispCountW'(line_count) + DispCountW'(in_map)
          < DispCountW'(SLA_FIRST_DEPTH))
      && (werr_count + DispCountW'(in_map) < DispCountW'(SLA_REQ_DEPTH));

  assign amap.lookup_valid = req_pop;
  assign amap.lookup_addr = req_data.addr;
  assign amap.lookup_src = node_id;

  // Start the tracker's directory lookup beside the map
  assign rrt_look.look_valid = req_pop && (req_data.opcode inside {SL_RD_SHARED, SL_RD_OWN, SL_UPGRADE});
  assign rrt_look.look_tag = req_data.tag;
  assign rrt_look.look_addr = req_data.addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= req_pop;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    s1_req_q <= req_data;
    s1_age_q <= req_age;
    s2_req_q <= s1_req_q;
    s2_age_q <= s1_age_q;
  end

  // Resolve the destination
  logic coherent_op;
  logic uncached_op;
  logic message_op;
  logic kind_ok;
  logic map_ok;
  sla_dest_e dest;
  logic deferred;
  logic first_push;
  logic line_push;
  sla_first_t first_in;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic first_in_ready;
  logic line_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign coherent_op = s2_req_q.opcode inside {SL_RD_SHARED, SL_RD_OWN, SL_UPGRADE, SL_WB_MTOI, SL_EVICT};
  assign uncached_op = s2_req_q.opcode inside {SL_UC_RD, SL_UC_WR};
  assign message_op = s2_req_q.opcode == SL_INT_MSG;
  assign kind_ok = (coherent_op && !amap.result_uncached) || (uncached_op && amap.result_uncached)
      || message_op;
  assign map_ok = amap.result_status == AMAP_OK && kind_ok;
  assign dest = !map_ok ? SLA_TO_ERR : coherent_op ? SLA_TO_RRT : SLA_TO_UCM;
  assign deferred = map_ok && sla_is_read(s2_req_q.opcode);

  // Tell the tracker of a looked-up request that will not reach it
  assign rrt_look.drop_valid = s2_valid_q && (dest != SLA_TO_RRT) &&
      (s2_req_q.opcode inside {SL_RD_SHARED, SL_RD_OWN, SL_UPGRADE});
  assign rrt_look.drop_tag = s2_req_q.tag;

  // Queue Defer and the error completions that need no write data. Error
  // lines wait for DAT credit in their own queue, so that a Defer or an error
  // Cmp never waits behind one.
  always_comb begin
    first_in   = '{kind: SLA_FIRST_DEFER, tag: s2_req_q.tag, addr: s2_req_q.addr, age: s2_age_q};
    first_push = 1'b0;
    line_push  = 1'b0;
    if (s2_valid_q) begin
      if (deferred) begin
        first_push = 1'b1;
      end else if (!map_ok && s2_req_q.opcode == SL_UC_RD) begin
        line_push = 1'b1;
        first_in.kind = SLA_FIRST_ERR_WORD;
      end else if (!map_ok && sla_is_read(s2_req_q.opcode)) begin
        line_push = 1'b1;
        first_in.kind = SLA_FIRST_ERR_READ;
      end else if (!map_ok && !sla_is_write(s2_req_q.opcode)) begin
        first_push = 1'b1;
        first_in.kind = SLA_FIRST_ERR_CMP;
      end
    end
  end

  bnc_fifo #(
      .WIDTH($bits(sla_first_t)),
      .DEPTH(SLA_FIRST_DEPTH)
  ) u_first_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (first_push),
      .in_ready (first_in_ready),
      .in_data  (first_in),
      .out_valid(first_valid),
      .out_ready(first_pop),
      .out_data (first_data),
      .count    (first_count)
  );

  bnc_fifo #(
      .WIDTH($bits(sla_first_t)),
      .DEPTH(SLA_FIRST_DEPTH)
  ) u_line_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (line_push),
      .in_ready (line_in_ready),
      .in_data  (first_in),
      .out_valid(line_valid),
      .out_ready(line_pop),
      .out_data (line_data),
      .count    (line_count)
  );

  // Remember the requests whose Defer, error Cmp or error line has not
  // left. A deferred response for a Defer still here waits, so that it never
  // reaches the socket ahead of its Defer. A request that leaves dispatch
  // while its first response is here keeps its REQ credit until that
  // response leaves, so the socket's REQ credits bound the first responses
  // waiting in both queues.
  logic [SLA_FIRST_DEPTH-1:0] open_valid_q;
  logic [SLA_FIRST_DEPTH-1:0] open_defer_q;
  logic [SLA_FIRST_DEPTH-1:0] open_left_q;
  sl_tag_t [SLA_FIRST_DEPTH-1:0] open_tag_q;
  logic open_free_found;
  logic [SLA_FIRST_DEPTH-1:0] open_free_onehot;
  // The queues' room check keeps a free entry, so the index is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(SLA_FIRST_DEPTH)-1:0] open_free_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SLA_FIRST_DEPTH-1:0] open_sent;
  logic [SLA_FIRST_DEPTH-1:0] open_leaving;
  logic open_push;
  logic [2:0] leave_valid;
  sl_tag_t [2:0] leave_tag;
  logic [2:0] leave_open;
  logic push_left;
  logic [SLA_FIRST_DEPTH-1:0] open_due;
  logic [2:0] lane_due;
  logic [SLA_FIRST_DEPTH-1:0] open_due_q;
  logic [2:0] lane_due_q;

  assign open_push = first_push || line_push;

  bnc_ffs #(
      .N(SLA_FIRST_DEPTH)
  ) u_open_free (
      .request(~open_valid_q),
      .found  (open_free_found),
      .onehot (open_free_onehot),
      .index  (open_free_index)
  );

  always_comb begin
    cmp_held = '0;
    leave_open = '0;
    open_due = '0;
    lane_due = '0;
    for (int entry = 0; entry < SLA_FIRST_DEPTH; entry++) begin
      open_sent[entry] = open_valid_q[entry]
          && ((first_pop && open_tag_q[entry] == first_data.tag)
          || (line_pop && open_tag_q[entry] == line_data.tag));
      open_leaving[entry] = 1'b0;
      for (int lane = 0; lane < 3; lane++) begin
        if (open_valid_q[entry] && leave_valid[lane] && open_tag_q[entry] == leave_tag[lane]) begin
          open_leaving[entry] = 1'b1;
          leave_open[lane] = 1'b1;
        end
      end
      for (int index = 0; index < SLA_CMP_HEADS; index++) begin
        cmp_held[index] = cmp_held[index]
            || (open_valid_q[entry] && open_defer_q[entry] && open_tag_q[entry] == cmp_tag[index]);
      end

      // Return the credit of a request whose first response leaves after it
      // has left dispatch
      open_due[entry] = open_sent[entry] && (open_left_q[entry] || open_leaving[entry]);
    end

    // A request may leave dispatch in the cycle its first response is queued
    push_left = 1'b0;
    for (int lane = 0; lane < 3; lane++) begin
      if (open_push && leave_valid[lane] && leave_tag[lane] == s2_req_q.tag) begin
        push_left = 1'b1;
        leave_open[lane] = 1'b1;
      end
      lane_due[lane] = leave_valid[lane] && !leave_open[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_valid_q <= '0;
    end else begin
      open_valid_q <= (open_valid_q & ~open_sent)
          | ({SLA_FIRST_DEPTH{open_push && open_free_found}} & open_free_onehot);
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < SLA_FIRST_DEPTH; entry++) begin
      if (open_push && open_free_onehot[entry]) begin
        open_tag_q[entry]   <= s2_req_q.tag;
        open_defer_q[entry] <= first_push && first_in.kind == SLA_FIRST_DEFER;
        open_left_q[entry]  <= push_left;
      end else if (open_leaving[entry]) begin
        open_left_q[entry] <= 1'b1;
      end
    end
  end

  // Dispatch in three lanes, each in request order, so that a request whose
  // first response is its Cmp never waits behind a read that waits for a
  // request entry or a pool reservation, nor behind a write that waits for
  // its data. Each lane passes a request straight from the map when nothing
  // waits in it. A UcWr enters two lanes: the uncached unit takes the
  // operation in socket order among the other uncached requests, and its
  // buffer later, in write order.
  localparam int Lanes = 3;
  localparam int LaneRead = 0;
  localparam int LaneOther = 1;
  localparam int LaneWrite = 2;

  sla_disp_t disp_in;
  logic read_lane;
  logic write_lane;
  logic [Lanes-1:0] lane_arrive;
  logic [Lanes-1:0] lane_push;
  logic [Lanes-1:0] lane_valid;
  sla_disp_t [Lanes-1:0] lane_data;
  logic [Lanes-1:0] lane_pop;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Lanes-1:0] lane_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Lanes-1:0] head_valid;
  sla_disp_t [Lanes-1:0] lane_head;
  logic [Lanes-1:0] take;
  sla_disp_t other_head;
  sla_disp_t write_head;
  // Every request offered to the RRT is bound there
  /* verilator lint_off UNUSEDSIGNAL */
  sla_disp_t rrt_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic write_filled;
  logic write_to_rrt;
  logic other_to_rrt;
  logic rrt_from_other;
  logic rrt_from_write;
  logic rrt_other_held_q;
  logic ucm_data_offer;
  logic ucm_op_offer;
  logic ucm_pick_op;
  logic ucm_pick_data;
  logic ucm_take;
  logic ucm_op_held_q;
  logic [DispCountW-1:0] uc_data_owed_q;
  logic sink;

  assign disp_in = '{
          req: s2_req_q,
          home: amap.result_home,
          dest: dest,
          write: sla_is_write(s2_req_q.opcode)
      };

  assign read_lane = dest == SLA_TO_RRT && s2_req_q.opcode inside {SL_RD_SHARED, SL_RD_OWN, SL_UPGRADE};
  assign write_lane = sla_is_write(s2_req_q.opcode);
  assign lane_arrive[LaneRead] = s2_valid_q && read_lane;
  assign lane_arrive[LaneOther] = s2_valid_q && !read_lane && (!write_lane || dest == SLA_TO_UCM);
  assign lane_arrive[LaneWrite] = s2_valid_q && write_lane;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    // REQ credits bound the queue, so its fill level is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    logic [DispCountW-1:0] count;
    /* verilator lint_on UNUSEDSIGNAL */

    assign head_valid[lane] = lane_valid[lane] || lane_arrive[lane];
    assign lane_head[lane] = lane_valid[lane] ? lane_data[lane] : disp_in;
    assign lane_push[lane] = lane_arrive[lane] && !(!lane_valid[lane] && take[lane]);
    assign lane_pop[lane] = lane_valid[lane] && take[lane];

    bnc_fifo #(
        .WIDTH($bits(sla_disp_t)),
        .DEPTH(SLA_REQ_DEPTH)
    ) u_disp_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (lane_push[lane]),
        .in_ready (lane_in_ready[lane]),
        .in_data  (disp_in),
        .out_valid(lane_valid[lane]),
        .out_ready(lane_pop[lane]),
        .out_data (lane_data[lane]),
        .count    (count)
    );
  end

  // Pair the write lane's head with the oldest write buffer, both in write order
  assign other_head = lane_head[LaneOther];
  assign write_head = lane_head[LaneWrite];
  assign write_filled = head_valid[LaneWrite] && wbuf_valid;

  // A WbMtoI or Evict takes the RRT port ahead of a read, and may replace a
  // read that the RRT has not yet taken. A writeback stays on the port until
  // it is taken, because the RRT can hold off any request for a few cycles.
  assign write_to_rrt = write_filled && write_head.dest == SLA_TO_RRT;
  assign other_to_rrt = head_valid[LaneOther] && other_head.dest == SLA_TO_RRT;
  assign rrt_from_other = other_to_rrt && (!write_to_rrt || rrt_other_held_q);
  assign rrt_from_write = write_to_rrt && !rrt_from_other;
  assign rrt_head = rrt_from_write ? write_head : rrt_from_other ? other_head : lane_head[LaneRead];

  assign rrt_req.valid = write_to_rrt || other_to_rrt || head_valid[LaneRead];
  assign rrt_req.opcode = rrt_head.req.opcode;
  assign rrt_req.tag = rrt_head.req.tag;
  assign rrt_req.addr = rrt_head.req.addr;
  assign rrt_req.home = rrt_head.home;
  assign rrt_req.info = rrt_head.req.info;
  assign rrt_req.has_data = rrt_from_write;
  assign rrt_req.buffer = rrt_from_write ? wbuf_data.id : '0;

  // Take the ready of the offered request's class
  assign rrt_take = rrt_req.valid
      && (sl_takes_wb_token(rrt_req.opcode) ? rrt_spend_ready : rrt_req.ready);

  // Offer the uncached unit either an operation, without data, or the buffer
  // of a UcWr that it already holds. The buffer goes first, and an offer
  // stays until it is taken.
  assign ucm_data_offer = write_filled && write_head.dest == SLA_TO_UCM && uc_data_owed_q != '0;
  assign ucm_op_offer = head_valid[LaneOther] && other_head.dest == SLA_TO_UCM;
  assign ucm_pick_op = ucm_op_offer && (!ucm_data_offer || ucm_op_held_q);
  assign ucm_pick_data = ucm_data_offer && !ucm_pick_op;

  assign ucm_req.valid = ucm_op_offer || ucm_data_offer;
  assign ucm_req.opcode = ucm_pick_op ? other_head.req.opcode : write_head.req.opcode;
  assign ucm_req.tag = ucm_pick_op ? other_head.req.tag : write_head.req.tag;
  assign ucm_req.addr = ucm_pick_op ? other_head.req.addr : write_head.req.addr;
  assign ucm_req.home = ucm_pick_op ? other_head.home : write_head.home;
  assign ucm_req.info = ucm_pick_op ? other_head.req.info : write_head.req.info;
  assign ucm_req.has_data = ucm_pick_data;
  assign ucm_req.buffer = ucm_pick_data ? wbuf_data.id : '0;
  assign ucm_take = ucm_req.valid && ucm_req.ready;

  // Count the UcWrs that the uncached unit holds without their buffers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rrt_other_held_q <= 1'b0;
      ucm_op_held_q    <= 1'b0;
      uc_data_owed_q   <= '0;
    end else begin
      rrt_other_held_q <= rrt_from_other && !rrt_take;
      ucm_op_held_q    <= ucm_pick_op && !ucm_req.ready;
      if (ucm_take && ucm_pick_op && other_head.write) begin
        uc_data_owed_q <= uc_data_owed_q + 1'b1;
      end else if (ucm_take && ucm_pick_data) begin
        uc_data_owed_q <= uc_data_owed_q - 1'b1;
      end
    end
  end

  // Drop the data of a refused write in write order
  assign wdrop_valid = write_filled && write_head.dest == SLA_TO_ERR;
  assign wdrop_id = wbuf_data.id;
  assign wdrop_class = wbuf_data.buffer_class;

  assign sink = head_valid[LaneOther] && other_head.dest == SLA_TO_ERR;
  assign take[LaneRead] = rrt_take && !write_to_rrt && !other_to_rrt;
  assign take[LaneOther] = (rrt_take && rrt_from_other) || (ucm_take && ucm_pick_op) || sink;
  assign take[LaneWrite] = (rrt_take && rrt_from_write) || (ucm_take && ucm_pick_data)
      || (wdrop_valid && wdrop_ready);

  // Number the writes in request order and count the lines of write data
  // that have arrived, which follow the same order
  logic [WriteSeqW-1:0] write_seq_q;
  logic [WriteSeqW-1:0] write_filled_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_seq_q    <= '0;
      write_filled_q <= '0;
    end else begin
      if (s2_valid_q && sla_is_write(s2_req_q.opcode)) begin
        write_seq_q <= write_seq_q + 1'b1;
      end
      if (wbuf_filled) begin
        write_filled_q <= write_filled_q + 1'b1;
      end
    end
  end

  // Complete a refused write as soon as its data has arrived, so that its
  // first response never waits for the requests ahead of it in dispatch
  typedef struct packed {
    sl_tag_t tag;
    pa_t addr;
    logic [WriteSeqW-1:0] seq;
    sla_age_t age;
  } werr_entry_t;

  logic werr_push;
  werr_entry_t werr_in;
  logic werr_head_valid;
  werr_entry_t werr_head;
  logic [WriteSeqW-1:0] werr_lead;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic werr_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign werr_push = s2_valid_q && !map_ok && sla_is_write(s2_req_q.opcode);
  assign werr_in   = '{tag: s2_req_q.tag, addr: s2_req_q.addr, seq: write_seq_q, age: s2_age_q};

  bnc_fifo #(
      .WIDTH($bits(werr_entry_t)),
      .DEPTH(SLA_REQ_DEPTH)
  ) u_werr_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (werr_push),
      .in_ready (werr_in_ready),
      .in_data  (werr_in),
      .out_valid(werr_head_valid),
      .out_ready(werr_valid && werr_ready),
      .out_data (werr_head),
      .count    (werr_count)
  );

  // The data has arrived once the filled count has passed the write's number
  assign werr_lead = write_filled_q - werr_head.seq;
  assign werr_valid = werr_head_valid && werr_lead != '0 && !werr_lead[WriteSeqW-1];
  assign werr_addr = werr_head.addr;
  assign werr_age = werr_head.age;
  assign werr_data = '{
          tag: werr_head.tag,
          state: MESI_I,
          error: 1'b1,
          ack: 1'b0,
          data: 1'b0,
          word: 1'b0,
          read_pool: 1'b0,
          poison: 1'b0,
          buffer: '0,
          buffer_class: LB_CLS_RRT,
          free: 1'b0,
          source: SLA_SRC_NONE
      };
  assign wbuf_pop = take[LaneWrite];

  // An uncached operation keeps its REQ credit until the uncached unit frees
  // its entry, which bounds what that unit holds
  assign leave_valid[LaneRead] = take[LaneRead];
  assign leave_tag[LaneRead] = lane_head[LaneRead].req.tag;
  assign leave_valid[LaneOther] = take[LaneOther] && !(ucm_take && ucm_pick_op);
  assign leave_tag[LaneOther] = other_head.req.tag;
  assign leave_valid[LaneWrite] = take[LaneWrite] && !(ucm_take && ucm_pick_data);
  assign leave_tag[LaneWrite] = write_head.req.tag;

  // Count the credits due a cycle late from registered flags, so that the
  // dispatch take and the first-response pops end in flops
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_due_q <= '0;
      lane_due_q <= '0;
    end else begin
      open_due_q <= open_due;
      lane_due_q <= lane_due;
    end
  end

  always_comb begin
    req_done = 3'($countones(lane_due_q));
    for (int entry = 0; entry < SLA_FIRST_DEPTH; entry++) begin
      req_done = req_done + 3'(open_due_q[entry]);
    end
  end

  // Count the writeback token takers that leave dispatch, to the RRT or refused
  assign token_done = 2'(take[LaneOther] && sl_takes_wb_token(other_head.req.opcode))
      + 2'(take[LaneWrite] && sl_takes_wb_token(write_head.req.opcode));

  // Log refused requests and poisoned lines, counting every error of each
  // source until it is reported, one a cycle. An error held behind others
  // keeps the address of the first one.
  localparam int ErrSources = 3;
  localparam int ErrCountW = 16;
  localparam int ERR_SRC_DECODE = 0;
  localparam int ERR_SRC_WRITE = 1;
  localparam int ERR_SRC_DATA = 2;
  localparam err_class_e SourceClass[ErrSources] = '{ERR_DECODE, ERR_POISON, ERR_POISON};

  logic       [ErrSources-1:0]                 err_arrive;
  pa_t        [ErrSources-1:0]                 err_arrive_addr;
  logic       [ErrSources-1:0][APB_DATA_W-1:0] err_arrive_detail;
  logic       [ErrSources-1:0][ ErrCountW-1:0] err_count_q;
  pa_t        [ErrSources-1:0]                 err_held_addr_q;
  logic       [ErrSources-1:0][APB_DATA_W-1:0] err_held_detail_q;
  logic       [ErrSources-1:0]                 err_request;
  logic       [ErrSources-1:0]                 err_grant;
  logic       [           1:0]                 err_grant_index;
  logic                                        err_pick;
  logic                                        err_valid_q;
  err_class_e                                  err_class_q;
  pa_t                                         err_addr_q;
  logic       [APB_DATA_W-1:0]                 err_detail_q;

  // Form the decode detail: map status, wrong access kind, requesting node
  always_comb begin
    err_arrive = '0;
    err_arrive_addr = '0;
    err_arrive_detail = '0;
    err_arrive[ERR_SRC_DECODE] = s2_valid_q && !map_ok;
    err_arrive_addr[ERR_SRC_DECODE] = s2_req_q.addr;
    err_arrive_detail[ERR_SRC_DECODE] = APB_DATA_W'(amap.result_status) |
        (APB_DATA_W'(amap.result_status == AMAP_OK && !kind_ok) << 2) | (APB_DATA_W'(node_id) << 8);
    err_arrive[ERR_SRC_WRITE] = take[LaneWrite] && wbuf_data.poison;
    err_arrive_addr[ERR_SRC_WRITE] = write_head.req.addr;
    err_arrive[ERR_SRC_DATA] = data_poison;
    err_arrive_addr[ERR_SRC_DATA] = data_poison_addr;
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
      err_held_addr_q   <= '0;
      err_held_detail_q <= '0;
      err_valid_q       <= 1'b0;
      err_class_q       <= ERR_DECODE;
      err_addr_q        <= '0;
      err_detail_q      <= '0;
    end else begin
      err_valid_q <= err_pick;
      if (err_pick) begin
        err_class_q  <= SourceClass[err_grant_index];
        err_addr_q   <= err_held_addr_q[err_grant_index];
        err_detail_q <= err_held_detail_q[err_grant_index];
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
          err_held_addr_q[e]   <= err_arrive_addr[e];
          err_held_detail_q[e] <= err_arrive_detail[e];
        end
      end
    end
  end

  assign err.err_valid = err_valid_q;
  assign err.err_class = err_class_q;
  assign err.err_addr = err_addr_q;
  assign err.err_detail = err_detail_q;

  // Remote reads are counted by the RRT as it sends them
  assign err.event_pulse = '0;

endmodule
