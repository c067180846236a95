// Socket model: four MESI caches, memory, ordering point and socket link

typedef enum int {
  LT_CORE_LOAD,
  LT_CORE_STORE,
  LT_CTRL_READ
} tb_ltxn_kind_e;

typedef enum int {
  LP_SNOOP,
  LP_MEMORY
} tb_ltxn_phase_e;

// Ordering point transaction on a local line
class tb_ltxn;
  tb_ltxn_kind_e kind;
  tb_ltxn_phase_e phase;
  longint unsigned ready_at;
  tb_cop op;
  sl_msg_t request;
  bit defer_sent;
endclass

// Socket view of one line
class tb_sline;
  line_addr_t line;
  bit local_line;
  mesi_e core_state[4];
  line_data_t data;
  tb_poison_t data_poison;
  bit dirty;
  // Remote lines: permission granted by the controller. Local lines: what the
  // controller may hold.
  mesi_e perm;
  line_data_t memory;
  tb_poison_t memory_poison;
  // Remote line requests outstanding
  int reads_out;
  bit own_out;
  bit upgrade_out;
  bit upgrade_lost;
  bit wb_out;
  bit evict_out;
  line_data_t wb_data;
  tb_poison_t wb_poison;
  int compack_unsent;
  // Local line ordering point
  tb_ltxn txn;
  bit snoop_out;
  bit compack_wait;
  int ctrl_queued;

  function bit any_core();
    foreach (core_state[c]) if (core_state[c] != MESI_I) return 1;
    return 0;
  endfunction

  function int holders_except(int core);
    int count;
    count = 0;
    foreach (core_state[c]) if (c != core && core_state[c] != MESI_I) count++;
    return count;
  endfunction

  function bit remote_busy();
    return reads_out != 0 || own_out || wb_out || evict_out;
  endfunction
endclass

// Request or snoop the socket has sent and not yet seen answered
class tb_sreq;
  sl_op_e opcode;
  sl_tag_t tag;
  line_addr_t line;
  tb_cop op;
  longint unsigned sent;
  // Cycle in which the last beat of a WbMtoI or UcWr left
  longint unsigned data_sent;
  int waited_rsp;
  int waited_dat;
  bit first_seen;
  bit deferred;
  int beats;
  line_data_t data;
  bit poison;
endclass

// Read completion from the controller, from the flit that carries it until
// its CompAck has reached the controller's port
class tb_owed;
  int tag;
  line_addr_t line;
  longint unsigned ack_left;
endclass

// Response message or data beat, kept in arrival order
typedef struct packed {
  logic is_data;
  sl_msg_t msg;
  sl_dat_t dat;
} tb_rx_item_t;

// Data arriving from the controller, collected by kind and tag
class tb_beats;
  int count;
  line_data_t data;
  bit poison;
  tb_poison_t mask;
  mesi_e state;
  bit error;
endclass

