package vdf_unpack_pkg;

  import vdf_pkg::*;

  // BID converter tables
  localparam int CONVERT_BIN_W = BID_COEF_W_D128;
  localparam int CONVERT_DIGITS = DIGITS;

  // A column sum is split into a high and a low part, which the tables turn into three BCD
  // digits and into a units digit with a tens count of 0 to 3.
  localparam int HIGH_TABLE_W = 5;
  localparam int LOW_TABLE_W = 5;
  localparam int HIGH_ENTRY_W = 12;
  localparam int LOW_ENTRY_W = 6;

  // The binary64 significand is shifted by the fine part of its exponent, which is the low
  // FINE_W bits of the biased exponent plus FINE_OFFSET and wraps at FINE_WRAP.
  localparam int FINE_W = vdf_bin_pkg::B2D_FINE_W;
  localparam int FINE_STEP = 2 ** FINE_W;
  localparam int FINE_OFFSET = FINE_STEP - (B64_BIAS + B64_FRAC_W) % FINE_STEP;
  localparam int FINE_WRAP = FINE_STEP - FINE_OFFSET;
  localparam int SCALED_W = B64_PREC + FINE_OFFSET + FINE_STEP - 1;
  localparam int SHIFTED_W = B64_PREC + FINE_STEP - 1;
  localparam int SHIFTED_DIGITS = vdf_bin_pkg::B2D_SOURCE_DIGITS;

  typedef logic [SHIFTED_W-1:0] shifted_t;
  typedef logic [CONVERT_BIN_W-1:0][4*CONVERT_DIGITS-1:0] weight_t;
  typedef logic [2**HIGH_TABLE_W-1:0][HIGH_ENTRY_W-1:0] high_table_t;
  typedef logic [2**LOW_TABLE_W-1:0][LOW_ENTRY_W-1:0] low_table_t;

  // BCD digits of 2^k
  function automatic weight_t pow2_weights();
    weight_t weights;
    logic [4*CONVERT_DIGITS-1:0] power;
    logic [4:0] doubled;
    logic carry;
    power = '0;
    power[0] = 1'b1;
    for (int k = 0; k < CONVERT_BIN_W; k++) begin
      weights[k] = power;
      carry = 1'b0;
      for (int d = 0; d < CONVERT_DIGITS; d++) begin
        doubled = {power[4*d+:4], carry};
        carry = doubled >= 5'd10;
        power[4*d+:4] = carry ? 4'(doubled - 5'd10) : doubled[3:0];
      end
    end
    return weights;
  endfunction

  // high and low part tables
  function automatic high_table_t high_digits();
    high_table_t table_value;
    for (int v = 0; v < 2 ** HIGH_TABLE_W; v++) begin
      table_value[v] = {
        4'((2 ** LOW_TABLE_W * v) / 100),
        4'((2 ** LOW_TABLE_W * v) / 10 % 10),
        4'(2 ** LOW_TABLE_W * v % 10)
      };
    end
    return table_value;
  endfunction

  function automatic low_table_t low_digits();
    low_table_t table_value;
    for (int v = 0; v < 2 ** LOW_TABLE_W; v++) begin
      table_value[v] = {2'(v / 10), 4'(v % 10)};
    end
    return table_value;
  endfunction

endpackage
