// Home tracker free entry picks

module bnc_ht_free
  import bnc_pkg::*;
  import bnc_ht_pkg::*;
#(
    parameter  int unsigned ENTRIES = 96,
    localparam int unsigned IndexW  = $clog2(ENTRIES)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [ENTRIES-1:0] entry_valid,
    input  logic               req_claim,
    input  logic               snoop_claim,
    input  logic               evict_claim,
    output logic               req_valid,
    output logic [ IndexW-1:0] req_index,
    output logic               snoop_valid,
    output logic [ IndexW-1:0] snoop_index,
    output logic               evict_valid,
    output logic [ IndexW-1:0] evict_index
);

  // Entry ranges
  logic [ENTRIES-1:0] request_range;
  logic [ENTRIES-1:0] snoop_range;
  logic [ENTRIES-1:0] evict_range;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      request_range[entry] = entry < REQ_ENTRIES;
      snoop_range[entry]   = entry >= SNOOP_BASE && entry < HT_ENTRIES;
      evict_range[entry]   = entry >= EVICT_BASE;
    end
  end

  // A pick stays until it is claimed, so an offer that waits keeps its id.
  // The next pick leaves out the held one and not the claims of this
  // cycle, so that the search does not wait for the take.
  logic [ENTRIES-1:0] req_mask;
  logic [ENTRIES-1:0] snoop_mask;
  logic [ENTRIES-1:0] evict_mask;
  logic               req_found;
  logic [ IndexW-1:0] req_found_index;
  logic               snoop_found;
  logic [ IndexW-1:0] snoop_found_index;
  logic               evict_found;
  logic [ IndexW-1:0] evict_found_index;

  // verilator lint_off UNUSEDSIGNAL
  logic [ENTRIES-1:0] req_onehot;
  logic [ENTRIES-1:0] snoop_onehot;
  logic [ENTRIES-1:0] evict_onehot;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    req_mask   = '0;
    snoop_mask = '0;
    evict_mask = '0;
    if (req_valid) begin
      req_mask[req_index] = 1'b1;
    end
    if (snoop_valid) begin
      snoop_mask[snoop_index] = 1'b1;
    end
    if (evict_valid) begin
      evict_mask[evict_index] = 1'b1;
    end
  end

  bnc_ffs #(
      .N(ENTRIES)
  ) u_req (
      .request(~entry_valid & ~req_mask & request_range),
      .found  (req_found),
      .onehot (req_onehot),
      .index  (req_found_index)
  );

  bnc_ffs #(
      .N(ENTRIES)
  ) u_snoop (
      .request(~entry_valid & ~snoop_mask & snoop_range),
      .found  (snoop_found),
      .onehot (snoop_onehot),
      .index  (snoop_found_index)
  );

  bnc_ffs #(
      .N(ENTRIES)
  ) u_evict (
      .request(~entry_valid & ~evict_mask & evict_range),
      .found  (evict_found),
      .onehot (evict_onehot),
      .index  (evict_found_index)
  );

  // Hold each pick until its entry is claimed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid   <= 1'b0;
      req_index   <= '0;
      snoop_valid <= 1'b0;
      snoop_index <= '0;
      evict_valid <= 1'b0;
      evict_index <= '0;
    end else begin
      if (!req_valid || req_claim) begin
        req_valid <= req_found;
        req_index <= req_found_index;
      end
      if (!snoop_valid || snoop_claim) begin
        snoop_valid <= snoop_found;
        snoop_index <= snoop_found_index;
      end
      if (!evict_valid || evict_claim) begin
        evict_valid <= evict_found;
        evict_index <= evict_found_index;
      end
    end
  end

endmodule
