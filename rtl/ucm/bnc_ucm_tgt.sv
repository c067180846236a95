// Uncached target

module bnc_ucm_tgt
  import bnc_pkg::*;
  import bnc_ucm_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input node_t node_id,

    bnc_pkt_if.dst fab_req,
    bnc_pkt_if.src fab_rsp,
    bnc_amap_if.client amap,
    bnc_uc_sock_if.initiator sock,

    // Read buffers, and write data given back to the pool
    output logic   reserve_valid,
    input  logic   reserve_busy,
    input  logic   reserve_grant,
    output logic   alloc_valid,
    input  logic   alloc_grant,
    input  lb_id_t alloc_id,
    output logic   free_valid,
    input  logic   free_ready,
    output lb_id_t free_id,

    // Decode reports
    output logic err_valid,
    input logic err_ready,
    output pa_t err_addr,
    output logic [APB_DATA_W-1:0] err_detail
);

  localparam int unsigned Entries = UCM_TARGET_ENTRIES;
  localparam int unsigned IndexW = UCM_TARGET_IDX_W;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);

  // -----------------------------------------------------------------
  // Map check
  // -----------------------------------------------------------------

  logic in_valid_q;
  logic s1_valid_q;
  logic s2_valid_q;
  ucm_target_req_t in_q;
  ucm_target_req_t s1_q;
  ucm_target_req_t s2_q;
  logic [QueueCountW-1:0] queue_count;
  logic take;
  // A request carries no home entry, ack count or stale flag
  /* verilator lint_off UNUSEDSIGNAL */
  fab_hdr_t in_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  ucm_target_req_t arrive;

  // Enter only with room in the queue for every request in the stages
  assign fab_req.ready = rst_n && ((queue_count + QueueCountW'(in_valid_q) + QueueCountW'(s1_valid_q)
      + QueueCountW'(s2_valid_q)) < QueueCountW'(QueueDepth));
  assign take = fab_req.valid && fab_req.ready;

  assign in_hdr = fab_req.pkt.hdr;
  assign arrive = '{
          kind: ucm_kind_of_fabric(in_hdr.opcode),
          src: in_hdr.src,
          req_node: in_hdr.req_node,
          req_txn: in_hdr.req_txn,
          addr: in_hdr.addr,
          info: in_hdr.info,
          buffer: fab_req.pkt.buffer
      };

  // Register the request before the map lookup, so that the packet layer's
  // receive pick and the range compare fall in different cycles
  assign amap.lookup_valid = in_valid_q;
  assign amap.lookup_addr = in_q.addr;
  assign amap.lookup_src = in_q.src;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      in_valid_q <= take;
      s1_valid_q <= in_valid_q;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    in_q <= arrive;
    s1_q <= in_q;
    s2_q <= s1_q;
  end

  // Perform only what is homed here, admitted by the firewall, and of the
  // right kind for its range
  logic kind_ok;
  ucm_target_item_t checked;

  assign kind_ok = s2_q.kind == UCM_MESSAGE || amap.result_uncached;
  assign checked = '{
          req: s2_q,
          ok: amap.result_status == AMAP_LOCAL && kind_ok,
          detail:
          APB_DATA_W
          '(
          amap.result_status
          ) | (
          APB_DATA_W'(amap.result_status == AMAP_LOCAL && !kind_ok) << 2
          ) | (
          APB_DATA_W'(s2_q.src) << 8
          ) |
          APB_DATA_W
          '(
          1 << 16
          )
      };

  logic head_valid;
  logic head_pop;
  ucm_target_item_t head;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  bnc_fifo #(
      .WIDTH($bits(ucm_target_item_t)),
      .DEPTH(QueueDepth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s2_valid_q),
      .in_ready (queue_in_ready),
      .in_data  (checked),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (queue_count)
  );

  // -----------------------------------------------------------------
  // Read buffer
  // -----------------------------------------------------------------

  // Take a reservation and a buffer for the read at the head. Only one read
  // is open at a time, which bounds what the target holds of the pool.
  logic   read_busy_q;
  logic   rbuf_reserved_q;
  logic   rbuf_ready_q;
  lb_id_t rbuf_id_q;
  logic   head_read;
  logic   read_issue;
  logic   read_answered;

  assign head_read = head_valid && head.ok && head.req.kind == UCM_READ;
  assign reserve_valid = head_read && !read_busy_q && !rbuf_reserved_q && !rbuf_ready_q &&
      !reserve_busy;
  assign alloc_valid = rbuf_reserved_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rbuf_reserved_q <= 1'b0;
      rbuf_ready_q <= 1'b0;
      read_busy_q <= 1'b0;
    end else begin
      if (reserve_grant) begin
        rbuf_reserved_q <= 1'b1;
      end else if (alloc_valid && alloc_grant) begin
        rbuf_reserved_q <= 1'b0;
      end
      if (alloc_valid && alloc_grant) begin
        rbuf_ready_q <= 1'b1;
      end else if (read_issue) begin
        rbuf_ready_q <= 1'b0;
      end
      if (read_issue) begin
        read_busy_q <= 1'b1;
      end else if (read_answered) begin
        read_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid && alloc_grant) begin
      rbuf_id_q <= alloc_id;
    end
  end

  // -----------------------------------------------------------------
  // Socket requests
  // -----------------------------------------------------------------

  logic [Entries-1:0] table_valid_q;
  logic [Entries-1:0] table_done_q;
  ucm_target_req_t [Entries-1:0] table_q;
  logic entry_found;
  // The index is used instead
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Entries-1:0] entry_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [IndexW-1:0] entry_index;
  logic issue_valid_q;
  logic [IndexW-1:0] issue_index_q;
  logic issue_load;

  bnc_ffs #(
      .N(Entries)
  ) u_entry (
      .request(~table_valid_q),
      .found  (entry_found),
      .onehot (entry_onehot),
      .index  (entry_index)
  );

  // Issue the head in arrival order once it has an entry, and a buffer if
  // it is a read
  assign issue_load = head_valid && head.ok && entry_found
      && (!issue_valid_q || sock.req_ready) && (!head_read || rbuf_ready_q);
  assign read_issue = issue_load && head_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
    end else if (issue_load) begin
      issue_valid_q <= 1'b1;
    end else if (sock.req_ready) begin
      issue_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_load) begin
      issue_index_q <= entry_index;
    end
  end

  assign sock.req_valid = issue_valid_q;
  assign sock.req_opcode = ucm_socket_op(table_q[issue_index_q].kind);
  assign sock.req_tag = sl_tag_t'(UCM_TAG_BASE) + sl_tag_t'(issue_index_q);
  assign sock.req_addr = table_q[issue_index_q].addr;
  assign sock.req_info = table_q[issue_index_q].info;
  assign sock.req_has_data = table_q[issue_index_q].kind == UCM_WRITE;
  assign sock.req_buffer = table_q[issue_index_q].buffer;

  // Every socket answer has an entry waiting for it
  logic [IndexW-1:0] rsp_index;
  // The socket's answer kind follows from the entry
  /* verilator lint_off UNUSEDSIGNAL */
  sl_tag_t rsp_offset;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sock.rsp_ready = rst_n;
  assign rsp_offset = sock.rsp_tag - sl_tag_t'(UCM_TAG_BASE);
  assign rsp_index = rsp_offset[IndexW-1:0];

  // -----------------------------------------------------------------
  // Answers to the sources
  // -----------------------------------------------------------------

  logic done_found;
  // The index is used instead
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Entries-1:0] done_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [IndexW-1:0] done_index;
  ucm_target_req_t done_entry;
  logic answer_load_ok;
  logic answer_done;
  logic refuse;
  logic answer_valid_q;
  logic answer_read_q;
  pkt_t answer_q;
  pkt_t answer_in;

  bnc_ffs #(
      .N(Entries)
  ) u_done (
      .request(table_valid_q & table_done_q),
      .found  (done_found),
      .onehot (done_onehot),
      .index  (done_index)
  );

  assign done_entry = table_q[done_index];
  assign answer_load_ok = !answer_valid_q || fab_rsp.ready;

  // A performed operation, then a refused head, gives back its write data
  assign answer_done = answer_load_ok && done_found && (done_entry.kind != UCM_WRITE || free_ready);
  assign refuse = answer_load_ok && !done_found && head_valid && !head.ok && err_ready
      && (head.req.kind != UCM_WRITE || free_ready);

  assign free_valid = answer_load_ok && (done_found ? done_entry.kind == UCM_WRITE
      : head_valid && !head.ok && err_ready && head.req.kind == UCM_WRITE);
  assign free_id = done_found ? done_entry.buffer : head.req.buffer;

  assign err_valid = answer_load_ok && !done_found && head_valid && !head.ok
      && (head.req.kind != UCM_WRITE || free_ready);
  assign err_addr = head.req.addr;
  assign err_detail = head.detail;

  assign head_pop = issue_load || refuse;

  always_comb begin
    // An answer needs neither the kind nor the info of its request
    /* verilator lint_off UNUSEDSIGNAL */
    ucm_target_req_t source;
    /* verilator lint_on UNUSEDSIGNAL */
    fab_op_e opcode;
    logic read;
    source = done_found ? done_entry : head.req;
    read = done_found && done_entry.kind == UCM_READ;
    opcode = !done_found ? F_UC_ERR : read ? F_UC_DATA : F_UC_ACK;
    answer_in = '{
        hdr: '{
            opcode: opcode,
            dst: source.src,
            src: node_id,
            req_node: source.req_node,
            req_txn: source.req_txn,
            home_txn: '0,
            to_home: 1'b0,
            addr: source.addr,
            ack_cnt: '0,
            stale: 1'b0,
            info: '0
        },
        has_data: read,
        buffer: source.buffer,
        release_buffer: read,
        buffer_class: LB_CLS_UC_RD
    };
  end

  assign read_answered = fab_rsp.valid && fab_rsp.ready && answer_read_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_valid_q <= 1'b0;
      answer_read_q  <= 1'b0;
    end else if (answer_load_ok) begin
      answer_valid_q <= answer_done || refuse;
      answer_read_q  <= answer_done && done_entry.kind == UCM_READ;
    end
  end

  always_ff @(posedge clk) begin
    if (answer_done || refuse) begin
      answer_q <= answer_in;
    end
  end

  assign fab_rsp.valid = answer_valid_q;
  assign fab_rsp.pkt   = answer_q;

  // -----------------------------------------------------------------
  // Entry table
  // -----------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_valid_q <= '0;
      table_done_q  <= '0;
    end else begin
      if (answer_done) begin
        table_valid_q[done_index] <= 1'b0;
      end
      if (sock.rsp_valid) begin
        table_done_q[rsp_index] <= 1'b1;
      end
      if (issue_load) begin
        table_valid_q[entry_index] <= 1'b1;
        table_done_q[entry_index]  <= 1'b0;
      end
    end
  end

  // A read's entry keeps the buffer that receives its beat
  always_ff @(posedge clk) begin
    if (issue_load) begin
      table_q[entry_index] <= head_read ?
      '{
          kind: head.req.kind,
          src: head.req.src,
          req_node: head.req.req_node,
          req_txn: head.req.req_txn,
          addr: head.req.addr,
          info: head.req.info,
          buffer: rbuf_id_q
      }
      : head.req;
    end
  end

endmodule
