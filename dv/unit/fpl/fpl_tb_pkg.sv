// Packet layer testbench models

package fpl_tb_pkg;
  import bnc_pkg::*;

  localparam bit [31:0] Crc32cPoly = 32'h1EDC_6F41;

  // Return the test name given by the runner
  function automatic string test_name();
    string name;
    if (!$value$plusargs("test=%s", name)) name = "unnamed";
    return name;
  endfunction

  // Report a failure and stop
  task automatic fail(input string reason);
    $display("FAIL %s: %s", test_name(), reason);
    $fatal(1);
  endtask

  task automatic pass();
    $display("PASS %s", test_name());
  endtask

  // Sink order of the testbench, one per consumer port of the packet layer
  localparam int SINK_HT_REQ = 0;
  localparam int SINK_UCM_REQ = 1;
  localparam int SINK_ISE_FWD = 2;
  localparam int SINK_HT_RSP = 3;
  localparam int SINK_UCM_RSP = 4;
  localparam int SINK_RRT_RSP = 5;

  // Source order: rrt_req, ucm_req, ht_fwd, ht_rsp, ise_rsp, ucm_rsp
  localparam int SOURCES = 6;

  function automatic bit [31:0] reflect32(input bit [31:0] value);
    bit [31:0] result;
    for (int i = 0; i < 32; i++) result[i] = value[31-i];
    return result;
  endfunction

  // Find the CRC field in the packed flit by setting it alone
  function automatic bit [FAB_FLIT_W-1:0] crc_field_mask();
    fab_flit_t probe;
    probe = '0;
    probe.sb.crc = '1;
    return FAB_FLIT_W'(probe);
  endfunction

  // Bitwise CRC-32C of a bit stream, least significant bit first
  function automatic bit [31:0] crc32c_stream(input bit stream[$]);
    bit [31:0] state;
    bit [31:0] poly;
    bit        feedback;
    poly  = reflect32(Crc32cPoly);
    state = 32'hFFFF_FFFF;
    foreach (stream[i]) begin
      feedback = state[0] ^ stream[i];
      state    = state >> 1;
      if (feedback) state = state ^ poly;
    end
    return ~state;
  endfunction

  // CRC over every flit bit from bit 0 upward, skipping the CRC field
  function automatic bit [31:0] flit_crc(input fab_flit_t flit);
    bit [FAB_FLIT_W-1:0] raw;
    bit [FAB_FLIT_W-1:0] mask;
    bit                  stream[$];
    raw  = FAB_FLIT_W'(flit);
    mask = crc_field_mask();
    for (int i = 0; i < FAB_FLIT_W; i++) begin
      if (!mask[i]) stream.push_back(raw[i]);
    end
    return crc32c_stream(stream);
  endfunction

  // Check the stream CRC on the standard test string
  function automatic bit crc_known_answer();
    string text;
    bit    stream[$];
    text = "123456789";
    for (int c = 0; c < text.len(); c++) begin
      for (int b = 0; b < 8; b++) stream.push_back(text[c][b]);
    end
    return crc32c_stream(stream) == 32'hE306_9283;
  endfunction

  // Port for a destination: table entry, or parity of the line address
  function automatic int route_model(input route_e entry, input pa_t addr);
    bit parity;
    if (entry == ROUTE_PORT0) return 0;
    if (entry == ROUTE_PORT1) return 1;
    parity = 1'b0;
    for (int i = LINE_OFFSET_W; i < PA_W; i++) parity ^= addr[i];
    return int'(parity);
  endfunction

  // Consumer that must receive a packet
  function automatic int sink_model(input fab_op_e opcode, input bit to_home);
    case (opcode)
      F_RD_SHARED, F_RD_OWN, F_UPGRADE, F_PUTM: return SINK_HT_REQ;
      F_UC_RD, F_UC_WR, F_INT_MSG: return SINK_UCM_REQ;
      F_FWD_RD_SHARED, F_FWD_RD_OWN, F_INV: return SINK_ISE_FWD;
      default: begin
        if (to_home) return SINK_HT_RSP;
        if (opcode inside {F_UC_DATA, F_UC_ACK}) return SINK_UCM_RSP;
        return SINK_RRT_RSP;
      end
    endcase
  endfunction

  // Pool class that the receiver must allocate a data packet in
  function automatic lb_class_e class_model(input fab_op_e opcode, input bit to_home);
    if (opcode == F_PUTM) return LB_CLS_HT;
    if (opcode == F_UC_WR) return LB_CLS_UC_TGT;
    if (opcode == F_UC_DATA) return LB_CLS_UC_RD;
    if (to_home) return LB_CLS_HT;
    return LB_CLS_RRT;
  endfunction

  function automatic bit carries_data(input fab_op_e opcode);
    return opcode inside {F_PUTM, F_UC_WR, F_DATA_S, F_DATA_M, F_HOME_DATA, F_UC_DATA};
  endfunction

  function automatic int vnet_model(input int source);
    if (source < 2) return 0;
    if (source == 2) return 1;
    return 2;
  endfunction

endpackage
