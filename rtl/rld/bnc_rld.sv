// Remote-line directory

module bnc_rld
  import bnc_pkg::*;
#(
    parameter int unsigned RLD_SETS  = 8192,
    parameter int unsigned DIR_BANKS = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             port_rst_n,
          bnc_cfg_if.rld    cfg,
          bnc_dir_if.dir    rrt,
          bnc_dir_if.dir    ise,
          bnc_err_if.source err
);

  localparam int unsigned Clients = 2;
  localparam int unsigned RrtPort = 0;
  localparam int unsigned IsePort = 1;
  localparam int unsigned StateW = RLD_STATE_W;
  localparam int unsigned BankW = (DIR_BANKS > 1) ? $clog2(DIR_BANKS) : 1;
  localparam int unsigned DirPorts = DIR_BANKS + 1;
  localparam int unsigned DirIsePort = DIR_BANKS;
  localparam int unsigned Slots = 12;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned SetW = $clog2(RLD_SETS);
  localparam int unsigned IseTrack = 8;
  localparam int unsigned IseTrackW = $clog2(IseTrack);
  localparam logic [DirPorts-1:0] RrtMarks = DirPorts'((1 << DIR_BANKS) - 1);

  typedef struct packed {
    dir_op_e           op;
    line_addr_t        line;
    logic [StateW-1:0] state;
    logic [TXN_W-1:0]  id;
  } request_t;

  typedef logic [SetW-1:0] set_t;

  // Only the bank bits of the set are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BankW-1:0] bank_of(input set_t set);
    return (DIR_BANKS > 1) ? set[BankW-1:0] : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef struct packed {
    logic                 hit;
    logic                 unknown;
    logic [DIR_WAY_W-1:0] way;
    logic [StateW-1:0]    state;
    logic                 marked;
    logic                 victim_valid;
    line_addr_t           victim_line;
    logic [StateW-1:0]    victim_state;
    logic                 full;
  } answer_t;

  // Client ports as the RRT and the ISE see them
  logic       [ Clients-1:0]                req_valid;
  logic       [ Clients-1:0]                req_ready;
  dir_op_e    [ Clients-1:0]                req_op;
  line_addr_t [ Clients-1:0]                req_line;
  logic       [ Clients-1:0][   StateW-1:0] req_state;
  logic       [ Clients-1:0][    TXN_W-1:0] req_id;
  logic       [ Clients-1:0]                rsp_valid;
  logic       [ Clients-1:0][    TXN_W-1:0] rsp_id;
  logic       [ Clients-1:0]                rsp_hit;
  logic       [ Clients-1:0]                rsp_unknown;
  logic       [ Clients-1:0][DIR_WAY_W-1:0] rsp_way;
  logic       [ Clients-1:0][   StateW-1:0] rsp_state;
  logic       [ Clients-1:0]                rsp_marked;
  logic       [ Clients-1:0]                rsp_victim_valid;
  line_addr_t [ Clients-1:0]                rsp_victim_line;
  logic       [ Clients-1:0][   StateW-1:0] rsp_victim_state;
  logic       [ Clients-1:0]                rsp_full;

  // Directory ports: one per bank for the RRT, then the ISE
  logic       [DirPorts-1:0]                dir_req_valid;
  logic       [DirPorts-1:0]                dir_req_ready;
  dir_op_e    [DirPorts-1:0]                dir_req_op;
  line_addr_t [DirPorts-1:0]                dir_req_line;
  logic       [DirPorts-1:0][   StateW-1:0] dir_req_state;
  logic       [DirPorts-1:0][    TXN_W-1:0] dir_req_id;
  logic       [DirPorts-1:0]                dir_rsp_valid;
  logic       [DirPorts-1:0][    TXN_W-1:0] dir_rsp_id;
  logic       [DirPorts-1:0]                dir_rsp_hit;
  logic       [DirPorts-1:0]                dir_rsp_unknown;
  logic       [DirPorts-1:0][DIR_WAY_W-1:0] dir_rsp_way;
  logic       [DirPorts-1:0][   StateW-1:0] dir_rsp_state;
  logic       [DirPorts-1:0][ DirPorts-1:0] dir_rsp_marks;
  logic       [DirPorts-1:0]                dir_rsp_victim_valid;
  line_addr_t [DirPorts-1:0]                dir_rsp_victim_line;
  logic       [DirPorts-1:0][   StateW-1:0] dir_rsp_victim_state;
  logic       [DirPorts-1:0]                dir_rsp_full;
  logic                                     sweep_done;
  // Remote-line victims are counted as recalls by the RRT, not here
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                     evicted;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only export directory lookups apply a change
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [DirPorts-1:0]             rsp_applied;
  /* verilator lint_on UNUSEDSIGNAL */

  // Gather the two clients
  assign req_valid[RrtPort] = rrt.req_valid;
  assign req_op[RrtPort]    = rrt.req_op;
  assign req_line[RrtPort]  = rrt.req_line;
  assign req_state[RrtPort] = rrt.req_state;
  assign req_id[RrtPort]    = rrt.req_id;
  assign req_valid[IsePort] = ise.req_valid;
  assign req_op[IsePort]    = ise.req_op;
  assign req_line[IsePort]  = ise.req_line;
  assign req_state[IsePort] = ise.req_state;
  assign req_id[IsePort]    = ise.req_id;

  // ---------------------------------------------------------------------
  // Order between the clients
  // ---------------------------------------------------------------------

  // A bank serves its ports round robin, so an access that waits in one
  // port's queue can be overtaken by a later access of the other client to
  // the same row. Each access therefore waits in the RLD until every access
  // of the other client to its set that was accepted before it has been
  // answered. Of two accesses accepted in the same cycle the ISE's goes
  // first. The wait is kept as a mask of the older accesses, which loses a
  // bit as each of them is answered, so it never names a younger access that
  // reuses the slot.
  //
  // An RRT access counts as answered only when its answer leaves the reorder
  // slots for the RRT, not when its bank answers. An allocation's victim
  // must reach the RRT before the ISE learns that its mark of the victim
  // line missed, because the RRT's probe sees the victim only from then on.
  //
  // Whether an incoming access may pass straight to its port is decided by
  // bank alone, from the registers, because a compare of its set on the
  // path into the port queue does not fit in the cycle. An access that
  // meets an open access of the other client in its bank therefore queues,
  // and leaves the queue a cycle later when its mask is clear.
  //
  // Both clients drive their requests late in the cycle, so the set of a new
  // access is only captured when it is taken, and its mask is worked out
  // from the captured set in the next cycle. A queue whose head is that
  // access reads the mask as it is worked out, so the access leaves the
  // queue in the same cycle as before.
  logic                                    rrt_take;
  logic                                    ise_take;
  set_t                                    rrt_set;
  set_t                                    ise_set;
  logic     [    Slots-1:0]                rrt_open_q;
  set_t     [    Slots-1:0]                rrt_set_q;
  logic     [    Slots-1:0][IseTrack-1:0]  rrt_wait_q;
  logic     [    Slots-1:0]                rrt_answered;
  logic     [ IseTrack-1:0]                ise_open_q;
  set_t     [ IseTrack-1:0]                ise_set_q;
  logic     [ IseTrack-1:0][   Slots-1:0]  ise_wait_q;
  logic     [ IseTrack-1:0]                ise_answered;
  logic     [IseTrackW-1:0]                ise_head_q;
  logic     [IseTrackW-1:0]                ise_tail_q;
  logic     [IseTrackW-1:0]                ise_send_q;
  logic     [IseTrackW:0]                  ise_count_q;
  logic     [ IseTrack-1:0]                rrt_wait_new;
  logic     [    Slots-1:0]                ise_wait_new;
  logic     [    SlotW-1:0]                order_slot;
  logic     [DIR_BANKS-1:0]                rrt_banks;
  logic     [DIR_BANKS-1:0]                ise_banks;
  logic     [DIR_BANKS-1:0]                rrt_may_wait;
  logic                                    ise_may_wait;
  logic                                    rrt_new_q;
  logic     [    SlotW-1:0]                rrt_new_slot_q;
  set_t                                    rrt_new_set_q;
  logic                                    ise_new_q;
  logic     [IseTrackW-1:0]                ise_new_entry_q;
  set_t                                    ise_new_set_q;
  logic     [    Slots-1:0]                rrt_new_onehot;
  logic     [    Slots-1:0]                rrt_slot_waits;
  logic                                    ordered_valid;
  logic     [    SlotW-1:0]                ordered_slot;

  assign rrt_set = req_line[RrtPort][SetW-1:0];
  assign ise_set = req_line[IsePort][SetW-1:0];

  // Capture the accesses taken in this cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rrt_new_q <= 1'b0;
      ise_new_q <= 1'b0;
    end else begin
      rrt_new_q <= rrt_take;
      ise_new_q <= ise_take;
    end
  end

  always_ff @(posedge clk) begin
    if (rrt_take) begin
      rrt_new_slot_q <= order_slot;
      rrt_new_set_q  <= rrt_set;
    end
    if (ise_take) begin
      ise_new_entry_q <= ise_tail_q;
      ise_new_set_q   <= ise_set;
    end
  end

  // Find the older accesses of the other client to the set of each access
  // taken in the last cycle. An ISE access taken with it is open by now and
  // counts as older, and an RRT access taken with it is younger.
  assign rrt_new_onehot = Slots'(rrt_new_q) << rrt_new_slot_q;

  always_comb begin
    for (int entry = 0; entry < int'(IseTrack); entry++) begin
      rrt_wait_new[entry] = ise_open_q[entry] && ise_set_q[entry] == rrt_new_set_q;
    end
  end

  always_comb begin
    for (int slot = 0; slot < int'(Slots); slot++) begin
      ise_wait_new[slot] = rrt_open_q[slot] && !rrt_new_onehot[slot] &&
          rrt_set_q[slot] == ise_new_set_q;
    end
  end

  // Show each slot's wait, the new access's as it is worked out
  always_comb begin
    for (int slot = 0; slot < int'(Slots); slot++) begin
      rrt_slot_waits[slot] = rrt_new_onehot[slot] ? |rrt_wait_new : |rrt_wait_q[slot];
    end
  end

  // Mark the banks that hold an open access of each client
  always_comb begin
    rrt_banks = '0;
    for (int slot = 0; slot < int'(Slots); slot++) begin
      if (rrt_open_q[slot]) begin
        rrt_banks[bank_of(rrt_set_q[slot])] = 1'b1;
      end
    end
    ise_banks = '0;
    for (int entry = 0; entry < int'(IseTrack); entry++) begin
      if (ise_open_q[entry]) begin
        ise_banks[bank_of(ise_set_q[entry])] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < int'(DIR_BANKS); bank++) begin
      rrt_may_wait[bank] = ise_banks[bank] || (ise_take && bank_of(ise_set) == BankW'(bank));
    end
  end

  assign ise_may_wait = rrt_banks[bank_of(ise_set)];

  // Note the accesses answered in this cycle
  always_comb begin
    rrt_answered = '0;
    rrt_answered[ordered_slot] = ordered_valid;
    ise_answered = '0;
    ise_answered[ise_head_q] = dir_rsp_valid[DirIsePort];
  end

  // Track the RRT's accesses by reorder slot until the RRT has their answer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rrt_open_q <= '0;
    end else begin
      rrt_open_q <= (rrt_open_q & ~rrt_answered) | (Slots'(rrt_take) << order_slot);
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < int'(Slots); slot++) begin
      rrt_wait_q[slot] <= rrt_wait_q[slot] & ~ise_answered;
    end
    if (rrt_new_q) begin
      rrt_wait_q[rrt_new_slot_q] <= rrt_wait_new & ~ise_answered;
    end
    if (rrt_take) begin
      rrt_set_q[order_slot] <= rrt_set;
    end
  end

  // Track the ISE's accesses in order until the directory answers them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ise_open_q  <= '0;
      ise_head_q  <= '0;
      ise_tail_q  <= '0;
      ise_send_q  <= '0;
      ise_count_q <= '0;
    end else begin
      ise_open_q  <= (ise_open_q & ~ise_answered) | (IseTrack'(ise_take) << ise_tail_q);
      ise_count_q <= ise_count_q + (IseTrackW + 1)'(ise_take) -
          (IseTrackW + 1)'(dir_rsp_valid[DirIsePort]);
      if (ise_take) begin
        ise_tail_q <= ise_tail_q + 1'b1;
      end
      if (dir_rsp_valid[DirIsePort]) begin
        ise_head_q <= ise_head_q + 1'b1;
      end
      if (dir_req_valid[DirIsePort] && dir_req_ready[DirIsePort]) begin
        ise_send_q <= ise_send_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < int'(IseTrack); entry++) begin
      ise_wait_q[entry] <= ise_wait_q[entry] & ~rrt_answered;
    end
    if (ise_new_q) begin
      ise_wait_q[ise_new_entry_q] <= ise_wait_new & ~rrt_answered;
    end
    if (ise_take) begin
      ise_set_q[ise_tail_q] <= ise_set;
    end
  end

  // ---------------------------------------------------------------------
  // RRT bank queues
  // ---------------------------------------------------------------------

  // The RRT reaches each bank through a directory port of its own, so an
  // access held in one bank for a row hazard or a row write never stops the
  // RRT's accesses to the other banks. A two-entry queue per bank in front
  // of the port's own queue lets the tracker keep issuing while one bank is
  // held. Its ready is the same for every bank, because the tracker picks
  // the line in the same cycle.
  logic     [    BankW-1:0] rrt_bank;
  logic     [DIR_BANKS-1:0] queue_in_ready;
  logic                     order_room;
  request_t                 rrt_request;

  if (DIR_BANKS > 1) begin : g_bank_select
    assign rrt_bank = req_line[RrtPort][BankW-1:0];
  end else begin : g_single_bank
    assign rrt_bank = '0;
  end

  // Gate the readies with the port copy of the reset, which drives nothing
  // else, so that they do not wait for the buffer tree of the unit's reset
  assign req_ready[RrtPort] = (&queue_in_ready) && order_room && sweep_done && port_rst_n;
  assign rrt_take = req_valid[RrtPort] && req_ready[RrtPort];

  // The bank answers carry the reorder slot in place of the RRT's id
  assign rrt_request.op    = req_op[RrtPort];
  assign rrt_request.line  = req_line[RrtPort];
  assign rrt_request.state = req_state[RrtPort];
  assign rrt_request.id    = TXN_W'(order_slot);

  for (genvar bank = 0; bank < DIR_BANKS; bank++) begin : g_queue
    logic           take;
    logic           pass;
    logic           queue_push;
    logic           queue_valid;
    logic           queue_wait;
    request_t       queue_head;
    request_t       sent;
    // The occupancy is not needed beside its ready
    /* verilator lint_off UNUSEDSIGNAL */
    logic     [1:0] queue_count;
    /* verilator lint_on UNUSEDSIGNAL */

    assign take       = rrt_take && rrt_bank == BankW'(bank);
    assign pass       = take && !rrt_may_wait[bank];
    assign queue_wait = rrt_slot_waits[queue_head.id[SlotW-1:0]];

    // Send straight to the port while the queue is empty, nothing older
    // waits on the set and the port takes it
    assign queue_push = take && (queue_valid || !pass || !dir_req_ready[bank]);

    bnc_fifo #(
        .WIDTH($bits(request_t)),
        .DEPTH(2)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (queue_push),
        .in_ready (queue_in_ready[bank]),
        .in_data  (rrt_request),
        .out_valid(queue_valid),
        .out_ready(dir_req_ready[bank] && !queue_wait),
        .out_data (queue_head),
        .count    (queue_count)
    );

    assign sent                = queue_valid ? queue_head : rrt_request;
    assign dir_req_valid[bank] = queue_valid ? !queue_wait : pass;
    assign dir_req_op[bank]    = sent.op;
    assign dir_req_line[bank]  = sent.line;
    assign dir_req_state[bank] = sent.state;
    assign dir_req_id[bank]    = sent.id;
  end

  // ---------------------------------------------------------------------
  // ISE queue
  // ---------------------------------------------------------------------

  // The ISE keeps a single in-order port. Its accesses pass straight to the
  // directory unless one waits on the RRT, and then queue behind it here.
  logic     ise_room;
  logic     ise_queue_ready;
  logic     ise_queue_valid;
  logic     ise_queue_wait;
  logic     ise_pass;
  logic     ise_push;
  request_t ise_request;
  request_t ise_head;
  request_t ise_sent;
  // The occupancy is not needed beside its ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [1:0] ise_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ise_room           = ise_count_q != (IseTrackW + 1)'(IseTrack);
  assign req_ready[IsePort] = ise_queue_ready && ise_room && sweep_done && port_rst_n;
  assign ise_take           = req_valid[IsePort] && req_ready[IsePort];

  assign ise_request.op    = req_op[IsePort];
  assign ise_request.line  = req_line[IsePort];
  assign ise_request.state = req_state[IsePort];
  assign ise_request.id    = req_id[IsePort];

  assign ise_pass       = ise_take && !ise_may_wait;
  assign ise_queue_wait = (ise_new_q && ise_send_q == ise_new_entry_q) ?
      |ise_wait_new : |ise_wait_q[ise_send_q];
  assign ise_push       = ise_take && (ise_queue_valid || !ise_pass || !dir_req_ready[DirIsePort]);

  bnc_fifo #(
      .WIDTH($bits(request_t)),
      .DEPTH(2)
  ) u_ise_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ise_push),
      .in_ready (ise_queue_ready),
      .in_data  (ise_request),
      .out_valid(ise_queue_valid),
      .out_ready(dir_req_ready[DirIsePort] && !ise_queue_wait),
      .out_data (ise_head),
      .count    (ise_queue_count)
  );

  assign ise_sent                  = ise_queue_valid ? ise_head : ise_request;
  assign dir_req_valid[DirIsePort] = ise_queue_valid ? !ise_queue_wait : ise_pass;
  assign dir_req_op[DirIsePort]    = ise_sent.op;
  assign dir_req_line[DirIsePort]  = ise_sent.line;
  assign dir_req_state[DirIsePort] = ise_sent.state;
  assign dir_req_id[DirIsePort]    = ise_sent.id;

  // ---------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------

  // Each port marks with its own bit: the RRT's busy mark, held in the bit
  // of the line's bank port, and the ISE's snoop-pending mark. Both keep a
  // way from being a victim. An RRT update also clears the busy mark, so a
  // released line costs the RRT one operation.
  bnc_dir #(
      .SETS          (RLD_SETS),
      .BANKS         (DIR_BANKS),
      .PORTS         (DirPorts),
      .STATE_W       (StateW),
      .KIND_W        (0),
      .MARKS_IN_RAM  (1'b1),
      .MARK_ENTRIES  (1),
      .UPDATE_UNMARKS(RrtMarks)
  ) u_dir (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_valid       (dir_req_valid),
      .req_ready       (dir_req_ready),
      .req_op          (dir_req_op),
      .req_line        (dir_req_line),
      .req_state       (dir_req_state),
      .req_id          (dir_req_id),
      .req_apply       ('0),
      .rsp_valid       (dir_rsp_valid),
      .rsp_id          (dir_rsp_id),
      .rsp_hit         (dir_rsp_hit),
      .rsp_unknown     (dir_rsp_unknown),
      .rsp_way         (dir_rsp_way),
      .rsp_state       (dir_rsp_state),
      .rsp_marks       (dir_rsp_marks),
      .rsp_victim_valid(dir_rsp_victim_valid),
      .rsp_victim_line (dir_rsp_victim_line),
      .rsp_victim_state(dir_rsp_victim_state),
      .rsp_full        (dir_rsp_full),
      .rsp_applied     (rsp_applied),
      .cancel_valid    (1'b0),
      .cancel_entry    ('0),
      .clear_mask      ('0),
      .inject          (cfg.inject_rld),
      .inject_double   (cfg.inject_double),
      .injected        (cfg.rld_injected),
      .sweep_done      (sweep_done),
      .evicted         (evicted),
      .err_valid       (err.err_valid),
      .err_class       (err.err_class),
      .err_addr        (err.err_addr),
      .err_detail      (err.err_detail)
  );

  assign cfg.rld_sweep_done = sweep_done;

  // ---------------------------------------------------------------------
  // RRT answers in request order
  // ---------------------------------------------------------------------

  logic    [DIR_BANKS-1:0]            answer_valid;
  logic    [DIR_BANKS-1:0][SlotW-1:0] answer_slot;
  answer_t [DIR_BANKS-1:0]            answer;
  answer_t                            ordered;
  logic    [    TXN_W-1:0]            ordered_id;

  for (genvar bank = 0; bank < DIR_BANKS; bank++) begin : g_answer
    assign answer_valid[bank]        = dir_rsp_valid[bank];
    assign answer_slot[bank]         = dir_rsp_id[bank][SlotW-1:0];
    assign answer[bank].hit          = dir_rsp_hit[bank];
    assign answer[bank].unknown      = dir_rsp_unknown[bank];
    assign answer[bank].way          = dir_rsp_way[bank];
    assign answer[bank].state        = dir_rsp_state[bank];
    assign answer[bank].marked       = dir_rsp_marks[bank][DirIsePort];
    assign answer[bank].victim_valid = dir_rsp_victim_valid[bank];
    assign answer[bank].victim_line  = dir_rsp_victim_line[bank];
    assign answer[bank].victim_state = dir_rsp_victim_state[bank];
    assign answer[bank].full         = dir_rsp_full[bank];
  end

  bnc_rld_order #(
      .SOURCES(DIR_BANKS),
      .SLOTS  (Slots),
      .TAG_W  (TXN_W),
      .DATA_W ($bits(answer_t))
  ) u_order (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue       (rrt_take),
      .issue_tag   (req_id[RrtPort]),
      .issue_slot  (order_slot),
      .room        (order_room),
      .answer_valid(answer_valid),
      .answer_slot (answer_slot),
      .answer_data (answer),
      .out_valid   (ordered_valid),
      .out_slot    (ordered_slot),
      .out_tag     (ordered_id),
      .out_data    (ordered)
  );

  assign rsp_valid[RrtPort]        = ordered_valid;
  assign rsp_id[RrtPort]           = ordered_id;
  assign rsp_hit[RrtPort]          = ordered.hit;
  assign rsp_unknown[RrtPort]      = ordered.unknown;
  assign rsp_way[RrtPort]          = ordered.way;
  assign rsp_state[RrtPort]        = ordered.state;
  assign rsp_marked[RrtPort]       = ordered.marked;
  assign rsp_victim_valid[RrtPort] = ordered.victim_valid;
  assign rsp_victim_line[RrtPort]  = ordered.victim_line;
  assign rsp_victim_state[RrtPort] = ordered.victim_state;
  assign rsp_full[RrtPort]         = ordered.full;

  assign rsp_valid[IsePort]        = dir_rsp_valid[DirIsePort];
  assign rsp_id[IsePort]           = dir_rsp_id[DirIsePort];
  assign rsp_hit[IsePort]          = dir_rsp_hit[DirIsePort];
  assign rsp_unknown[IsePort]      = dir_rsp_unknown[DirIsePort];
  assign rsp_way[IsePort]          = dir_rsp_way[DirIsePort];
  assign rsp_state[IsePort]        = dir_rsp_state[DirIsePort];
  assign rsp_marked[IsePort]       = dir_rsp_marks[DirIsePort][DirIsePort];
  assign rsp_victim_valid[IsePort] = dir_rsp_victim_valid[DirIsePort];
  assign rsp_victim_line[IsePort]  = dir_rsp_victim_line[DirIsePort];
  assign rsp_victim_state[IsePort] = dir_rsp_victim_state[DirIsePort];
  assign rsp_full[IsePort]         = dir_rsp_full[DirIsePort];

  // Drive the RRT port
  assign rrt.req_ready             = req_ready[RrtPort];
  assign rrt.rsp_valid             = rsp_valid[RrtPort];
  assign rrt.rsp_id                = rsp_id[RrtPort];
  assign rrt.rsp_hit               = rsp_hit[RrtPort];
  assign rrt.rsp_unknown           = rsp_unknown[RrtPort];
  assign rrt.rsp_way               = rsp_way[RrtPort];
  assign rrt.rsp_state             = rsp_state[RrtPort];
  assign rrt.rsp_marked            = rsp_marked[RrtPort];
  assign rrt.rsp_victim_valid      = rsp_victim_valid[RrtPort];
  assign rrt.rsp_victim_line       = rsp_victim_line[RrtPort];
  assign rrt.rsp_victim_state      = rsp_victim_state[RrtPort];
  assign rrt.rsp_full              = rsp_full[RrtPort];

  // Drive the ISE port
  assign ise.req_ready             = req_ready[IsePort];
  assign ise.rsp_valid             = rsp_valid[IsePort];
  assign ise.rsp_id                = rsp_id[IsePort];
  assign ise.rsp_hit               = rsp_hit[IsePort];
  assign ise.rsp_unknown           = rsp_unknown[IsePort];
  assign ise.rsp_way               = rsp_way[IsePort];
  assign ise.rsp_state             = rsp_state[IsePort];
  assign ise.rsp_marked            = rsp_marked[IsePort];
  assign ise.rsp_victim_valid      = rsp_victim_valid[IsePort];
  assign ise.rsp_victim_line       = rsp_victim_line[IsePort];
  assign ise.rsp_victim_state      = rsp_victim_state[IsePort];
  assign ise.rsp_full              = rsp_full[IsePort];

  assign err.event_pulse           = '0;

endmodule
