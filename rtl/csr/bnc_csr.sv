// Configuration and status registers

module bnc_csr
  import bnc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W/8-1:0] pstrb,
    output logic [APB_DATA_W-1:0] prdata,
    output logic pready,
    output logic pslverr,

    bnc_cfg_if.csr cfg,
    bnc_regbus_if.host amap_regs,

    bnc_err_if.sink err_sla,
    bnc_err_if.sink err_rrt,
    bnc_err_if.sink err_rld,
    bnc_err_if.sink err_exd,
    bnc_err_if.sink err_ht,
    bnc_err_if.sink err_ise,
    bnc_err_if.sink err_fpl,
    bnc_err_if.sink err_ucm,

    output logic irq_err
);

  localparam int unsigned SOURCES = 8;
  localparam int unsigned CLASS_IDX_W = $clog2(ERR_CLASSES);
  localparam int unsigned EVENT_IDX_W = $clog2(EVENTS);
  localparam int unsigned NODE_IDX_W = $clog2(MAX_NODES);
  localparam logic [APB_ADDR_W-1:0] ERR_LOG_END = APB_ADDR_W'(REG_ERR_LOG_BASE + ERR_CLASSES * ERR_LOG_STRIDE);
  localparam logic [APB_ADDR_W-1:0] EVENT_END = APB_ADDR_W'(REG_EVENT_BASE + EVENTS * EVENT_STRIDE);
  localparam logic [APB_ADDR_W-1:0] ROUTE_END = APB_ADDR_W'(REG_ROUTE_BASE + MAX_NODES * ROUTE_STRIDE);
  localparam logic [APB_ADDR_W-1:0] AMAP_END = APB_ADDR_W'(REG_AMAP_BASE + AMAP_RANGES * AMAP_STRIDE);

  typedef logic [APB_DATA_W-1:0] word_t;

  logic sel_ctrl;
  logic sel_err_log;
  logic sel_event;
  logic sel_route;
  logic sel_amap;
  logic sel_valid;

  // APB access phase, answered one cycle later with registered read data
  logic access;
  logic answered;
  logic do_write;

  assign access = psel && penable && !answered;
  assign do_write = access && pwrite && sel_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answered <= 1'b0;
    end else begin
      answered <= access;
    end
  end

  assign pready = answered && rst_n;

  // Byte lanes of a write
  word_t write_mask;
  word_t write_data;

  always_comb begin
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      write_mask[b*8+:8] = {8{pstrb[b]}};
    end
  end

  // Decode the window
  always_comb begin
    sel_ctrl = paddr inside {REG_ID, REG_CTRL, REG_NODE, REG_STATUS, REG_ERR_STATUS,
                             REG_ERR_ENABLE, REG_ERR_INJECT, REG_LINK_CTRL, REG_LINK_STATUS,
                             REG_UC_TIMEOUT};
    sel_err_log = (paddr >= REG_ERR_LOG_BASE) && (paddr < ERR_LOG_END);
    sel_event = (paddr >= REG_EVENT_BASE) && (paddr < EVENT_END);
    sel_route = (paddr >= REG_ROUTE_BASE) && (paddr < ROUTE_END);
    sel_amap = (paddr >= REG_AMAP_BASE) && (paddr < AMAP_END);
    sel_valid = (sel_ctrl || sel_err_log || sel_event || sel_route || sel_amap)
                && (paddr[1:0] == 2'b00);
  end

  logic [CLASS_IDX_W-1:0] log_class;
  logic [3:0] log_offset;
  logic [EVENT_IDX_W-1:0] event_idx;
  logic [NODE_IDX_W-1:0] route_idx;

  assign log_class = paddr[4+:CLASS_IDX_W];
  assign log_offset = paddr[3:0];
  assign event_idx = paddr[2+:EVENT_IDX_W];
  assign route_idx = paddr[2+:NODE_IDX_W];

  // Configuration registers
  logic ctrl_enable;
  node_t node_id;
  logic [NODE_COUNT_W-1:0] node_count;
  logic [ERR_CLASSES-1:0] err_enable;
  logic [LINK_TIMEOUT_W-1:0] replay_timeout;
  logic [LINK_LIMIT_W-1:0] replay_limit;
  logic [UC_TIMEOUT_W-1:0] uc_timeout;
  route_e [MAX_NODES-1:0] route;
  logic inject_exd;
  logic inject_rld;
  logic inject_double;

  always_comb begin
    write_data = '0;
    case (paddr)
      REG_CTRL: write_data[CTRL_ENABLE_BIT] = ctrl_enable;
      REG_NODE: begin
        write_data[NODE_ID_LSB+:NODE_W] = node_id;
        write_data[NODE_COUNT_LSB+:NODE_COUNT_W] = node_count;
      end
      REG_ERR_ENABLE: write_data[ERR_CLASSES-1:0] = err_enable;
      REG_LINK_CTRL: begin
        write_data[LINK_TIMEOUT_LSB+:LINK_TIMEOUT_W] = replay_timeout;
        write_data[LINK_LIMIT_LSB+:LINK_LIMIT_W] = replay_limit;
      end
      REG_UC_TIMEOUT: write_data[UC_TIMEOUT_W-1:0] = uc_timeout;
      default: ;
    endcase
    write_data = (write_data & ~write_mask) | (pwdata & write_mask);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_enable <= 1'b0;
      node_id <= '0;
      node_count <= NODE_COUNT_W'(MAX_NODES);
      err_enable <= '0;
      replay_timeout <= LINK_TIMEOUT_RESET;
      replay_limit <= LINK_LIMIT_RESET;
      uc_timeout <= UC_TIMEOUT_RESET;
    end else if (do_write) begin
      case (paddr)
        REG_CTRL: ctrl_enable <= ctrl_enable | write_data[CTRL_ENABLE_BIT];
        REG_NODE: begin
          node_id <= write_data[NODE_ID_LSB+:NODE_W];
          node_count <= write_data[NODE_COUNT_LSB+:NODE_COUNT_W];
        end
        REG_ERR_ENABLE: err_enable <= write_data[ERR_CLASSES-1:0];
        REG_LINK_CTRL: begin
          replay_timeout <= write_data[LINK_TIMEOUT_LSB+:LINK_TIMEOUT_W];
          replay_limit <= write_data[LINK_LIMIT_LSB+:LINK_LIMIT_W];
        end
        REG_UC_TIMEOUT: uc_timeout <= write_data[UC_TIMEOUT_W-1:0];
        default: ;
      endcase
    end
  end

  // Routing table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      route <= '{default: ROUTE_PORT0};
    end else if (do_write && sel_route && pstrb[0]) begin
      route[route_idx] <= route_e'(pwdata[1:0]);
    end
  end

  // Error injection requests clear when the directory has applied them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_exd <= 1'b0;
      inject_rld <= 1'b0;
      inject_double <= 1'b0;
    end else if (do_write && (paddr == REG_ERR_INJECT) && pstrb[0]) begin
      inject_exd <= pwdata[INJECT_EXD_BIT];
      inject_rld <= pwdata[INJECT_RLD_BIT];
      inject_double <= pwdata[INJECT_DOUBLE_BIT];
    end else begin
      if (cfg.exd_injected) begin
        inject_exd <= 1'b0;
      end
      if (cfg.rld_injected) begin
        inject_rld <= 1'b0;
      end
      if ((cfg.exd_injected || !inject_exd) && (cfg.rld_injected || !inject_rld)) begin
        inject_double <= 1'b0;
      end
    end
  end

  // Running once enabled and both sweeps are done
  logic sweep_done;
  logic running;

  assign sweep_done = cfg.exd_sweep_done && cfg.rld_sweep_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= ctrl_enable && sweep_done;
    end
  end

  assign cfg.enable = ctrl_enable;
  assign cfg.node_id = node_id;
  assign cfg.node_count = node_count;
  assign cfg.route = route;
  assign cfg.replay_timeout = replay_timeout;
  assign cfg.replay_limit = replay_limit;
  assign cfg.inject_exd = inject_exd;
  assign cfg.inject_rld = inject_rld;
  assign cfg.inject_double = inject_double;
  assign cfg.running = running;
  assign cfg.uc_timeout = uc_timeout;

  // Error logs and event counters
  logic [SOURCES-1:0] report_valid;
  err_class_e [SOURCES-1:0] report_class;
  pa_t [SOURCES-1:0] report_addr;
  logic [SOURCES-1:0][APB_DATA_W-1:0] report_detail;
  logic [SOURCES-1:0][EVENTS-1:0] event_pulse;

  assign report_valid = {err_ucm.err_valid, err_fpl.err_valid, err_ise.err_valid,
                         err_ht.err_valid, err_exd.err_valid, err_rld.err_valid,
                         err_rrt.err_valid, err_sla.err_valid};
  assign report_class = {err_ucm.err_class, err_fpl.err_class, err_ise.err_class,
                         err_ht.err_class, err_exd.err_class, err_rld.err_class,
                         err_rrt.err_class, err_sla.err_class};
  assign report_addr = {err_ucm.err_addr, err_fpl.err_addr, err_ise.err_addr, err_ht.err_addr,
                        err_exd.err_addr, err_rld.err_addr, err_rrt.err_addr, err_sla.err_addr};
  assign report_detail = {err_ucm.err_detail, err_fpl.err_detail, err_ise.err_detail,
                          err_ht.err_detail, err_exd.err_detail, err_rld.err_detail,
                          err_rrt.err_detail, err_sla.err_detail};
  assign event_pulse = {err_ucm.event_pulse, err_fpl.event_pulse, err_ise.event_pulse,
                        err_ht.event_pulse, err_exd.event_pulse, err_rld.event_pulse,
                        err_rrt.event_pulse, err_sla.event_pulse};

  logic [ERR_CLASSES-1:0] status_clear;
  logic [ERR_CLASSES-1:0] count_clear;
  logic [EVENTS-1:0] event_clear;
  logic [ERR_CLASSES-1:0] err_status;
  pa_t [ERR_CLASSES-1:0] first_addr;
  logic [ERR_CLASSES-1:0][APB_DATA_W-1:0] first_detail;
  logic [ERR_CLASSES-1:0][APB_DATA_W-1:0] err_count;
  logic [EVENTS-1:0][APB_DATA_W-1:0] event_count;

  always_comb begin
    status_clear = '0;
    count_clear = '0;
    event_clear = '0;
    if (do_write && (paddr == REG_ERR_STATUS)) begin
      status_clear = pwdata[ERR_CLASSES-1:0] & write_mask[ERR_CLASSES-1:0];
    end
    if (do_write && sel_err_log && (int'(log_offset) == ERR_LOG_COUNT)) begin
      count_clear[log_class] = 1'b1;
    end
    if (do_write && sel_event) begin
      event_clear[event_idx] = 1'b1;
    end
  end

  bnc_csr_errlog #(
      .SOURCES(SOURCES)
  ) u_errlog (
      .clk(clk),
      .rst_n(rst_n),
      .report_valid(report_valid),
      .report_class(report_class),
      .report_addr(report_addr),
      .report_detail(report_detail),
      .event_pulse(event_pulse),
      .status_clear(status_clear),
      .count_clear(count_clear),
      .event_clear(event_clear),
      .status(err_status),
      .first_addr(first_addr),
      .first_detail(first_detail),
      .count(err_count),
      .event_count(event_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_err <= 1'b0;
    end else begin
      irq_err <= |(err_status & err_enable);
    end
  end

  // Address map window
  //
  // The map's register port is driven from flops so that no path runs from
  // the APB pins through both units. The offset is taken in the setup
  // phase, the register is read in the first access cycle, and a write is
  // applied with the merged bytes in the cycle that pready is asserted.
  logic [APB_ADDR_W-1:0] amap_offset_q;
  logic amap_read_q;
  logic amap_write_q;
  word_t amap_wdata_q;

  always_ff @(posedge clk) begin
    if (psel && !penable) begin
      amap_offset_q <= paddr - REG_AMAP_BASE;
    end
    if (do_write && sel_amap) begin
      amap_wdata_q <= (pwdata & write_mask) | (amap_regs.rdata & ~write_mask);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      amap_read_q  <= 1'b0;
      amap_write_q <= 1'b0;
    end else begin
      amap_read_q  <= psel && !penable && !pwrite && sel_amap && sel_valid;
      amap_write_q <= do_write && sel_amap;
    end
  end

  assign amap_regs.write = amap_write_q;
  assign amap_regs.read = amap_read_q;
  assign amap_regs.addr = amap_offset_q;
  assign amap_regs.wdata = amap_wdata_q;

  // Read mux
  word_t read_data;

  always_comb begin
    read_data = '0;
    case (paddr)
      REG_ID: read_data = BNC_ID_VALUE;
      REG_CTRL: read_data[CTRL_ENABLE_BIT] = ctrl_enable;
      REG_NODE: begin
        read_data[NODE_ID_LSB+:NODE_W] = node_id;
        read_data[NODE_COUNT_LSB+:NODE_COUNT_W] = node_count;
      end
      REG_STATUS: begin
        read_data[STATUS_SWEEP_DONE_BIT] = sweep_done;
        read_data[STATUS_ENABLED_BIT] = running;
        read_data[STATUS_LINK0_UP_BIT] = cfg.link_up[0];
        read_data[STATUS_LINK1_UP_BIT] = cfg.link_up[1];
      end
      REG_ERR_STATUS: read_data[ERR_CLASSES-1:0] = err_status;
      REG_ERR_ENABLE: read_data[ERR_CLASSES-1:0] = err_enable;
      REG_ERR_INJECT: begin
        read_data[INJECT_EXD_BIT] = inject_exd;
        read_data[INJECT_RLD_BIT] = inject_rld;
        read_data[INJECT_DOUBLE_BIT] = inject_double;
      end
      REG_LINK_CTRL: begin
        read_data[LINK_TIMEOUT_LSB+:LINK_TIMEOUT_W] = replay_timeout;
        read_data[LINK_LIMIT_LSB+:LINK_LIMIT_W] = replay_limit;
      end
      REG_LINK_STATUS: begin
        for (int p = 0; p < FAB_PORTS; p++) begin
          read_data[p*LINK_STATUS_PORT_STRIDE+LINK_STATUS_UP_BIT] = cfg.link_up[p];
          read_data[p*LINK_STATUS_PORT_STRIDE+LINK_STATUS_FAILED_BIT] = cfg.link_failed[p];
        end
      end
      REG_UC_TIMEOUT: read_data[UC_TIMEOUT_W-1:0] = uc_timeout;
      default: begin
        if (sel_err_log) begin
          case (int'(log_offset))
            ERR_LOG_ADDR_LO: read_data = first_addr[log_class][31:0];
            ERR_LOG_ADDR_HI: read_data[PA_W-33:0] = first_addr[log_class][PA_W-1:32];
            ERR_LOG_COUNT: read_data = err_count[log_class];
            default: read_data = first_detail[log_class];
          endcase
        end else if (sel_event) begin
          read_data = event_count[event_idx];
        end else if (sel_route) begin
          read_data[1:0] = route[route_idx];
        end else if (sel_amap) begin
          read_data = amap_regs.rdata;
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prdata <= '0;
      pslverr <= 1'b0;
    end else if (access) begin
      prdata <= (pwrite || !sel_valid) ? '0 : read_data;
      pslverr <= !sel_valid;
    end
  end

endmodule
