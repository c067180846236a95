// Self-tests of the testbench models

module bnc_tb_selftest;
  import bnc_pkg::*;
  import bnc_tb_pkg::*;

  string test;
  longint unsigned seed;

  function automatic bit contains(string text, string part);
    for (int i = 0; i + part.len() <= text.len(); i++)
    if (text.substr(i, i + part.len() - 1) == part) return 1;
    return 0;
  endfunction

  // Byte-table CRC-32C, written apart from the bit-serial model to check it
  function automatic logic [31:0] table_crc(input byte unsigned bytes[$]);
    logic [31:0] table_entry[256];
    logic [31:0] crc;
    for (int i = 0; i < 256; i++) begin
      crc = 32'(i);
      repeat (8) crc = crc[0] ? (crc >> 1) ^ 32'h82F6_3B78 : crc >> 1;
      table_entry[i] = crc;
    end
    crc = '1;
    foreach (bytes[i]) crc = table_entry[(crc^32'(bytes[i]))&32'hFF] ^ (crc >> 8);
    return ~crc;
  endfunction

  task automatic run_crc();
    logic [1023:0] bits;
    byte unsigned bytes[$];
    string text;
    tb_rng rng;
    text = "123456789";
    bits = '0;
    for (int i = 0; i < 9; i++) bits[i*8+:8] = text[i];
    if (tb_crc32c(bits, 72) != 32'hE306_9283)
      tb_fail($sformatf("CRC-32C of 123456789 is %h, expected e3069283", tb_crc32c(bits, 72)));
    if (tb_flit_crc('0) != 32'h9F5B_8D62)
      tb_fail($sformatf("CRC-32C of 400 zero bits is %h, expected 9f5b8d62", tb_flit_crc('0)));
    rng = new(seed);
    for (int trial = 0; trial < 200; trial++) begin
      int count;
      count = 1 + rng.below(120);
      bits  = '0;
      bytes.delete();
      for (int i = 0; i < count; i++) begin
        bytes.push_back(8'(rng.next()));
        bits[i*8+:8] = bytes[i];
      end
      if (tb_crc32c(bits, count * 8) != table_crc(bytes))
        tb_fail($sformatf("bit-serial and table CRC differ on %0d bytes", count));
    end
    $display("crc: known answer and 200 random vectors agree");
  endtask

  // Two link ends back to back, random flits both ways, errors on every kind
  task automatic run_link();
    tb_fab_link ends[2];
    tb_rng rng;
    longint unsigned sent_count[2];
    longint unsigned got_count[2];
    bit valid[2];
    fab_flit_t flit[2];
    longint unsigned budget;
    rng = new(seed);
    ends[0] = new("link A", seed + 1);
    ends[1] = new("link B", seed + 2);
    ends[0].replay_depth = 16;
    ends[1].replay_timeout = 64;
    ends[0].replay_timeout = 64;
    ends[0].up = 1;
    for (int v = 0; v < FAB_VNETS; v++)
      ends[0].credit_out[v] = fab_credit_t'(ends[0].rx_capacity[v]);
    sent_count = '{0, 0};
    got_count = '{0, 0};
    budget = 10000;
    for (int cyc = 0; cyc < 60000; cyc++) begin
      if (got_count[0] == budget && got_count[1] == budget) break;
      tb_cycle++;
      for (int e = 0; e < 2; e++) begin
        int v;
        v = rng.below(FAB_VNETS);
        if (sent_count[e] < budget && rng.chance(70) && ends[e].can_send(v, 1)) begin
          fab_flit_t out;
          out = '0;
          out.sb.ftype = FT_CTRL;
          out.sb.vnet = vnet_e'(v);
          out.payload = BEAT_W'(sent_count[e]);
          out.sb.hdr.addr = pa_t'(sent_count[e]);
          ends[e].queue_flit(out);
          sent_count[e]++;
        end
        if (sent_count[e] < budget && rng.chance(3))
          ends[e].inject(tb_corrupt_e'(rng.below(4)), rng.below(3));
      end
      for (int e = 0; e < 2; e++) begin
        ends[e].tick();
        ends[e].tx_cycle(valid[e], flit[e]);
      end
      for (int e = 0; e < 2; e++) begin
        ends[1-e].rx_cycle(valid[e], flit[e]);
        while (ends[1-e].rx_out.size() != 0) begin
          fab_flit_t in_flit;
          in_flit = ends[1-e].rx_out.pop_front();
          if (in_flit.payload != BEAT_W'(got_count[e]))
            tb_fail($sformatf(
                    "link %0d delivered flit %0d where %0d was due",
                    e,
                    in_flit.payload[31:0],
                    got_count[e]
                    ));
          got_count[e]++;
          ends[1-e].free(int'(in_flit.sb.vnet), 1);
        end
      end
    end
    for (int e = 0; e < 2; e++) begin
      if (got_count[e] != sent_count[e] || sent_count[e] < budget)
        tb_fail($sformatf("link %0d sent %0d, delivered %0d", e, sent_count[e], got_count[e]));
      $display(
          "link %0d: %0d flits in order, %0d corrupted, %0d naks sent, %0d timer replays, %0d replayed",
          e, got_count[e], ends[e].corrupted, ends[1-e].naks_sent, ends[e].timer_replays,
          ends[e].sent_replay);
      if (ends[e].corrupted == 0 || ends[e].sent_replay == 0)
        tb_fail($sformatf("link %0d saw no error or replay", e));
    end
  endtask

  // Node stubs with their own link ends send random packets through the switch
  task automatic run_switch();
    tb_switch sw;
    tb_fab_link stubs[4][FAB_PORTS];
    tb_pkt partial[4][FAB_PORTS][FAB_VNETS];
    longint unsigned expect_token[string];
    longint unsigned sent;
    longint unsigned got;
    tb_rng rng;
    rng = new(seed);
    sw = new(4, seed + 10);
    sw.reorder = 1;
    sw.latency_min = '{2, 2, 2};
    sw.latency_max = '{40, 20, 30};
    sw.credit_hold_pct = 30;
    sw.cross_ports = 1;
    sw.strict = 0;
    for (int n = 0; n < 4; n++)
      for (int p = 0; p < FAB_PORTS; p++) begin
        stubs[n][p] = new($sformatf("stub %0d.%0d", n, p), seed + 64'(20 + n * 2 + p));
        stubs[n][p].up = 1;
        for (int v = 0; v < FAB_VNETS; v++)
        stubs[n][p].credit_out[v] = fab_credit_t'(stubs[n][p].rx_capacity[v]);
        for (int v = 0; v < FAB_VNETS; v++) partial[n][p][v] = null;
      end
    sent = 0;
    got  = 0;
    for (int cyc = 0; cyc < 40000; cyc++) begin
      tb_cycle++;
      for (int n = 0; n < 4; n++)
      for (int p = 0; p < FAB_PORTS; p++) begin
        bit up_valid;
        bit down_valid;
        fab_flit_t up_flit;
        fab_flit_t down_flit;
        tb_fab_link stub;
        stub = stubs[n][p];

        // Offer a random packet
        if (cyc < 30000 && rng.chance(30)) begin
          fab_flit_t flit;
          fab_op_e   opcode;
          fab_op_e   choices[9];
          choices = '{
              F_RD_SHARED,
              F_RD_OWN,
              F_PUTM,
              F_FWD_RD_SHARED,
              F_INV,
              F_DATA_S,
              F_DATA_M,
              F_INV_ACK,
              F_WB_ACK
          };
          opcode = choices[rng.below(9)];
          if (stub.can_send(int'(vnet_of(opcode)), fab_has_data(opcode) ? 2 : 1)) begin
            flit = '0;
            flit.sb.vnet = vnet_of(opcode);
            flit.sb.hdr.opcode = opcode;
            flit.sb.hdr.src = node_t'(n);
            flit.sb.hdr.dst = node_t'((n + 1 + rng.below(3)) % 4);
            flit.sb.hdr.addr = pa_t'(sent);
            flit.sb.ftype = fab_has_data(opcode) ? FT_DHEAD : FT_CTRL;
            flit.payload = {4{64'(sent) ^ 64'hABCD}};
            stub.queue_flit(flit);
            if (fab_has_data(opcode)) begin
              flit.sb.ftype = FT_DTAIL;
              flit.payload  = ~flit.payload;
              stub.queue_flit(flit);
            end
            expect_token[$sformatf("%0d", sent)] = sent;
            sent++;
          end
        end
        if (rng.chance(1)) stub.inject(tb_corrupt_e'(rng.below(4)), rng.below(4));
        if (rng.chance(1)) sw.ports[n][p].inject(tb_corrupt_e'(rng.below(4)), rng.below(4));

        stub.tick();
        stub.tx_cycle(up_valid, up_flit);
        sw.port_cycle(n, p, up_valid, up_flit, down_valid, down_flit);
        stub.rx_cycle(down_valid, down_flit);

        // Check what arrives
        while (stub.rx_out.size() != 0) begin
          fab_flit_t flit;
          int v;
          string key;
          flit = stub.rx_out.pop_front();
          v = int'(flit.sb.vnet);
          stub.free(v, 1);
          if (flit.sb.ftype == FT_DTAIL) begin
            if (partial[n][p][v] == null) tb_fail("switch delivered a tail without a head");
            if (flit.payload != ~partial[n][p][v].beat[0])
              tb_fail("switch delivered a data tail that does not match its head");
            partial[n][p][v] = null;
            continue;
          end
          if (int'(flit.sb.hdr.dst) != n)
            tb_fail($sformatf(
                    "switch delivered a packet for node %0d to node %0d", flit.sb.hdr.dst, n));
          key = $sformatf("%0d", flit.sb.hdr.addr);
          if (!expect_token.exists(key))
            tb_fail($sformatf("switch delivered packet %0s twice or never sent", key));
          if (flit.payload != {4{64'(expect_token[key]) ^ 64'hABCD}})
            tb_fail($sformatf("switch delivered packet %0s with a changed payload", key));
          expect_token.delete(key);
          got++;
          if (flit.sb.ftype == FT_DHEAD) begin
            partial[n][p][v] = new();
            partial[n][p][v].beat[0] = flit.payload;
          end
        end
      end
    end
    if (expect_token.num() != 0 || got != sent)
      tb_fail($sformatf("switch lost packets: sent %0d, delivered %0d", sent, got));
    $display("switch: %0d packets delivered once each with reordering, latency and CRC errors",
             got);
  endtask

  // Socket model against the behavioral controller stand-in
  // Planted faults of the stand-in and the check that must catch each
  task automatic run_socket(string plant);
    tb_ref reference;
    tb_socket socket;
    tb_standin standin;
    bit socket_valid;
    bit standin_valid;
    sl_flit_t socket_flit;
    sl_flit_t standin_flit;
    bit up_valid[$];
    bit down_valid[$];
    sl_flit_t up_flit[$];
    sl_flit_t down_flit[$];
    reference = new(20000);
    repeat (6) begin
      up_valid.push_back(0);
      down_valid.push_back(0);
      up_flit.push_back('0);
      down_flit.push_back('0);
    end
    socket = new(0, reference, seed);
    socket.wire_delay = 6;
    standin = new(1, reference, seed + 7);
    socket.mem_latency = 12;
    socket.rx_stall_pct = '{30, 20, 20, 20};
    socket.tx_idle_pct = 10;
    socket.defer_pct = 50;
    for (int i = 0; i < 12; i++) begin
      socket.random_lines.push_back(tb_line(1, i));
      standin.remote_lines.push_back(tb_line(1, i));
    end
    standin.request_pct = 6;
    for (int i = 0; i < 6; i++) begin
      socket.random_lines.push_back(tb_line(0, i));
      standin.local_lines.push_back(tb_line(0, i));
    end
    socket.random_on = 1;
    socket.random_ops_left = 6000;
    tb_expect_failure = plant != "" && plant != "compack_edge";
    case (plant)
      "": ;
      "compack_edge": standin.snoop_on_compack = 1;
      "early_snoop": standin.early_snoop_pct = 20;
      "stale": standin.stale_pct = 20;
      "late": standin.late_pct = 5;
      "stale_grant": standin.stale_grant_pct = 30;
      // A short completion bound keeps the run short; the stand-in misses it
      "slow": begin
        socket.completion_bound = 3000;
        standin.slow_pct = 2;
        standin.slow_delay = 3200;
      end
      "poison_added": standin.poison_pct = 5;
      // The stand-in keeps no poison, so it drops what the socket writes back
      "poison_dropped": socket.poison_pct = 30;
      default: tb_fail($sformatf("unknown planted fault %s", plant));
    endcase
    socket_valid  = 0;
    standin_valid = 0;
    socket_flit   = '0;
    standin_flit  = '0;
    for (int cyc = 0; cyc < 400000; cyc++) begin
      bit next_socket_valid;
      bit next_standin_valid;
      sl_flit_t next_socket_flit;
      sl_flit_t next_standin_flit;
      tb_cycle++;
      socket.cycle(standin_valid, standin_flit, next_socket_valid, next_socket_flit);
      standin.cycle(socket_valid, socket_flit, next_standin_valid, next_standin_flit);
      // Wire delay both ways widens the windows in which messages cross
      up_valid.push_back(next_socket_valid);
      up_flit.push_back(next_socket_flit);
      down_valid.push_back(next_standin_valid);
      down_flit.push_back(next_standin_flit);
      socket_valid  = up_valid.pop_front();
      socket_flit   = up_flit.pop_front();
      standin_valid = down_valid.pop_front();
      standin_flit  = down_flit.pop_front();
      if (socket.random_ops_left == 0 && reference.outstanding() == 0) begin
        standin.snoop_pct   = 0;
        standin.request_pct = 0;
      end
      if (socket.random_ops_left == 0 && reference.outstanding() == 0 && cyc % 1000 == 0) break;
      if (plant != "" && tb_caught != 0) break;
      if (tb_cycle - reference.last_progress > 5000 && reference.outstanding() != 0)
        tb_fail(
            $sformatf(
            "watchdog: no operation completed for 5000 cycles, %0d open", reference.outstanding()));
    end
    if (tb_expect_failure) begin
      string expected;
      tb_expect_failure = 0;
      case (plant)
        "late": expected = "no first response within";
        "slow": expected = "not completed within";
        "stale_grant": expected = "ownership grant of line";
        "poison_added", "poison_dropped": expected = " poison ";
        "early_snoop": expected = "before the CompAck";
        default: expected = "load of line";
      endcase
      if (tb_caught == 0) tb_fail($sformatf("the planted fault %s went unnoticed", plant));
      if (!contains(tb_caught_reason, expected) || contains(tb_caught_reason, "torn"))
        tb_fail($sformatf("planted fault %s caught by the wrong check: %s", plant, tb_caught_reason));
      $display("planted fault %s caught after %0d loads and %0d grants checked", plant,
               reference.loads_checked, reference.grants_checked);
      return;
    end
    reference.check_drained("socket self-test");
    if (socket.random_ops_left != 0) tb_fail("socket self-test ran out of cycles");
    $display(
        "socket: %0d operations, %0d loads and %0d grants checked, %0d writes, %0d requests sent, %0d snoops answered, stand-in sent %0d snoops and %0d requests, worst %0d cycles",
        reference.completed, reference.loads_checked, reference.grants_checked, reference.writes,
        socket.requests_sent,
        socket.snoops_answered, standin.snoops_sent, standin.requests_sent, reference.worst);
    if (standin.snoops_sent == 0 || standin.requests_sent == 0 || reference.loads_checked == 0 ||
        reference.grants_checked == 0)
      tb_fail("socket self-test exercised too little");
  endtask


  // Fabric-side node models against behavioral homes through the switch
  tb_switch fab_sw;
  tb_fagent fab_agents[$];
  tb_fhome fab_homes[$];
  tb_fnode fab_nodes[$];
  tb_ref fab_ref;
  tb_rng fab_rng;
  bit fab_crc = 0;

  function automatic void fab_world(int count, int plant);
    fab_ref = new(200000);
    fab_rng = new(seed + 33);
    fab_sw = new(count, seed + 40);
    fab_sw.reorder = 1;
    fab_sw.latency_min = '{2, 2, 2};
    fab_sw.latency_max = '{40, 30, 40};
    fab_sw.credit_hold_pct = 20;
    fab_sw.cross_ports = 1;
    fab_sw.strict = 0;
    fab_agents.delete();
    fab_homes.delete();
    fab_nodes.delete();
    for (int h = 0; h < TB_NODES; h++) begin
      tb_fhome home;
      home = new(h, count, seed + 50 + 64'(h));
      home.strict = 0;
      home.plant_vector_grant = plant == 1;
      home.plant_skip_inv = plant == 2;
      fab_homes.push_back(home);
      fab_agents.push_back(home);
    end
    for (int n = TB_NODES; n < count; n++) begin
      tb_fnode fnode;
      fnode = new(n, fab_ref, seed + 60 + 64'(n));
      fnode.strict = 0;
      fab_nodes.push_back(fnode);
      fab_agents.push_back(fnode);
    end
  endfunction

  function automatic void fab_cycle();
    tb_cycle++;
    foreach (fab_agents[a])
    for (int p = 0; p < FAB_PORTS; p++) begin
      bit valid;
      fab_flit_t flit;
      fab_sw.port_cycle(fab_agents[a].node, p, fab_agents[a].last_valid[p],
                        fab_agents[a].last_flit[p], valid, flit);
      fab_agents[a].receive(p, valid, flit);
      if (fab_crc && fab_rng.chance(1)) begin
        fab_sw.ports[fab_agents[a].node][p].inject(tb_corrupt_e'(fab_rng.below(4)), fab_rng.below(3
                                                   ));
        fab_agents[a].links[p].inject(tb_corrupt_e'(fab_rng.below(4)), fab_rng.below(3));
      end
    end
    foreach (fab_nodes[k]) fab_nodes[k].step();
    foreach (fab_agents[a]) for (int p = 0; p < FAB_PORTS; p++) fab_agents[a].transmit(p);
    if (fab_ref.outstanding() != 0 && tb_cycle - fab_ref.last_progress > 5000)
      tb_fail($sformatf(
              "watchdog: no operation completed for 5000 cycles, %0d open", fab_ref.outstanding()));
  endfunction

  function automatic longint unsigned fab_corrupted();
    longint unsigned count;
    count = 0;
    foreach (fab_agents[a])
    for (int p = 0; p < FAB_PORTS; p++)
    count += fab_agents[a].links[p].corrupted + fab_sw.ports[fab_agents[a].node][p].corrupted;
    return count;
  endfunction

  function automatic bit fab_idle();
    foreach (fab_nodes[k]) if (!fab_nodes[k].idle()) return 0;
    return fab_ref.outstanding() == 0;
  endfunction

  task automatic fab_run_op(int node, tb_op_kind_e kind, line_addr_t line);
    tb_cop op;
    op = fab_nodes[node-TB_NODES].push_op(kind, line);
    for (int i = 0; !op.done; i++) begin
      if (i > 20000)
        tb_fail($sformatf("node %0d %s line %h never completed", node, kind.name(), line));
      if (tb_caught != 0) return;
      fab_cycle();
    end
  endtask

  // R4 case: an Upgrade delayed while its node is invalidated and its pair marked again
  task automatic fab_vector_upgrade(line_addr_t line);
    tb_hold hold;
    tb_cop late;
    tb_fnode requester;
    longint unsigned data_before;
    int rereaders[5];
    rereaders = '{4, 6, 7, 8, 10};
    requester = fab_nodes[5-TB_NODES];
    for (int n = 4; n <= 8; n++) fab_run_op(n, OP_LOAD, line);
    hold = fab_sw.hold(F_UPGRADE, 0, 0, line, 1);
    late = requester.push_op(OP_STORE, line);
    while (hold.held.size() == 0) fab_cycle();
    fab_run_op(9, OP_STORE, line);
    foreach (rereaders[i]) fab_run_op(rereaders[i], OP_LOAD, line);
    data_before = requester.data_grants;
    fab_sw.release_hold(hold);
    for (int i = 0; !late.done && tb_caught == 0; i++) begin
      if (i > 20000) tb_fail("the delayed Upgrade never completed");
      fab_cycle();
    end
    if (tb_caught == 0 && requester.data_grants == data_before)
      tb_fail("the delayed Upgrade completed without data");
  endtask

  task automatic run_fnode(int plant);
    line_addr_t hot[$];
    int count;
    count = 12;
    fab_world(count, plant);
    if (plant != 0) tb_expect_failure = 1;
    for (int h = 0; h < TB_NODES; h++) for (int i = 0; i < 3; i++) hot.push_back(tb_line(h, i));

    // Directed R4 case, then random traffic with CRC errors and reordering
    if (plant != 2) fab_vector_upgrade(tb_line(0, 40));
    if (plant != 1) begin
      fab_crc = 1;
      foreach (fab_nodes[k]) begin
        fab_nodes[k].random_lines = hot;
        fab_nodes[k].random_ops_left = 1500;
        fab_nodes[k].random_on = 1;
        fab_nodes[k].evict_pct = 20;
      end
      for (int cyc = 0; cyc < 600000; cyc++) begin
        fab_cycle();
        if (tb_caught != 0) break;
        if (fab_idle()) break;
      end
      fab_crc = 0;
      for (int cyc = 0; cyc < 5000 && tb_caught == 0; cyc++) fab_cycle();
    end
    if (plant != 0) begin
      tb_expect_failure = 0;
      if (tb_caught == 0) tb_fail("the planted home fault went unnoticed");
      if (plant == 1 && !contains(tb_caught_reason, "GrantM without data"))
        tb_fail($sformatf("planted GrantM caught by the wrong check: %s", tb_caught_reason));
      if (plant == 2 && !(contains(
              tb_caught_reason, "while agent"
          ) || contains(
              tb_caught_reason, "load of line"
          ) || contains(
              tb_caught_reason, "without holding"
          )))
        tb_fail($sformatf("planted missing Inv caught by the wrong check: %s", tb_caught_reason));
      return;
    end
    if (!fab_idle()) tb_fail("fabric-side self-test did not drain");
    fab_ref.check_drained("fabric-side self-test");
    begin
      longint unsigned total[10];
      total = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
      foreach (fab_nodes[k]) begin
        total[0] += fab_nodes[k].ops_done;
        total[1] += fab_nodes[k].invs_acked;
        total[2] += fab_nodes[k].invs_while_waiting;
        total[3] += fab_nodes[k].forwards_served;
        total[4] += fab_nodes[k].forwards_parked;
        total[5] += fab_nodes[k].dataless_grants;
        total[6] += fab_nodes[k].use_once;
        total[7] += fab_nodes[k].stale_wbacks;
        total[8] += fab_nodes[k].putms;
      end
      foreach (fab_homes[h]) total[9] += fab_homes[h].vector_entries;
      $display(
          "fnode: %0d operations, %0d loads checked, %0d writes, %0d Invs acked (%0d while waiting), %0d forwards served (%0d parked), %0d grants without data, %0d use-once, %0d PutM (%0d stale), %0d pair-vector entries, %0d flits corrupted",
          total[0], fab_ref.loads_checked, fab_ref.writes, total[1], total[2], total[3], total[4],
          total[5], total[6], total[8], total[7], total[9], fab_corrupted());
      foreach (total[i])
      if (total[i] == 0) tb_fail($sformatf("fabric-side self-test never reached statistic %0d", i));
    end
  endtask

  // Uncached order and read checks of the reference model, driven directly
  function automatic tb_cop ref_uc_op(tb_ref reference, sl_op_e opcode, pa_t addr,
                                      logic [7:0] info, longint unsigned data);
    tb_cop op;
    op = new();
    op.agent = 4 + 3;
    op.kind = OP_UNCACHED;
    op.line = line_of(addr);
    op.uc_opcode = opcode;
    op.addr = addr;
    op.target = int'(tb_uc_target(addr));
    op.info = info;
    op.uc_data = data;
    reference.issue(op);
    reference.uc_sent(1, op);
    tb_cycle++;
    return op;
  endfunction

  task automatic run_ref_uc(string plant);
    tb_ref reference;
    tb_cop write;
    tb_cop read;
    pa_t addr;
    reference = new(20000);
    addr = tb_uc_addr(2, 1, 4);

    // Write, then read of the written value
    write = ref_uc_op(reference, SL_UC_WR, addr, 8'hFF, 64'h1111_2222_3333_4444);
    reference.uc_complete(write, 0, 0, 0);
    read = ref_uc_op(reference, SL_UC_RD, addr, 8'h0F, 0);
    reference.uc_performed(2, SL_UC_WR, addr, 8'hFF, 64'h1111_2222_3333_4444, 0);
    reference.uc_performed(2, SL_UC_RD, addr, 8'h0F, 0, 0);
    reference.uc_complete(read, 64'h1111_2222_3333_4444, 0, 0);

    // A timed-out write that is dropped leaves the old value to the read
    write = ref_uc_op(reference, SL_UC_WR, addr, 8'hF0, 64'h5555_6666_0000_0000);
    reference.uc_complete(write, 0, 0, 0);
    write.failed = 1;
    read = ref_uc_op(reference, SL_UC_RD, addr, 8'hFF, 0);
    reference.uc_performed(2, SL_UC_RD, addr, 8'hFF, 0, 0);
    reference.uc_complete(read, 64'h1111_2222_3333_4444, 0, 0);

    // The same write performed late is in the value
    write = ref_uc_op(reference, SL_UC_WR, addr, 8'hF0, 64'h7777_8888_0000_0000);
    reference.uc_complete(write, 0, 0, 0);
    write.failed = 1;
    read = ref_uc_op(reference, SL_UC_RD, addr, 8'hFF, 0);
    reference.uc_performed(2, SL_UC_WR, addr, 8'hF0, 64'h7777_8888_0000_0000, 0);
    reference.uc_performed(2, SL_UC_RD, addr, 8'hFF, 0, 0);
    reference.uc_complete(read, 64'h7777_8888_3333_4444, 0, 0);
    reference.check_drained("uncached reference self-test");
    if (reference.uc_reads_checked != 3 || reference.uc_performed_count != 5)
      tb_fail($sformatf("uncached reference self-test checked %0d reads and %0d operations",
                        reference.uc_reads_checked, reference.uc_performed_count));
    if (plant == "") begin
      $display("ref uncached: %0d reads checked, %0d operations performed in order",
               reference.uc_reads_checked, reference.uc_performed_count);
      return;
    end

    // Planted faults, each after a write that was performed
    tb_expect_failure = 1;
    write = ref_uc_op(reference, SL_UC_WR, addr, 8'hFF, 64'hAAAA_BBBB_CCCC_DDDD);
    reference.uc_complete(write, 0, 0, 0);
    read = ref_uc_op(reference, SL_UC_RD, addr, 8'hFF, 0);
    case (plant)
      "unperformed": begin
        reference.uc_performed(2, SL_UC_WR, addr, 8'hFF, 64'hAAAA_BBBB_CCCC_DDDD, 0);
        reference.uc_complete(read, 64'hAAAA_BBBB_CCCC_DDDD, 0, 0);
      end
      "order": begin
        reference.uc_performed(2, SL_UC_RD, addr, 8'hFF, 0, 0);
      end
      default: begin
        reference.uc_performed(2, SL_UC_WR, addr, 8'hFF, 64'hAAAA_BBBB_CCCC_DDDD, 0);
        reference.uc_performed(2, SL_UC_RD, addr, 8'hFF, 0, 0);
        reference.uc_complete(read, 64'h7777_8888_3333_4444, 0, 0);
      end
    endcase
    tb_expect_failure = 0;
    begin
      string expected;
      case (plant)
        "unperformed": expected = "before its target performed it";
        "order": expected = "socket order expects SL_UC_WR";
        default: expected = "the writes performed before it left";
      endcase
      if (tb_caught == 0) tb_fail($sformatf("the planted fault %s went unnoticed", plant));
      if (!contains(tb_caught_reason, expected))
        tb_fail($sformatf("planted fault %s caught by the wrong check: %s", plant, tb_caught_reason));
      $display("planted fault %s caught", plant);
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "top_selftest_crc";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    tb_test_name = test;
    tb_verbose   = $test$plusargs("verbose");
    $display("running %s seed %0d", test, seed);
    case (test)
      "top_selftest_crc": run_crc();
      "top_selftest_link": run_link();
      "top_selftest_switch": run_switch();
      "top_selftest_socket": run_socket("");
      "top_selftest_socket_stale": run_socket("stale");
      "top_selftest_socket_late": run_socket("late");
      "top_selftest_socket_stale_grant": run_socket("stale_grant");
      "top_selftest_socket_slow": run_socket("slow");
      "top_selftest_socket_poison_added": run_socket("poison_added");
      "top_selftest_socket_poison_dropped": run_socket("poison_dropped");
      "top_selftest_socket_compack_edge": run_socket("compack_edge");
      "top_selftest_socket_early_snoop": run_socket("early_snoop");
      "top_selftest_fnode": run_fnode(0);
      "top_selftest_fnode_grant": run_fnode(1);
      "top_selftest_fnode_inv": run_fnode(2);
      "top_selftest_ref_uc": run_ref_uc("");
      "top_selftest_ref_uc_unperformed": run_ref_uc("unperformed");
      "top_selftest_ref_uc_order": run_ref_uc("order");
      "top_selftest_ref_uc_stale": run_ref_uc("stale");
      default: tb_fail("unknown self-test");
    endcase
    $display("PASS %s", test);
    $finish;
  end
endmodule
