// Home tracker types

package bnc_ht_pkg;
  import bnc_pkg::*;

  // Entry numbering: request entries, snoop entries, then the eviction buffer
  localparam int unsigned REQ_ENTRIES = HT_ENTRIES - HT_SNOOP_ENTRIES;
  localparam int unsigned SNOOP_BASE = REQ_ENTRIES;
  localparam int unsigned EVICT_BASE = HT_ENTRIES;

  // Cycles a socket write waits behind socket snoops before the snoop
  // answers are held back
  localparam int unsigned WRITE_WAIT_LIMIT = 64;

  // The answer to a final update only frees its entry. Its id carries this bit.
  localparam int unsigned DIR_UPDATE_BIT = TXN_W - 1;

  typedef enum logic [2:0] {
    HK_RD_SHARED = 3'd0,
    HK_RD_OWN    = 3'd1,
    HK_UPGRADE   = 3'd2,
    HK_PUTM      = 3'd3,
    HK_SNP_INV   = 3'd4,
    HK_SNP_DATA  = 3'd5,
    HK_EVICT     = 3'd6
  } ht_kind_e;

  typedef enum logic [3:0] {
    HP_IDLE   = 4'd0,
    HP_RES    = 4'd1,
    HP_LINK   = 4'd2,
    HP_DIR    = 4'd3,
    HP_DECIDE = 4'd4,
    HP_RUN    = 4'd6,
    HP_RETIRE = 4'd7
  } ht_phase_e;

  // What the owner's line is used for once it reaches the home
  typedef enum logic [1:0] {
    HD_NONE    = 2'd0,
    HD_WRITE_S = 2'd1,
    HD_WRITE_I = 2'd2,
    HD_ANSWER  = 2'd3
  } ht_data_use_e;

  // Work an entry takes on when its line state is known
  typedef struct packed {
    exd_state_t   state;
    logic         dir_clean;
    logic         need_reserve;
    logic         need_buffer;
    logic         sock_pend;
    sl_op_e       sock_op;
    logic         rsp_pend;
    logic         rsp_early;
    fab_op_e      rsp_op;
    logic         rsp_data;
    logic         rsp_stale;
    ack_cnt_t     ack_cnt;
    logic         fwd_pend;
    fab_op_e      fwd_op;
    node_t        fwd_dst;
    logic         to_home;
    node_mask_t   inv_mask;
    ack_cnt_t     acks_wait;
    logic         data_wait;
    ht_data_use_e data_use;
    logic         snp_pend;
    mesi_e        snp_state;
    logic         free_pend;
  } ht_plan_t;

  function automatic exd_state_t ht_home_state();
    return '{kind: EXD_INVALID, sharers: '0};
  endfunction

  function automatic exd_state_t ht_gone_state(input node_t owner);
    return '{kind: EXD_GONE, sharers: {PTR_SLOTS{owner}}};
  endfunction

  function automatic exd_state_t ht_fresh_state(input node_t sharer);
    return '{kind: EXD_FRESH_PTR, sharers: {PTR_SLOTS{sharer}}};
  endfunction

endpackage
