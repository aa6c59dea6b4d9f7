module vdf_elem_reduce
  import vdf_pkg::*;
  import vdf_elem_pkg::*;
  import vdf_elem_types_pkg::*;
(
    input logic i_clk,

    // exponent estimate of exp
    input  logic              i_decode,
    input  logic              i_sign,
    input  exp_t              i_adj,
    input  coef_t             i_norm,
    output logic  [EXP_W-1:0] o_k_value,

    // operands of the borrowed passes
    input  logic           i_func_exp,
    input  logic           i_func_exp10,
    input  logic           i_c1_one,
    input  elem_slot_t     i_issue_ptr,
    input  coef_t          i_frac_digits,
    input  mul_b_t         i_log_c1,
    input  elem_k_digits_t i_log_k_digits,
    output coef_t          o_pass_a,
    output mul_b_t         o_pass_b
);

  localparam int K_COLUMNS = ELEM_R_K_X_DIGITS + ELEM_R_K_MULTIPLE_DIGITS - 1;
  localparam int K_UNITS = K_COLUMNS - 1;

  function automatic elem_k_digits_t bcd_increment(elem_k_digits_t digits);
    elem_k_digits_t result;
    logic ripple;
    ripple = 1'b1;
    for (int i = 0; i < ELEM_K_DIGITS; i++) begin
      if (ripple && digits[4*i+:4] == 4'd9) begin
        result[4*i+:4] = 4'd0;
      end else begin
        result[4*i+:4] = digits[4*i+:4] + 4'(ripple);
        ripple = 1'b0;
      end
    end
    return result;
  endfunction

  function automatic coef_t pass_operand(elem_pass_const_e sel, coef_t norm);
    case (sel)
      CONST_LN10_LO: return ELEM_LN10_LO;
      OPERAND_NORM: return norm;
      default: return ELEM_LN10_HI;
    endcase
  endfunction

  // exponent estimate k
  logic [4*K_COLUMNS-1:0] k_sum_nxt;
  logic [4*K_COLUMNS-1:0] k_carry_nxt;
  logic [4*K_COLUMNS-1:0] k_sum_r;
  logic [4*K_COLUMNS-1:0] k_carry_r;
  logic [4*K_COLUMNS-1:0] k_product;
  elem_k_digits_t k_floor;
  elem_k_digits_t k_digits;
  logic [EXP_W-1:0] k_value;
  // the product never carries out of its columns
  /* verilator lint_off UNUSEDSIGNAL */
  logic k_carry_out;
  logic k_all_nine;
  /* verilator lint_on UNUSEDSIGNAL */

  elem_r_k_multiple_t k_multiple[ELEM_R_K_X_DIGITS];

  for (genvar m = 0; m < ELEM_R_K_X_DIGITS; m++) begin : g_k_rom
    vdf_elem_k_rom u_k_rom (
        .i_digit   (i_norm[4*(DIGITS-ELEM_R_K_X_DIGITS+m)+:4]),
        .o_multiple(k_multiple[m])
    );
  end

  // the bias of a negative x goes into the hundredths of k
  always_comb begin
    logic [5:0] column[K_COLUMNS];
    logic [3:0] folded[K_COLUMNS];
    logic [2:0] column_tens[K_COLUMNS];
    logic [3:0] fold_sum;
    for (int i = 0; i < K_COLUMNS; i++) column[i] = '0;
    for (int m = 0; m < ELEM_R_K_X_DIGITS; m++) begin
      for (int d = 0; d < ELEM_R_K_MULTIPLE_DIGITS; d++) begin
        column[m+d] = column[m+d] + 6'(k_multiple[m][4*d+:4]);
      end
    end
    for (int a = 0; a <= ELEM_HUGE_ADJ; a++) begin
      if (i_sign && i_adj == exp_t'(a)) begin
        column[K_UNITS-2-a] = column[K_UNITS-2-a] + 6'(ELEM_R_K_BIAS);
      end
    end
    for (int i = 0; i < K_COLUMNS; i++) begin
      column_tens[i] = column[i] >= 6'd60 ? 3'd6 : column[i] >= 6'd50 ? 3'd5 :
          column[i] >= 6'd40 ? 3'd4 : column[i] >= 6'd30 ? 3'd3 :
          column[i] >= 6'd20 ? 3'd2 : column[i] >= 6'd10 ? 3'd1 : 3'd0;
      folded[i] = 4'(column[i] - 6'(column_tens[i]) * 6'd10);
    end
    k_sum_nxt   = '0;
    k_carry_nxt = '0;
    for (int i = 0; i < K_COLUMNS; i++) begin
      fold_sum = folded[i] + (i == 0 ? 4'd0 : 4'(column_tens[i-1]));
      if (fold_sum >= 4'd10) begin
        k_sum_nxt[4*i+:4] = fold_sum - 4'd10;
        if (i < K_COLUMNS - 1) k_carry_nxt[4*(i+1)] = 1'b1;
      end else begin
        k_sum_nxt[4*i+:4] = fold_sum;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_decode) begin
      k_sum_r   <= k_sum_nxt;
      k_carry_r <= k_carry_nxt;
    end
  end

  vdf_bcd_add #(
      .NUM_DIGITS(K_COLUMNS)
  ) u_k_add (
      .i_x       (k_sum_r),
      .i_y       (k_carry_r),
      .i_carry   (1'b0),
      .o_sum     (k_product),
      .o_carry   (k_carry_out),
      .o_all_nine(k_all_nine)
  );

  always_comb begin
    k_floor = '0;
    for (int a = 0; a <= ELEM_HUGE_ADJ; a++) begin
      if (i_adj == exp_t'(a)) k_floor = elem_k_digits_t'(k_product >> (4 * (K_UNITS - a)));
    end
    k_digits = i_sign ? k_floor : bcd_increment(k_floor);
    k_value  = EXP_W'(elem_k_value(k_digits));
  end

  assign o_k_value = k_value;

  // pass operands
  elem_slot_t pass_slot;
  elem_pass_const_e pass_a;
  mul_b_t pass_b;

  assign pass_slot = i_issue_ptr + ELEM_SLOT_W'(!i_func_exp && !i_func_exp10 && i_c1_one);

  always_comb begin
    pass_a = pass_slot == ELEM_SLOT_W'(2) ? CONST_LN10_LO : CONST_LN10_HI;
    pass_b = mul_b_t'(i_log_k_digits);
    if (i_func_exp) begin
      pass_a = pass_slot == '0 ? CONST_LN10_HI : CONST_LN10_LO;
      pass_b = mul_b_t'(k_digits);
    end else if (i_func_exp10) begin
      pass_b = pass_slot == ELEM_SLOT_W'(1) ? mul_b_t'(i_frac_digits) :
          mul_b_t'(i_frac_digits >> (4 * (DIGITS - MUL_B_DIGITS)));
    end else if (pass_slot == '0) begin
      pass_a = OPERAND_NORM;
      pass_b = i_log_c1;
    end
  end

  assign o_pass_a = pass_operand(pass_a, i_norm);
  assign o_pass_b = pass_b;

endmodule
