// One-controller testbench

module bnc_tb_one #(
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

  // The controller is node 0. Nodes 1 to 3 also home their own lines.
  localparam int DUT = 0;

  logic clk;
  logic rst_n = 0;

  initial begin
    clk = 0;
    forever #1 clk = ~clk;
  end

  logic sl_rx_valid;
  logic [SL_FLIT_W-1:0] sl_rx_flit;
  logic sl_tx_valid;
  logic [SL_FLIT_W-1:0] sl_tx_flit;
  logic fab_rx_valid[FAB_PORTS];
  logic [FAB_FLIT_W-1:0] fab_rx_flit[FAB_PORTS];
  logic fab_tx_valid[FAB_PORTS];
  logic [FAB_FLIT_W-1:0] fab_tx_flit[FAB_PORTS];
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq_err;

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
      .sl_rx_valid(sl_rx_valid),
      .sl_rx_flit(sl_rx_flit),
      .sl_tx_valid(sl_tx_valid),
      .sl_tx_flit(sl_tx_flit),
      .fab0_rx_valid(fab_rx_valid[0]),
      .fab0_rx_flit(fab_rx_flit[0]),
      .fab0_tx_valid(fab_tx_valid[0]),
      .fab0_tx_flit(fab_tx_flit[0]),
      .fab1_rx_valid(fab_rx_valid[1]),
      .fab1_rx_flit(fab_rx_flit[1]),
      .fab1_tx_valid(fab_tx_valid[1]),
      .fab1_tx_flit(fab_tx_flit[1]),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq_err(irq_err)
  );

  // Models
  tb_ref model;
  tb_socket socket;
  tb_switch fabric;
  tb_fnode fnodes[$];
  tb_rng stimulus;
  // Read legs at the ports, while a test sets a recorder
  tb_legs legs;
  string test;
  longint unsigned seed;
  bit models_on = 0;
  int watchdog_limit = 20000;
  longint unsigned cycle_limit = 3_000_000;
  int node_count = TB_NODES;
  logic [ERR_CLASSES-1:0] allowed_errors = '0;
  longint firewall_of[TB_NODES] = '{default: -1};
  bit enable_written;
  // Program the uncached ranges, one per target node
  bit uc_ranges = 0;
  // Idle flits of each port to corrupt on their way to the switch
  int corrupt_idle_out[FAB_PORTS] = '{0, 0};

  // Export directory operations taken from the home tracker, by code
  longint unsigned exd_ops[8];

  always @(posedge clk) begin
    if (rst_n && u_node.exd_ht.req_valid && u_node.exd_ht.req_ready)
      exd_ops[int'(u_node.exd_ht.req_op)]++;
  end

  // Reset of the controller alone, with its inputs driven by junk flits
  bit dut_reset_only = 0;
  bit junk_inputs = 0;
  int reset_cycles_seen;

  // ---------------------------------------------------------------------
  // Clocked model step
  // ---------------------------------------------------------------------

  // Drive a random flit with a valid bit into every controller input
  function automatic void drive_junk();
    sl_flit_t flit;
    fab_flit_t fflit;
    flit = '0;
    for (int w = 0; w < $bits(sl_flit_t); w += 64) flit[w+:64] = stimulus.next();
    sl_rx_valid <= 1;
    sl_rx_flit  <= flit;
    for (int p = 0; p < FAB_PORTS; p++) begin
      fflit = '0;
      for (int w = 0; w < $bits(fab_flit_t); w += 64) fflit[w+:64] = stimulus.next();
      fflit.sb.crc = tb_flit_crc(fflit);
      fab_rx_valid[p] <= 1;
      fab_rx_flit[p]  <= fflit;
    end
  endfunction

  function automatic void check_reset_outputs();
    if (sl_tx_valid !== 1'b0 || sl_tx_flit !== '0)
      tb_fail($sformatf("socket link output active in reset (valid %b)", sl_tx_valid));
    if (fab_tx_valid[0] !== 1'b0 || fab_tx_valid[1] !== 1'b0)
      tb_fail($sformatf("fabric port valid %b %b in reset", fab_tx_valid[0], fab_tx_valid[1]));
    if (pready !== 1'b0 || prdata !== '0 || pslverr !== 1'b0 || irq_err !== 1'b0)
      tb_fail($sformatf(
              "APB or interrupt output active in reset (pready %b prdata %h pslverr %b irq %b)",
              pready,
              prdata,
              pslverr,
              irq_err
              ));
  endfunction

  function automatic void step_fnodes();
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
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      // Outputs are checked from the second edge, once one edge has seen reset
      reset_cycles_seen++;
      if (reset_cycles_seen > 1 && models_on) check_reset_outputs();
      if (junk_inputs) begin
        drive_junk();
      end else begin
        sl_rx_valid <= 0;
        sl_rx_flit  <= '0;
        for (int p = 0; p < FAB_PORTS; p++) begin
          fab_rx_valid[p] <= 0;
          fab_rx_flit[p]  <= '0;
        end
      end
    end else if (models_on) begin
      bit valid;
      sl_flit_t flit;
      reset_cycles_seen = 0;
      tb_cycle++;

      // Check nothing is sent before enable
      if (!enable_written && (sl_tx_valid !== 1'b0 || fab_tx_valid[0] !== 1'b0 ||
                              fab_tx_valid[1] !== 1'b0))
        tb_fail($sformatf(
                "controller sends before CTRL.ENABLE (sl %b fab %b %b)",
                sl_tx_valid,
                fab_tx_valid[0],
                fab_tx_valid[1]
                ));

      // Time the read legs
      if (legs != null) begin
        if (sl_rx_valid) legs.sock_in(DUT, sl_rx_flit);
        if (sl_tx_valid) legs.sock_out(DUT, sl_tx_flit);
        for (int p = 0; p < FAB_PORTS; p++) begin
          if (fab_tx_valid[p]) legs.fab_out(DUT, fab_tx_flit[p]);
          if (fab_rx_valid[p]) legs.fab_in(DUT, fab_rx_flit[p]);
        end
      end

      // Step the socket model
      socket.cycle(sl_tx_valid, sl_tx_flit, valid, flit);
      sl_rx_valid <= valid;
      sl_rx_flit  <= flit;

      // Step the controller's switch ports
      for (int p = 0; p < FAB_PORTS; p++) begin
        bit fab_valid;
        fab_flit_t fab_flit;
        fab_flit_t out_flit;

        // Break the CRC of an idle flit when a test asks for it
        out_flit = fab_tx_flit[p];
        if (corrupt_idle_out[p] != 0 && fab_tx_valid[p] && out_flit.sb.ftype == FT_IDLE) begin
          out_flit.sb.crc = ~out_flit.sb.crc;
          corrupt_idle_out[p]--;
        end
        fabric.port_cycle(DUT, p, fab_tx_valid[p], out_flit, fab_valid, fab_flit);
        fab_rx_valid[p] <= fab_valid;
        fab_rx_flit[p]  <= fab_flit;
      end
      step_fnodes();

      // Check progress
      if (model.outstanding() != 0 && tb_cycle - model.last_progress > longint'(watchdog_limit)) begin
        foreach (model.open_ops[id])
          tb_note($sformatf(
                  "open: agent %0d %s line %h issued at %0d",
                  model.open_ops[id].agent,
                  model.open_ops[id].kind.name(),
                  model.open_ops[id].line,
                  model.open_ops[id].issue
                  ));
        tb_fail($sformatf(
                "watchdog: no operation completed for %0d cycles, %0d open",
                watchdog_limit,
                model.outstanding()
                ));
      end
      if (tb_cycle > cycle_limit) tb_fail("run limit reached");
    end
  end

  // ---------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------

  function automatic void apb_idle();
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
  endfunction

  task automatic apb_access(bit write, logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] wdata,
                            output logic [APB_DATA_W-1:0] rdata);
    int waited;
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = '1;
    @(negedge clk);
    penable = 1;
    for (waited = 0; pready !== 1'b1; waited++) begin
      if (waited > 64) tb_fail($sformatf("APB access to %h never ready", addr));
      @(negedge clk);
    end
    rdata = prdata;
    if (pslverr === 1'b1)
      tb_fail($sformatf("APB %s of %h answered with an error", write ? "write" : "read", addr));
    @(negedge clk);
    psel = 0;
    penable = 0;
  endtask

  task automatic apb_write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data);
    logic [APB_DATA_W-1:0] unused;
    @(negedge clk);
    apb_access(1, addr, data, unused);
  endtask

  task automatic apb_read(logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data);
    @(negedge clk);
    apb_access(0, addr, '0, data);
  endtask

  // Program node number, address map and routes, then enable
  task automatic program_node();
    logic [APB_DATA_W-1:0] data;
    apb_read(REG_ID, data);
    if (data !== BNC_ID_VALUE) tb_fail($sformatf("ID reads %h", data));
    apb_write(REG_NODE, 32'(DUT) | (32'(node_count) << NODE_COUNT_LSB));
    for (int r = 0; r < TB_NODES; r++) begin
      logic [APB_ADDR_W-1:0] base;
      base = REG_AMAP_BASE + APB_ADDR_W'(r * AMAP_STRIDE);
      apb_write(base + APB_ADDR_W'(AMAP_REG_BASE), 32'(r << (TB_HOME_SHIFT - AMAP_GRAIN_W)));
      apb_write(base + APB_ADDR_W'(AMAP_REG_LIMIT),
                32'(((r + 1) << (TB_HOME_SHIFT - AMAP_GRAIN_W)) - 1));
      apb_write(base + APB_ADDR_W'(AMAP_REG_CFG), 32'h1);
      apb_write(base + APB_ADDR_W'(AMAP_REG_NODES_LO), 32'(r));
      apb_write(base + APB_ADDR_W'(AMAP_REG_NODES_HI), 32'h0);
      apb_write(base + APB_ADDR_W'(AMAP_REG_FIREWALL),
                firewall_of[r] >= 0 ? 32'(firewall_of[r]) : 32'((64'd1 << node_count) - 1));
    end
    if (uc_ranges) program_uc_ranges();
    for (int d = 0; d < node_count; d++)
      apb_write(REG_ROUTE_BASE + APB_ADDR_W'(4 * d), 32'(int'(ROUTE_BOTH)));
    apb_write(REG_CTRL, 32'h1 << CTRL_ENABLE_BIT);
    enable_written = 1;
  endtask

  task automatic program_uc_ranges();
    for (int d = 0; d < TB_NODES; d++) begin
      logic [APB_ADDR_W-1:0] base;
      pa_t first;
      first = tb_uc_addr(d, 0, 0);
      base  = REG_AMAP_BASE + APB_ADDR_W'((int'(TB_UC_FIRST_RANGE) + d) * AMAP_STRIDE);
      apb_write(base + APB_ADDR_W'(AMAP_REG_BASE), 32'(first >> 20));
      apb_write(base + APB_ADDR_W'(AMAP_REG_LIMIT),
                32'((first >> 20) + (1 << (TB_HOME_SHIFT - 20)) - 1));
      apb_write(base + APB_ADDR_W'(AMAP_REG_CFG),
                32'((1 << AMAP_CFG_VALID_BIT) | (1 << AMAP_CFG_UNCACHED_BIT)));
      apb_write(base + APB_ADDR_W'(AMAP_REG_NODES_LO), 32'(d));
      apb_write(base + APB_ADDR_W'(AMAP_REG_NODES_HI), 32'h0);
      apb_write(base + APB_ADDR_W'(AMAP_REG_FIREWALL), 32'((64'd1 << node_count) - 1));
    end
  endtask

  task automatic bring_up();
    logic [APB_DATA_W-1:0] data;
    program_node();
    for (int polls = 0;; polls++) begin
      apb_read(REG_STATUS, data);
      if (data[STATUS_ENABLED_BIT] === 1'b1) break;
      if (polls > 8000) tb_fail($sformatf("STATUS.ENABLED never set (STATUS %h)", data));
    end
    for (int waited = 0; !(socket.link_up && fabric.ports[DUT][0].up && fabric.ports[DUT][1].up);
         waited++) begin
      if (waited > 2000)
        tb_fail($sformatf(
                "links not up 2000 cycles after enable (socket %0d, ports %0d %0d)",
                socket.link_up,
                fabric.ports[DUT][0].up,
                fabric.ports[DUT][1].up
                ));
      @(posedge clk);
    end
    tb_note($sformatf("controller up with %0d node models", fnodes.size()));
  endtask

  // ---------------------------------------------------------------------
  // Reset and models
  // ---------------------------------------------------------------------

  // Restart every model with the controller, as the machine does on reset
  function automatic void reset_models();
    socket.reset();
    fabric.reset();
    foreach (fnodes[k]) fnodes[k].reset();
    model.clear();
    enable_written = 0;
    tb_epoch++;
  endfunction

  task automatic machine_reset(int cycles);
    @(negedge clk);
    rst_n = 0;
    apb_idle();
    reset_models();
    repeat (cycles) @(negedge clk);
    rst_n = 1;
  endtask

  task automatic start_machine();
    machine_reset(8);
    bring_up();
  endtask

  // Machine of count nodes: the controller and a node model for each other
  function automatic void setup_nodes(int count);
    if (count > int'(NUM_NODES) || count < TB_NODES)
      tb_fail($sformatf("%0d nodes do not fit a build with NUM_NODES %0d", count, NUM_NODES));
    node_count = count;
    fabric = new(count, seed * 7 + 3);
    fnodes.delete();
    for (int n = 1; n < count; n++) begin
      tb_fnode agent;
      tb_fhome home;
      if (n < TB_NODES) begin
        home  = new(n, count, seed * 17 + 64'(n), model);
        agent = home;
      end else begin
        agent = new(n, model, seed * 17 + 64'(n));
      end
      fnodes.push_back(agent);
    end
  endfunction

  function automatic tb_fnode fnode(int n);
    if (n < 1 || n > fnodes.size()) tb_fail($sformatf("no node model for node %0d", n));
    return fnodes[n-1];
  endfunction

  function automatic void stress_models();
    socket.rx_stall_pct = '{20, 10, 15, 15};
    socket.tx_idle_pct = 10;
    socket.defer_pct = 50;
    socket.mem_latency = 30;
    fabric.reorder = 1;
    fabric.cross_ports = 1;
    fabric.credit_hold_pct = 20;
    fabric.latency_min = '{2, 2, 2};
    fabric.latency_max = '{60, 40, 50};
  endfunction

  // ---------------------------------------------------------------------
  // Traffic helpers
  // ---------------------------------------------------------------------

  // Run one operation on the socket (node 0) or a node model and wait for it
  task automatic run_op(int n, tb_op_kind_e kind, line_addr_t line, string what);
    tb_cop op;
    op = n == DUT ? socket.push_op(0, kind, line) : fnode(n).push_op(kind, line);
    wait_op(op, what);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic bit all_idle();
    if (!socket.idle()) return 0;
    foreach (fnodes[k]) if (!fnodes[k].idle()) return 0;
    return model.outstanding() == 0;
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

  task automatic check_error_status();
    logic [APB_DATA_W-1:0] data;
    apb_read(REG_ERR_STATUS, data);
    data[ERR_CLASSES-1:0] &= ~allowed_errors;
    if (data != 0) tb_fail($sformatf("controller logged errors, ERR_STATUS %h", data));
  endtask

  task automatic read_err_log(err_class_e class_id, output logic [PA_W-1:0] addr,
                              output logic [31:0] count, output logic [31:0] detail);
    logic [APB_DATA_W-1:0] low;
    logic [APB_DATA_W-1:0] high;
    logic [APB_ADDR_W-1:0] base;
    base = REG_ERR_LOG_BASE + APB_ADDR_W'(int'(class_id) * ERR_LOG_STRIDE);
    apb_read(base + APB_ADDR_W'(ERR_LOG_ADDR_LO), low);
    apb_read(base + APB_ADDR_W'(ERR_LOG_ADDR_HI), high);
    apb_read(base + APB_ADDR_W'(ERR_LOG_COUNT), count);
    apb_read(base + APB_ADDR_W'(ERR_LOG_DETAIL), detail);
    addr = {high[PA_W-33:0], low};
  endtask

  `include "bnc_tb_log.svh"
  `include "bnc_tb_one_tests_link.svh"
  `include "bnc_tb_one_tests.svh"
  `include "bnc_tb_one_tests_cross.svh"
  `include "bnc_tb_one_tests_marks.svh"
  `include "bnc_tb_one_tests_credit.svh"

  // ---------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------

  initial begin
    int unsigned seed_arg;
    if (!$value$plusargs("test=%s", test)) test = "top_one_home";
    tb_test_name = test;
    tb_verbose = $test$plusargs("verbose");
    seed = 64'(test.len()) * 1000;
    foreach (test[i]) seed = seed * 31 + 64'(test[i]);
    if ($value$plusargs("seed=%d", seed_arg)) seed = 64'(seed_arg);
    $display("running %s seed %0d, NUM_NODES %0d RRT_ENTRIES %0d EXD_SETS %0d RLD_SETS %0d",
             test, seed, NUM_NODES, RRT_ENTRIES, EXD_SETS, RLD_SETS);
    $display("DIR_BANKS %0d LB_ENTRIES %0d EVICT_ENTRIES %0d", DIR_BANKS, LB_ENTRIES,
             EVICT_ENTRIES);
    apb_idle();
    stimulus = new(seed + 5);
    model = new(2 * REQ_COMPLETION_BOUND);
    socket = new(DUT, model, seed * 13 + 5);
    setup_nodes(TB_NODES);
    models_on = 1;
    run_test(test);
    $display("PASS %s", test);
    $finish;
  end
endmodule
