// Single-port RAM wrapper

module bnc_sp_ram #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    parameter bit REGISTER_CONTROL = 1'b0,
    parameter int MACROS_PER_CONTROL = 6,
    localparam int AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    // Read only with REGISTER_CONTROL
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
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

  // With REGISTER_CONTROL the caller presents en, we and addr one cycle
  // ahead of the access and wdata in the access cycle. The controls are
  // registered here, so the macro pins are driven straight from flops.
  logic             access_en;
  logic             access_we;
  // The macro tiles read only the tile row bits of the access address
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AddrW-1:0] access_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  if (REGISTER_CONTROL) begin : g_control_q
    logic             en_q;
    logic             we_q;
    logic [AddrW-1:0] addr_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        en_q <= 1'b0;
        we_q <= 1'b0;
      end else begin
        en_q <= en;
        we_q <= we;
      end
    end

    always_ff @(posedge clk) begin
      addr_q <= addr;
    end

    assign access_en   = en_q;
    assign access_we   = we_q;
    assign access_addr = addr_q;
  end else begin : g_control
    assign access_en   = en;
    assign access_we   = we;
    assign access_addr = addr;
  end

  if (!UseMacro) begin : g_flops
    logic [WIDTH-1:0] memory_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    // Write or read one word
    always_ff @(posedge clk) begin
      if (access_en) begin
        if (access_we) begin
          memory_q[access_addr] <= wdata;
        end else begin
          rdata_q <= memory_q[access_addr];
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
    localparam int GroupSize = REGISTER_CONTROL ? MACROS_PER_CONTROL : ColumnTiles;
    localparam int Groups = (ColumnTiles + GroupSize - 1) / GroupSize;

    logic [   PaddedW-1:0]              wdata_padded;
    logic [MacroAddrW-1:0]              macro_addr;
    logic [      RowW-1:0]              row;
    logic [      RowW-1:0]              access_row;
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
      assign access_row = RowW'(access_addr[AddrW-1:MacroAddrW]);
    end else begin : g_row_single
      always_comb begin
        macro_addr = '0;
        macro_addr[AddrW-1:0] = addr;
      end
      assign row        = '0;
      assign access_row = '0;
    end

    // Remember which row answers the read
    always_ff @(posedge clk) begin
      if (access_en && !access_we) begin
        row_q <= access_row;
      end
    end

    // Drive each group of macros from its own copy of the controls
    logic [RowTiles-1:0][    Groups-1:0] group_select;
    logic [  Groups-1:0]                 group_we;
    logic [  Groups-1:0][MacroAddrW-1:0] group_addr;

    for (genvar group = 0; group < Groups; group++) begin : g_group
      if (REGISTER_CONTROL) begin : g_copy_q
        // Keep every copy, because merging them would put all the macros
        // back on one net. The synthesis script keeps each flop that drives
        // a wire marked keep.
        (* keep *)logic [  RowTiles-1:0] select_q;
        (* keep *)logic                  we_q;
        (* keep *)logic [MacroAddrW-1:0] addr_q;

        always_ff @(posedge clk) begin
          if (!rst_n) begin
            select_q <= '0;
            we_q     <= 1'b0;
          end else begin
            for (int row_index = 0; row_index < RowTiles; row_index++) begin
              select_q[row_index] <= en && (row == RowW'(row_index));
            end
            we_q <= we;
          end
        end

        always_ff @(posedge clk) begin
          addr_q <= macro_addr;
        end

        for (genvar row_index = 0; row_index < RowTiles; row_index++) begin : g_select
          assign group_select[row_index][group] = select_q[row_index];
        end
        assign group_we[group]   = we_q;
        assign group_addr[group] = addr_q;
      end else begin : g_copy
        for (genvar row_index = 0; row_index < RowTiles; row_index++) begin : g_select
          assign group_select[row_index][group] = en && (row == RowW'(row_index));
        end
        assign group_we[group]   = we;
        assign group_addr[group] = macro_addr;
      end
    end

    for (genvar row_index = 0; row_index < RowTiles; row_index++) begin : g_row
      for (genvar column = 0; column < ColumnTiles; column++) begin : g_column
        localparam int Group = column / GroupSize;

        logic [MacroWidth-1:0] tile_wdata;
        logic [MacroWidth-1:0] tile_rdata;

        assign tile_wdata = wdata_padded[column*MacroWidth+:MacroWidth];
        assign row_rdata[row_index][column*MacroWidth+:MacroWidth] = tile_rdata;

        if (Kind == 0) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (group_select[row_index][Group]),
              .we_in  (group_we[Group]),
              .addr_in(group_addr[Group]),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Kind == 1) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (group_select[row_index][Group]),
              .we_in  (group_we[Group]),
              .addr_in(group_addr[Group]),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Kind == 2) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (group_select[row_index][Group]),
              .we_in  (group_we[Group]),
              .addr_in(group_addr[Group]),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (group_select[row_index][Group]),
              .we_in  (group_we[Group]),
              .addr_in(group_addr[Group]),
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
