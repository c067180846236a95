// Fabric receiver beat staging

module bnc_fpl_rx_stage
  import bnc_pkg::*;
#(
    parameter int STAGE_DEPTH = 64,
    parameter int OUT_DEPTH = 4,
    parameter int ID_DEPTH = 32,
    parameter int TICKET_W = 6
) (
    input logic clk,
    input logic rst_n,

    bnc_fpl_beat_if.stage beat_bus,

    // Pool writes
    output logic                    wr_valid,
    input  logic                    wr_ready,
    output lb_id_t                  wr_id,
    output logic   [BEAT_IDX_W-1:0] wr_beat,
    output beat_t                   wr_data,
    output logic                    wr_poison
);

  typedef logic [TICKET_W-1:0] ticket_t;

  typedef struct packed {
    logic [BEAT_IDX_W-1:0] beat;
    logic                  poison;
    beat_t                 data;
  } beat_entry_t;

  typedef struct packed {
    vnet_e  vnet;
    lb_id_t id;
  } id_entry_t;

  // A beat goes straight to the output queue while nothing waits ahead of it.
  // Otherwise it is written into two single-port banks, even and odd entries,
  // which hold every beat the credits allow. The write of an arriving beat
  // has the bank, and a read that meets it waits one cycle.
  localparam int StagePtrW = $clog2(STAGE_DEPTH) + 1;
  localparam int StageAddrW = $clog2(STAGE_DEPTH) - 1;
  localparam int OutCountW = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    logic [BEAT_IDX_W-1:0] beat;
    logic                  poison;
  } meta_t;

  logic                        beat_push;
  beat_entry_t                 beat_in;
  logic        [StagePtrW-1:0] stage_wptr_q;
  logic        [StagePtrW-1:0] stage_rptr_q;
  logic                        stage_empty;
  logic                        stage_direct;
  logic                        stage_write;
  logic                        stage_read;
  logic                        stage_read_q;
  logic                        stage_bank_q;
  meta_t                       stage_meta_q [STAGE_DEPTH];
  meta_t                       read_meta_q;
  beat_t       [          1:0] bank_rdata;
  logic        [OutCountW-1:0] out_count;
  logic                        out_room;
  logic                        out_push;
  beat_entry_t                 out_in;

  assign beat_push = beat_bus.beat_valid;
  assign beat_in = '{
          beat: beat_bus.beat_index,
          poison: beat_bus.beat_poison,
          data: beat_bus.beat_data
      };

  assign stage_empty = stage_wptr_q == stage_rptr_q;
  assign out_room = (out_count + OutCountW'(stage_read_q)) < OutCountW'(OUT_DEPTH);
  assign stage_direct = beat_push && stage_empty && !stage_read_q && out_room;
  assign stage_write = beat_push && !stage_direct;
  assign stage_read = !stage_empty && out_room &&
                      !(stage_write && (stage_wptr_q[0] == stage_rptr_q[0]));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_wptr_q <= '0;
      stage_rptr_q <= '0;
      stage_read_q <= 1'b0;
      stage_bank_q <= 1'b0;
    end else begin
      stage_wptr_q <= stage_wptr_q + StagePtrW'(stage_write);
      stage_rptr_q <= stage_rptr_q + StagePtrW'(stage_read);
      stage_read_q <= stage_read;
      if (stage_read) begin
        stage_bank_q <= stage_rptr_q[0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_write) begin
      stage_meta_q[stage_wptr_q[StagePtrW-2:0]] <= '{beat: beat_in.beat, poison: beat_in.poison};
    end
    if (stage_read) begin
      read_meta_q <= stage_meta_q[stage_rptr_q[StagePtrW-2:0]];
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_stage_bank
    logic                  bank_write;
    logic                  bank_read;
    logic [StageAddrW-1:0] bank_addr;

    assign bank_write = stage_write && (stage_wptr_q[0] == 1'(b));
    assign bank_read  = stage_read && (stage_rptr_q[0] == 1'(b));
    assign bank_addr  = bank_write ? stage_wptr_q[StagePtrW-2:1] : stage_rptr_q[StagePtrW-2:1];

    bnc_sp_ram #(
        .DEPTH(STAGE_DEPTH / 2),
        .WIDTH(BEAT_W)
    ) u_bank (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (bank_write || bank_read),
        .we   (bank_write),
        .addr (bank_addr),
        .wdata(beat_in.data),
        .rdata(bank_rdata[b])
    );
  end

  assign out_push = stage_direct || stage_read_q;
  assign out_in = stage_read_q ?
      '{beat: read_meta_q.beat, poison: read_meta_q.poison, data: bank_rdata[stage_bank_q]}
      : beat_in;

  // Hold beats and buffer IDs until the pool takes them
  // The staging counts keep these queues from overflowing, and bnc_fpl_chk
  // asserts it, so their ready outputs are not used
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                 out_ready;
  logic                                 id_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 beat_valid;
  beat_entry_t                          beat_head;
  logic                                 beat_pop;
  logic                                 id_push;
  id_entry_t                            id_in;
  logic                                 id_valid;
  id_entry_t                            id_head;
  logic                                 id_pop;
  ticket_t     [         FAB_VNETS-1:0] written_q;
  logic        [$clog2(ID_DEPTH+1)-1:0] unused_id_count;

  assign id_push = beat_bus.id_valid;
  assign id_in   = '{vnet: beat_bus.id_vnet, id: beat_bus.id_buffer};

  bnc_fifo #(
      .WIDTH($bits(beat_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (out_ready),
      .in_data  (out_in),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .out_data (beat_head),
      .count    (out_count)
  );

  bnc_fifo #(
      .WIDTH($bits(id_entry_t)),
      .DEPTH(ID_DEPTH)
  ) u_ids (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (id_push),
      .in_ready (id_ready),
      .in_data  (id_in),
      .out_valid(id_valid),
      .out_ready(id_pop),
      .out_data (id_head),
      .count    (unused_id_count)
  );

  assign wr_valid  = beat_valid && id_valid;
  assign beat_pop  = wr_valid && wr_ready;
  assign id_pop    = beat_pop && (beat_head.beat == BEAT_IDX_W'(1));
  assign wr_id     = id_head.id;
  assign wr_beat   = beat_head.beat;
  assign wr_data   = beat_head.data;
  assign wr_poison = beat_head.poison;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (id_pop) begin
      written_q[id_head.vnet] <= written_q[id_head.vnet] + ticket_t'(1);
    end
  end

  assign beat_bus.written = written_q;

endmodule
