// Constants, host arithmetic and check bookkeeping of the top-level testbench

localparam int unsigned BEAT_BITS = 256;
localparam int unsigned ELEMENTS = 64;
localparam int unsigned ELEMENTS_PER_BEAT = 8;
localparam int unsigned PAYLOAD_BEATS = 8;
localparam int unsigned FRAME_BEATS = 9;
localparam int unsigned FLOWS = 64;
localparam int unsigned SLOTS = 128;
localparam int unsigned RANKS = 64;
localparam int unsigned PHASES = 4;
localparam int unsigned SEQ_BITS = 24;
localparam int unsigned RESEND_QUEUE_DEPTH = 8;
localparam int unsigned MIN_LOG2_WINDOW = 1;
localparam int unsigned MAX_LOG2_WINDOW = 6;

typedef bit [SEQ_BITS-1:0] seq_t;
typedef bit [31:0] fp32_t;
typedef bit [RANKS-1:0] rank_mask_t;

localparam fp32_t FP32_POS_ZERO = 32'h0000_0000;
localparam fp32_t FP32_NEG_ZERO = 32'h8000_0000;
localparam fp32_t FP32_QNAN = 32'h7FC0_0000;
localparam fp32_t FP32_POS_INF = 32'h7F80_0000;
localparam fp32_t FP32_NEG_INF = 32'hFF80_0000;
localparam fp32_t FP32_MAX_FINITE = 32'h7F7F_FFFF;
localparam fp32_t FP32_MIN_NORMAL = 32'h0080_0000;

// Result sideband fields
localparam int unsigned USER_INVALID = 0;
localparam int unsigned USER_FIRST = 1;
localparam int unsigned USER_KIND_LSB = 2;
localparam int unsigned USER_FLOW_LSB = 4;
localparam int unsigned USER_SEQ_LSB = 12;
localparam int unsigned USER_BITMAP_LSB = 36;

typedef enum int {
  KIND_RESULT  = 0,
  KIND_RESEND  = 1,
  KIND_ABORTED = 2
} result_kind_e;

// Host fp32 arithmetic
`include "ina_fp32_dpi.svh"

function automatic fp32_t fp32_add(fp32_t a, fp32_t b);
  return fp32_t'(ina_dpi_fp32_add(a, b));
endfunction

function automatic void fp32_twosum(input fp32_t a, input fp32_t b, output fp32_t s,
                                    output fp32_t e);
  int unsigned sum;
  int unsigned err;
  ina_dpi_fp32_twosum(a, b, sum, err);
  s = fp32_t'(sum);
  e = fp32_t'(err);
endfunction

function automatic bit fp32_is_nan(fp32_t value);
  return value[30:23] == 8'hFF && value[22:0] != 0;
endfunction

// Nearest fp32 to a double, ties to even, subnormals kept
function automatic fp32_t real_to_fp32(real value);
  bit [63:0] bits;
  bit sign;
  int exponent;
  bit [52:0] mantissa;
  int shift;
  bit [52:0] kept;
  bit [52:0] dropped;
  bit [52:0] half;
  bit [31:0] magnitude;

  bits = $realtobits(value);
  sign = bits[63];
  if (bits[62:52] == 0) return {sign, 31'd0};
  if (bits[62:52] == 11'h7FF) return bits[51:0] != 0 ? FP32_QNAN : {sign, 31'h7F80_0000};
  exponent = int'(bits[62:52]) - 1023 + 127;
  mantissa = {1'b1, bits[51:0]};

  // Keep 24 bits for a normal result, fewer for a subnormal one
  shift = 29;
  if (exponent < 1) shift = 29 + 1 - exponent;
  if (shift > 52) return {sign, 31'd0};
  kept = mantissa >> shift;
  dropped = mantissa & ((53'd1 << shift) - 1);
  half = 53'd1 << (shift - 1);
  if (dropped > half || (dropped == half && kept[0])) kept = kept + 1;

  if (exponent < 1) begin
    magnitude = kept[31:0];
  end else begin
    if (kept[24]) begin
      kept = kept >> 1;
      exponent = exponent + 1;
    end
    if (exponent >= 255) return {sign, 31'h7F80_0000};
    magnitude = {1'b0, exponent[7:0], kept[22:0]};
  end
  return {sign, magnitude[30:0]};
endfunction

function automatic real fp32_to_real(fp32_t value);
  bit [63:0] bits;
  int exponent;
  real magnitude;
  if (value[30:23] == 8'hFF) begin
    bits = {value[31], 11'h7FF, value[22:0], 29'd0};
    return $bitstoreal(bits);
  end
  if (value[30:23] == 0) begin
    magnitude = real'(value[22:0]) * (2.0 ** -149);
  end else begin
    exponent  = int'(value[30:23]) - 127;
    magnitude = (1.0 + real'(value[22:0]) / 8388608.0) * (2.0 ** exponent);
  end
  return value[31] ? -magnitude : magnitude;
endfunction

// Random fp32 with a biased exponent in [low, high]
function automatic fp32_t fp32_random(int unsigned low, int unsigned high);
  bit [7:0] exponent;
  exponent = 8'(low + ($urandom % (high - low + 1)));
  return {1'($urandom), exponent, 23'($urandom)};
endfunction

function automatic fp32_t fp32_random_subnormal();
  bit [22:0] mantissa;
  mantissa = 23'($urandom);
  if (mantissa == 0) mantissa = 1;
  return {1'($urandom), 8'd0, mantissa};
endfunction

// Cycle count, written by the testbench top on every falling edge
longint unsigned tb_cycle;
// Handshakes seen on any port, read by the watchdog
longint unsigned tb_progress;

// Check bookkeeping shared by every component
class ina_report;
  static int unsigned passed;
  static int unsigned failed;
  static int unsigned print_limit = 20;

  static function void pass();
    passed++;
  endfunction

  static function void fail(string what);
    failed++;
    if (failed <= print_limit) $display("[%0d] FAIL %s", tb_cycle, what);
    else if (failed == print_limit + 1)
      $display("[%0d] further failures are counted only", tb_cycle);
  endfunction

  static function void check(bit condition, string what);
    if (condition) pass();
    else fail(what);
  endfunction

  static function void note(string what);
    $display("[%0d] %s", tb_cycle, what);
  endfunction
endclass
