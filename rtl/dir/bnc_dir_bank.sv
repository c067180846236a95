// Directory bank pipeline

module bnc_dir_bank
  import bnc_pkg::*;
#(
    parameter int unsigned ROWS = 2048,
    parameter int unsigned SET_W = 13,
    parameter int unsigned BANK_W = 2,
    parameter int unsigned BANK_INDEX = 0,
    parameter int unsigned PORTS = 1,
    parameter int unsigned STATE_W = 2,
    parameter int unsigned KIND_W = 0,
    parameter bit MARKS_IN_RAM = 1'b1,
    parameter int unsigned MARK_ENTRIES = 64,
    parameter logic [PORTS-1:0] UPDATE_UNMARKS = '1,
    parameter bit ONE_PASS = 1'b0,
    parameter int unsigned ERR_DEPTH = 8,
    localparam int unsigned TagW = LINE_ADDR_W - SET_W,
    localparam int unsigned RowW = $clog2(ROWS),
    localparam int unsigned PortW = (PORTS > 1) ? $clog2(PORTS) : 1,
    localparam int unsigned MarkIdW = (MARK_ENTRIES > 1) ? $clog2(MARK_ENTRIES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Port heads addressed to this bank
    input  logic                             enable,
    input  logic    [PORTS-1:0]              head_valid,
    input  dir_op_e [PORTS-1:0]              head_op,
    input  logic    [PORTS-1:0][   TagW-1:0] head_tag,
    input  logic    [PORTS-1:0][   RowW-1:0] head_row,
    input  logic    [PORTS-1:0][STATE_W-1:0] head_state,
    input  logic    [PORTS-1:0][  TXN_W-1:0] head_id,
    input  exd_apply_e [PORTS-1:0]           head_apply,
    output logic    [PORTS-1:0]              grant,

    // Cancel of a lookup, and marks cleared, by entry
    input logic                    cancel_valid,
    input logic [     MarkIdW-1:0] cancel_entry,
    input logic [MARK_ENTRIES-1:0] clear_mask,

    // Response
    output logic                       rsp_valid,
    output logic       [    PortW-1:0] rsp_port,
    output logic       [    TXN_W-1:0] rsp_id,
    output logic                       rsp_hit,
    output logic                       rsp_unknown,
    output logic       [DIR_WAY_W-1:0] rsp_way,
    output logic       [  STATE_W-1:0] rsp_state,
    output logic       [    PORTS-1:0] rsp_marks,
    output logic                       rsp_victim_valid,
    output line_addr_t                 rsp_victim_line,
    output logic       [  STATE_W-1:0] rsp_victim_state,
    output logic                       rsp_full,
    output logic                       rsp_applied,

    // Error reports
    output logic                err_valid,
    input  logic                err_ready,
    output logic [   SET_W-1:0] err_set,
    output logic [DIR_WAYS-1:0] err_ce_mask,
    output logic [DIR_WAYS-1:0] err_ue_mask,
    output logic [    TagW-1:0] err_ce_tag,

    // Error injection on the next row write
    output logic write_pending,
    input  logic inject_single,
    input  logic inject_double,

    output logic sweep_done
);

  localparam int unsigned ValidBitW = (KIND_W == 0) ? 1 : 0;
  localparam int unsigned RamMarkW = MARKS_IN_RAM ? PORTS : 0;
  localparam int unsigned DataW = TagW + STATE_W + ValidBitW + RamMarkW;
  localparam int unsigned CodeW = DataW + DIR_ECC_W;
  localparam int unsigned RowDataW = DIR_WAYS * CodeW;
  localparam int unsigned ErrCountW = $clog2(ERR_DEPTH + 1);
  localparam int unsigned MarkCountW = $clog2(MARK_ENTRIES + 1);

  typedef struct packed {
    logic               valid;
    logic [TagW-1:0]    tag;
    logic [STATE_W-1:0] state;
    logic [PORTS-1:0]   marks;
  } way_t;

  typedef struct packed {
    logic [PortW-1:0]   port;
    dir_op_e            op;
    logic [TagW-1:0]    tag;
    logic [RowW-1:0]    row;
    logic [STATE_W-1:0] state;
    logic [TXN_W-1:0]   id;
    exd_apply_e         apply;
  } access_t;

  if (!MARKS_IN_RAM && PORTS != 1) begin : g_config_error
    $error("bnc_dir_bank: a mark table serves one port only");
  end

  // Stage registers
  logic                   rd_valid_q;
  access_t                rd_q;
  logic                   ro_valid_q;
  access_t                ro_q;
  // Mark registers and table updates are read only with the mark table
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [DIR_WAYS-1:0] ro_marks_q;
  logic                   ecc_valid_q;
  access_t                ecc_q;
  logic    [RowDataW-1:0] ecc_raw_q;
  logic    [DIR_WAYS-1:0] ecc_marks_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   cmp_valid_q;
  access_t                cmp_q;
  way_t    [DIR_WAYS-1:0] cmp_ways_q;
  logic    [DIR_WAYS-1:0] cmp_ce_q;
  logic    [DIR_WAYS-1:0] cmp_ue_q;
  logic                   sweep_active_q;
  logic                   sweep_write_q;
  logic                   sweep_done_q;
  logic    [    RowW-1:0] sweep_row_q;

  bnc_dir_row_if #(
      .TAG_W       (TagW),
      .ROW_W       (RowW),
      .STATE_W     (STATE_W),
      .PORTS       (PORTS),
      .ROW_DATA_W  (RowDataW),
      .MARK_COUNT_W(MarkCountW),
      .ERR_COUNT_W (ErrCountW)
  ) row ();

  // ---------------------------------------------------------------------
  // Arbitration and row hazards
  // ---------------------------------------------------------------------

  logic                port_free;
  logic                err_room;
  logic    [PORTS-1:0] conflict;
  logic    [PORTS-1:0] eligible;
  logic    [PortW-1:0] grant_index;
  logic    [      2:0] err_inflight;
  access_t             granted;

  // Hold a row until its previous access has reached the write stage. The
  // access in WR writes the RAM and the mark table at the end of this cycle,
  // before the next read.
  always_comb begin
    for (int port = 0; port < int'(PORTS); port++) begin
      conflict[port] = (rd_valid_q && rd_q.row == head_row[port]) ||
                       (ro_valid_q && ro_q.row == head_row[port]) ||
                       (ecc_valid_q && ecc_q.row == head_row[port]) ||
                       (cmp_valid_q && cmp_q.row == head_row[port]) ||
                       (row.mod_valid && row.mod_row == head_row[port]);
    end
  end

  // Leave the RAM port to a row write in the next cycle
  assign port_free = !(row.mod_valid && row.mod_write);

  // Keep room for an error report from every access not yet past CMP
  assign err_inflight = 3'(rd_valid_q) + 3'(ro_valid_q) + 3'(ecc_valid_q) + 3'(cmp_valid_q);
  assign err_room = (32'(row.err_count) + 32'(err_inflight)) < ERR_DEPTH;

  assign eligible = head_valid & ~conflict & {PORTS{enable && port_free && err_room}};

  bnc_rr_arb #(
      .N(PORTS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (eligible),
      .accept     (|eligible),
      .grant      (grant),
      .grant_index(grant_index)
  );

  // Select the granted head
  always_comb begin
    granted.port  = grant_index;
    granted.op    = head_op[grant_index];
    granted.tag   = head_tag[grant_index];
    granted.row   = head_row[grant_index];
    granted.state = head_state[grant_index];
    granted.id    = head_id[grant_index];
    granted.apply = head_apply[grant_index];
  end

  // ---------------------------------------------------------------------
  // RAM and busy marks
  // ---------------------------------------------------------------------

  logic                  sweep_next;
  logic                  write_next;
  logic                  read_next;
  logic                  ram_enable_next;
  logic                  ram_write_next;
  logic [      RowW-1:0] ram_addr_next;
  logic [  RowDataW-1:0] ram_wdata;
  logic [  RowDataW-1:0] ram_rdata;
  logic [  DIR_WAYS-1:0] table_marks;
  logic [MarkCountW-1:0] mark_count;

  assign ram_wdata = sweep_write_q ? '0 : row.wr_data;

  // Present the RAM controls a cycle ahead, from the inputs of the RD and WR
  // registers and from the sweep counter. The wrapper registers them next to
  // the macros, because one gate cannot drive the chip enable of every macro
  // in a bank.
  assign sweep_next = rst_n && sweep_active_q;
  assign write_next = rst_n && row.mod_valid && row.mod_write;
  assign read_next = rst_n && |eligible;
  assign ram_write_next = sweep_next || write_next;
  assign ram_enable_next = ram_write_next || read_next;
  assign ram_addr_next = sweep_next ? sweep_row_q : write_next ? row.mod_row : granted.row;

  bnc_sp_ram #(
      .DEPTH           (ROWS),
      .WIDTH           (RowDataW),
      .REGISTER_CONTROL(1'b1)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ram_enable_next),
      .we   (ram_write_next),
      .addr (ram_addr_next),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  if (MARKS_IN_RAM) begin : g_ram_marks
    assign table_marks = '0;
    assign mark_count  = '0;
  end else if (ONE_PASS) begin : g_slot_marks
    // Every entry has a slot, so the table is never full
    assign mark_count = '0;

    bnc_dir_slots #(
        .ROWS   (ROWS),
        .ENTRIES(MARK_ENTRIES)
    ) u_slots (
        .clk        (clk),
        .rst_n      (rst_n),
        .lookup_row (rd_q.row),
        .lookup_mask(table_marks),
        .write_valid(row.wr_valid && row.wr_insert),
        .write_entry(row.wr_id[MarkIdW-1:0]),
        .write_row  (row.wr_row),
        .write_way  (row.wr_insert_way),
        .clear_mask (clear_mask)
    );
  end else begin : g_marks_check
    $error("bnc_dir_bank: marks are kept in the RAM or in the slot table");
  end

  // ---------------------------------------------------------------------
  // Clearing sweep
  // ---------------------------------------------------------------------

  // Count the rows out, then wait for the last row's write, which takes
  // place a cycle after its row is presented
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b1;
      sweep_write_q  <= 1'b0;
      sweep_done_q   <= 1'b0;
      sweep_row_q    <= '0;
    end else begin
      sweep_write_q <= sweep_active_q;
      sweep_done_q  <= sweep_done_q || (sweep_write_q && !sweep_active_q);
      if (sweep_active_q) begin
        sweep_row_q <= sweep_row_q + 1'b1;
        if (sweep_row_q == RowW'(ROWS - 1)) begin
          sweep_active_q <= 1'b0;
        end
      end
    end
  end

  assign sweep_done = sweep_done_q;

  // ---------------------------------------------------------------------
  // RD, RO and ECC stages
  // ---------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_q  <= 1'b0;
      ro_valid_q  <= 1'b0;
      ecc_valid_q <= 1'b0;
      cmp_valid_q <= 1'b0;
    end else begin
      rd_valid_q  <= |eligible;
      ro_valid_q  <= rd_valid_q;
      ecc_valid_q <= ro_valid_q;
      cmp_valid_q <= ecc_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (|eligible) begin
      rd_q <= granted;
    end
    if (rd_valid_q) begin
      ro_q       <= rd_q;
      ro_marks_q <= table_marks;
    end
    if (ro_valid_q) begin
      ecc_q       <= ro_q;
      ecc_raw_q   <= ram_rdata;
      ecc_marks_q <= ro_marks_q;
    end
  end

  // Correct each way on its own
  way_t [DIR_WAYS-1:0] decoded;
  logic [DIR_WAYS-1:0] decoded_ce;
  logic [DIR_WAYS-1:0] decoded_ue;

  for (genvar way = 0; way < DIR_WAYS; way++) begin : g_decode
    logic [    DataW-1:0] data;
    // The syndrome is only needed for diagnosis, which is not kept
    /* verilator lint_off UNUSEDSIGNAL */
    logic [DIR_ECC_W-1:0] syndrome;
    /* verilator lint_on UNUSEDSIGNAL */

    bnc_secded_dec #(
        .DATA_W (DataW),
        .CHECK_W(DIR_ECC_W)
    ) u_dec (
        .code_in     (ecc_raw_q[way*CodeW+:CodeW]),
        .data_out    (data),
        .single_error(decoded_ce[way]),
        .double_error(decoded_ue[way]),
        .syndrome    (syndrome)
    );

    assign decoded[way].tag   = data[TagW-1:0];
    assign decoded[way].state = data[TagW+:STATE_W];

    if (KIND_W == 0) begin : g_valid_bit
      assign decoded[way].valid = data[TagW+STATE_W];
    end else begin : g_valid_kind
      assign decoded[way].valid = |data[TagW+STATE_W-1-:KIND_W];
    end

    if (MARKS_IN_RAM) begin : g_marks_ram
      assign decoded[way].marks = data[TagW+STATE_W+ValidBitW+:PORTS];
    end else begin : g_marks_table
      assign decoded[way].marks = ecc_marks_q[way];
    end
  end

  // ---------------------------------------------------------------------
  // Cancel bits
  // ---------------------------------------------------------------------

  // The strobe reaches the bank three cycles after its lookup was queued,
  // and the lookup needs four cycles to reach ECC, so the bit is always set
  // by the time ECC reads it. Every bank sets the bit, but only the line's
  // bank sees the lookup, so the entry's bit of the clear mask clears it in
  // the others before the entry can send its next lookup.
  localparam int unsigned CancelW = 1 << MarkIdW;

  logic [CancelW-1:0] cancel_q;
  logic                    ecc_lookup;
  logic                    cmp_lookup;
  logic                    cmp_cancel_q;

  assign ecc_lookup = ecc_q.op inside {DIR_ALLOCATE, DIR_MARK, DIR_APPLY} &&
                      32'(ecc_q.id) < MARK_ENTRIES;
  assign cmp_lookup = cmp_q.op inside {DIR_ALLOCATE, DIR_MARK, DIR_APPLY} &&
                      32'(cmp_q.id) < MARK_ENTRIES;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cancel_q <= '0;
    end else begin
      cancel_q <= cancel_q & ~CancelW'(clear_mask);
      if (cmp_valid_q && cmp_lookup) begin
        cancel_q[cmp_q.id[MarkIdW-1:0]] <= 1'b0;
      end
      if (cancel_valid) begin
        cancel_q[cancel_entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmp_cancel_q <= 1'b0;
    end else if (ecc_valid_q) begin
      cmp_cancel_q <= ecc_lookup && cancel_q[ecc_q.id[MarkIdW-1:0]];
    end
  end

  always_ff @(posedge clk) begin
    if (ecc_valid_q) begin
      cmp_q      <= ecc_q;
      cmp_ways_q <= decoded;
      cmp_ce_q   <= decoded_ce;
      cmp_ue_q   <= decoded_ue;
    end
  end

  assign row.cmp_valid  = cmp_valid_q;
  assign row.cmp_port   = cmp_q.port;
  assign row.cmp_op     = cmp_q.op;
  assign row.cmp_tag    = cmp_q.tag;
  assign row.cmp_row    = cmp_q.row;
  assign row.cmp_state  = cmp_q.state;
  assign row.cmp_id     = cmp_q.id;
  assign row.cmp_apply  = cmp_q.apply;
  assign row.cmp_cancel = cmp_cancel_q;
  assign row.cmp_ways   = cmp_ways_q;
  assign row.cmp_ce     = cmp_ce_q;
  assign row.cmp_ue     = cmp_ue_q;
  assign row.mark_count = mark_count;

  // ---------------------------------------------------------------------
  // CMP to WR
  // ---------------------------------------------------------------------

  bnc_dir_update #(
      .ROWS        (ROWS),
      .SET_W       (SET_W),
      .BANK_W      (BANK_W),
      .BANK_INDEX  (BANK_INDEX),
      .PORTS       (PORTS),
      .STATE_W     (STATE_W),
      .KIND_W      (KIND_W),
      .MARKS_IN_RAM(MARKS_IN_RAM),
      .MARK_ENTRIES(MARK_ENTRIES),
      .UPDATE_UNMARKS(UPDATE_UNMARKS),
      .ONE_PASS    (ONE_PASS),
      .ERR_DEPTH   (ERR_DEPTH)
  ) u_update (
      .clk             (clk),
      .rst_n           (rst_n),
      .row             (row),
      .rsp_valid       (rsp_valid),
      .rsp_port        (rsp_port),
      .rsp_id          (rsp_id),
      .rsp_hit         (rsp_hit),
      .rsp_unknown     (rsp_unknown),
      .rsp_way         (rsp_way),
      .rsp_state       (rsp_state),
      .rsp_marks       (rsp_marks),
      .rsp_victim_valid(rsp_victim_valid),
      .rsp_victim_line (rsp_victim_line),
      .rsp_victim_state(rsp_victim_state),
      .rsp_full        (rsp_full),
      .rsp_applied     (rsp_applied),
      .err_valid       (err_valid),
      .err_ready       (err_ready),
      .err_set         (err_set),
      .err_ce_mask     (err_ce_mask),
      .err_ue_mask     (err_ue_mask),
      .err_ce_tag      (err_ce_tag),
      .write_pending   (write_pending),
      .inject_single   (inject_single),
      .inject_double   (inject_double)
  );

endmodule
