module vdf_div_final
  import vdf_div_pkg::*;
(
    input  frame_t i_residual,
    input  work_t  i_divisor,
    input  frame_t i_remainder,
    input  logic   i_odd,
    output logic   o_negative,
    output logic   o_zero,
    output frame_t o_remainder,
    output logic   o_round_up,
    output frame_t o_complement
);

  // residual sign and zero, without a carry chain
  assign o_negative = signed_digits_negative(i_residual);
  assign o_zero = i_residual == '0;

  // truncated remainder, adding the divisor back to a negative residual
  frame_t residual_plus;
  frame_t residual_conv;
  frame_t residual_plus_conv;
  /* verilator lint_off UNUSEDSIGNAL */
  logic   plus_overflow;
  logic   conv_carry;
  logic   conv_nine;
  logic   plus_carry;
  logic   plus_nine;
  /* verilator lint_on UNUSEDSIGNAL */

  vdf_div_step u_plus (
      .i_residual       (i_residual),
      .i_shift          (1'b0),
      .i_base           (i_divisor),
      .i_pointer        ('0),
      .i_positive_select('0),
      .i_negative_select(DIGIT_MAX'(1)),
      .o_residual       (residual_plus),
      .o_overflow       (plus_overflow)
  );

  vdf_bcd_add #(
      .NUM_DIGITS(FRAME_DIGITS)
  ) u_conv (
      .i_x       (positive_part(i_residual)),
      .i_y       (nines_complement(negative_part(i_residual))),
      .i_carry   (1'b1),
      .o_sum     (residual_conv),
      .o_carry   (conv_carry),
      .o_all_nine(conv_nine)
  );

  vdf_bcd_add #(
      .NUM_DIGITS(FRAME_DIGITS)
  ) u_plus_conv (
      .i_x       (positive_part(residual_plus)),
      .i_y       (nines_complement(negative_part(residual_plus))),
      .i_carry   (1'b1),
      .o_sum     (residual_plus_conv),
      .o_carry   (plus_carry),
      .o_all_nine(plus_nine)
  );

  assign o_remainder = o_negative ? residual_plus_conv : residual_conv;

  // nearest integer quotient, comparing twice the remainder with the divisor
  frame_t divisor;
  // twice the remainder is below twice the divisor, so its top digit is zero
  /* verilator lint_off UNUSEDSIGNAL */
  work_t  twice;
  logic   twice_nine;
  logic   less_carry;
  logic   less_nine;
  /* verilator lint_on UNUSEDSIGNAL */
  frame_t twice_less;
  logic   twice_at_least;

  assign divisor = i_divisor[FRAME_W-1:0];
  assign twice   = double_digits(i_remainder);

  vdf_bcd_add #(
      .NUM_DIGITS(FRAME_DIGITS)
  ) u_twice (
      .i_x       (twice[FRAME_W-1:0]),
      .i_y       (nines_complement(divisor)),
      .i_carry   (1'b1),
      .o_sum     (twice_less),
      .o_carry   (twice_at_least),
      .o_all_nine(twice_nine)
  );

  vdf_bcd_add #(
      .NUM_DIGITS(FRAME_DIGITS)
  ) u_less (
      .i_x       (divisor),
      .i_y       (nines_complement(i_remainder)),
      .i_carry   (1'b1),
      .o_sum     (o_complement),
      .o_carry   (less_carry),
      .o_all_nine(less_nine)
  );

  assign o_round_up = twice_at_least && (twice_less != '0 || i_odd);

endmodule
