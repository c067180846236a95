// Home tracker address check and decode log

module bnc_ht_check
  import bnc_pkg::*;
#(
    parameter  int unsigned ENTRIES = 96,
    localparam int unsigned IndexW  = $clog2(ENTRIES)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     request_valid,
    input  pa_t                      request_addr,
    input  node_t                    request_src,
    input  logic                     take,
    input  logic        [IndexW-1:0] take_index,
    input  line_addr_t               check_line,
    output logic                     check_valid,
    output logic        [IndexW-1:0] check_index,
    output logic                     check_bad,
           bnc_amap_if.client        amap,
           bnc_err_if.source         err
);

  logic              amap_p1_valid_q;
  logic [IndexW-1:0] amap_p1_index_q;
  node_t             amap_p1_node_q;
  node_t             amap_p2_node_q;

  // Look up every request offered, taken or not. The map is a plain
  // pipeline, so the result two cycles after the take is the take's own.
  assign amap.lookup_valid = request_valid;
  assign amap.lookup_addr  = request_addr;
  assign amap.lookup_src   = request_src;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      amap_p1_valid_q <= 1'b0;
      check_valid     <= 1'b0;
    end else begin
      amap_p1_valid_q <= take;
      check_valid     <= amap_p1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    amap_p1_index_q <= take_index;
    amap_p1_node_q  <= request_src;
    check_index     <= amap_p1_index_q;
    amap_p2_node_q  <= amap_p1_node_q;
  end

  assign check_bad = amap.result_status != AMAP_LOCAL;

  // Log a refused request
  logic                  err_valid_q;
  pa_t                   err_addr_q;
  logic [APB_DATA_W-1:0] err_detail_q;
  logic                  home_req_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      home_req_q  <= 1'b0;
    end else begin
      err_valid_q <= check_valid && check_bad;
      home_req_q  <= take;
    end
  end

  always_ff @(posedge clk) begin
    err_addr_q <= pa_of(check_line);
    err_detail_q <= (APB_DATA_W'(amap.result_status)) | (APB_DATA_W'(amap_p2_node_q) << 8) |
                    (APB_DATA_W'(1) << 16);
  end

  assign err.err_valid = err_valid_q;
  assign err.err_class = ERR_DECODE;
  assign err.err_addr = err_addr_q;
  assign err.err_detail = err_detail_q;

  // The export directory counts its own evictions
  assign err.event_pulse = EVENTS'(home_req_q) << EV_HOME_REQ;

  // Ports read only in part
  // verilator lint_off UNUSEDSIGNAL
  logic unused_ports;
  assign unused_ports = ^{amap.result_valid, amap.result_home, amap.result_uncached};
  // verilator lint_on UNUSEDSIGNAL

endmodule