class tb_socket;
  int node;
  tb_ref model;
  tb_rng rng;

  // Settings
  int mem_latency = 20;
  int rx_stall_pct[4] = '{0, 0, 0, 0};
  bit rx_hold[4] = '{0, 0, 0, 0};
  // Input channels held for a burst of up to rx_burst_max[ch] cycles, started
  // with rx_burst_permille per cycle, so that the controller runs out of credit
  int rx_burst_permille = 0;
  int rx_burst_max[4] = '{16, 16, 40, 40};
  int rx_burst_left[4];
  int tx_idle_pct = 0;
  bit tx_hold[3] = '{0, 0, 0};
  int defer_pct = 100;
  int rx_capacity[4] = '{6, 6, 6, 4};
  // Keep a controller read of a line in its REQ buffer, credit and all, while
  // the socket's own snoop of that line is unanswered
  bit hold_read_behind_snoop = 0;
  // Keep the requests behind such a read in their buffers too
  bit hold_behind_read = 0;
  bit held_deferred[int];
  // Return each RSP credit up to this many cycles after its buffer is freed
  int rsp_return_max = 0;
  longint unsigned rsp_due[$];
  // The same for REQ credits
  int req_return_max = 0;
  longint unsigned req_due[$];
  longint unsigned req_late;
  // The same for SNP and DAT credits
  int snp_return_max = 0;
  longint unsigned snp_due[$];
  longint unsigned snp_late;
  int dat_return_max = 0;
  longint unsigned dat_due[$];
  longint unsigned dat_late;
  int first_rsp_bound = SL_FIRST_RSP_BOUND;
  int completion_bound = REQ_COMPLETION_BOUND;
  // Cycles of wire between this model and the controller's ports, each way
  int wire_delay = 0;
  // SNP credit returns withheld for a phase of snp_phase_min to snp_phase_max
  // cycles, started with snp_phase_permille per cycle
  int snp_phase_permille = 0;
  int snp_phase_min = 60;
  int snp_phase_max = 300;
  int snp_phase_left;
  // Offer the socket's credits right after reset instead of after the controller's
  bit early_credits = 0;
  // Answer a snoop of a line held in M by first sending WbMtoI for it
  bit wb_on_snoop = 0;
  bit wb_on_snoop_any = 0;
  line_addr_t wb_on_snoop_line;
  // Issue a core operation in the cycle a snoop of the line is answered
  bit act_on_snoop = 0;
  line_addr_t act_on_snoop_line;
  int act_on_snoop_core;
  tb_op_kind_e act_on_snoop_kind;
  tb_cop act_on_snoop_op;
  // CompAcks of these lines and Cmps of controller writebacks of these lines
  // are held until released
  bit compack_hold[line_addr_t];
  bit wb_cmp_hold[line_addr_t];
  // Write beats wait this many cycles after their message, and other beats
  // may pass them
  int wr_hold_cycles = 0;

  // Uncached operations in socket order, up to uc_window outstanding
  tb_cop uc_script[$];
  int uc_window = 4;
  int uc_outstanding;
  // Uncached target: device registers, operations from the controller in
  // arrival order, and the interrupts delivered
  longint unsigned uc_regs[pa_t];
  bit uc_reg_poison[pa_t];
  sl_msg_t uc_target_q[$];
  longint unsigned uc_target_ready[$];
  bit uc_wr_expected[int];
  longint unsigned uc_wr_data[int];
  bit uc_wr_poison[int];
  bit uc_defer_unsent[int];
  int uc_latency = 6;
  sl_msg_t interrupts[$];

  // Lines whose requests may be refused or answered with an error, and local
  // lines sent to the controller as if they were remote
  bit error_ok[line_addr_t];
  bit force_remote[line_addr_t];

  // Streaming reads of remote lines, many outstanding, for the throughput test
  line_addr_t stream_lines[$];
  int stream_window = 0;
  int stream_outstanding;
  longint unsigned stream_done;
  longint unsigned stream_latency_sum;
  int stream_core;

  // Random traffic
  bit random_on = 0;
  int random_ops_left = 0;
  line_addr_t random_lines[$];
  int store_pct = 35;
  int evict_pct = 15;
  int poison_pct = 0;
  // Chance that a core evicts the remote line it has just stored to
  int writeback_pct = 0;
  // Chance that a core evicts the remote line it has just loaded
  int clean_evict_pct = 0;
  tb_cop last_drawn[4];

  // Line and request state
  tb_sline lines[line_addr_t];
  tb_sreq sreqs[int];
  bit tags_held[int];
  int open_beat_tag;
  sl_dat_op_e open_beat_op;
  longint unsigned ctrl_cmp_sent[int];
  int ctrl_cmp_waited[int];
  bit ctrl_snoop_open[line_addr_t];
  line_addr_t ctrl_snoop_tag[int];
  int ctrl_request_open[line_addr_t];
  longint unsigned ctrl_read_at[line_addr_t];
  tb_beats in_beats[string];
  tb_cop current[4];
  tb_cop script[4][$];
  tb_ltxn ctrl_txns[$];
  int next_tag;
  int next_snoop_tag;
  longint unsigned write_count;
  sl_msg_t wb_msgs[int];
  line_data_t wb_datas[int];
  tb_poison_t wb_poisons[int];
  line_addr_t ctrl_compack[int];
  bit wb_crossed[int];
  bit ctrl_compack_optional[int];
  sl_msg_t held_compacks[$];
  sl_msg_t held_cmps[$];
  // Lines whose snoop answer carried data, seen at the flit that brought it
  bit snoop_data_in[line_addr_t];
  bit data_answer_seen[line_addr_t];
  // Controller snoops answered with the data of an outstanding WbMtoI
  int wb_answers[line_addr_t];
  longint unsigned snoop_answer_token[line_addr_t];

  // Link state
  bit link_up;
  bit credits_offered;
  int tx_credit[4];
  int granted[4];
  int to_return[4];
  // Credits returned and taken so far, and the totals returned after each
  // of the last few flits, to tell what the controller held at each edge
  longint unsigned credit_given[4];
  longint unsigned credit_taken[4];
  longint unsigned given_history[4][$];
  sl_msg_t rx_msg_q[3][$];
  tb_rx_item_t rx_rsp_q[$];
  sl_msg_t tx_msg_q[3][$];
  sl_dat_t tx_dat_q[$];
  longint unsigned tx_dat_ready[$];
  bit tx_beat_open;
  int tx_open_index;
  // Read completions whose CompAck has not yet reached the controller
  tb_owed owed[$];

  // Statistics
  longint unsigned flits_sent;
  longint unsigned flits_received;
  longint unsigned requests_sent;
  longint unsigned snoops_answered;
  longint unsigned ops_done;
  longint unsigned wb_while_snoop_open;
  longint unsigned wb_across_snoop;
  longint unsigned snoop_data_answers;
  longint unsigned answer_left_at[line_addr_t];
  longint unsigned compacks_held;
  longint unsigned defers;
  int ctrl_writebacks[line_addr_t];
  longint unsigned use_once;
  longint unsigned dataless_grants;
  longint unsigned errors_seen;
  longint unsigned errors_deferred;
  // Snoop answers with the error flag, which only lines in error_ok may get
  longint unsigned snoop_errors;
  longint unsigned poisoned_sent;
  longint unsigned poisoned_received;
  longint unsigned uc_sent;
  longint unsigned uc_performed;
  longint unsigned uc_posted_defers;
  longint unsigned cmp_passed_wr;
  longint unsigned read_hold_cycles;
  longint unsigned rsp_late;
  // Stimulus reached: core operations by locality and kind, messages by
  // opcode in each direction, and edges at which the controller held no
  // credit of a channel while the socket had something of it waiting
  longint unsigned ops_issued[2][3];
  longint unsigned sent_ops[int];
  longint unsigned received_ops[int];
  longint unsigned ctrl_starved[4];
  longint unsigned socket_starved[4];

  function new(int node_id, tb_ref model_in, longint unsigned seed);
    node  = node_id;
    model = model_in;
    rng   = new(seed);
    reset();
  endfunction

  // Restart with the machine
  function void reset();
    lines.delete();
    sreqs.delete();
    tags_held.delete();
    ctrl_cmp_sent.delete();
    ctrl_cmp_waited.delete();
    ctrl_snoop_open.delete();
    ctrl_snoop_tag.delete();
    ctrl_writebacks.delete();
    ctrl_request_open.delete();
    ctrl_read_at.delete();
    open_beat_tag = -1;
    in_beats.delete();
    ctrl_txns.delete();
    rsp_due.delete();
    req_due.delete();
    snp_due.delete();
    dat_due.delete();
    held_deferred.delete();
    foreach (current[c]) begin
      current[c] = null;
      script[c].delete();
    end
    for (int ch = 0; ch < 4; ch++) begin
      tx_credit[ch] = 0;
      granted[ch]   = 0;
      to_return[ch] = 0;
      credit_given[ch] = 0;
      credit_taken[ch] = 0;
      given_history[ch].delete();
    end
    snp_phase_left = 0;
    foreach (last_drawn[c]) last_drawn[c] = null;
    for (int ch = 0; ch < 3; ch++) begin
      rx_msg_q[ch].delete();
      tx_msg_q[ch].delete();
    end
    rx_rsp_q.delete();
    tx_dat_q.delete();
    tx_dat_ready.delete();
    tx_beat_open = 0;
    owed.delete();
    uc_script.delete();
    uc_outstanding = 0;
    uc_regs.delete();
    uc_reg_poison.delete();
    uc_target_q.delete();
    uc_target_ready.delete();
    uc_wr_expected.delete();
    uc_wr_data.delete();
    uc_wr_poison.delete();
    uc_defer_unsent.delete();
    interrupts.delete();
    wr_hold_cycles = 0;
    wb_msgs.delete();
    wb_datas.delete();
    wb_poisons.delete();
    wb_crossed.delete();
    ctrl_compack.delete();
    ctrl_compack_optional.delete();
    held_compacks.delete();
    held_cmps.delete();
    snoop_data_in.delete();
    data_answer_seen.delete();
    wb_answers.delete();
    snoop_answer_token.delete();
    compack_hold.delete();
    wb_cmp_hold.delete();
    answer_left_at.delete();
    for (int ch = 0; ch < 3; ch++) tx_hold[ch] = 0;
    wb_on_snoop = 0;
    wb_on_snoop_any = 0;
    act_on_snoop = 0;
    link_up = 0;
    credits_offered = 0;
    next_tag = 0;
    next_snoop_tag = 0;
    random_on = 0;
    error_ok.delete();
    force_remote.delete();
    stream_lines.delete();
    stream_window = 0;
    stream_outstanding = 0;
    stream_done = 0;
    stream_latency_sum = 0;
    stream_core = 0;
    foreach (rx_burst_left[ch]) rx_burst_left[ch] = 0;
  endfunction

  function longint unsigned sent_count(sl_op_e opcode);
    return sent_ops.exists(int'(opcode)) ? sent_ops[int'(opcode)] : 0;
  endfunction

  function longint unsigned received_count(sl_op_e opcode);
    return received_ops.exists(int'(opcode)) ? received_ops[int'(opcode)] : 0;
  endfunction

  function int agent_of(int core);
    return node * 4 + core;
  endfunction

  function tb_sline get_line(line_addr_t line);
    tb_sline entry;
    if (lines.exists(line)) return lines[line];
    entry = new();
    entry.line = line;
    entry.local_line = tb_home_of(line) == node && !force_remote.exists(line);
    foreach (entry.core_state[c]) entry.core_state[c] = MESI_I;
    entry.perm   = MESI_I;
    entry.memory = tb_pattern(tb_init_token(line));
    entry.data   = entry.memory;
    entry.memory_poison = '0;
    entry.data_poison = '0;
    lines[line]  = entry;
    return entry;
  endfunction

  function void set_core(tb_sline entry, int core, mesi_e state);
    if (entry.core_state[core] == state) return;
    entry.core_state[core] = state;
    model.set_state(agent_of(core), entry.line, state);
  endfunction

  // Queue a core operation; directed tests use this
  function tb_cop push_op(int core, tb_op_kind_e kind, line_addr_t line);
    tb_cop op;
    op = new();
    op.agent = agent_of(core);
    op.core = core;
    op.kind = kind;
    op.line = line;
    script[core].push_back(op);
    return op;
  endfunction

  // True once a request of this kind for the line has left the socket
  function bit request_left(sl_op_e opcode, line_addr_t line);
    foreach (sreqs[tag])
    if (sreqs[tag].opcode == opcode && sreqs[tag].line == line && sreqs[tag].sent != 0) return 1;
    return 0;
  endfunction

  function mesi_e core_state(int core, line_addr_t line);
    if (!lines.exists(line)) return MESI_I;
    return lines[line].core_state[core];
  endfunction

  function bit idle();
    if (random_on && random_ops_left > 0) return 0;
    foreach (current[c]) if (current[c] != null || script[c].size() != 0) return 0;
    if (stream_lines.size() != 0 || stream_outstanding != 0) return 0;
    if (uc_script.size() != 0 || uc_outstanding != 0 || uc_target_q.size() != 0) return 0;
    return ctrl_txns.size() == 0;
  endfunction

  // Poison the memory copy of a local line that no agent caches
  function void poison_line(line_addr_t line, tb_poison_t poison);
    tb_sline entry;
    entry = get_line(line);
    if (!entry.local_line || entry.any_core() || entry.perm != MESI_I || entry.txn != null)
      tb_fail($sformatf("socket %0d cannot poison line %h in use", node, line));
    entry.memory_poison = poison;
    model.poison_memory(line, tb_token_of(entry.memory), poison);
  endfunction

  // ---------------------------------------------------------------------
  // Link transmit helpers
  // ---------------------------------------------------------------------

  function sl_msg_t make_msg(sl_op_e opcode, int tag, line_addr_t line, mesi_e state);
    sl_msg_t msg;
    msg = '0;
    msg.valid = 1;
    msg.opcode = opcode;
    msg.tag = sl_tag_t'(tag);
    msg.addr = pa_of(line);
    msg.state = state;
    return msg;
  endfunction

  function void send_msg(sl_msg_t msg);
    if (tb_verbose)
      tb_note($sformatf(
              "socket %0d queues %s tag %0d line %h state %s",
              node,
              msg.opcode.name(),
              msg.tag,
              line_of(
                  msg.addr
              ),
              msg.state.name()
              ));
    tx_msg_q[sl_chan_of(msg.opcode)].push_back(msg);
  endfunction

  function void send_data(sl_dat_op_e opcode, int tag, mesi_e state, line_data_t data,
                         tb_poison_t poison = '0);
    sl_dat_t beat;
    if (poison != 0) poisoned_sent++;
    for (int b = 0; b < BEATS_PER_LINE; b++) begin
      beat = '0;
      beat.valid = 1;
      beat.opcode = opcode;
      beat.tag = sl_tag_t'(tag);
      beat.beat = BEAT_IDX_W'(b);
      beat.state = state;
      beat.poison = poison[b];
      beat.data = data[b*BEAT_W+:BEAT_W];
      push_beat(beat);
    end
  endfunction

  // One-beat transfer of uncached data, the eight bytes in bits 63:0
  function void send_uc_beat(sl_dat_op_e opcode, int tag, longint unsigned data, bit poison,
                             bit error = 0);
    sl_dat_t beat;
    if (poison) poisoned_sent++;
    beat = '0;
    beat.valid = 1;
    beat.opcode = opcode;
    beat.tag = sl_tag_t'(tag);
    beat.state = MESI_I;
    beat.poison = poison;
    beat.error = error;
    beat.data[63:0] = data;
    push_beat(beat);
  endfunction

  function void push_beat(sl_dat_t beat);
    tx_dat_q.push_back(beat);
    tx_dat_ready.push_back(beat.opcode == SL_DAT_WR ? tb_cycle + longint'(wr_hold_cycles) : 0);
  endfunction

  function int alloc_tag();
    for (int i = 0; i < TB_SREQ_TAGS; i++) begin
      int tag;
      tag = (next_tag + i) % TB_SREQ_TAGS;
      if (!sreqs.exists(tag) && !tags_held.exists(tag)) begin
        next_tag = (tag + 1) % TB_SREQ_TAGS;
        return tag;
      end
    end
    return -1;
  endfunction

  function int alloc_snoop_tag();
    for (int i = 0; i < TB_SSNP_TAGS; i++) begin
      int tag;
      tag = TB_SSNP_TAG0 + (next_snoop_tag + i) % TB_SSNP_TAGS;
      if (!sreqs.exists(tag)) begin
        next_snoop_tag = (tag - TB_SSNP_TAG0 + 1) % TB_SSNP_TAGS;
        return tag;
      end
    end
    return -1;
  endfunction

  function tb_sreq issue_request(sl_op_e opcode, line_addr_t line, tb_cop op, bit snoop);
    tb_sreq request;
    int tag;
    tag = snoop ? alloc_snoop_tag() : alloc_tag();
    if (tag < 0) return null;
    request = new();
    request.opcode = opcode;
    request.tag = sl_tag_t'(tag);
    request.line = line;
    request.op = op;
    request.sent = 0;
    sreqs[tag] = request;
    send_msg(make_msg(opcode, tag, line, MESI_I));
    requests_sent++;
    if (tb_verbose)
      tb_note($sformatf("socket %0d sends %s tag %0d line %h", node, opcode.name(), tag, line));
    return request;
  endfunction

  // ---------------------------------------------------------------------
  // Remote lines: completions from the controller
  // ---------------------------------------------------------------------

  function void first_response(tb_sreq request, string what);
    if (request.first_seen) return;
    request.first_seen = 1;
  endfunction

  function void queue_compack(tb_sreq request);
    sl_msg_t msg;
    tb_sline entry;
    if (!(request.opcode inside {SL_RD_SHARED, SL_RD_OWN, SL_UPGRADE})) return;
    msg = make_msg(SL_COMP_ACK, int'(request.tag), request.line, MESI_I);
    if (compack_hold.exists(request.line)) begin
      held_compacks.push_back(msg);
      compacks_held++;
    end else begin
      send_msg(msg);
    end
    tags_held[int'(request.tag)] = 1;
    entry = get_line(request.line);
    entry.compack_unsent++;
  endfunction

  // Send the CompAcks held for one line
  function void release_compacks(line_addr_t line);
    compack_hold.delete(line);
    for (int i = 0; i < held_compacks.size(); i++) begin
      if (line_of(held_compacks[i].addr) != line) continue;
      send_msg(held_compacks[i]);
      held_compacks.delete(i);
      i--;
    end
  endfunction

  // Send the Cmps held for controller writebacks of one line
  function void release_wb_cmps(line_addr_t line);
    wb_cmp_hold.delete(line);
    for (int i = 0; i < held_cmps.size(); i++) begin
      if (line_of(held_cmps[i].addr) != line) continue;
      ctrl_request_open.delete(line);
      send_msg(held_cmps[i]);
      held_cmps.delete(i);
      i--;
    end
  endfunction

  function int held_wb_cmps(line_addr_t line);
    int count;
    count = 0;
    foreach (held_cmps[i]) if (line_of(held_cmps[i].addr) == line) count++;
    return count;
  endfunction

  // Data or Cmp completing one of the socket's own requests
  function void complete_request(tb_sreq request, bit with_data, line_data_t data, mesi_e state,
                                 bit error, tb_poison_t poison = '0);
    tb_sline entry;
    tb_cop   op;
    entry = get_line(request.line);
    op = request.op;
    first_response(request, "completion");
    if (error || request.poison && error_ok.exists(request.line)) begin
      complete_error(request, with_data, state, error);
      return;
    end
    if (state == MESI_E)
      tb_fail($sformatf("socket %0d %s line %h granted E", node, request.opcode.name(), request.line
              ));
    if (request.opcode == SL_RD_SHARED && state == MESI_M)
      tb_fail($sformatf("socket %0d RdShared line %h granted M", node, request.line));
    if (request.opcode inside {SL_RD_SHARED, SL_RD_OWN, SL_UPGRADE} && !request.deferred)
      tb_fail($sformatf(
              "socket %0d %s line %h completed without a Defer",
              node,
              request.opcode.name(),
              request.line
              ));
    if (tb_verbose)
      tb_note($sformatf(
              "socket %0d completion %s tag %0d line %h state %s data %0d",
              node,
              request.opcode.name(),
              request.tag,
              request.line,
              state.name(),
              with_data
              ));
    case (request.opcode)
      SL_RD_SHARED: begin
        if (!with_data)
          tb_fail($sformatf("socket %0d RdShared line %h completed without data", node, request.line
                  ));
        entry.reads_out--;
        model.check_load(op, data, poison);
        if (state == MESI_I) begin
          use_once++;
        end else begin
          if (entry.any_core() && (entry.data != data || entry.data_poison != poison))
            tb_fail($sformatf(
                    "socket %0d line %h: grant data %h differs from the copy held",
                    node,
                    request.line,
                    tb_token_of(
                        data
                    )
                    ));
          if (!entry.any_core()) begin
            entry.data = data;
            entry.data_poison = poison;
          end
          if (state == MESI_M) begin
            entry.perm = MESI_M;
            set_core(entry, op.core, entry.holders_except(op.core) == 0 ? MESI_E : MESI_S);
          end else begin
            if (entry.perm == MESI_I) entry.perm = MESI_S;
            set_core(entry, op.core, MESI_S);
          end
        end
        finish_op(op);
      end
      SL_RD_OWN, SL_UPGRADE: begin
        if (state != MESI_M)
          tb_fail($sformatf(
                  "socket %0d %s line %h granted %s",
                  node,
                  request.opcode.name(),
                  request.line,
                  state.name()
                  ));
        if (!with_data) begin
          dataless_grants++;
          if (request.opcode != SL_UPGRADE || entry.upgrade_lost || entry.perm != MESI_S)
            tb_fail($sformatf(
                    "socket %0d %s line %h granted M without data after losing its copy",
                    node,
                    request.opcode.name(),
                    request.line
                    ));
        end else begin
          model.check_grant(op, data, poison);
          entry.data = data;
          entry.data_poison = poison;
        end
        entry.own_out = 0;
        entry.upgrade_out = 0;
        entry.upgrade_lost = 0;
        entry.perm = MESI_M;
        foreach (entry.core_state[c]) if (c != op.core) set_core(entry, c, MESI_I);
        set_core(entry, op.core, MESI_M);
        perform_store(entry, op);
        finish_op(op);
      end
      SL_WB_MTOI, SL_EVICT: begin
        if (with_data || state != MESI_I)
          tb_fail($sformatf(
                  "socket %0d %s line %h completed with data or state %s",
                  node,
                  request.opcode.name(),
                  request.line,
                  state.name()
                  ));
        entry.wb_out = 0;
        entry.evict_out = 0;
        finish_op(op);
      end
      default:
      tb_fail($sformatf("socket %0d completion for unexpected %s", node, request.opcode.name()));
    endcase
    queue_compack(request);
  endfunction

  // Refused or failed request: state I, poisoned data for a read, no value
  function void complete_error(tb_sreq request, bit with_data, mesi_e state, bit error);
    tb_sline entry;
    tb_cop   op;
    entry = get_line(request.line);
    op = request.op;
    if (!error_ok.exists(request.line))
      tb_fail(
          $sformatf(
          "socket %0d %s line %h completed with an error", node, request.opcode.name(), request.line
          ));
    if (error && state != MESI_I)
      tb_fail($sformatf(
              "socket %0d error completion of %s line %h in state %s",
              node,
              request.opcode.name(),
              request.line,
              state.name()
              ));
    if (error && request.opcode inside {SL_RD_SHARED, SL_RD_OWN, SL_UPGRADE} &&
        !(with_data && request.poison))
      tb_fail($sformatf(
              "socket %0d error completion of %s line %h without poisoned data",
              node,
              request.opcode.name(),
              request.line
              ));
    errors_seen++;
    if (request.deferred) errors_deferred++;
    tb_note($sformatf(
            "socket %0d %s line %h completed with %s%s",
            node,
            request.opcode.name(),
            request.line,
            error ? "an error" : "poisoned data",
            request.deferred ? " after its Defer" : ", no Defer"
            ));
    case (request.opcode)
      SL_RD_SHARED: entry.reads_out--;
      SL_RD_OWN, SL_UPGRADE: begin
        entry.own_out = 0;
        entry.upgrade_out = 0;
        entry.upgrade_lost = 0;
      end
      default: begin
        entry.wb_out = 0;
        entry.evict_out = 0;
      end
    endcase
    if (op != null) op.failed = 1;
    finish_op(op);
    queue_compack(request);
  endfunction

  // Answer to a snoop the socket sent for a local line
  function void snoop_answered(tb_sreq request, bit with_data, line_data_t data, mesi_e state,
                              tb_poison_t poison = '0);
    tb_sline entry;
    entry = get_line(request.line);
    if (!entry.snoop_out || entry.txn == null)
      tb_fail($sformatf(
              "socket %0d snoop answer for line %h with no snoop outstanding", node, request.line));
    if (request.opcode == SL_SNP_INV && state != MESI_I)
      tb_fail($sformatf(
              "socket %0d SnpInv line %h answered with state %s", node, request.line, state.name()
              ));
    if (request.opcode == SL_SNP_DATA && state == MESI_M)
      tb_fail($sformatf("socket %0d SnpData line %h answered keeping M", node, request.line));
    snoop_data_in.delete(request.line);
    if (with_data) begin
      if (!tb_pattern_ok(data))
        tb_fail($sformatf("socket %0d snoop data for line %h is torn", node, request.line));

      // A data answer after the controller's writeback was applied repeats it
      if (entry.perm != MESI_M && data != entry.memory)
        tb_fail($sformatf(
                "socket %0d snoop of line %h answered with data %h, memory after the controller's writeback holds %h",
                node,
                request.line,
                tb_token_of(
                    data
                ),
                tb_token_of(
                    entry.memory
                )
                ));
      entry.memory = data;
      entry.memory_poison = poison;
      snoop_answer_token[request.line] = tb_token_of(data);
      data_answer_seen[request.line] = 1;
      snoop_data_answers++;
    end else if (entry.perm == MESI_M) begin
      tb_fail($sformatf(
              "socket %0d snoop of line %h held in M by the controller answered without data",
              node,
              request.line
              ));
    end
    entry.perm = state;
    entry.snoop_out = 0;
    if (tb_verbose)
      tb_note($sformatf(
              "socket %0d snoop line %h answered state %s data %0d",
              node,
              request.line,
              state.name(),
              with_data
              ));
    entry.txn.phase = LP_MEMORY;
    entry.txn.ready_at = tb_cycle;
  endfunction

  // ---------------------------------------------------------------------
  // Receive side
  // ---------------------------------------------------------------------

  function void receive_rsp(sl_msg_t msg);
    tb_sreq request;
    int tag;
    tag = int'(msg.tag);
    if (msg.opcode == SL_COMP_ACK) begin
      receive_compack(msg);
      return;
    end
    if (!sreqs.exists(tag))
      tb_fail($sformatf(
              "socket %0d got %s for tag %0d line %h with nothing outstanding",
              node,
              msg.opcode.name(),
              tag,
              line_of(
                  msg.addr
              )
              ));
    request = sreqs[tag];
    if (line_of(msg.addr) != request.line && msg.opcode != SL_DEFER &&
        !(request.opcode inside {SL_UC_RD, SL_UC_WR, SL_INT_MSG}))
      tb_fail($sformatf(
              "socket %0d got %s tag %0d for line %h, request was for %h",
              node,
              msg.opcode.name(),
              tag,
              line_of(
                  msg.addr
              ),
              request.line
              ));
    case (msg.opcode)
      SL_DEFER: begin
        if (request.deferred) tb_fail($sformatf("socket %0d second Defer for tag %0d", node, tag));
        if (request.opcode inside {SL_UC_WR, SL_INT_MSG}) uc_posted_defers++;
        request.deferred = 1;
        defers++;
        first_response(request, "Defer");
      end
      SL_CMP: begin
        sreqs.delete(tag);
        if (request.opcode inside {SL_UC_RD, SL_UC_WR, SL_INT_MSG})
          complete_uc(request, 0, 0, 0, msg.error);
        else complete_request(request, 0, '0, msg.state, msg.error);
      end
      SL_RSP_I, SL_RSP_S: begin
        if (tag < TB_SSNP_TAG0)
          tb_fail($sformatf("socket %0d got %s for request tag %0d", node, msg.opcode.name(), tag));
        if (msg.error) begin
          if (msg.opcode != SL_RSP_I)
            tb_fail($sformatf("socket %0d got %s with the error flag for line %h", node,
                              msg.opcode.name(), request.line));
          if (!error_ok.exists(request.line))
            tb_fail($sformatf("socket %0d snoop of line %h answered with an error", node,
                              request.line));
          snoop_errors++;
          errors_seen++;
        end
        sreqs.delete(tag);
        snoop_answered(request, 0, '0, msg.opcode == SL_RSP_S ? MESI_S : MESI_I);
      end
      default:
      tb_fail($sformatf("socket %0d unexpected %s on the response channel", node, msg.opcode.name()
              ));
    endcase
  endfunction

  function void receive_compack(sl_msg_t msg);
    int tag;
    tag = int'(msg.tag);
    if (!ctrl_compack.exists(tag) || ctrl_compack_optional[tag])
      tb_fail($sformatf("socket %0d CompAck for tag %0d with no read completion sent", node, tag));
    begin
      tb_sline entry;
      entry = get_line(ctrl_compack[tag]);
      entry.compack_wait = 0;
    end
    ctrl_cmp_sent.delete(tag);
    ctrl_cmp_waited.delete(tag);
    ctrl_compack.delete(tag);
    ctrl_compack_optional.delete(tag);
  endfunction

  function void receive_beat(sl_dat_t beat);
    string key;
    tb_beats held;
    tb_sreq request;
    int tag;
    tag = int'(beat.tag);
    key = $sformatf("%0d:%0d", beat.opcode, tag);

    // Uncached data is one beat
    if (beat.opcode == SL_DAT_CMP && sreqs.exists(tag) && sreqs[tag].opcode == SL_UC_RD ||
        beat.opcode == SL_DAT_WR && uc_wr_expected.exists(tag)) begin
      receive_uc_beat(beat);
      return;
    end

    // Beats of one transfer come back to back, beat 0 first
    if (open_beat_tag < 0) begin
      if (beat.beat != 0)
        tb_fail($sformatf("socket %0d: data beat 1 of tag %0d without beat 0", node, tag));
      open_beat_tag = tag;
      open_beat_op  = beat.opcode;
    end else begin
      if (beat.beat != 1 || tag != open_beat_tag || beat.opcode != open_beat_op)
        tb_fail($sformatf(
                "socket %0d: beat of tag %0d between the beats of tag %0d", node, tag, open_beat_tag
                ));
      open_beat_tag = -1;
    end
    if (!in_beats.exists(key)) begin
      held = new();
      held.state = beat.state;
      in_beats[key] = held;
    end
    held = in_beats[key];
    held.data[int'(beat.beat)*BEAT_W+:BEAT_W] = beat.data;
    held.poison |= beat.poison;
    held.mask[int'(beat.beat)] = beat.poison;
    held.error |= beat.error;
    held.count++;
    if (held.count < BEATS_PER_LINE) return;
    in_beats.delete(key);
    if (held.poison) poisoned_received++;
    if (held.poison && sreqs.exists(tag)) sreqs[tag].poison = 1;
    case (beat.opcode)
      SL_DAT_CMP: begin
        if (!sreqs.exists(tag))
          tb_fail($sformatf(
                  "socket %0d data completion for tag %0d with nothing outstanding", node, tag));
        request = sreqs[tag];
        sreqs.delete(tag);
        complete_request(request, 1, held.data, held.state, held.error, held.mask);
      end
      SL_DAT_SNP: begin
        if (!sreqs.exists(tag) || tag < TB_SSNP_TAG0)
          tb_fail($sformatf("socket %0d snoop data for tag %0d with no snoop outstanding", node, tag
                  ));
        request = sreqs[tag];
        sreqs.delete(tag);
        snoop_answered(request, 1, held.data, held.state, held.mask);
      end
      SL_DAT_WR: begin
        if (wb_datas.exists(tag))
          tb_fail($sformatf("socket %0d second writeback data on tag %0d", node, tag));
        wb_datas[tag] = held.data;
        wb_poisons[tag] = held.mask;
        apply_writeback(tag);
      end
      default: tb_fail($sformatf("socket %0d unknown data opcode %0d", node, beat.opcode));
    endcase
  endfunction

  // Snoop from the controller for a remote line, answered from the current state
  function void receive_snoop(sl_msg_t msg);
    tb_sline entry;
    line_addr_t line;
    line  = line_of(msg.addr);
    entry = get_line(line);
    snoops_answered++;
    if (ctrl_snoop_open.exists(line))
      tb_fail($sformatf("socket %0d: second controller snoop of line %h", node, line));
    ctrl_snoop_open[line] = 1;
    ctrl_snoop_tag[int'(msg.tag)] = line;
    if (entry.local_line)
      tb_fail($sformatf("socket %0d snooped by the controller for its own line %h", node, line));
    if (tb_verbose)
      tb_note($sformatf(
              "socket %0d receives %s tag %0d line %h (perm %s wb %0d)",
              node,
              msg.opcode.name(),
              msg.tag,
              line,
              entry.perm.name(),
              entry.wb_out
              ));

    // Cross a writeback on purpose when a test asks for it
    if ((wb_on_snoop && line == wb_on_snoop_line || wb_on_snoop_any) && entry.perm == MESI_M &&
        !entry.remote_busy()) begin
      tb_cop  op;
      tb_sreq request;
      op = new();
      op.agent = agent_of(0);
      op.core = 0;
      op.kind = OP_EVICT;
      op.line = line;
      model.issue(op);
      request = issue_request(SL_WB_MTOI, line, op, 0);
      entry.wb_out = 1;
      entry.wb_data = entry.data;
      entry.wb_poison = entry.data_poison;
      entry.perm = MESI_I;
      foreach (entry.core_state[c]) set_core(entry, c, MESI_I);
      wb_on_snoop = 0;
      wb_across_snoop++;
      tb_note($sformatf("socket %0d sends WbMtoI line %h across the snoop", node, line));
    end

    if (entry.wb_out) begin
      send_data(SL_DAT_SNP, int'(msg.tag), MESI_I, entry.wb_data, entry.wb_poison);
      wb_answers[line] = wb_answers.exists(line) ? wb_answers[line] + 1 : 1;
      return;
    end
    if (msg.opcode == SL_SNP_INV) begin
      if (entry.own_out && entry.upgrade_out && entry.perm == MESI_S) entry.upgrade_lost = 1;
      foreach (entry.core_state[c]) set_core(entry, c, MESI_I);
      if (entry.perm == MESI_M)
        send_data(SL_DAT_SNP, int'(msg.tag), MESI_I, entry.data, entry.data_poison);
      else send_msg(make_msg(SL_RSP_I, int'(msg.tag), line, MESI_I));
      entry.perm  = MESI_I;
      entry.dirty = 0;
    end else if (msg.opcode == SL_SNP_DATA) begin
      if (entry.perm == MESI_M) begin
        foreach (entry.core_state[c]) if (entry.core_state[c] != MESI_I) set_core(entry, c, MESI_S);
        send_data(SL_DAT_SNP, int'(msg.tag), MESI_S, entry.data, entry.data_poison);
        entry.perm  = MESI_S;
        entry.dirty = 0;
      end else if (entry.perm == MESI_S) begin
        send_msg(make_msg(SL_RSP_S, int'(msg.tag), line, MESI_S));
      end else begin
        send_msg(make_msg(SL_RSP_I, int'(msg.tag), line, MESI_I));
      end
    end else begin
      tb_fail($sformatf("socket %0d unexpected %s on the snoop channel", node, msg.opcode.name()));
    end
  endfunction

  // Start a core operation in the cycle a chosen snoop is answered, so that
  // its request leaves no later than the answer
  function void snoop_hook(sl_msg_t msg);
    tb_cop op;
    if (!act_on_snoop || line_of(msg.addr) != act_on_snoop_line) return;
    act_on_snoop = 0;
    op = new();
    op.agent = agent_of(act_on_snoop_core);
    op.core = act_on_snoop_core;
    op.kind = act_on_snoop_kind;
    op.line = act_on_snoop_line;
    script[act_on_snoop_core].push_front(op);
    act_on_snoop_op = op;
    tb_note($sformatf(
            "socket %0d core %0d starts %s line %h as it answers %s",
            node,
            act_on_snoop_core,
            act_on_snoop_kind.name(),
            act_on_snoop_line,
            msg.opcode.name()
            ));
  endfunction

  // Request from the controller for a local line
  function void receive_ctrl_request(sl_msg_t msg);
    tb_sline entry;
    tb_ltxn txn;
    line_addr_t line;
    line  = line_of(msg.addr);
    entry = get_line(line);
    if (!entry.local_line && !(msg.opcode inside {SL_UC_RD, SL_UC_WR, SL_INT_MSG}))
      tb_fail($sformatf(
              "socket %0d: controller %s for remote line %h", node, msg.opcode.name(), line));
    if (tb_verbose)
      tb_note($sformatf(
              "socket %0d receives controller %s tag %0d line %h",
              node,
              msg.opcode.name(),
              msg.tag,
              line
              ));
    if (msg.opcode inside {SL_UC_RD, SL_UC_WR, SL_INT_MSG}) begin
      receive_uc_request(msg);
      return;
    end
    if (ctrl_request_open.exists(line))
      tb_fail($sformatf(
              "socket %0d: controller %s line %h while its tag %0d is still open",
              node,
              msg.opcode.name(),
              line,
              ctrl_request_open[line]
              ));
    ctrl_request_open[line] = int'(msg.tag);
    case (msg.opcode)
      SL_RD_SHARED, SL_RD_OWN: begin
        ctrl_read_at[line] = tb_cycle;
        txn = new();
        txn.kind = LT_CTRL_READ;
        txn.request = msg;
        if (held_deferred.exists(int'(msg.tag))) begin
          held_deferred.delete(int'(msg.tag));
          txn.defer_sent = 1;
        end else if (rng.chance(defer_pct) || mem_latency > first_rsp_bound / 2) begin
          send_msg(make_msg(SL_DEFER, int'(msg.tag), line, MESI_I));
          txn.defer_sent = 1;
        end
        entry.ctrl_queued++;
        ctrl_txns.push_back(txn);
      end
      SL_WB_MTOI, SL_WB_MTOS: begin
        if (!ctrl_writebacks.exists(line)) ctrl_writebacks[line] = 0;
        ctrl_writebacks[line]++;
        if (wb_msgs.exists(int'(msg.tag)))
          tb_fail($sformatf("socket %0d: second controller writeback on tag %0d", node, msg.tag));
        wb_msgs[int'(msg.tag)] = msg;
        apply_writeback(int'(msg.tag));
      end
      default: tb_fail($sformatf("socket %0d: controller sent %s", node, msg.opcode.name()));
    endcase
  endfunction


  // Writeback from the controller, applied once message and data are both in,
  // unless the socket's own snoop of the line is out
  function void apply_writeback(int tag);
    tb_sline entry;
    sl_msg_t msg;
    line_data_t data;
    tb_poison_t poison;
    line_addr_t line;
    bit crossed;
    if (!wb_msgs.exists(tag) || !wb_datas.exists(tag)) return;
    msg = wb_msgs[tag];
    data = wb_datas[tag];
    poison = wb_poisons[tag];
    wb_poisons.delete(tag);
    crossed = wb_crossed[tag];
    wb_msgs.delete(tag);
    wb_datas.delete(tag);
    wb_crossed.delete(tag);
    line  = line_of(msg.addr);
    entry = get_line(line);
    if (!tb_pattern_ok(data))
      tb_fail($sformatf("socket %0d controller writeback of line %h is torn", node, line));
    if (crossed) begin
      tb_note($sformatf(
              "socket %0d applies controller %s line %h while its own snoop is open",
              node,
              msg.opcode.name(),
              line
              ));
    end
    begin
      if (entry.perm != MESI_M)
        tb_fail($sformatf(
                "socket %0d controller %s line %h while the controller holds %s",
                node,
                msg.opcode.name(),
                line,
                entry.perm.name()
                ));
      entry.memory = data;
      entry.memory_poison = poison;
      entry.perm   = msg.opcode == SL_WB_MTOS ? MESI_S : MESI_I;
    end

    // A held Cmp gets a Defer now, so the first-response bound is met
    if (wb_cmp_hold.exists(line)) begin
      if (!held_deferred.exists(tag)) send_msg(make_msg(SL_DEFER, tag, line, MESI_I));
      held_deferred.delete(tag);
      held_cmps.push_back(make_msg(SL_CMP, tag, line, msg.opcode == SL_WB_MTOS ? MESI_S : MESI_I));
      tb_note($sformatf("socket %0d holds the Cmp of controller %s line %h", node, msg.opcode.name(),
                        line));
      return;
    end
    ctrl_request_open.delete(line);
    held_deferred.delete(tag);
    send_msg(make_msg(SL_CMP, tag, line, msg.opcode == SL_WB_MTOS ? MESI_S : MESI_I));
  endfunction

  // ---------------------------------------------------------------------
  // Core operations
  // ---------------------------------------------------------------------

  function void perform_store(tb_sline entry, tb_cop op);
    longint unsigned token;
    write_count++;
    token = {8'h5A, tb_epoch[7:0], 8'(op.agent), 40'(write_count)};
    op.token = token;
    entry.data = tb_pattern(token);
    entry.data_poison = op.poison;
    entry.dirty = 1;
    model.write(op.agent, entry.line, token, op.poison);
  endfunction

  function void finish_op(tb_cop op);
    if (op == null) return;
    model.complete(op);
    ops_done++;
    if (op.stream) begin
      stream_outstanding--;
      stream_done++;
      stream_latency_sum += op.done_at - op.issue;
    end
    if (current[op.core] == op) current[op.core] = null;
  endfunction

  // Load completing from the socket copy
  function void load_hit(tb_sline entry, tb_cop op);
    model.check_load(op, entry.data, entry.data_poison);
    finish_op(op);
  endfunction

  // Try to move one core operation forward; returns when it waits
  function void step_core(int core);
    tb_cop   op;
    tb_sline entry;
    op = current[core];
    if (op == null) return;
    entry = get_line(op.line);
    if (op.started) return;
    if (entry.local_line) step_local(entry, op);
    else step_remote(entry, op);
  endfunction

  function void step_remote(tb_sline entry, tb_cop op);
    int core;
    core = op.core;
    case (op.kind)
      OP_LOAD: begin
        if (entry.core_state[core] != MESI_I) begin
          load_hit(entry, op);
        end else if (entry.perm != MESI_I && !entry.wb_out && !entry.evict_out) begin
          foreach (entry.core_state[c])
          if (entry.core_state[c] inside {MESI_M, MESI_E}) set_core(entry, c, MESI_S);
          set_core(entry, core, MESI_S);
          load_hit(entry, op);
        end else if (!entry.own_out && !entry.wb_out && !entry.evict_out) begin
          if (issue_request(SL_RD_SHARED, entry.line, op, 0) != null) begin
            entry.reads_out++;
            op.started = 1;
          end
        end
      end
      OP_STORE: begin
        if (entry.core_state[core] inside {MESI_M, MESI_E}) begin
          set_core(entry, core, MESI_M);
          perform_store(entry, op);
          finish_op(op);
        end else if (entry.perm == MESI_M && !entry.remote_busy()) begin
          foreach (entry.core_state[c]) if (c != core) set_core(entry, c, MESI_I);
          set_core(entry, core, MESI_M);
          perform_store(entry, op);
          finish_op(op);
        end else if (!entry.remote_busy()) begin
          sl_op_e opcode;
          opcode = entry.perm == MESI_S ? SL_UPGRADE : SL_RD_OWN;
          if (issue_request(opcode, entry.line, op, 0) != null) begin
            entry.own_out = 1;
            entry.upgrade_out = opcode == SL_UPGRADE;
            entry.upgrade_lost = 0;
            op.started = 1;
          end
        end
      end
      OP_EVICT: begin
        if (entry.core_state[core] == MESI_I) begin
          finish_op(op);
        end else if (entry.holders_except(core) != 0) begin
          set_core(entry, core, MESI_I);
          finish_op(op);
        end else if (!entry.remote_busy()) begin
          sl_op_e opcode;
          opcode = entry.perm == MESI_M ? SL_WB_MTOI : SL_EVICT;
          if (issue_request(opcode, entry.line, op, 0) != null) begin
            if (opcode == SL_WB_MTOI) begin
              entry.wb_out  = 1;
              entry.wb_data = entry.data;
              entry.wb_poison = entry.data_poison;
            end else begin
              entry.evict_out = 1;
            end
            entry.perm  = MESI_I;
            entry.dirty = 0;
            set_core(entry, core, MESI_I);
            op.started = 1;
          end
        end
      end
      default: ;
    endcase
  endfunction

  function void step_local(tb_sline entry, tb_cop op);
    int core;
    bit need_snoop;
    tb_ltxn txn;
    core = op.core;
    case (op.kind)
      OP_LOAD: begin
        if (entry.core_state[core] != MESI_I) begin
          load_hit(entry, op);
          return;
        end
      end
      OP_STORE: begin
        if (entry.core_state[core] inside {MESI_M, MESI_E}) begin
          set_core(entry, core, MESI_M);
          perform_store(entry, op);
          finish_op(op);
          return;
        end
      end
      OP_EVICT: begin
        if (entry.core_state[core] != MESI_I) begin
          set_core(entry, core, MESI_I);
          if (!entry.any_core() && entry.dirty) begin
            entry.memory = entry.data;
            entry.memory_poison = entry.data_poison;
            entry.dirty  = 0;
          end
        end
        finish_op(op);
        return;
      end
      default: ;
    endcase

    // Serialize behind the line's transaction and queued controller requests
    if (entry.txn != null || entry.ctrl_queued != 0) return;
    need_snoop = op.kind == OP_STORE ? entry.perm != MESI_I : entry.perm == MESI_M;
    if (need_snoop && (entry.compack_wait || writeback_waiting(entry.line))) return;
    txn = new();
    txn.kind = op.kind == OP_STORE ? LT_CORE_STORE : LT_CORE_LOAD;
    txn.op = op;
    if (need_snoop) begin
      tb_sreq request;
      request = issue_request(op.kind == OP_STORE ? SL_SNP_INV : SL_SNP_DATA, entry.line, op, 1);
      if (request == null) return;
      entry.snoop_out = 1;
      txn.phase = LP_SNOOP;
    end else begin
      txn.phase = LP_MEMORY;
      txn.ready_at = tb_cycle + (entry.any_core() ? 0 : longint'(mem_latency));
    end
    entry.txn  = txn;
    op.started = 1;
  endfunction

  // A controller writeback of the line still in the input buffer
  function bit writeback_waiting(line_addr_t line);
    foreach (rx_msg_q[SL_CH_REQ][i])
    if (rx_msg_q[SL_CH_REQ][i].opcode inside {SL_WB_MTOI, SL_WB_MTOS} && line_of(
            rx_msg_q[SL_CH_REQ][i].addr
        ) == line)
      return 1;
    return 0;
  endfunction

  // Finish local transactions whose memory access is done
  function void step_local_txns();
    foreach (lines[line]) begin
      tb_sline entry;
      tb_ltxn  txn;
      entry = lines[line];
      txn   = entry.txn;
      if (txn == null || txn.phase != LP_MEMORY || txn.ready_at > tb_cycle) continue;
      if (txn.kind == LT_CTRL_READ) begin
        finish_ctrl_read(entry, txn);
        continue;
      end
      // Pull the line from the other cores, writing dirty data to memory
      if (!entry.any_core()) begin
        entry.data = entry.memory;
        entry.data_poison = entry.memory_poison;
      end
      if (txn.kind == LT_CORE_LOAD) begin
        foreach (entry.core_state[c])
        if (entry.core_state[c] inside {MESI_M, MESI_E}) set_core(entry, c, MESI_S);
        if (entry.dirty) begin
          entry.memory = entry.data;
          entry.memory_poison = entry.data_poison;
          entry.dirty  = 0;
        end
        set_core(entry, txn.op.core, (entry.any_core() || entry.perm != MESI_I) ? MESI_S : MESI_E);
        entry.txn = null;
        load_hit(entry, txn.op);
      end else begin
        foreach (entry.core_state[c]) if (c != txn.op.core) set_core(entry, c, MESI_I);
        set_core(entry, txn.op.core, MESI_M);
        entry.txn = null;
        perform_store(entry, txn.op);
        finish_op(txn.op);
      end
    end
  endfunction

  // Start controller reads of local lines in arrival order per line
  function void step_ctrl_txns();
    for (int i = 0; i < ctrl_txns.size(); i++) begin
      tb_ltxn txn;
      tb_sline entry;
      bit blocked;
      txn   = ctrl_txns[i];
      entry = get_line(line_of(txn.request.addr));
      if (entry.txn != null || entry.compack_wait) continue;
      blocked = 0;
      for (int j = 0; j < i; j++) if (line_of(ctrl_txns[j].request.addr) == entry.line) blocked = 1;
      if (blocked) continue;

      // Take the line from the cores, dirty data to memory
      if (entry.dirty) begin
        entry.memory = entry.data;
        entry.memory_poison = entry.data_poison;
        entry.dirty  = 0;
      end
      foreach (entry.core_state[c]) begin
        if (txn.request.opcode == SL_RD_OWN) set_core(entry, c, MESI_I);
        else if (entry.core_state[c] inside {MESI_M, MESI_E}) set_core(entry, c, MESI_S);
      end
      txn.phase = LP_MEMORY;
      txn.ready_at = tb_cycle + longint'(mem_latency);
      entry.txn = txn;
      entry.ctrl_queued--;
      ctrl_txns.delete(i);
      i--;
    end
  endfunction

  function void finish_ctrl_read(tb_sline entry, tb_ltxn txn);
    mesi_e state;
    state = txn.request.opcode == SL_RD_OWN ? MESI_M : MESI_S;
    send_data(SL_DAT_CMP, int'(txn.request.tag), state, entry.memory, entry.memory_poison);
    ctrl_compack[int'(txn.request.tag)] = entry.line;
    ctrl_compack_optional[int'(txn.request.tag)] = 0;
    ctrl_cmp_sent[int'(txn.request.tag)] = 0;
    ctrl_cmp_waited[int'(txn.request.tag)] = 0;
    ctrl_request_open.delete(entry.line);
    data_answer_seen.delete(entry.line);
    entry.perm = state;
    entry.compack_wait = 1;
    entry.txn = null;
  endfunction

  // Draw the next random operation for a core
  function void draw_random(int core);
    tb_cop op;
    int pick;
    tb_op_kind_e kind;
    if (!random_on || random_ops_left <= 0 || random_lines.size() == 0) return;

    // Evict a remote line just stored to, which sends WbMtoI if it is still held in M
    if (writeback_pct != 0 && last_drawn[core] != null && last_drawn[core].kind == OP_STORE &&
        !get_line(last_drawn[core].line).local_line && rng.chance(writeback_pct)) begin
      op = push_op(core, OP_EVICT, last_drawn[core].line);
      last_drawn[core] = op;
      random_ops_left--;
      return;
    end

    // Evict a remote line just loaded, which sends Evict if no other core holds it
    if (clean_evict_pct != 0 && last_drawn[core] != null && last_drawn[core].kind == OP_LOAD &&
        !get_line(last_drawn[core].line).local_line && rng.chance(clean_evict_pct)) begin
      op = push_op(core, OP_EVICT, last_drawn[core].line);
      last_drawn[core] = op;
      random_ops_left--;
      return;
    end

    pick = rng.below(100);
    kind = pick < store_pct ? OP_STORE : (pick < store_pct + evict_pct ? OP_EVICT : OP_LOAD);
    op   = push_op(core, kind, random_lines[rng.below(random_lines.size())]);
    if (kind == OP_STORE && rng.chance(poison_pct)) op.poison = tb_poison_t'(1 + rng.below(3));
    last_drawn[core] = op;
    random_ops_left--;
  endfunction

  // Keep up to stream_window reads of new remote lines outstanding
  function void step_stream();
    while (link_up && stream_lines.size() != 0 && stream_outstanding < stream_window &&
           tx_msg_q[SL_CH_REQ].size() < 8) begin
      tb_cop   op;
      tb_sline entry;
      op = new();
      op.core = stream_core;
      op.agent = agent_of(stream_core);
      op.kind = OP_LOAD;
      op.line = stream_lines[0];
      op.stream = 1;
      entry = get_line(op.line);
      model.issue(op);
      if (issue_request(SL_RD_SHARED, op.line, op, 0) == null) begin
        model.open_ops.delete(op.id);
        break;
      end
      void'(stream_lines.pop_front());
      entry.reads_out++;
      op.started = 1;
      stream_outstanding++;
      stream_core = (stream_core + 1) % 4;
    end
  endfunction

  function void step_cores();
    for (int core = 0; core < 4; core++) begin
      if (current[core] == null) begin
        if (script[core].size() == 0) draw_random(core);
        if (script[core].size() != 0 && link_up) begin
          current[core] = script[core].pop_front();
          model.issue(current[core]);
          ops_issued[get_line(current[core].line).local_line][int'(current[core].kind)]++;
          if (tb_verbose)
            tb_note($sformatf(
                    "socket %0d core %0d issues %s line %h",
                    node,
                    core,
                    current[core].kind.name(),
                    current[core].line
                    ));
        end
      end
      step_core(core);
    end
  endfunction

  // ---------------------------------------------------------------------
  // Uncached source
  // ---------------------------------------------------------------------

  // Queue an uncached access or interrupt message in socket order
  function tb_cop push_uc(sl_op_e opcode, pa_t addr, logic [7:0] info,
                          longint unsigned data = 0, bit poison = 0);
    tb_cop op;
    op = new();
    op.agent = agent_of(3);
    op.core = 3;
    op.kind = OP_UNCACHED;
    op.line = line_of(addr);
    op.uc_opcode = opcode;
    op.addr = addr;
    op.target = int'(tb_uc_target(addr));
    op.info = info;
    op.uc_data = data;
    op.uc_poison = poison;
    uc_script.push_back(op);
    return op;
  endfunction

  function void step_uc();
    while (link_up && uc_script.size() != 0 && uc_outstanding < uc_window &&
           tx_msg_q[SL_CH_REQ].size() < 8) begin
      tb_cop op;
      tb_sreq request;
      sl_msg_t msg;
      int tag;
      tag = alloc_tag();
      if (tag < 0) break;
      op = uc_script.pop_front();
      model.issue(op);
      request = new();
      request.opcode = op.uc_opcode;
      request.tag = sl_tag_t'(tag);
      request.line = op.line;
      request.op = op;
      request.sent = 0;
      sreqs[tag] = request;
      msg = make_msg(op.uc_opcode, tag, op.line, MESI_I);
      msg.addr = op.addr;
      msg.info = op.info;
      send_msg(msg);
      requests_sent++;
      uc_outstanding++;
    end
  endfunction

  function void receive_uc_beat(sl_dat_t beat);
    int tag;
    tag = int'(beat.tag);
    if (open_beat_tag >= 0 || beat.beat != 0)
      tb_fail($sformatf(
              "socket %0d: uncached beat %0d of tag %0d inside another transfer or not beat 0",
              node,
              beat.beat,
              tag
              ));
    if (beat.poison) poisoned_received++;
    if (beat.opcode == SL_DAT_WR) begin
      uc_wr_expected.delete(tag);
      uc_wr_data[tag]   = beat.data[63:0];
      uc_wr_poison[tag] = beat.poison;
      return;
    end
    begin
      tb_sreq request;
      request = sreqs[tag];
      sreqs.delete(tag);
      complete_uc(request, 1, beat.data[63:0], beat.poison, beat.error);
    end
  endfunction

  // Completion of one of the socket's uncached operations
  function void complete_uc(tb_sreq request, bit with_data, longint unsigned data, bit poison,
                            bit error);
    tb_cop op;
    op = request.op;
    first_response(request, "completion");
    uc_outstanding--;
    ops_done++;
    if (tb_verbose)
      tb_note($sformatf(
              "socket %0d %s tag %0d at %h completes, data %h poison %b error %b",
              node,
              request.opcode.name(),
              request.tag,
              op.addr,
              data,
              poison,
              error
              ));
    if (error) begin
      if (!error_ok.exists(request.line))
        tb_fail($sformatf(
                "socket %0d %s at %h completed with an error", node, request.opcode.name(), op.addr));
      if (request.opcode == SL_UC_RD && !(with_data && poison))
        tb_fail($sformatf(
                "socket %0d error completion of UcRd at %h without poisoned data", node, op.addr));
      errors_seen++;
      if (request.deferred) errors_deferred++;
      tb_note($sformatf(
              "socket %0d %s at %h completed with an error%s",
              node,
              request.opcode.name(),
              op.addr,
              request.deferred ? " after its Defer" : ", no Defer"
              ));
      model.uc_complete(op, data, poison, 1);
      return;
    end
    if (request.opcode == SL_UC_RD) begin
      if (!with_data)
        tb_fail($sformatf("socket %0d UcRd at %h completed without data", node, op.addr));
      if (!request.deferred)
        tb_fail($sformatf("socket %0d UcRd at %h completed without a Defer", node, op.addr));
    end else if (with_data) begin
      tb_fail($sformatf("socket %0d %s at %h completed with data", node, request.opcode.name(),
                        op.addr));
    end
    model.uc_complete(op, data, poison, 0);
  endfunction

  // ---------------------------------------------------------------------
  // Uncached target
  // ---------------------------------------------------------------------

  function void receive_uc_request(sl_msg_t msg);
    if (tb_uc_target(msg.addr) != node || msg.addr < TB_UC_BASE)
      tb_fail($sformatf(
              "socket %0d: controller %s at %h, which is not one of this node's registers",
              node,
              msg.opcode.name(),
              msg.addr
              ));
    if (msg.opcode != SL_INT_MSG && msg.addr[2:0] != 0)
      tb_fail($sformatf("socket %0d: controller %s at unaligned %h", node, msg.opcode.name(),
                        msg.addr));
    if (held_deferred.exists(int'(msg.tag))) begin
      held_deferred.delete(int'(msg.tag));
    end else if (rng.chance(msg.opcode == SL_UC_RD ? defer_pct : defer_pct / 2)) begin
      send_msg(make_msg(SL_DEFER, int'(msg.tag), line_of(msg.addr), MESI_I));
      uc_defer_unsent[int'(msg.tag)] = 1;
    end
    uc_target_q.push_back(msg);
    uc_target_ready.push_back(tb_cycle + longint'(rng.range(1, uc_latency)));
  endfunction

  // Perform the controller's uncached operations in arrival order
  function void step_uc_target();
    while (uc_target_q.size() != 0 && uc_target_ready[0] <= tb_cycle) begin
      sl_msg_t msg;
      pa_t addr;
      int tag;
      longint unsigned value;
      bit poison;
      msg  = uc_target_q[0];
      addr = msg.addr;
      tag  = int'(msg.tag);
      if (msg.opcode == SL_UC_WR && !uc_wr_data.exists(tag)) break;

      // The data of a read must not leave before its Defer
      if (msg.opcode == SL_UC_RD && uc_defer_unsent.exists(tag)) break;
      void'(uc_target_q.pop_front());
      void'(uc_target_ready.pop_front());
      value  = uc_regs.exists(addr) ? uc_regs[addr] : tb_uc_init(addr);
      poison = uc_reg_poison.exists(addr) ? uc_reg_poison[addr] : 1'b0;
      uc_performed++;
      case (msg.opcode)
        SL_UC_WR: begin
          model.uc_performed(node, SL_UC_WR, addr, msg.info, uc_wr_data[tag], uc_wr_poison[tag]);
          uc_regs[addr] = tb_uc_merge(value, uc_wr_data[tag], msg.info);
          uc_reg_poison[addr] = uc_wr_poison[tag];
          uc_wr_data.delete(tag);
          uc_wr_poison.delete(tag);
          send_msg(make_msg(SL_CMP, tag, line_of(addr), MESI_I));
        end
        SL_UC_RD: begin
          model.uc_performed(node, SL_UC_RD, addr, msg.info, 0, 0);
          send_uc_beat(SL_DAT_CMP, tag, value, poison);
        end
        default: begin
          model.uc_performed(node, SL_INT_MSG, addr, msg.info, 0, 0);
          interrupts.push_back(msg);
          tb_note($sformatf("socket %0d takes interrupt vector %0d from node %0d", node, msg.info,
                            tb_uc_source(addr)));
          send_msg(make_msg(SL_CMP, tag, line_of(addr), MESI_I));
        end
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------
  // One clock cycle of the link
  // ---------------------------------------------------------------------

  function void take_flit(bit valid, sl_flit_t flit);
    sl_chan_e channel;
    if (!valid) return;
    flits_received++;
    tx_credit[SL_CH_REQ] += int'(flit.credit.req);
    tx_credit[SL_CH_SNP] += int'(flit.credit.snp);
    tx_credit[SL_CH_RSP] += int'(flit.credit.rsp);
    tx_credit[3] += int'(flit.credit.dat);
    if (!link_up && flit.credit != '0) begin
      link_up = 1;
      offer_credits();
      tb_note($sformatf("socket %0d link up", node));
    end
    for (int s = 0; s < SL_MSG_SLOTS; s++) begin
      if (!flit.msg[s].valid) continue;
      channel = sl_chan_of(flit.msg[s].opcode);
      received_ops[int'(flit.msg[s].opcode)]++;
      if (channel == SL_CH_SNP) check_snoop_at_port(flit.msg[s]);
      if (flit.msg[s].opcode == SL_CMP) note_read_completion(int'(flit.msg[s].tag));
      if (flit.msg[s].opcode == SL_UC_WR) uc_wr_expected[int'(flit.msg[s].tag)] = 1;
      if (granted[channel] == 0)
        tb_fail($sformatf(
                "socket %0d: controller sent %s on channel %s without a credit",
                node,
                flit.msg[s].opcode.name(),
                channel.name()
                ));
      granted[channel]--;
      credit_taken[channel]++;
      if (channel == SL_CH_RSP) begin
        tb_rx_item_t item;
        if (flit.msg[s].opcode == SL_COMP_ACK) compack_arrived(int'(flit.msg[s].tag));
        else if (sreqs.exists(int'(flit.msg[s].tag)))
          response_arrived(sreqs[int'(flit.msg[s].tag)], 0);
        item = '0;
        item.msg = flit.msg[s];
        rx_rsp_q.push_back(item);
      end else begin
        // Note whether a controller writeback crossed the socket's own snoop
        if (flit.msg[s].opcode inside {SL_WB_MTOI, SL_WB_MTOS}) begin
          line_addr_t wb_line;
          wb_line = line_of(flit.msg[s].addr);
          wb_crossed[int'(flit.msg[s].tag)] = get_line(wb_line).snoop_out;
          if (get_line(wb_line).snoop_out) wb_while_snoop_open++;
          if (snoop_data_in.exists(wb_line) || data_answer_seen.exists(wb_line))
            tb_fail($sformatf(
                    "socket %0d: controller %s line %h arrives after its data answer to the socket's snoop",
                    node,
                    flit.msg[s].opcode.name(),
                    wb_line
                    ));
        end
        rx_msg_q[channel].push_back(flit.msg[s]);
      end
    end
    if (flit.dat.valid) begin
      if (granted[3] == 0)
        tb_fail($sformatf("socket %0d: controller sent a data beat without a credit", node));
      granted[3]--;
      credit_taken[3]++;
      if (flit.dat.opcode == SL_DAT_CMP && sreqs.exists(int'(flit.dat.tag)))
        response_arrived(sreqs[int'(flit.dat.tag)], 1);
      if (flit.dat.opcode == SL_DAT_CMP && flit.dat.beat == 0)
        note_read_completion(int'(flit.dat.tag));
      if (flit.dat.opcode == SL_DAT_SNP && sreqs.exists(int'(flit.dat.tag)))
        snoop_data_in[sreqs[int'(flit.dat.tag)].line] = 1;
      begin
        tb_rx_item_t item;
        item = '0;
        item.is_data = 1;
        item.dat = flit.dat;
        rx_rsp_q.push_back(item);
      end
    end
  endfunction

  // A completion of one of the socket's reads reaches the port. Its CompAck
  // is owed from this flit, the first beat if it has data.
  function void note_read_completion(int tag);
    tb_owed entry;
    if (!sreqs.exists(tag) || !(sreqs[tag].opcode inside {SL_RD_SHARED, SL_RD_OWN, SL_UPGRADE}))
      return;
    entry = new();
    entry.tag = tag;
    entry.line = sreqs[tag].line;
    entry.ack_left = 0;
    owed.push_back(entry);
  endfunction

  // The CompAck rule is judged where the snoop reaches the port: the
  // controller must have received the CompAck of every read completion of
  // the line that it sent before the snoop
  function void check_snoop_at_port(sl_msg_t msg);
    line_addr_t line;
    line = line_of(msg.addr);
    for (int i = 0; i < owed.size(); i++) begin
      if (owed[i].ack_left != 0 && edge_counts(owed[i].ack_left)) begin
        owed.delete(i);
        i--;
        continue;
      end
      if (owed[i].line != line) continue;
      tb_fail($sformatf(
              "socket %0d: controller %s tag %0d line %h reaches the port before the CompAck of read tag %0d reached the controller (%s)",
              node,
              msg.opcode.name(),
              msg.tag,
              line,
              owed[i].tag,
              owed[i].ack_left == 0 ? "CompAck not yet sent" : $sformatf(
              "CompAck sent at cycle %0d", owed[i].ack_left)
              ));
    end
  endfunction

  function void process_rx();
    int budget;

    // Start and run down hold bursts
    for (int ch = 0; ch < 4; ch++) begin
      if (rx_burst_left[ch] != 0) rx_burst_left[ch]--;
      else if (rx_burst_permille != 0 && rng.below(1000) < rx_burst_permille)
        rx_burst_left[ch] = rng.range(1, rx_burst_max[ch]);
    end

    // Answers, completions and data in arrival order
    budget = 6;
    while (budget > 0 && rx_rsp_q.size() != 0) begin
      int channel;
      channel = rx_rsp_q[0].is_data ? 3 : int'(SL_CH_RSP);
      if (rx_hold[channel] || rx_burst_left[channel] != 0 || rng.chance(rx_stall_pct[channel])) break;
      if (channel == int'(SL_CH_RSP) && rsp_return_max != 0) begin
        rsp_due.push_back(tb_cycle + longint'(rng.range(0, rsp_return_max)));
        rsp_late++;
      end else if (channel == 3 && dat_return_max != 0) begin
        dat_due.push_back(tb_cycle + longint'(rng.range(0, dat_return_max)));
        dat_late++;
      end else begin
        to_return[channel]++;
      end
      budget--;
      if (rx_rsp_q[0].is_data) receive_beat(rx_rsp_q[0].dat);
      else receive_rsp(rx_rsp_q[0].msg);
      void'(rx_rsp_q.pop_front());
    end

    // Snoops, then requests of the controller
    if (hold_read_behind_snoop) defer_held();
    for (int channel = int'(SL_CH_SNP); channel >= 0; channel--) begin
      if (rx_hold[channel] || rx_burst_left[channel] != 0 || rng.chance(rx_stall_pct[channel]))
        continue;
      budget = 4;
      for (int i = 0; budget > 0 && i < rx_msg_q[channel].size();) begin
        sl_msg_t msg;
        msg = rx_msg_q[channel][i];
        if (channel == int'(SL_CH_REQ) && read_held(msg)) begin
          if (hold_behind_read) break;
          i++;
          continue;
        end
        rx_msg_q[channel].delete(i);
        if (channel == int'(SL_CH_REQ) && req_return_max != 0) begin
          req_due.push_back(tb_cycle + longint'(rng.range(0, req_return_max)));
          req_late++;
        end else if (channel == int'(SL_CH_SNP) && snp_return_max != 0) begin
          snp_due.push_back(tb_cycle + longint'(rng.range(0, snp_return_max)));
          snp_late++;
        end else begin
          to_return[channel]++;
        end
        budget--;
        if (channel == int'(SL_CH_SNP)) begin
          receive_snoop(msg);
          snoop_hook(msg);
        end else begin
          receive_ctrl_request(msg);
        end
      end
    end
  endfunction

  // A controller read that stays in its buffer behind the socket's own snoop
  function bit read_held(sl_msg_t msg);
    if (!hold_read_behind_snoop || !(msg.opcode inside {SL_RD_SHARED, SL_RD_OWN})) return 0;
    if (!get_line(line_of(msg.addr)).snoop_out) return 0;
    read_hold_cycles++;
    return 1;
  endfunction

  // Defer every request that a held read keeps in the buffer, so that the
  // socket still meets its first-response bound
  function void defer_held();
    bit blocked;
    blocked = 0;
    foreach (rx_msg_q[SL_CH_REQ][i]) begin
      sl_msg_t msg;
      bit held;
      msg  = rx_msg_q[SL_CH_REQ][i];
      held = hold_read_behind_snoop && msg.opcode inside {SL_RD_SHARED, SL_RD_OWN} &&
          get_line(line_of(msg.addr)).snoop_out;
      if (!held && !(blocked && hold_behind_read)) continue;
      blocked = 1;
      if (held_deferred.exists(int'(msg.tag))) continue;
      send_msg(make_msg(SL_DEFER, int'(msg.tag), line_of(msg.addr), MESI_I));
      held_deferred[int'(msg.tag)] = 1;
    end
  endfunction

  function void offer_credits();
    if (credits_offered) return;
    credits_offered = 1;
    for (int ch = 0; ch < 4; ch++) to_return[ch] += rx_capacity[ch];
  endfunction

  // A write beat ahead of index i that is still held
  function bit wr_waiting_before(int i);
    for (int j = 0; j < i; j++) if (tx_dat_q[j].opcode == SL_DAT_WR) return 1;
    return 0;
  endfunction

  // Next beat to send: the second beat of an open transfer, else the oldest
  // first beat that may go. Write beats keep their order among themselves.
  function int next_beat();
    bit wr_held;
    if (tx_beat_open) return tx_open_index;
    wr_held = 0;
    foreach (tx_dat_q[i]) begin
      if (tx_dat_q[i].beat != 0) continue;
      if (tx_dat_q[i].opcode == SL_DAT_WR) begin
        if (wr_held) continue;
        if (tx_dat_ready[i] > tb_cycle) begin
          wr_held = 1;
          continue;
        end
      end
      return i;
    end
    return -1;
  endfunction

  function void build_flit(output bit valid, output sl_flit_t flit);
    int slot;
    int pick;
    flit = '0;
    slot = 0;
    if (link_up && !rng.chance(tx_idle_pct)) begin
      for (int ch = 2; ch >= 0; ch--) begin
        while (slot < SL_MSG_SLOTS && tx_msg_q[ch].size() != 0 && tx_credit[ch] > 0 &&
               !tx_hold[ch]) begin
          sl_msg_t msg;
          msg = tx_msg_q[ch].pop_front();
          flit.msg[slot] = msg;
          slot++;
          tx_credit[ch]--;
          sent_msg(msg);
        end
      end
      pick = next_beat();
      if (pick >= 0 && tx_credit[3] > 0) begin
        flit.dat = tx_dat_q[pick];
        if (flit.dat.opcode == SL_DAT_CMP && flit.dat.beat == 0 && wr_waiting_before(pick))
          cmp_passed_wr++;
        tx_dat_q.delete(pick);
        tx_dat_ready.delete(pick);
        tx_beat_open = 0;
        if (flit.dat.beat == 0 && pick < tx_dat_q.size() && tx_dat_q[pick].tag == flit.dat.tag &&
            tx_dat_q[pick].opcode == flit.dat.opcode && tx_dat_q[pick].beat == 1) begin
          tx_beat_open = 1;
          tx_open_index = pick;
        end
        tx_credit[3]--;
        if (flit.dat.opcode == SL_DAT_WR && sreqs.exists(int'(flit.dat.tag)) &&
            int'(flit.dat.beat) == (sreqs[int'(flit.dat.tag)].opcode == SL_UC_WR ? 0 : BEATS_PER_LINE - 1))
          sreqs[int'(flit.dat.tag)].data_sent = tb_cycle;
        if (flit.dat.opcode == SL_DAT_SNP && flit.dat.beat == 0 &&
            ctrl_snoop_tag.exists(int'(flit.dat.tag)))
          answer_left_at[ctrl_snoop_tag[int'(flit.dat.tag)]] = tb_cycle;
        if (flit.dat.opcode == SL_DAT_SNP && flit.dat.beat == 1) begin
          snoop_answer_sent(int'(flit.dat.tag));
        end
        if (flit.dat.opcode == SL_DAT_CMP && flit.dat.beat == 1 && ctrl_cmp_sent.exists(
                int'(flit.dat.tag)
            )) begin
          ctrl_cmp_sent[int'(flit.dat.tag)] = tb_cycle;
        end
      end
    end
    if (early_credits) offer_credits();

    // Start and run down phases without SNP credit returns
    if (snp_phase_left != 0) snp_phase_left--;
    else if (link_up && snp_phase_permille != 0 && rng.below(1000) < snp_phase_permille)
      snp_phase_left = rng.range(snp_phase_min, snp_phase_max);

    // Free the credits that have come due
    release_due(rsp_due, int'(SL_CH_RSP));
    release_due(req_due, int'(SL_CH_REQ));
    release_due(snp_due, int'(SL_CH_SNP));
    release_due(dat_due, 3);

    if (credits_offered) begin
      int give[4];
      for (int ch = 0; ch < 4; ch++) begin
        give[ch] = to_return[ch] > (ch == 3 ? 3 : 7) ? (ch == 3 ? 3 : 7) : to_return[ch];
        if (ch == int'(SL_CH_SNP) && snp_phase_left != 0) give[ch] = 0;
        to_return[ch] -= give[ch];
        granted[ch] += give[ch];
        credit_given[ch] += longint'(give[ch]);
      end
      flit.credit.req = SL_MSG_CREDIT_W'(give[0]);
      flit.credit.snp = SL_MSG_CREDIT_W'(give[1]);
      flit.credit.rsp = SL_MSG_CREDIT_W'(give[2]);
      flit.credit.dat = SL_DAT_CREDIT_W'(give[3]);
    end
    valid = slot != 0 || flit.dat.valid || flit.credit != '0;
    if (valid) flits_sent++;

    // Keep the totals of the flits the controller samples in the next edges
    for (int ch = 0; ch < 4; ch++) begin
      given_history[ch].push_back(credit_given[ch]);
      while (given_history[ch].size() > 2 * wire_delay + 2) void'(given_history[ch].pop_front());
    end
  endfunction

  function void release_due(ref longint unsigned due[$], input int channel);
    for (int i = 0; i < due.size(); i++) begin
      if (due[i] > tb_cycle) continue;
      to_return[channel]++;
      due.delete(i);
      i--;
    end
  endfunction

  // Credit returns in the flit that reaches the controller at the first edge
  // after reset, before the controller has offered any
  function void first_flit(output bit valid, output sl_flit_t flit);
    offer_credits();
    build_flit(valid, flit);
  endfunction

  function void snoop_answer_sent(int tag);
    if (!ctrl_snoop_tag.exists(tag)) return;
    ctrl_snoop_open.delete(ctrl_snoop_tag[tag]);
    ctrl_snoop_tag.delete(tag);
  endfunction

  // Bookkeeping when a message leaves
  function void sent_msg(sl_msg_t msg);
    int tag;
    tag = int'(msg.tag);
    sent_ops[int'(msg.opcode)]++;
    if (msg.opcode == SL_DEFER) uc_defer_unsent.delete(tag);
    if (msg.opcode inside {SL_RSP_I, SL_RSP_S}) begin
      if (ctrl_snoop_tag.exists(tag)) answer_left_at[ctrl_snoop_tag[tag]] = tb_cycle;
      snoop_answer_sent(tag);
      return;
    end
    if (msg.opcode == SL_COMP_ACK) begin
      tb_sline entry;
      entry = get_line(line_of(msg.addr));
      entry.compack_unsent--;
      tags_held.delete(tag);
      foreach (owed[i])
      if (owed[i].tag == tag && owed[i].ack_left == 0) begin
        owed[i].ack_left = tb_cycle;
        break;
      end
      return;
    end
    if (msg.opcode inside {SL_UC_RD, SL_UC_WR, SL_INT_MSG} && sreqs.exists(tag)) begin
      tb_cop op;
      op = sreqs[tag].op;
      sreqs[tag].sent = tb_cycle;
      op.request_at = tb_cycle;
      model.uc_sent(node, op);
      uc_sent++;
      if (msg.opcode == SL_UC_WR) send_uc_beat(SL_DAT_WR, tag, op.uc_data, op.uc_poison);
      return;
    end
    if (msg.opcode inside {SL_RD_SHARED, SL_RD_OWN, SL_UPGRADE, SL_WB_MTOI, SL_EVICT,
                           SL_SNP_INV, SL_SNP_DATA} && sreqs.exists(
            tag
        )) begin
      sreqs[tag].sent = tb_cycle;
      if (sreqs[tag].op != null && sreqs[tag].op.request_at == 0) sreqs[tag].op.request_at = tb_cycle;
      if (msg.opcode == SL_WB_MTOI)
        send_data(SL_DAT_WR, tag, MESI_I, get_line(sreqs[tag].line).wb_data,
                  get_line(sreqs[tag].line).wb_poison);
    end
  endfunction

  // Response bounds, counted as "Interface", Response bounds, states: from
  // the edge after the one that samples the request at the controller's port
  // (the last write beat of a WbMtoI or UcWr, the completion's last beat for
  // a CompAck), to the edge that samples the response, leaving out each edge
  // for which the controller held no credit of the channel of the response
  // that it actually sends

  function longint unsigned count_start(tb_sreq request);
    return request.opcode inside {SL_WB_MTOI, SL_UC_WR} ? request.data_sent : request.sent;
  endfunction

  function bit data_possible(sl_op_e opcode);
    return opcode inside {SL_RD_SHARED, SL_RD_OWN, SL_UPGRADE, SL_UC_RD};
  endfunction

  // Edge of the controller's port whose flit is taken in this cycle, counted
  // from a message that this model sent in cycle sent_at
  function bit edge_counts(longint unsigned sent_at);
    return sent_at != 0 && tb_cycle >= sent_at + 2 + 2 * longint'(wire_delay);
  endfunction

  // Count the edge whose flit is taken this cycle, before the flit is taken
  function void count_edges();
    bit usable[4];
    for (int ch = 0; ch < 4; ch++) begin
      longint unsigned given;
      given = given_history[ch].size() == 2 * wire_delay + 2 ? given_history[ch][0] : 0;
      usable[ch] = given > credit_taken[ch];
    end

    // Requests still waiting for their first response
    foreach (sreqs[tag]) begin
      tb_sreq request;
      request = sreqs[tag];
      if (request.first_seen || tag >= TB_SSNP_TAG0 || !edge_counts(count_start(request))) continue;
      if (usable[SL_CH_RSP]) request.waited_rsp++;
      if (usable[3]) request.waited_dat++;
      if (request.waited_rsp > first_rsp_bound &&
          (!data_possible(request.opcode) || request.waited_dat > first_rsp_bound))
        tb_fail($sformatf(
                "socket %0d %s tag %0d line %h: no first response within %0d cycles, at cycle %0d",
                node,
                request.opcode.name(),
                tag,
                request.line,
                first_rsp_bound,
                tb_cycle
                ));
    end

    // CompAcks for the socket's own read completions
    foreach (ctrl_cmp_waited[tag]) begin
      if (!edge_counts(ctrl_cmp_sent[tag])) continue;
      if (usable[SL_CH_RSP]) ctrl_cmp_waited[tag]++;
      if (ctrl_cmp_waited[tag] > first_rsp_bound)
        tb_fail($sformatf(
                "socket %0d: no CompAck for tag %0d within %0d cycles", node, tag, first_rsp_bound
                ));
    end
  endfunction

  // Check a first response on the channel it came on
  function void response_arrived(tb_sreq request, bit on_data);
    int waited;
    if (request.first_seen || int'(request.tag) >= TB_SSNP_TAG0) return;
    request.first_seen = 1;
    waited = on_data ? request.waited_dat : request.waited_rsp;
    if (waited > first_rsp_bound)
      tb_fail($sformatf(
              "socket %0d %s tag %0d line %h: first response on %s after %0d counted cycles, over %0d, at cycle %0d",
              node,
              request.opcode.name(),
              request.tag,
              request.line,
              on_data ? "DAT" : "RSP",
              waited,
              first_rsp_bound,
              tb_cycle
              ));
  endfunction

  // Stop the CompAck count when the CompAck reaches the port; the model may
  // take it from its own queue later
  function void compack_arrived(int tag);
    if (!ctrl_cmp_waited.exists(tag)) return;
    ctrl_cmp_sent.delete(tag);
    ctrl_cmp_waited.delete(tag);
  endfunction

  // Completion bound and edges without credit
  function void check_bounds();
    for (int ch = 0; ch < 4; ch++) begin
      if (link_up && granted[ch] == 0) ctrl_starved[ch]++;
      if (link_up && tx_credit[ch] == 0 && (ch == 3 ? tx_dat_q.size() : tx_msg_q[ch].size()) != 0)
        socket_starved[ch]++;
    end
    foreach (sreqs[tag]) begin
      tb_sreq request;
      request = sreqs[tag];
      if (request.sent == 0) continue;
      if (tb_cycle - request.sent > longint'(completion_bound))
        tb_fail($sformatf(
                "socket %0d %s tag %0d line %h: not completed within %0d cycles",
                node,
                request.opcode.name(),
                tag,
                request.line,
                completion_bound
                ));
    end
  endfunction

  function void cycle(input bit rx_valid, input sl_flit_t rx_flit, output bit tx_valid,
                      output sl_flit_t tx_flit);
    count_edges();
    take_flit(rx_valid, rx_flit);
    process_rx();
    step_ctrl_txns();
    step_local_txns();
    step_cores();
    step_stream();
    step_uc();
    step_uc_target();
    build_flit(tx_valid, tx_flit);
    check_bounds();
  endfunction
endclass
