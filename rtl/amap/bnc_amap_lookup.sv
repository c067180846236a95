// Address map lookup pipeline

module bnc_amap_lookup
  import bnc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input amap_range_t [AMAP_RANGES-1:0] ranges,
    input node_t node_id,
    bnc_amap_if.map port
);

  localparam int unsigned RANGE_IDX_W = $clog2(AMAP_RANGES);
  localparam int unsigned WAY_IDX_W = $clog2(AMAP_MAX_WAYS);
  localparam int unsigned SHIFT_CHOICES = 1 << AMAP_SHIFT_W;

  typedef logic [WAY_IDX_W-1:0] way_idx_t;

  // Stage 1 registers
  logic s1_valid;
  logic [AMAP_RANGES-1:0] s1_above_base;
  logic [AMAP_RANGES-1:0] s1_below_limit;
  node_t s1_src;
  way_idx_t [SHIFT_CHOICES-1:0] s1_way_field;

  // Stage 2 registers
  logic s2_valid;
  amap_status_e s2_status;
  node_t s2_home;
  logic s2_uncached;

  // Compare against both bounds of every range in parallel
  logic [AMAP_RANGES-1:0] above_base;
  logic [AMAP_RANGES-1:0] below_limit;
  logic [AMAP_ADDR_W-1:0] lookup_grain;
  line_addr_t lookup_line;

  assign lookup_grain = port.lookup_addr[PA_W-1:AMAP_GRAIN_W];
  assign lookup_line = line_of(port.lookup_addr);

  always_comb begin
    for (int r = 0; r < AMAP_RANGES; r++) begin
      above_base[r]  = lookup_grain >= ranges[r].base;
      below_limit[r] = lookup_grain <= ranges[r].limit;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= port.lookup_valid;
    end
  end

  // Register both compares of every range without an enable, and combine
  // them with the range's valid bit in stage 2. The AND and the enable
  // multiplexer do not fit behind the fabric lookup's late address.
  always_ff @(posedge clk) begin
    s1_above_base  <= above_base;
    s1_below_limit <= below_limit;
  end

  // Keep every candidate interleave field so stage 2 only selects one
  always_ff @(posedge clk) begin
    if (port.lookup_valid) begin
      s1_src <= port.lookup_src;
      for (int s = 0; s < SHIFT_CHOICES; s++) begin
        s1_way_field[s] <= lookup_line[s+:WAY_IDX_W];
      end
    end
  end

  // Pick the lowest matching range
  logic [AMAP_RANGES-1:0] s1_hit;
  logic [RANGE_IDX_W-1:0] match_idx;
  logic match_any;
  // Stage 2 needs only the routing fields of the matching range
  // verilator lint_off UNUSEDSIGNAL
  amap_range_t match;
  // verilator lint_on UNUSEDSIGNAL
  way_idx_t way_sel;
  node_t home;

  always_comb begin
    for (int r = 0; r < AMAP_RANGES; r++) begin
      s1_hit[r] = ranges[r].valid && s1_above_base[r] && s1_below_limit[r];
    end
  end

  always_comb begin
    match_idx = '0;
    match_any = 1'b0;
    for (int r = AMAP_RANGES - 1; r >= 0; r--) begin
      if (s1_hit[r]) begin
        match_idx = RANGE_IDX_W'(r);
        match_any = 1'b1;
      end
    end
  end

  assign match = ranges[match_idx];

  // Interleave over the node list
  always_comb begin
    way_sel = s1_way_field[match.shift];
    way_sel &= way_idx_t'((1 << match.ways_log2) - 1);
  end

  assign home = match.nodes[way_sel];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_home <= home;
      s2_uncached <= match.uncached;
      if (!match_any) begin
        s2_status <= AMAP_NO_MATCH;
      end else if (!match.firewall[s1_src]) begin
        s2_status <= AMAP_FIREWALL;
      end else if (home == node_id) begin
        s2_status <= AMAP_LOCAL;
      end else begin
        s2_status <= AMAP_OK;
      end
    end
  end

  assign port.result_valid = s2_valid;
  assign port.result_status = s2_status;
  assign port.result_home = s2_home;
  assign port.result_uncached = s2_uncached;

endmodule
