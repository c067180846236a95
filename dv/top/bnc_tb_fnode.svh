// Fabric-side agents: link ends, node model and behavioral home

// Request, writeback or home transaction of a fabric-side agent
class tb_freq;
  fab_op_e opcode;
  int txn;
  line_addr_t line;
  tb_cop op;
  bit granted;
  bit with_data;
  line_data_t data;
  bit poison;
  int acks_due;
  int acks_got;
  bit inv_seen;
  bit error;
  bit stale;
  bit acked;
  bit forward_served;
  tb_pkt parked;
  longint unsigned sent;
endclass

// Line as one fabric-side node sees it
class tb_fline;
  line_addr_t line;
  mesi_e state;
  line_data_t data;
  tb_freq request;
  tb_freq writeback;
endclass

// Two fabric ports with their own link layer, packets in and out
virtual class tb_fagent;
  int node;
  tb_rng rng;
  tb_fab_link links[FAB_PORTS];
  tb_pkt partial[FAB_PORTS][FAB_VNETS];
  tb_pkt out_q[FAB_PORTS][FAB_VNETS][$];
  bit last_valid[FAB_PORTS];
  fab_flit_t last_flit[FAB_PORTS];
  // The switch port starts on this agent's first flit, so a cycle without a
  // flit is an error only once the switch has sent one
  bit heard[FAB_PORTS];
  bit strict = 1;
  // Port for every packet, or -1 for the address hash
  int force_port = -1;
  longint unsigned packets_in;
  longint unsigned packets_out;

  function new(int node_id, longint unsigned seed);
    node = node_id;
    rng  = new(seed);
    for (int p = 0; p < FAB_PORTS; p++)
      links[p] = new($sformatf("node %0d port %0d", node_id, p), seed + 64'(p) + 1);
    agent_reset();
  endfunction

  // Ports run from the first cycle, as a controller does once enabled
  function void agent_reset();
    for (int p = 0; p < FAB_PORTS; p++) begin
      links[p].reset();
      links[p].up = 1;
      for (int v = 0; v < FAB_VNETS; v++) begin
        links[p].credit_out[v] = fab_credit_t'(links[p].rx_capacity[v]);
        partial[p][v] = null;
        out_q[p][v].delete();
      end
      last_valid[p] = 0;
      last_flit[p] = '0;
      heard[p] = 0;
    end
  endfunction

  pure virtual function void handle(tb_pkt packet);

  function fab_hdr_t make_hdr(fab_op_e opcode, int dst, line_addr_t line);
    fab_hdr_t hdr;
    hdr = '0;
    hdr.opcode = opcode;
    hdr.dst = node_t'(dst);
    hdr.src = node_t'(node);
    hdr.addr = pa_of(line);
    return hdr;
  endfunction

  function void send(fab_hdr_t hdr, bit has_data, line_data_t data, bit poison);
    tb_pkt packet;
    int port;
    packet = new();
    packet.hdr = hdr;
    packet.vnet = vnet_of(hdr.opcode);
    packet.has_data = has_data;
    packet.beat[0] = data[BEAT_W-1:0];
    packet.beat[1] = data[2*BEAT_W-1:BEAT_W];
    packet.poison[0] = poison;
    packet.poison[1] = poison;
    packet.from_node = node;
    if (has_data != fab_has_data(hdr.opcode))
      tb_fail($sformatf("node %0d model: %s built with the wrong data flag", node, hdr.opcode.name()
              ));
    port = force_port >= 0 ? force_port : int'(^line_of(hdr.addr));
    packet.from_port = port;
    out_q[port][int'(packet.vnet)].push_back(packet);
    packets_out++;
    if (tb_verbose) tb_note($sformatf("node %0d model sends %s", node, packet.describe()));
  endfunction

  // Take the switch's flit for one port and assemble packets
  function void receive(int port, bit valid, fab_flit_t flit);
    tb_fab_link link;
    link = links[port];
    if (valid) heard[port] = 1;
    link.strict = strict && heard[port];
    link.rx_cycle(valid, flit);
    while (link.rx_out.size() != 0) begin
      fab_flit_t in_flit;
      tb_pkt packet;
      int v;
      in_flit = link.rx_out.pop_front();
      v = int'(in_flit.sb.vnet);
      case (in_flit.sb.ftype)
        FT_CTRL, FT_DHEAD: begin
          if (partial[port][v] != null)
            tb_fail($sformatf("node %0d model port %0d: new packet inside a data packet", node, port
                    ));
          packet = new();
          packet.hdr = in_flit.sb.hdr;
          packet.vnet = in_flit.sb.vnet;
          packet.has_data = in_flit.sb.ftype == FT_DHEAD;
          packet.beat[0] = in_flit.payload;
          packet.poison[0] = in_flit.sb.poison;
          packet.from_port = port;
          if (packet.has_data) begin
            partial[port][v] = packet;
          end else begin
            link.free(v, 1);
            packets_in++;
            handle(packet);
          end
        end
        FT_DTAIL: begin
          packet = partial[port][v];
          if (packet == null)
            tb_fail($sformatf("node %0d model port %0d: data tail without a head", node, port));
          packet.beat[1]   = in_flit.payload;
          packet.poison[1] = in_flit.sb.poison;
          partial[port][v] = null;
          link.free(v, 2);
          packets_in++;
          handle(packet);
        end
        default: ;
      endcase
    end
  endfunction

  // Give the next flit for one port, responses and forwards ahead of requests
  function void transmit(int port);
    tb_fab_link link;
    int order[FAB_VNETS];
    link  = links[port];
    order = '{int'(VN_RSP), int'(VN_FWD), int'(VN_REQ)};
    foreach (order[k]) begin
      int v;
      v = order[k];
      while (out_q[port][v].size() != 0 && link.can_send(
          v, out_q[port][v][0].flits()
      )) begin
        tb_pkt packet;
        fab_flit_t flit;
        packet = out_q[port][v].pop_front();
        flit = '0;
        flit.sb.vnet = packet.vnet;
        flit.sb.hdr = packet.hdr;
        flit.sb.ftype = packet.has_data ? FT_DHEAD : FT_CTRL;
        flit.sb.poison = packet.poison[0];
        flit.payload = packet.beat[0];
        link.queue_flit(flit);
        if (packet.has_data) begin
          flit.sb.ftype  = FT_DTAIL;
          flit.sb.poison = packet.poison[1];
          flit.payload   = packet.beat[1];
          link.queue_flit(flit);
        end
      end
    end
    link.tick();
    link.tx_cycle(last_valid[port], last_flit[port]);
  endfunction

  function int queued();
    int count;
    count = 0;
    for (int p = 0; p < FAB_PORTS; p++)
    for (int v = 0; v < FAB_VNETS; v++) count += out_q[p][v].size();
    return count;
  endfunction

  function line_data_t packet_data(tb_pkt packet);
    return {packet.beat[1], packet.beat[0]};
  endfunction
endclass

// Protocol agent standing in for a further node of the machine
class tb_fnode extends tb_fagent;
  tb_ref model;
  int homes = TB_NODES;

  // Settings
  int max_outstanding = 32;
  bit error_ok[line_addr_t];
  // Node that a request for the line is sent to, in place of its home
  int dst_override[line_addr_t];
  bit random_on = 0;
  int random_ops_left = 0;
  line_addr_t random_lines[$];
  int random_depth = 4;
  int store_pct = 35;
  int evict_pct = 15;
  // Forwards are held a random number of cycles in this range before they
  // are answered, as by a node whose socket snoop is slow
  int fwd_hold_min = 0;
  int fwd_hold_max = 0;
  // Chance that the owner writes a held forward's line back meanwhile
  int fwd_putm_pct = 0;
  // Invs are answered a random number of cycles in this range after they
  // arrive, and the copy is kept until then
  int inv_hold_min = 0;
  int inv_hold_max = 0;

  tb_fline lines[line_addr_t];
  tb_freq requests[int];
  tb_freq writebacks[int];
  tb_cop script[$];
  tb_pkt held[$];
  longint unsigned held_due[$];
  tb_pkt held_invs[$];
  longint unsigned held_inv_due[$];
  longint unsigned write_count;
  // Uncached target: device registers and the operations not yet performed,
  // each after uc_latency cycles at most
  longint unsigned uc_regs[pa_t];
  bit uc_reg_poison[pa_t];
  tb_pkt uc_q[$];
  longint unsigned uc_ready[$];
  int uc_latency = 6;
  longint unsigned uc_performed;

  // Statistics
  longint unsigned ops_done;
  longint unsigned requests_done;
  longint unsigned invs_acked;
  longint unsigned invs_while_waiting;
  longint unsigned forwards_served;
  longint unsigned forwards_parked;
  longint unsigned data_grants;
  longint unsigned dataless_grants;
  longint unsigned use_once;
  longint unsigned error_rsps;
  longint unsigned putms;
  longint unsigned stale_wbacks;
  longint unsigned forwards_held;
  longint unsigned putms_on_hold;

  function new(int node_id, tb_ref model_in, longint unsigned seed);
    super.new(node_id, seed);
    model = model_in;
    reset();
  endfunction

  virtual function void reset();
    agent_reset();
    lines.delete();
    requests.delete();
    writebacks.delete();
    script.delete();
    held.delete();
    uc_regs.delete();
    uc_reg_poison.delete();
    uc_q.delete();
    uc_ready.delete();
    held_due.delete();
    held_invs.delete();
    held_inv_due.delete();
    error_ok.delete();
    dst_override.delete();
    random_on = 0;
  endfunction

  function int agent_id();
    return 1000 + node;
  endfunction

  function tb_fline get_line(line_addr_t line);
    tb_fline entry;
    if (lines.exists(line)) return lines[line];
    entry = new();
    entry.line = line;
    entry.state = MESI_I;
    lines[line] = entry;
    return entry;
  endfunction

  function mesi_e state_of(line_addr_t line);
    if (!lines.exists(line)) return MESI_I;
    return lines[line].state;
  endfunction

  function void set_state(tb_fline entry, mesi_e state);
    if (entry.state == state) return;
    entry.state = state;
    model.set_state(agent_id(), entry.line, state);
  endfunction

  function tb_cop push_op(tb_op_kind_e kind, line_addr_t line);
    tb_cop op;
    op = new();
    op.agent = agent_id();
    op.core = 0;
    op.kind = kind;
    op.line = line;
    script.push_back(op);
    return op;
  endfunction

  // A line with a request, a writeback or a queued operation
  function bit busy(line_addr_t line);
    foreach (script[i]) if (script[i].line == line) return 1;
    return lines.exists(line) && (lines[line].request != null || lines[line].writeback != null);
  endfunction

  virtual function bit idle();
    return script.size() == 0 && requests.num() == 0 && writebacks.num() == 0 && held.size() == 0 &&
        held_invs.size() == 0 && uc_q.size() == 0 && (!random_on || random_ops_left <= 0);
  endfunction

  function int free_txn(bit writeback);
    int base;
    int count;
    base  = writeback ? 128 : 0;
    count = writeback ? 16 : 128;
    for (int t = base; t < base + count; t++)
    if (!(writeback ? writebacks.exists(t) : requests.exists(t))) return t;
    return -1;
  endfunction

  function void finish(tb_cop op);
    model.complete(op);
    ops_done++;
  endfunction

  function void perform_store(tb_fline entry, tb_cop op);
    longint unsigned token;
    write_count++;
    token = {8'h4E, tb_epoch[7:0], 8'(node), 40'(write_count)};
    op.token = token;
    entry.data = tb_pattern(token);
    model.write(agent_id(), entry.line, token);
  endfunction

  // ---------------------------------------------------------------------
  // Requester side
  // ---------------------------------------------------------------------

  function bit start_op(tb_cop op);
    tb_fline entry;
    entry = get_line(op.line);
    case (op.kind)
      OP_LOAD: begin
        if (entry.state != MESI_I) begin
          model.issue(op);
          model.check_load(op, entry.data);
          finish(op);
          return 1;
        end
        return send_request(F_RD_SHARED, entry, op);
      end
      OP_STORE: begin
        if (entry.state == MESI_M) begin
          model.issue(op);
          perform_store(entry, op);
          finish(op);
          return 1;
        end
        return send_request(entry.state == MESI_S ? F_UPGRADE : F_RD_OWN, entry, op);
      end
      default: begin
        model.issue(op);
        if (entry.state == MESI_S) set_state(entry, MESI_I);
        if (entry.state != MESI_M) begin
          finish(op);
          return 1;
        end
        return send_putm(entry, op);
      end
    endcase
  endfunction

  function bit send_request(fab_op_e opcode, tb_fline entry, tb_cop op);
    tb_freq request;
    fab_hdr_t hdr;
    int txn;
    txn = free_txn(0);
    if (txn < 0) return 0;
    model.issue(op);
    request = new();
    request.opcode = opcode;
    request.txn = txn;
    request.line = entry.line;
    request.op = op;
    request.sent = tb_cycle;
    requests[txn] = request;
    entry.request = request;
    hdr = make_hdr(
        opcode,
        dst_override.exists(
            entry.line
        ) ? dst_override[entry.line] : tb_home_of(
            entry.line
        ),
        entry.line
    );
    hdr.req_node = node_t'(node);
    hdr.req_txn = txn_t'(txn);
    send(hdr, 0, '0, 0);
    return 1;
  endfunction

  function bit send_putm(tb_fline entry, tb_cop op);
    tb_freq wb;
    fab_hdr_t hdr;
    int txn;
    txn = free_txn(1);
    if (txn < 0) return 0;
    wb = new();
    wb.opcode = F_PUTM;
    wb.txn = txn;
    wb.line = entry.line;
    wb.op = op;
    wb.data = entry.data;
    wb.sent = tb_cycle;
    writebacks[txn] = wb;
    entry.writeback = wb;
    hdr = make_hdr(F_PUTM, tb_home_of(entry.line), entry.line);
    hdr.req_node = node_t'(node);
    hdr.req_txn = txn_t'(txn);
    send(hdr, 1, entry.data, 0);
    set_state(entry, MESI_I);
    putms++;
    return 1;
  endfunction

  // Answer the held forwards that are due, in arrival order per line
  function void serve_held();
    bit waiting[line_addr_t];
    for (int i = 0; i < held.size(); i++) begin
      line_addr_t line;
      line = line_of(held[i].hdr.addr);
      if (waiting.exists(line) || held_due[i] > tb_cycle) begin
        waiting[line] = 1;
        continue;
      end
      serve_forward(get_line(line), held[i]);
      held.delete(i);
      held_due.delete(i);
      i--;
    end
  endfunction

  // Answer the held Invs that are due
  function void ack_held_invs();
    for (int i = 0; i < held_invs.size(); i++) begin
      if (held_inv_due[i] > tb_cycle) continue;
      ack_inv(held_invs[i], get_line(line_of(held_invs[i].hdr.addr)));
      held_invs.delete(i);
      held_inv_due.delete(i);
      i--;
    end
  endfunction

  function bit inv_held(line_addr_t line);
    foreach (held_invs[i]) if (line_of(held_invs[i].hdr.addr) == line) return 1;
    return 0;
  endfunction

  // Start script operations, one outstanding per line, in order per line
  function void step();
    bit blocked[line_addr_t];
    serve_held();
    ack_held_invs();
    serve_uc();
    if (random_on && random_ops_left > 0 && script.size() < random_depth &&
        random_lines.size() != 0) begin
      int pick;
      tb_op_kind_e kind;
      pick = rng.below(100);
      kind = pick < store_pct ? OP_STORE : (pick < store_pct + evict_pct ? OP_EVICT : OP_LOAD);
      void'(push_op(kind, random_lines[rng.below(random_lines.size())]));
      random_ops_left--;
    end
    for (int i = 0; i < script.size(); i++) begin
      tb_fline entry;
      line_addr_t line;
      line  = script[i].line;
      entry = get_line(line);
      if (blocked.exists(line) || entry.request != null || entry.writeback != null ||
          (held_invs.size() != 0 && inv_held(line))) begin
        blocked[line] = 1;
        continue;
      end
      if (requests.num() >= max_outstanding) break;
      if (!start_op(script[i])) begin
        blocked[line] = 1;
        continue;
      end
      script.delete(i);
      i--;
    end
  endfunction

  function void take_response(tb_pkt packet, tb_fline entry);
    tb_freq request;
    int txn;
    txn = int'(packet.hdr.req_txn);
    if (packet.hdr.to_home || int'(packet.hdr.req_node) != node)
      tb_fail($sformatf("node %0d model: %s not addressed to a requester", node, packet.describe()
              ));
    if (!requests.exists(txn) || requests[txn].line != entry.line)
      tb_fail($sformatf("node %0d model: %s matches no request", node, packet.describe()));
    request = requests[txn];
    if (packet.hdr.opcode == F_INV_ACK) begin
      request.acks_got++;
      try_complete(request, entry);
      return;
    end
    if (request.granted)
      tb_fail($sformatf("node %0d model: second grant %s", node, packet.describe()));
    case (packet.hdr.opcode)
      F_DATA_S: begin
        if (request.opcode != F_RD_SHARED)
          tb_fail($sformatf(
                  "node %0d model: DataS for %s line %h", node, request.opcode.name(), entry.line));
      end
      F_DATA_M: begin
        if (request.opcode == F_RD_SHARED)
          tb_fail($sformatf("node %0d model: DataM for RdShared line %h", node, entry.line));
      end
      F_GRANT_M: begin
        if (request.opcode != F_UPGRADE)
          tb_fail($sformatf(
                  "node %0d model: GrantM for %s line %h", node, request.opcode.name(), entry.line
                  ));
        if (request.inv_seen || entry.state != MESI_S)
          tb_fail($sformatf(
                  "node %0d model: GrantM without data for line %h after an Inv took the copy",
                  node,
                  entry.line
                  ));
      end
      default: begin
        if (!error_ok.exists(entry.line))
          tb_fail($sformatf("node %0d model: unexpected %s", node, packet.describe()));
        request.error = 1;
      end
    endcase
    request.granted = 1;
    request.with_data = packet.has_data;
    request.data = packet_data(packet);
    request.poison = packet.poison[0] | packet.poison[1];
    request.acks_due = int'(packet.hdr.ack_cnt);
    if (request.poison && !error_ok.exists(entry.line))
      tb_fail($sformatf("node %0d model: poisoned %s", node, packet.describe()));
    try_complete(request, entry);
  endfunction

  function void try_complete(tb_freq request, tb_fline entry);
    tb_pkt parked;
    if (!request.granted) return;
    if (request.acks_got > request.acks_due)
      tb_fail($sformatf(
              "node %0d model: %0d InvAcks for line %h, ack count %0d",
              node,
              request.acks_got,
              entry.line,
              request.acks_due
              ));
    if (request.acks_got < request.acks_due) return;
    requests.delete(request.txn);
    entry.request = null;
    requests_done++;
    if (request.error) begin
      error_rsps++;
      if (request.opcode != F_UPGRADE) set_state(entry, MESI_I);
    end else if (request.opcode == F_RD_SHARED) begin
      if (!tb_pattern_ok(request.data))
        tb_fail($sformatf("node %0d model: torn DataS for line %h", node, entry.line));
      model.check_load(request.op, request.data);
      if (request.inv_seen) begin
        use_once++;
      end else begin
        entry.data = request.data;
        set_state(entry, MESI_S);
      end
      data_grants++;
    end else begin
      if (request.with_data) begin
        entry.data = request.data;
        data_grants++;
      end else begin
        dataless_grants++;
      end
      set_state(entry, MESI_M);
      perform_store(entry, request.op);
    end
    finish(request.op);
    parked = request.parked;
    if (parked != null) serve_forward(entry, parked);
  endfunction

  function void take_wback(tb_pkt packet, tb_fline entry);
    tb_freq wb;
    int txn;
    txn = int'(packet.hdr.req_txn);
    if (!writebacks.exists(txn) || writebacks[txn].line != entry.line)
      tb_fail($sformatf("node %0d model: %s matches no PutM", node, packet.describe()));
    wb = writebacks[txn];
    if (wb.acked) tb_fail($sformatf("node %0d model: second WbAck %s", node, packet.describe()));
    wb.acked = 1;
    wb.stale = packet.hdr.stale;
    if (wb.stale) stale_wbacks++;
    else if (wb.forward_served)
      tb_fail(
          $sformatf(
          "node %0d model: WbAck for line %h not stale after a forward was served", node, entry.line
          ));
    retire_wb(wb, entry);
  endfunction

  // A stale WbAck keeps the data until the forward it implies is served
  function void retire_wb(tb_freq wb, tb_fline entry);
    if (!wb.acked || (wb.stale && !wb.forward_served)) return;
    writebacks.delete(wb.txn);
    entry.writeback = null;
    finish(wb.op);
  endfunction

  // ---------------------------------------------------------------------
  // Sharer and owner side
  // ---------------------------------------------------------------------

  function void take_inv(tb_pkt packet, tb_fline entry);
    if (!packet.hdr.to_home && int'(packet.hdr.req_node) == node)
      tb_fail($sformatf(
              "node %0d model: Inv names this node as requester, line %h", node, entry.line));
    if (entry.state == MESI_M)
      tb_fail($sformatf("node %0d model: Inv for line %h held in M", node, entry.line));
    if (entry.request != null) begin
      entry.request.inv_seen = 1;
      invs_while_waiting++;
    end
    if (inv_hold_max > 0) begin
      held_invs.push_back(packet);
      held_inv_due.push_back(tb_cycle + 64'(inv_hold_min) +
                             64'(rng.below(inv_hold_max - inv_hold_min + 1)));
      return;
    end
    ack_inv(packet, entry);
  endfunction

  // Drop the copy and ack the Inv to the home or the requester
  function void ack_inv(tb_pkt packet, tb_fline entry);
    fab_hdr_t hdr;
    set_state(entry, MESI_I);
    invs_acked++;
    if (packet.hdr.to_home) begin
      hdr = make_hdr(F_INV_ACK, int'(packet.hdr.src), entry.line);
      hdr.to_home = 1;
      hdr.home_txn = packet.hdr.home_txn;
    end else begin
      hdr = make_hdr(F_INV_ACK, int'(packet.hdr.req_node), entry.line);
    end
    hdr.req_node = packet.hdr.req_node;
    hdr.req_txn  = packet.hdr.req_txn;
    send(hdr, 0, '0, 0);
  endfunction

  function void take_forward(tb_pkt packet, tb_fline entry);
    if (!packet.hdr.to_home && int'(packet.hdr.req_node) == node)
      tb_fail($sformatf(
              "node %0d model: forward names this node as requester, line %h", node, entry.line));
    if (entry.request != null) begin
      if (entry.request.parked != null)
        tb_fail($sformatf("node %0d model: second forward parked for line %h", node, entry.line));
      entry.request.parked = packet;
      forwards_parked++;
      return;
    end
    if (fwd_hold_max > 0) begin
      hold_forward(entry, packet);
      return;
    end
    serve_forward(entry, packet);
  endfunction

  // Keep a forward for a while, and perhaps write its line back meanwhile
  // with an eviction put ahead of the script
  function void hold_forward(tb_fline entry, tb_pkt packet);
    held.push_back(packet);
    held_due.push_back(tb_cycle + 64'(fwd_hold_min) +
                       64'(rng.below(fwd_hold_max - fwd_hold_min + 1)));
    forwards_held++;
    if (entry.state == MESI_M && entry.writeback == null && int'(rng.below(100)) < fwd_putm_pct) begin
      tb_cop op;
      op = new();
      op.agent = agent_id();
      op.core = 0;
      op.kind = OP_EVICT;
      op.line = entry.line;
      script.push_front(op);
      putms_on_hold++;
    end
  endfunction

  function void serve_forward(tb_fline entry, tb_pkt packet);
    fab_hdr_t hdr;
    line_data_t data;
    bit from_wb;
    from_wb = entry.writeback != null && !entry.writeback.forward_served;
    if (!from_wb && entry.state != MESI_M)
      tb_fail($sformatf(
              "node %0d model: %s for line %h held in %s",
              node,
              packet.hdr.opcode.name(),
              entry.line,
              entry.state.name()
              ));
    data = from_wb ? entry.writeback.data : entry.data;
    forwards_served++;

    // Data to the requester, or to the home alone for a forward naming the home
    if (!packet.hdr.to_home) begin
      hdr = make_hdr(
          packet.hdr.opcode == F_FWD_RD_SHARED ? F_DATA_S : F_DATA_M,
          int'(packet.hdr.req_node),
          entry.line
      );
      hdr.req_node = packet.hdr.req_node;
      hdr.req_txn = packet.hdr.req_txn;
      hdr.home_txn = packet.hdr.home_txn;
      hdr.ack_cnt = packet.hdr.ack_cnt;
      send(hdr, 1, data, 0);
    end
    if (packet.hdr.opcode == F_FWD_RD_SHARED || packet.hdr.to_home) begin
      hdr = make_hdr(F_HOME_DATA, int'(packet.hdr.src), entry.line);
      hdr.to_home = 1;
      hdr.home_txn = packet.hdr.home_txn;
      hdr.req_node = packet.hdr.req_node;
      hdr.req_txn = packet.hdr.req_txn;
      send(hdr, 1, data, 0);
    end
    if (from_wb) begin
      entry.writeback.forward_served = 1;
      retire_wb(entry.writeback, entry);
    end else begin
      set_state(entry, packet.hdr.opcode == F_FWD_RD_SHARED ? MESI_S : MESI_I);
    end
  endfunction

  // Queue an uncached operation of the controller, whose order it keeps
  function void take_uc(tb_pkt packet);
    pa_t addr;
    addr = packet.hdr.addr;
    if (tb_uc_target(addr) != node || addr < TB_UC_BASE)
      tb_fail($sformatf("node %0d model: %s, not one of this node's registers", node,
                        packet.describe()));
    if (packet.hdr.opcode != F_INT_MSG && addr[2:0] != 0)
      tb_fail($sformatf("node %0d model: %s at an unaligned address", node, packet.describe()));
    uc_q.push_back(packet);
    uc_ready.push_back(tb_cycle + longint'(rng.range(1, uc_latency)));
  endfunction

  // Perform uncached operations in arrival order and answer UcData or UcAck
  function void serve_uc();
    while (uc_q.size() != 0 && uc_ready[0] <= tb_cycle) begin
      tb_pkt packet;
      fab_hdr_t hdr;
      pa_t addr;
      logic [7:0] info;
      longint unsigned value;
      longint unsigned data;
      bit poison;
      packet = uc_q.pop_front();
      void'(uc_ready.pop_front());
      addr = packet.hdr.addr;
      info = packet.hdr.info[7:0];
      value = uc_regs.exists(addr) ? uc_regs[addr] : tb_uc_init(addr);
      poison = uc_reg_poison.exists(addr) ? uc_reg_poison[addr] : 1'b0;
      hdr = make_hdr(F_UC_ACK, int'(packet.hdr.src), line_of(addr));
      hdr.addr = addr;
      hdr.req_node = packet.hdr.req_node;
      hdr.req_txn = packet.hdr.req_txn;
      uc_performed++;
      case (packet.hdr.opcode)
        F_UC_WR: begin
          data = packet.beat[0][63:0];
          model.uc_performed(node, SL_UC_WR, addr, info, data, packet.poison[0]);
          uc_regs[addr] = tb_uc_merge(value, data, info);
          uc_reg_poison[addr] = packet.poison[0];
          send(hdr, 0, '0, 0);
        end
        F_UC_RD: begin
          model.uc_performed(node, SL_UC_RD, addr, info, 0, 0);
          hdr.opcode = F_UC_DATA;
          send(hdr, 1, line_data_t'(value), poison);
        end
        default: begin
          model.uc_performed(node, SL_INT_MSG, addr, info, 0, 0);
          send(hdr, 0, '0, 0);
        end
      endcase
    end
  endfunction

  virtual function void handle(tb_pkt packet);
    tb_fline entry;
    if (int'(packet.hdr.dst) != node)
      tb_fail($sformatf("node %0d model received %s", node, packet.describe()));
    if (tb_verbose) tb_note($sformatf("node %0d model takes %s", node, packet.describe()));
    if (packet.hdr.opcode inside {F_UC_RD, F_UC_WR, F_INT_MSG}) begin
      take_uc(packet);
      return;
    end
    entry = get_line(line_of(packet.hdr.addr));
    case (packet.hdr.opcode)
      F_DATA_S, F_DATA_M, F_GRANT_M, F_INV_ACK, F_ERR_RSP: take_response(packet, entry);
      F_WB_ACK: take_wback(packet, entry);
      F_INV: take_inv(packet, entry);
      F_FWD_RD_SHARED, F_FWD_RD_OWN: take_forward(packet, entry);
      default: tb_fail($sformatf("node %0d model: unexpected %s", node, packet.describe()));
    endcase
  endfunction
endclass

// Home line of the behavioral home
class tb_hline;
  line_addr_t line;
  exd_kind_e kind;
  int owner;
  int pointers[$];
  bit pairs[PAIR_VEC_W];
  line_data_t memory;
  bit busy;
  tb_pkt waiting[$];
endclass

// Node model that is also the behavioral home of its own lines
class tb_fhome extends tb_fnode;
  int node_count;
  tb_hline home_lines[line_addr_t];

  // Lines whose lookup the home treats as unknown: every request and PutM
  // of such a line is answered with ErrRsp and its data dropped
  bit lost_lines[line_addr_t];
  longint unsigned errors_sent;

  // Planted faults for the self-tests
  bit plant_vector_grant = 0;
  bit plant_skip_inv = 0;

  longint unsigned vector_entries;
  longint unsigned invs_sent;
  longint unsigned forwards_sent;
  longint unsigned grants_without_data;
  longint unsigned stale_sent;

  // A home that never issues requests of its own needs no reference model
  function new(int node_id, int count, longint unsigned seed, tb_ref model_in = null);
    super.new(node_id, model_in, seed);
    node_count = count;
  endfunction

  virtual function void reset();
    super.reset();
    home_lines.delete();
    lost_lines.delete();
  endfunction

  virtual function bit idle();
    foreach (home_lines[line]) if (home_lines[line].busy) return 0;
    return super.idle();
  endfunction

  function tb_hline home_line(line_addr_t line);
    tb_hline entry;
    if (home_lines.exists(line)) return home_lines[line];
    entry = new();
    entry.line = line;
    entry.kind = EXD_INVALID;
    entry.memory = tb_pattern(tb_init_token(line));
    home_lines[line] = entry;
    return entry;
  endfunction

  function bit listed(tb_hline entry, int requester);
    foreach (entry.pointers[i]) if (entry.pointers[i] == requester) return 1;
    return 0;
  endfunction

  // Add a sharer, moving to the pair vector on the fifth
  function void add_sharer(tb_hline entry, int sharer);
    if (entry.kind == EXD_FRESH_VEC) begin
      entry.pairs[sharer/2] = 1;
      return;
    end
    if (listed(entry, sharer)) return;
    if (entry.pointers.size() < PTR_SLOTS) begin
      entry.pointers.push_back(sharer);
      return;
    end
    entry.kind = EXD_FRESH_VEC;
    vector_entries++;
    foreach (entry.pairs[i]) entry.pairs[i] = 0;
    foreach (entry.pointers[i]) entry.pairs[entry.pointers[i]/2] = 1;
    entry.pairs[sharer/2] = 1;
    entry.pointers.delete();
  endfunction

  function void inv_targets(tb_hline entry, int requester, ref int targets[$]);
    targets.delete();
    if (entry.kind == EXD_FRESH_VEC) begin
      for (int n = 0; n < node_count; n++)
      if (entry.pairs[n/2] && n != node && n != requester) targets.push_back(n);
    end else begin
      foreach (entry.pointers[i])
      if (entry.pointers[i] != requester) targets.push_back(entry.pointers[i]);
    end
    if (plant_skip_inv && targets.size() > 1) void'(targets.pop_back());
  endfunction

  // Recall a GONE line from its owner, as an export directory eviction does
  function bit recall(line_addr_t line);
    tb_hline entry;
    fab_hdr_t hdr;
    entry = home_line(line);
    if (entry.kind != EXD_GONE || entry.busy) return 0;
    hdr = make_hdr(F_FWD_RD_OWN, entry.owner, line);
    hdr.to_home = 1;
    hdr.req_node = node_t'(node);
    send(hdr, 0, '0, 0);
    forwards_sent++;
    entry.kind = EXD_INVALID;
    entry.busy = 1;
    return 1;
  endfunction

  function fab_hdr_t reply(tb_pkt request, fab_op_e opcode, int dst);
    fab_hdr_t hdr;
    hdr = make_hdr(opcode, dst, line_of(request.hdr.addr));
    hdr.req_node = request.hdr.req_node;
    hdr.req_txn = request.hdr.req_txn;
    return hdr;
  endfunction

  function void serve(tb_hline entry, tb_pkt packet);
    int requester;
    fab_hdr_t hdr;
    requester = int'(packet.hdr.req_node);
    if (lost_lines.exists(entry.line)) begin
      send(reply(packet, F_ERR_RSP, int'(packet.hdr.src)), 0, '0, 0);
      errors_sent++;
      return;
    end
    case (packet.hdr.opcode)
      F_RD_SHARED: begin
        if (entry.kind == EXD_GONE) begin
          hdr = reply(packet, F_FWD_RD_SHARED, entry.owner);
          send(hdr, 0, '0, 0);
          forwards_sent++;
          entry.busy = 1;
          entry.kind = EXD_FRESH_PTR;
          entry.pointers.delete();
          entry.pointers.push_back(entry.owner);
          add_sharer(entry, requester);
          return;
        end
        send(reply(packet, F_DATA_S, requester), 1, entry.memory, 0);
        if (entry.kind == EXD_INVALID) begin
          entry.kind = EXD_FRESH_PTR;
          entry.pointers.delete();
        end
        add_sharer(entry, requester);
      end
      F_RD_OWN, F_UPGRADE: begin
        if (entry.kind == EXD_GONE) begin
          send(reply(packet, F_FWD_RD_OWN, entry.owner), 0, '0, 0);
          forwards_sent++;
        end else begin
          int targets[$];
          bit grant;
          inv_targets(entry, requester, targets);
          foreach (targets[i]) begin
            send(reply(packet, F_INV, targets[i]), 0, '0, 0);
            invs_sent++;
          end
          grant = packet.hdr.opcode == F_UPGRADE && entry.kind == EXD_FRESH_PTR &&
              listed(entry, requester);
          if (plant_vector_grant && packet.hdr.opcode == F_UPGRADE && entry.kind == EXD_FRESH_VEC &&
              entry.pairs[requester/2])
            grant = 1;
          hdr = reply(packet, grant ? F_GRANT_M : F_DATA_M, requester);
          hdr.ack_cnt = ack_cnt_t'(targets.size());
          if (grant) grants_without_data++;
          send(hdr, !grant, entry.memory, 0);
        end
        entry.kind  = EXD_GONE;
        entry.owner = requester;
        entry.pointers.delete();
      end
      F_PUTM: begin
        hdr = reply(packet, F_WB_ACK, int'(packet.hdr.src));
        if (entry.kind == EXD_GONE && entry.owner == int'(packet.hdr.src)) begin
          entry.memory = packet_data(packet);
          entry.kind   = EXD_INVALID;
        end else begin
          hdr.stale = 1;
          stale_sent++;
        end
        send(hdr, 0, '0, 0);
      end
      default: tb_fail($sformatf("home %0d model: unexpected %s", node, packet.describe()));
    endcase
  endfunction

  // Requests and home data go to the home, everything else to the node model
  virtual function void handle(tb_pkt packet);
    tb_hline entry;
    if (!(packet.hdr.opcode inside {F_RD_SHARED, F_RD_OWN, F_UPGRADE, F_PUTM, F_HOME_DATA} ||
          (packet.hdr.opcode == F_INV_ACK && packet.hdr.to_home))) begin
      super.handle(packet);
      return;
    end
    entry = home_line(line_of(packet.hdr.addr));
    if (tb_home_of(entry.line) != node)
      tb_fail($sformatf("home %0d model: %s for a line it does not home", node, packet.describe()));
    if (packet.hdr.opcode == F_HOME_DATA) begin
      if (!entry.busy) tb_fail($sformatf("home %0d model: unexpected %s", node, packet.describe()));
      entry.memory = packet_data(packet);
      entry.busy   = 0;
      while (!entry.busy && entry.waiting.size() != 0) serve(entry, entry.waiting.pop_front());
      return;
    end
    if (packet.hdr.opcode == F_INV_ACK)
      tb_fail($sformatf("home %0d model: unexpected %s", node, packet.describe()));
    if (entry.busy) entry.waiting.push_back(packet);
    else serve(entry, packet);
  endfunction
endclass
