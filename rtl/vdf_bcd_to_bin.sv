module vdf_bcd_to_bin
  import vdf_pkg::*;
  import vdf_round_pkg::*;
(
    input  logic                 i_clk,
    // only the assertions use the reset, since the datapath keeps no control state
    input  logic                 i_rst_n,
    input  logic                 i_load,
    input  bcd_t                 i_bcd,
    input  logic                 i_carry,
    input  logic                 i_negate,
    output logic [BIN_LOW_W-1:0] o_low,
    output logic [    BIN_W-1:0] o_bin
);

  localparam int PAIRS = DIGITS / 2;
  localparam int LOW_PAIRS = BIN_LOW_DIGITS / 2;
  localparam int PAIR_W = 7;

  function automatic logic [BIN_W-1:0] hundred_power(int exponent);
    logic [BIN_W-1:0] value;
    value = 1;
    for (int i = 0; i < exponent; i++) value = value * 100;
    return value;
  endfunction

  // signed-digit constant recoding
  function automatic logic [BIN_W-1:0] signed_digits(logic [BIN_W-1:0] value, logic negative);
    logic [BIN_W+1:0] rest;
    logic [BIN_W-1:0] digits;
    rest   = (BIN_W + 2)'(value);
    digits = '0;
    for (int i = 0; i < BIN_W; i++) begin
      if (rest[0] && rest[1]) begin
        digits[i] = negative;
        rest = rest + 1;
      end else if (rest[0]) begin
        digits[i] = !negative;
        rest = rest - 1;
      end
      rest = rest >> 1;
    end
    return digits;
  endfunction

  // complement offset constant
  function automatic logic [BIN_W-1:0] complement_offset(logic [BIN_W-1:0] minus, int width);
    logic [BIN_W-1:0] offset;
    offset = '0;
    for (int i = 0; i < BIN_W; i++) begin
      if (minus[i]) offset = offset - (((BIN_W'(1) << width) - 1) << i);
    end
    return offset;
  endfunction

  localparam logic [BIN_W-1:0] COMBINE_PLUS = signed_digits(hundred_power(LOW_PAIRS), 1'b0);
  localparam logic [BIN_W-1:0] COMBINE_MINUS = signed_digits(hundred_power(LOW_PAIRS), 1'b1);
  localparam logic [BIN_W-1:0] COMBINE_OFFSET = complement_offset(COMBINE_MINUS, BIN_HIGH_W);
  localparam logic [BIN_W-1:0] NEGATE_OFFSET = COMBINE_OFFSET - ten_power(DIGITS);

  // A negated value is converted from the nine's complement of its digits, with the carry
  // inverted and 10^34 taken off in the combining sum, so no adder follows the last stage.
  bcd_t digits;
  logic carry;
  logic negate_r;

  for (genvar d = 0; d < DIGITS; d++) begin : g_nines
    assign digits[4*d+:4] = i_negate ? 4'd9 - i_bcd[4*d+:4] : i_bcd[4*d+:4];
  end

  assign carry = i_carry ^ i_negate;

  logic [BIN_HIGH_W-1:0] weighted[PAIRS];
  logic [BIN_LOW_W-1:0] low_sum;
  logic [BIN_HIGH_W-1:0] high_sum;
  logic [BIN_LOW_W-1:0] low_r;
  logic [BIN_HIGH_W-1:0] high_r;
  logic [BIN_HIGH_W-1:0] high_inverted;

  // digit pairs weighted by 100^k
  for (genvar k = 0; k < PAIRS; k++) begin : g_pair
    localparam int POWER = k < LOW_PAIRS ? k : k - LOW_PAIRS;
    localparam logic [BIN_W-1:0] PLUS = signed_digits(hundred_power(POWER), 1'b0);
    localparam logic [BIN_W-1:0] MINUS = signed_digits(hundred_power(POWER), 1'b1);
    localparam logic [BIN_W-1:0] OFFSET = complement_offset(MINUS, PAIR_W);
    logic [PAIR_W-1:0] upper;
    logic [PAIR_W-1:0] lower;
    logic [PAIR_W-1:0] pair;
    logic [PAIR_W-1:0] pair_inverted;

    assign upper = PAIR_W'(digits[8*k+4+:4]);
    assign lower = PAIR_W'(digits[8*k+:4]);
    assign pair = (upper << 3) + (upper << 1) + lower;
    assign pair_inverted = ~pair;

    always_comb begin
      weighted[k] = BIN_HIGH_W'(OFFSET);
      for (int i = 0; i < BIN_HIGH_W; i++) begin
        if (PLUS[i]) weighted[k] = weighted[k] + (BIN_HIGH_W'(pair) << i);
        if (MINUS[i]) weighted[k] = weighted[k] + (BIN_HIGH_W'(pair_inverted) << i);
      end
    end
  end

  // low and high sums
  always_comb begin
    low_sum = BIN_LOW_W'(carry);
    for (int k = 0; k < LOW_PAIRS; k++) low_sum = low_sum + BIN_LOW_W'(weighted[k]);
    high_sum = '0;
    for (int k = LOW_PAIRS; k < PAIRS; k++) high_sum = high_sum + weighted[k];
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      low_r    <= low_sum;
      high_r   <= high_sum;
      negate_r <= i_negate;
    end
  end

  assign high_inverted = ~high_r;

  always_comb begin
    o_bin = BIN_W'(low_r) + (negate_r ? NEGATE_OFFSET : COMBINE_OFFSET);
    for (int i = 0; i < BIN_W; i++) begin
      if (COMBINE_PLUS[i]) o_bin = o_bin + (BIN_W'(high_r) << i);
      if (COMBINE_MINUS[i]) o_bin = o_bin + (BIN_W'(high_inverted) << i);
    end
  end

  assign o_low = low_sum;

`ifndef SYNTHESIS
  function automatic logic [BIN_W-1:0] bcd_value(bcd_t value);
    logic [BIN_W-1:0] sum;
    sum = '0;
    for (int d = DIGITS - 1; d >= 0; d--) sum = sum * 10 + BIN_W'(value[4*d+:4]);
    return sum;
  endfunction

  logic [BIN_W-1:0] magnitude;
  logic [BIN_W-1:0] expected;

  assign magnitude = bcd_value(i_bcd) + BIN_W'(i_carry);
  assign expected  = i_negate ? -magnitude : magnitude;

  a_digits_bcd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> bcd_valid(
      bcd_wide_t'(i_bcd), DIGITS
  ));

  a_binary_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |=> o_bin == $past(expected));
`endif

endmodule
