// Remote request tracker types

package bnc_rrt_pkg;
  import bnc_pkg::*;

  // Writeback and recall entries answer to this transaction number and up
  localparam int unsigned WB_TXN_BASE = 128;

  // Merged socket reads waiting on an owner entry
  localparam int unsigned WAITERS = 32;
  localparam int unsigned WAITER_W = $clog2(WAITERS);

  // Completions handed to the link agent and not yet sent
  localparam int unsigned CMP_SLOTS = 16;
  localparam int unsigned CMP_OUT_W = 6;

  // Writeback Cmps handed over before a waiting read completion takes a
  // turn, and completion slots that read completions leave to them
  localparam int unsigned WB_CMP_STREAK = 4;
  localparam int unsigned WB_CMP_SLOTS = 2;

  // Early lookups between the request queue and the tracker
  localparam int unsigned LOOK_SLOTS = 4;
  localparam int unsigned LOOK_W = $clog2(LOOK_SLOTS);

  // Pool reservations kept ready for requests
  localparam int unsigned STOCK = 4;
  localparam int unsigned STOCK_W = 3;

  // Retry pacing of full sets and crossing polls
  localparam int unsigned RETRY_TICK_W = 4;

  // Request timeout. An entry times out at the top of its age count, and the
  // tick period is chosen so that the fewest cycles in which an entry can
  // collect those ticks still pass the completion bound.
  localparam int unsigned AGE_W = 5;
  localparam int unsigned AGE_TICK_CYCLES = REQ_COMPLETION_BOUND / ((1 << AGE_W) - 2) + 1;
  localparam int unsigned AGE_TICK_W = $clog2(AGE_TICK_CYCLES);

  typedef enum logic [1:0] {
    KIND_REQ    = 2'd0,
    KIND_EVICT  = 2'd1,
    KIND_WB     = 2'd2,
    KIND_RECALL = 2'd3
  } entry_kind_e;

  typedef enum logic [1:0] {
    REQ_RD_SHARED = 2'd0,
    REQ_RD_OWN    = 2'd1,
    REQ_UPGRADE   = 2'd2
  } req_op_e;

  typedef enum logic [4:0] {
    ST_FREE       = 5'd0,
    ST_WAIT       = 5'd1,
    ST_SEND       = 5'd2,
    ST_GRANT      = 5'd3,
    ST_CMP        = 5'd4,
    ST_RELEASE    = 5'd5,
    ST_DONE       = 5'd6,
    ST_EVICT      = 5'd7,
    ST_WB_CHECK   = 5'd8,
    ST_WB_PUTM    = 5'd9,
    ST_WB_ACK     = 5'd10,
    ST_WB_SERVE   = 5'd11,
    ST_WB_HOLD    = 5'd12,
    ST_WB_END     = 5'd13,
    ST_RC_RESERVE = 5'd14,
    ST_RC_ALLOC   = 5'd15,
    ST_RC_SNOOP   = 5'd16,
    ST_RC_RSP     = 5'd17
  } entry_state_e;

  // Kinds of item in the CAM and resolve stages
  typedef enum logic [1:0] {
    ITEM_NONE   = 2'd0,
    ITEM_REQ    = 2'd1,
    ITEM_VICTIM = 2'd2,
    ITEM_PROBE  = 2'd3
  } item_kind_e;

  // CAM and resolve stage item
  typedef struct packed {
    item_kind_e          kind;
    bnc_pkg::line_addr_t line;
    bnc_pkg::sl_op_e     opcode;
    bnc_pkg::sl_tag_t    tag;
    bnc_pkg::node_t      home;
    bnc_pkg::lb_id_t     buffer;
    bnc_pkg::fab_hdr_t   hdr;
  } item_t;

  // Remote-line directory operations waiting for their response
  typedef enum logic [2:0] {
    CTX_NONE     = 3'd0,
    CTX_ALLOCATE = 3'd1,
    CTX_WB_CHECK = 3'd2,
    CTX_POLL     = 3'd3,
    CTX_LOOK     = 3'd4
  } rld_ctx_e;

  // Forward kept in an entry until its deferred response is sent
  typedef struct packed {
    logic  own;
    node_t src;
    node_t req_node;
    txn_t  req_txn;
    txn_t  home_txn;
    logic  to_home;
  } parked_t;

  // Contents of an entry when it opens
  typedef struct packed {
    entry_kind_e  kind;
    req_op_e      op;
    entry_state_e state;
    line_addr_t   line;
    node_t        home;
    sl_tag_t      tag;
    lb_id_t       buffer;
    logic         has_prev;
    logic         token;
    logic         rld_todo;
    logic         rld_pending;
    logic         way_ok;
    logic         rld_hit;
    logic         installed;
    logic         buf_held;
    logic         follow;
    logic         follow_data;
  } entry_open_t;

  // Fabric response fields that reach an entry
  typedef struct packed {
    fab_op_e  opcode;
    ack_cnt_t ack_cnt;
    logic     stale;
    logic     has_data;
    lb_id_t   buffer;
  } entry_rsp_t;

endpackage
