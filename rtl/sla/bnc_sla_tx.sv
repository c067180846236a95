// Socket link transmit side

module bnc_sla_tx
  import bnc_pkg::*;
  import bnc_sla_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Credits from the receive side
    input sl_credit_t credit_in,
    input sl_credit_t credit_return,

    // Socket completions to acknowledge
    input logic [SL_MSG_SLOTS:0] owe_valid,
    input sl_tag_t [SL_MSG_SLOTS:0] owe_tag,

    // First responses from the request path
    input logic first_valid,
    input sla_first_t first_data,
    output logic first_pop,
    input logic rrt_cmp_held,
    input logic ucm_cmp_held,

    // Refused write
    input logic werr_valid,
    input sla_cmp_t werr_data,
    input pa_t werr_addr,
    output logic werr_ready,

    // Completions from the trackers
    input logic rrt_valid,
    output logic rrt_ready,
    input sla_cmp_t rrt_data,
    input pa_t rrt_addr,
    output logic rrt_sent,
    output sl_tag_t rrt_sent_tag,
    input logic ucm_valid,
    output logic ucm_ready,
    input sla_cmp_t ucm_data,
    input pa_t ucm_addr,
    output logic ucm_sent,
    output sl_tag_t ucm_sent_tag,

    // CompAck table
    output logic cat_insert_valid,
    output sl_tag_t cat_insert_tag,
    output line_addr_t cat_insert_line,
    input logic cat_full,

    // Home tracker requests and snoop answers
    input logic ht_req_valid,
    output logic ht_req_ready,
    input sla_ht_t ht_req,
    input logic ht_answer_valid,
    output logic ht_answer_ready,
    input sla_ht_t ht_answer,

    // Snoop engine snoops
    input logic ise_req_valid,
    output logic ise_req_ready,
    input sla_snp_t ise_req,

    // Pool read port and buffer release
    output logic rd_req_valid,
    input logic rd_req_ready,
    output lb_id_t rd_req_id,
    output logic [BEAT_IDX_W-1:0] rd_req_beat,
    input logic rd_rsp_valid,
    output logic rd_rsp_ready,
    input beat_t rd_rsp_data,
    input logic rd_rsp_poison,
    output logic free_valid,
    output lb_class_e free_class,
    output lb_id_t free_id,

    // Socket link, controller to socket
    output logic sl_tx_valid,
    output sl_flit_t sl_tx_flit
);

  localparam int CmpCountW = $clog2(SLA_CMP_DEPTH + 1);
  localparam int JobCountW = $clog2(SLA_JOB_DEPTH + 1);
  localparam int BeatCountW = $clog2(SLA_BEAT_DEPTH + 1);
  localparam int HtCountW = $clog2(SLA_HT_DEPTH + 1);
  localparam int SnoopCountW = $clog2(SLA_SNOOP_DEPTH + 1);
  localparam int Sources = 4;
  localparam int Candidates = 5;

  // Packer results used ahead of their definition
  logic data_send;
  logic data_last;
  sla_beat_t beat_head;
  logic [Candidates-1:0] placed;

  // -----------------------------------------------------------------
  // Completion arbitration
  // -----------------------------------------------------------------

  sla_cmp_t [Sources-1:0] offer;
  line_addr_t [Sources-1:0] offer_line;
  logic [Sources-1:0] offer_valid;
  logic [Sources-1:0] offer_room;
  logic [Sources-1:0] request;
  logic [Sources-1:0] grant;
  logic [1:0] grant_index;
  logic accept;
  sla_cmp_t chosen;
  logic data_free;
  logic first_error;
  logic cmp_in_ready;
  logic job_in_ready;

  // A final data beat that frees its buffer owns the release port
  assign data_free   = data_send && data_last && beat_head.hdr.job.free;
  assign first_error = first_valid && first_data.kind != SLA_FIRST_DEFER;

  always_comb begin
    offer[0] = rrt_data;
    offer[1] = ucm_data;
    offer[2] = '{
        tag: first_data.tag,
        state: MESI_I,
        error: 1'b1,
        data: first_data.kind == SLA_FIRST_ERR_READ,
        read_pool: 1'b0,
        poison: 1'b1,
        buffer: '0,
        buffer_class: LB_CLS_RRT,
        free: 1'b0,
        source: SLA_SRC_NONE
    };
    offer[3] = werr_data;
    offer_line[0] = line_of(rrt_addr);
    offer_line[1] = line_of(ucm_addr);
    offer_line[2] = line_of(first_data.addr);
    offer_line[3] = line_of(werr_addr);

    // Deferred responses wait until their own Defer has left
    offer_valid[0] = rrt_valid && !rrt_cmp_held;
    offer_valid[1] = ucm_valid && !ucm_cmp_held;
    offer_valid[2] = first_error;
    offer_valid[3] = werr_valid && !data_free;
    for (int source = 0; source < Sources; source++) begin
      offer_room[source] = offer[source].data ? job_in_ready : cmp_in_ready;
    end
    request = offer_valid & offer_room & {Sources{!cat_full}};
  end

  bnc_rr_arb #(
      .N(Sources)
  ) u_cmp_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .accept     (accept),
      .grant      (grant),
      .grant_index(grant_index)
  );

  assign accept = |request;
  assign chosen = offer[grant_index];
  assign rrt_ready = accept && grant[0];
  assign ucm_ready = accept && grant[1];
  assign werr_ready = accept && grant[3];

  // Enter every completion in the CompAck table
  assign cat_insert_valid = accept;
  assign cat_insert_tag = chosen.tag;
  assign cat_insert_line = offer_line[grant_index];

  // Completions without data wait for a message slot
  logic cmp_valid;
  logic cmp_pop;
  // A Cmp message carries no buffer
  /* verilator lint_off UNUSEDSIGNAL */
  sla_cmp_t cmp_head;
  /* verilator lint_on UNUSEDSIGNAL */
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CmpCountW-1:0] cmp_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bnc_fifo #(
      .WIDTH($bits(sla_cmp_t)),
      .DEPTH(SLA_CMP_DEPTH)
  ) u_cmp_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (accept && !chosen.data),
      .in_ready (cmp_in_ready),
      .in_data  (chosen),
      .out_valid(cmp_valid),
      .out_ready(cmp_pop),
      .out_data (cmp_head),
      .count    (cmp_count)
  );

  // Completions with data wait for the data slot
  sla_job_t cmp_job;
  logic cmp_job_valid;
  logic cmp_job_pop;
  sla_job_t cmp_job_head;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [JobCountW-1:0] cmp_job_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cmp_job = '{
          opcode: SL_DAT_CMP,
          tag: chosen.tag,
          state: chosen.state,
          error: chosen.error,
          poison: chosen.poison,
          read_pool: chosen.read_pool,
          buffer: chosen.buffer,
          buffer_class: chosen.buffer_class,
          free: chosen.free,
          source: chosen.source
      };

  bnc_fifo #(
      .WIDTH($bits(sla_job_t)),
      .DEPTH(SLA_JOB_DEPTH)
  ) u_cmp_job_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (accept && chosen.data),
      .in_ready (job_in_ready),
      .in_data  (cmp_job),
      .out_valid(cmp_job_valid),
      .out_ready(cmp_job_pop),
      .out_data (cmp_job_head),
      .count    (cmp_job_count)
  );

  // -----------------------------------------------------------------
  // Home tracker stream
  // -----------------------------------------------------------------

  logic [SLA_HT_TAGS-1:0] owed_q;
  logic [1:0] ht_grant;
  // The one-hot grant is used instead
  /* verilator lint_off UNUSEDSIGNAL */
  logic [0:0] ht_grant_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ht_in_ready;
  logic ht_push;
  logic ht_req_ok;
  logic ht_valid;
  logic ht_pop;
  sla_ht_t ht_head;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HtCountW-1:0] ht_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Hold a request whose tag still owes the socket a CompAck
  assign ht_req_ok = ht_req_valid && !owed_q[ht_req.tag[SLA_HT_TAG_W-1:0]];

  bnc_rr_arb #(
      .N(2)
  ) u_ht_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    ({ht_answer_valid, ht_req_ok}),
      .accept     (ht_push),
      .grant      (ht_grant),
      .grant_index(ht_grant_index)
  );

  assign ht_push = ht_in_ready && (ht_req_ok || ht_answer_valid);
  assign ht_req_ready = ht_in_ready && ht_grant[0];
  assign ht_answer_ready = ht_in_ready && ht_grant[1];

  bnc_fifo #(
      .WIDTH($bits(sla_ht_t)),
      .DEPTH(SLA_HT_DEPTH)
  ) u_ht_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ht_push),
      .in_ready (ht_in_ready),
      .in_data  (ht_grant[1] ? ht_answer : ht_req),
      .out_valid(ht_valid),
      .out_ready(ht_pop),
      .out_data (ht_head),
      .count    (ht_count)
  );

  // Data of the stream keeps stream order in its own job queue
  sla_job_t ht_job;
  logic ht_job_push;
  logic ht_job_in_ready;
  logic ht_job_valid;
  logic ht_job_pop;
  sla_job_t ht_job_head;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [JobCountW-1:0] ht_job_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ht_message;
  logic ht_data_only;

  assign ht_message = ht_valid && !(ht_head.answer && ht_head.has_data)
      && (!ht_head.has_data || ht_job_in_ready);
  assign ht_data_only = ht_valid && ht_head.answer && ht_head.has_data;
  assign ht_pop = placed[0] || (ht_data_only && ht_job_in_ready);
  assign ht_job_push = ht_pop && ht_head.has_data;

  assign ht_job = '{
          opcode: ht_head.answer ? SL_DAT_SNP : SL_DAT_WR,
          tag: ht_head.tag,
          state: ht_head.state,
          error: 1'b0,
          poison: ht_head.poison,
          read_pool: 1'b1,
          buffer: ht_head.buffer,
          buffer_class: LB_CLS_HT,
          free: ht_head.answer,
          source: SLA_SRC_NONE
      };

  bnc_fifo #(
      .WIDTH($bits(sla_job_t)),
      .DEPTH(SLA_JOB_DEPTH)
  ) u_ht_job_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ht_job_push),
      .in_ready (ht_job_in_ready),
      .in_data  (ht_job),
      .out_valid(ht_job_valid),
      .out_ready(ht_job_pop),
      .out_data (ht_job_head),
      .count    (ht_job_count)
  );

  // Snoops from the snoop engine
  logic snoop_valid;
  logic snoop_pop;
  sla_snp_t snoop_head;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SnoopCountW-1:0] snoop_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bnc_fifo #(
      .WIDTH($bits(sla_snp_t)),
      .DEPTH(SLA_SNOOP_DEPTH)
  ) u_snoop_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ise_req_valid),
      .in_ready (ise_req_ready),
      .in_data  (ise_req),
      .out_valid(snoop_valid),
      .out_ready(snoop_pop),
      .out_data (snoop_head),
      .count    (snoop_count)
  );

  // -----------------------------------------------------------------
  // Data engine
  // -----------------------------------------------------------------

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
  logic [BeatCountW-1:0] pending_count;
  logic beat_valid;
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
  assign job_finish = issue && job_beat_q == BEAT_IDX_W'(BEATS_PER_LINE - 1);
  assign job_load = !job_valid_q || job_finish;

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
      .out_valid(beat_valid),
      .out_ready(data_send),
      .out_data (beat_head),
      .count    (beat_count)
  );

  // -----------------------------------------------------------------
  // Socket credits
  // -----------------------------------------------------------------

  sla_credit_count_t credit_req_q;
  sla_credit_count_t credit_snp_q;
  sla_credit_count_t credit_rsp_q;
  sla_credit_count_t credit_dat_q;
  sla_credit_count_t used_req;
  sla_credit_count_t used_snp;
  sla_credit_count_t used_rsp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_req_q <= '0;
      credit_snp_q <= '0;
      credit_rsp_q <= '0;
      credit_dat_q <= '0;
    end else begin
      credit_req_q <= credit_req_q + SLA_CREDIT_W'(credit_in.req) - used_req;
      credit_snp_q <= credit_snp_q + SLA_CREDIT_W'(credit_in.snp) - used_snp;
      credit_rsp_q <= credit_rsp_q + SLA_CREDIT_W'(credit_in.rsp) - used_rsp;
      credit_dat_q <= credit_dat_q + SLA_CREDIT_W'(credit_in.dat) - SLA_CREDIT_W'(data_send);
    end
  end

  // -----------------------------------------------------------------
  // Flit packer
  // -----------------------------------------------------------------

  logic owed_found;
  logic [SLA_HT_TAGS-1:0] owed_onehot;
  logic [SLA_HT_TAG_W-1:0] owed_index;
  logic swap_q;
  sl_msg_t [Candidates-1:0] candidate;
  logic [Candidates-1:0] wanted;
  sl_chan_e [Candidates-1:0] channel;
  sl_msg_t [SL_MSG_SLOTS-1:0] slot;
  sl_dat_t data_slot;
  logic cmp_blocked;
  logic [Candidates-1:0][2:0] order;

  bnc_ffs #(
      .N(SLA_HT_TAGS)
  ) u_owed (
      .request(owed_q),
      .found  (owed_found),
      .onehot (owed_onehot),
      .index  (owed_index)
  );

  // Send one beat when the socket has data credit
  assign data_send = beat_valid && credit_dat_q != '0;
  assign data_last = beat_head.hdr.beat == BEAT_IDX_W'(BEATS_PER_LINE - 1);

  always_comb begin
    data_slot = '{
        valid: data_send,
        opcode: beat_head.hdr.job.opcode,
        tag: beat_head.hdr.job.tag,
        beat: beat_head.hdr.beat,
        state: beat_head.hdr.job.state,
        poison: beat_head.poison,
        error: beat_head.hdr.job.error,
        data: beat_head.data
    };
    if (!data_send) begin
      data_slot = '0;
    end
  end

  // The sent pulse of one source carries one tag a cycle
  assign cmp_blocked = data_send && data_last && beat_head.hdr.job.source != SLA_SRC_NONE
      && beat_head.hdr.job.source == cmp_head.source;

  // Candidates, one message each: stream, snoop, Defer, Cmp, CompAck
  always_comb begin
    candidate = '0;
    candidate[0] = '{
        valid: 1'b1,
        opcode: ht_head.opcode,
        tag: ht_head.tag,
        addr: ht_head.addr,
        state: ht_head.state,
        info: '0,
        error: 1'b0
    };
    candidate[1] = '{
        valid: 1'b1,
        opcode: snoop_head.opcode,
        tag: snoop_head.tag,
        addr: snoop_head.addr,
        state: MESI_I,
        info: '0,
        error: 1'b0
    };
    candidate[2] = '{
        valid: 1'b1,
        opcode: SL_DEFER,
        tag: first_data.tag,
        addr: first_data.addr,
        state: MESI_I,
        info: '0,
        error: 1'b0
    };
    candidate[3] = '{
        valid: 1'b1,
        opcode: SL_CMP,
        tag: cmp_head.tag,
        addr: '0,
        state: cmp_head.state,
        info: '0,
        error: cmp_head.error
    };
    candidate[4] = '{
        valid: 1'b1,
        opcode: SL_COMP_ACK,
        tag: sl_tag_t'(owed_index),
        addr: '0,
        state: MESI_I,
        info: '0,
        error: 1'b0
    };
    wanted[0] = ht_message;
    wanted[1] = snoop_valid;
    wanted[2] = first_valid && first_data.kind == SLA_FIRST_DEFER;
    wanted[3] = cmp_valid && !cmp_blocked;
    wanted[4] = owed_found;
    for (int index = 0; index < Candidates; index++) begin
      channel[index] = sl_chan_of(candidate[index].opcode);
    end
  end

  // Alternate Cmp and CompAck so that neither starves the other
  always_comb begin
    order[0] = 3'd0;
    order[1] = 3'd1;
    order[2] = 3'd2;
    order[3] = swap_q ? 3'd4 : 3'd3;
    order[4] = swap_q ? 3'd3 : 3'd4;
  end

  // Fill the slots in candidate order within the socket's credits
  always_comb begin
    logic [2:0] slots_used;
    sla_credit_count_t rsp_used;
    slot = '0;
    placed = '0;
    slots_used = '0;
    rsp_used = '0;
    used_req = '0;
    used_snp = '0;
    for (int rank = 0; rank < Candidates; rank++) begin
      logic fits;
      int   index;
      index = int'(order[rank]);
      case (channel[index])
        SL_CH_REQ: fits = credit_req_q != '0;
        SL_CH_SNP: fits = credit_snp_q != '0;
        default:   fits = rsp_used < credit_rsp_q;
      endcase
      if (wanted[index] && fits && slots_used < 3'(SL_MSG_SLOTS)) begin
        slot[slots_used[1:0]] = candidate[index];
        placed[index] = 1'b1;
        slots_used = slots_used + 1'b1;
        case (channel[index])
          SL_CH_REQ: used_req = used_req + 1'b1;
          SL_CH_SNP: used_snp = used_snp + 1'b1;
          default:   rsp_used = rsp_used + 1'b1;
        endcase
      end
    end
    used_rsp = rsp_used;
  end

  assign snoop_pop = placed[1];
  assign first_pop = placed[2] || (accept && grant[2]);
  assign cmp_pop   = placed[3];

  // Track CompAcks owed to the socket
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q <= '0;
      swap_q <= 1'b0;
    end else begin
      logic [SLA_HT_TAGS-1:0] next;
      next = owed_q & ~({SLA_HT_TAGS{placed[4]}} & owed_onehot);
      for (int port = 0; port <= SL_MSG_SLOTS; port++) begin
        if (owe_valid[port]) begin
          next[owe_tag[port][SLA_HT_TAG_W-1:0]] = 1'b1;
        end
      end
      owed_q <= next;
      swap_q <= !swap_q;
    end
  end

  // Release buffers
  assign free_valid = data_free || (werr_valid && werr_ready);
  assign free_class = data_free ? beat_head.hdr.job.buffer_class : werr_data.buffer_class;
  assign free_id = data_free ? beat_head.hdr.job.buffer : werr_data.buffer;

  // Output flop, with the sent pulses of the completions in it
  sl_flit_t flit_next;
  logic sent_rrt_next;
  logic sent_ucm_next;
  sl_tag_t sent_rrt_tag_next;
  sl_tag_t sent_ucm_tag_next;
  logic tx_valid_q;
  sl_flit_t tx_flit_q;
  logic rrt_sent_q;
  logic ucm_sent_q;
  sl_tag_t rrt_sent_tag_q;
  sl_tag_t ucm_sent_tag_q;

  always_comb begin
    flit_next = '{msg: slot, dat: data_slot, credit: credit_return};
    sent_rrt_next = 1'b0;
    sent_ucm_next = 1'b0;
    sent_rrt_tag_next = beat_head.hdr.job.tag;
    sent_ucm_tag_next = beat_head.hdr.job.tag;
    if (data_send && data_last) begin
      sent_rrt_next = beat_head.hdr.job.source == SLA_SRC_RRT;
      sent_ucm_next = beat_head.hdr.job.source == SLA_SRC_UCM;
    end
    if (placed[3]) begin
      if (cmp_head.source == SLA_SRC_RRT) begin
        sent_rrt_next = 1'b1;
        sent_rrt_tag_next = cmp_head.tag;
      end
      if (cmp_head.source == SLA_SRC_UCM) begin
        sent_ucm_next = 1'b1;
        sent_ucm_tag_next = cmp_head.tag;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_valid_q <= 1'b0;
      tx_flit_q  <= '0;
      rrt_sent_q <= 1'b0;
      ucm_sent_q <= 1'b0;
    end else begin
      tx_valid_q <= (|placed) || data_send || (credit_return != '0);
      tx_flit_q  <= flit_next;
      rrt_sent_q <= sent_rrt_next;
      ucm_sent_q <= sent_ucm_next;
    end
  end

  always_ff @(posedge clk) begin
    rrt_sent_tag_q <= sent_rrt_tag_next;
    ucm_sent_tag_q <= sent_ucm_tag_next;
  end

  assign sl_tx_valid = tx_valid_q;
  assign sl_tx_flit = tx_flit_q;
  assign rrt_sent = rrt_sent_q;
  assign rrt_sent_tag = rrt_sent_tag_q;
  assign ucm_sent = ucm_sent_q;
  assign ucm_sent_tag = ucm_sent_tag_q;

endmodule
