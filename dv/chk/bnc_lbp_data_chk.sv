// Line buffer storage checker

module bnc_lbp_data_chk
  import bnc_pkg::*;
#(
    parameter int unsigned READERS = 3
) (
    input logic clk,
    input logic rst_n,
    input logic [READERS-1:0][2:0] rsp_count,
    input logic [READERS-1:0][1:0] inflight,
    input logic [READERS-1:0] rd_rsp_valid,
    input logic [READERS-1:0] rd_rsp_ready,
    input beat_t [READERS-1:0] rd_rsp_data
);

  // Check response space always covers the reads in flight
  for (genvar r = 0; r < READERS; r++) begin : g_reader
    room_for_inflight_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     int'(rsp_count[r]) + int'(inflight[r]) <= 4);

    response_stable_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rd_rsp_valid[r] && !rd_rsp_ready[r]
                     |=> rd_rsp_valid[r] && $stable(rd_rsp_data[r]));
  end

endmodule

bind bnc_lbp_data bnc_lbp_data_chk #(
    .READERS(READERS)
) u_bnc_lbp_data_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rsp_count(rsp_count),
    .inflight(inflight),
    .rd_rsp_valid(rd_rsp_valid),
    .rd_rsp_ready(rd_rsp_ready),
    .rd_rsp_data(rd_rsp_data)
);
