// Barrage-NC shared definitions

// Not every build uses every shared constant
// verilator lint_off UNUSEDPARAM
package bnc_pkg;

  // Addresses and data
  localparam int unsigned PA_W = 46;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned LINE_ADDR_W = PA_W - LINE_OFFSET_W;
  localparam int unsigned BEAT_W = 256;
  localparam int unsigned BEATS_PER_LINE = 2;
  localparam int unsigned BEAT_IDX_W = 1;
  localparam int unsigned UC_DATA_W = 64;
  localparam int unsigned UC_BE_W = UC_DATA_W / 8;

  // Nodes
  localparam int unsigned NODE_W = 5;
  localparam int unsigned MAX_NODES = 32;
  localparam int unsigned PAIR_VEC_W = MAX_NODES / 2;
  localparam int unsigned PTR_SLOTS = 4;
  localparam int unsigned SHARER_W = PTR_SLOTS * NODE_W;

  // Trackers and buffers (upper bounds, units size their own tables)
  localparam int unsigned HT_ENTRIES = 64;
  localparam int unsigned HT_SNOOP_ENTRIES = 8;
  localparam int unsigned RRT_MAX_ENTRIES = 128;
  localparam int unsigned WB_ENTRIES = 16;
  localparam int unsigned EVICT_MAX_ENTRIES = 64;
  localparam int unsigned TXN_W = 8;
  localparam int unsigned LB_ID_W = 8;
  localparam int unsigned LB_MAX_ENTRIES = 256;
  localparam int unsigned ACK_CNT_W = 6;

  // Uncached path: source queue, UcRd reservations held by the source, and
  // target entries, whose socket tags follow the home tracker's
  localparam int unsigned UCM_SOURCE_ENTRIES = 8;
  localparam int unsigned UCM_SOURCE_READS = 2;
  localparam int unsigned UCM_TARGET_ENTRIES = 8;
  localparam int unsigned UCM_TAG_BASE = HT_ENTRIES + EVICT_MAX_ENTRIES;

  // Directories
  localparam int unsigned DIR_WAYS = 16;
  localparam int unsigned DIR_WAY_W = 4;
  localparam int unsigned DIR_MAX_SETS = 8192;
  localparam int unsigned DIR_MIN_SETS = 512;
  localparam int unsigned DIR_TAG_MAX_W = LINE_ADDR_W - $clog2(DIR_MIN_SETS);
  localparam int unsigned DIR_ECC_W = 7;
  localparam int unsigned EXD_ENTRY_MAX_W = 60;

  // Socket link
  localparam int unsigned SL_MSG_SLOTS = 4;
  localparam int unsigned SL_TAG_W = 10;
  // Snoop engine snoops are tagged from 512 on. This tag bit asks the link
  // agent to drop the data of the answer, for a snoop that needs none.
  localparam int unsigned SL_SNOOP_TAG_BASE = 512;
  localparam int unsigned SL_SNOOP_DROP_BIT = 4;
  localparam int unsigned SL_INFO_W = 8;
  localparam int unsigned SL_MSG_CREDIT_W = 3;
  localparam int unsigned SL_DAT_CREDIT_W = 2;
  localparam int unsigned SL_FIRST_RSP_BOUND = 64;
  localparam int unsigned SL_RX_REQ_CREDITS = 8;
  localparam int unsigned SL_RX_SNP_CREDITS = 4;
  localparam int unsigned SL_RX_RSP_CREDITS = 8;
  localparam int unsigned SL_RX_DAT_CREDITS = 8;
  localparam int unsigned REQ_COMPLETION_BOUND = 32768;
  localparam int unsigned FAB_DELIVERY_BOUND = 1024;

  // Fabric link
  localparam int unsigned FAB_PORTS = 2;
  localparam int unsigned FAB_VNETS = 3;
  localparam int unsigned FAB_SEQ_W = 8;
  localparam int unsigned FAB_CREDIT_W = 8;
  localparam int unsigned CRC_W = 32;
  localparam int unsigned FAB_INFO_W = 8;
  localparam int unsigned FAB_REPLAY_DEPTH = 32;
  localparam int unsigned FAB_RX_REQ_CREDITS = 8;
  localparam int unsigned FAB_RX_FWD_CREDITS = 16;
  localparam int unsigned FAB_RX_RSP_CREDITS = 32;

  // APB
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  typedef logic [PA_W-1:0] pa_t;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [NODE_W-1:0] node_t;
  typedef logic [MAX_NODES-1:0] node_mask_t;
  typedef logic [TXN_W-1:0] txn_t;
  typedef logic [LB_ID_W-1:0] lb_id_t;
  typedef logic [SL_TAG_W-1:0] sl_tag_t;
  typedef logic [ACK_CNT_W-1:0] ack_cnt_t;
  typedef logic [FAB_SEQ_W-1:0] seq_t;
  typedef logic [FAB_CREDIT_W-1:0] fab_credit_t;

  // The offset within the line is dropped on purpose
  // verilator lint_off UNUSEDSIGNAL
  function automatic line_addr_t line_of(input pa_t addr);
    return addr[PA_W-1:LINE_OFFSET_W];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic pa_t pa_of(input line_addr_t line);
    return {line, {LINE_OFFSET_W{1'b0}}};
  endfunction

  // ---------------------------------------------------------------------
  // Socket link
  // ---------------------------------------------------------------------

  typedef enum logic [1:0] {
    MESI_I = 2'd0,
    MESI_S = 2'd1,
    MESI_E = 2'd2,
    MESI_M = 2'd3
  } mesi_e;

  typedef enum logic [1:0] {
    SL_CH_REQ = 2'd0,
    SL_CH_SNP = 2'd1,
    SL_CH_RSP = 2'd2
  } sl_chan_e;

  // Message slot opcodes, both directions
  typedef enum logic [4:0] {
    SL_RD_SHARED = 5'd0,
    SL_RD_OWN    = 5'd1,
    SL_UPGRADE   = 5'd2,
    SL_WB_MTOI   = 5'd3,
    SL_WB_MTOS   = 5'd4,
    SL_EVICT     = 5'd5,
    SL_UC_RD     = 5'd6,
    SL_UC_WR     = 5'd7,
    SL_INT_MSG   = 5'd8,
    SL_SNP_INV   = 5'd16,
    SL_SNP_DATA  = 5'd17,
    SL_DEFER     = 5'd24,
    SL_CMP       = 5'd25,
    SL_COMP_ACK  = 5'd26,
    SL_RSP_I     = 5'd27,
    SL_RSP_S     = 5'd28
  } sl_op_e;

  // Data slot kinds
  typedef enum logic [1:0] {
    SL_DAT_CMP = 2'd0,
    SL_DAT_SNP = 2'd1,
    SL_DAT_WR  = 2'd2
  } sl_dat_op_e;

  // One message slot. The info field holds byte enables for UcRd and UcWr
  // and the vector for IntMsg. The error flag marks a completion that failed.
  typedef struct packed {
    logic valid;
    sl_op_e opcode;
    sl_tag_t tag;
    pa_t addr;
    mesi_e state;
    logic [SL_INFO_W-1:0] info;
    logic error;
  } sl_msg_t;

  // Data slot. A completion's header rides here, so it takes no message slot.
  typedef struct packed {
    logic valid;
    sl_dat_op_e opcode;
    sl_tag_t tag;
    logic [BEAT_IDX_W-1:0] beat;
    mesi_e state;
    logic poison;
    logic error;
    beat_t data;
  } sl_dat_t;

  typedef struct packed {
    logic [SL_MSG_CREDIT_W-1:0] req;
    logic [SL_MSG_CREDIT_W-1:0] snp;
    logic [SL_MSG_CREDIT_W-1:0] rsp;
    logic [SL_DAT_CREDIT_W-1:0] dat;
  } sl_credit_t;

  typedef struct packed {
    sl_msg_t [SL_MSG_SLOTS-1:0] msg;
    sl_dat_t dat;
    sl_credit_t credit;
  } sl_flit_t;

  localparam int unsigned SL_FLIT_W = $bits(sl_flit_t);

  // Socket requests that take an RRT writeback token
  function automatic logic sl_takes_wb_token(input sl_op_e opcode);
    return opcode inside {SL_WB_MTOI, SL_EVICT};
  endfunction

  function automatic sl_chan_e sl_chan_of(input sl_op_e opcode);
    if (opcode inside {SL_SNP_INV, SL_SNP_DATA}) return SL_CH_SNP;
    if (opcode inside {SL_DEFER, SL_CMP, SL_COMP_ACK, SL_RSP_I, SL_RSP_S}) return SL_CH_RSP;
    return SL_CH_REQ;
  endfunction

  // ---------------------------------------------------------------------
  // Fabric packets and flits
  // ---------------------------------------------------------------------

  typedef enum logic [1:0] {
    VN_REQ = 2'd0,
    VN_FWD = 2'd1,
    VN_RSP = 2'd2
  } vnet_e;

  typedef enum logic [1:0] {
    FT_IDLE  = 2'd0,
    FT_CTRL  = 2'd1,
    FT_DHEAD = 2'd2,
    FT_DTAIL = 2'd3
  } flit_type_e;

  typedef enum logic [4:0] {
    // REQ
    F_RD_SHARED     = 5'd0,
    F_RD_OWN        = 5'd1,
    F_UPGRADE       = 5'd2,
    F_PUTM          = 5'd3,
    F_UC_RD         = 5'd4,
    F_UC_WR         = 5'd5,
    F_INT_MSG       = 5'd6,
    // FWD
    F_FWD_RD_SHARED = 5'd8,
    F_FWD_RD_OWN    = 5'd9,
    F_INV           = 5'd10,
    // RSP
    F_DATA_S        = 5'd16,
    F_DATA_M        = 5'd17,
    F_GRANT_M       = 5'd18,
    F_INV_ACK       = 5'd19,
    F_WB_ACK        = 5'd20,
    F_HOME_DATA     = 5'd21,
    F_UC_DATA       = 5'd22,
    F_UC_ACK        = 5'd23,
    F_ERR_RSP       = 5'd24,
    F_UC_ERR        = 5'd25
  } fab_op_e;

  // Packet header. The requester (req_node, req_txn) is the node and entry
  // that receives the data, grant or acks. A set to_home flag routes a
  // response to the home tracker of the destination instead of its RRT.
  typedef struct packed {
    fab_op_e opcode;
    node_t dst;
    node_t src;
    node_t req_node;
    txn_t req_txn;
    txn_t home_txn;
    logic to_home;
    pa_t addr;
    ack_cnt_t ack_cnt;
    logic stale;
    logic [FAB_INFO_W-1:0] info;
  } fab_hdr_t;

  typedef struct packed {
    flit_type_e ftype;
    vnet_e vnet;
    fab_hdr_t hdr;
    seq_t seq;
    seq_t ack;
    logic nak;
    fab_credit_t [FAB_VNETS-1:0] credit;
    logic poison;
    logic [CRC_W-1:0] crc;
  } fab_sideband_t;

  typedef struct packed {
    fab_sideband_t sb;
    beat_t payload;
  } fab_flit_t;

  localparam int unsigned FAB_FLIT_W = $bits(fab_flit_t);
  localparam int unsigned FAB_CRC_COVER_W = FAB_FLIT_W - CRC_W;

  function automatic vnet_e vnet_of(input fab_op_e opcode);
    if (opcode inside {F_FWD_RD_SHARED, F_FWD_RD_OWN, F_INV}) return VN_FWD;
    if (opcode inside {F_RD_SHARED, F_RD_OWN, F_UPGRADE, F_PUTM, F_UC_RD, F_UC_WR, F_INT_MSG})
      return VN_REQ;
    return VN_RSP;
  endfunction

  function automatic logic fab_has_data(input fab_op_e opcode);
    return opcode inside {F_PUTM, F_UC_WR, F_DATA_S, F_DATA_M, F_HOME_DATA, F_UC_DATA};
  endfunction

  // Line buffer pool classes. Uncached writes and uncached reads are counted
  // apart, because a UcRd must get its buffer while the UcWr behind it hold
  // theirs. The UcWr that a node sends (UC) and those it receives (UC_TGT)
  // are counted apart too, because sent writes wait for the fabric REQ
  // credit that the receiving node's write stock backs.
  typedef enum logic [2:0] {
    LB_CLS_RRT    = 3'd0,
    LB_CLS_HT     = 3'd1,
    LB_CLS_ISE    = 3'd2,
    LB_CLS_UC     = 3'd3,
    LB_CLS_UC_RD  = 3'd4,
    LB_CLS_UC_TGT = 3'd5
  } lb_class_e;

  // Packet between a unit and the packet layer. Data rides in a pool buffer.
  // With release_buffer set, the sender gives the buffer up: the packet layer
  // frees it in buffer_class once no packet it has taken for that buffer is
  // left unread. Otherwise the buffer stays with the sender. Every packet of
  // one buffer carries the same buffer_class.
  typedef struct packed {
    fab_hdr_t hdr;
    logic has_data;
    lb_id_t buffer;
    logic release_buffer;
    lb_class_e buffer_class;
  } pkt_t;

  // ---------------------------------------------------------------------
  // Line buffer pool
  // ---------------------------------------------------------------------

  localparam int unsigned LB_CLASSES = 6;

  // Buffers the packet layer and the link agent each hold ready for write
  // data that arrives without a reservation (PutM, UcWr, WbMtoI)
  localparam int unsigned LB_FPL_STOCK = 6;
  localparam int unsigned LB_SLA_STOCK = 4;

  // Buffers the packet layer holds per fabric port for the data packets that
  // its REQ and RSP credits allow
  function automatic int unsigned lb_fpl_spares(input int unsigned entries);
    return entries / 32;
  endfunction

  // ---------------------------------------------------------------------
  // Address map
  // ---------------------------------------------------------------------

  localparam int unsigned AMAP_RANGES = 32;
  localparam int unsigned AMAP_GRAIN_W = 20;
  localparam int unsigned AMAP_ADDR_W = PA_W - AMAP_GRAIN_W;
  localparam int unsigned AMAP_MAX_WAYS = 8;
  localparam int unsigned AMAP_WAYS_W = 2;
  localparam int unsigned AMAP_SHIFT_W = 4;

  typedef struct packed {
    logic valid;
    logic uncached;
    logic [AMAP_ADDR_W-1:0] base;
    logic [AMAP_ADDR_W-1:0] limit;
    logic [AMAP_WAYS_W-1:0] ways_log2;
    logic [AMAP_SHIFT_W-1:0] shift;
    node_t [AMAP_MAX_WAYS-1:0] nodes;
    node_mask_t firewall;
  } amap_range_t;

  typedef enum logic [1:0] {
    AMAP_OK       = 2'd0,
    AMAP_NO_MATCH = 2'd1,
    AMAP_FIREWALL = 2'd2,
    AMAP_LOCAL    = 2'd3
  } amap_status_e;

  typedef enum logic [1:0] {
    ROUTE_PORT0 = 2'd0,
    ROUTE_PORT1 = 2'd1,
    ROUTE_BOTH  = 2'd2
  } route_e;

  // ---------------------------------------------------------------------
  // Directories
  // ---------------------------------------------------------------------

  typedef enum logic [1:0] {
    EXD_INVALID   = 2'd0,
    EXD_GONE      = 2'd1,
    EXD_FRESH_PTR = 2'd2,
    EXD_FRESH_VEC = 2'd3
  } exd_kind_e;

  typedef logic [SHARER_W-1:0] sharers_t;

  // Home view of one line. Unused pointer slots repeat pointer 0.
  typedef struct packed {
    exd_kind_e kind;
    sharers_t sharers;
  } exd_state_t;

  // Change of state that an export directory lookup applies to its line
  typedef enum logic [2:0] {
    EXD_APPLY_NONE     = 3'd0,
    EXD_APPLY_SHARE    = 3'd1,
    EXD_APPLY_OWN      = 3'd2,
    EXD_APPLY_PUTM     = 3'd3,
    EXD_APPLY_SNP_INV  = 3'd4,
    EXD_APPLY_SNP_DATA = 3'd5
  } exd_apply_e;

  // A remote-line directory entry's state is {home node, permission}
  typedef enum logic [1:0] {
    RLD_INVALID = 2'd0,
    RLD_SHARED  = 2'd1,
    RLD_MODIFIED = 2'd2
  } rld_perm_e;

  localparam int unsigned RLD_STATE_W = NODE_W + $bits(rld_perm_e);

  typedef enum logic [2:0] {
    DIR_LOOKUP   = 3'd0,
    DIR_ALLOCATE = 3'd1,
    DIR_UPDATE   = 3'd2,
    DIR_CLEAR    = 3'd3,
    DIR_MARK     = 3'd4,
    DIR_UNMARK   = 3'd5,
    DIR_APPLY    = 3'd6
  } dir_op_e;

  // ---------------------------------------------------------------------
  // Errors and events
  // ---------------------------------------------------------------------

  typedef enum logic [2:0] {
    ERR_DIR_CE     = 3'd0,
    ERR_DIR_UE     = 3'd1,
    ERR_LINK_CRC   = 3'd2,
    ERR_LINK_FATAL = 3'd3,
    ERR_DECODE     = 3'd4,
    ERR_POISON     = 3'd5,
    ERR_TIMEOUT    = 3'd6
  } err_class_e;

  localparam int unsigned ERR_CLASSES = 8;

  typedef enum logic [2:0] {
    EV_REMOTE_READ = 3'd0,
    EV_HOME_REQ    = 3'd1,
    EV_DIR_EVICT   = 3'd2,
    EV_REPLAY      = 3'd3
  } event_e;

  localparam int unsigned EVENTS = 4;

  // ---------------------------------------------------------------------
  // Register map (byte offsets on APB)
  // ---------------------------------------------------------------------

  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_NODE = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_ENABLE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_INJECT = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_LINK_CTRL = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_LINK_STATUS = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_UC_TIMEOUT = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_EVENT_BASE = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_LOG_BASE = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_ROUTE_BASE = 12'h200;
  localparam logic [APB_ADDR_W-1:0] REG_AMAP_BASE = 12'h400;

  // Block identity read from REG_ID
  localparam logic [31:0] BNC_ID_VALUE = 32'h424E_0100;

  // Each error log is four words: address low, address high, count, detail
  localparam int unsigned ERR_LOG_STRIDE = 16;
  localparam int unsigned ERR_LOG_ADDR_LO = 0;
  localparam int unsigned ERR_LOG_ADDR_HI = 4;
  localparam int unsigned ERR_LOG_COUNT = 8;
  localparam int unsigned ERR_LOG_DETAIL = 12;

  // Event counters, one word each in event_e order
  localparam int unsigned EVENT_STRIDE = 4;

  // Each address map range is eight words. BASE and LIMIT hold physical
  // address bits 45:20, so ranges have a 1 MiB grain and LIMIT is inclusive.
  localparam int unsigned AMAP_STRIDE = 32;
  localparam int unsigned AMAP_REG_BASE = 0;
  localparam int unsigned AMAP_REG_LIMIT = 4;
  localparam int unsigned AMAP_REG_CFG = 8;
  localparam int unsigned AMAP_REG_NODES_LO = 12;
  localparam int unsigned AMAP_REG_NODES_HI = 16;
  localparam int unsigned AMAP_REG_FIREWALL = 20;

  // AMAP CFG fields
  localparam int unsigned AMAP_CFG_VALID_BIT = 0;
  localparam int unsigned AMAP_CFG_UNCACHED_BIT = 1;
  localparam int unsigned AMAP_CFG_WAYS_LSB = 4;
  localparam int unsigned AMAP_CFG_SHIFT_LSB = 8;

  // Nodes 0 to 5 of the interleave list sit in NODES_LO, 6 and 7 in NODES_HI
  localparam int unsigned AMAP_NODES_LO_COUNT = 6;

  // Each routing table entry is one word holding a route_e
  localparam int unsigned ROUTE_STRIDE = 4;

  // REG_CTRL fields
  localparam int unsigned CTRL_ENABLE_BIT = 0;

  // REG_NODE fields
  localparam int unsigned NODE_ID_LSB = 0;
  localparam int unsigned NODE_COUNT_LSB = 8;
  localparam int unsigned NODE_COUNT_W = 6;

  // REG_STATUS fields
  localparam int unsigned STATUS_SWEEP_DONE_BIT = 0;
  localparam int unsigned STATUS_ENABLED_BIT = 1;
  localparam int unsigned STATUS_LINK0_UP_BIT = 2;
  localparam int unsigned STATUS_LINK1_UP_BIT = 3;

  // REG_ERR_INJECT fields
  localparam int unsigned INJECT_EXD_BIT = 0;
  localparam int unsigned INJECT_RLD_BIT = 1;
  localparam int unsigned INJECT_DOUBLE_BIT = 2;

  // REG_LINK_CTRL fields
  localparam int unsigned LINK_TIMEOUT_LSB = 0;
  localparam int unsigned LINK_TIMEOUT_W = 12;
  localparam int unsigned LINK_LIMIT_LSB = 16;
  localparam int unsigned LINK_LIMIT_W = 8;
  localparam logic [LINK_TIMEOUT_W-1:0] LINK_TIMEOUT_RESET = 12'd1024;
  localparam logic [LINK_LIMIT_W-1:0] LINK_LIMIT_RESET = 8'd16;

  // REG_LINK_STATUS fields, per port p at bit 8*p
  localparam int unsigned LINK_STATUS_UP_BIT = 0;
  localparam int unsigned LINK_STATUS_FAILED_BIT = 1;
  localparam int unsigned LINK_STATUS_PORT_STRIDE = 8;

  // REG_UC_TIMEOUT fields
  localparam int unsigned UC_TIMEOUT_W = 15;
  localparam logic [UC_TIMEOUT_W-1:0] UC_TIMEOUT_RESET = 15'd8192;

endpackage
// verilator lint_on UNUSEDPARAM
