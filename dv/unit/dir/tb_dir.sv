// Directory bank pipeline testbench

module tb_dir;
  import bnc_pkg::*;
  import bnc_common_tb_pkg::*;

  parameter int unsigned SETS = 8192;
  parameter int unsigned BANKS = 4;
  parameter int unsigned RANDOM_OPS = 20000;

`ifdef DIR_EXD
  localparam int unsigned Ports = 1;
  localparam int unsigned StateW = $bits(exd_state_t);
  localparam bit IsExd = 1'b1;
`else
  localparam int unsigned Ports = 2;
  localparam int unsigned StateW = RLD_STATE_W;
  localparam bit IsExd = 1'b0;
`endif

  localparam int unsigned SetW = $clog2(SETS);
  localparam int unsigned Rows = SETS / BANKS;
  localparam int unsigned MarkLimit = HT_ENTRIES;
  localparam int unsigned Watchdog = 2_000_000;
  localparam int unsigned MaxLatency = 200;

  typedef logic [StateW-1:0] state_t;

  // In the export directory a mark is an entry's slot. DIR_UNMARK is then
  // not sent but stands for a clear of the slots that mark the line, or of
  // a random set of slots, given once the port is idle.
  typedef struct {
    dir_op_e    op;
    line_addr_t line;
    state_t     state;
    logic [7:0] id;
    longint     issued;
    longint     age;
    exd_apply_e apply;
    bit         cancel;
    bit         clear_random;
    bit         clear_all;
    bit         clear_one;
  } request_t;

  typedef struct {
    err_class_e            cls;
    pa_t                   addr;
    logic [APB_DATA_W-1:0] detail;
  } err_event_t;

  typedef struct packed {
    logic [7:0] id;
    logic       hit;
    logic       unknown;
    logic [3:0] way;
    state_t     state;
    logic       marked;
    logic       victim_valid;
    line_addr_t victim_line;
    state_t     victim_state;
    logic       full;
  } answer_t;

  // Model entry of one line
  typedef struct {
    int unsigned way;
    state_t      state;
    logic [1:0]  marks;
  } entry_t;

  logic   clk;
  logic   rst_n;
  longint cycle;

  // Run the clock and count its cycles
  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever begin
      #1 clk = 1'b1;
      cycle++;
      #1 clk = 1'b0;
    end
  end

  bnc_cfg_if cfg ();
  bnc_err_if err ();
  bnc_dir_if #(.STATE_W(StateW)) dir_port[Ports] ();

  // Port signals seen from the client side
  logic       [Ports-1:0] req_valid;
  dir_op_e                req_op           [Ports];
  line_addr_t             req_line         [Ports];
  state_t                 req_state        [Ports];
  logic       [      7:0] req_id           [Ports];
  logic       [Ports-1:0] req_ready;
  logic       [Ports-1:0] rsp_valid;
  logic       [      7:0] rsp_id           [Ports];
  logic       [Ports-1:0] rsp_hit;
  logic       [Ports-1:0] rsp_unknown;
  logic       [      3:0] rsp_way          [Ports];
  state_t                 rsp_state        [Ports];
  logic       [Ports-1:0] rsp_marked;
  logic       [Ports-1:0] rsp_victim_valid;
  line_addr_t             rsp_victim_line  [Ports];
  state_t                 rsp_victim_state [Ports];
  logic       [Ports-1:0] rsp_full;

  for (genvar port = 0; port < Ports; port++) begin : g_port
    assign dir_port[port].req_valid = req_valid[port];
    assign dir_port[port].req_op    = req_op[port];
    assign dir_port[port].req_line  = req_line[port];
    assign dir_port[port].req_state = req_state[port];
    assign dir_port[port].req_way   = '0;
    assign dir_port[port].req_id    = req_id[port];
    assign req_ready[port]          = dir_port[port].req_ready;
    assign rsp_valid[port]          = dir_port[port].rsp_valid;
    assign rsp_id[port]             = dir_port[port].rsp_id;
    assign rsp_hit[port]            = dir_port[port].rsp_hit;
    assign rsp_unknown[port]        = dir_port[port].rsp_unknown;
    assign rsp_way[port]            = dir_port[port].rsp_way;
    assign rsp_state[port]          = dir_port[port].rsp_state;
    assign rsp_marked[port]         = dir_port[port].rsp_marked;
    assign rsp_victim_valid[port]   = dir_port[port].rsp_victim_valid;
    assign rsp_victim_line[port]    = dir_port[port].rsp_victim_line;
    assign rsp_victim_state[port]   = dir_port[port].rsp_victim_state;
    assign rsp_full[port]           = dir_port[port].rsp_full;
  end

  logic                        inject;
  logic                        inject_double;
  logic                        sweep_done;
  logic                        injected;

  // Export directory side band
  exd_apply_e                  req_apply;
  logic                        cancel_valid;
  logic       [           5:0] cancel_entry;
  logic       [HT_ENTRIES-1:0] clear_mask;
  logic                        rsp_applied;

  assign cfg.inject_double = inject_double;
  assign cfg.node_id       = '0;
  assign cfg.node_count    = 6'd32;

`ifdef DIR_EXD
  assign cfg.inject_exd = inject;
  assign cfg.inject_rld = 1'b0;
  assign sweep_done     = cfg.exd_sweep_done;
  assign injected       = cfg.exd_injected;

  bnc_exd_ctl_if exd_ctl ();

  assign exd_ctl.apply        = req_apply;
  assign exd_ctl.cancel_valid = cancel_valid;
  assign exd_ctl.cancel_entry = cancel_entry;
  assign exd_ctl.clear_mask   = clear_mask;
  assign rsp_applied          = exd_ctl.applied;

  bnc_exd #(
      .EXD_SETS (SETS),
      .DIR_BANKS(BANKS),
      .NUM_NODES(32)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .ht   (dir_port[0]),
      .ht_ctl(exd_ctl),
      .err  (err)
  );
