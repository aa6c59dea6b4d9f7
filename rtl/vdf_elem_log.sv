module vdf_elem_log
  import vdf_pkg::*;
  import vdf_elem_pkg::*;
#(
    parameter int INDEX_W = 7,
    parameter int EST_DIGITS = 5,
    parameter int B_DIGITS = ELEM_R_A_FRAC + 5
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                    i_clear,
    input logic                    i_log10,
    input logic [     INDEX_W-1:0] i_index,
    input logic [     INDEX_W-1:0] i_sigma,
    input logic [4*EST_DIGITS-1:0] i_west,

    // digit selection and accumulation
    input  logic                         i_select,
    input  logic                         i_apply,
    output logic signed [           4:0] o_digit,
    input  logic                         i_add_valid,
    input  logic        [4*B_DIGITS-1:0] i_addend,
    input  logic                         i_addend_negate,
    input  logic                         i_init,
    input  logic                         i_unit,
    input  logic        [           7:0] i_first_index,
    input  logic                         i_k_valid,
    input  logic        [          19:0] i_k_digits,
    input  logic                         i_k_negative,

    // result
    input  logic                  i_resolve,
    input  logic                  i_settle,
    output logic [4*B_DIGITS-1:0] o_magnitude,
    output logic                  o_negative
);

  localparam int B_BITS = 4 * B_DIGITS;
  localparam int T_DIGITS = ELEM_R_T_FRAC + 2;
  localparam int FILL_DIGITS = 3 * B_DIGITS;
  localparam int HALF_UNIT = 5000;
  localparam int SLOW_BIAS = 5;
  localparam int FAST_BIAS = 56;
  localparam int HALF_STEPS = 18;
  localparam int SHADOW_FIRST = 4;

  typedef logic [B_BITS-1:0] acc_t;

  // one carry-save step, a subtraction as the nine's complement with the free carry slot set
  function automatic logic [B_DIGITS+B_DIGITS*4-1:0] cs_add(acc_t sum, logic [B_DIGITS-1:0] carry,
                                                            acc_t value, logic subtract);
    acc_t sum_out;
    logic [B_DIGITS-1:0] carry_out;
    carry_out = '0;
    carry_out[0] = subtract;
    for (int i = 0; i < B_DIGITS; i++) begin
      logic [4:0] total;
      logic [3:0] digit;
      digit = subtract ? 4'd9 - value[4*i+:4] : value[4*i+:4];
      total = {1'b0, sum[4*i+:4]} + {1'b0, digit} + 5'(carry[i]);
      if (total >= 5'd10) begin
        sum_out[4*i+:4] = 4'(total - 5'd10);
        if (i < B_DIGITS - 1) carry_out[i+1] = 1'b1;
      end else begin
        sum_out[4*i+:4] = total[3:0];
      end
    end
    return {carry_out, sum_out};
  endfunction

  // table term times 10^-shift in the accumulator frame, floor of a negative term
  function automatic acc_t align(elem_r_t_t term, int shift);
    logic [4*(FILL_DIGITS+T_DIGITS+1)-1:0] wide;
    logic [3:0] fill;
    fill = term[4*T_DIGITS-1-:4] >= 4'd5 ? 4'd9 : 4'd0;
    wide = {{FILL_DIGITS{fill}}, term, 4'd0};
    return acc_t'(wide >> (4 * shift));
  endfunction

  // estimate of W as a signed count of 10^-3
  int west_value;

  always_comb begin
    west_value = 0;
    for (int i = EST_DIGITS - 1; i >= 0; i--) west_value = west_value * 10 + int'(i_west[4*i+:4]);
    if (i_west[4*EST_DIGITS-1-:4] >= 4'd5) west_value = west_value - 100000;
  end

  // digit selection, rounding against half-unit thresholds in units of 10^-4
  logic signed [4:0] digit_r;
  logic signed [4:0] digit_nxt;
  int rounded_value;
  int count;

  always_comb begin
    if (i_select) rounded_value = 10 * west_value + SLOW_BIAS;
    else rounded_value = 100 * (west_value + 1000 * int'(digit_r)) + FAST_BIAS;
    count = 0;
    for (int h = 0; h < HALF_STEPS; h++) begin
      int threshold;
      if (i_select && int'(i_index) == 2) threshold = ELEM_R_THR_LOG2[h];
      else threshold = (2 * h - 17) * HALF_UNIT;
      if (rounded_value >= threshold) count++;
    end
    digit_nxt = 5'(9 - count);
  end

  always_ff @(posedge i_clk) begin
    if (i_select || i_apply) digit_r <= digit_nxt;
  end

  assign o_digit = digit_r;

  // accumulator B = k ln10 - A (or k - A), 5 integer digits
  acc_t acc_sum_r;
  logic [B_DIGITS-1:0] acc_carry_r;
  acc_t acc_sum_nxt;
  logic [B_DIGITS-1:0] acc_carry_nxt;
  logic series;
  int term_shift;

  assign series = int'(i_index) > ELEM_R_J_TABLE;
  assign term_shift = int'(i_index) - int'(i_sigma);

  always_comb begin
    acc_sum_nxt   = acc_sum_r;
    acc_carry_nxt = acc_carry_r;
    if (i_add_valid)
      {acc_carry_nxt, acc_sum_nxt} = cs_add(acc_sum_nxt, acc_carry_nxt, i_addend, i_addend_negate);
    if (i_unit) begin
      {acc_carry_nxt, acc_sum_nxt} =
          cs_add(acc_sum_nxt, acc_carry_nxt, acc_t'(1) << (4 * ELEM_R_A_FRAC), 1'b0);
    end
    if (i_init) begin
      {acc_carry_nxt, acc_sum_nxt} = cs_add(
          acc_sum_nxt, acc_carry_nxt, align(elem_r_log_first(i_log10, i_first_index), 0), 1'b1);
      if (i_k_valid) begin
        {acc_carry_nxt, acc_sum_nxt} = cs_add(
            acc_sum_nxt, acc_carry_nxt, acc_t'(i_k_digits) << (4 * ELEM_R_A_FRAC), i_k_negative);
      end
    end
    if (i_apply) begin
      if (!series) begin
        {acc_carry_nxt, acc_sum_nxt} =
            cs_add(acc_sum_nxt, acc_carry_nxt,
                   align(elem_r_tbl(i_log10, i_index, digit_r), term_shift), 1'b1);
      end else begin
        {acc_carry_nxt, acc_sum_nxt} = cs_add(
            acc_sum_nxt, acc_carry_nxt, align(elem_r_lin(i_log10, digit_r), term_shift), 1'b1);
        {acc_carry_nxt, acc_sum_nxt} = cs_add(
          acc_sum_nxt,
          acc_carry_nxt,
          align(
            elem_r_quad(i_log10, digit_r), term_shift + int'(i_index)
          ),
          1'b0
        );
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      acc_sum_r   <= '0;
      acc_carry_r <= '0;
    end else begin
      acc_sum_r   <= acc_sum_nxt;
      acc_carry_r <= acc_carry_nxt;
    end
  end

  // resolve, then take the magnitude
  acc_t carry_digits;
  acc_t resolved;
  acc_t resolved_r;
  acc_t negated;
  acc_t magnitude_r;
  logic negative_r;
  // both sums wrap modulo the accumulator width
  /* verilator lint_off UNUSEDSIGNAL */
  logic resolve_carry;
  logic resolve_nine;
  logic negate_carry;
  logic negate_nine;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    carry_digits = '0;
    for (int i = 0; i < B_DIGITS; i++) carry_digits[4*i] = acc_carry_r[i];
  end

  vdf_bcd_add #(
      .NUM_DIGITS(B_DIGITS)
  ) u_resolve (
      .i_x       (acc_sum_r),
      .i_y       (carry_digits),
      .i_carry   (1'b0),
      .o_sum     (resolved),
      .o_carry   (resolve_carry),
      .o_all_nine(resolve_nine)
  );

  acc_t negated_in;

  always_comb begin
    for (int i = 0; i < B_DIGITS; i++) negated_in[4*i+:4] = 4'd9 - resolved_r[4*i+:4];
  end

  vdf_bcd_add #(
      .NUM_DIGITS(B_DIGITS)
  ) u_negate (
      .i_x       (negated_in),
      .i_y       ('0),
      .i_carry   (1'b1),
      .o_sum     (negated),
      .o_carry   (negate_carry),
      .o_all_nine(negate_nine)
  );

  always_ff @(posedge i_clk) begin
    if (i_resolve) resolved_r <= resolved;
    if (i_settle) begin
      negative_r  <= resolved_r[B_BITS-1-:4] >= 4'd5;
      magnitude_r <= resolved_r[B_BITS-1-:4] >= 4'd5 ? negated : resolved_r;
    end
  end

  assign o_magnitude = magnitude_r;
  assign o_negative  = negative_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_select && i_apply));

  // the digit stays inside -9..9 without clamping
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_select |-> (i_index == INDEX_W'(2) ? 1'b1 :
                    rounded_value > -19 * HALF_UNIT && rounded_value < 19 * HALF_UNIT));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_apply && int'(i_index) >= SHADOW_FIRST |->
      rounded_value > -19 * HALF_UNIT && rounded_value < 19 * HALF_UNIT);
`endif

endmodule
