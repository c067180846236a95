// Single-port RAM wrapper

module bnc_sp_ram #(
    parameter  int DEPTH = 256,
    parameter  int WIDTH = 32,
    localparam int AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

`ifdef SYNTHESIS
  localparam int FlopLimitBits = 4096;
  localparam bit UseMacro = (DEPTH * WIDTH) > FlopLimitBits;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (!UseMacro) begin : g_flops
    logic [WIDTH-1:0] memory_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    // Write or read one word
    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          memory_q[addr] <= wdata;
        end else begin
          rdata_q <= memory_q[addr];
        end
      end
    end

    assign rdata = rdata_q;
  end else begin : g_macros
    // Pick the macro shape: 2048x39 for deep arrays, 256x32 or 256x256 for
    // medium depths, 64x256 for short wide rows.
    localparam int Kind = (DEPTH >= 2048) ? 0 : (DEPTH > 64) ? ((WIDTH <= 128) ? 1 : 2) : 3;
    localparam int MacroDepth = (Kind == 0) ? 2048 : (Kind == 3) ? 64 : 256;
    localparam int MacroWidth = (Kind == 0) ? 39 : (Kind == 1) ? 32 : 256;
    localparam int MacroAddrW = $clog2(MacroDepth);
    localparam int RowTiles = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int ColumnTiles = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int PaddedW = ColumnTiles * MacroWidth;
    localparam int RowW = (RowTiles > 1) ? $clog2(RowTiles) : 1;

    logic [   PaddedW-1:0]              wdata_padded;
    logic [MacroAddrW-1:0]              macro_addr;
    logic [      RowW-1:0]              row;
    logic [      RowW-1:0]              row_q;
    logic [  RowTiles-1:0][PaddedW-1:0] row_rdata;

    // Pad the last column with zeros
    always_comb begin
      wdata_padded = '0;
      wdata_padded[WIDTH-1:0] = wdata;
    end

    // Split the address into tile row and macro word
    if (RowTiles > 1) begin : g_row_split
      assign macro_addr = addr[MacroAddrW-1:0];
      assign row        = RowW'(addr[AddrW-1:MacroAddrW]);
    end else begin : g_row_single
      always_comb begin
        macro_addr = '0;
        macro_addr[AddrW-1:0] = addr;
      end
      assign row = '0;
    end

    // Remember which row answers the read
    always_ff @(posedge clk) begin
      if (en && !we) begin
        row_q <= row;
      end
    end

    for (genvar row_index = 0; row_index < RowTiles; row_index++) begin : g_row
      logic select;

      assign select = en && (row == RowW'(row_index));

      for (genvar column = 0; column < ColumnTiles; column++) begin : g_column
        logic [MacroWidth-1:0] tile_wdata;
        logic [MacroWidth-1:0] tile_rdata;

        assign tile_wdata = wdata_padded[column*MacroWidth+:MacroWidth];
        assign row_rdata[row_index][column*MacroWidth+:MacroWidth] = tile_rdata;

        if (Kind == 0) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Kind == 1) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Kind == 2) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
      end
    end

    // Callers must take rdata only in the cycle after a read, because a
    // macro drives unknown data after any cycle without chip enable
    assign rdata = row_rdata[row_q][WIDTH-1:0];
  end

endmodule
