module vdf_elem_prod
  import vdf_elem_pkg::*;
  import vdf_elem_types_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                                  i_d128,
    input logic                                  i_first,
    input elem_r_first_e_t                       i_first_e,
    input logic                                  i_step,
    input elem_r_index_t                         i_index,
    input elem_r_digit_t                         i_digit,
    input logic                                  i_settle,
    input logic                                  i_correct,
    input elem_r_w_t                             i_w_sum,
    input logic            [ELEM_R_W_DIGITS-1:0] i_w_carry,

    output elem_r_e_t o_e
);

  localparam int WD = ELEM_R_W_DIGITS;
  localparam int ED = ELEM_R_E_DIGITS;
  localparam int W_BITS = 4 * WD;
  localparam int E_BITS = 4 * ED;

  // final remainder W
  elem_r_w_t w_resolved;
  elem_r_w_t w_final_r;

  always_ff @(posedge i_clk) begin
    if (i_settle) w_final_r <= w_resolved;
  end

  // final correction term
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

  // the integer digit T is kept exact in two's complement, because a carry still pending in
  // the lower digits would otherwise wrap it to 9 and corrupt the multiple
  localparam int LD = ED - 1;
  localparam int L_BITS = 4 * LD;

  elem_r_e_t                  e_sum_r;
  logic          [    LD-1:0] e_carry_r;
  logic                       e_pending_r;
  elem_r_index_t              e_index_r;
  logic                       e_big_r;
  logic                       e_one_r;
  logic                       e_two_r;
  logic                       e_small_neg_r;
  logic          [       3:0] e_magnitude_r;
  logic                       e_negative_r;
  logic signed   [       3:0] e_top;
  logic          [L_BITS+3:0] e_guard;
  logic          [    LD-1:0] e_carry_shifted;
  logic          [L_BITS-1:0] multiple_five;
  logic          [L_BITS-1:0] multiple_two;
  logic          [L_BITS-1:0] multiple_one;
  logic          [L_BITS-1:0] top_term;
  logic                       top_neg;
  elem_r_e_t                  step_sum;
  logic          [    LD-1:0] step_carry;

  // next E step decode
  logic          [       3:0] digit_magnitude;
  logic                       repeat_step;

  assign digit_magnitude = i_digit[ELEM_R_DIGIT_W-1] ? 4'(-i_digit) : 4'(i_digit);
  assign repeat_step = i_index == ELEM_R_INDEX_W'(1);

  // Reset although no step reads them before the first load, because the netlist folds the hold
  // of E into the step logic, where unloaded flops leave E unknown in a simulation started from X.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e_index_r <= '0;
      e_big_r <= 1'b0;
      e_one_r <= 1'b0;
      e_two_r <= 1'b0;
      e_small_neg_r <= 1'b0;
      e_magnitude_r <= '0;
      e_negative_r <= 1'b0;
    end else if (i_step) begin
      e_index_r <= repeat_step ? ELEM_R_INDEX_W'(2) : i_index;
      e_big_r <= digit_magnitude >= 4'd3;
      e_one_r <= digit_magnitude == 4'd1 || digit_magnitude == 4'd4;
      e_two_r <= digit_magnitude == 4'd2 || digit_magnitude == 4'd3;
      e_small_neg_r <= i_digit[ELEM_R_DIGIT_W-1] ^ (digit_magnitude >= 4'd3);
      e_magnitude_r <= digit_magnitude;
      e_negative_r <= i_digit[ELEM_R_DIGIT_W-1];
    end
  end

  assign e_top = e_sum_r[4*LD+:4];

  // sum digits shifted by j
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

  // integer digit term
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

  // E step digit sums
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

  // correction resolve
  elem_r_e_t resolve_sum;
  logic [ED-1:0] resolve_carry;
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
        if (i < ED - 1) resolve_carry[i+1] = 1'b1;
      end else begin
        resolve_sum[4*i+:4] = total[3:0];
      end
    end
  end

  // shared resolve carry chain
  elem_cs_t resolve_input;

  always_comb begin
    resolve_input.digits  = i_settle ? elem_acc_t'(i_w_sum) : elem_acc_t'(resolve_sum);
    resolve_input.carries = i_settle ? ELEM_CS_DIGITS'(i_w_carry) : ELEM_CS_DIGITS'(resolve_carry);
  end

  assign w_resolved = elem_r_w_t'(elem_cs_resolve(resolve_input));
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
      e_sum_r   <= elem_r_e_t'(i_first_e) << (4 * (ELEM_R_FRAC - ELEM_R_FIRST_E_FRAC));
      e_carry_r <= '0;
    end else if (i_correct) begin
      e_sum_r   <= e_resolved;
      e_carry_r <= '0;
    end else if (e_pending_r) begin
      e_sum_r   <= step_sum;
      e_carry_r <= step_carry;
    end
  end

  assign o_e = e_sum_r;

`ifndef SYNTHESIS
  // integer digit T in range
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      e_pending_r |=> e_top >= -4'sd1 && e_top <= 4'sd2);

  // E resolved before read
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_correct |=> e_carry_r == '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_settle && i_correct));
`endif

endmodule
