// Single-port RAM checker

module bnc_sp_ram_chk #(
    parameter  int DEPTH = 256,
    localparam int AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic             clk,
    input logic             en,
    input logic             we,
    input logic [AddrW-1:0] addr
);

  // Access controls are known and in range
  enable_known_a :
  assert property (@(posedge clk) !$isunknown(en));
  access_known_a :
  assert property (@(posedge clk) en |-> !$isunknown({we, addr}));
  address_range_a :
  assert property (@(posedge clk) en |-> {1'b0, addr} < (AddrW + 1)'(DEPTH));

endmodule

bind bnc_sp_ram bnc_sp_ram_chk #(.DEPTH(DEPTH)) u_bnc_sp_ram_chk (.*);
