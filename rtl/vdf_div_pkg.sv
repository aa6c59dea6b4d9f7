package vdf_div_pkg;

  import vdf_pkg::*;

  // digit i of the residual frame has weight 10^(i-34), which gives the top digit a weight of 10
  localparam int FRAME_DIGITS = RND_DIGITS;
  localparam int WORK_DIGITS = FRAME_DIGITS + 1;
  localparam int FRAME_W = FRAME_DIGITS * 4;
  localparam int WORK_W = WORK_DIGITS * 4;
  localparam int UNIT_INDEX = FRAME_DIGITS - 2;

  localparam int ESTIMATE_DIGITS = 5;
  localparam int ESTIMATE_W = 18;
  localparam int DIGIT_MAX = 9;
  localparam int STEP_COUNT_W = 14;
  localparam int WIDE_EXP_W = EXP_W + 2;
  localparam int COLUMN_W = 6;
  localparam int TRANSFER_W = 3;

  // iterations and shifts by format
  localparam int DIV_DIGITS_D64 = DIGITS_D64 + 2;
  localparam int DIV_DIGITS_D128 = DIGITS + 2;
  localparam int ROOT_STEPS_D64 = DIGITS_D64 - 1;
  localparam int ROOT_STEPS_D128 = DIGITS - 1;
  localparam int REM_SHIFT_D64 = FRAME_DIGITS - DIV_DIGITS_D64;

  typedef logic [FRAME_W-1:0] frame_t;
  typedef logic [WORK_W-1:0] work_t;
  typedef logic signed [ESTIMATE_W-1:0] estimate_t;
  typedef logic [STEP_COUNT_W-1:0] step_count_t;
  typedef logic signed [WIDE_EXP_W-1:0] wide_exp_t;
  typedef logic [FRAME_DIGITS-1:0] pointer_t;
  typedef estimate_t [DIGIT_MAX-1:0] thresholds_t;

  // signed-digit column and its transfer to the next
  typedef logic signed [COLUMN_W-1:0] column_t;
  typedef logic signed [TRANSFER_W-1:0] transfer_t;

  // digit multiples and square
  typedef struct packed {
    logic   five_subtract;
    logic   five_add;
    logic   ten_subtract;
    logic   ten_add;
    logic   one_subtract;
    logic   one_add;
    logic   two_subtract;
    logic   two_add;
    digit_t square_tens;
    digit_t square_ones;
  } steer_t;

  typedef enum logic [2:0] {
    ST_IDLE = 3'd0,
    ST_NORM = 3'd1,
    ST_SETUP = 3'd2,
    ST_ROOT = 3'd3,
    ST_ITER = 3'd4,
    ST_FINAL = 3'd5,
    ST_REM_ROUND = 3'd6,
    ST_REQ = 3'd7
  } div_state_e;

  // carry-free signed-digit recoding
  function automatic frame_t to_signed_digits(frame_t conventional);
    frame_t result;
    logic   carry;
    carry = 1'b0;
    for (int i = 0; i < FRAME_DIGITS; i++) begin
      logic [3:0] digit;
      digit = conventional[4*i+:4];
      result[4*i+:4] = (digit >= 4'd5 ? digit - 4'd10 : digit) + {3'b000, carry};
      carry = digit >= 4'd5;
    end
    return result;
  endfunction

  // BCD doubling
  function automatic work_t double_digits(frame_t value);
    work_t result;
    for (int i = 0; i < WORK_DIGITS; i++) begin
      logic [3:0] digit;
      logic [4:0] twice;
      logic carry;
      digit = i < FRAME_DIGITS ? value[4*i+:4] : 4'd0;
      carry = i > 0 && value[4*(i-1)+:4] >= 4'd5;
      twice = {digit, 1'b0};
      result[4*i+:4] = (twice >= 5'd10 ? 4'(twice - 5'd10) : twice[3:0]) + {3'b000, carry};
    end
    return result;
  endfunction

  // signed-digit positive and negative parts
  function automatic frame_t positive_part(frame_t value);
    frame_t result;
    for (int i = 0; i < FRAME_DIGITS; i++) begin
      result[4*i+:4] = value[4*i+3] ? 4'd0 : value[4*i+:4];
    end
    return result;
  endfunction

  function automatic frame_t negative_part(frame_t value);
    frame_t result;
    for (int i = 0; i < FRAME_DIGITS; i++) begin
      result[4*i+:4] = value[4*i+3] ? 4'd0 - value[4*i+:4] : 4'd0;
    end
    return result;
  endfunction

  // signed-digit sign by tree
  function automatic logic signed_digits_negative(work_t value);
    logic [WORK_DIGITS-1:0] nonzero;
    logic [WORK_DIGITS-1:0] negative;
    for (int i = 0; i < WORK_DIGITS; i++) begin
      nonzero[i]  = value[4*i+:4] != 4'd0;
      negative[i] = value[4*i+3];
    end
    for (int span = 1; span < WORK_DIGITS; span = span * 2) begin
      for (int i = 0; i + span < WORK_DIGITS; i = i + 2 * span) begin
        negative[i] = nonzero[i+span] ? negative[i+span] : negative[i];
        nonzero[i]  = nonzero[i] || nonzero[i+span];
      end
    end
    return negative[0];
  endfunction

  // column transfer in -2..2
  function automatic transfer_t column_transfer(column_t sum);
    if (sum >= 6'sd15) return 3'sd2;
    if (sum >= 6'sd5) return 3'sd1;
    if (sum >= -6'sd4) return 3'sd0;
    if (sum >= -6'sd14) return -3'sd1;
    return -3'sd2;
  endfunction

  // column digit in -7..7
  function automatic digit_t column_digit(column_t sum, transfer_t carry);
    return 4'(sum - 6'sd10 * 6'(column_transfer(sum)) + 6'(carry));
  endfunction

  // selection constants (2k-1)*dt
  function automatic thresholds_t make_thresholds(estimate_t divisor_top);
    thresholds_t result;
    for (int k = 1; k <= DIGIT_MAX; k++) result[k-1] = estimate_t'(2 * k - 1) * divisor_top;
    return result;
  endfunction

endpackage