`else
  assign cfg.inject_rld = inject;
  assign cfg.inject_exd = 1'b0;
  assign sweep_done     = cfg.rld_sweep_done;
  assign injected       = cfg.rld_injected;
  assign rsp_applied    = 1'b0;

  bnc_rld #(
      .RLD_SETS (SETS),
      .DIR_BANKS(BANKS)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .port_rst_n(rst_n),
      .cfg       (cfg),
      .rrt       (dir_port[0]),
      .ise       (dir_port[1]),
      .err       (err)
  );
`endif

  // ---------------------------------------------------------------------
  // Reference model: lines by address, ways by set
  // ---------------------------------------------------------------------

  entry_t      lines     [line_addr_t];
  line_addr_t  slot_line [int unsigned];
  bit          slot_dead [int unsigned];
  int          bank_marks[int unsigned];
  // Export directory mark slots: the set and way each entry marks, kept per
  // bank because every bank has a slot for every entry
  int unsigned mark_slot [int unsigned];

  // Only the set bits of the line are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned set_of(input line_addr_t line);
    return 32'(line[SetW-1:0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int unsigned bank_of(input line_addr_t line);
    return set_of(line) % BANKS;
  endfunction

  function automatic int unsigned slot_of(input int unsigned set, input int unsigned way);
    return set * DIR_WAYS + way;
  endfunction

  function automatic line_addr_t make_line(input longint unsigned tag, input int unsigned set);
    return line_addr_t'((tag << SetW) | longint'(set));
  endfunction

  function automatic bit set_has_dead(input int unsigned set);
    for (int unsigned way = 0; way < DIR_WAYS; way++) begin
      if (slot_dead.exists(slot_of(set, way))) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit slot_taken(input int unsigned set, input int unsigned way);
    return slot_line.exists(slot_of(set, way)) || slot_dead.exists(slot_of(set, way));
  endfunction

  function automatic void model_reset();
    lines.delete();
    slot_line.delete();
    slot_dead.delete();
    bank_marks.delete();
    mark_slot.delete();
  endfunction

  function automatic int unsigned slot_key(input line_addr_t line, input logic [7:0] id);
    return bank_of(line) * HT_ENTRIES + 32'(id);
  endfunction

  function automatic bit entry_has_slot(input logic [7:0] id);
    foreach (mark_slot[key]) if (key % HT_ENTRIES == 32'(id)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit way_marked(input int unsigned set, input int unsigned way);
    foreach (mark_slot[entry]) if (mark_slot[entry] == slot_of(set, way)) return 1'b1;
    return 1'b0;
  endfunction

  // A line is marked by its port bits, or in the export directory by a slot
  function automatic bit line_marked(input line_addr_t line);
    if (IsExd) return way_marked(set_of(line), lines[line].way);
    return lines[line].marks != 0;
  endfunction

  // Entries whose slot marks a line's way
  function automatic logic [HT_ENTRIES-1:0] slots_of_line(input line_addr_t line);
    logic [HT_ENTRIES-1:0] mask;
    mask = '0;
    if (!lines.exists(line)) return mask;
    foreach (mark_slot[entry]) begin
      if (mark_slot[entry] == slot_of(set_of(line), lines[line].way)) mask[entry%HT_ENTRIES] = 1'b1;
    end
    return mask;
  endfunction

  // Change applied by an export directory lookup, written from the state
  // tables: pointers fill the first unused slot, then overflow to pairs
  function automatic state_t model_apply(input exd_apply_e code, input state_t request_state,
                                         input state_t old);
    exd_state_t                  prior;
    exd_state_t                  changed;
    node_t                       requester;
    node_t                       pointer   [PTR_SLOTS];
    bit                          used      [PTR_SLOTS];
    bit                          named;
    int                          free_slot;
    logic       [PAIR_VEC_W-1:0] pairs;
    prior    = exd_state_t'(old);
    changed  = prior;
    requester = request_state[NODE_W-1:0];
    for (int slot = 0; slot < PTR_SLOTS; slot++) begin
      pointer[slot] = prior.sharers[slot*NODE_W+:NODE_W];
      used[slot]    = slot == 0 || pointer[slot] != pointer[0];
    end
    case (code)
      EXD_APPLY_SHARE: begin
        if (prior.kind == EXD_GONE) begin
          changed.kind = EXD_FRESH_PTR;
          for (int slot = 0; slot < PTR_SLOTS; slot++)
          changed.sharers[slot*NODE_W+:NODE_W] = pointer[0];
          changed.sharers[NODE_W+:NODE_W] = requester;
        end else if (prior.kind == EXD_FRESH_PTR) begin
          named = 1'b0;
          free_slot = -1;
          for (int slot = 0; slot < PTR_SLOTS; slot++) begin
            if (used[slot] && pointer[slot] == requester) named = 1'b1;
            if (!used[slot] && free_slot < 0) free_slot = slot;
          end
          if (!named && free_slot >= 0) begin
            changed.sharers[free_slot*NODE_W+:NODE_W] = requester;
          end else if (!named) begin
            pairs = '0;
            for (int slot = 0; slot < PTR_SLOTS; slot++) pairs[pointer[slot][NODE_W-1:1]] = 1'b1;
            pairs[requester[NODE_W-1:1]] = 1'b1;
            changed.kind    = EXD_FRESH_VEC;
            changed.sharers = SHARER_W'(pairs);
          end
        end else if (prior.kind == EXD_FRESH_VEC) begin
          pairs = prior.sharers[PAIR_VEC_W-1:0];
          pairs[requester[NODE_W-1:1]] = 1'b1;
          changed.sharers = SHARER_W'(pairs);
        end
      end
      EXD_APPLY_OWN: changed = exd_state_t'(request_state);
      EXD_APPLY_PUTM: begin
        if (prior.kind == EXD_GONE && pointer[0] == requester) changed = '0;
      end
      EXD_APPLY_SNP_INV: changed = '0;
      EXD_APPLY_SNP_DATA: begin
        if (prior.kind == EXD_GONE) begin
          changed.kind = EXD_FRESH_PTR;
          for (int slot = 0; slot < PTR_SLOTS; slot++)
          changed.sharers[slot*NODE_W+:NODE_W] = pointer[0];
        end
      end
      default: begin
      end
    endcase
    return state_t'(changed);
  endfunction

  function automatic void model_insert(input line_addr_t line, input int unsigned way,
                                       input state_t state, input logic [1:0] marks);
    entry_t entry;
    entry.way = way;
    entry.state = state;
    entry.marks = marks;
    lines[line] = entry;
    slot_line[slot_of(set_of(line), way)] = line;
    if (marks != 0) bank_marks[bank_of(line)] = bank_marks[bank_of(line)] + 1;
  endfunction

  function automatic void model_remove(input line_addr_t line);
    if (lines[line].marks != 0) bank_marks[bank_of(line)] = bank_marks[bank_of(line)] - 1;
    slot_line.delete(slot_of(set_of(line), lines[line].way));
    lines.delete(line);
  endfunction

  function automatic void model_set_marks(input line_addr_t line, input logic [1:0] marks);
    if (lines[line].marks == 0 && marks != 0)
      bank_marks[bank_of(line)] = bank_marks[bank_of(line)] + 1;
    if (lines[line].marks != 0 && marks == 0)
      bank_marks[bank_of(line)] = bank_marks[bank_of(line)] - 1;
    lines[line].marks = marks;
  endfunction

  // An entry is free after an update only in the export directory, by kind
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit frees_line(input state_t state);
    return IsExd && state[StateW-1-:2] == 2'b00;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic bit reported_mark(input logic [1:0] marks);
    return IsExd ? marks[0] : marks[1];
  endfunction

  // The busy table of the export directory has a fixed size per bank
  function automatic bit table_full(input line_addr_t line);
    return IsExd && bank_marks.exists(bank_of(line)) &&
        bank_marks[bank_of(line)] >= int'(MarkLimit);
  endfunction

  // ---------------------------------------------------------------------
  // Response check against the model, in the order the banks answer
  // ---------------------------------------------------------------------

  longint unsigned checked;
  longint unsigned victims_seen;
  longint unsigned full_seen;
  longint unsigned unknown_seen;
  longint unsigned hits_seen;
  longint unsigned cancels_seen;

  task automatic check_response(input int unsigned port, input request_t request,
                                input answer_t answer);
    int unsigned       set;
    bit                present;
    bit                expect_unknown;
    entry_t            entry;
    logic        [1:0] port_bit;
    bit                expect_full;
    bit                expect_victim;
    bit                expect_applied;
    bit                allocated;
    string             what;

    set = set_of(request.line);
    present = lines.exists(request.line);
    expect_unknown = !present && set_has_dead(set);
    port_bit = (port == 0) ? 2'b01 : 2'b10;
    expect_full = 1'b0;
    expect_victim = 1'b0;
    expect_applied = 1'b0;
    allocated = 1'b0;
    what =
        $sformatf("port %0d %s line %h id %0d", port, request.op.name(), request.line, request.id);

    if (answer.id != request.id)
      fail($sformatf("%s: response id %0d out of order", what, answer.id));
    if (answer.hit != present) fail($sformatf("%s: hit %0b, model %0b", what, answer.hit, present));
    if (answer.unknown != expect_unknown) begin
      fail($sformatf("%s: unknown %0b, model %0b", what, answer.unknown, expect_unknown));
    end
    if (present) begin
      entry = lines[request.line];
      hits_seen++;
      if (answer.way != 4'(entry.way))
        fail($sformatf("%s: way %0d, model %0d", what, answer.way, entry.way));
      if (answer.state != entry.state)
        fail($sformatf("%s: state %h, model %h", what, answer.state, entry.state));
      if (answer.marked != (IsExd ? line_marked(request.line) : reported_mark(entry.marks)))
        fail($sformatf("%s: marked %0b", what, answer.marked));
    end else begin
      if (answer.state != '0 || answer.marked) fail($sformatf("%s: state or mark on a miss", what));
    end
    if (expect_unknown) unknown_seen++;

    case (request.op)
      DIR_ALLOCATE: begin
        if (present) begin
          if ((entry.marks & port_bit) == 0 && table_full(request.line)) expect_full = 1'b1;
          else model_set_marks(request.line, entry.marks | port_bit);
        end else if (table_full(request.line)) begin
          expect_full = 1'b1;
        end else begin
          int unsigned free_ways;
          int unsigned candidates;
          free_ways  = 0;
          candidates = 0;
          for (int unsigned way = 0; way < DIR_WAYS; way++) begin
            if (!slot_taken(set, way)) free_ways++;
            else if (slot_line.exists(
                    slot_of(set, way)
                ) && lines[slot_line[slot_of(
                    set, way
                )]].marks == 0)
              candidates++;
          end
          if (free_ways > 0) begin
            if (slot_taken(set, int'(answer.way)))
              fail($sformatf("%s: way %0d is not free", what, answer.way));
            model_insert(request.line, 32'(answer.way), request.state, port_bit);
          end else if (candidates > 0) begin
            line_addr_t victim;
            expect_victim = 1'b1;
            if (!answer.victim_valid) fail($sformatf("%s: no victim in a full set", what));
            victim = answer.victim_line;
            if (!lines.exists(victim) || set_of(victim) != set)
              fail($sformatf("%s: victim %h not in the set", what, victim));
            if (lines[victim].marks != 0) fail($sformatf("%s: victim %h is marked", what, victim));
            if (lines[victim].way != 32'(answer.way))
              fail($sformatf("%s: victim way %0d", what, answer.way));
            if (lines[victim].state != answer.victim_state)
              fail($sformatf("%s: victim state", what));
            victims_seen++;
            model_remove(victim);
            model_insert(request.line, 32'(answer.way), request.state, port_bit);
          end else begin
            expect_full = 1'b1;
          end
        end
      end
      DIR_UPDATE: begin
        if (present) begin
          if (frees_line(request.state)) model_remove(request.line);
          else begin
            lines[request.line].state = request.state;
            // an update from the tracker port also clears that port's mark
            if (port == 0) model_set_marks(request.line, entry.marks & ~port_bit);
          end
        end
      end
      DIR_CLEAR: begin
        if (present) model_remove(request.line);
      end
      DIR_MARK: begin
        if (present) begin
          if ((entry.marks & port_bit) == 0 && table_full(request.line)) expect_full = 1'b1;
          else model_set_marks(request.line, entry.marks | port_bit);
        end
      end
      DIR_UNMARK: begin
        if (present) model_set_marks(request.line, entry.marks & ~port_bit);
      end
      // An unmarked line takes the change. A miss allocates for a read,
      // except in a set with a dead way. Every lookup that leaves its line
      // in a way writes its slot, a cancelled one only on a hit.
      DIR_APPLY: begin
        if (present) begin
          bit freed;
          freed = 1'b0;
          if (!request.cancel && !line_marked(request.line)) begin
            state_t changed;
            expect_applied = 1'b1;
            changed = model_apply(request.apply, request.state, entry.state);
            freed = frees_line(changed);
            if (freed) model_remove(request.line);
            else lines[request.line].state = changed;
          end
          if (!freed) mark_slot[slot_key(request.line, request.id)] = slot_of(set, entry.way);
        end else if (!request.cancel && !expect_unknown &&
                     request.apply inside {EXD_APPLY_SHARE, EXD_APPLY_OWN}) begin
          int unsigned free_ways;
          int unsigned candidates;
          free_ways  = 0;
          candidates = 0;
          for (int unsigned way = 0; way < DIR_WAYS; way++) begin
            if (!slot_taken(set, way)) free_ways++;
            else if (slot_line.exists(slot_of(set, way)) && !way_marked(set, way)) candidates++;
          end
          if (free_ways > 0) begin
            if (slot_taken(set, int'(rsp_way[port])))
              fail($sformatf("%s: way %0d is not free", what, rsp_way[port]));
            allocated = 1'b1;
          end else if (candidates > 0) begin
            line_addr_t victim;
            expect_victim = 1'b1;
            if (!rsp_victim_valid[port]) fail($sformatf("%s: no victim in a full set", what));
            victim = rsp_victim_line[port];
            if (!lines.exists(victim) || set_of(victim) != set)
              fail($sformatf("%s: victim %h not in the set", what, victim));
            if (line_marked(victim)) fail($sformatf("%s: victim %h is marked", what, victim));
            if (lines[victim].way != 32'(rsp_way[port]))
              fail($sformatf("%s: victim way %0d", what, rsp_way[port]));
            if (lines[victim].state != rsp_victim_state[port])
              fail($sformatf("%s: victim state", what));
            victims_seen++;
            model_remove(victim);
            allocated = 1'b1;
          end else begin
            expect_full = 1'b1;
          end
          if (allocated) begin
            expect_applied = 1'b1;
            model_insert(request.line, 32'(rsp_way[port]), request.state, '0);
            mark_slot[slot_key(request.line, request.id)] = slot_of(set, 32'(rsp_way[port]));
          end
        end
      end
      default: begin
      end
    endcase

    if (rsp_applied != (IsExd && expect_applied))
      fail($sformatf("%s: applied %0b, model %0b", what, rsp_applied, expect_applied));
    if (request.cancel) cancels_seen++;

    if (answer.full != expect_full)
      fail($sformatf("%s: full %0b, model %0b", what, answer.full, expect_full));
    if (answer.victim_valid != expect_victim)
      fail($sformatf("%s: victim %0b, model %0b", what, answer.victim_valid, expect_victim));
    if (!present && !(request.op == DIR_ALLOCATE && !expect_full) && !allocated &&
        answer.way != '0) begin
      fail($sformatf("%s: way %0d on a miss", what, answer.way));
    end
    if (expect_full) full_seen++;
    answer_log[port*256+32'(request.id)] = answer;
    checked++;
  endtask

  // ---------------------------------------------------------------------
  // Client: request queues, random traffic, response checks
  // ---------------------------------------------------------------------

  bnc_random                        rng;
  request_t                         send_q          [Ports] [$];
  request_t                         inflight_q      [Ports] [$];
  request_t                         current         [Ports];
  int                               valid_percent;
  bit                               random_on;
  int unsigned                      random_left;
  int unsigned                      hot_sets        [    $];
  int unsigned                      tag_pool;
  int unsigned                      mark_percent;
  logic            [           7:0] next_id         [Ports];
  err_event_t                       err_q           [    $];
  int unsigned                      injected_count;
  bit                               hold_first;
  request_t                         hold_request;
  bit                               first_accepted;
  bit                               sweep_done_seen;
  longint                           accept_cycle    [Ports] [$];
  longint                           accepted_at     [int unsigned];
  answer_t                          answer_log      [int unsigned];
  logic            [           5:0] cancel_q        [    $];
  bit                               clearing;
  int unsigned                      clear_wait;
  logic            [HT_ENTRIES-1:0] clear_pending;
  request_t                         clear_request;
  longint unsigned                  clears_seen;

  // The RLD numbers the RRT's accesses in a ring of this many reorder slots
  localparam int unsigned RldSlots = 12;
  request_t        by_slot      [int unsigned];
  answer_t         bank_answer  [logic          [7:0]];
  int unsigned     next_slot;
  longint unsigned bank_answers;
  request_t        rrt_delivered;
  bit              rrt_delivered_valid;

  function automatic bit same_set(input line_addr_t first, input line_addr_t second);
    return first[SetW-1:0] == second[SetW-1:0];
  endfunction

  function automatic answer_t port_answer(input int unsigned port);
    answer_t answer;
    answer.id           = rsp_id[port];
    answer.hit          = rsp_hit[port];
    answer.unknown      = rsp_unknown[port];
    answer.way          = rsp_way[port];
    answer.state        = rsp_state[port];
    answer.marked       = rsp_marked[port];
    answer.victim_valid = rsp_victim_valid[port];
    answer.victim_line  = rsp_victim_line[port];
    answer.victim_state = rsp_victim_state[port];
    answer.full         = rsp_full[port];
    return answer;
  endfunction

  function automatic state_t random_state(input bit allocate);
    state_t state;
    if (IsExd) begin
      state = state_t'({rng.next(), rng.next()});
      if (allocate && state[StateW-1-:2] == 2'b00) state[StateW-1-:2] = 2'(1 + rng.below(3));
    end else begin
      state = state_t'(rng.below(3));
    end
    return state;
  endfunction

  function automatic line_addr_t random_line();
    int unsigned set;
    longint unsigned tag;
    if (rng.chance(85)) set = hot_sets[rng.below(hot_sets.size())];
    else set = rng.below(SETS);
    if (rng.chance(90)) tag = 64'(rng.below(tag_pool));
    else if (rng.chance(50)) tag = '1;
    else tag = rng.next();
    return make_line(tag, set);
  endfunction

  function automatic request_t random_request();
    request_t request;
    int unsigned pick;
    pick = rng.below(100);
    request.line = random_line();
    request.apply = EXD_APPLY_NONE;
    request.cancel = 1'b0;
    request.clear_random = 1'b0;
    request.clear_all = 1'b0;
    request.clear_one = 1'b0;
    if (IsExd) begin
      if (pick < 18) request.op = DIR_LOOKUP;
      else if (pick < 64) request.op = DIR_APPLY;
      else if (pick < 80) request.op = DIR_UPDATE;
      else if (pick < 88) request.op = DIR_CLEAR;
      else if (pick < 90) request.op = DIR_UNMARK;
      else request.op = DIR_LOOKUP;
      request.state = random_state(request.op == DIR_APPLY);
      request.apply = exd_apply_e'(rng.below(6));
      request.cancel = request.op == DIR_APPLY && rng.chance(6);
      request.clear_random = 1'b1;
      return request;
    end
    if (pick < 20) request.op = DIR_LOOKUP;
    else if (pick < 46) request.op = DIR_ALLOCATE;
    else if (pick < 58) request.op = DIR_UPDATE;
    else if (pick < 66) request.op = DIR_CLEAR;
    else if (pick < 66 + int'(mark_percent)) request.op = DIR_MARK;
    else request.op = DIR_UNMARK;
    request.state = random_state(request.op == DIR_ALLOCATE);
    return request;
  endfunction

  // A port number is below the port count, which may be one
  /* verilator lint_off UNUSEDSIGNAL */
  // In the export directory an allocation is a lookup that takes the
  // request's state, and a mark is a lookup that changes nothing
  task automatic send(input int unsigned port, input dir_op_e op, input line_addr_t line,
                      input state_t state);
    request_t request;
    request.op           = op;
    request.line         = line;
    request.state        = state;
    request.apply        = EXD_APPLY_NONE;
    request.cancel       = 1'b0;
    request.clear_random = 1'b0;
    request.clear_all    = 1'b0;
    request.clear_one    = 1'b0;
    if (IsExd && op == DIR_ALLOCATE) begin
      request.op    = DIR_APPLY;
      request.apply = EXD_APPLY_OWN;
    end
    if (IsExd && op == DIR_MARK) request.op = DIR_APPLY;
    send_q[port].push_back(request);
  endtask

  task automatic send_apply(input exd_apply_e code, input line_addr_t line, input state_t state,
                            input bit cancel);
    request_t request;
    request.op           = DIR_APPLY;
    request.line         = line;
    request.state        = state;
    request.apply        = code;
    request.cancel       = cancel;
    request.clear_random = 1'b0;
    request.clear_all    = 1'b0;
    request.clear_one    = 1'b0;
    send_q[0].push_back(request);
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  // Sample responses, then handshakes, then drive the next requests
  // The client process keeps its queues with blocking updates
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      by_slot.delete();
      bank_answer.delete();
      next_slot = 0;
      for (int port = 0; port < int'(Ports); port++) begin
        inflight_q[port].delete();
        req_valid[port] <= 1'b0;
        if (req_ready[port]) fail("request ready in reset");
      end
      cancel_q.delete();
      cancel_valid <= 1'b0;
      clear_mask   <= '0;
      clearing = 1'b0;
      if (hold_first) begin
        current[0]    = hold_request;
        current[0].id = next_id[0];
        next_id[0]    = next_id[0] + 1'b1;
        req_valid[0] <= 1'b1;
        req_op[0]    <= current[0].op;
        req_line[0]  <= current[0].line;
        req_state[0] <= current[0].state;
        req_id[0]    <= current[0].id;
        req_apply    <= current[0].apply;
      end
      sweep_done_seen <= 1'b0;
    end else begin
      if (!sweep_done) begin
        for (int port = 0; port < int'(Ports); port++) begin
          if (req_ready[port]) fail("request ready before the sweep is done");
        end
      end

`ifndef DIR_EXD
      // Check each RRT access against the model when its bank answers
      for (int bank = 0; bank < int'(BANKS); bank++) begin
        if (dut.dir_rsp_valid[bank]) begin
          int unsigned slot;
          request_t    request;
          answer_t     answer;
          slot = 32'(dut.dir_rsp_id[bank]) % RldSlots;
          if (!by_slot.exists(slot))
            fail($sformatf("bank %0d answered slot %0d, never issued", bank, slot));
          request = by_slot[slot];
          by_slot.delete(slot);
          foreach (inflight_q[1][index]) begin
            if (inflight_q[1][index].line == request.line && inflight_q[1][index].age < request.age)
              fail($sformatf("RRT %s of line %h id %0d took effect before the ISE's earlier %s",
                             request.op.name(), request.line, request.id,
                             inflight_q[1][index].op.name()));
          end
          answer.id           = request.id;
          answer.hit          = dut.dir_rsp_hit[bank];
          answer.unknown      = dut.dir_rsp_unknown[bank];
          answer.way          = dut.dir_rsp_way[bank];
          answer.state        = dut.dir_rsp_state[bank];
          answer.marked       = dut.dir_rsp_marks[bank][BANKS];
          answer.victim_valid = dut.dir_rsp_victim_valid[bank];
          answer.victim_line  = dut.dir_rsp_victim_line[bank];
          answer.victim_state = dut.dir_rsp_victim_state[bank];
          answer.full         = dut.dir_rsp_full[bank];
          check_response(0, request, answer);
          bank_answer[request.id] = answer;
          bank_answers++;
        end
      end

      // The RRT port gives the bank answers back in request order
      rrt_delivered_valid = 1'b0;
      if (rsp_valid[0]) begin
        request_t request;
        if (inflight_q[0].size() == 0) fail("port 0 response without a request");
        request = inflight_q[0].pop_front();
        rrt_delivered       = request;
        rrt_delivered_valid = 1'b1;
        if (!bank_answer.exists(request.id))
          fail($sformatf("port 0 answered id %0d before its bank did", request.id));
        if (port_answer(0) != bank_answer[request.id])
          fail($sformatf("port 0 id %0d: answer differs from its bank's", request.id));
        bank_answer.delete(request.id);
      end
`endif

      // Check responses in answer order
      for (int port = IsExd ? 0 : 1; port < int'(Ports); port++) begin
        if (rsp_valid[port]) begin
          if (inflight_q[port].size() == 0)
            fail($sformatf("port %0d response without a request", port));
          // The two RLD clients' accesses of one line take effect in the
          // order they were accepted, the ISE's first within one cycle
          if (!IsExd) begin
            foreach (by_slot[slot]) begin
              if (by_slot[slot].line == inflight_q[port][0].line &&
                  by_slot[slot].age < inflight_q[port][0].age)
                fail($sformatf("ISE %s of line %h id %0d took effect before the RRT's earlier %s",
                               inflight_q[port][0].op.name(), inflight_q[port][0].line,
                               inflight_q[port][0].id, by_slot[slot].op.name()));
            end

            // The RRT must hold the answer of every older access to the
            // set, so that it knows a victim before the ISE can probe for it
            foreach (inflight_q[0][index]) begin
              if (same_set(inflight_q[0][index].line, inflight_q[port][0].line) &&
                  inflight_q[0][index].age < inflight_q[port][0].age)
                fail($sformatf("ISE %s of line %h answered before the RRT's earlier %s of line %h",
                               inflight_q[port][0].op.name(), inflight_q[port][0].line,
                               inflight_q[0][index].op.name(), inflight_q[0][index].line));
            end
            if (rrt_delivered_valid && same_set(rrt_delivered.line, inflight_q[port][0].line) &&
                rrt_delivered.age < inflight_q[port][0].age)
              fail($sformatf("ISE %s of line %h answered with the RRT's earlier %s of line %h",
                             inflight_q[port][0].op.name(), inflight_q[port][0].line,
                             rrt_delivered.op.name(), rrt_delivered.line));
          end
          check_response(port, inflight_q[port].pop_front(), port_answer(port));
        end
      end
      for (int port = 0; port < int'(Ports); port++) begin
        if (inflight_q[port].size() > 0 && cycle - inflight_q[port][0].issued > longint'(MaxLatency)) begin
          fail($sformatf(
               "port %0d request %0d unanswered for %0d cycles",
               port,
               inflight_q[port][0].id,
               MaxLatency
               ));
        end
      end

      // Send each cancel two cycles after its lookup was taken, as the
      // tracker does from its address check
      cancel_valid <= 1'b0;
      if (cancel_q.size() > 0) begin
        cancel_valid <= 1'b1;
        cancel_entry <= cancel_q.pop_front();
      end

      // Give a clear of mark slots once the port is idle, and apply it to
      // the model when it has landed
      clear_mask <= '0;
      if (clearing) begin
        if (clear_wait == 0 && inflight_q[0].size() == 0 && !req_valid[0]) begin
          // Work out the mask once every earlier lookup has been answered
          if (clear_request.clear_all) clear_pending = '1;
          else if (clear_request.clear_one) clear_pending = HT_ENTRIES'(1) << clear_request.id;
          else if (clear_request.clear_random) clear_pending = HT_ENTRIES'(rng.next());
          else clear_pending = slots_of_line(clear_request.line);
          clear_mask <= clear_pending;
          clear_wait = 1;
        end else if (clear_wait > 0 && clear_wait < 4) begin
          clear_wait++;
        end else if (clear_wait == 4) begin
          foreach (mark_slot[entry]) begin
            if (clear_pending[entry%HT_ENTRIES]) mark_slot.delete(entry);
          end
          clears_seen++;
          clearing = 1'b0;
        end
      end

      // Record accepted requests
      for (int port = 0; port < int'(Ports); port++) begin
        if (req_valid[port] && req_ready[port]) begin
          request_t accepted;
          accepted        = current[port];
          accepted.issued = cycle;
          accepted.age    = 2 * cycle + ((port == 0) ? 64'd1 : 64'd0);
          accepted_at[port*256+32'(accepted.id)] = cycle;
          inflight_q[port].push_back(accepted);
          if (accepted.cancel) cancel_q.push_back(accepted.id[5:0]);
          if (!IsExd && port == 0) begin
            by_slot[next_slot] = accepted;
            next_slot = (next_slot + 1) % RldSlots;
          end
          accept_cycle[port].push_back(cycle);
          if (hold_first && port == 0) begin
            if (sweep_done_seen)
              fail("first request after the sweep was not taken in its first cycle");
            first_accepted = 1'b1;
            hold_first     = 1'b0;
          end
        end
      end
      sweep_done_seen <= sweep_done;

      // Drive the next requests. A clear of mark slots waits in the queue
      // like a request and holds the requests behind it.
      for (int port = 0; port < int'(Ports); port++) begin
        if (!req_valid[port] || req_ready[port]) begin
          if (send_q[port].size() == 0 && random_on && random_left > 0) begin
            send_q[port].push_back(random_request());
            random_left--;
          end
          if (IsExd && !clearing && send_q[port].size() > 0 && send_q[port][0].op == DIR_UNMARK) begin
            clear_request = send_q[port].pop_front();
            clearing      = 1'b1;
            clear_wait    = 0;
            req_valid[port] <= 1'b0;
          end else if (IsExd && !clearing && send_q[port].size() > 0 &&
                       send_q[port][0].op == DIR_APPLY && entry_has_slot(
                  next_id[port]
              )) begin
            // Clear an entry's old slot before the entry is used again, as
            // the tracker's free does
            request_t clear;
            clear = send_q[port][0];
            clear.op = DIR_UNMARK;
            clear.id = next_id[port];
            clear.cancel = 1'b0;
            clear.clear_random = 1'b0;
            clear.clear_all = 1'b0;
            clear.clear_one = 1'b1;
            send_q[port].push_front(clear);
            req_valid[port] <= 1'b0;
          end else if (!clearing && send_q[port].size() > 0 && rng.below(100) < valid_percent) begin
            current[port] = send_q[port].pop_front();
            current[port].id = next_id[port];
            next_id[port] = IsExd ? (next_id[port] + 1'b1) % 8'(HT_ENTRIES) : next_id[port] + 1'b1;
            req_valid[port] <= 1'b1;
            req_op[port]    <= current[port].op;
            req_line[port]  <= current[port].line;
            req_state[port] <= current[port].state;
            req_id[port]    <= current[port].id;
            if (port == 0) req_apply <= current[port].apply;
            // Free a cancelled lookup's entry before it is used again, as
            // the tracker does, so that every bank drops its cancel bit
            if (current[port].cancel) begin
              request_t clear;
              clear = current[port];
              clear.op = DIR_UNMARK;
              clear.cancel = 1'b0;
              clear.clear_random = 1'b0;
              clear.clear_all = 1'b0;
              clear.clear_one = 1'b1;
              send_q[port].push_front(clear);
            end
          end else begin
            req_valid[port] <= 1'b0;
          end
        end
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  // Collect error reports and injection pulses
  always @(posedge clk) begin
    if (rst_n && err.err_valid) begin
      err_event_t event_entry;
      event_entry.cls    = err.err_class;
      event_entry.addr   = err.err_addr;
      event_entry.detail = err.err_detail;
      err_q.push_back(event_entry);
      $display("[%0d] error report %s addr %h detail %h", cycle, err.err_class.name(),
               err.err_addr, err.err_detail);
    end
    if (rst_n && injected) injected_count <= injected_count + 1;
  end

  // Flip RAM bits behind the bank, as a soft error would. The CSR injection
  // rewrites every way of a row clean, so it can never leave errors in two
  // ways of one row.
  localparam int unsigned TagW = LINE_ADDR_W - SetW;
  // The RLD keeps a mark bit for each bank port of the RRT and one for the ISE
  localparam int unsigned CodeW = TagW + StateW + (IsExd ? 0 : 1 + BANKS + 1) + DIR_ECC_W;

  typedef struct {
    int unsigned bank;
    int unsigned row;
    int unsigned bit_index;
  } flip_t;

  flip_t flip_q[$];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_backdoor
    always @(negedge clk) begin
      foreach (flip_q[index]) begin
        if (flip_q[index].bank == bank) begin
          dut.u_dir.g_bank[bank].u_bank.u_ram.g_flops.memory_q[flip_q[index].row][flip_q[index].bit_index] ^= 1'b1;
        end
      end
    end
  end

  // Flip one bit, or two for an uncorrectable error, of a line's way
  task automatic corrupt_way(input line_addr_t line, input bit double_error);
    int unsigned set;
    flip_t flip;
    set = set_of(line);
    flip.bank = set % BANKS;
    flip.row = set / BANKS;
    flip.bit_index = lines[line].way * CodeW;
    flip_q.push_back(flip);
    if (double_error) begin
      flip.bit_index++;
      flip_q.push_back(flip);
    end
    @(posedge clk);
    @(negedge clk);
    flip_q.delete();
  endtask

`ifndef DIR_EXD
  // Count the cycles in which an RLD access of either client waits for an
  // older access of the other
  longint unsigned rrt_wait_cycles;
  longint unsigned ise_wait_cycles;

  always @(posedge clk) begin
    if (rst_n) begin
      bit rrt_waits;
      bit ise_waits;
      rrt_waits = 1'b0;
      ise_waits = 1'b0;
      for (int slot = 0; slot < int'(RldSlots); slot++) begin
        if (dut.rrt_open_q[slot] && dut.rrt_wait_q[slot] != '0) rrt_waits = 1'b1;
      end
      for (int entry = 0; entry < 8; entry++) begin
        if (dut.ise_open_q[entry] && dut.ise_wait_q[entry] != '0) ise_waits = 1'b1;
      end
      if (rrt_waits) rrt_wait_cycles++;
      if (ise_waits) ise_wait_cycles++;
    end
  end
`endif

  // Stop a run that makes no progress
  always @(posedge clk) begin
    if (cycle > longint'(Watchdog)) fail("watchdog expired");
  end

  // ---------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------

  task automatic wait_idle();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 4) begin
      @(posedge clk);
      quiet++;
      for (int port = 0; port < int'(Ports); port++) begin
        if (send_q[port].size() != 0 || inflight_q[port].size() != 0 || req_valid[port]) quiet = 0;
      end
      if (clearing) quiet = 0;
      if (random_on && random_left != 0) quiet = 0;
    end
  endtask

  task automatic expect_no_errors(input string step);
    if (err_q.size() != 0) fail($sformatf("%s: %0d unexpected error reports", step, err_q.size()));
  endtask

  // Reset with a request held on port 0, which must be taken in the first
  // cycle after the sweep
  task automatic reset_and_sweep(input int unsigned cycles);
    longint start;
    longint done_cycle;
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    hold_request.op           = DIR_LOOKUP;
    hold_request.line         = make_line(64'h5A5, 3 % SETS);
    hold_request.state        = '0;
    hold_request.apply        = EXD_APPLY_NONE;
    hold_request.cancel       = 1'b0;
    hold_request.clear_random = 1'b0;
    hold_request.clear_all    = 1'b0;
    hold_request.clear_one    = 1'b0;
    hold_first                = 1'b1;
    first_accepted            = 1'b0;
    repeat (cycles) @(posedge clk);
    model_reset();
    rst_n <= 1'b1;
    start = cycle;
    while (!sweep_done) @(posedge clk);
    done_cycle = cycle;
    if (done_cycle - start < longint'(Rows))
      fail($sformatf("sweep took %0d cycles for %0d rows", done_cycle - start, Rows));
    repeat (2) @(posedge clk);
    if (!first_accepted) fail("held request not taken after the sweep");
    $display("[%0d] sweep done after %0d cycles, held request taken in its first cycle", cycle,
             done_cycle - start);
  endtask

  task automatic step_hazards();
    line_addr_t  line_a;
    line_addr_t  line_b;
    line_addr_t  line_c;
    int unsigned set;
    $display("[%0d] same-row hazards", cycle);
    set    = 5 % SETS;
    line_a = make_line(101, set);
    line_b = make_line(102, set);
    line_c = make_line(103, set);
    valid_percent = 100;

    // Allocate and mark two lines of one set, then update both back to back
    send(0, DIR_ALLOCATE, line_a, random_state(1));
    send(0, DIR_ALLOCATE, line_b, random_state(1));
    send(0, DIR_MARK, line_a, '0);
    send(0, DIR_MARK, line_b, '0);
    send(0, DIR_UPDATE, line_a, random_state(1));
    send(0, DIR_UPDATE, line_b, random_state(1));
    send(0, DIR_LOOKUP, line_a, '0);
    send(0, DIR_LOOKUP, line_b, '0);
    wait_idle();

    // Both ports on the same row in the same cycles
    for (int round = 0; round < 20; round++) begin
      send(0, DIR_UPDATE, line_a, random_state(1));
      send(Ports - 1, DIR_UPDATE, line_b, random_state(1));
      send(0, DIR_ALLOCATE, line_c, random_state(1));
      send(Ports - 1, DIR_MARK, line_c, '0);
      send(0, DIR_LOOKUP, line_b, '0);
      send(Ports - 1, DIR_LOOKUP, line_a, '0);
      send(0, DIR_UNMARK, line_c, '0);
      send(Ports - 1, DIR_CLEAR, line_c, '0);
    end
    wait_idle();

    // Consecutive accesses to different rows of one bank and to other banks
    for (int index = 0; index < 64; index++) begin
      send(index % Ports, DIR_ALLOCATE, make_line(64'(200 + index), (index * BANKS + 1) % SETS),
           random_state(1));
      send(index % Ports, DIR_LOOKUP, make_line(64'(200 + index), (index * BANKS + 1) % SETS), '0);
      send(index % Ports, DIR_CLEAR, make_line(64'(200 + index), (index * BANKS + 1) % SETS), '0);
    end
    wait_idle();
    expect_no_errors("hazards");
  endtask

  task automatic step_victims();
    int unsigned set;
    line_addr_t  lines_in_set[DIR_WAYS];
    line_addr_t  extra;
    $display("[%0d] victims and marks", cycle);
    set = 9 % SETS;
    valid_percent = 100;
    for (int way = 0; way < DIR_WAYS; way++) begin
      lines_in_set[way] = make_line(64'(300 + way), set);
      send(0, DIR_ALLOCATE, lines_in_set[way], random_state(1));
      send(0, DIR_UNMARK, lines_in_set[way], '0);
    end
    wait_idle();

    // Mark all but one way, alternating the ports
    for (int way = 0; way < DIR_WAYS; way++) begin
      if (way != 6) send(way % Ports, DIR_MARK, lines_in_set[way], '0);
    end
    extra = make_line(400, set);
    send(0, DIR_ALLOCATE, extra, random_state(1));
    wait_idle();
    if (!lines.exists(extra) || lines.exists(lines_in_set[6]))
      fail("the only unmarked way was not the victim");

    // A set with every way marked is full
    send(0, DIR_ALLOCATE, make_line(401, set), random_state(1));
    wait_idle();
    if (lines.exists(make_line(401, set))) fail("allocation in a fully marked set");

    // Unmark all and allocate again, with victims from the rotating pointer
    for (int way = 0; way < DIR_WAYS; way++) begin
      if (way != 6) send(way % Ports, DIR_UNMARK, lines_in_set[way], '0);
    end
    send(0, DIR_UNMARK, extra, '0);
    for (int index = 0; index < 40; index++) begin
      send(0, DIR_ALLOCATE, make_line(64'(500 + index), set), random_state(1));
      send(0, DIR_UNMARK, make_line(64'(500 + index), set), '0);
    end
    wait_idle();
    expect_no_errors("victims");
  endtask

  // Mark slots of the export directory: one per entry, cleared by entry,
  // and the cancel of a lookup already sent
  task automatic step_slots();
    int unsigned set;
    line_addr_t  line;
    $display("[%0d] mark slots and cancels", cycle);
    valid_percent = 100;
    unmark_all();
    wait_idle();

    // Every entry marks a line of its own, and all marks hold
    for (int index = 0; index < int'(HT_ENTRIES); index++) begin
      send(0, DIR_ALLOCATE, make_line(620, (index * BANKS) % SETS), random_state(1));
    end
    wait_idle();
    if (mark_slot.size() != int'(HT_ENTRIES)) fail($sformatf("%0d slots held", mark_slot.size()));
    for (int index = 0; index < int'(HT_ENTRIES); index++) begin
      send(0, DIR_LOOKUP, make_line(620, (index * BANKS) % SETS), '0);
    end
    wait_idle();

    // A marked line takes no change, and two entries can mark one way. The
    // line is marked again first, because an entry's old slot is cleared
    // when the entry is used again.
    send(0, DIR_MARK, make_line(620, 0), '0);
    send_apply(EXD_APPLY_SNP_INV, make_line(620, 0), '0, 1'b0);
    send(0, DIR_LOOKUP, make_line(620, 0), '0);
    wait_idle();
    if (!lines.exists(make_line(620, 0))) fail("a marked line was changed");

    // Clear the marks of one line, then of all
    send(0, DIR_UNMARK, make_line(620, 0), '0);
    send_apply(EXD_APPLY_SNP_INV, make_line(620, 0), '0, 1'b0);
    wait_idle();
    if (lines.exists(make_line(620, 0))) fail("an unmarked line was not changed");
    unmark_all();
    for (int index = 0; index < int'(HT_ENTRIES); index++) begin
      send(0, DIR_CLEAR, make_line(620, (index * BANKS) % SETS), '0);
    end
    wait_idle();

    // A cancelled lookup allocates nothing, and on a hit changes nothing
    set  = 13 % SETS;
    line = make_line(630, set);
    send_apply(EXD_APPLY_OWN, line, random_state(1), 1'b1);
    send(0, DIR_LOOKUP, line, '0);
    wait_idle();
    if (lines.exists(line)) fail("a cancelled lookup allocated");
    send(0, DIR_ALLOCATE, line, random_state(1));
    unmark_all();
    send_apply(EXD_APPLY_SNP_INV, line, '0, 1'b1);
    send(0, DIR_LOOKUP, line, '0);
    wait_idle();
    if (!lines.exists(line)) fail("a cancelled lookup changed its line");
    unmark_all();
    send(0, DIR_CLEAR, line, '0);
    wait_idle();
    expect_no_errors("mark slots");
  endtask

  // Update one line from both clients while the first of the two waits
  // behind a row hazard of its own client, at several spacings in both
  // orders, and work out the expected answers from the acceptance cycles
  task automatic step_client_order();
    int unsigned set;
    line_addr_t  line;
    line_addr_t  other;
    logic [7:0]  rrt_id;
    logic [7:0]  ise_id;
    longint      rrt_at;
    longint      ise_at;
    bit          ise_first;
    state_t      allocated;
    state_t      rrt_state;
    state_t      ise_state;
    state_t      expect_final;
    longint unsigned rrt_waits_before;
    longint unsigned ise_waits_before;
    $display("[%0d] one line updated by both clients", cycle);
`ifndef DIR_EXD
    rrt_waits_before = rrt_wait_cycles;
    ise_waits_before = ise_wait_cycles;
`endif
    valid_percent = 100;
    set       = 21 % SETS;
    line      = make_line(900, set);
    other     = make_line(901, set);
    allocated = state_t'(RLD_SHARED);
    rrt_state = state_t'(RLD_MODIFIED);
    ise_state = state_t'({NODE_W'(1), RLD_INVALID});
    for (int gap = -3; gap <= 3; gap++) begin
      send(0, DIR_ALLOCATE, line, allocated);
      send(0, DIR_ALLOCATE, other, allocated);
      wait_idle();
      if (gap >= 0) begin
        rrt_id = next_id[0] + 8'd1;
        ise_id = next_id[1];
        send(0, DIR_UPDATE, other, rrt_state);
        send(0, DIR_UPDATE, line, rrt_state);
        repeat (gap) @(posedge clk);
        send(1, DIR_UPDATE, line, ise_state);
        send(1, DIR_LOOKUP, line, '0);
      end else begin
        ise_id = next_id[1] + 8'd1;
        rrt_id = next_id[0];
        send(1, DIR_UPDATE, other, ise_state);
        send(1, DIR_UPDATE, line, ise_state);
        repeat (-gap) @(posedge clk);
        send(0, DIR_UPDATE, line, rrt_state);
        send(0, DIR_LOOKUP, line, '0);
      end
      wait_idle();

      // Check both answers and the final state against the acceptance order
      rrt_at = accepted_at[32'(rrt_id)];
      ise_at = accepted_at[256+32'(ise_id)];
      ise_first = ise_at <= rrt_at;
      expect_final = ise_first ? rrt_state : ise_state;
      $display("[%0d] spacing %0d: RRT update taken at %0d, ISE update at %0d", cycle, gap,
               rrt_at, ise_at);
      if (answer_log[256+32'(ise_id)].state != (ise_first ? allocated : rrt_state))
        fail($sformatf("spacing %0d: the ISE update found state %h", gap,
                       answer_log[256+32'(ise_id)].state));
      if (answer_log[32'(rrt_id)].state != (ise_first ? ise_state : allocated))
        fail($sformatf("spacing %0d: the RRT update found state %h", gap,
                       answer_log[32'(rrt_id)].state));
      if (!lines.exists(line) || lines[line].state != expect_final)
        fail($sformatf("spacing %0d: line left in the wrong state", gap));
      send(0, DIR_CLEAR, line, '0);
      send(0, DIR_CLEAR, other, '0);
      wait_idle();
    end
`ifndef DIR_EXD
    $display("[%0d] RRT accesses waited %0d cycles, ISE accesses %0d", cycle,
             rrt_wait_cycles - rrt_waits_before, ise_wait_cycles - ise_waits_before);
    if (rrt_wait_cycles == rrt_waits_before || ise_wait_cycles == ise_waits_before)
      fail("an access of one client never waited for the other");
`endif
    expect_no_errors("client order");
  endtask

  // Hold an allocation's answer in its reorder slot behind row-hazard
  // updates of another bank, and mark its victim from the ISE while it waits
  task automatic step_victim_before_ise();
    int unsigned set;
    int unsigned held_set;
    line_addr_t  lines_in_set[DIR_WAYS];
    line_addr_t  held;
    line_addr_t  incoming;
    logic [7:0]  allocate_id;
    $display("[%0d] victim known to the RRT before the ISE's answer", cycle);
    valid_percent = 100;
    set      = (4 * BANKS + 2) % SETS;
    held_set = (set + 1) % SETS;
    held     = make_line(950, held_set);
    incoming = make_line(960, set);

    // Empty both sets of lines left by earlier steps
    foreach (lines[line]) begin
      if (same_set(line, incoming) || same_set(line, held)) send(0, DIR_CLEAR, line, '0);
    end
    wait_idle();
    for (int way = 0; way < DIR_WAYS; way++) begin
      lines_in_set[way] = make_line(64'(970 + way), set);
      send(0, DIR_ALLOCATE, lines_in_set[way], state_t'(RLD_SHARED));
      send(0, DIR_UNMARK, lines_in_set[way], '0);
    end
    send(0, DIR_ALLOCATE, held, state_t'(RLD_SHARED));
    send(0, DIR_UNMARK, held, '0);
    wait_idle();

    // Leave only the last way unmarked, so that it is the victim
    for (int way = 0; way < DIR_WAYS - 1; way++) send(1, DIR_MARK, lines_in_set[way], '0);
    wait_idle();

    for (int index = 0; index < 5; index++) send(0, DIR_UPDATE, held, state_t'(RLD_SHARED));
    allocate_id = next_id[0] + 8'd5;
    accepted_at.delete(32'(allocate_id));
    send(0, DIR_ALLOCATE, incoming, state_t'(RLD_SHARED));
    while (!accepted_at.exists(32'(allocate_id))) @(posedge clk);
    send(1, DIR_MARK, lines_in_set[DIR_WAYS-1], '0);
    wait_idle();
    if (!lines.exists(incoming) || lines.exists(lines_in_set[DIR_WAYS-1]))
      fail("the unmarked way was not the victim");

    // Leave the set and the held row empty
    for (int way = 0; way < DIR_WAYS - 1; way++) send(1, DIR_UNMARK, lines_in_set[way], '0);
    wait_idle();
    for (int way = 0; way < DIR_WAYS - 1; way++) send(0, DIR_CLEAR, lines_in_set[way], '0);
    send(0, DIR_CLEAR, incoming, '0);
    send(0, DIR_CLEAR, held, '0);
    wait_idle();
    expect_no_errors("victim before the ISE");
  endtask

  // Hold one bank on a row hazard and check that the RRT port keeps taking
  // accesses to the other banks at one per cycle
  task automatic step_bank_hold();
    int unsigned others;
    longint first;
    longint last;
    $display("[%0d] one bank held, the others served", cycle);
    valid_percent = 100;
    others = 12;
    accept_cycle[0].delete();
    send(0, DIR_LOOKUP, make_line(800, 0), '0);
    send(0, DIR_LOOKUP, make_line(801, 0), '0);
    for (int unsigned index = 0; index < others; index++) begin
      send(0, DIR_LOOKUP, make_line(802, (index % (BANKS - 1) + 1) + BANKS * (index + 1)), '0);
    end
    wait_idle();
    first = accept_cycle[0][0];
    last  = accept_cycle[0][accept_cycle[0].size()-1];
    $display("[%0d] port 0 took %0d accesses in %0d cycles", cycle, others + 2,
             last - first + 64'd1);
    if (last - first + 1 > 64'(others + 2))
      fail("a held access in one bank stopped the accesses to the other banks");
    expect_no_errors("bank hold");
  endtask

  task automatic step_throughput();
    longint first;
    longint last;
    int unsigned count;
    $display("[%0d] throughput", cycle);
    valid_percent = 100;
    count = 256;
    for (int port = 0; port < int'(Ports); port++) accept_cycle[port].delete();
    for (int index = 0; index < int'(count); index++) begin
      for (int port = 0; port < int'(Ports); port++) begin
        if (BANKS > 1) send(port, DIR_LOOKUP, make_line(700, (index * BANKS + port) % SETS), '0);
        else send(port, DIR_LOOKUP, make_line(700, (index + port * count) % SETS), '0);
      end
    end
    wait_idle();
    for (int port = 0; port < int'(Ports); port++) begin
      first = accept_cycle[port][0];
      last  = accept_cycle[port][accept_cycle[port].size()-1];
      $display("[%0d] port %0d took %0d lookups in %0d cycles", cycle, port, count,
               last - first + 1);
      if (last - first + 1 > longint'(count) * ((BANKS > 1) ? 64'd1 : 64'(Ports)) + 4) begin
        fail("lookups to distinct rows did not issue one per cycle per bank");
      end
    end
  endtask

  task automatic step_random(input string name, input int unsigned ops, input int percent);
    $display("[%0d] random traffic %s: %0d operations", cycle, name, ops);
    valid_percent = percent;
    random_left   = ops;
    random_on     = 1'b1;
    wait_idle();
    random_on = 1'b0;
    $display("[%0d] %0d checked, %0d hits, %0d victims, %0d full, %0d unknown", cycle, checked,
             hits_seen, victims_seen, full_seen, unknown_seen);
  endtask

  // Arm an injection and let one update carry it
  task automatic inject_into(input line_addr_t line, input bit double_error);
    int unsigned pulses_before;
    pulses_before = injected_count;
    valid_percent = 100;
    inject_double <= double_error;
    inject        <= 1'b1;
    repeat (3) @(posedge clk);
    send(0, DIR_UPDATE, line, lines[line].state);
    wait_idle();
    inject <= 1'b0;
    repeat (3) @(posedge clk);
    if (injected_count != pulses_before + 1) fail("injection was not reported done exactly once");
  endtask

  // Clear every mark the model holds, from the port that set it
  task automatic unmark_all();
    if (IsExd) begin
      request_t clear;
      clear.op = DIR_UNMARK;
      clear.clear_all = 1'b1;
      clear.clear_one = 1'b0;
      clear.clear_random = 1'b0;
      clear.cancel = 1'b0;
      send_q[0].push_back(clear);
    end
    foreach (lines[line]) begin
      for (int port = 0; port < int'(Ports); port++) begin
        if (lines[line].marks[port]) send(port, DIR_UNMARK, line, '0);
      end
    end
    wait_idle();
  endtask

  task automatic step_ecc();
    int unsigned set;
    line_addr_t  line;
    line_addr_t  other;
    int unsigned way;
    err_event_t  report;
    $display("[%0d] correctable error", cycle);
    err_q.delete();
    set  = 11 % SETS;
    line = make_line(800, set);
    send(0, DIR_ALLOCATE, line, random_state(1));
    wait_idle();
    way = lines[line].way;
    inject_into(line, 1'b0);
    expect_no_errors("injection write");
    send(0, DIR_LOOKUP, line, '0);
    send(0, DIR_LOOKUP, line, '0);
    wait_idle();
    repeat (4) @(posedge clk);
    if (err_q.size() != 1) fail($sformatf("%0d reports for one correctable error", err_q.size()));
    report = err_q.pop_front();
    if (report.cls != ERR_DIR_CE || report.addr != pa_of(
            line
        ) || report.detail != {16'(1 << way), 16'(set)}) begin
      fail($sformatf("correctable report %s %h %h", report.cls.name(), report.addr, report.detail));
    end
    send(0, DIR_LOOKUP, line, '0);
    wait_idle();
    repeat (4) @(posedge clk);
    expect_no_errors("scrubbed row");

    $display("[%0d] uncorrectable error", cycle);
    other = make_line(801, set);
    send(0, DIR_ALLOCATE, other, random_state(1));
    send(0, DIR_UNMARK, other, '0);
    send(0, DIR_UNMARK, line, '0);
    wait_idle();
    way = lines[other].way;
    inject_into(other, 1'b1);
    model_remove(other);
    slot_dead[slot_of(set, way)] = 1'b1;
    send(0, DIR_LOOKUP, other, '0);
    send(0, DIR_LOOKUP, line, '0);
    send(0, DIR_LOOKUP, make_line(802, set), '0);
    wait_idle();
    repeat (4) @(posedge clk);
    if (err_q.size() != 1) fail($sformatf("%0d reports for one uncorrectable error", err_q.size()));
    report = err_q.pop_front();
    if (report.cls != ERR_DIR_UE || report.detail != {16'(1 << way), 16'(set)} ||
        report.addr != pa_of(
            line_addr_t'(set)
        )) begin
      fail($sformatf("uncorrectable report %s %h %h", report.cls.name(), report.addr, report.detail
           ));
    end

    // Fill the set past its size: the dead way is never handed out
    for (int index = 0; index < 40; index++) begin
      send(index % Ports, DIR_ALLOCATE, make_line(64'(900 + index), set), random_state(1));
      if (index % 3 == 0) send(0, DIR_UNMARK, make_line(64'(900 + index), set), '0);
    end
    wait_idle();
    if (slot_line.exists(slot_of(set, way))) fail("dead way reused");
    expect_no_errors("dead way");
  endtask

  function automatic bit report_is(input err_event_t report, input err_class_e cls, input pa_t addr,
                                   input int unsigned way, input int unsigned set);
    return report.cls == cls && report.addr == addr && report.detail == {16'(1 << way), 16'(set)};
  endfunction

  // One access finds a correctable and an uncorrectable way, and the next
  // access to the bank finds another error while both reports wait
  task automatic step_two_errors_in_one_row();
    int unsigned set;
    int unsigned next_set;
    line_addr_t  good;
    line_addr_t  bad;
    line_addr_t  other;
    int unsigned good_way;
    int unsigned bad_way;
    int unsigned other_way;
    err_event_t  report;
    $display("[%0d] correctable and uncorrectable ways in one row", cycle);
    valid_percent = 100;
    err_q.delete();
    set      = (16 * BANKS) % SETS;
    next_set = (17 * BANKS) % SETS;
    good     = make_line(1000, set);
    bad      = make_line(1001, set);
    other    = make_line(1002, next_set);
    send(0, DIR_ALLOCATE, good, random_state(1));
    send(0, DIR_ALLOCATE, bad, random_state(1));
    send(0, DIR_ALLOCATE, other, random_state(1));
    send(0, DIR_UNMARK, good, '0);
    send(0, DIR_UNMARK, bad, '0);
    send(0, DIR_UNMARK, other, '0);
    wait_idle();
    good_way  = lines[good].way;
    bad_way   = lines[bad].way;
    other_way = lines[other].way;
    corrupt_way(good, 1'b0);
    corrupt_way(bad, 1'b1);
    corrupt_way(other, 1'b0);
    model_remove(bad);
    slot_dead[slot_of(set, bad_way)] = 1'b1;
    send(0, DIR_LOOKUP, good, '0);
    send(0, DIR_LOOKUP, other, '0);
    wait_idle();
    repeat (8) @(posedge clk);
    if (err_q.size() != 3) fail($sformatf("%0d reports for three errors", err_q.size()));
    report = err_q.pop_front();
    if (!report_is(report, ERR_DIR_CE, pa_of(good), good_way, set))
      fail($sformatf("first report %s %h %h", report.cls.name(), report.addr, report.detail));
    report = err_q.pop_front();
    if (!report_is(report, ERR_DIR_UE, pa_of(line_addr_t'(set)), bad_way, set))
      fail($sformatf("second report %s %h %h", report.cls.name(), report.addr, report.detail));
    report = err_q.pop_front();
    if (!report_is(report, ERR_DIR_CE, pa_of(other), other_way, next_set))
      fail($sformatf("third report %s %h %h", report.cls.name(), report.addr, report.detail));
    send(0, DIR_LOOKUP, good, '0);
    send(0, DIR_LOOKUP, other, '0);
    wait_idle();
    repeat (8) @(posedge clk);
    expect_no_errors("scrubbed rows");
  endtask

  // Two banks find an error in the same cycle, one access from each port
  task automatic step_errors_in_two_banks();
    line_addr_t  first;
    line_addr_t  second;
    int unsigned first_set;
    int unsigned second_set;
    err_event_t  report;
    bit          first_seen;
    bit          second_seen;
    int unsigned last_port;
    $display("[%0d] errors in two banks in one cycle", cycle);
    last_port = Ports - 1;
    valid_percent = 100;
    err_q.delete();
    first_set  = (20 * BANKS) % SETS;
    second_set = (20 * BANKS + 1) % SETS;
    first      = make_line(1100, first_set);
    second     = make_line(1101, second_set);
    send(0, DIR_ALLOCATE, first, random_state(1));
    send(0, DIR_ALLOCATE, second, random_state(1));
    send(0, DIR_UNMARK, first, '0);
    send(0, DIR_UNMARK, second, '0);
    wait_idle();
    corrupt_way(first, 1'b0);
    corrupt_way(second, 1'b0);
    accept_cycle[0].delete();
    accept_cycle[last_port].delete();
    send(0, DIR_LOOKUP, first, '0);
    send(last_port, DIR_LOOKUP, second, '0);
    wait_idle();
    repeat (8) @(posedge clk);
    if (accept_cycle[0].size() != 1 || accept_cycle[last_port].size() != 1 ||
        accept_cycle[0][0] != accept_cycle[last_port][0]) begin
      fail("the two lookups were not taken in the same cycle");
    end
    if (err_q.size() != 2) fail($sformatf("%0d reports for two errors", err_q.size()));
    first_seen  = 1'b0;
    second_seen = 1'b0;
    while (err_q.size() > 0) begin
      report = err_q.pop_front();
      if (report_is(report, ERR_DIR_CE, pa_of(first), lines[first].way, first_set))
        first_seen = 1'b1;
      else if (report_is(report, ERR_DIR_CE, pa_of(second), lines[second].way, second_set))
        second_seen = 1'b1;
      else fail($sformatf("report %s %h %h", report.cls.name(), report.addr, report.detail));
    end
    if (!first_seen || !second_seen) fail("a bank's report is missing");
  endtask

  // Reset while traffic is in flight
  task automatic step_reset_in_traffic();
    $display("[%0d] reset in mid-traffic", cycle);
    valid_percent = 80;
    random_left   = 100000;
    random_on     = 1'b1;
    repeat (300 + rng.below(200)) @(posedge clk);
    random_on   = 1'b0;
    random_left = 0;
    for (int port = 0; port < int'(Ports); port++) send_q[port].delete();
    reset_and_sweep(3);
    wait_idle();
    expect_no_errors("reset");
  endtask

  initial begin
    rng            = new(64'($urandom()) + 1);
    rst_n          = 1'b0;
    inject         = 1'b0;
    inject_double  = 1'b0;
    random_on      = 1'b0;
    random_left    = 0;
    valid_percent  = 100;
    tag_pool       = 24;
    mark_percent   = 10;
    injected_count = 0;
    hold_first     = 1'b0;
    first_accepted = 1'b0;
    checked        = 0;
    bank_answers   = 0;
    victims_seen   = 0;
    full_seen      = 0;
    unknown_seen   = 0;
    hits_seen      = 0;
    cancels_seen   = 0;
    clears_seen    = 0;
    clearing       = 1'b0;
`ifndef DIR_EXD
    rrt_wait_cycles = 0;
    ise_wait_cycles = 0;
`endif
    req_apply      = EXD_APPLY_NONE;
    cancel_valid   = 1'b0;
    cancel_entry   = '0;
    clear_mask     = '0;
    for (int port = 0; port < int'(Ports); port++) begin
      next_id[port] = '0;
    end
    hot_sets = '{0, 1 % SETS, 2 % SETS, (SETS / 2 + 3) % SETS, SETS - 1, (BANKS * 7) % SETS};
    $display("[0] %s directory, %0d sets, %0d banks, %0d ports", IsExd ? "export" : "remote-line",
             SETS, BANKS, Ports);

    repeat (2) @(posedge clk);
    reset_and_sweep(5);
    expect_no_errors("sweep");

    step_hazards();
    if (!IsExd) step_client_order();
    if (!IsExd && BANKS > 1) step_victim_before_ise();
    step_victims();
    if (IsExd) step_slots();
    step_throughput();
    if (!IsExd && BANKS > 1) step_bank_hold();
    step_random("dense", RANDOM_OPS, 100);
    step_random("sparse", RANDOM_OPS / 4, 40);
    expect_no_errors("random");
    unmark_all();
    step_ecc();
    step_two_errors_in_one_row();
    if (Ports > 1 && BANKS > 1) step_errors_in_two_banks();
    hot_sets.push_back(11 % SETS);
    step_random("with a dead way", RANDOM_OPS / 4, 90);
    expect_no_errors("dead way traffic");
    step_reset_in_traffic();
    step_random("after reset", RANDOM_OPS / 4, 90);
    expect_no_errors("after reset");

    if (victims_seen == 0 || full_seen == 0 || unknown_seen == 0)
      fail("a response class was never reached");
    if (IsExd && (cancels_seen == 0 || clears_seen == 0))
      fail("no cancel or no slot clear was made");
    if (IsExd)
      $display("[%0d] %0d cancelled lookups, %0d slot clears", cycle, cancels_seen, clears_seen);
    $display("[%0d] %0d responses checked", cycle, checked);
    if (!IsExd) begin
      if (bank_answers == 0) fail("no RRT access was checked at its bank");
      $display("[%0d] %0d RRT accesses checked at their banks and again in request order", cycle,
               bank_answers);
    end
    pass();
    $finish;
  end

endmodule
