// Directory bank update checker

module bnc_dir_update_chk
  import bnc_pkg::*;
#(
    parameter int unsigned SET_W = 13,
    parameter int unsigned PORTS = 1,
    parameter int unsigned STATE_W = 2,
    localparam int unsigned TagW = LINE_ADDR_W - SET_W,
    localparam int unsigned WayW = 1 + TagW + STATE_W + PORTS
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           cmp_valid_q,
    input logic                           mod_valid_q,
    input logic [ DIR_WAYS-1:0][WayW-1:0] mod_ways_q,
    input logic [ DIR_WAYS-1:0]           live,
    input logic [ DIR_WAYS-1:0]           marked,
    input logic [ DIR_WAYS-1:0]           free_vector,
    input logic                           victim_used,
    input logic                           allocated,
    input logic                           blocked,
    input logic [DIR_WAY_W-1:0]           victim_way,
    input logic [DIR_WAY_W-1:0]           free_way,
    input logic                           err_push,
    input logic                           err_in_ready
);

  logic tags_distinct;

  // No two live ways of a written row hold the same tag
  always_comb begin
    tags_distinct = 1'b1;
    for (int first = 0; first < DIR_WAYS; first++) begin
      for (int second = first + 1; second < DIR_WAYS; second++) begin
        if (mod_ways_q[first][WayW-1] && mod_ways_q[second][WayW-1] &&
            mod_ways_q[first][WayW-2-:TagW] == mod_ways_q[second][WayW-2-:TagW]) begin
          tags_distinct = 1'b0;
        end
      end
    end
  end

  unique_tags_a :
  assert property (@(posedge clk) disable iff (!rst_n) mod_valid_q |-> tags_distinct);

  // A victim is a live unmarked way, a new line takes a free way first
  victim_legal_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_valid_q && victim_used && !blocked |-> live[victim_way] && !marked[victim_way] && free_vector == '0);
  free_legal_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_valid_q && allocated && !victim_used && !blocked |-> free_vector[free_way]);

  // Error reports are never dropped
  err_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) err_push |-> err_in_ready);

endmodule

bind bnc_dir_update bnc_dir_update_chk #(
    .SET_W  (SET_W),
    .PORTS  (PORTS),
    .STATE_W(STATE_W)
) u_bnc_dir_update_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .cmp_valid_q (cmp_valid_q),
    .mod_valid_q (mod_valid_q),
    .mod_ways_q  (mod_ways_q),
    .live        (live),
    .marked      (marked),
    .free_vector (free_vector),
    .victim_used (victim_used),
    .allocated   (allocated),
    .blocked     (blocked),
    .victim_way  (victim_way),
    .free_way    (free_way),
    .err_push    (cmp_valid_q && (|cmp_ce_q || |cmp_ue_q)),
    .err_in_ready(err_in_ready)
);
