// Socket link transmit side

module bnc_sla_tx
  import bnc_pkg::*;
  import bnc_sla_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Credits from the receive side, the age of RSP messages now, and the
    // CompAcks owed past their limit
    input sl_credit_t credit_in,
    input sl_credit_t credit_return,
    output sla_age_t rsp_age,
    output logic ack_backlog,

    // Socket completions to acknowledge
    input logic [SL_MSG_SLOTS:0] owe_valid,
    input sl_tag_t [SL_MSG_SLOTS:0] owe_tag,

    // First responses from the request path, messages and error lines apart
    input logic first_valid,
    input sla_first_t first_data,
    output logic first_pop,
    input logic line_valid,
    // An error line carries no address
    /* verilator lint_off UNUSEDSIGNAL */
    input sla_first_t line_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic line_pop,

    // Refused write
    input logic werr_valid,
    input sla_cmp_t werr_data,
    input pa_t werr_addr,
    input sla_age_t werr_age,
    output logic werr_ready,

    // Buffer of a refused write to free
    input logic wdrop_valid,
    input lb_id_t wdrop_id,
    input lb_class_e wdrop_class,
    output logic wdrop_ready,

    // Completions from the trackers, at the heads of their input queues
    input logic [SLA_CMP_HEADS-1:0] head_valid,
    output logic [SLA_CMP_HEADS-1:0] head_ready,
    input sla_cmp_t [SLA_CMP_HEADS-1:0] head_data,
    input sla_age_t [SLA_CMP_HEADS-1:0] head_age,
    input pa_t [SLA_CMP_HEADS-1:0] head_addr,
    input logic [SLA_CMP_HEADS-1:0] head_use_once,
    input logic [SLA_CMP_HEADS-1:0] head_held,
    output logic rrt_sent,
    output sl_tag_t rrt_sent_tag,
    output logic ucm_sent,
    output sl_tag_t ucm_sent_tag,

    // CompAck table
    output logic cat_insert_valid,
    output sl_tag_t cat_insert_tag,
    output line_addr_t cat_insert_line,
    output logic cat_insert_owned,
    output logic cat_insert_use_once,
    input logic cat_full,
    output logic [1:0] cat_start_valid,
    output sl_tag_t [1:0] cat_start_tag,
    output sl_tag_t cat_send_tag,
    input logic cat_send_use_once,
    output line_addr_t cat_snoop_line,
    input logic cat_snoop_held,
    output logic cat_mark_valid,
    output sl_tag_t cat_mark_tag,
    output sl_tag_t [SLA_CAT_PROBES-1:0] cat_probe_tag,
    input logic [SLA_CAT_PROBES-1:0] cat_probe_hit,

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
  localparam int SnoopCountW = $clog2(SLA_SNOOP_DEPTH + 1);
  localparam int Sources = SLA_CMP_HEADS + 1;
  localparam int SourceWrite = SLA_CMP_HEADS;
  localparam int ProbeFirst = SLA_CMP_HEADS + 1;

  // Packer results used ahead of their definition
  logic data_send;
  logic data_pair;
  logic queue_send;
  logic queue_last;
  sla_beat_t beat_head;
  logic beat_valid;
  // The packer sends and clears CompAcks on its own
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SLA_CANDIDATES-1:0] placed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SLA_HT_TAGS-1:0] owed;

  bnc_sla_beat_if beats ();

  // -----------------------------------------------------------------
  // Completion arbitration
  // -----------------------------------------------------------------

  sla_cmp_t [Sources-1:0] offer;
  sla_age_t [Sources-1:0] offer_age;
  line_addr_t [Sources-1:0] offer_line;
  logic [Sources-1:0] offer_use_once;
  logic [Sources-1:0] offer_valid;
  logic [Sources-1:0] offer_room;
  logic [Sources-1:0] request;
  logic [Sources-1:0] blocking;
  logic [Sources-1:0] rival;
  logic [Sources-1:0] oldest;
  logic [Sources-1:0] arb_request;
  logic [Sources-1:0] grant;
  logic [$clog2(Sources)-1:0] grant_index;
  logic accept;
  sla_cmp_t chosen;
  logic data_free;
  logic cmp_in_ready;
  logic job_in_ready;

  // A final data beat that frees its buffer owns the release port
  assign data_free = queue_send && queue_last && beat_head.hdr.job.free;

  always_comb begin
    // Deferred responses wait until their own Defer has left
    for (int head = 0; head < SLA_CMP_HEADS; head++) begin
      offer[head] = head_data[head];
      offer_age[head] = head_age[head];
      offer_line[head] = line_of(head_addr[head]);
      offer_use_once[head] = head_use_once[head];
      offer_valid[head] = head_valid[head] && !head_held[head];
    end
    offer[SourceWrite] = werr_data;
    offer_age[SourceWrite] = werr_age;
    offer_line[SourceWrite] = line_of(werr_addr);
    offer_use_once[SourceWrite] = 1'b0;
    offer_valid[SourceWrite] = werr_valid;
    for (int source = 0; source < Sources; source++) begin
      offer_room[source] = offer[source].data ? job_in_ready : cmp_in_ready;
      cat_probe_tag[source] = offer[source].tag;
    end
    // A completion that the socket acknowledges needs a free table entry,
    // and waits while an earlier completion of its tag is still there
    for (int source = 0; source < Sources; source++) begin
      request[source] = offer_valid[source] && offer_room[source]
          && !(offer[source].ack && (cat_probe_hit[source] || cat_full));
    end
    cat_probe_tag[ProbeFirst] = line_data.tag;
  end

  // Let a Cmp that waits for its own Defer hold back younger Cmps. Its Defer
  // is older than every other RSP message that can pass it, so the wait is
  // short, and the Cmps behind it in its input queue would otherwise be
  // passed by younger ones from the other inputs. Completions with data are
  // not held back, because they do not enter the Cmp queue.
  always_comb begin
    for (int head = 0; head < SLA_CMP_HEADS; head++) begin
      blocking[head] = head_valid[head] && head_held[head] && !head_data[head].data;
    end
    blocking[SourceWrite] = 1'b0;
  end

  assign rival = request | blocking;

  // Keep the oldest requests, so that completions enter the Cmp queue in
  // age order. Ages are compared modulo the counter, as in the packer.
  always_comb begin
    for (int source = 0; source < Sources; source++) begin
      oldest[source] = rival[source];
      for (int other = 0; other < Sources; other++) begin
        sla_age_t gap;
        gap = offer_age[source] - offer_age[other];
        if (other != source && (request[other] || (blocking[other] && !offer[source].data))
            && gap != '0 && !gap[SLA_AGE_W-1])
          oldest[source] = 1'b0;
      end
    end
  end

  // Fall back to every request if ages have wrapped past the compare range,
  // because a wrapped compare can rule out every source
  assign arb_request = (|oldest) ? oldest & request : request;

  bnc_rr_arb #(
      .N(Sources)
  ) u_cmp_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (arb_request),
      .accept     (accept),
      .grant      (grant),
      .grant_index(grant_index)
  );

  assign accept = |arb_request;
  assign chosen = offer[grant_index];
  assign head_ready = accept ? grant[SLA_CMP_HEADS-1:0] : '0;
  assign werr_ready = accept && grant[SourceWrite];

  // Enter the completions of reads in the CompAck table
  assign cat_insert_valid = accept && chosen.ack;
  assign cat_insert_tag = chosen.tag;
  assign cat_insert_line = offer_line[grant_index];
  assign cat_insert_owned = chosen.state == MESI_M;
  assign cat_insert_use_once = offer_use_once[grant_index] || chosen.state == MESI_I;

  // Completions without data wait for a message slot
  logic cmp_valid;
  logic cmp_pop;
  // A Cmp message carries no buffer
  /* verilator lint_off UNUSEDSIGNAL */
  sla_cmp_t cmp_head;
  /* verilator lint_on UNUSEDSIGNAL */
  line_addr_t cmp_head_line;
  sla_age_t cmp_head_age;
  // Pushes wait for ready, so the fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CmpCountW-1:0] cmp_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // A Cmp names the line of its request and keeps its hand-over age
  bnc_fifo #(
      .WIDTH(LINE_ADDR_W + $bits(sla_cmp_t) + SLA_AGE_W),
      .DEPTH(SLA_CMP_DEPTH)
  ) u_cmp_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (accept && !chosen.data),
      .in_ready (cmp_in_ready),
      .in_data  ({offer_line[grant_index], chosen, offer_age[grant_index]}),
      .out_valid(cmp_valid),
      .out_ready(cmp_pop),
      .out_data ({cmp_head_line, cmp_head, cmp_head_age}),
      .count    (cmp_count)
  );

  // Completions with data wait for the data slot
  assign beats.cmp_job_valid = accept && chosen.data;
  assign job_in_ready = beats.cmp_job_ready;
  assign beats.cmp_job = '{
          opcode: SL_DAT_CMP,
          tag: chosen.tag,
          state: chosen.state,
          error: chosen.error,
          poison: chosen.poison,
          word: chosen.word,
          read_pool: chosen.read_pool,
          buffer: chosen.buffer,
          buffer_class: chosen.buffer_class,
          free: chosen.free,
          source: chosen.source
      };

  // -----------------------------------------------------------------
  // Home tracker stream
  // -----------------------------------------------------------------

  logic ht_valid;
  logic ht_pop;
  sla_ht_t ht_head;
  logic answer_valid;
  logic answer_pop;
  sla_ht_t answer_head;

  bnc_sla_stream u_stream (
      .clk              (clk),
      .rst_n            (rst_n),
      .req_valid        (ht_req_valid),
      .req_ready        (ht_req_ready),
      .req_data         (ht_req),
      .answer_valid     (ht_answer_valid),
      .answer_ready     (ht_answer_ready),
      .answer_data      (ht_answer),
      .req_head_valid   (ht_valid),
      .req_head         (ht_head),
      .req_pop          (ht_pop),
      .answer_head_valid(answer_valid),
      .answer_head      (answer_head),
      .answer_pop       (answer_pop)
  );

  // Data of the stream keeps its order in its own job queue
  logic ht_job_push;
  logic ht_job_in_ready;
  logic ht_message;
  logic answer_message;
  logic answer_data_only;
  logic ht_head_owed;

  // Hold a request whose tag still owes the socket a CompAck at the head of
  // the stream, so the check sees a flop and not the tracker's port. The
  // CompAck never waits on the stream, so the request waits only until it
  // has been sent.
  assign ht_head_owed = owed[ht_head.tag[SLA_HT_TAG_W-1:0]];

  // A data answer takes the job queue ahead of a request with data
  assign answer_data_only = answer_valid && answer_head.has_data && ht_job_in_ready;
  assign answer_message = answer_valid && !answer_head.has_data;
  assign ht_message = ht_valid && (!ht_head.has_data || (ht_job_in_ready && !answer_data_only))
      && !ht_head_owed;
  assign ht_pop = placed[SLA_CAND_HT];
  assign answer_pop = placed[SLA_CAND_ANSWER] || answer_data_only;
  assign ht_job_push = answer_data_only || (ht_pop && ht_head.has_data);

  assign beats.ht_job_valid = ht_job_push;
  assign ht_job_in_ready = beats.ht_job_ready;
  assign beats.ht_job = answer_data_only ? '{
          opcode: SL_DAT_SNP,
          tag: answer_head.tag,
          state: answer_head.state,
          error: 1'b0,
          poison: answer_head.poison,
          word: answer_head.word,
          read_pool: 1'b1,
          buffer: answer_head.buffer,
          buffer_class: LB_CLS_HT,
          free: 1'b1,
          source: SLA_SRC_NONE
      } : '{
          opcode: SL_DAT_WR,
          tag: ht_head.tag,
          state: ht_head.state,
          error: 1'b0,
          poison: ht_head.poison,
          word: ht_head.word,
          read_pool: 1'b1,
          buffer: ht_head.buffer,
          buffer_class: LB_CLS_HT,
          free: 1'b0,
          source: SLA_SRC_NONE
      };

  // Snoops from the snoop engine
  logic snoop_valid;
  logic snoop_pop;
  sla_snp_t snoop_head;
  // Pushes wait for ready, so the fill level is not needed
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

  bnc_sla_beat u_beat (
      .clk          (clk),
      .rst_n        (rst_n),
      .beats        (beats),
      .rd_req_valid (rd_req_valid),
      .rd_req_ready (rd_req_ready),
      .rd_req_id    (rd_req_id),
      .rd_req_beat  (rd_req_beat),
      .rd_rsp_valid (rd_rsp_valid),
      .rd_rsp_ready (rd_rsp_ready),
      .rd_rsp_data  (rd_rsp_data),
      .rd_rsp_poison(rd_rsp_poison)
  );

  assign beat_valid = beats.beat_valid;
  assign beat_head = beats.beat_head;
  assign beats.beat_pop = queue_send;

  // -----------------------------------------------------------------
  // First responses
  // -----------------------------------------------------------------

  // Defers and error completions never enter the completion queues. A Defer
  // or an error Cmp takes a message slot, and an error line, queued apart,
  // takes the data slot ahead of the queued lines.
  logic first_acked;
  logic first_line_want;
  logic first_line_last;
  logic [BEAT_IDX_W-1:0] first_beat_q;
  logic queue_open;
  logic queue_ready;
  logic pick_first;
  logic first_send;

  assign first_acked = line_data.kind == SLA_FIRST_ERR_READ;
  assign first_line_last = line_data.kind == SLA_FIRST_ERR_WORD
      || first_beat_q == BEAT_IDX_W'(BEATS_PER_LINE - 1);

  // An error line waits only while its tag still awaits a CompAck
  assign first_line_want = line_valid
      && (first_beat_q != '0 || !(first_acked && cat_probe_hit[ProbeFirst]));

  // Start a queued line only with both beats at hand and credit for both, so
  // that an open line never holds the data slot while it waits for the pool,
  // and a completion that has started never waits for the socket
  assign queue_open = beat_valid && beat_head.hdr.beat != '0;
  assign queue_ready = beat_valid && (beat_head.hdr.beat != '0 || beat_head.hdr.job.word
      || (beats.beat_pair && data_pair));
  assign queue_last = beat_head.hdr.job.word
      || beat_head.hdr.beat == BEAT_IDX_W'(BEATS_PER_LINE - 1);

  // Give an error line the slot unless a queued line is open
  assign pick_first = first_line_want && (first_beat_q != '0 || !queue_open);
  assign first_send = data_send && pick_first;
  assign queue_send = data_send && !pick_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_beat_q <= '0;
    end else if (first_send) begin
      first_beat_q <= first_line_last ? '0 : first_beat_q + 1'b1;
    end
  end

  // Hold the tag of an error line for its CompAck
  assign cat_mark_valid = first_send && first_line_last && first_acked;
  assign cat_mark_tag   = line_data.tag;

  // -----------------------------------------------------------------
  // Flit packer
  // -----------------------------------------------------------------

  sl_msg_t ht_msg;
  sl_msg_t answer_msg;
  sl_msg_t snoop_msg;
  sl_msg_t first_msg;
  sl_msg_t cmp_msg;
  sl_dat_t queue_slot;
  sl_dat_t first_slot;

  assign ht_msg = '{
          valid: 1'b1,
          opcode: ht_head.opcode,
          tag: ht_head.tag,
          addr: ht_head.addr,
          state: ht_head.state,
          info: ht_head.info,
          error: ht_head.error
      };
  assign answer_msg = '{
          valid: 1'b1,
          opcode: answer_head.opcode,
          tag: answer_head.tag,
          addr: answer_head.addr,
          state: answer_head.state,
          info: answer_head.info,
          error: answer_head.error
      };
  assign snoop_msg = '{
          valid: 1'b1,
          opcode: snoop_head.opcode,
          tag: snoop_head.tag,
          addr: snoop_head.addr,
          state: MESI_I,
          info: '0,
          error: 1'b0
      };

  // A Defer, or the error Cmp of a refused request that carries no data
  logic first_defer;
  pa_t  first_addr;

  assign first_defer = first_data.kind == SLA_FIRST_DEFER;
  assign first_addr = first_defer ? first_data.addr : pa_of(line_of(first_data.addr));
  assign first_msg = '{
          valid: 1'b1,
          opcode: first_defer ? SL_DEFER : SL_CMP,
          tag: first_data.tag,
          addr: first_addr,
          state: MESI_I,
          info: '0,
          error: !first_defer
      };
  assign cmp_msg = '{
          valid: 1'b1,
          opcode: SL_CMP,
          tag: cmp_head.tag,
          addr: pa_of(cmp_head_line),
          state: cmp_head.state,
          info: '0,
          error: cmp_head.error
      };
  // Send a shared grant that an Inv has passed as a use-once grant
  logic  queue_cmp;
  mesi_e queue_state;

  assign queue_cmp = beat_head.hdr.job.opcode == SL_DAT_CMP;
  assign cat_send_tag = beat_head.hdr.job.tag;
  assign queue_state = (queue_cmp && cat_send_use_once && beat_head.hdr.job.state == MESI_S) ? MESI_I
      : beat_head.hdr.job.state;

  // Report each completion whose first transfer leaves
  assign cat_start_valid[0] = placed[SLA_CAND_CMP];
  assign cat_start_tag[0] = cmp_head.tag;
  assign cat_start_valid[1] = queue_send && queue_cmp && beat_head.hdr.beat == '0;
  assign cat_start_tag[1] = beat_head.hdr.job.tag;

  assign queue_slot = '{
          valid: 1'b1,
          opcode: beat_head.hdr.job.opcode,
          tag: beat_head.hdr.job.tag,
          beat: beat_head.hdr.beat,
          state: queue_state,
          poison: beat_head.poison,
          error: beat_head.hdr.job.error,
          data: beat_head.data
      };
  assign first_slot = '{
          valid: 1'b1,
          opcode: SL_DAT_CMP,
          tag: line_data.tag,
          beat: first_beat_q,
          state: MESI_I,
          poison: 1'b1,
          error: 1'b1,
          data: '0
      };

  bnc_sla_pack u_pack (
      .clk          (clk),
      .rst_n        (rst_n),
      .credit_in    (credit_in),
      .credit_return(credit_return),
      .owe_valid    (owe_valid),
      .owe_tag      (owe_tag),
      .owed         (owed),
      .ht_want      (ht_message),
      .ht_msg       (ht_msg),
      .answer_want  (answer_message),
      .answer_msg   (answer_msg),
      .snoop_want   (snoop_valid && !cat_snoop_held),
      .snoop_msg    (snoop_msg),
      .first_want   (first_valid),
      .first_msg    (first_msg),
      .first_age    (first_data.age),
      .cmp_want     (cmp_valid),
      .cmp_msg      (cmp_msg),
      .cmp_age      (cmp_head_age),
      .cmp_source   (cmp_head.source),
      .placed       (placed),
      .rsp_age      (rsp_age),
      .ack_backlog  (ack_backlog),
      .beat_valid   (pick_first || queue_ready),
      .beat_slot    (pick_first ? first_slot : queue_slot),
      .beat_last    (pick_first ? first_line_last : queue_last),
      .beat_source  (pick_first ? SLA_SRC_NONE : beat_head.hdr.job.source),
      .data_send    (data_send),
      .data_pair    (data_pair),
      .rrt_sent     (rrt_sent),
      .rrt_sent_tag (rrt_sent_tag),
      .ucm_sent     (ucm_sent),
      .ucm_sent_tag (ucm_sent_tag),
      .sl_tx_valid  (sl_tx_valid),
      .sl_tx_flit   (sl_tx_flit)
  );

  assign snoop_pop = placed[SLA_CAND_SNOOP];
  assign cat_snoop_line = line_of(snoop_head.addr);
  assign first_pop = placed[SLA_CAND_FIRST];
  assign line_pop = first_send && first_line_last;
  assign cmp_pop = placed[SLA_CAND_CMP];

  // Release buffers from flops
  assign wdrop_ready = !data_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_valid <= 1'b0;
    end else begin
      free_valid <= data_free || wdrop_valid;
    end
  end

  always_ff @(posedge clk) begin
    free_class <= data_free ? beat_head.hdr.job.buffer_class : wdrop_class;
    free_id    <= data_free ? beat_head.hdr.job.buffer : wdrop_id;
  end

endmodule
