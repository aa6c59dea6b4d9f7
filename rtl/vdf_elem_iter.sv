module vdf_elem_iter
  import vdf_pkg::*;
  import vdf_elem_pkg::*;
  import vdf_elem_types_pkg::*;
#(
    parameter int ITER_INDEX_W   = 7,
    parameter int LOG_EST_DIGITS = 5
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                           i_clear,
    input logic                           i_d128,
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
  localparam int FIRST_DIGITS = 4;
  localparam int ROWS = 2 * ELEM_R_DIGIT_MAX;

  // digit-serial helpers on short fields
  function automatic logic [4*FIRST_DIGITS-1:0] leading_sum(elem_r_w_t sum, logic [WD-1:0] carry,
                                                            int count);
    logic [4*FIRST_DIGITS-1:0] result;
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
  logic        [  15:0] first_lead;
  logic        [   7:0] first_index;
  logic        [   4:0] lead_tens;
  logic        [   4:0] lead_units;
  logic        [   4:0] lead_tenths;
  logic                 round_up;
  logic        [   6:0] lead_value;
  logic signed [   4:0] digit;

  // The first factor is chosen by the integer part of W[1], read from four positions so that the
  // estimate error stays below 0.0112.
  assign first_lead  = leading_sum(w_sum_r, w_carry_r, FIRST_DIGITS);
  assign first_index = first_lead[15:8];

  // first factor table
  logic      [19:0] first_e;
  elem_r_w_t        first_term;

  vdf_elem_first_rom u_first_rom (
      .i_index(first_index),
      .o_e    (first_e),
      .o_term (first_term)
  );

  // each position as sum digit plus carry bit, 0 to 10, without the carry from below
  assign lead_tens = {1'b0, w_sum_r[4*(WD-1)+:4]} + 5'(w_carry_r[WD-1]);
  assign lead_units = {1'b0, w_sum_r[4*(WD-2)+:4]} + 5'(w_carry_r[WD-2]);
  assign lead_tenths = {1'b0, w_sum_r[4*(WD-3)+:4]} + 5'(w_carry_r[WD-3]);

  // The hundredths are left out of the round-up to shorten the step. The estimate then lies up to
  // 0.112 below W, which still keeps W - e inside [-0.5, 0.512).
  assign round_up = lead_tenths >= 5'd5;

  always_comb begin
    lead_value = 7'(lead_tens == 5'd10 ? 5'd0 : lead_tens) * 7'd10 + 7'(lead_units) + 7'(round_up);
    if (lead_value >= 7'd100) lead_value = lead_value - 7'd100;
    digit = lead_value >= 7'd50 ? 5'(lead_value - 7'd100) : 5'(lead_value);
  end

  // log step: W = 10 (W + e) + e W 10^(1-j), the multiple formed digit by digit from the shifted
  // sum digit plus its carry bit and corrected for the wrap of a negative W
  // two BCD digits of |e| times a digit value of 0 to 10, as nine's complements for a negative e,
  // indexed by the raw bits of e so that no adder sits in front of the table
  function automatic elem_product_table_t product_table();
    elem_product_table_t table_out;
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

  localparam elem_product_table_t DIGIT_PRODUCT = product_table();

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

  // The wrap is read from the tens position alone, without the ripple of the estimate. With
  // |W| <= 10.5 that position is at most 1 for an unwrapped sum and at least 8 for a wrapped one.
  assign log_wrap = lead_tens >= 5'd5;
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

  // The rows of the step come from the table by the index register alone, so they settle while
  // the digit is chosen, and the digit only selects one. The term 10 e goes to the tens digit as
  // -e modulo 10 and the row fraction c is added.
  elem_r_rows_t row_table;
  logic [ROWS-1:0] row_select;
  elem_r_row_t step_row;
  elem_r_w_t step_term;
  elem_r_w_t repeat_term;
  logic repeat_step;

  // Index 1 repeats j = 2 without scaling W, with the digit placed at the units and the row c/10,
  // which takes the remainder of the small first factor table down to |W| < 0.65.
  assign repeat_step = i_step && i_index == ITER_INDEX_W'(1);

  function automatic logic signed [3:0] row_digit(int row);
    return row < ELEM_R_DIGIT_MAX ? 4'(row - ELEM_R_DIGIT_MAX) : 4'(row - ELEM_R_DIGIT_MAX + 1);
  endfunction

  vdf_elem_row_rom u_row_rom (
      .i_index(6'(i_index)),
      .o_rows (row_table)
  );

  always_comb begin
    for (int r = 0; r < ROWS; r++) row_select[r] = digit == 5'(row_digit(r));
    step_row = '0;
    for (int r = 0; r < ROWS; r++) if (row_select[r]) step_row = step_row | row_table[r];
    step_term = elem_r_w_t'(step_row);
    step_term[4*(WD-1)+:4] = digit[4] ? 4'(-digit) : (digit == '0 ? 4'd0 : 4'(5'd10 - digit));
    repeat_term = elem_r_w_t'(step_row);
    repeat_term[4*(WD-2)+:4] = step_term[4*(WD-1)+:4];
    repeat_term[4*(WD-1)+:4] = !digit[4] && digit != '0 ? 4'd9 : 4'd0;
  end

  // next remainder: one carry-save step shared by every load, and two more for the logarithm
  always_comb begin
    elem_cs_t  next;
    elem_acc_t operand;
    logic      complement;
    w_update = i_add_valid || i_first || i_step || i_log_step;
    next.digits = elem_acc_t'(w_sum_r);
    next.carries = ELEM_CS_DIGITS'(w_carry_r);
    if (i_first || (i_step && !repeat_step) || i_log_step) begin
      next.digits  = elem_acc_t'({w_sum_r[W_BITS-5:0], 4'd0});
      next.carries = ELEM_CS_DIGITS'({w_carry_r[WD-2:0], 1'b0});
    end

    operand = elem_acc_t'(i_addend);
    complement = 1'b0;
    if (i_first) begin
      operand = elem_acc_t'(first_term);
      complement = 1'b1;
    end else if (repeat_step) begin
      operand = elem_acc_t'(repeat_term);
    end else if (i_step) begin
      operand = elem_acc_t'(step_term);
    end else if (i_log_step) begin
      operand = elem_acc_t'(wrap_term);
      complement = !log_negative;
    end
    next = elem_cs_add(next, operand, complement, complement);

    if (i_log_step) begin
      next = elem_cs_add(next, elem_acc_t'(units_term), 1'b0, log_negative);
      next = elem_cs_add(next, elem_acc_t'(tens_term), 1'b0, log_negative);
    end
    w_sum_nxt   = next.digits[W_BITS-1:0];
    w_carry_nxt = next.carries[WD-1:0];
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

  always_comb begin
    w_carry_digits = '0;
    for (int i = 0; i < WD; i++) w_carry_digits[4*i] = w_carry_r[i];
  end

  always_ff @(posedge i_clk) begin
    if (i_settle) w_final_r <= w_resolved;
  end

  // E + E*L is taken as E + L, which leaves an error of (1-E)*L. The shift is J+1, fixed by the
  // format.
  elem_r_e_t correction;

  always_comb begin
    logic [E_BITS+W_BITS-1:0] extended;
    extended = {{E_BITS{w_final_r[W_BITS-1]}}, w_final_r};
    for (int i = 0; i < ED; i++) begin
      if (w_final_r[W_BITS-1-:4] >= 4'd5) extended[W_BITS+4*i+:4] = 4'd9;
      else extended[W_BITS+4*i+:4] = 4'd0;
    end
    correction = i_d128 ? E_BITS'(extended >> (4 * (ELEM_R_ITER_D128 + 1))) :
        E_BITS'(extended >> (4 * (ELEM_R_ITER_D64 + 1)));
  end

  // Product E, one iteration behind the digit, in carry-save form so that no carry chain sits in
  // the step. Digits 0 to 43 hold a BCD sum digit and a carry bit. The integer digit T is kept
  // exact in two's complement, from -1 to 2, because a carry still pending in the lower digits
  // would otherwise wrap it to 9 and corrupt the multiple.
  localparam int LD = ED - 1;
  localparam int L_BITS = 4 * LD;

  elem_r_e_t                      e_sum_r;
  logic        [          LD-1:0] e_carry_r;
  logic                           e_pending_r;
  logic        [ITER_INDEX_W-1:0] e_index_r;
  logic                           e_big_r;
  logic                           e_one_r;
  logic                           e_two_r;
  logic                           e_small_neg_r;
  logic        [             3:0] e_magnitude_r;
  logic                           e_negative_r;
  logic signed [             3:0] e_top;
  logic        [      L_BITS+3:0] e_guard;
  logic        [          LD-1:0] e_carry_shifted;
  logic        [      L_BITS-1:0] multiple_five;
  logic        [      L_BITS-1:0] multiple_two;
  logic        [      L_BITS-1:0] multiple_one;
  logic        [      L_BITS-1:0] top_term;
  logic                           top_neg;
  elem_r_e_t                      step_sum;
  logic        [          LD-1:0] step_carry;

  // digit decode for the next E step
  logic        [             3:0] digit_magnitude;

  assign digit_magnitude = digit[4] ? 4'(-digit) : 4'(digit);

  always_ff @(posedge i_clk) begin
    if (i_step) begin
      e_index_r <= repeat_step ? ITER_INDEX_W'(2) : i_index;
      e_big_r <= digit_magnitude >= 4'd3;
      e_one_r <= digit_magnitude == 4'd1 || digit_magnitude == 4'd4;
      e_two_r <= digit_magnitude == 4'd2 || digit_magnitude == 4'd3;
      e_small_neg_r <= digit[4] ^ (digit_magnitude >= 4'd3);
      e_magnitude_r <= digit_magnitude;
      e_negative_r <= digit[4];
    end
  end

  assign e_top = e_sum_r[4*LD+:4];

  // lower sum digits shifted right by j, with one digit below for the multiples
  assign e_guard = {e_sum_r[L_BITS-1:0], 4'd0} >> (4 * e_index_r);
  assign e_carry_shifted = e_carry_r >> e_index_r;

  always_comb begin
    multiple_one = e_guard[L_BITS+3:4];
    for (int i = 0; i < LD; i++) begin
      logic upper_odd;
      upper_odd = e_guard[4*(i+1)];
      multiple_five[4*i+:4] = (e_guard[4*i+:4] >> 1) + (upper_odd ? 4'd5 : 4'd0);
    end
    for (int i = 0; i < LD; i++) begin
      logic [4:0] twice;
      logic lower_carry;
      twice = {e_guard[4*(i+1)+:4], 1'b0};
      lower_carry = e_guard[4*i+:4] >= 4'd5;
      multiple_two[4*i+:4] = (twice >= 5'd10 ? 4'(twice - 5'd10) : twice[3:0]) + 4'(lower_carry);
    end
  end

  // e T 10^(44-j), at most 10 in magnitude
  always_comb begin
    logic [3:0] top_magnitude;
    logic [4:0] product;
    logic [7:0] product_digits;
    top_magnitude = e_top[3] ? 4'(-e_top) : 4'(e_top);
    product = 5'(e_magnitude_r) * 5'(top_magnitude);
    product_digits = product >= 5'd10 ? {4'd1, 4'(product - 5'd10)} : {4'd0, product[3:0]};
    top_term = L_BITS'({product_digits, {L_BITS{1'b0}}} >> (4 * e_index_r));
    top_neg = product != '0 && (e_negative_r ^ e_top[3]);
  end

  // S + H + e (S + H) 10^-j: six digit vectors summed per digit (at most 50), then the tens
  // folded into the next digit, which leaves a carry bit. Each negated vector lowers T by one.
  always_comb begin
    logic big_neg;
    logic small_neg;
    logic carry_neg;
    logic [3:0] big_digit;
    logic [3:0] small_digit;
    logic [3:0] carry_digit;
    logic [3:0] top_digit;
    logic [5:0] total;
    logic [2:0] high_digit[LD];
    logic [3:0] low_digit[LD];
    logic [4:0] folded;
    logic top_carry;
    big_neg   = e_big_r && e_negative_r;
    small_neg = (e_one_r || e_two_r) && e_small_neg_r;
    carry_neg = e_negative_r && e_magnitude_r != '0;
    for (int i = 0; i < LD; i++) begin
      big_digit   = e_big_r ? multiple_five[4*i+:4] : 4'd0;
      small_digit = e_one_r ? multiple_one[4*i+:4] : (e_two_r ? multiple_two[4*i+:4] : 4'd0);
      carry_digit = e_carry_shifted[i] ? e_magnitude_r : 4'd0;
      top_digit   = top_term[4*i+:4];
      if (big_neg) big_digit = 4'd9 - big_digit;
      if (small_neg) small_digit = 4'd9 - small_digit;
      if (carry_neg) carry_digit = 4'd9 - carry_digit;
      if (top_neg) top_digit = 4'd9 - top_digit;
      total = 6'(e_sum_r[4*i+:4]) + 6'(e_carry_r[i]) + 6'(big_digit) + 6'(small_digit) +
          6'(carry_digit) + 6'(top_digit);
      if (i == 0) total = total + 6'(big_neg) + 6'(small_neg) + 6'(carry_neg) + 6'(top_neg);
      high_digit[i] = total >= 6'd50 ? 3'd5 : total >= 6'd40 ? 3'd4 : total >= 6'd30 ? 3'd3 :
          total >= 6'd20 ? 3'd2 : total >= 6'd10 ? 3'd1 : 3'd0;
      low_digit[i] = 4'(total - 6'(high_digit[i]) * 6'd10);
    end
    step_carry = '0;
    top_carry  = 1'b0;
    for (int i = 0; i < LD; i++) begin
      folded = 5'(low_digit[i]) + (i == 0 ? 5'd0 : 5'(high_digit[i-1]));
      if (folded >= 5'd10) begin
        step_sum[4*i+:4] = 4'(folded - 5'd10);
        if (i < LD - 1) step_carry[i+1] = 1'b1;
        else top_carry = 1'b1;
      end else begin
        step_sum[4*i+:4] = folded[3:0];
      end
    end
    step_sum[4*LD+:4] = 4'(e_top - 4'(big_neg) - 4'(small_neg) - 4'(carry_neg) - 4'(top_neg) +
                          4'(high_digit[LD-1]) + 4'(top_carry));
  end

  // resolve: S + H + correction to two operands, then one carry chain
  elem_r_e_t resolve_sum;
  elem_r_e_t resolve_carry;
  elem_r_e_t e_resolved;

  always_comb begin
    elem_r_e_t sum_digits;
    logic [ED-1:0] carry_bits;
    sum_digits = e_sum_r;
    if (e_top < 0) sum_digits[4*LD+:4] = 4'(e_top) + 4'd10;
    carry_bits = {1'b0, e_carry_r};
    resolve_carry = '0;
    for (int i = 0; i < ED; i++) begin
      logic [4:0] total;
      total = {1'b0, sum_digits[4*i+:4]} + 5'(carry_bits[i]) + {1'b0, correction[4*i+:4]};
      if (total >= 5'd10) begin
        resolve_sum[4*i+:4] = 4'(total - 5'd10);
        if (i < ED - 1) resolve_carry[4*(i+1)] = 1'b1;
      end else begin
        resolve_sum[4*i+:4] = total[3:0];
      end
    end
  end

  // One carry chain resolves W after the last digit and E in the correction cycle. Both sums
  // wrap modulo their register width.
  elem_r_w_t resolve_x;
  elem_r_w_t resolve_y;
  /* verilator lint_off UNUSEDSIGNAL */
  logic      resolve_carry_out;
  logic      resolve_all_nine;
  /* verilator lint_on UNUSEDSIGNAL */

  assign resolve_x = i_settle ? w_sum_r : elem_r_w_t'(resolve_sum);
  assign resolve_y = i_settle ? w_carry_digits : elem_r_w_t'(resolve_carry);

  vdf_bcd_add #(
      .NUM_DIGITS(WD)
  ) u_resolve (
      .i_x       (resolve_x),
      .i_y       (resolve_y),
      .i_carry   (1'b0),
      .o_sum     (w_resolved),
      .o_carry   (resolve_carry_out),
      .o_all_nine(resolve_all_nine)
  );

  assign e_resolved = elem_r_e_t'(w_resolved);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e_pending_r <= 1'b0;
    end else begin
      e_pending_r <= i_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_first) begin
      e_sum_r   <= elem_r_e_t'(first_e) << (4 * (ELEM_R_FRAC - ELEM_R_FIRST_E_FRAC));
      e_carry_r <= '0;
    end else if (i_correct) begin
      e_sum_r   <= e_resolved;
      e_carry_r <= '0;
    end else if (e_pending_r) begin
      e_sum_r   <= step_sum;
      e_carry_r <= step_carry;
    end
  end

  assign o_west = log_field;
  assign o_e = e_sum_r;

`ifndef SYNTHESIS
  // every selected digit has a row
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_step |-> digit_magnitude <= 4'(ELEM_R_DIGIT_MAX) &&
      (i_index != ITER_INDEX_W'(2) || digit_magnitude <= 4'd1));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_step |-> i_index >= ITER_INDEX_W'(1) && i_index <= ITER_INDEX_W'(ELEM_R_ITER_D128));

  // the exact integer digit of E stays in its range
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      e_pending_r |=> e_top >= -4'sd1 && e_top <= 4'sd2);

  // E is resolved before it is read
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_correct |=> e_carry_r == '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_log_step |-> i_index >= ITER_INDEX_W'(2));

  // the one-digit wrap agrees with the five-digit estimate
  logic log_field_wrap;

  assign log_field_wrap = log_raw_carry || log_field[4*LOG_EST_DIGITS-1-:4] >= 4'd5;

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_log_step |-> log_wrap == log_field_wrap);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_add_valid, i_first, i_step, i_log_step}
  ));
`endif

endmodule
