// Link agent data engine

module bnc_sla_beat
  import bnc_pkg::*;
  import bnc_sla_pkg::*;
(
    input logic clk,
    input logic rst_n,

    bnc_sla_beat_if.engine beats,

    // Pool read port
    output logic rd_req_valid,
    input logic rd_req_ready,
    output lb_id_t rd_req_id,
    output logic [BEAT_IDX_W-1:0] rd_req_beat,
    input logic rd_rsp_valid,
    output logic rd_rsp_ready,
    input beat_t rd_rsp_data,
    input logic rd_rsp_poison
);

  localparam int JobCountW = $clog2(SLA_JOB_DEPTH + 1);
  localparam int BeatCountW = $clog2(SLA_BEAT_DEPTH + 1);

  // Queue completion lines and stream data apart, each in its own order
  logic cmp_job_valid;
  logic cmp_job_pop;
  sla_job_t cmp_job_head;
  logic ht_job_valid;
  logic ht_job_pop;
  sla_job_t ht_job_head;
  // Pushes wait for ready, so the fill levels are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [JobCountW-1:0] cmp_job_count;
  logic [JobCountW-1:0] ht_job_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bnc_fifo #(
      .WIDTH($bits(sla_job_t)),
      .DEPTH(SLA_JOB_DEPTH)
  ) u_cmp_job_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beats.cmp_job_valid),
      .in_ready (beats.cmp_job_ready),
      .in_data  (beats.cmp_job),
      .out_valid(cmp_job_valid),
      .out_ready(cmp_job_pop),
      .out_data (cmp_job_head),
      .count    (cmp_job_count)
  );

  bnc_fifo #(
      .WIDTH($bits(sla_job_t)),
      .DEPTH(SLA_JOB_DEPTH)
  ) u_ht_job_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beats.ht_job_valid),
      .in_ready (beats.ht_job_ready),
      .in_data  (beats.ht_job),
      .out_valid(ht_job_valid),
      .out_ready(ht_job_pop),
      .out_data (ht_job_head),
      .count    (ht_job_count)
  );

  logic job_valid_q;
  sla_job_t job_q;
  logic [BEAT_IDX_W-1:0] job_beat_q;
  logic [1:0] job_grant;
  // The one-hot grant is used instead
  /* verilator lint_off UNUSEDSIGNAL */
  logic [0:0] job_grant_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic job_load;
  logic job_finish;
  logic issue;
  logic issue_room;
  logic pending_valid;
  logic pending_pop;
  sla_beat_hdr_t pending_head;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic pending_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic job_last;
  logic [BeatCountW-1:0] pending_count;
  logic beat_push;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic beat_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  sla_beat_t beat_in;
  logic [BeatCountW-1:0] beat_count;
  sla_beat_hdr_t issue_hdr;

  assign issue_hdr = '{job: job_q, beat: job_beat_q};

  // Keep reads in flight and beats waiting within the beat queue
  assign issue_room = (pending_count + beat_count) < BeatCountW'(SLA_BEAT_DEPTH);
  assign rd_req_valid = job_valid_q && job_q.read_pool && issue_room;
  assign rd_req_id = job_q.buffer;
  assign rd_req_beat = job_beat_q;
  assign issue = job_valid_q && issue_room && (!job_q.read_pool || rd_req_ready);
  assign job_last = job_q.word || job_beat_q == BEAT_IDX_W'(BEATS_PER_LINE - 1);
  assign job_finish = issue && job_last;
  assign job_load = !job_valid_q || job_finish;

  // Take the next line from either queue
  bnc_rr_arb #(
      .N(2)
  ) u_job_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    ({ht_job_valid, cmp_job_valid}),
      .accept     (job_load && (cmp_job_valid || ht_job_valid)),
      .grant      (job_grant),
      .grant_index(job_grant_index)
  );

  assign cmp_job_pop = job_load && job_grant[0];
  assign ht_job_pop  = job_load && job_grant[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
      job_beat_q  <= '0;
    end else begin
      if (job_load) begin
        job_valid_q <= cmp_job_valid || ht_job_valid;
        job_beat_q  <= '0;
      end else if (issue) begin
        job_beat_q <= job_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_load) begin
      job_q <= job_grant[1] ? ht_job_head : cmp_job_head;
    end
  end

  // Track pool reads in flight
  bnc_fifo #(
      .WIDTH($bits(sla_beat_hdr_t)),
      .DEPTH(SLA_BEAT_DEPTH)
  ) u_pending_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (pending_in_ready),
      .in_data  (issue_hdr),
      .out_valid(pending_valid),
      .out_ready(pending_pop),
      .out_data (pending_head),
      .count    (pending_count)
  );

  // Pair each beat with its pool data, or with no data for an error line
  assign rd_rsp_ready = pending_valid && pending_head.job.read_pool;
  assign beat_push = pending_valid && (!pending_head.job.read_pool || rd_rsp_valid);
  assign pending_pop = beat_push;
  assign beat_in = '{
          hdr: pending_head,
          data: pending_head.job.read_pool ? rd_rsp_data : '0,
          poison: pending_head.job.poison || (pending_head.job.read_pool && rd_rsp_poison)
      };

  bnc_fifo #(
      .WIDTH($bits(sla_beat_t)),
      .DEPTH(SLA_BEAT_DEPTH)
  ) u_beat_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_push),
      .in_ready (beat_in_ready),
      .in_data  (beat_in),
      .out_valid(beats.beat_valid),
      .out_ready(beats.beat_pop),
      .out_data (beats.beat_head),
      .count    (beat_count)
  );

  assign beats.beat_pair = beat_count > BeatCountW'(1);

endmodule
