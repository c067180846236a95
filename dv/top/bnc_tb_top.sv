// Four-node machine testbench

module bnc_tb_top #(
    parameter int unsigned NUM_NODES = 4,
    parameter int unsigned RRT_ENTRIES = 16,
    parameter int unsigned EXD_SETS = 512,
    parameter int unsigned RLD_SETS = 512,
    parameter int unsigned DIR_BANKS = 1,
    parameter int unsigned LB_ENTRIES = 64,
    parameter int unsigned EVICT_ENTRIES = 8
);
  import bnc_pkg::*;
  import bnc_tb_pkg::*;

  localparam int NODES = TB_NODES;
  localparam int REQUEST_PATH_LIMIT = 12;
  localparam int HOME_PATH_LIMIT = 16;

  logic clk;
  logic rst_n = 0;

  initial begin
    clk = 0;
    forever #1 clk = ~clk;
  end

  // Ports of the four controllers
  logic sl_rx_valid[NODES];
  logic [SL_FLIT_W-1:0] sl_rx_flit[NODES];
  logic sl_tx_valid[NODES];
  logic [SL_FLIT_W-1:0] sl_tx_flit[NODES];
  logic fab_rx_valid[NODES][FAB_PORTS];
  logic [FAB_FLIT_W-1:0] fab_rx_flit[NODES][FAB_PORTS];
  logic fab_tx_valid[NODES][FAB_PORTS];
  logic [FAB_FLIT_W-1:0] fab_tx_flit[NODES][FAB_PORTS];
  logic psel[NODES];
  logic penable[NODES];
  logic pwrite[NODES];
  logic [APB_ADDR_W-1:0] paddr[NODES];
  logic [APB_DATA_W-1:0] pwdata[NODES];
  logic [APB_DATA_W/8-1:0] pstrb[NODES];
  logic [APB_DATA_W-1:0] prdata[NODES];
  logic pready[NODES];
  logic pslverr[NODES];
  logic irq_err[NODES];

  for (genvar n = 0; n < NODES; n++) begin : g_node
    bnc_top #(
        .NUM_NODES(NUM_NODES),
        .RRT_ENTRIES(RRT_ENTRIES),
        .EXD_SETS(EXD_SETS),
        .RLD_SETS(RLD_SETS),
        .DIR_BANKS(DIR_BANKS),
        .LB_ENTRIES(LB_ENTRIES),
        .EVICT_ENTRIES(EVICT_ENTRIES)
    ) u_node (
        .clk(clk),
        .rst_n(rst_n),
        .sl_rx_valid(sl_rx_valid[n]),
        .sl_rx_flit(sl_rx_flit[n]),
        .sl_tx_valid(sl_tx_valid[n]),
        .sl_tx_flit(sl_tx_flit[n]),
        .fab0_rx_valid(fab_rx_valid[n][0]),
        .fab0_rx_flit(fab_rx_flit[n][0]),
        .fab0_tx_valid(fab_tx_valid[n][0]),
        .fab0_tx_flit(fab_tx_flit[n][0]),
        .fab1_rx_valid(fab_rx_valid[n][1]),
        .fab1_rx_flit(fab_rx_flit[n][1]),
        .fab1_tx_valid(fab_tx_valid[n][1]),
        .fab1_tx_flit(fab_tx_flit[n][1]),
        .psel(psel[n]),
        .penable(penable[n]),
        .pwrite(pwrite[n]),
        .paddr(paddr[n]),
        .pwdata(pwdata[n]),
        .pstrb(pstrb[n]),
        .prdata(prdata[n]),
        .pready(pready[n]),
        .pslverr(pslverr[n]),
        .irq_err(irq_err[n])
    );
  end

  // Models
  tb_ref model;
  tb_socket sockets[NODES];
  tb_switch fabric;
  string test;
  string test_case;
  bit long_form = 0;
  longint unsigned seed;
  bit models_on = 0;
  int watchdog_limit = 20000;
  longint unsigned cycle_limit = 3_000_000;
  int wire_delay[NODES] = '{0, 0, 0, 0};
  bit expect_crc_errors = 0;

  // Fabric-side node models stand for nodes NODES up to node_count - 1
  int node_count = NODES;
  tb_fnode fnodes[$];
  // Error classes a test expects per node, and firewall masks per range
  logic [ERR_CLASSES-1:0] allowed_errors[NODES] = '{default: '0};
  longint firewall_of[NODES] = '{default: -1};

  // Controller flits corrupted on their way into the switch
  tb_corrupt_e up_kind[NODES][FAB_PORTS][$];
  int up_skip[NODES][FAB_PORTS][$];
  int up_corrupted[NODES][FAB_PORTS];

  // Throughput measurement: fabric round trip and socket link slot use
  bit measure_rt = 0;
  longint unsigned rt_start[NODES][line_addr_t];
  longint unsigned rt_sum;
  longint unsigned rt_count;
  int rt_max;
  bit measure_slots = 0;
  longint unsigned slot_cycles;
  longint unsigned slots_to_socket[NODES];
  longint unsigned slots_from_socket[NODES];
  longint unsigned beats_to_socket[NODES];
  longint unsigned beats_from_socket[NODES];

  // Remote reads open at the socket port
  bit track_reads = 0;
  bit rrt_count_on = 0;
  longint unsigned read_open_at[NODES][int];
  longint unsigned rrt_open_sum[NODES];
  longint unsigned rrt_life_sum[NODES];
  longint unsigned rrt_life_count[NODES];

  // Read legs at the ports, while a test sets a recorder
  tb_legs legs;

  // Wire delay between a controller and its socket model
  bit up_valid_q[NODES][$];
  sl_flit_t up_flit_q[NODES][$];
  bit down_valid_q[NODES][$];
  sl_flit_t down_flit_q[NODES][$];

  // Latency measurement
  longint unsigned request_in[NODES][line_addr_t];
  longint unsigned home_in[NODES][line_addr_t];
  int request_path_max[NODES][FAB_PORTS];
  int home_path_max[NODES][FAB_PORTS];
  int request_path_count;
  int home_path_count;
  int home_port_of[NODES][line_addr_t];
  bit measure = 0;
  int reset_cycles_seen;
  // Drive a flit on every socket and fabric input in the first cycle after reset
  bit first_access_due = 0;
  bit enable_written[NODES];

  // First arrival of a chosen packet at a controller's fabric input
  int watch_node = -1;
  fab_op_e watch_opcode;
  line_addr_t watch_line;
  longint unsigned watch_at;
  // First SnpInv of the watched line at the same controller's socket input
  longint unsigned watch_snoop_at;

  // Last write of each line stored by a directed test
  longint unsigned written_token[line_addr_t];

  // Program the uncached ranges, one per target node
  bit uc_ranges = 0;

  // ---------------------------------------------------------------------
  // Clocked model step
  // ---------------------------------------------------------------------

  function automatic bit is_coherent_request(sl_op_e opcode);
    return opcode inside {SL_RD_SHARED, SL_RD_OWN, SL_UPGRADE};
  endfunction

  // A remote read's entry is counted from its request flit to the last flit
  // of its completion, when the RRT frees it
  function automatic void close_read(int n, int tag);
    if (!read_open_at[n].exists(tag)) return;
    if (rrt_count_on) begin
      rrt_life_sum[n] += tb_cycle - read_open_at[n][tag];
      rrt_life_count[n]++;
    end
    read_open_at[n].delete(tag);
  endfunction

  // Record fabric round trips and socket link slot use
  function automatic void monitor_load(int n);
    sl_flit_t  flit;
    fab_flit_t fflit;
    if (measure_rt) begin
      for (int p = 0; p < FAB_PORTS; p++) begin
        if (fab_tx_valid[n][p]) begin
          fflit = fab_tx_flit[n][p];
          if (fflit.sb.ftype == FT_CTRL && fflit.sb.hdr.opcode == F_RD_SHARED &&
              !rt_start[n].exists(
                  line_of(fflit.sb.hdr.addr)
              ))
            rt_start[n][line_of(fflit.sb.hdr.addr)] = tb_cycle;
        end
        if (fab_rx_valid[n][p]) begin
          fflit = fab_rx_flit[n][p];
          if (fflit.sb.ftype == FT_DHEAD && fflit.sb.hdr.opcode == F_DATA_S && rt_start[n].exists(
                  line_of(fflit.sb.hdr.addr)
              )) begin
            int took;
            took = int'(tb_cycle - rt_start[n][line_of(fflit.sb.hdr.addr)]);
            rt_start[n].delete(line_of(fflit.sb.hdr.addr));
            rt_sum += longint'(took);
            rt_count++;
            if (took > rt_max) rt_max = took;
          end
        end
      end
    end
    if (track_reads && sl_rx_valid[n]) begin
      flit = sl_rx_flit[n];
      for (int s = 0; s < SL_MSG_SLOTS; s++)
      if (flit.msg[s].valid && is_coherent_request(
              flit.msg[s].opcode
          ) && tb_home_of(
              line_of(flit.msg[s].addr)
          ) != n)
        read_open_at[n][int'(flit.msg[s].tag)] = tb_cycle;
    end
    if (track_reads && sl_tx_valid[n]) begin
      flit = sl_tx_flit[n];
      for (int s = 0; s < SL_MSG_SLOTS; s++)
      if (flit.msg[s].valid && flit.msg[s].opcode == SL_CMP) close_read(n, int'(flit.msg[s].tag));
      if (flit.dat.valid && flit.dat.opcode == SL_DAT_CMP &&
          int'(flit.dat.beat) == BEATS_PER_LINE - 1)
        close_read(n, int'(flit.dat.tag));
    end
    if (rrt_count_on) rrt_open_sum[n] += longint'(read_open_at[n].num());
    if (legs != null) begin
      if (sl_rx_valid[n]) legs.sock_in(n, sl_rx_flit[n]);
      if (sl_tx_valid[n]) legs.sock_out(n, sl_tx_flit[n]);
      for (int p = 0; p < FAB_PORTS; p++) begin
        if (fab_tx_valid[n][p]) legs.fab_out(n, fab_tx_flit[n][p]);
        if (fab_rx_valid[n][p]) legs.fab_in(n, fab_rx_flit[n][p]);
      end
    end
    if (measure_slots) begin
      if (sl_tx_valid[n]) begin
        flit = sl_tx_flit[n];
        for (int s = 0; s < SL_MSG_SLOTS; s++) if (flit.msg[s].valid) slots_to_socket[n]++;
        if (flit.dat.valid) beats_to_socket[n]++;
      end
      if (sl_rx_valid[n]) begin
        flit = sl_rx_flit[n];
        for (int s = 0; s < SL_MSG_SLOTS; s++) if (flit.msg[s].valid) slots_from_socket[n]++;
        if (flit.dat.valid) beats_from_socket[n]++;
      end
    end
  endfunction

  function automatic bit flit_kind_is(tb_corrupt_e kind, fab_flit_t flit);
    case (kind)
      CORRUPT_IDLE: return flit.sb.ftype == FT_IDLE;
      CORRUPT_CTRL: return flit.sb.ftype == FT_CTRL;
      CORRUPT_DATA: return flit.sb.ftype inside {FT_DHEAD, FT_DTAIL};
      default: return 1;
    endcase
  endfunction

  // Flip one payload bit of a controller flit picked by kind and skip count
  function automatic void corrupt_up_flit(int n, int p, bit valid, inout fab_flit_t flit);
    if (!valid || up_kind[n][p].size() == 0 || !flit_kind_is(up_kind[n][p][0], flit)) return;
    if (up_skip[n][p][0] != 0) begin
      up_skip[n][p][0]--;
      return;
    end
    flit.payload[3] = ~flit.payload[3];
    void'(up_kind[n][p].pop_front());
    void'(up_skip[n][p].pop_front());
    up_corrupted[n][p]++;
    tb_note($sformatf(
            "node %0d port %0d flit %s seq %0d corrupted into the switch",
            n,
            p,
            flit.sb.ftype.name(),
            flit.sb.seq
            ));
  endfunction

  function automatic void watch_arrival(int n);
    fab_flit_t fflit;
    sl_flit_t  flit;
    if (n != watch_node) return;
    if (watch_snoop_at == 0 && sl_rx_valid[n]) begin
      flit = sl_rx_flit[n];
      for (int s = 0; s < SL_MSG_SLOTS; s++)
      if (flit.msg[s].valid && flit.msg[s].opcode == SL_SNP_INV && line_of(
              flit.msg[s].addr
          ) == watch_line)
        watch_snoop_at = tb_cycle;
    end
    if (watch_at != 0) return;
    for (int p = 0; p < FAB_PORTS; p++) begin
      if (!fab_rx_valid[n][p]) continue;
      fflit = fab_rx_flit[n][p];
      if (fflit.sb.ftype inside {FT_CTRL, FT_DHEAD} && fflit.sb.hdr.opcode == watch_opcode &&
          line_of(fflit.sb.hdr.addr) == watch_line)
        watch_at = tb_cycle;
    end
  endfunction

  // Record request-path and home-path times at the controller ports
  function automatic void monitor(int n);
    sl_flit_t  flit;
    fab_flit_t fflit;
    monitor_load(n);
    if (!measure) return;
    if (sl_rx_valid[n]) begin
      flit = sl_rx_flit[n];
      for (int s = 0; s < SL_MSG_SLOTS; s++)
      if (flit.msg[s].valid && is_coherent_request(
              flit.msg[s].opcode
          ) && tb_home_of(
              line_of(flit.msg[s].addr)
          ) != n)
        request_in[n][line_of(flit.msg[s].addr)] = tb_cycle;
    end
    for (int p = 0; p < FAB_PORTS; p++) begin
      if (fab_tx_valid[n][p]) begin
        fflit = fab_tx_flit[n][p];
        if (fflit.sb.ftype inside {FT_CTRL, FT_DHEAD} && fflit.sb.vnet == VN_REQ &&
            request_in[n].exists(
                line_of(fflit.sb.hdr.addr)
            )) begin
          int took;
          took = int'(tb_cycle - request_in[n][line_of(fflit.sb.hdr.addr)]);
          request_in[n].delete(line_of(fflit.sb.hdr.addr));
          if (took > request_path_max[n][p]) request_path_max[n][p] = took;
          request_path_count++;
          tb_note($sformatf(
                  "node %0d request path %0d cycles on port %0d (%s line %h)",
                  n,
                  took,
                  p,
                  fflit.sb.hdr.opcode.name(),
                  line_of(
                      fflit.sb.hdr.addr
                  )
                  ));
        end
      end
      if (fab_rx_valid[n][p]) begin
        fflit = fab_rx_flit[n][p];
        if (fflit.sb.ftype inside {FT_CTRL, FT_DHEAD} && fflit.sb.vnet == VN_REQ &&
            fflit.sb.hdr.opcode inside {F_RD_SHARED, F_RD_OWN, F_UPGRADE}) begin
          home_in[n][line_of(fflit.sb.hdr.addr)] = tb_cycle;
          home_port_of[n][line_of(fflit.sb.hdr.addr)] = p;
        end
      end
    end
    if (sl_tx_valid[n]) begin
      flit = sl_tx_flit[n];
      for (int s = 0; s < SL_MSG_SLOTS; s++) begin
        line_addr_t line;
        line = line_of(flit.msg[s].addr);
        if (flit.msg[s].valid && flit.msg[s].opcode inside {SL_RD_SHARED, SL_RD_OWN} &&
            home_in[n].exists(
                line
            )) begin
          int took;
          int port;
          took = int'(tb_cycle - home_in[n][line]);
          port = home_port_of[n][line];
          home_in[n].delete(line);
          if (took > home_path_max[n][port]) home_path_max[n][port] = took;
          home_path_count++;
          tb_note($sformatf(
                  "node %0d home path %0d cycles from port %0d (%s line %h)",
                  n,
                  took,
                  port,
                  flit.msg[s].opcode.name(),
                  line
                  ));
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      // No output may be active during reset once an edge has seen it
      reset_cycles_seen++;
      if (reset_cycles_seen > 1 && models_on) begin
        for (int n = 0; n < NODES; n++)
        if (sl_tx_valid[n] || fab_tx_valid[n][0] || fab_tx_valid[n][1] || pready[n] || irq_err[n])
          tb_fail($sformatf("node %0d drives an output while in reset", n));
      end
      for (int n = 0; n < NODES; n++) begin
        sl_rx_valid[n] <= 0;
        sl_rx_flit[n]  <= '0;
        for (int p = 0; p < FAB_PORTS; p++) begin
          fab_rx_valid[n][p] <= 0;
          fab_rx_flit[n][p]  <= '0;
        end
      end

      // Present the socket's first credits and an idle fabric flit at the first edge after reset
      if (first_access_due) begin
        first_access_due = 0;
        for (int n = 0; n < NODES; n++) begin
          bit valid;
          sl_flit_t flit;
          fab_flit_t idle;
          sockets[n].first_flit(valid, flit);
          sl_rx_valid[n] <= valid;
          sl_rx_flit[n]  <= flit;
          idle = '0;
          idle.sb.ftype = FT_IDLE;
          idle.sb.ack = '1;
          idle.sb.crc = tb_flit_crc(idle);
          for (int p = 0; p < FAB_PORTS; p++) begin
            fab_rx_valid[n][p] <= 1;
            fab_rx_flit[n][p]  <= idle;
          end
        end
      end
    end else if (models_on) begin
      reset_cycles_seen = 0;
      tb_cycle++;

      // Nothing may be sent before the node is enabled
      for (int n = 0; n < NODES; n++) begin
        if (!enable_written[n] && (sl_tx_valid[n] !== 1'b0 || fab_tx_valid[n][0] !== 1'b0 ||
                                   fab_tx_valid[n][1] !== 1'b0)) begin
          sl_flit_t early;
          early = sl_tx_flit[n];
          tb_fail($sformatf(
                  "node %0d sends before CTRL.ENABLE (sl %b fab %b %b, slot 0 %s tag %0d, data %b tag %0d)",
                  n,
                  sl_tx_valid[n],
                  fab_tx_valid[n][0],
                  fab_tx_valid[n][1],
                  early.msg[0].valid ? early.msg[0].opcode.name() : "empty",
                  early.msg[0].tag,
                  early.dat.valid,
                  early.dat.tag
                  ));
        end
      end

      for (int n = 0; n < NODES; n++) begin
        bit valid;
        sl_flit_t flit;
        bit socket_valid;
        sl_flit_t socket_flit;
        watch_arrival(n);
        monitor(n);

        // Socket model behind its wire delay
        down_valid_q[n].push_back(sl_tx_valid[n]);
        down_flit_q[n].push_back(sl_tx_flit[n]);
        while (down_valid_q[n].size() > wire_delay[n] + 1) begin
          void'(down_valid_q[n].pop_front());
          void'(down_flit_q[n].pop_front());
        end
        if (down_valid_q[n].size() > wire_delay[n]) begin
          socket_valid = down_valid_q[n].pop_front();
          socket_flit  = down_flit_q[n].pop_front();
        end else begin
          socket_valid = 0;
          socket_flit  = '0;
        end
        sockets[n].cycle(socket_valid, socket_flit, valid, flit);
        up_valid_q[n].push_back(valid);
        up_flit_q[n].push_back(flit);
        if (up_valid_q[n].size() > wire_delay[n]) begin
          sl_rx_valid[n] <= up_valid_q[n].pop_front();
          sl_rx_flit[n]  <= up_flit_q[n].pop_front();
        end else begin
          sl_rx_valid[n] <= 0;
          sl_rx_flit[n]  <= '0;
        end

        // Switch ports
        for (int p = 0; p < FAB_PORTS; p++) begin
          bit fab_valid;
          fab_flit_t fab_flit;
          fab_flit_t up_flit;
          up_flit = fab_tx_flit[n][p];
          corrupt_up_flit(n, p, fab_tx_valid[n][p], up_flit);
          fabric.port_cycle(n, p, fab_tx_valid[n][p], up_flit, fab_valid, fab_flit);
          fab_rx_valid[n][p] <= fab_valid;
          fab_rx_flit[n][p]  <= fab_flit;
        end
      end
      if (measure_slots) slot_cycles++;

      // Fabric-side node models on their switch ports
      foreach (fnodes[k]) begin
        for (int p = 0; p < FAB_PORTS; p++) begin
          bit fab_valid;
          fab_flit_t fab_flit;
          fabric.port_cycle(fnodes[k].node, p, fnodes[k].last_valid[p], fnodes[k].last_flit[p],
                            fab_valid, fab_flit);
          fnodes[k].receive(p, fab_valid, fab_flit);
        end
        fnodes[k].step();
        for (int p = 0; p < FAB_PORTS; p++) fnodes[k].transmit(p);
      end

      // Watchdog, completion bound and run limit
      if (tb_cycle % 256 == 0) model.check_open_bound();
      if (model.outstanding() != 0 && tb_cycle - model.last_progress > longint'(watchdog_limit))
        tb_fail($sformatf(
                "watchdog: no operation completed for %0d cycles, %0d open",
                watchdog_limit,
                model.outstanding()
                ));
      if (tb_cycle > cycle_limit) tb_fail("run limit reached");
    end
  end

  // ---------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------

  task automatic apb_access(int n, bit write, logic [APB_ADDR_W-1:0] addr,
                            logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata);
    int waited;
    @(negedge clk);
    psel[n] = 1;
    penable[n] = 0;
    pwrite[n] = write;
    paddr[n] = addr;
    pwdata[n] = wdata;
    pstrb[n] = '1;
    @(negedge clk);
    penable[n] = 1;
    waited = 0;
    while (pready[n] !== 1'b1) begin
      @(negedge clk);
      waited++;
      if (waited > 64) tb_fail($sformatf("node %0d APB access to %h never ready", n, addr));
    end
    rdata = prdata[n];
    if (pslverr[n] === 1'b1)
      tb_fail($sformatf(
              "node %0d APB %s of %h answered with an error", n, write ? "write" : "read", addr));
    @(negedge clk);
    psel[n] = 0;
    penable[n] = 0;
  endtask

  // APB read whose setup phase is on the bus at the next rising edge
  task automatic apb_read_now(int n, logic [APB_ADDR_W-1:0] addr,
                              output logic [APB_DATA_W-1:0] rdata);
    int waited;
    psel[n] = 1;
    penable[n] = 0;
    pwrite[n] = 0;
    paddr[n] = addr;
    pwdata[n] = '0;
    pstrb[n] = '1;
    @(negedge clk);
    penable[n] = 1;
    waited = 0;
    while (pready[n] !== 1'b1) begin
      @(negedge clk);
      waited++;
      if (waited > 64) tb_fail($sformatf("node %0d APB read of %h never ready", n, addr));
    end
    rdata = prdata[n];
    if (pslverr[n] === 1'b1) tb_fail($sformatf("node %0d APB read of %h answered with an error", n, addr));
    @(negedge clk);
    psel[n] = 0;
    penable[n] = 0;
  endtask

  task automatic apb_write(int n, logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data);
    logic [APB_DATA_W-1:0] unused;
    apb_access(n, 1, addr, data, unused);
  endtask

  task automatic apb_read(int n, logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data);
    apb_access(n, 0, addr, '0, data);
  endtask

  // Program node number, address map and routes, then enable
  task automatic program_node(int n, route_e route);
    logic [APB_DATA_W-1:0] data;
    apb_read(n, REG_ID, data);
    if (data !== BNC_ID_VALUE) tb_fail($sformatf("node %0d ID reads %h", n, data));
    apb_write(n, REG_NODE, 32'(n) | (32'(node_count) << NODE_COUNT_LSB));
    for (int r = 0; r < NODES; r++) begin
      logic [APB_ADDR_W-1:0] base;
      base = REG_AMAP_BASE + APB_ADDR_W'(r * AMAP_STRIDE);
      apb_write(n, base + APB_ADDR_W'(AMAP_REG_BASE), 32'(r << (TB_HOME_SHIFT - AMAP_GRAIN_W)));
      apb_write(n, base + APB_ADDR_W'(AMAP_REG_LIMIT),
                32'(((r + 1) << (TB_HOME_SHIFT - AMAP_GRAIN_W)) - 1));
      apb_write(n, base + APB_ADDR_W'(AMAP_REG_CFG), 32'h1);
      apb_write(n, base + APB_ADDR_W'(AMAP_REG_NODES_LO), 32'(r));
      apb_write(n, base + APB_ADDR_W'(AMAP_REG_NODES_HI), 32'h0);
      apb_write(n, base + APB_ADDR_W'(AMAP_REG_FIREWALL),
                firewall_of[r] >= 0 ? 32'(firewall_of[r]) : 32'((64'd1 << node_count) - 1));
    end
    if (uc_ranges) program_uc_ranges(n);
    for (int d = 0; d < node_count; d++)
      apb_write(n, REG_ROUTE_BASE + APB_ADDR_W'(4 * d), 32'(int'(route)));
    apb_write(n, REG_CTRL, 32'h1 << CTRL_ENABLE_BIT);
    enable_written[n] = 1;
  endtask

  task automatic program_uc_ranges(int n);
    for (int d = 0; d < NODES; d++) begin
      logic [APB_ADDR_W-1:0] base;
      pa_t first;
      first = tb_uc_addr(d, 0, 0);
      base  = REG_AMAP_BASE + APB_ADDR_W'((int'(TB_UC_FIRST_RANGE) + d) * AMAP_STRIDE);
      apb_write(n, base + APB_ADDR_W'(AMAP_REG_BASE), 32'(first >> 20));
      apb_write(n, base + APB_ADDR_W'(AMAP_REG_LIMIT),
                32'((first >> 20) + (1 << (TB_HOME_SHIFT - 20)) - 1));
      apb_write(n, base + APB_ADDR_W'(AMAP_REG_CFG),
                32'((1 << AMAP_CFG_VALID_BIT) | (1 << AMAP_CFG_UNCACHED_BIT)));
      apb_write(n, base + APB_ADDR_W'(AMAP_REG_NODES_LO), 32'(d));
      apb_write(n, base + APB_ADDR_W'(AMAP_REG_NODES_HI), 32'h0);
      apb_write(n, base + APB_ADDR_W'(AMAP_REG_FIREWALL), 32'((64'd1 << node_count) - 1));
    end
  endtask

  task automatic wait_enabled(int n);
    logic [APB_DATA_W-1:0] data;
    int polls;
    polls = 0;
    do begin
      apb_read(n, REG_STATUS, data);
      polls++;
      if (polls > 8000)
        tb_fail($sformatf("node %0d never reports STATUS.ENABLED (STATUS %h)", n, data));
    end while (data[STATUS_ENABLED_BIT] !== 1'b1);
    tb_note($sformatf("node %0d enabled (status %h)", n, data));
  endtask

  task automatic bring_up(route_e route);
    for (int n = 0; n < NODES; n++) begin
      fork
        automatic int node = n;
        begin
          program_node(node, route);
          wait_enabled(node);
        end
      join_none
    end
    wait fork;

    // Wait for every link to come up
    for (int waited = 0;; waited++) begin
      bit all_up;
      all_up = 1;
      for (int n = 0; n < NODES; n++) begin
        if (!sockets[n].link_up) all_up = 0;
        for (int p = 0; p < FAB_PORTS; p++) if (!fabric.ports[n][p].up) all_up = 0;
      end
      if (all_up) break;
      if (waited > 2000) begin
        for (int n = 0; n < NODES; n++)
        tb_note($sformatf(
                "node %0d socket link %0d, fabric ports %0d %0d",
                n,
                sockets[n].link_up,
                fabric.ports[n][0].up,
                fabric.ports[n][1].up
                ));
        tb_fail("links did not come up within 2000 cycles of enable");
      end
      @(posedge clk);
    end
    tb_note("machine up");
  endtask

  // ---------------------------------------------------------------------
  // Reset and models
  // ---------------------------------------------------------------------

  task automatic machine_reset(int cycles, bit first_access = 0);
    @(negedge clk);
    rst_n = 0;
    for (int n = 0; n < NODES; n++) begin
      psel[n] = 0;
      penable[n] = 0;
      pwrite[n] = 0;
      paddr[n] = '0;
      pwdata[n] = '0;
      pstrb[n] = '0;
      sockets[n].reset();
      for (int p = 0; p < FAB_PORTS; p++) begin
        up_kind[n][p].delete();
        up_skip[n][p].delete();
      end
      up_valid_q[n].delete();
      up_flit_q[n].delete();
      down_valid_q[n].delete();
      down_flit_q[n].delete();
    end
    fabric.reset();
    foreach (fnodes[k]) fnodes[k].reset();
    model.clear();
    for (int n = 0; n < NODES; n++) enable_written[n] = 0;
    tb_epoch++;
    repeat (cycles - 1) @(negedge clk);
    first_access_due = first_access;
    @(negedge clk);
    rst_n = 1;
  endtask

  function automatic void make_models();
    model  = new(2 * REQ_COMPLETION_BOUND);
    fabric = new(NODES, seed * 7 + 3);
    for (int n = 0; n < NODES; n++) sockets[n] = new(n, model, seed * 13 + 64'(n) + 5);
  endfunction

  // Offer one REQ and two SNP and RSP credits from the next link-up, so that
  // the controller runs out of credit on those channels under random traffic
  function automatic void tight_credits();
    for (int n = 0; n < NODES; n++) begin
      sockets[n].rx_capacity[SL_CH_REQ] = 1;
      sockets[n].rx_capacity[SL_CH_SNP] = 2;
      sockets[n].rx_capacity[SL_CH_RSP] = 2;
    end
  endfunction

  // Backpressure, reordering and latency for random tests
  function automatic void stress_models();
    for (int n = 0; n < NODES; n++) begin
      sockets[n].rx_stall_pct = '{20, 10, 15, 15};
      sockets[n].rx_burst_permille = 4;
      sockets[n].tx_idle_pct = 10;
      sockets[n].defer_pct = 50;
      sockets[n].mem_latency = 30;
      sockets[n].snp_phase_permille = 2;
      sockets[n].writeback_pct = 25;
    end
    fabric.reorder = 1;
    fabric.cross_ports = 1;
    fabric.credit_hold_pct = 20;
    fabric.latency_min = '{2, 2, 2};
    fabric.latency_max = '{60, 40, 50};
  endfunction

  // ---------------------------------------------------------------------
  // Traffic helpers
  // ---------------------------------------------------------------------

  function automatic tb_cop issue(int n, int core, tb_op_kind_e kind, line_addr_t line);
    return sockets[n].push_op(core, kind, line);
  endfunction

  task automatic run_op(int n, int core, tb_op_kind_e kind, line_addr_t line, string what);
    tb_cop op;
    op = issue(n, core, kind, line);
    wait_op(op, what);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask


  function automatic bit all_idle();
    for (int n = 0; n < NODES; n++) if (!sockets[n].idle()) return 0;
    foreach (fnodes[k]) if (!fnodes[k].idle()) return 0;
    return model.outstanding() == 0 && model.uc_pending() == 0;
  endfunction

  task automatic drain(string what);
    longint unsigned start;
    start = tb_cycle;
    while (!all_idle()) begin
      @(posedge clk);
      if (tb_cycle - start > 200000) tb_fail($sformatf("%s: machine did not drain", what));
    end
    model.check_drained(what);
  endtask

  // Every node reads every line once more, which must see the last write
  task automatic final_sweep(line_addr_t lines[$]);
    foreach (lines[i]) for (int n = 0; n < NODES; n++) void'(issue(n, i % 4, OP_LOAD, lines[i]));
    drain("final read sweep");
  endtask

  task automatic check_error_status();
    logic [APB_DATA_W-1:0] data;
    for (int n = 0; n < NODES; n++) begin
      apb_read(n, REG_ERR_STATUS, data);
      if (expect_crc_errors) data[int'(ERR_LINK_CRC)] = 0;
      data[ERR_CLASSES-1:0] &= ~allowed_errors[n];
      if (data != 0) tb_fail($sformatf("node %0d logged errors, ERR_STATUS %h", n, data));
    end
  endtask

  // A line of home h whose address hash picks the given port
  function automatic line_addr_t line_on_port(int home, int start, int port);
    for (int i = start;; i++) begin
      line_addr_t line;
      line = tb_line(home, i);
      if (^line == port[0]) return line;
    end
  endfunction

  // Machine of node_count nodes, the ones past NODES played by node models
  function automatic void setup_nodes(int count);
    if (count > int'(NUM_NODES))
      tb_fail($sformatf(
              "%0d nodes need a build with NUM_NODES of at least %0d, this one has %0d",
              count,
              count,
              NUM_NODES
              ));
    node_count = count;
    fabric = new(count, seed * 7 + 3);
    fnodes.delete();
    for (int n = NODES; n < count; n++) begin
      tb_fnode agent;
      agent = new(n, model, seed * 17 + 64'(n));
      fnodes.push_back(agent);
    end
  endfunction

  function automatic tb_fnode fnode(int n);
    if (n < NODES || n - NODES >= fnodes.size())
      tb_fail($sformatf("no node model for node %0d", n));
    return fnodes[n-NODES];
  endfunction

  // Register access helpers for the error tests
  task automatic read_err_log(int n, err_class_e class_id, output logic [PA_W-1:0] addr,
                              output logic [31:0] count, output logic [31:0] detail);
    logic [APB_DATA_W-1:0] low;
    logic [APB_DATA_W-1:0] high;
    logic [APB_ADDR_W-1:0] base;
    base = REG_ERR_LOG_BASE + APB_ADDR_W'(int'(class_id) * ERR_LOG_STRIDE);
    apb_read(n, base + APB_ADDR_W'(ERR_LOG_ADDR_LO), low);
    apb_read(n, base + APB_ADDR_W'(ERR_LOG_ADDR_HI), high);
    apb_read(n, base + APB_ADDR_W'(ERR_LOG_COUNT), count);
    apb_read(n, base + APB_ADDR_W'(ERR_LOG_DETAIL), detail);
    addr = {high[PA_W-33:0], low};
  endtask

  task automatic read_reg(int n, logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    apb_read(n, addr, data);
  endtask

  `include "bnc_tb_log.svh"
  `include "bnc_tb_tests_fabric.svh"
  `include "bnc_tb_tests.svh"
  `include "bnc_tb_tests_race.svh"
  `include "bnc_tb_tests_uc.svh"
  `include "bnc_tb_tests_uc_stress.svh"
  `include "bnc_tb_tests_evict.svh"

  // ---------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------

  initial begin
    int unsigned seed_arg;
    if (!$value$plusargs("test=%s", test)) test = "top_remote_read";
    tb_test_name = test;
    tb_verbose = $test$plusargs("verbose");

    // Run a name ending in _long as the full length of its CI form, on the same seed
    test_case = test;
    if (test.len() > 5 && test.substr(test.len() - 5, test.len() - 1) == "_long") begin
      long_form = 1;
      test_case = test.substr(0, test.len() - 6);
    end
    seed = 64'(test_case.len()) * 1000;
    foreach (test_case[i]) seed = seed * 31 + 64'(test_case[i]);
    if ($value$plusargs("seed=%d", seed_arg)) seed = 64'(seed_arg);
    $display("running %s seed %0d%s, NUM_NODES %0d RRT_ENTRIES %0d EXD_SETS %0d RLD_SETS %0d", test,
             seed, long_form ? " at full length" : "", NUM_NODES, RRT_ENTRIES, EXD_SETS, RLD_SETS);
    for (int n = 0; n < NODES; n++) begin
      psel[n] = 0;
      penable[n] = 0;
      pwrite[n] = 0;
      paddr[n] = '0;
      pwdata[n] = '0;
      pstrb[n] = '0;
      for (int p = 0; p < FAB_PORTS; p++) begin
        request_path_max[n][p] = 0;
        home_path_max[n][p] = 0;
      end
    end
    make_models();
    models_on = 1;
    run_test(test_case);
    $display("PASS %s", test);
    $finish;
  end
endmodule
