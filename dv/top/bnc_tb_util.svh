// Testbench utilities

typedef logic [2*BEAT_W-1:0] line_data_t;
typedef bit [BEATS_PER_LINE-1:0] tb_poison_t;

// Run-wide state shared by every model
string tb_test_name = "unnamed";
longint unsigned tb_cycle;
int unsigned tb_epoch = 0;
bit tb_verbose = 0;

// Address map of the machine: each node homes one quarter of the lower 4 GiB
localparam int unsigned TB_HOME_SHIFT = 30;
localparam int TB_NODES = 4;

// Uncached ranges sit above the coherent ones, one per target node. Each
// source node writes only its own registers at a target, so the source of an
// uncached access can be read back from its address.
localparam pa_t TB_UC_BASE = pa_t'(1) << 32;
localparam int unsigned TB_UC_SOURCE_SHIFT = 16;
localparam int unsigned TB_UC_FIRST_RANGE = 4;

function automatic pa_t tb_uc_addr(int unsigned target, int unsigned source, int unsigned index);
  return TB_UC_BASE + (pa_t'(target) << TB_HOME_SHIFT) + (pa_t'(source) << TB_UC_SOURCE_SHIFT) +
      (pa_t'(index) << 3);
endfunction

function automatic int unsigned tb_uc_source(pa_t addr);
  return int'(addr[TB_UC_SOURCE_SHIFT+:5]);
endfunction

function automatic int unsigned tb_uc_target(pa_t addr);
  return int'(addr[TB_HOME_SHIFT+:2]);
endfunction

// Value a device register holds after reset
function automatic longint unsigned tb_uc_init(pa_t addr);
  return {8'hC3, tb_epoch[7:0], 48'(addr)};
endfunction

// Write the enabled bytes of an uncached access into a register value
function automatic longint unsigned tb_uc_merge(longint unsigned old, longint unsigned data,
                                                logic [7:0] enables);
  longint unsigned merged;
  merged = old;
  for (int b = 0; b < 8; b++) if (enables[b]) merged[b*8+:8] = data[b*8+:8];
  return merged;
endfunction

// Enabled bytes of a value, the others zero
function automatic longint unsigned tb_uc_bytes(longint unsigned data, logic [7:0] enables);
  return tb_uc_merge(64'h0, data, enables);
endfunction

// Socket link tag ranges the socket model uses for its own messages
localparam int unsigned TB_SREQ_TAGS = 384;
localparam int unsigned TB_SSNP_TAG0 = 384;
localparam int unsigned TB_SSNP_TAGS = 128;

// A self-test that plants a fault in a model expects the first failure
bit tb_expect_failure = 0;
int unsigned tb_caught = 0;
string tb_caught_reason;

// Report the failure line and end the run
function automatic void tb_fail(string reason);
  if (tb_expect_failure) begin
    if (tb_caught == 0) begin
      tb_caught_reason = reason;
      $display("planted fault caught: %s", reason);
    end
    tb_caught++;
    return;
  end
  $display("FAIL %s: %s", tb_test_name, reason);

  // Flush before the stop, which does not flush the simulator's output
  $fflush();
  $fatal(1, "test failed");
endfunction

function automatic void tb_note(string text);
  $display("[%0d] %s", tb_cycle, text);
endfunction

function automatic int unsigned tb_home_of(line_addr_t line);
  pa_t addr;
  addr = pa_of(line);
  return int'(addr[TB_HOME_SHIFT+1:TB_HOME_SHIFT]);
endfunction

function automatic line_addr_t tb_line(int unsigned home, int unsigned index);
  pa_t addr;
  addr = (pa_t'(home) << TB_HOME_SHIFT) + (pa_t'(index) << LINE_OFFSET_W);
  return line_of(addr);
endfunction

// Expand a 64-bit token into a whole line, so that a torn or mixed line is seen
function automatic line_data_t tb_pattern(longint unsigned token);
  line_data_t data;
  for (int w = 0; w < 8; w++) data[w*64+:64] = token ^ (64'h9E37_79B9_7F4A_7C15 * longint'(w));
  return data;
endfunction

function automatic longint unsigned tb_token_of(line_data_t data);
  return data[63:0];
endfunction

function automatic bit tb_pattern_ok(line_data_t data);
  return tb_pattern(data[63:0]) == data;
endfunction

function automatic longint unsigned tb_init_token(line_addr_t line);
  return {8'hA5, tb_epoch[7:0], 8'h00, line};
endfunction

// Fixed-seed generator, one per model so streams do not depend on call order
class tb_rng;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 1;
    repeat (4) void'(next());
  endfunction

  function longint unsigned next();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  function int unsigned below(int unsigned limit);
    if (limit == 0) return 0;
    return int'(next() % longint'(limit));
  endfunction

  function bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  function int unsigned range(int unsigned low, int unsigned high);
    return low + below(high - low + 1);
  endfunction
endclass

// CRC-32C, bit-serial from the Castagnoli polynomial 0x1EDC6F41 in its
// reflected form. Bit 0 of the vector goes in first, register preset to ones,
// result inverted.
localparam logic [31:0] TB_CRC32C_POLY_REFLECTED = 32'h82F6_3B78;

function automatic logic [31:0] tb_crc32c(input logic [1023:0] bits, input int unsigned count);
  logic [31:0] crc;
  logic feedback;
  crc = '1;
  for (int unsigned i = 0; i < count; i++) begin
    feedback = crc[0] ^ bits[i];
    crc = crc >> 1;
    if (feedback) crc ^= TB_CRC32C_POLY_REFLECTED;
  end
  return ~crc;
endfunction

// Fabric flit CRC covers every field except the CRC itself
function automatic logic [FAB_CRC_COVER_W-1:0] tb_crc_cover(fab_flit_t flit);
  logic [$bits(fab_sideband_t)-1:0] sideband;
  sideband = flit.sb;
  return {sideband[$bits(fab_sideband_t)-1:CRC_W], flit.payload};
endfunction

function automatic logic [31:0] tb_flit_crc(fab_flit_t flit);
  logic [1023:0] bits;
  bits = '0;
  bits[FAB_CRC_COVER_W-1:0] = tb_crc_cover(flit);
  return tb_crc32c(bits, FAB_CRC_COVER_W);
endfunction

function automatic string tb_sl_op_name(sl_op_e opcode);
  return opcode.name();
endfunction
