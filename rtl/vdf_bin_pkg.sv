package vdf_bin_pkg;

  import vdf_pkg::*;

  // scaled constants of the product, in BCD digits, applied in passes of MUL_B_DIGITS
  localparam int BIN_CONST_DIGITS = 48;
  localparam int BIN_SCALE_W = 12;

  // binary64 to decimal64: the binary exponent is split into 32 * coarse + fine
  localparam int B2D_FINE_W = 5;
  localparam int B2D_COARSE_MIN = -34;
  localparam int B2D_ENTRIES = 65;
  localparam int B2D_INDEX_W = 7;

  // decimal64 to binary64: the decimal exponent of the leading digit, less its minimum, is split into
  // 16 * coarse + fine, and the coarse part scales by ten to D2B_STEP * coarse + D2B_EXP_BASE
  localparam int D2B_FINE_W = 4;
  localparam int D2B_STEP = 2 ** D2B_FINE_W;
  localparam int D2B_EXP10_MIN = QMIN_D64;
  localparam int D2B_ENTRIES = 49;
  localparam int D2B_INDEX_W = 6;
  localparam int D2B_LEAD_W = 10;

  // digit positions of the scaled product P; a binary source coefficient is below 2^84 < 10^26,
  // and a decimal one is shifted to 18 + fine digits
  localparam int B2D_SOURCE_DIGITS = 26;
  localparam int D2B_NORM_DIGITS = DIGITS_D64 + 2;
  localparam int BIN_WINDOW_DIGITS = DIGITS_D64 + 2;
  localparam int B2D_NOISE_DIGITS = B2D_SOURCE_DIGITS + 1;
  localparam int D2B_NOISE_DIGITS = D2B_NORM_DIGITS + 1;
  localparam int D2B_N_DIGITS = 2 * DIGITS_D64 + 1;
  localparam int BIN_SHIFT_W = 6;
  localparam int BIN_LEAD_W = 5;

  // only the table generator reads the exponent base
  /* verilator lint_off UNUSEDPARAM */
  localparam int D2B_EXP_BASE = QMIN_D64 - (D2B_NORM_DIGITS - 1);
  /* verilator lint_on UNUSEDPARAM */

  // datapath widths of vdf_bin, in digits
  localparam int BIN_PASS_CONST_DIGITS = BIN_PASSES * MUL_B_DIGITS;
  localparam int BIN_SUM_DIGITS = BIN_CONST_DIGITS + D2B_N_DIGITS - D2B_NOISE_DIGITS;
  localparam int BIN_EXTRACT_DIGITS = D2B_N_DIGITS + BIN_WINDOW_DIGITS;

  typedef logic [4*BIN_CONST_DIGITS-1:0] bin_const_t;
  typedef logic signed [BIN_SCALE_W-1:0] bin_scale_t;
  typedef logic [B2D_INDEX_W-1:0] b2d_index_t;
  typedef logic [D2B_INDEX_W-1:0] d2b_index_t;
  typedef logic [4*B2D_SOURCE_DIGITS-1:0] source_t;
  typedef logic [4*BIN_PASS_CONST_DIGITS-1:0] pass_const_t;
  typedef logic [4*BIN_SUM_DIGITS-1:0] sum_t;
  typedef logic [4*BIN_EXTRACT_DIGITS-1:0] extract_t;

  // what a conversion keeps from its input to its rounding record
  typedef struct packed {
    tag_t tag;
    cb_idx_t cb_idx;
    logic dst_en;
    reg_t dst;
    logic bid;
    rmode_e rmode;
    logic to_bin;
    logic sign;
    cls_e cls;
    logic [D2B_FINE_W-1:0] fine;
    bin_scale_t scale;
    logic check_error;
  } bin_meta_t;

endpackage
