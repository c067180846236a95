// Banked directory

module bnc_dir
  import bnc_pkg::*;
#(
    parameter int unsigned SETS = 8192,
    parameter int unsigned BANKS = 4,
    parameter int unsigned PORTS = 1,
    parameter int unsigned STATE_W = 2,
    parameter int unsigned KIND_W = 0,
    parameter bit MARKS_IN_RAM = 1'b1,
    parameter int unsigned MARK_ENTRIES = 64,
    parameter logic [PORTS-1:0] UPDATE_UNMARKS = '1,
    parameter bit ONE_PASS = 1'b0,
    localparam int unsigned MarkIdW = (MARK_ENTRIES > 1) ? $clog2(MARK_ENTRIES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Requests
    input  logic       [PORTS-1:0]              req_valid,
    output logic       [PORTS-1:0]              req_ready,
    input  dir_op_e    [PORTS-1:0]              req_op,
    input  line_addr_t [PORTS-1:0]              req_line,
    input  logic       [PORTS-1:0][STATE_W-1:0] req_state,
    input  logic       [PORTS-1:0][  TXN_W-1:0] req_id,
    input  exd_apply_e [PORTS-1:0]              req_apply,

    // Responses
    output logic       [PORTS-1:0]                rsp_valid,
    output logic       [PORTS-1:0][    TXN_W-1:0] rsp_id,
    output logic       [PORTS-1:0]                rsp_hit,
    output logic       [PORTS-1:0]                rsp_unknown,
    output logic       [PORTS-1:0][DIR_WAY_W-1:0] rsp_way,
    output logic       [PORTS-1:0][  STATE_W-1:0] rsp_state,
    output logic       [PORTS-1:0][    PORTS-1:0] rsp_marks,
    output logic       [PORTS-1:0]                rsp_victim_valid,
    output line_addr_t [PORTS-1:0]                rsp_victim_line,
    output logic       [PORTS-1:0][  STATE_W-1:0] rsp_victim_state,
    output logic       [PORTS-1:0]                rsp_full,
    output logic       [PORTS-1:0]                rsp_applied,

    // Cancel of a lookup already sent, and marks cleared by entry
    input logic                    cancel_valid,
    input logic [     MarkIdW-1:0] cancel_entry,
    input logic [MARK_ENTRIES-1:0] clear_mask,

    // Error injection and status
    input  logic inject,
    input  logic inject_double,
    output logic injected,
    output logic sweep_done,
    output logic evicted,

    // Error log
    output logic                        err_valid,
    output err_class_e                  err_class,
    output pa_t                         err_addr,
    output logic       [APB_DATA_W-1:0] err_detail
);

  localparam int unsigned SetW = $clog2(SETS);
  localparam int unsigned BankW = (BANKS > 1) ? $clog2(BANKS) : 0;
  localparam int unsigned BankIndexW = (BANKS > 1) ? BankW : 1;
  localparam int unsigned Rows = SETS / BANKS;
  localparam int unsigned RowW = SetW - BankW;
  localparam int unsigned TagW = LINE_ADDR_W - SetW;
  localparam int unsigned PortW = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam int unsigned ErrDepth = 8;
  localparam int unsigned DetailSetW = APB_DATA_W - DIR_WAYS;

  typedef struct packed {
    dir_op_e            op;
    line_addr_t         line;
    logic [STATE_W-1:0] state;
    logic [TXN_W-1:0]   id;
    exd_apply_e         apply;
  } request_t;

  // ---------------------------------------------------------------------
  // Port queues
  // ---------------------------------------------------------------------

  logic     [PORTS-1:0]                 queue_ready;
  logic     [PORTS-1:0]                 head_valid;
  logic     [PORTS-1:0]                 head_ready;
  request_t [PORTS-1:0]                 head;
  dir_op_e  [PORTS-1:0]                 head_op;
  logic     [PORTS-1:0][      TagW-1:0] head_tag;
  logic     [PORTS-1:0][      RowW-1:0] head_row;
  logic     [PORTS-1:0][   STATE_W-1:0] head_state;
  logic     [PORTS-1:0][     TXN_W-1:0] head_id;
  exd_apply_e [PORTS-1:0]               head_apply;
  logic     [PORTS-1:0][BankIndexW-1:0] head_bank;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    request_t request;
    // The queue occupancy is not needed beside its ready
    /* verilator lint_off UNUSEDSIGNAL */
    logic [1:0] count;
    /* verilator lint_on UNUSEDSIGNAL */

    assign request.op    = req_op[port];
    assign request.line  = req_line[port];
    assign request.state = req_state[port];
    assign request.id    = req_id[port];
    assign request.apply = req_apply[port];

    // Accept nothing in reset or until every bank has been cleared. The
    // reset term is needed because the flops clear only at the next edge.
    assign req_ready[port] = queue_ready[port] && sweep_done && rst_n;

    bnc_fifo #(
        .WIDTH($bits(request_t)),
        .DEPTH(2)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (req_valid[port] && req_ready[port]),
        .in_ready (queue_ready[port]),
        .in_data  (request),
        .out_valid(head_valid[port]),
        .out_ready(head_ready[port]),
        .out_data (head[port]),
        .count    (count)
    );

    // Split the line into tag, row and bank
    assign head_op[port]    = head[port].op;
    assign head_tag[port]   = head[port].line[LINE_ADDR_W-1:SetW];
    assign head_row[port]   = head[port].line[SetW-1:BankW];
    assign head_state[port] = head[port].state;
    assign head_id[port]    = head[port].id;
    assign head_apply[port] = head[port].apply;

    if (BANKS > 1) begin : g_bank_select
      assign head_bank[port] = head[port].line[BankW-1:0];
    end else begin : g_single_bank
      assign head_bank[port] = '0;
    end
  end

  // ---------------------------------------------------------------------
  // Cancel strobe
  // ---------------------------------------------------------------------

  // Register the strobe and the clear mask once and send them to every bank
  logic                    cancel_valid_q;
  logic [     MarkIdW-1:0] cancel_entry_q;
  logic [MARK_ENTRIES-1:0] clear_mask_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cancel_valid_q <= 1'b0;
      clear_mask_q   <= '0;
    end else begin
      cancel_valid_q <= cancel_valid;
      clear_mask_q   <= clear_mask;
    end
  end

  always_ff @(posedge clk) begin
    cancel_entry_q <= cancel_entry;
  end

  // ---------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------

  logic       [BANKS-1:0][    PORTS-1:0] bank_head_valid;
  logic       [BANKS-1:0][    PORTS-1:0] bank_grant;
  logic       [BANKS-1:0]                bank_rsp_valid;
  logic       [BANKS-1:0][    PortW-1:0] bank_rsp_port;
  logic       [BANKS-1:0][    TXN_W-1:0] bank_rsp_id;
  logic       [BANKS-1:0]                bank_rsp_hit;
  logic       [BANKS-1:0]                bank_rsp_unknown;
  logic       [BANKS-1:0][DIR_WAY_W-1:0] bank_rsp_way;
  logic       [BANKS-1:0][  STATE_W-1:0] bank_rsp_state;
  logic       [BANKS-1:0][    PORTS-1:0] bank_rsp_marks;
  logic       [BANKS-1:0]                bank_rsp_victim_valid;
  line_addr_t [BANKS-1:0]                bank_rsp_victim_line;
  logic       [BANKS-1:0][  STATE_W-1:0] bank_rsp_victim_state;
  logic       [BANKS-1:0]                bank_rsp_full;
  logic       [BANKS-1:0]                bank_rsp_applied;
  logic       [BANKS-1:0]                bank_err_valid;
  logic       [BANKS-1:0]                bank_err_ready;
  logic       [BANKS-1:0][     SetW-1:0] bank_err_set;
  logic       [BANKS-1:0][ DIR_WAYS-1:0] bank_err_ce_mask;
  logic       [BANKS-1:0][ DIR_WAYS-1:0] bank_err_ue_mask;
  logic       [BANKS-1:0][     TagW-1:0] bank_err_ce_tag;
  logic       [BANKS-1:0]                bank_write_pending;
  logic       [BANKS-1:0]                bank_inject_single;
  logic       [BANKS-1:0]                bank_inject_double;
  logic       [BANKS-1:0]                bank_sweep_done;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    for (genvar port = 0; port < PORTS; port++) begin : g_head
      assign bank_head_valid[bank][port] = head_valid[port] && head_bank[port] == BankIndexW'(bank);
    end

    bnc_dir_bank #(
        .ROWS        (Rows),
        .SET_W       (SetW),
        .BANK_W      (BankW),
        .BANK_INDEX  (bank),
        .PORTS       (PORTS),
        .STATE_W     (STATE_W),
        .KIND_W      (KIND_W),
        .MARKS_IN_RAM(MARKS_IN_RAM),
        .MARK_ENTRIES(MARK_ENTRIES),
        .UPDATE_UNMARKS(UPDATE_UNMARKS),
        .ONE_PASS    (ONE_PASS),
        .ERR_DEPTH   (ErrDepth)
    ) u_bank (
        .clk             (clk),
        .rst_n           (rst_n),
        .enable          (sweep_done),
        .head_valid      (bank_head_valid[bank]),
        .head_op         (head_op),
        .head_tag        (head_tag),
        .head_row        (head_row),
        .head_state      (head_state),
        .head_id         (head_id),
        .head_apply      (head_apply),
        .grant           (bank_grant[bank]),
        .cancel_valid    (cancel_valid_q),
        .cancel_entry    (cancel_entry_q),
        .clear_mask      (clear_mask_q),
        .rsp_valid       (bank_rsp_valid[bank]),
        .rsp_port        (bank_rsp_port[bank]),
        .rsp_id          (bank_rsp_id[bank]),
        .rsp_hit         (bank_rsp_hit[bank]),
        .rsp_unknown     (bank_rsp_unknown[bank]),
        .rsp_way         (bank_rsp_way[bank]),
        .rsp_state       (bank_rsp_state[bank]),
        .rsp_marks       (bank_rsp_marks[bank]),
        .rsp_victim_valid(bank_rsp_victim_valid[bank]),
        .rsp_victim_line (bank_rsp_victim_line[bank]),
        .rsp_victim_state(bank_rsp_victim_state[bank]),
        .rsp_full        (bank_rsp_full[bank]),
        .rsp_applied     (bank_rsp_applied[bank]),
        .err_valid       (bank_err_valid[bank]),
        .err_ready       (bank_err_ready[bank]),
        .err_set         (bank_err_set[bank]),
        .err_ce_mask     (bank_err_ce_mask[bank]),
        .err_ue_mask     (bank_err_ue_mask[bank]),
        .err_ce_tag      (bank_err_ce_tag[bank]),
        .write_pending   (bank_write_pending[bank]),
        .inject_single   (bank_inject_single[bank]),
        .inject_double   (bank_inject_double[bank]),
        .sweep_done      (bank_sweep_done[bank])
    );
  end

  assign sweep_done = &bank_sweep_done;

  // Pop each head that a bank took
  always_comb begin
    head_ready = '0;
    for (int bank = 0; bank < int'(BANKS); bank++) begin
      head_ready = head_ready | bank_grant[bank];
    end
  end

  // ---------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------

  // Every bank answers a fixed time after its grant and a port issues at
  // most once a cycle, so at most one bank answers a port in any cycle.
  always_comb begin
    rsp_valid        = '0;
    rsp_id           = '0;
    rsp_hit          = '0;
    rsp_unknown      = '0;
    rsp_way          = '0;
    rsp_state        = '0;
    rsp_marks        = '0;
    rsp_victim_valid = '0;
    rsp_victim_line  = '0;
    rsp_victim_state = '0;
    rsp_full         = '0;
    rsp_applied      = '0;
    evicted          = 1'b0;
    for (int bank = 0; bank < int'(BANKS); bank++) begin
      for (int port = 0; port < int'(PORTS); port++) begin
        if (bank_rsp_valid[bank] && bank_rsp_port[bank] == PortW'(port)) begin
          rsp_valid[port]        = 1'b1;
          rsp_id[port]           = rsp_id[port] | bank_rsp_id[bank];
          rsp_hit[port]          = rsp_hit[port] | bank_rsp_hit[bank];
          rsp_unknown[port]      = rsp_unknown[port] | bank_rsp_unknown[bank];
          rsp_way[port]          = rsp_way[port] | bank_rsp_way[bank];
          rsp_state[port]        = rsp_state[port] | bank_rsp_state[bank];
          rsp_marks[port]        = rsp_marks[port] | bank_rsp_marks[bank];
          rsp_victim_valid[port] = rsp_victim_valid[port] | bank_rsp_victim_valid[bank];
          rsp_victim_line[port]  = rsp_victim_line[port] | bank_rsp_victim_line[bank];
          rsp_victim_state[port] = rsp_victim_state[port] | bank_rsp_victim_state[bank];
          rsp_full[port]         = rsp_full[port] | bank_rsp_full[bank];
          rsp_applied[port]      = rsp_applied[port] | bank_rsp_applied[bank];
        end
      end
      evicted = evicted || (bank_rsp_valid[bank] && bank_rsp_victim_valid[bank]);
    end
  end

  // ---------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------

  localparam int unsigned ErrBankW = (BANKS > 1) ? $clog2(BANKS) : 1;

  // The report source is taken by index
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [     BANKS-1:0] err_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [  ErrBankW-1:0] err_grant_index;
  logic                        err_hold_q;
  logic       [  ErrBankW-1:0] err_bank_q;
  logic       [  ErrBankW-1:0] err_select;
  logic                        err_have;
  logic                        err_both;
  logic                        err_emit_ce;
  logic                        err_valid_q;
  err_class_e                  err_class_q;
  pa_t                         err_addr_q;
  logic       [APB_DATA_W-1:0] err_detail_q;
  line_addr_t                  err_line;

  bnc_rr_arb #(
      .N(BANKS)
  ) u_err_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (bank_err_valid),
      .accept     (!err_hold_q && |bank_err_valid),
      .grant      (err_grant),
      .grant_index(err_grant_index)
  );

  // Report the correctable ways first, then the uncorrectable ones
  assign err_select  = err_hold_q ? err_bank_q : err_grant_index;
  assign err_have    = err_hold_q || |bank_err_valid;
  assign err_both    = |bank_err_ce_mask[err_select] && |bank_err_ue_mask[err_select];
  assign err_emit_ce = !err_hold_q && |bank_err_ce_mask[err_select];

  always_comb begin
    bank_err_ready = '0;
    bank_err_ready[err_select] = err_have && (err_hold_q || !err_both);
  end

  // Correctable errors name the corrected line, uncorrectable ones only the set
  always_comb begin
    err_line = '0;
    err_line[SetW-1:0] = bank_err_set[err_select];
    if (err_emit_ce) begin
      err_line[LINE_ADDR_W-1:SetW] = bank_err_ce_tag[err_select];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_hold_q  <= 1'b0;
      err_valid_q <= 1'b0;
    end else begin
      err_hold_q  <= err_have && !err_hold_q && err_both;
      err_valid_q <= err_have;
    end
  end

  always_ff @(posedge clk) begin
    if (!err_hold_q) begin
      err_bank_q <= err_grant_index;
    end
    if (err_have) begin
      err_class_q <= err_emit_ce ? ERR_DIR_CE : ERR_DIR_UE;
      err_addr_q <= pa_of(err_line);
      err_detail_q <= {
        err_emit_ce ? bank_err_ce_mask[err_select] : bank_err_ue_mask[err_select],
        DetailSetW'(bank_err_set[err_select])
      };
    end
  end

  assign err_valid  = err_valid_q;
  assign err_class  = err_class_q;
  assign err_addr   = err_addr_q;
  assign err_detail = err_detail_q;

  // ---------------------------------------------------------------------
  // Error injection
  // ---------------------------------------------------------------------

  logic             inject_prev_q;
  logic             armed_q;
  logic             double_q;
  logic             injected_q;
  logic [BANKS-1:0] inject_onehot;
  logic             inject_found;

  // Take the lowest bank with a row write this cycle
  assign inject_onehot = bank_write_pending & (~bank_write_pending + 1'b1);
  assign inject_found = |bank_write_pending;

  assign bank_inject_single = (armed_q && !double_q) ? inject_onehot : '0;
  assign bank_inject_double = (armed_q && double_q) ? inject_onehot : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_prev_q <= 1'b0;
      armed_q       <= 1'b0;
      double_q      <= 1'b0;
      injected_q    <= 1'b0;
    end else begin
      inject_prev_q <= inject;
      injected_q    <= armed_q && inject_found;
      if (inject && !inject_prev_q && !armed_q) begin
        armed_q  <= 1'b1;
        double_q <= inject_double;
      end else if (armed_q && inject_found) begin
        armed_q <= 1'b0;
      end
    end
  end

  assign injected = injected_q;

endmodule
