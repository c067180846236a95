// Directory bank update half

module bnc_dir_update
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
    localparam int unsigned PortW = (PORTS > 1) ? $clog2(PORTS) : 1
) (
    input logic                 clk,
    input logic                 rst_n,
          bnc_dir_row_if.update row,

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
    input  logic inject_double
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

  typedef struct packed {
    logic [SET_W-1:0]    set;
    logic [DIR_WAYS-1:0] ce_mask;
    logic [DIR_WAYS-1:0] ue_mask;
    logic [TagW-1:0]     ce_tag;
  } err_entry_t;

  localparam way_t FreeWay = '0;
  localparam way_t DeadWay = '{valid: 1'b0, tag: '1, state: '0, marks: '0};

  // CMP registers of the read half
  logic                     cmp_valid_q;
  access_t                  cmp_q;
  way_t    [  DIR_WAYS-1:0] cmp_ways_q;
  logic    [  DIR_WAYS-1:0] cmp_ce_q;
  logic    [  DIR_WAYS-1:0] cmp_ue_q;
  logic    [MarkCountW-1:0] mark_count;

  assign cmp_valid_q = row.cmp_valid;
  assign cmp_q.port  = row.cmp_port;
  assign cmp_q.op    = row.cmp_op;
  assign cmp_q.tag   = row.cmp_tag;
  assign cmp_q.row   = row.cmp_row;
  assign cmp_q.state = row.cmp_state;
  assign cmp_q.id    = row.cmp_id;
  assign cmp_q.apply = row.cmp_apply;
  assign cmp_ways_q  = row.cmp_ways;
  assign cmp_ce_q    = row.cmp_ce;
  assign cmp_ue_q    = row.cmp_ue;
  assign mark_count  = row.mark_count;

  // Stage registers
  logic                        mod_valid_q;
  logic       [     PortW-1:0] mod_port_q;
  logic       [     TXN_W-1:0] mod_id_q;
  logic       [      RowW-1:0] mod_row_q;
  way_t       [  DIR_WAYS-1:0] mod_ways_q;
  logic                        mod_write_q;
  logic       [ DIR_WAY_W-1:0] mod_target_q;
  logic                        mod_insert_q;
  logic       [ DIR_WAY_W-1:0] mod_insert_way_q;
  logic       [  DIR_WAYS-1:0] mod_remove_q;
  logic       [MarkCountW-1:0] mod_removed;
  logic                        mod_hit_q;
  logic                        mod_unknown_q;
  logic       [ DIR_WAY_W-1:0] mod_way_q;
  logic       [   STATE_W-1:0] mod_state_q;
  logic       [     PORTS-1:0] mod_marks_q;
  logic                        mod_victim_valid_q;
  line_addr_t                  mod_victim_line_q;
  logic       [   STATE_W-1:0] mod_victim_state_q;
  logic                        mod_full_q;
  logic                        mod_applied_q;
  logic       [     TXN_W-1:0] wr_id_q;
  logic                        wr_valid_q;
  logic                        wr_write_q;
  logic       [      RowW-1:0] wr_row_q;
  logic       [  RowDataW-1:0] wr_data_q;
  logic                        wr_insert_q;
  logic       [ DIR_WAY_W-1:0] wr_insert_way_q;
  logic       [  DIR_WAYS-1:0] wr_remove_q;
  logic       [MarkCountW-1:0] wr_removed_q;
  logic       [ DIR_WAY_W-1:0] victim_pointer_q;
  logic       [ ErrCountW-1:0] err_count;

  // ---------------------------------------------------------------------
  // CMP stage: tag compare, free way and victim
  // ---------------------------------------------------------------------

  logic       [  DIR_WAYS-1:0] live;
  logic       [  DIR_WAYS-1:0] dead;
  logic       [  DIR_WAYS-1:0] hit_vector;
  logic       [  DIR_WAYS-1:0] free_vector;
  logic       [  DIR_WAYS-1:0] marked;
  logic       [  DIR_WAYS-1:0] candidates;
  logic       [  DIR_WAYS-1:0] candidates_rotated;
  logic                        hit;
  logic       [ DIR_WAY_W-1:0] hit_way;
  logic                        free_found;
  // The one-hot forms and the correctable flag are not needed beside the indexes
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [  DIR_WAYS-1:0] free_onehot;
  logic       [ DIR_WAY_W-1:0] free_way;
  logic                        victim_found;
  logic       [  DIR_WAYS-1:0] victim_onehot;
  logic       [ DIR_WAY_W-1:0] victim_offset;
  logic       [ DIR_WAY_W-1:0] victim_way;
  logic       [  DIR_WAYS-1:0] ce_onehot;
  logic       [ DIR_WAY_W-1:0] ce_way;
  logic                        ce_found;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [     SET_W-1:0] cmp_set;

  always_comb begin
    for (int way = 0; way < DIR_WAYS; way++) begin
      live[way]        = cmp_ways_q[way].valid && !cmp_ue_q[way];
      dead[way]        = cmp_ue_q[way] || (!cmp_ways_q[way].valid && &cmp_ways_q[way].tag);
      hit_vector[way]  = live[way] && cmp_ways_q[way].tag == cmp_q.tag;
      free_vector[way] = !live[way] && !dead[way];
      marked[way]      = |cmp_ways_q[way].marks;
    end
    candidates = live & ~marked;
  end

  // Encode the hit way, which is unique
  always_comb begin
    hit     = |hit_vector;
    hit_way = '0;
    for (int way = 0; way < DIR_WAYS; way++) begin
      hit_way = hit_way | ({DIR_WAY_W{hit_vector[way]}} & DIR_WAY_W'(unsigned'(way)));
    end
  end

  bnc_ffs #(
      .N(DIR_WAYS)
  ) u_free (
      .request(free_vector),
      .found  (free_found),
      .onehot (free_onehot),
      .index  (free_way)
  );

  // Start the victim search at the rotating pointer
  assign candidates_rotated = (candidates >> victim_pointer_q) |
                              (candidates << (DIR_WAY_W'(DIR_WAYS - 1) - victim_pointer_q + 1'b1));

  bnc_ffs #(
      .N(DIR_WAYS)
  ) u_victim (
      .request(candidates_rotated),
      .found  (victim_found),
      .onehot (victim_onehot),
      .index  (victim_offset)
  );

  assign victim_way = victim_offset + victim_pointer_q;

  bnc_ffs #(
      .N(DIR_WAYS)
  ) u_ce (
      .request(cmp_ce_q),
      .found  (ce_found),
      .onehot (ce_onehot),
      .index  (ce_way)
  );

  if (BANK_W == 0) begin : g_one_bank
    assign cmp_set = cmp_q.row;
  end else begin : g_banks
    assign cmp_set = {cmp_q.row, BANK_W'(BANK_INDEX)};
  end

  // Work out each way's state after a lookup's change, beside the tag compare
  logic [DIR_WAYS-1:0][STATE_W-1:0] apply_state;
  logic [DIR_WAYS-1:0]              apply_frees;

  if (ONE_PASS) begin : g_apply
    for (genvar way = 0; way < DIR_WAYS; way++) begin : g_way
      exd_state_t state_out;

      bnc_exd_apply u_apply (
          .code         (cmp_q.apply),
          .request_state(exd_state_t'(cmp_q.state)),
          .state_in     (exd_state_t'(cmp_ways_q[way].state)),
          .state_out    (state_out)
      );

      assign apply_state[way] = STATE_W'(state_out);
      assign apply_frees[way] = state_out.kind == EXD_INVALID;
    end
  end else begin : g_no_apply
    assign apply_state = '0;
    assign apply_frees = '0;
  end

  // Apply the operation to the corrected row
  way_t [ DIR_WAYS-1:0] scrubbed;
  way_t [ DIR_WAYS-1:0] applied;
  way_t [ DIR_WAYS-1:0] next_ways;
  way_t                 new_line;
  logic [    PORTS-1:0] port_mark;
  logic                 ram_change;
  logic                 allocated;
  logic                 victim_used;
  logic                 set_full;
  logic [DIR_WAY_W-1:0] target;
  logic [ DIR_WAYS-1:0] old_mask;
  logic [ DIR_WAYS-1:0] applied_mask;
  logic [ DIR_WAYS-1:0] next_mask;
  logic                 insert_needed;
  logic                 table_room;
  logic                 blocked;
  logic                 invalid_state;
  logic                 lookup_applied;
  logic                 apply_allocates;

  always_comb begin
    for (int port = 0; port < int'(PORTS); port++) begin
      port_mark[port] = cmp_q.port == PortW'(unsigned'(port));
    end
  end

  assign apply_allocates = cmp_q.apply inside {EXD_APPLY_SHARE, EXD_APPLY_OWN};

  if (KIND_W == 0) begin : g_state_any
    assign invalid_state = 1'b0;
  end else begin : g_state_kind
    assign invalid_state = ~|cmp_q.state[STATE_W-1-:KIND_W];
  end

  always_comb begin
    new_line.valid = 1'b1;
    new_line.tag   = cmp_q.tag;
    new_line.state = cmp_q.state;
    new_line.marks = port_mark;
  end

  always_comb begin
    for (int way = 0; way < DIR_WAYS; way++) begin
      scrubbed[way] = cmp_ue_q[way] ? DeadWay : cmp_ways_q[way];
    end

    applied        = scrubbed;
    ram_change     = 1'b0;
    allocated      = 1'b0;
    victim_used    = 1'b0;
    set_full       = 1'b0;
    lookup_applied = 1'b0;
    target         = hit ? hit_way : '0;

    // A cancelled lookup changes nothing and allocates nothing
    case (row.cmp_cancel ? DIR_LOOKUP : cmp_q.op)
      DIR_ALLOCATE: begin
        if (hit) begin
          applied[hit_way].marks = scrubbed[hit_way].marks | port_mark;
          ram_change = MARKS_IN_RAM;
        end else if (free_found) begin
          target            = free_way;
          applied[free_way] = new_line;
          ram_change        = 1'b1;
          allocated         = 1'b1;
        end else if (victim_found) begin
          target              = victim_way;
          applied[victim_way] = new_line;
          ram_change          = 1'b1;
          allocated           = 1'b1;
          victim_used         = 1'b1;
        end else begin
          set_full = 1'b1;
        end
      end
      DIR_UPDATE: begin
        if (hit) begin
          applied[hit_way].state = cmp_q.state;
          // A tracker's final update also clears its own mark
          applied[hit_way].marks = scrubbed[hit_way].marks & ~(port_mark & UPDATE_UNMARKS);
          if (invalid_state) begin
            applied[hit_way] = FreeWay;
          end
          ram_change = 1'b1;
        end
      end
      DIR_CLEAR: begin
        if (hit) begin
          applied[hit_way] = FreeWay;
          ram_change = 1'b1;
        end
      end
      DIR_MARK: begin
        if (hit) begin
          applied[hit_way].marks = scrubbed[hit_way].marks | port_mark;
          ram_change = MARKS_IN_RAM;
        end
      end
      DIR_UNMARK: begin
        if (hit) begin
          applied[hit_way].marks = scrubbed[hit_way].marks & ~port_mark;
          ram_change = MARKS_IN_RAM;
        end
      end
      // A lookup changes an unmarked line, or allocates in a set without a
      // dead way, and leaves a marked line alone
      DIR_APPLY: begin
        if (hit) begin
          if (!marked[hit_way]) begin
            applied[hit_way].state = apply_state[hit_way];
            if (apply_frees[hit_way]) begin
              applied[hit_way] = FreeWay;
            end
            ram_change     = apply_state[hit_way] != scrubbed[hit_way].state;
            lookup_applied = 1'b1;
          end
        end else if (apply_allocates && !(|dead)) begin
          if (free_found) begin
            target            = free_way;
            applied[free_way] = new_line;
            ram_change        = 1'b1;
            allocated         = 1'b1;
          end else if (victim_found) begin
            target              = victim_way;
            applied[victim_way] = new_line;
            ram_change          = 1'b1;
            allocated           = 1'b1;
            victim_used         = 1'b1;
          end else begin
            set_full = 1'b1;
          end
          lookup_applied = allocated;
        end
      end
      default: begin
      end
    endcase
  end

  // Check the mark table for room, counting the updates still ahead
  always_comb begin
    for (int way = 0; way < DIR_WAYS; way++) begin
      old_mask[way]     = |cmp_ways_q[way].marks;
      applied_mask[way] = |applied[way].marks;
    end
    insert_needed = !MARKS_IN_RAM && !ONE_PASS && |(applied_mask & ~old_mask);
    table_room = (32'(mark_count) + 32'(mod_valid_q && mod_insert_q) + 32'(wr_valid_q && wr_insert_q))
                 < (MARK_ENTRIES + 32'(mod_valid_q ? mod_removed : '0) + 32'(wr_valid_q ? wr_removed_q : '0));
    blocked = insert_needed && !table_room;
    next_ways = blocked ? scrubbed : applied;
    for (int way = 0; way < DIR_WAYS; way++) begin
      next_mask[way] = |next_ways[way].marks;
    end
  end

  // Count the removed marks a stage late to keep the count off the row update path
  assign mod_removed = MarkCountW'(unsigned'($countones(mod_remove_q)));

  // Register the response and the new row
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mod_valid_q      <= 1'b0;
      victim_pointer_q <= '0;
    end else begin
      mod_valid_q <= cmp_valid_q;
      if (cmp_valid_q && victim_used && !blocked) begin
        victim_pointer_q <= victim_way + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmp_valid_q) begin
      mod_port_q <= cmp_q.port;
      mod_id_q <= cmp_q.id;
      mod_row_q <= cmp_q.row;
      mod_ways_q <= next_ways;
      mod_write_q <= (|cmp_ce_q) || (|cmp_ue_q) || (ram_change && !blocked);
      mod_target_q <= target;
      // A lookup that leaves its line in a way writes its entry's slot,
      // whether or not it applied its change. A cancelled one writes it on a
      // hit, because its refused entry holds the line until it has answered.
      mod_insert_q <= ONE_PASS ? cmp_q.op == DIR_APPLY &&
                                 ((hit && !(lookup_applied && apply_frees[hit_way])) || allocated)
                               : !MARKS_IN_RAM && |(next_mask & ~old_mask);
      mod_insert_way_q <= target;
      mod_remove_q <= MARKS_IN_RAM ? '0 : old_mask & ~next_mask;
      mod_hit_q <= hit;
      mod_unknown_q <= !hit && |dead;
      mod_way_q <= (hit || (allocated && !blocked)) ? target : '0;
      mod_state_q <= hit ? cmp_ways_q[hit_way].state : '0;
      mod_marks_q <= hit ? cmp_ways_q[hit_way].marks : '0;
      mod_victim_valid_q <= victim_used && !blocked;
      mod_victim_line_q <= {cmp_ways_q[victim_way].tag, cmp_set};
      mod_victim_state_q <= cmp_ways_q[victim_way].state;
      mod_full_q <= set_full || blocked;
      mod_applied_q <= lookup_applied && !blocked;
    end
  end

  // Queue an error report per access that found one
  err_entry_t err_push;
  err_entry_t err_head;
  // Arbitration keeps room for every report, which the checker asserts
  /* verilator lint_off UNUSEDSIGNAL */
  logic       err_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign err_push.set     = cmp_set;
  assign err_push.ce_mask = cmp_ce_q;
  assign err_push.ue_mask = cmp_ue_q;
  assign err_push.ce_tag  = cmp_ways_q[ce_way].tag;

  bnc_fifo #(
      .WIDTH($bits(err_entry_t)),
      .DEPTH(ERR_DEPTH)
  ) u_err_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmp_valid_q && (|cmp_ce_q || |cmp_ue_q)),
      .in_ready (err_in_ready),
      .in_data  (err_push),
      .out_valid(err_valid),
      .out_ready(err_ready),
      .out_data (err_head),
      .count    (err_count)
  );

  assign err_set     = err_head.set;
  assign err_ce_mask = err_head.ce_mask;
  assign err_ue_mask = err_head.ue_mask;
  assign err_ce_tag  = err_head.ce_tag;

  // ---------------------------------------------------------------------
  // MOD stage: encode the row
  // ---------------------------------------------------------------------

  logic [RowDataW-1:0] encoded;
  logic [RowDataW-1:0] injected;
  logic [   CodeW-1:0] flip;

  // Flip one or two bits of the target way for an injected error
  assign flip = inject_double ? CodeW'(3) : inject_single ? CodeW'(1) : '0;

  for (genvar way = 0; way < DIR_WAYS; way++) begin : g_encode
    logic [DataW-1:0] data;

    assign data[TagW-1:0]      = mod_ways_q[way].tag;
    assign data[TagW+:STATE_W] = mod_ways_q[way].state;

    if (KIND_W == 0) begin : g_valid_bit
      assign data[TagW+STATE_W] = mod_ways_q[way].valid;
    end

    if (MARKS_IN_RAM) begin : g_marks_ram
      assign data[TagW+STATE_W+ValidBitW+:PORTS] = mod_ways_q[way].marks;
    end

    bnc_secded_enc #(
        .DATA_W (DataW),
        .CHECK_W(DIR_ECC_W)
    ) u_enc (
        .data_in (data),
        .code_out(encoded[way*CodeW+:CodeW])
    );

    assign injected[way*CodeW+:CodeW] = encoded[way*CodeW+:CodeW] ^
                                        ((mod_target_q == DIR_WAY_W'(way)) ? flip : '0);
  end

  assign write_pending = mod_valid_q && mod_write_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= mod_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (mod_valid_q) begin
      wr_write_q      <= mod_write_q;
      wr_row_q        <= mod_row_q;
      wr_data_q       <= injected;
      wr_insert_q     <= mod_insert_q;
      wr_id_q         <= mod_id_q;
      wr_insert_way_q <= mod_insert_way_q;
      wr_remove_q     <= mod_remove_q;
      wr_removed_q    <= mod_removed;
    end
  end

  // ---------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------

  assign rsp_valid         = mod_valid_q;
  assign rsp_port          = mod_port_q;
  assign rsp_id            = mod_id_q;
  assign rsp_hit           = mod_hit_q;
  assign rsp_unknown       = mod_unknown_q;
  assign rsp_way           = mod_way_q;
  assign rsp_state         = mod_state_q;
  assign rsp_marks         = mod_marks_q;
  assign rsp_victim_valid  = mod_victim_valid_q;
  assign rsp_victim_line   = mod_victim_line_q;
  assign rsp_victim_state  = mod_victim_state_q;
  assign rsp_full          = mod_full_q;
  assign rsp_applied       = mod_applied_q;

  // ---------------------------------------------------------------------
  // Stage state for the read half
  // ---------------------------------------------------------------------

  assign row.mod_valid     = mod_valid_q;
  assign row.mod_write     = mod_write_q;
  assign row.mod_row       = mod_row_q;
  assign row.wr_valid      = wr_valid_q;
  assign row.wr_write      = wr_write_q;
  assign row.wr_row        = wr_row_q;
  assign row.wr_data       = wr_data_q;
  assign row.wr_insert     = wr_insert_q;
  assign row.wr_id         = wr_id_q;
  assign row.wr_insert_way = wr_insert_way_q;
  assign row.wr_remove     = wr_remove_q;
  assign row.err_count     = err_count;

endmodule
