// Behavioral controller for the socket model self-test

class tb_standin_line;
  line_addr_t line;
  // Home side for the socket's remote lines
  mesi_e socket_perm;
  line_data_t memory;
  line_data_t previous;
  bit busy;
  bit snoop_out;
  bit compack_wait;
  // Caching side for the socket's local lines
  mesi_e state;
  line_data_t data;
  bit request_out;
  bit wb_out;
endclass

class tb_standin_job;
  sl_msg_t msg;
  longint unsigned ready_at;
  bit has_data;
  line_data_t data;
endclass

class tb_standin;
  int node;
  tb_ref model;
  tb_rng rng;
  int agent_home = 100;
  int agent_cache = 101;

  // Settings
  int delay_min = 4;
  int delay_max = 40;
  int snoop_pct = 3;
  int request_pct = 3;
  int use_once_pct = 15;
  // Planted fault for the self-test: serve reads from a stale copy
  int stale_pct = 0;
  // Planted fault for the self-test: answer some reads late and without Defer
  int late_pct = 0;
  // Planted fault for the self-test: complete some deferred reads after slow_delay
  int slow_pct = 0;
  int slow_delay = 0;
  // Planted fault for the self-test: grant ownership with a stale copy
  int stale_grant_pct = 0;
  // Planted fault for the self-test: poison read data of a clean line
  int poison_pct = 0;
  // Planted fault for the self-test: snoop a line whose CompAck has not arrived
  int early_snoop_pct = 0;
  // Snoop a line in the cycle its CompAck arrives, the earliest the rule allows
  bit snoop_on_compack = 0;
  int rx_capacity[4] = '{6, 6, 6, 4};
  line_addr_t remote_lines[$];
  line_addr_t local_lines[$];

  tb_standin_line lines[line_addr_t];
  tb_standin_job jobs[$];
  tb_standin_job wb_jobs[int];
  line_data_t wb_data[int];
  line_addr_t compack_line[int];
  line_data_t wb_tx_data[int];
  line_addr_t snoop_line[int];
  tb_beats in_beats[string];
  int request_line_tag[int];
  longint unsigned request_sent[int];
  int next_tag;
  int next_snoop;
  longint unsigned writes;

  int tx_credit[4];
  int granted[4];
  int to_return[4];
  bit started;
  sl_msg_t tx_msg_q[3][$];
  sl_dat_t tx_dat_q[$];

  longint unsigned snoops_sent;
  longint unsigned requests_sent;
  longint unsigned served;

  function new(int node_id, tb_ref model_in, longint unsigned seed);
    node  = node_id;
    model = model_in;
    rng   = new(seed);
    for (int ch = 0; ch < 4; ch++) begin
      tx_credit[ch] = 0;
      granted[ch]   = 0;
      to_return[ch] = rx_capacity[ch];
    end
    started = 0;
    next_tag = 0;
    next_snoop = 0;
  endfunction

  function tb_standin_line get_line(line_addr_t line);
    tb_standin_line entry;
    if (lines.exists(line)) return lines[line];
    entry = new();
    entry.line = line;
    entry.socket_perm = MESI_I;
    entry.memory = tb_pattern(tb_init_token(line));
    entry.previous = '0;
    entry.state = MESI_I;
    lines[line] = entry;
    return entry;
  endfunction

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
              "stand-in sends %s tag %0d line %h state %s",
              msg.opcode.name(),
              msg.tag,
              line_of(
                  msg.addr
              ),
              msg.state.name()
              ));
    tx_msg_q[sl_chan_of(msg.opcode)].push_back(msg);
  endfunction

  // Data of an ownership grant, stale where a fault is planted
  function line_data_t grant_data(tb_standin_line entry);
    if (stale_grant_pct != 0 && entry.previous != '0 && rng.chance(stale_grant_pct))
      return entry.previous;
    return entry.memory;
  endfunction

  function void send_data(sl_dat_op_e opcode, int tag, mesi_e state, line_data_t data,
                         tb_poison_t poison = '0);
    sl_dat_t beat;
    if (tb_verbose)
      tb_note($sformatf("stand-in sends data %s tag %0d state %s", opcode.name(), tag, state.name()
              ));
    for (int b = 0; b < BEATS_PER_LINE; b++) begin
      beat = '0;
      beat.valid = 1;
      beat.opcode = opcode;
      beat.tag = sl_tag_t'(tag);
      beat.beat = BEAT_IDX_W'(b);
      beat.state = state;
      beat.poison = poison[b];
      beat.data = data[b*BEAT_W+:BEAT_W];
      tx_dat_q.push_back(beat);
    end
  endfunction

  function void set_agent(int agent, line_addr_t line, mesi_e state);
    model.set_state(agent, line, state);
  endfunction

  // ---------------------------------------------------------------------
  // Home side: the socket's requests for remote lines
  // ---------------------------------------------------------------------

  function void take_request(sl_msg_t msg);
    tb_standin_job job;
    job = new();
    job.msg = msg;
    job.ready_at = tb_cycle + longint'(rng.range(delay_min, delay_max));
    if (msg.opcode == SL_WB_MTOI) begin
      wb_jobs[int'(msg.tag)] = job;
      if (wb_data.exists(int'(msg.tag))) begin
        job.has_data = 1;
        job.data = wb_data[int'(msg.tag)];
        wb_data.delete(int'(msg.tag));
      end
    end
    // Complete short Evicts at once, defer everything else
    if (late_pct != 0 && msg.opcode == SL_RD_SHARED && rng.chance(late_pct))
      job.ready_at = tb_cycle + 200;
    else if (slow_pct != 0 && msg.opcode == SL_RD_SHARED && rng.chance(slow_pct)) begin
      job.ready_at = tb_cycle + longint'(slow_delay);
      send_msg(make_msg(SL_DEFER, int'(msg.tag), line_of(msg.addr), MESI_I));
    end
    else if (msg.opcode == SL_EVICT && !get_line(
            line_of(msg.addr)
        ).snoop_out && !get_line(
            line_of(msg.addr)
        ).compack_wait && rng.chance(
            50
        ))
      job.ready_at = tb_cycle;
    else send_msg(make_msg(SL_DEFER, int'(msg.tag), line_of(msg.addr), MESI_I));
    jobs.push_back(job);
  endfunction

  function void serve_jobs();
    for (int i = 0; i < jobs.size(); i++) begin
      tb_standin_job job;
      tb_standin_line entry;
      line_addr_t line;
      job   = jobs[i];
      line  = line_of(job.msg.addr);
      entry = get_line(line);
      if (job.ready_at > tb_cycle || entry.snoop_out || entry.compack_wait) continue;
      if (job.msg.opcode == SL_WB_MTOI && !job.has_data) continue;
      case (job.msg.opcode)
        SL_RD_SHARED: begin
          if (rng.chance(use_once_pct)) begin
            send_data(SL_DAT_CMP, int'(job.msg.tag), MESI_I, entry.memory);
          end else if (stale_pct != 0 && rng.chance(stale_pct) && entry.previous != '0) begin
            send_data(SL_DAT_CMP, int'(job.msg.tag), MESI_S, entry.previous);
            if (entry.socket_perm == MESI_I) entry.socket_perm = MESI_S;
          end else begin
            send_data(SL_DAT_CMP, int'(job.msg.tag), MESI_S, entry.memory,
                      rng.chance(poison_pct) ? tb_poison_t'(2) : tb_poison_t'(0));
            if (entry.socket_perm == MESI_I) entry.socket_perm = MESI_S;
          end
        end
        SL_RD_OWN: begin
          send_data(SL_DAT_CMP, int'(job.msg.tag), MESI_M, grant_data(entry));
          entry.socket_perm = MESI_M;
        end
        SL_UPGRADE: begin
          if (entry.socket_perm == MESI_S && rng.chance(60))
            send_msg(make_msg(SL_CMP, int'(job.msg.tag), line, MESI_M));
          else send_data(SL_DAT_CMP, int'(job.msg.tag), MESI_M, grant_data(entry));
          entry.socket_perm = MESI_M;
        end
        SL_WB_MTOI: begin
          // A snoop that already took the line leaves this writeback to drop
          if (entry.socket_perm == MESI_M) begin
            entry.previous = entry.memory;
            entry.memory   = job.data;
          end
          entry.socket_perm = MESI_I;
          wb_jobs.delete(int'(job.msg.tag));
          send_msg(make_msg(SL_CMP, int'(job.msg.tag), line, MESI_I));
        end
        SL_EVICT: begin
          if (entry.socket_perm == MESI_M)
            tb_fail($sformatf("stand-in: Evict of line %h that the socket holds in M", line));
          entry.socket_perm = MESI_I;
          send_msg(make_msg(SL_CMP, int'(job.msg.tag), line, MESI_I));
        end
        default: tb_fail($sformatf("stand-in: unexpected request %s", job.msg.opcode.name()));
      endcase
      served++;
      if (job.msg.opcode inside {SL_RD_SHARED, SL_RD_OWN, SL_UPGRADE}) begin
        entry.compack_wait = 1;
        compack_line[int'(job.msg.tag)] = line;
      end
      jobs.delete(i);
      i--;
    end
  endfunction

  // Snoop a remote line the socket may hold
  function void maybe_snoop();
    tb_standin_line entry;
    line_addr_t line;
    if (remote_lines.size() == 0 || !rng.chance(snoop_pct)) return;
    line  = remote_lines[rng.below(remote_lines.size())];
    entry = get_line(line);
    if (entry.socket_perm == MESI_I || entry.snoop_out) return;
    if (entry.compack_wait && !(early_snoop_pct != 0 && rng.chance(early_snoop_pct))) return;
    snoop_now(line);
  endfunction

  function void snoop_now(line_addr_t line);
    tb_standin_line entry;
    int tag;
    entry = get_line(line);
    tag = 512 + next_snoop;
    next_snoop = (next_snoop + 1) % 64;
    if (snoop_line.exists(tag)) return;
    snoop_line[tag] = line;
    entry.snoop_out = 1;
    snoops_sent++;
    send_msg(make_msg(rng.chance(50) ? SL_SNP_INV : SL_SNP_DATA, tag, line, MESI_I));
  endfunction

  function void snoop_done(int tag, bit with_data, line_data_t data, mesi_e state);
    tb_standin_line entry;
    if (!snoop_line.exists(tag))
      tb_fail($sformatf("stand-in: snoop answer for tag %0d with no snoop out", tag));
    entry = get_line(snoop_line[tag]);
    snoop_line.delete(tag);
    entry.snoop_out = 0;
    if (entry.socket_perm == MESI_M && !with_data)
      tb_fail($sformatf("stand-in: snoop of M line %h answered without data", entry.line));
    if (with_data) begin
      entry.previous = entry.memory;
      entry.memory   = data;
    end
    entry.socket_perm = state;
    // Write the line as another node would once the socket has let it go
    if (state == MESI_I && rng.chance(50)) begin
      writes++;
      set_agent(agent_home, entry.line, MESI_M);
      entry.previous = entry.memory;
      entry.memory   = tb_pattern({8'h77, tb_epoch[7:0], 8'(agent_home), 40'(writes)});
      model.write(agent_home, entry.line, tb_token_of(entry.memory));
      set_agent(agent_home, entry.line, MESI_I);
    end
  endfunction

  // ---------------------------------------------------------------------
  // Caching side: requests for the socket's local lines
  // ---------------------------------------------------------------------

  function void maybe_request();
    tb_standin_line entry;
    line_addr_t line;
    int tag;
    if (local_lines.size() == 0 || !rng.chance(request_pct)) return;
    line  = local_lines[rng.below(local_lines.size())];
    entry = get_line(line);
    if (entry.request_out || entry.wb_out) return;
    if (entry.state == MESI_M) begin
      // Write back, keeping a shared copy half of the time
      tag = 64 + next_tag;
      next_tag = (next_tag + 1) % 64;
      if (request_line_tag.exists(tag)) return;
      request_line_tag[tag] = int'(line);
      request_sent[tag] = tb_cycle;
      entry.wb_out = 1;
      if (rng.chance(50)) begin
        send_msg(make_msg(SL_WB_MTOI, tag, line, MESI_I));
        set_agent(agent_cache, line, MESI_I);
        entry.state = MESI_I;
      end else begin
        send_msg(make_msg(SL_WB_MTOS, tag, line, MESI_I));
        set_agent(agent_cache, line, MESI_S);
        entry.state = MESI_S;
      end
      wb_tx_data[tag] = entry.data;
      requests_sent++;
      return;
    end
    if (entry.state == MESI_S) begin
      if (rng.chance(50)) begin
        entry.state = MESI_I;
        set_agent(agent_cache, line, MESI_I);
      end
      return;
    end
    tag = next_tag;
    next_tag = (next_tag + 1) % 64;
    if (request_line_tag.exists(tag)) return;
    request_line_tag[tag] = int'(line);
    request_sent[tag] = tb_cycle;
    entry.request_out = 1;
    requests_sent++;
    send_msg(make_msg(rng.chance(50) ? SL_RD_OWN : SL_RD_SHARED, tag, line, MESI_I));
  endfunction

  function void request_done(int tag, line_data_t data, mesi_e state);
    tb_standin_line entry;
    line_addr_t line;
    if (!request_line_tag.exists(tag))
      tb_fail($sformatf("stand-in: completion for tag %0d with no request out", tag));
    line = line_addr_t'(request_line_tag[tag]);
    request_line_tag.delete(tag);
    request_sent.delete(tag);
    entry = get_line(line);
    entry.request_out = 0;
    send_msg(make_msg(SL_COMP_ACK, tag, line, MESI_I));
    if (!tb_pattern_ok(data)) tb_fail($sformatf("stand-in: torn data for line %h", line));
    entry.data  = data;
    entry.state = state;
    set_agent(agent_cache, line, state);
    if (state == MESI_M && rng.chance(70)) begin
      writes++;
      entry.data = tb_pattern({8'h66, tb_epoch[7:0], 8'(agent_cache), 40'(writes)});
      model.write(agent_cache, line, tb_token_of(entry.data));
    end
  endfunction

  // Socket snoop of one of its local lines, answered from the current state
  function void take_snoop(sl_msg_t msg);
    tb_standin_line entry;
    line_addr_t line;
    line  = line_of(msg.addr);
    entry = get_line(line);
    if (entry.wb_out) begin
      // Drop a writeback that has not left yet; the snoop answer carries the data
      foreach (tx_msg_q[SL_CH_REQ][i]) begin
        int tag;
        tag = int'(tx_msg_q[SL_CH_REQ][i].tag);
        if (tx_msg_q[SL_CH_REQ][i].opcode inside {SL_WB_MTOI, SL_WB_MTOS} && line_of(
                tx_msg_q[SL_CH_REQ][i].addr
            ) == line) begin
          tx_msg_q[SL_CH_REQ].delete(i);
          wb_tx_data.delete(tag);
          request_line_tag.delete(tag);
          request_sent.delete(tag);
          entry.wb_out = 0;
          if (tb_verbose) tb_note($sformatf("stand-in drops its writeback of line %h", line));
          break;
        end
      end
      send_data(SL_DAT_SNP, int'(msg.tag), MESI_I, entry.data);
      entry.state = MESI_I;
      set_agent(agent_cache, line, MESI_I);
      return;
    end
    if (msg.opcode == SL_SNP_INV) begin
      if (entry.state == MESI_M) send_data(SL_DAT_SNP, int'(msg.tag), MESI_I, entry.data);
      else send_msg(make_msg(SL_RSP_I, int'(msg.tag), line, MESI_I));
      entry.state = MESI_I;
    end else begin
      if (entry.state == MESI_M) begin
        send_data(SL_DAT_SNP, int'(msg.tag), MESI_S, entry.data);
        entry.state = MESI_S;
      end else if (entry.state == MESI_S) begin
        send_msg(make_msg(SL_RSP_S, int'(msg.tag), line, MESI_S));
      end else begin
        send_msg(make_msg(SL_RSP_I, int'(msg.tag), line, MESI_I));
      end
    end
    set_agent(agent_cache, line, entry.state);
  endfunction

  // ---------------------------------------------------------------------
  // Link
  // ---------------------------------------------------------------------

  function void take_beat(sl_dat_t beat);
    string key;
    tb_beats held;
    int tag;
    tag = int'(beat.tag);
    key = $sformatf("%0d:%0d", beat.opcode, tag);
    if (!in_beats.exists(key)) begin
      held = new();
      held.state = beat.state;
      in_beats[key] = held;
    end
    held = in_beats[key];
    held.data[int'(beat.beat)*BEAT_W+:BEAT_W] = beat.data;
    held.count++;
    if (held.count < BEATS_PER_LINE) return;
    in_beats.delete(key);
    case (beat.opcode)
      SL_DAT_CMP: request_done(tag, held.data, held.state);
      SL_DAT_SNP: snoop_done(tag, 1, held.data, held.state);
      default: begin
        if (wb_jobs.exists(tag)) begin
          wb_jobs[tag].has_data = 1;
          wb_jobs[tag].data = held.data;
        end else begin
          wb_data[tag] = held.data;
        end
      end
    endcase
  endfunction

  function void take_msg(sl_msg_t msg);
    int tag;
    tag = int'(msg.tag);
    case (msg.opcode)
      SL_RD_SHARED, SL_RD_OWN, SL_UPGRADE, SL_WB_MTOI, SL_EVICT: take_request(msg);
      SL_SNP_INV, SL_SNP_DATA: take_snoop(msg);
      SL_COMP_ACK: begin
        if (!compack_line.exists(tag))
          tb_fail($sformatf("stand-in: CompAck for tag %0d with no completion", tag));
        begin
          tb_standin_line entry;
          entry = get_line(compack_line[tag]);
          entry.compack_wait = 0;
          if (snoop_on_compack && entry.socket_perm != MESI_I && !entry.snoop_out)
            snoop_now(entry.line);
        end
        compack_line.delete(tag);
      end
      SL_RSP_I: snoop_done(tag, 0, '0, MESI_I);
      SL_RSP_S: snoop_done(tag, 0, '0, MESI_S);
      SL_DEFER: ;
      SL_CMP: begin
        tb_standin_line entry;
        if (!request_line_tag.exists(tag))
          tb_fail($sformatf("stand-in: Cmp for tag %0d with nothing out", tag));
        entry = get_line(line_addr_t'(request_line_tag[tag]));
        entry.wb_out = 0;
        request_line_tag.delete(tag);
        request_sent.delete(tag);
      end
      default: tb_fail($sformatf("stand-in: unexpected %s", msg.opcode.name()));
    endcase
  endfunction

  function void cycle(input bit rx_valid, input sl_flit_t rx_flit, output bit tx_valid,
                      output sl_flit_t tx_flit);
    int slot;
    if (rx_valid) begin
      tx_credit[SL_CH_REQ] += int'(rx_flit.credit.req);
      tx_credit[SL_CH_SNP] += int'(rx_flit.credit.snp);
      tx_credit[SL_CH_RSP] += int'(rx_flit.credit.rsp);
      tx_credit[3] += int'(rx_flit.credit.dat);
      for (int s = 0; s < SL_MSG_SLOTS; s++) begin
        if (!rx_flit.msg[s].valid) continue;
        if (granted[sl_chan_of(rx_flit.msg[s].opcode)] == 0)
          tb_fail($sformatf(
                  "stand-in: socket sent %s without a credit", rx_flit.msg[s].opcode.name()));
        granted[sl_chan_of(rx_flit.msg[s].opcode)]--;
        to_return[sl_chan_of(rx_flit.msg[s].opcode)]++;
        take_msg(rx_flit.msg[s]);
      end
      if (rx_flit.dat.valid) begin
        if (granted[3] == 0) tb_fail("stand-in: socket sent a data beat without a credit");
        granted[3]--;
        to_return[3]++;
        take_beat(rx_flit.dat);
      end
    end

    serve_jobs();
    if (started) begin
      maybe_snoop();
      maybe_request();
    end

    tx_flit = '0;
    slot = 0;
    for (int ch = 2; ch >= 0; ch--) begin
      while (slot < SL_MSG_SLOTS && tx_msg_q[ch].size() != 0 && tx_credit[ch] > 0) begin
        int tag;
        tx_flit.msg[slot] = tx_msg_q[ch].pop_front();
        tag = int'(tx_flit.msg[slot].tag);
        if (tx_flit.msg[slot].opcode inside {SL_WB_MTOI, SL_WB_MTOS}) begin
          send_data(SL_DAT_WR, tag, MESI_I, wb_tx_data[tag]);
          wb_tx_data.delete(tag);
        end
        slot++;
        tx_credit[ch]--;
      end
    end
    if (tx_dat_q.size() != 0 && tx_credit[3] > 0) begin
      tx_flit.dat = tx_dat_q.pop_front();
      tx_credit[3]--;
    end
    for (int ch = 0; ch < 4; ch++) begin
      int give;
      give = to_return[ch] > (ch == 3 ? 3 : 7) ? (ch == 3 ? 3 : 7) : to_return[ch];
      to_return[ch] -= give;
      granted[ch] += give;
      case (ch)
        0: tx_flit.credit.req = SL_MSG_CREDIT_W'(give);
        1: tx_flit.credit.snp = SL_MSG_CREDIT_W'(give);
        2: tx_flit.credit.rsp = SL_MSG_CREDIT_W'(give);
        default: tx_flit.credit.dat = SL_DAT_CREDIT_W'(give);
      endcase
    end
    tx_valid = slot != 0 || tx_flit.dat.valid || tx_flit.credit != '0;
    if (tx_credit[0] > 0) started = 1;
  endfunction
endclass
