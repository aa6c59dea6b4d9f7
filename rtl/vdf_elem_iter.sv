module vdf_elem_iter
  import vdf_pkg::*;
  import vdf_elem_pkg::*;
#(
    parameter int ITER_INDEX_W   = 7,
    parameter int LOG_EST_DIGITS = 5
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                           i_clear,
    input logic                           i_add_valid,
    input elem_r_w_t                      i_addend,
    input logic                           i_first,
    input logic                           i_step,
    input logic        [ITER_INDEX_W-1:0] i_index,
    input logic                           i_settle,
    input logic                           i_correct,
    input logic                           i_log_step,
    input logic signed [             4:0] i_log_digit,

    output logic [4*LOG_EST_DIGITS-1:0] o_west,
    output elem_r_e_t o_e
);

  localparam int WD = ELEM_R_W_DIGITS;
  localparam int ED = ELEM_R_E_DIGITS;
  localparam int W_BITS = 4 * WD;
  localparam int E_BITS = 4 * ED;
  localparam int FIRST_DIGITS = 3;
  localparam int SELECT_DIGITS = 4;

  function automatic elem_r_e_t nines_e(elem_r_e_t value);
    elem_r_e_t result;
    for (int i = 0; i < ED; i++) result[4*i+:4] = 4'd9 - value[4*i+:4];
    return result;
  endfunction

  // one carry-save step, a subtraction as the nine's complement with the free carry slot set
  function automatic logic [WD+WD*4-1:0] cs_add(elem_r_w_t sum, logic [WD-1:0] carry,
                                                elem_r_w_t value, logic subtract);
    elem_r_w_t sum_out;
    logic [WD-1:0] carry_out;
    carry_out = '0;
    carry_out[0] = subtract;
    for (int i = 0; i < WD; i++) begin
      logic [4:0] total;
      logic [3:0] digit;
      digit = subtract ? 4'd9 - value[4*i+:4] : value[4*i+:4];
      total = {1'b0, sum[4*i+:4]} + {1'b0, digit} + 5'(carry[i]);
      if (total >= 5'd10) begin
        sum_out[4*i+:4] = 4'(total - 5'd10);
        if (i < WD - 1) carry_out[i+1] = 1'b1;
      end else begin
        sum_out[4*i+:4] = total[3:0];
      end
    end
    return {carry_out, sum_out};
  endfunction

  // digit-serial helpers on short fields
  function automatic logic [4*SELECT_DIGITS-1:0] leading_sum(elem_r_w_t sum, logic [WD-1:0] carry,
                                                             int count);
    logic [4*SELECT_DIGITS-1:0] result;
    logic [4:0] digit;
    logic ripple;
    result = '0;
    ripple = 1'b0;
    for (int i = 0; i < count; i++) begin
      digit = {1'b0, sum[4*(WD-count+i)+:4]} + 5'(carry[WD-count+i]) + 5'(ripple);
      ripple = digit >= 5'd10;
      result[4*i+:4] = ripple ? 4'(digit - 5'd10) : digit[3:0];
    end
    return result;
  endfunction

  // carry-save remainder W
  elem_r_w_t            w_sum_r;
  logic        [WD-1:0] w_carry_r;
  logic                 w_update;
  elem_r_w_t            w_sum_nxt;
  logic        [WD-1:0] w_carry_nxt;

  // digit selection from the leading digits
  logic        [  11:0] first_index;
  // the last digit only carries into the tenths
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [  15:0] select_field;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [   7:0] select_int;
  logic signed [   4:0] digit;

  assign first_index  = leading_sum(w_sum_r, w_carry_r, FIRST_DIGITS) [11:0];
  assign select_field = leading_sum(w_sum_r, w_carry_r, SELECT_DIGITS);

  always_comb begin
    select_int = 8'(10 * int'(select_field[15:12]) + int'(select_field[11:8]));
    if (select_field[15:12] >= 4'd5) select_int = select_int - 8'sd100;
    if (select_field[7:4] >= 4'd5) select_int = select_int + 8'sd1;
    if (select_int > 8'sd9) digit = 5'sd9;
    else if (select_int < -8'sd9) digit = -5'sd9;
    else digit = 5'(select_int);
  end

  // log step: W = 10 (W + e) + e W 10^(1-j), the multiple formed digit by digit from the shifted
  // sum digit plus its carry bit and corrected for the wrap of a negative W
  typedef logic [31:0][15:0][7:0] product_table_t;

  // two BCD digits of |e| times a digit value of 0 to 10, as nine's complements for a negative e,
  // indexed by the raw bits of e so that no adder sits in front of the table
  function automatic product_table_t product_table();
    product_table_t table_out;
    table_out = '0;
    for (int e = -9; e <= 9; e++) begin
      for (int v = 0; v <= 10; v++) begin
        int product;
        product = (e < 0 ? -e : e) * v;
        if (e < 0) table_out[e+32][v] = {4'(9 - product / 10), 4'(9 - product % 10)};
        else table_out[e][v] = {4'(product / 10), 4'(product % 10)};
      end
    end
    return table_out;
  endfunction

  localparam product_table_t DIGIT_PRODUCT = product_table();

  // carry-save step on an operand that is already complemented, with the carry slot given
  function automatic logic [WD+WD*4-1:0] cs_add_raw(elem_r_w_t sum, logic [WD-1:0] carry,
                                                    elem_r_w_t value, logic carry_in);
    elem_r_w_t sum_out;
    logic [WD-1:0] carry_out;
    carry_out = '0;
    carry_out[0] = carry_in;
    for (int i = 0; i < WD; i++) begin
      logic [4:0] total;
      total = {1'b0, sum[4*i+:4]} + {1'b0, value[4*i+:4]} + 5'(carry[i]);
      if (total >= 5'd10) begin
        sum_out[4*i+:4] = 4'(total - 5'd10);
        if (i < WD - 1) carry_out[i+1] = 1'b1;
      end else begin
        sum_out[4*i+:4] = total[3:0];
      end
    end
    return {carry_out, sum_out};
  endfunction

  logic [4*LOG_EST_DIGITS-1:0] log_field;
  logic log_raw_carry;
  logic log_wrap;
  logic [3:0] log_magnitude;
  logic log_negative;
  logic [W_BITS+3:0] shifted_sum;
  logic [WD:0] shifted_carry;
  elem_r_w_t units_term;
  elem_r_w_t tens_term;
  elem_r_w_t wrap_term;

  always_comb begin
    logic [4:0] digit_sum;
    logic ripple;
    ripple = 1'b0;
    for (int i = 0; i < LOG_EST_DIGITS; i++) begin
      digit_sum = {1'b0, w_sum_r[4*(WD-LOG_EST_DIGITS+i)+:4]} +
          5'(w_carry_r[WD-LOG_EST_DIGITS+i]) + 5'(ripple);
      ripple = digit_sum >= 5'd10;
      log_field[4*i+:4] = ripple ? 4'(digit_sum - 5'd10) : digit_sum[3:0];
    end
    log_raw_carry = ripple;
  end

  assign log_wrap = log_raw_carry || log_field[4*LOG_EST_DIGITS-1-:4] >= 4'd5;
  assign log_negative = i_log_digit[4];
  assign log_magnitude = log_negative ? 4'(-i_log_digit) : 4'(i_log_digit);

  // W is shifted before the digit arrives, with one digit below for the tens of the multiple
  assign shifted_sum = {w_sum_r, 4'd0} >> (4 * (int'(i_index) - 1));
  assign shifted_carry = {w_carry_r, 1'b0} >> (int'(i_index) - 1);

  // The digit term 10 e sits in the top digit of the units vector, where the units of the shifted
  // W are always zero. Its carry out leaves the register, so only the digit sum mod 10 is kept.
  always_comb begin
    for (int i = 0; i < WD; i++) begin
      logic [3:0] value;
      logic [3:0] below;
      value = shifted_sum[4*(i+1)+:4] + 4'(shifted_carry[i+1]);
      below = shifted_sum[4*i+:4] + 4'(shifted_carry[i]);
      units_term[4*i+:4] = DIGIT_PRODUCT[$unsigned(i_log_digit)][value][3:0];
      tens_term[4*i+:4] = DIGIT_PRODUCT[$unsigned(i_log_digit)][below][7:4];
    end
    units_term[4*(WD-1)+:4] = log_negative ? 4'd9 - log_magnitude : log_magnitude;
    wrap_term = '0;
    for (int i = 0; i < WD; i++) begin
      if (log_wrap && i == WD + 1 - int'(i_index)) wrap_term[4*i+:4] = log_magnitude;
    end
  end

  // next remainder
  always_comb begin
    w_update = i_add_valid || i_first || i_step || i_log_step;
    w_sum_nxt = w_sum_r;
    w_carry_nxt = w_carry_r;
    if (i_first || i_step || i_log_step) begin
      w_sum_nxt   = {w_sum_r[W_BITS-5:0], 4'd0};
      w_carry_nxt = {w_carry_r[WD-2:0], 1'b0};
    end
    if (i_first) begin
      {w_carry_nxt, w_sum_nxt} =
          cs_add(w_sum_nxt, w_carry_nxt, elem_r_first_term(first_index), 1'b1);
    end else if (i_step) begin
      {w_carry_nxt, w_sum_nxt} =
          cs_add(w_sum_nxt, w_carry_nxt, elem_r_term(6'(i_index), digit), 1'b1);
    end else if (i_log_step) begin
      {w_carry_nxt, w_sum_nxt} = cs_add(w_sum_nxt, w_carry_nxt, wrap_term, !log_negative);
      {w_carry_nxt, w_sum_nxt} = cs_add_raw(w_sum_nxt, w_carry_nxt, units_term, log_negative);
      {w_carry_nxt, w_sum_nxt} = cs_add_raw(w_sum_nxt, w_carry_nxt, tens_term, log_negative);
    end else if (i_add_valid) begin
      {w_carry_nxt, w_sum_nxt} = cs_add(w_sum_nxt, w_carry_nxt, i_addend, 1'b0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      w_sum_r   <= '0;
      w_carry_r <= '0;
    end else if (w_update) begin
      w_sum_r   <= w_sum_nxt;
      w_carry_r <= w_carry_nxt;
    end
  end

  // remainder left after the last digit, resolved for the final correction
  elem_r_w_t w_carry_digits;
  elem_r_w_t w_resolved;
  elem_r_w_t w_final_r;
  // the remainder wraps modulo its width
  /* verilator lint_off UNUSEDSIGNAL */
  logic w_carry_out;
  logic w_all_nine;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    w_carry_digits = '0;
    for (int i = 0; i < WD; i++) w_carry_digits[4*i] = w_carry_r[i];
  end

  vdf_bcd_add #(
      .NUM_DIGITS(WD)
  ) u_w_resolve (
      .i_x       (w_sum_r),
      .i_y       (w_carry_digits),
      .i_carry   (1'b0),
      .o_sum     (w_resolved),
      .o_carry   (w_carry_out),
      .o_all_nine(w_all_nine)
  );

  always_ff @(posedge i_clk) begin
    if (i_settle) w_final_r <= w_resolved;
  end

  // E + E*L is taken as E + L, which leaves an error of (1-E)*L
  elem_r_e_t correction;

  always_comb begin
    logic [E_BITS+W_BITS-1:0] extended;
    extended = {{E_BITS{w_final_r[W_BITS-1]}}, w_final_r};
    for (int i = 0; i < ED; i++) begin
      if (w_final_r[W_BITS-1-:4] >= 4'd5) extended[W_BITS+4*i+:4] = 4'd9;
      else extended[W_BITS+4*i+:4] = 4'd0;
    end
    correction = E_BITS'(extended >> (4 * int'(i_index)));
  end

  // product E, one iteration behind the digit
  elem_r_e_t                      e_r;
  logic                           e_pending_r;
  logic signed [             4:0] e_digit_r;
  logic        [ITER_INDEX_W-1:0] e_index_r;
  logic        [      E_BITS+3:0] e_shifted;
  elem_r_e_t                      multiple_ten;
  elem_r_e_t                      multiple_five;
  elem_r_e_t                      multiple_two;
  elem_r_e_t                      multiple_one;
  elem_r_e_t                      big_term;
  elem_r_e_t                      small_term;
  logic                           big_negative;
  logic                           small_negative;
  logic        [             4:0] magnitude;
  elem_r_e_t                      partial_sum;
  elem_r_e_t                      partial_carry;
  elem_r_e_t                      e_nxt;
  // the sum wraps modulo the register width
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           e_carry_out;
  logic                           e_all_nine;
  /* verilator lint_on UNUSEDSIGNAL */

  // E shifted right by index-1 digits keeps one extra digit for the multiples
  assign e_shifted = {e_r, 4'd0} >> (4 * int'(e_index_r));

  always_comb begin
    multiple_ten = e_shifted[E_BITS-1:0];
    multiple_one = e_shifted[E_BITS+3:4];
    for (int i = 0; i < ED; i++) begin
      logic upper_odd;
      upper_odd = e_shifted[4*(i+1)];
      multiple_five[4*i+:4] = (e_shifted[4*i+:4] >> 1) + (upper_odd ? 4'd5 : 4'd0);
    end
    for (int i = 0; i < ED; i++) begin
      logic [4:0] twice;
      logic lower_carry;
      twice = {e_shifted[4*(i+1)+:4], 1'b0};
      lower_carry = e_shifted[4*i+:4] >= 4'd5;
      multiple_two[4*i+:4] = (twice >= 5'd10 ? 4'(twice - 5'd10) : twice[3:0]) + 4'(lower_carry);
    end
  end

  // digit as a sum of a multiple of five and one of -2..2
  always_comb begin
    magnitude = e_digit_r[4] ? 5'(-e_digit_r) : 5'(e_digit_r);
    big_negative = e_digit_r[4];
    small_negative = e_digit_r[4];
    big_term = '0;
    small_term = '0;
    if (i_correct) begin
      big_negative = 1'b0;
      small_negative = 1'b0;
      big_term = correction;
    end else
      case (magnitude)
        5'd1: small_term = multiple_one;
        5'd2: small_term = multiple_two;
        5'd3: begin
          big_term = multiple_five;
          small_term = multiple_two;
          small_negative = !e_digit_r[4];
        end
        5'd4: begin
          big_term = multiple_five;
          small_term = multiple_one;
          small_negative = !e_digit_r[4];
        end
        5'd5: big_term = multiple_five;
        5'd6: begin
          big_term   = multiple_five;
          small_term = multiple_one;
        end
        5'd7: begin
          big_term   = multiple_five;
          small_term = multiple_two;
        end
        5'd8: begin
          big_term = multiple_ten;
          small_term = multiple_two;
          small_negative = !e_digit_r[4];
        end
        5'd9: begin
          big_term = multiple_ten;
          small_term = multiple_one;
          small_negative = !e_digit_r[4];
        end
        default: ;
      endcase
  end

  // three operands to two, then one carry chain
  always_comb begin
    elem_r_e_t big_operand;
    elem_r_e_t small_operand;
    big_operand = big_negative ? nines_e(big_term) : big_term;
    small_operand = small_negative ? nines_e(small_term) : small_term;
    partial_carry = '0;
    partial_carry[3:0] = 4'(big_negative);
    for (int i = 0; i < ED; i++) begin
      logic [4:0] total;
      total = {1'b0, e_r[4*i+:4]} + {1'b0, big_operand[4*i+:4]} + {1'b0, small_operand[4*i+:4]};
      if (total >= 5'd20) begin
        partial_sum[4*i+:4] = 4'(total - 5'd20);
        if (i < ED - 1) partial_carry[4*(i+1)+:4] = 4'd2;
      end else if (total >= 5'd10) begin
        partial_sum[4*i+:4] = 4'(total - 5'd10);
        if (i < ED - 1) partial_carry[4*(i+1)+:4] = 4'd1;
      end else begin
        partial_sum[4*i+:4] = total[3:0];
      end
    end
  end

  vdf_bcd_add #(
      .NUM_DIGITS(ED)
  ) u_e_add (
      .i_x       (partial_sum),
      .i_y       (partial_carry),
      .i_carry   (small_negative),
      .o_sum     (e_nxt),
      .o_carry   (e_carry_out),
      .o_all_nine(e_all_nine)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e_pending_r <= 1'b0;
    end else begin
      e_pending_r <= i_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_step) begin
      e_digit_r <= digit;
      e_index_r <= i_index;
    end
    if (i_first) begin
      e_r <= elem_r_e_t'(elem_r_first_e(first_index)) << (4 * (ELEM_R_FRAC - 3));
    end else if (e_pending_r || i_correct) begin
      e_r <= e_nxt;
    end
  end

  assign o_west = log_field;
  assign o_e = e_r;

`ifndef SYNTHESIS
  // the selected digit never needs the clamp
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_step |-> select_int <= 8'sd9 && select_int >= -8'sd9);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_step |-> i_index >= ITER_INDEX_W'(2) && i_index <= ITER_INDEX_W'(ELEM_R_TERM_MAX));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_log_step |-> i_index >= ITER_INDEX_W'(2));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_add_valid, i_first, i_step, i_log_step}
  ));
`endif

endmodule
