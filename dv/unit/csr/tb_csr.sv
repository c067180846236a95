// CSR and address map unit test

module tb_csr;
  import bnc_pkg::*;

  localparam int unsigned LOOKUPS = 4000;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // APB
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

  bnc_cfg_if cfg ();
  bnc_regbus_if amap_regs ();
  bnc_amap_if amap_sock ();
  bnc_amap_if amap_fab ();
  bnc_amap_if amap_uc ();
  bnc_err_if err_src[8] ();

  bnc_csr u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .cfg(cfg),
      .amap_regs(amap_regs),
      .err_sla(err_src[0]),
      .err_rrt(err_src[1]),
      .err_rld(err_src[2]),
      .err_exd(err_src[3]),
      .err_ht(err_src[4]),
      .err_ise(err_src[5]),
      .err_fpl(err_src[6]),
      .err_ucm(err_src[7]),
      .irq_err(irq_err)
  );

  bnc_amap u_amap (
      .clk(clk),
      .rst_n(rst_n),
      .regs(amap_regs),
      .sock(amap_sock),
      .fab(amap_fab),
      .uc(amap_uc),
      .cfg(cfg)
  );

  // Directory status stand-ins
  logic exd_done;
  logic rld_done;

  assign cfg.exd_sweep_done = exd_done;
  assign cfg.rld_sweep_done = rld_done;
  assign cfg.link_up = 2'b01;
  assign cfg.link_failed = 2'b10;

  // Stand in for the two directories, EXD at index 0 and RLD at 1. Each arms
  // on a rising request, takes DOUBLE in that cycle, and applies the
  // injection to the next row write that the test drives.
  logic [1:0] inject_request;
  logic [1:0] inject_request_prev;
  logic [1:0] inject_armed;
  logic [1:0] inject_double_armed;
  logic [1:0] inject_applied;
  logic [1:0] row_write;
  int unsigned injections[2];
  int unsigned double_injections[2];

  assign inject_request = {cfg.inject_rld, cfg.inject_exd};
  assign cfg.exd_injected = inject_applied[0];
  assign cfg.rld_injected = inject_applied[1];

  always @(posedge clk) begin
    if (!rst_n) begin
      inject_request_prev <= '0;
      inject_armed <= '0;
      inject_double_armed <= '0;
      inject_applied <= '0;
      injections <= '{0, 0};
      double_injections <= '{0, 0};
    end else begin
      inject_request_prev <= inject_request;
      for (int dir = 0; dir < 2; dir++) begin
        inject_applied[dir] <= inject_armed[dir] && row_write[dir];
        if (inject_armed[dir] && row_write[dir]) begin
          inject_armed[dir] <= 1'b0;
          injections[dir] <= injections[dir] + 1;
          double_injections[dir] <= double_injections[dir] + 32'(inject_double_armed[dir]);
        end else if (inject_request[dir] && !inject_request_prev[dir] && !inject_armed[dir]) begin
          inject_armed[dir] <= 1'b1;
          inject_double_armed[dir] <= cfg.inject_double;
        end
      end
    end
  end

  // Error sources driven by the test
  logic [7:0] err_valid;
  err_class_e err_class[8];
  pa_t err_addr[8];
  logic [7:0][EVENTS-1:0] ev_pulse;

  for (genvar s = 0; s < 8; s++) begin : g_src
    assign err_src[s].err_valid = err_valid[s];
    assign err_src[s].err_class = err_class[s];
    assign err_src[s].err_addr = err_addr[s];
    assign err_src[s].err_detail = 32'(s);
    assign err_src[s].event_pulse = ev_pulse[s];
  end

  string test_name = "tb_csr";
  int unsigned errors = 0;

  initial void'($value$plusargs("test=%s", test_name));
  int unsigned cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL %s: watchdog after %0d cycles", test_name, cycles);
      $fatal(1);
    end
  end

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("  mismatch: %s", what);
    end
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data);
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= addr;
    pwdata <= data;
    pstrb <= '1;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    check(!pslverr, $sformatf("write error at %03h", addr));
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic apb_read(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data,
                          output logic err);
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= addr;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    data = prdata;
    err = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  // Drive one row write into a directory stand-in
  task automatic write_row(input bit dir);
    @(negedge clk);
    row_write[dir] = 1'b1;
    @(negedge clk);
    row_write[dir] = 1'b0;
  endtask

  task automatic expect_inject(input logic [31:0] value, input string what);
    logic [31:0] data;
    logic err;
    apb_read(REG_ERR_INJECT, data, err);
    check(!err && data == value, $sformatf("%s: ERR_INJECT read %h, expected %h", what, data, value));
  endtask

  task automatic expect_injections(input int unsigned exd, input int unsigned exd_double,
                                   input int unsigned rld, input string what);
    check(injections[0] == exd && double_injections[0] == exd_double && injections[1] == rld,
          $sformatf("%s: %0d EXD injections (%0d double) and %0d RLD, expected %0d (%0d) and %0d",
                    what, injections[0], double_injections[0], injections[1], exd, exd_double, rld));
  endtask

  // Read a register aligned, expecting its value, then at each unaligned
  // offset inside its word, expecting an error and 0
  task automatic check_unaligned_reads(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] value,
                                       input string what);
    logic [31:0] data;
    logic err;
    for (int offset = 1; offset < 4; offset++) begin
      apb_read(addr, data, err);
      check(!err && data == value, $sformatf("%s at %03h read %h", what, addr, data));
      apb_read(addr + APB_ADDR_W'(offset), data, err);
      check(err, $sformatf("%s: unaligned read of %03h without an error", what,
                           addr + APB_ADDR_W'(offset)));
      check(data == '0, $sformatf("%s: unaligned read of %03h returned %h", what,
                                  addr + APB_ADDR_W'(offset), data));
    end
  endtask

  // Reference copy of the address map
  typedef struct {
    bit valid;
    bit uncached;
    int unsigned base;
    int unsigned limit;
    int unsigned ways_log2;
    int unsigned shift;
    int unsigned nodes[8];
    bit [31:0] firewall;
  } range_t;

  range_t ref_map[AMAP_RANGES];
  int unsigned my_node = 5;

  function automatic void ref_lookup(input logic [PA_W-1:0] addr, input int unsigned src,
                                     output amap_status_e status, output int unsigned home,
                                     output bit uncached);
    int unsigned grain = int'(addr >> AMAP_GRAIN_W);
    longint unsigned line = longint'(addr >> LINE_OFFSET_W);
    status = AMAP_NO_MATCH;
    home = 0;
    uncached = 0;
    for (int r = 0; r < AMAP_RANGES; r++) begin
      if (ref_map[r].valid && grain >= ref_map[r].base && grain <= ref_map[r].limit) begin
        int unsigned way = int'((line >> ref_map[r].shift) % (1 << ref_map[r].ways_log2));
        home = ref_map[r].nodes[way];
        uncached = ref_map[r].uncached;
        if (!ref_map[r].firewall[src]) status = AMAP_FIREWALL;
        else if (home == my_node) status = AMAP_LOCAL;
        else status = AMAP_OK;
        return;
      end
    end
  endfunction

  task automatic program_range(input int r);
    logic [APB_ADDR_W-1:0] base = REG_AMAP_BASE + APB_ADDR_W'(r * AMAP_STRIDE);
    logic [31:0] nodes_lo = 0;
    logic [31:0] nodes_hi = 0;
    for (int n = 0; n < 6; n++) nodes_lo[n*5+:5] = 5'(ref_map[r].nodes[n]);
    for (int n = 0; n < 2; n++) nodes_hi[n*5+:5] = 5'(ref_map[r].nodes[6+n]);
    apb_write(base + APB_ADDR_W'(AMAP_REG_BASE), ref_map[r].base);
    apb_write(base + APB_ADDR_W'(AMAP_REG_LIMIT), ref_map[r].limit);
    apb_write(base + APB_ADDR_W'(AMAP_REG_NODES_LO), nodes_lo);
    apb_write(base + APB_ADDR_W'(AMAP_REG_NODES_HI), nodes_hi);
    apb_write(base + APB_ADDR_W'(AMAP_REG_FIREWALL), ref_map[r].firewall);
    apb_write(base + APB_ADDR_W'(AMAP_REG_CFG),
              32'(ref_map[r].valid) | (32'(ref_map[r].uncached) << 1)
              | (32'(ref_map[r].ways_log2) << 4) | (32'(ref_map[r].shift) << 8));
  endtask

  // Lookups with results checked two cycles later
  typedef struct {
    logic [PA_W-1:0] addr;
    int unsigned src;
  } lookup_t;

  lookup_t sock_queue[$];
  lookup_t fab_queue[$];
  lookup_t uc_queue[$];
  int unsigned results = 0;

  task automatic check_result(input string port, ref lookup_t queue[$], input logic valid,
                              input amap_status_e status, input node_t home, input logic uc);
    amap_status_e exp_status;
    int unsigned exp_home;
    bit exp_uc;
    lookup_t l;
    if (!valid) return;
    if (queue.size() == 0) begin
      check(0, {port, " result without lookup"});
      return;
    end
    l = queue.pop_front();
    ref_lookup(l.addr, l.src, exp_status, exp_home, exp_uc);
    results++;
    check(status == exp_status, $sformatf("%s %h status %s expected %s", port, l.addr,
                                          status.name(), exp_status.name()));
    if (exp_status != AMAP_NO_MATCH) begin
      check(int'(home) == exp_home, $sformatf("%s %h home %0d expected %0d", port, l.addr, home,
                                              exp_home));
      check(uc == exp_uc, $sformatf("%s %h uncached", port, l.addr));
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      check_result("sock", sock_queue, amap_sock.result_valid, amap_sock.result_status,
                   amap_sock.result_home, amap_sock.result_uncached);
      check_result("fab", fab_queue, amap_fab.result_valid, amap_fab.result_status,
                   amap_fab.result_home, amap_fab.result_uncached);
      check_result("uc", uc_queue, amap_uc.result_valid, amap_uc.result_status,
                   amap_uc.result_home, amap_uc.result_uncached);
    end
  end

  logic [PA_W-1:0] addr_pool[64];

  initial begin
    logic [31:0] data;
    logic err;
    int unsigned seed = 1;
    void'($urandom(seed));

    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    pstrb = 0;
    exd_done = 0;
    rld_done = 0;
    row_write = '0;
    err_valid = 0;
    ev_pulse = 0;
    for (int s = 0; s < 8; s++) begin
      err_class[s] = ERR_DIR_CE;
      err_addr[s] = '0;
    end
    amap_sock.lookup_valid = 0;
    amap_fab.lookup_valid = 0;
    amap_sock.lookup_addr = 0;
    amap_fab.lookup_addr = 0;
    amap_sock.lookup_src = 0;
    amap_fab.lookup_src = 0;
    amap_uc.lookup_valid = 0;
    amap_uc.lookup_addr = 0;
    amap_uc.lookup_src = 0;

    $display("tb_csr: reset");
    repeat (5) @(posedge clk);
    check(!pready, "pready in reset");
    rst_n = 1;

    // Access in the first cycle after reset
    $display("tb_csr: identity and reset values");
    apb_read(REG_ID, data, err);
    check(data == BNC_ID_VALUE && !err, "ID register");
    apb_read(REG_NODE, data, err);
    check(data[NODE_COUNT_LSB+:NODE_COUNT_W] == MAX_NODES, "node count reset");
    apb_read(REG_LINK_CTRL, data, err);
    check(data[LINK_TIMEOUT_LSB+:LINK_TIMEOUT_W] == LINK_TIMEOUT_RESET, "replay timeout reset");
    apb_read(REG_UC_TIMEOUT, data, err);
    check(data == 32'd8192 && !err, "uncached timeout reset");
    apb_write(REG_UC_TIMEOUT, 32'hFFFF_FFFF);
    apb_read(REG_UC_TIMEOUT, data, err);
    check(data == 32'h0000_7FFF && cfg.uc_timeout == 15'h7FFF, "uncached timeout field");
    apb_write(REG_UC_TIMEOUT, 32'd8192);
    apb_read(12'h0FC, data, err);
    check(err, "unmapped address answers with an error");
    apb_read(REG_LINK_STATUS, data, err);
    check(data[LINK_STATUS_UP_BIT] && data[LINK_STATUS_PORT_STRIDE + LINK_STATUS_FAILED_BIT],
          "link status");

    $display("tb_csr: enable waits for the sweeps");
    apb_write(REG_NODE, (32'd16 << NODE_COUNT_LSB) | my_node);
    apb_write(REG_CTRL, 32'h1);
    repeat (3) @(posedge clk);
    check(!cfg.running && cfg.enable, "running before sweep done");
    exd_done = 1;
    rld_done = 1;
    repeat (3) @(posedge clk);
    check(cfg.running, "running after sweep");
    check(cfg.node_id == 5'(my_node) && cfg.node_count == 6'd16, "node registers");

    $display("tb_csr: routing table");
    for (int n = 0; n < MAX_NODES; n++) apb_write(REG_ROUTE_BASE + APB_ADDR_W'(4 * n), n % 3);
    for (int n = 0; n < MAX_NODES; n++) begin
      check(cfg.route[n] == route_e'(n % 3), $sformatf("route %0d", n));
      apb_read(REG_ROUTE_BASE + APB_ADDR_W'(4 * n), data, err);
      check(data == 32'(n % 3), $sformatf("route readback %0d", n));
    end

    $display("tb_csr: program the address map");
    for (int r = 0; r < AMAP_RANGES; r++) begin
      int unsigned base;
      base = $urandom_range(0, (1 << AMAP_ADDR_W) - 64);
      ref_map[r].valid = ($urandom_range(0, 7) != 0);
      ref_map[r].uncached = ($urandom_range(0, 3) == 0);
      ref_map[r].base = base;
      ref_map[r].limit = base + $urandom_range(0, 40);
      ref_map[r].ways_log2 = $urandom_range(0, 3);
      ref_map[r].shift = $urandom_range(0, 15);
      for (int n = 0; n < 8; n++) ref_map[r].nodes[n] = $urandom_range(0, 31);
      ref_map[r].firewall = ($urandom_range(0, 3) == 0) ? 32'($urandom()) : 32'hFFFF_FFFF;
      program_range(r);
    end
    // Make overlaps likely so priority is exercised
    ref_map[7].base = ref_map[3].base;
    ref_map[7].limit = ref_map[3].limit + 2;
    program_range(7);

    for (int r = 0; r < AMAP_RANGES; r++) begin
      apb_read(REG_AMAP_BASE + APB_ADDR_W'(r * AMAP_STRIDE + AMAP_REG_LIMIT), data, err);
      check(data == ref_map[r].limit, $sformatf("limit readback %0d", r));
      apb_read(REG_AMAP_BASE + APB_ADDR_W'(r * AMAP_STRIDE + AMAP_REG_FIREWALL), data, err);
      check(data == ref_map[r].firewall, $sformatf("firewall readback %0d", r));
    end

    $display("tb_csr: byte strobes and refused writes");
    begin
      logic [APB_ADDR_W-1:0] fw_addr;
      fw_addr = REG_AMAP_BASE + APB_ADDR_W'(5 * AMAP_STRIDE + AMAP_REG_FIREWALL);
      @(posedge clk);
      psel <= 1'b1;
      penable <= 1'b0;
      pwrite <= 1'b1;
      paddr <= fw_addr;
      pwdata <= 32'hA5A5_A5A5;
      pstrb <= 4'b0010;
      @(posedge clk);
      penable <= 1'b1;
      do @(posedge clk); while (!pready);
      psel <= 1'b0;
      penable <= 1'b0;
      ref_map[5].firewall[15:8] = 8'hA5;
      apb_read(fw_addr, data, err);
      check(data == ref_map[5].firewall, $sformatf("strobed firewall write %h", data));
      @(posedge clk);
      psel <= 1'b1;
      penable <= 1'b0;
      pwrite <= 1'b1;
      paddr <= REG_NODE + 12'h2;
      pwdata <= 32'h0;
      pstrb <= 4'hF;
      @(posedge clk);
      penable <= 1'b1;
      do @(posedge clk); while (!pready);
      check(pslverr, "unaligned write answers with an error");
      psel <= 1'b0;
      penable <= 1'b0;
      apb_read(REG_NODE, data, err);
      check(data[NODE_ID_LSB+:NODE_W] == 5'(my_node), "refused write left the node ID alone");
    end

    $display("tb_csr: unaligned reads of every window");
    apb_write(REG_AMAP_BASE + APB_ADDR_W'(5 * AMAP_STRIDE + AMAP_REG_FIREWALL), 32'hA5A5_A5A5);
    ref_map[5].firewall = 32'hA5A5_A5A5;
    check_unaligned_reads(REG_AMAP_BASE + APB_ADDR_W'(5 * AMAP_STRIDE + AMAP_REG_FIREWALL),
                          32'hA5A5_A5A5, "firewall of range 5");
    check_unaligned_reads(REG_AMAP_BASE + APB_ADDR_W'(7 * AMAP_STRIDE + AMAP_REG_LIMIT),
                          ref_map[7].limit, "limit of range 7");
    check_unaligned_reads(REG_ID, BNC_ID_VALUE, "ID");
    check_unaligned_reads(REG_NODE, (32'd16 << NODE_COUNT_LSB) | my_node, "NODE");
    check_unaligned_reads(REG_UC_TIMEOUT, 32'd8192, "UC_TIMEOUT");
    check_unaligned_reads(REG_ROUTE_BASE + APB_ADDR_W'(4 * 2), 32'd2, "route 2");

    $display("tb_csr: %0d lookups on both ports", LOOKUPS);
    for (int a = 0; a < 64; a++) begin
      int r;
      logic [AMAP_ADDR_W-1:0] grain;
      r = $urandom_range(0, AMAP_RANGES - 1);
      grain = AMAP_ADDR_W'(ref_map[r].base + $urandom_range(0, 42));
      addr_pool[a] = {grain, 20'($urandom())};
    end
    for (int i = 0; i < LOOKUPS; i++) begin
      @(negedge clk);
      amap_sock.lookup_valid = ($urandom_range(0, 3) != 0);
      amap_sock.lookup_addr = ($urandom_range(0, 9) == 0) ? PA_W'({$urandom(), $urandom()})
                                                          : addr_pool[$urandom_range(0, 63)];
      amap_sock.lookup_src = 5'(my_node);
      amap_fab.lookup_valid = ($urandom_range(0, 1) != 0);
      amap_fab.lookup_addr = addr_pool[$urandom_range(0, 63)];
      amap_fab.lookup_src = 5'($urandom_range(0, 31));
      if (amap_sock.lookup_valid) sock_queue.push_back('{amap_sock.lookup_addr, my_node});
      if (amap_fab.lookup_valid)
        fab_queue.push_back('{amap_fab.lookup_addr, amap_fab.lookup_src});
      amap_uc.lookup_valid = ($urandom_range(0, 2) == 0);
      amap_uc.lookup_addr = addr_pool[$urandom_range(0, 63)];
      amap_uc.lookup_src = 5'($urandom_range(0, 31));
      if (amap_uc.lookup_valid) uc_queue.push_back('{amap_uc.lookup_addr, amap_uc.lookup_src});
    end
    @(negedge clk);
    amap_sock.lookup_valid = 0;
    amap_fab.lookup_valid = 0;
    amap_uc.lookup_valid = 0;
    repeat (4) @(posedge clk);
    check(sock_queue.size() == 0 && fab_queue.size() == 0 && uc_queue.size() == 0,
          "lookups without results");

    $display("tb_csr: error logs, counts and interrupt");
    apb_write(REG_ERR_ENABLE, 32'h0000_0002);
    @(negedge clk);
    err_valid = 8'b0010_0100;
    err_class[2] = ERR_DIR_UE;
    err_addr[2] = 46'h12_3456_7890;
    err_class[5] = ERR_DIR_UE;
    err_addr[5] = 46'h0;
    ev_pulse[1] = 4'b0001;
    ev_pulse[6] = 4'b0101;
    @(negedge clk);
    err_valid = 0;
    ev_pulse = 0;
    @(negedge clk);
    err_valid = 8'b0000_0100;
    err_addr[2] = 46'h1;
    @(negedge clk);
    err_valid = 0;
    repeat (5) @(posedge clk);
    check(irq_err, "interrupt raised");
    apb_read(REG_ERR_STATUS, data, err);
    check(data == 32'h2, "error status");
    apb_read(REG_ERR_LOG_BASE + ERR_LOG_STRIDE * 1 + ERR_LOG_COUNT, data, err);
    check(data == 3, $sformatf("error count %0d", data));
    apb_read(REG_ERR_LOG_BASE + ERR_LOG_STRIDE * 1 + ERR_LOG_ADDR_LO, data, err);
    check(data == 32'h3456_7890, "first error address low");
    apb_read(REG_ERR_LOG_BASE + ERR_LOG_STRIDE * 1 + ERR_LOG_ADDR_HI, data, err);
    check(data == 32'h12, "first error address high");
    apb_read(REG_ERR_LOG_BASE + ERR_LOG_STRIDE * 1 + ERR_LOG_DETAIL, data, err);
    check(data == 2, "first error detail names the lowest source");
    apb_read(REG_EVENT_BASE, data, err);
    check(data == 2, $sformatf("event 0 count %0d", data));
    apb_read(REG_EVENT_BASE + 8, data, err);
    check(data == 1, "event 2 count");
    check_unaligned_reads(REG_ERR_LOG_BASE + ERR_LOG_STRIDE * 1 + ERR_LOG_COUNT, 32'd3,
                          "error count of class 1");
    check_unaligned_reads(REG_ERR_LOG_BASE + ERR_LOG_STRIDE * 1 + ERR_LOG_ADDR_LO, 32'h3456_7890,
                          "first error address of class 1");
    check_unaligned_reads(REG_EVENT_BASE, 32'd2, "event 0");
    check_unaligned_reads(REG_ERR_STATUS, 32'h2, "ERR_STATUS");
    apb_write(REG_ERR_STATUS, 32'h2);
    repeat (3) @(posedge clk);
    check(!irq_err, "interrupt cleared");

    $display("tb_csr: error injection clears when applied");
    begin
      logic [31:0] exd;
      logic [31:0] rld;
      logic [31:0] double;
      exd = 32'h1 << INJECT_EXD_BIT;
      rld = 32'h1 << INJECT_RLD_BIT;
      double = 32'h1 << INJECT_DOUBLE_BIT;
      expect_inject(0, "before any injection");

      // Arm a double EXD injection and let one row write take it
      apb_write(REG_ERR_INJECT, exd | double);
      expect_inject(exd | double, "armed");
      write_row(0);
      expect_inject(0, "after the EXD write");
      check(!cfg.inject_exd && !cfg.inject_double, "EXD request held after its injection");

      // Check that the next row write is not corrupted
      write_row(0);
      write_row(1);
      expect_injections(1, 1, 0, "one double injection");

      // Arm a second, single EXD injection
      apb_write(REG_ERR_INJECT, exd);
      expect_inject(exd, "armed again");
      write_row(0);
      expect_inject(0, "after the second EXD write");
      write_row(0);
      expect_injections(2, 1, 0, "a second, single injection");

      // Check that DOUBLE waits for both of a pair
      apb_write(REG_ERR_INJECT, exd | rld | double);
      write_row(0);
      expect_inject(rld | double, "after the EXD write of a double pair");
      write_row(1);
      expect_inject(0, "after the RLD write of a double pair");
      write_row(0);
      write_row(1);
      expect_injections(3, 2, 1, "a double pair");
      check(double_injections[1] == 1, "RLD injection of the pair was not double");
    end

    $display("tb_csr: reset in mid-traffic");
    apb_write(REG_CTRL, 32'h0);
    check(cfg.enable, "enable is write-one-to-set");
    fork
      apb_write(REG_CTRL, 32'h1);
      begin
        @(posedge clk);
        rst_n = 0;
      end
    join_any
    disable fork;
    psel = 0;
    penable = 0;
    repeat (3) @(posedge clk);
    check(!cfg.running && !cfg.enable, "reset clears enable");
    rst_n = 1;
    apb_read(REG_CTRL, data, err);
    check(data == 0, "control after reset");

    check(results > LOOKUPS, $sformatf("only %0d results checked", results));
    if (errors == 0) begin
      $display("tb_csr: %0d lookups checked", results);
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d mismatches", test_name, errors);
      $fatal(1);
    end
  end

endmodule
