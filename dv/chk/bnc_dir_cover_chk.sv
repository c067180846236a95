// Directory bank cover points

module bnc_dir_cover_chk
  import bnc_pkg::*;
#(
    parameter int unsigned STATE_W = 2,
    parameter bit ONE_PASS = 1'b0
) (
    input logic clk,
    input logic rst_n
);

  logic                       lookup_valid;
  logic                       hit;
  logic       [DIR_WAY_W-1:0] hit_way;
  logic       [ DIR_WAYS-1:0] corrected;
  logic       [ DIR_WAYS-1:0] uncorrectable;

  assign lookup_valid  = bnc_dir_bank.u_update.cmp_valid_q;
  assign hit           = bnc_dir_bank.u_update.hit;
  assign hit_way       = bnc_dir_bank.u_update.hit_way;
  assign corrected     = bnc_dir_bank.u_update.cmp_ce_q;
  assign uncorrectable = bnc_dir_bank.u_update.cmp_ue_q;

  cp_bank_same_row :
  cover property (@(posedge clk) disable iff (!rst_n)
      |(bnc_dir_bank.head_valid & bnc_dir_bank.conflict));

  cp_ecc_unknown :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_valid && !hit && (|uncorrectable));

  if (ONE_PASS) begin : g_exd
    localparam int unsigned KindW = $bits(exd_kind_e);

    // Check the kind before and after the change to the hit way
    exd_kind_e kind_before;
    exd_kind_e kind_after;

    assign kind_before = exd_kind_e'(bnc_dir_bank.u_update.scrubbed[hit_way].state[STATE_W-1-:KindW]);
    assign kind_after  = exd_kind_e'(bnc_dir_bank.u_update.applied[hit_way].state[STATE_W-1-:KindW]);

    cp_vector_mode :
    cover property (@(posedge clk) disable iff (!rst_n)
        lookup_valid && hit && !bnc_dir_bank.u_update.blocked &&
        (kind_before == EXD_FRESH_PTR) && (kind_after == EXD_FRESH_VEC));

    cp_ecc_correct_exd :
    cover property (@(posedge clk) disable iff (!rst_n) lookup_valid && (|corrected));
  end else begin : g_rld
    cp_ecc_correct_rld :
    cover property (@(posedge clk) disable iff (!rst_n) lookup_valid && (|corrected));
  end

endmodule

bind bnc_dir_bank bnc_dir_cover_chk #(
    .STATE_W (STATE_W),
    .ONE_PASS(ONE_PASS)
) u_bnc_dir_cover_chk (
    .clk  (clk),
    .rst_n(rst_n)
);
