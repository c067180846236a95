// Socket link agent definitions

package bnc_sla_pkg;
  import bnc_pkg::*;

  // Receive buffers, each the credit offered to the socket
  localparam int unsigned SLA_REQ_DEPTH = SL_RX_REQ_CREDITS;
  localparam int unsigned SLA_SNP_DEPTH = SL_RX_SNP_CREDITS;
  localparam int unsigned SLA_RSP_DEPTH = SL_RX_RSP_CREDITS;
  localparam int unsigned SLA_DAT_DEPTH = SL_RX_DAT_CREDITS;

  // Buffers held ready for write data that the socket sends unasked, per class
  localparam int unsigned SLA_STOCK = LB_SLA_STOCK;
  // RRT writeback tokens reserved beyond the REQ credits they cover
  localparam int unsigned SLA_TOKEN_SPARE = 2;

  // Queues on the transmit side
  localparam int unsigned SLA_FIRST_DEPTH = 8;
  localparam int unsigned SLA_CMP_DEPTH = 4;
  localparam int unsigned SLA_JOB_DEPTH = 4;
  // A beat takes about seven cycles from its pool read to its flit, so eight
  // in flight keep the data slot near 0.9 beats a cycle
  localparam int unsigned SLA_BEAT_DEPTH = 8;
  localparam int unsigned SLA_HT_DEPTH = 4;
  localparam int unsigned SLA_ANSWER_DEPTH = 4;
  localparam int unsigned SLA_SNOOP_DEPTH = 2;

  // Tracker completions queued at the input, one queue per tracker and
  // channel, so that a Cmp never waits behind data that waits for DAT credit
  localparam int unsigned SLA_CMP_INPUTS = 2;
  localparam int unsigned SLA_CMP_KINDS = 2;
  localparam int unsigned SLA_CMP_KIND_MSG = 0;
  localparam int unsigned SLA_CMP_KIND_DATA = 1;
  localparam int unsigned SLA_CMP_HEADS = SLA_CMP_INPUTS * SLA_CMP_KINDS;
  localparam int unsigned SLA_CMP_IN_DEPTH = 2;
  // The data queue takes a completion with data every other cycle from
  // registered room flags, which two places would halve
  localparam int unsigned SLA_CMP_IN_DATA_DEPTH = 4;
  localparam int unsigned SLA_CMP_IN_WAITS = SLA_CMP_IN_DEPTH + SLA_CMP_IN_DATA_DEPTH + 1;
  localparam int unsigned SLA_CAT_WAITS = SLA_CMP_INPUTS * SLA_CMP_IN_WAITS;

  // CompAck table, and the completions that look up their tag in it: every
  // queue head, the refused write and the error line
  localparam int unsigned SLA_CAT_ENTRIES = 32;
  localparam int unsigned SLA_CAT_PROBES = SLA_CMP_HEADS + 2;

  // Age of an RSP message, counted in edges at which the controller holds
  // RSP credit. Messages leave oldest first, and none waits 128 such edges.
  localparam int unsigned SLA_AGE_W = 8;

  typedef logic [SLA_AGE_W-1:0] sla_age_t;

  // CompAcks in age order, and the owed CompAcks past which the controller
  // returns no DAT credit, which bounds the completions still to come
  localparam int unsigned SLA_ACK_DEPTH = 10;
  localparam int unsigned SLA_ACK_OWED_MAX = 6;

  // Tags that the socket may give its requests
  localparam int unsigned SLA_SOCKET_TAGS = 1 << SL_TAG_W;

  // Tags of the controller's own transactions. The uncached target's
  // requests share the home tracker's stream and follow its tags.
  localparam int unsigned SLA_HT_TAGS = UCM_TAG_BASE + UCM_TARGET_ENTRIES;
  localparam int unsigned SLA_HT_TAG_W = $clog2(SLA_HT_TAGS);
  localparam int unsigned SLA_ISE_TAGS = 64;
  localparam int unsigned SLA_ISE_TAG_W = $clog2(SLA_ISE_TAGS);

  // Largest credit return in one flit
  localparam int unsigned SLA_MSG_CREDIT_MAX = (1 << SL_MSG_CREDIT_W) - 1;
  localparam int unsigned SLA_DAT_CREDIT_MAX = (1 << SL_DAT_CREDIT_W) - 1;

  // Width of the counts of credits owed to the socket
  localparam int unsigned SLA_OWE_W = 5;

  // Most credits the socket may offer on one channel, and the width of the
  // counters that hold them
  localparam int unsigned SLA_SOCKET_CREDIT_MAX = 64;
  localparam int unsigned SLA_CREDIT_W = $clog2(SLA_SOCKET_CREDIT_MAX + 1);

  typedef logic [SLA_CREDIT_W-1:0] sla_credit_count_t;

  typedef enum logic [1:0] {
    SLA_TO_RRT = 2'd0,
    SLA_TO_UCM = 2'd1,
    SLA_TO_ERR = 2'd2
  } sla_dest_e;

  typedef enum logic [1:0] {
    SLA_FIRST_DEFER    = 2'd0,
    SLA_FIRST_ERR_READ = 2'd1,
    SLA_FIRST_ERR_CMP  = 2'd2,
    SLA_FIRST_ERR_WORD = 2'd3
  } sla_first_e;

  // Messages that compete for the slots of one flit, in priority order
  typedef enum logic [2:0] {
    SLA_CAND_HT     = 3'd0,
    SLA_CAND_SNOOP  = 3'd1,
    SLA_CAND_FIRST  = 3'd2,
    SLA_CAND_CMP    = 3'd3,
    SLA_CAND_ACK    = 3'd4,
    SLA_CAND_ANSWER = 3'd5
  } sla_cand_e;

  localparam int unsigned SLA_CANDIDATES = 6;

  typedef enum logic [1:0] {
    SLA_SRC_NONE = 2'd0,
    SLA_SRC_RRT  = 2'd1,
    SLA_SRC_UCM  = 2'd2
  } sla_source_e;

  // Socket request as received
  typedef struct packed {
    sl_op_e opcode;
    sl_tag_t tag;
    pa_t addr;
    logic [SL_INFO_W-1:0] info;
  } sla_req_t;

  // Request after the address map
  typedef struct packed {
    sla_req_t req;
    node_t home;
    sla_dest_e dest;
    logic write;
  } sla_disp_t;

  // First response made by the link agent itself, with the age of its request
  typedef struct packed {
    sla_first_e kind;
    sl_tag_t tag;
    pa_t addr;
    sla_age_t age;
  } sla_first_t;

  // Write data buffer filled from the socket
  typedef struct packed {
    lb_id_t id;
    lb_class_e buffer_class;
    logic poison;
  } sla_wbuf_t;

  // Completion to the socket, data or message
  typedef struct packed {
    sl_tag_t tag;
    mesi_e state;
    logic error;
    // The socket acknowledges it with CompAck
    logic ack;
    logic data;
    // One beat of uncached data in place of a line
    logic word;
    logic read_pool;
    logic poison;
    lb_id_t buffer;
    lb_class_e buffer_class;
    logic free;
    sla_source_e source;
  } sla_cmp_t;

  // Tracker completion waiting at the input, with its address
  typedef struct packed {
    sla_cmp_t cmp;
    pa_t addr;
  } sla_cmp_in_t;

  // Line to send in the data slot
  typedef struct packed {
    sl_dat_op_e opcode;
    sl_tag_t tag;
    mesi_e state;
    logic error;
    logic poison;
    // One beat of uncached data in place of a line
    logic word;
    logic read_pool;
    lb_id_t buffer;
    lb_class_e buffer_class;
    logic free;
    sla_source_e source;
  } sla_job_t;

  // Beat of a line on its way to the data slot
  typedef struct packed {
    sla_job_t job;
    logic [BEAT_IDX_W-1:0] beat;
  } sla_beat_hdr_t;

  typedef struct packed {
    sla_beat_hdr_t hdr;
    beat_t data;
    logic poison;
  } sla_beat_t;

  // Home tracker stream: its requests, its snoop answers and the uncached
  // target's requests
  typedef struct packed {
    sl_op_e opcode;
    sl_tag_t tag;
    pa_t addr;
    mesi_e state;
    logic has_data;
    logic poison;
    logic error;
    lb_id_t buffer;
    logic [SL_INFO_W-1:0] info;
    // One beat of uncached data in place of a line
    logic word;
  } sla_ht_t;

  // Snoop toward the socket or from it
  typedef struct packed {
    sl_op_e opcode;
    sl_tag_t tag;
    pa_t addr;
  } sla_snp_t;

  // Socket response to one of the controller's transactions
  typedef struct packed {
    sl_op_e opcode;
    sl_tag_t tag;
    mesi_e state;
    logic has_data;
    logic poison;
    lb_id_t buffer;
  } sla_rsp_t;

  function automatic logic sla_is_uc_tag(input sl_tag_t tag);
    return tag >= sl_tag_t'(UCM_TAG_BASE) && tag < sl_tag_t'(SLA_HT_TAGS);
  endfunction

  function automatic logic sla_is_write(input sl_op_e opcode);
    return opcode inside {SL_WB_MTOI, SL_UC_WR};
  endfunction

  // Requests whose completion is acknowledged with CompAck
  function automatic logic sla_is_acked(input sl_op_e opcode);
    return opcode inside {SL_RD_SHARED, SL_RD_OWN, SL_UPGRADE};
  endfunction

  function automatic logic sla_is_read(input sl_op_e opcode);
    return opcode inside {SL_RD_SHARED, SL_RD_OWN, SL_UPGRADE, SL_UC_RD};
  endfunction

endpackage
