module vdf_div_final
  import vdf_pkg::*;
  import vdf_div_pkg::*;
(
    input  frame_t                  i_residual,
    input  frame_t                  i_divisor,
    input  frame_t                  i_twice,
    input  digit_t                  i_twice_top,
    input  logic   [TRANSFER_W-1:0] i_twice_carry,
    input  logic                    i_negative,
    input  logic                    i_odd,
    output logic                    o_negative,
    output logic                    o_zero,
    output logic                    o_round_up,
    output frame_t                  o_remainder
);

  // carry-free residual sign and zero
  assign o_negative = signed_digits_negative(WORK_W'(i_residual));
  assign o_zero = i_residual == '0;

  // twice the remainder against d
  logic twice_negative;
  logic twice_zero;

  always_comb begin
    if (i_twice_carry != '0) begin
      twice_negative = i_twice_carry[TRANSFER_W-1];
      twice_zero = 1'b0;
    end else begin
      twice_negative = signed_digits_negative({i_twice_top, i_twice});
      twice_zero = i_twice_top == '0 && i_twice == '0;
    end
  end

  // round half to even
  assign o_round_up = !twice_zero && !twice_negative || twice_zero && i_odd;

  // remainder result, carry free
  logic      negate;
  logic      add;
  frame_t    chosen;
  transfer_t transfer[FRAME_DIGITS+1];

  assign negate = o_round_up;
  assign add = o_round_up ^ i_negative;
  assign transfer[0] = '0;

  for (genvar i = 0; i < FRAME_DIGITS; i++) begin : g_column
    column_t residual_digit;
    column_t sum;

    assign residual_digit = column_t'($signed(i_residual[4*i+:4]));
    assign sum = (negate ? -residual_digit : residual_digit) +
        (add ? column_t'(i_divisor[4*i+:4]) : '0);
    assign transfer[i+1] = column_transfer(sum);
    assign chosen[4*i+:4] = column_digit(sum, transfer[i]);
  end

  // chosen result from signed digits to BCD
  // the result lies in 0..d, so no transfer leaves the top column and the carry out is set
  /* verilator lint_off UNUSEDSIGNAL */
  logic top_transfer;
  logic convert_carry;
  logic convert_nine;
  /* verilator lint_on UNUSEDSIGNAL */

  assign top_transfer = transfer[FRAME_DIGITS] != '0;

  vdf_bcd_add #(
      .NUM_DIGITS(FRAME_DIGITS)
  ) u_convert (
      .i_x       (positive_part(chosen)),
      .i_y       (frame_t'(nines_complement(bcd_wide_t'(negative_part(chosen))))),
      .i_carry   (1'b1),
      .o_sum     (o_remainder),
      .o_carry   (convert_carry),
      .o_all_nine(convert_nine)
  );

endmodule
