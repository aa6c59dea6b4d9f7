package vdf_unpack_pkg;

  import vdf_pkg::*;

  // BID converter tables
  localparam int CONVERT_BIN_W = BID_COEF_W_D128;
  localparam int CONVERT_DIGITS = DIGITS;

  // high part table width
  localparam int HIGH_TABLE_W = 5;

  typedef logic [CONVERT_BIN_W-1:0][4*CONVERT_DIGITS-1:0] weight_t;
  typedef logic [2**HIGH_TABLE_W-1:0][11:0] high_table_t;
  typedef logic [31:0][5:0] low_table_t;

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
      table_value[v] = {4'((32 * v) / 100), 4'((32 * v) / 10 % 10), 4'(32 * v % 10)};
    end
    return table_value;
  endfunction

  function automatic low_table_t low_digits();
    low_table_t table_value;
    for (int v = 0; v < 32; v++) begin
      table_value[v] = {2'(v / 10), 4'(v % 10)};
    end
    return table_value;
  endfunction

endpackage
