// Uncached path definitions

package bnc_ucm_pkg;
  import bnc_pkg::*;

  localparam int unsigned UCM_SOURCE_IDX_W = $clog2(UCM_SOURCE_ENTRIES);
  localparam int unsigned UCM_TARGET_IDX_W = $clog2(UCM_TARGET_ENTRIES);

  typedef enum logic [1:0] {
    UCM_READ    = 2'd0,
    UCM_WRITE   = 2'd1,
    UCM_MESSAGE = 2'd2
  } ucm_kind_e;

  // Operation held at the source
  typedef struct packed {
    ucm_kind_e kind;
    node_t dest;
    sl_tag_t tag;
    pa_t addr;
    logic [SL_INFO_W-1:0] info;
    lb_id_t buffer;
  } ucm_source_entry_t;

  // Completion on its way to the link agent
  typedef struct packed {
    sl_tag_t tag;
    pa_t addr;
    logic error;
    logic has_data;
    lb_id_t buffer;
  } ucm_cmp_t;

  // Request received at the target
  typedef struct packed {
    ucm_kind_e kind;
    node_t src;
    node_t req_node;
    txn_t req_txn;
    pa_t addr;
    logic [SL_INFO_W-1:0] info;
    lb_id_t buffer;
  } ucm_target_req_t;

  // Request after the target's map check
  typedef struct packed {
    ucm_target_req_t req;
    logic ok;
    logic [APB_DATA_W-1:0] detail;
  } ucm_target_item_t;

  function automatic ucm_kind_e ucm_kind_of_socket(input sl_op_e opcode);
    case (opcode)
      SL_UC_RD: return UCM_READ;
      SL_UC_WR: return UCM_WRITE;
      default:  return UCM_MESSAGE;
    endcase
  endfunction

  function automatic ucm_kind_e ucm_kind_of_fabric(input fab_op_e opcode);
    case (opcode)
      F_UC_RD: return UCM_READ;
      F_UC_WR: return UCM_WRITE;
      default: return UCM_MESSAGE;
    endcase
  endfunction

  function automatic fab_op_e ucm_fabric_op(input ucm_kind_e kind);
    case (kind)
      UCM_READ:  return F_UC_RD;
      UCM_WRITE: return F_UC_WR;
      default:   return F_INT_MSG;
    endcase
  endfunction

  function automatic sl_op_e ucm_socket_op(input ucm_kind_e kind);
    case (kind)
      UCM_READ:  return SL_UC_RD;
      UCM_WRITE: return SL_UC_WR;
      default:   return SL_INT_MSG;
    endcase
  endfunction

endpackage
