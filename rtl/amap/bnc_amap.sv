// Address map

module bnc_amap
  import bnc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    bnc_regbus_if.device regs,
    bnc_amap_if.map sock,
    bnc_amap_if.map fab,
    bnc_amap_if.map uc,
    bnc_cfg_if.unit cfg
);

  localparam int unsigned RANGE_IDX_W = $clog2(AMAP_RANGES);
  localparam int unsigned WORD_IDX_W = $clog2(AMAP_STRIDE / 4);
  localparam int unsigned NODES_HI_COUNT = AMAP_MAX_WAYS - AMAP_NODES_LO_COUNT;

  amap_range_t [AMAP_RANGES-1:0] ranges;

  // Decode the register offset within the map window
  logic [RANGE_IDX_W-1:0] reg_range;
  logic [WORD_IDX_W-1:0] reg_word;
  logic [WORD_IDX_W+1:0] reg_offset;

  assign reg_range = regs.addr[2+WORD_IDX_W+:RANGE_IDX_W];
  assign reg_word = regs.addr[2+:WORD_IDX_W];
  assign reg_offset = {reg_word, 2'b00};

  // Write one field group of one range
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < AMAP_RANGES; r++) begin
        ranges[r] <= '0;
      end
    end else if (regs.write) begin
      case (int'(reg_offset))
        AMAP_REG_BASE: ranges[reg_range].base <= regs.wdata[AMAP_ADDR_W-1:0];
        AMAP_REG_LIMIT: ranges[reg_range].limit <= regs.wdata[AMAP_ADDR_W-1:0];
        AMAP_REG_CFG: begin
          ranges[reg_range].valid <= regs.wdata[AMAP_CFG_VALID_BIT];
          ranges[reg_range].uncached <= regs.wdata[AMAP_CFG_UNCACHED_BIT];
          ranges[reg_range].ways_log2 <= regs.wdata[AMAP_CFG_WAYS_LSB+:AMAP_WAYS_W];
          ranges[reg_range].shift <= regs.wdata[AMAP_CFG_SHIFT_LSB+:AMAP_SHIFT_W];
        end
        AMAP_REG_NODES_LO: begin
          for (int n = 0; n < AMAP_NODES_LO_COUNT; n++) begin
            ranges[reg_range].nodes[n] <= regs.wdata[n*NODE_W+:NODE_W];
          end
        end
        AMAP_REG_NODES_HI: begin
          for (int n = 0; n < NODES_HI_COUNT; n++) begin
            ranges[reg_range].nodes[AMAP_NODES_LO_COUNT+n] <= regs.wdata[n*NODE_W+:NODE_W];
          end
        end
        AMAP_REG_FIREWALL: ranges[reg_range].firewall <= regs.wdata[MAX_NODES-1:0];
        default: ;
      endcase
    end
  end

  // Read back
  amap_range_t read_range;

  assign read_range = ranges[reg_range];

  always_comb begin
    regs.rdata = '0;
    case (int'(reg_offset))
      AMAP_REG_BASE: regs.rdata[AMAP_ADDR_W-1:0] = read_range.base;
      AMAP_REG_LIMIT: regs.rdata[AMAP_ADDR_W-1:0] = read_range.limit;
      AMAP_REG_CFG: begin
        regs.rdata[AMAP_CFG_VALID_BIT] = read_range.valid;
        regs.rdata[AMAP_CFG_UNCACHED_BIT] = read_range.uncached;
        regs.rdata[AMAP_CFG_WAYS_LSB+:AMAP_WAYS_W] = read_range.ways_log2;
        regs.rdata[AMAP_CFG_SHIFT_LSB+:AMAP_SHIFT_W] = read_range.shift;
      end
      AMAP_REG_NODES_LO: begin
        for (int n = 0; n < AMAP_NODES_LO_COUNT; n++) begin
          regs.rdata[n*NODE_W+:NODE_W] = read_range.nodes[n];
        end
      end
      AMAP_REG_NODES_HI: begin
        for (int n = 0; n < NODES_HI_COUNT; n++) begin
          regs.rdata[n*NODE_W+:NODE_W] = read_range.nodes[AMAP_NODES_LO_COUNT+n];
        end
      end
      AMAP_REG_FIREWALL: regs.rdata[MAX_NODES-1:0] = read_range.firewall;
      default: ;
    endcase
  end

  // Socket, fabric and uncached target lookup ports
  bnc_amap_lookup u_sock_lookup (
      .clk(clk),
      .rst_n(rst_n),
      .ranges(ranges),
      .node_id(cfg.node_id),
      .port(sock)
  );

  bnc_amap_lookup u_fab_lookup (
      .clk(clk),
      .rst_n(rst_n),
      .ranges(ranges),
      .node_id(cfg.node_id),
      .port(fab)
  );

  bnc_amap_lookup u_uc_lookup (
      .clk(clk),
      .rst_n(rst_n),
      .ranges(ranges),
      .node_id(cfg.node_id),
      .port(uc)
  );

endmodule
