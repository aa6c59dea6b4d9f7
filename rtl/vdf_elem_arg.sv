module vdf_elem_arg
  import vdf_pkg::*;
  import vdf_elem_pkg::*;
  import vdf_elem_types_pkg::*;
(
    input logic  i_func_exp,
    input logic  i_func_exp10,
    input logic  i_func_log10,
    input logic  i_d128,
    input logic  i_sign,
    input cls_e  i_cls,
    input logic  i_zero,
    input coef_t i_norm,
    input exp_t  i_adj,

    output logic           o_special_hit,
    output logic           o_near_one,
    output rnd_t           o_special,
    output exp_t           o_int_value,
    output coef_t          o_frac_digits,
    output elem_r_lead_t   o_log_index,
    output logic           o_log_m_above_one,
    output exp_t           o_log_k,
    output elem_k_digits_t o_log_k_digits,
    output mul_b_t         o_log_c1,
    output logic           o_log_c1_one,
    output elem_r_index_t  o_log_sigma
);

  localparam int BIG_EXP = 20000;

  // small exponent to BCD
  function automatic elem_k_digits_t to_bcd(logic [EXP_W-2:0] value);
    elem_k_digits_t digits;
    digits = '0;
    for (int i = EXP_W - 2; i >= 0; i--) begin
      for (int d = 0; d < ELEM_K_DIGITS; d++) begin
        if (digits[4*d+:4] >= 4'd5) digits[4*d+:4] = digits[4*d+:4] + 4'd3;
      end
      digits = {digits[4*ELEM_K_DIGITS-2:0], value[i]};
    end
    return digits;
  endfunction

  int precision;

  assign precision = i_d128 ? DIGITS : DIGITS_D64;

  // argument classes
  logic is_nan;
  logic is_snan;
  logic is_inf;
  logic is_huge;
  logic is_tiny;
  logic is_power_ten;
  exp_t tiny_adj;

  assign is_snan = i_cls == CLS_SNAN;
  assign is_nan = is_snan || i_cls == CLS_QNAN;
  assign is_inf = i_cls == CLS_INF;
  assign tiny_adj = i_func_exp ? -exp_t'(precision + 3) : -exp_t'(precision + 4);
  assign is_huge = i_adj > exp_t'(ELEM_HUGE_ADJ) ||
      (i_adj == exp_t'(ELEM_HUGE_ADJ) && i_norm[4*DIGITS-1-:4] >= 4'd2);
  assign is_tiny = i_adj <= tiny_adj;
  assign is_power_ten = i_norm == coef_t'(1) << (4 * (DIGITS - 1));

  // exp of |x| below 10^-20 in decimal128 is taken as 1 + x and summed without iterating
  logic is_near_one;

  assign is_near_one = i_func_exp && i_d128 && i_adj <= exp_t'(ELEM_R_NEAR_ADJ);

  // argument integer and fraction
  elem_k_digits_t int_digits;
  coef_t frac_digits;
  logic is_integer;
  logic [EXP_W-1:0] int_value;

  always_comb begin
    int_digits  = '0;
    frac_digits = i_norm;
    if (!i_adj[EXP_W-1]) begin
      for (int d = 0; d <= ELEM_HUGE_ADJ; d++) begin
        if (i_adj == exp_t'(d)) begin
          int_digits  = elem_k_digits_t'(i_norm >> (4 * (DIGITS - 1 - d)));
          frac_digits = (i_norm << (4 * (d + 1))) >> (4 * (d + 1));
        end
      end
    end
  end

  assign is_integer = frac_digits == '0;
  assign int_value  = EXP_W'(elem_k_value(int_digits));

  // special results
  rnd_t special;
  logic special_hit;
  elem_k_digits_t log_digits;
  logic [EXP_W-2:0] adj_magnitude;

  assign adj_magnitude = i_adj[EXP_W-1] ? (EXP_W - 1)'(-i_adj) : i_adj[EXP_W-2:0];
  assign log_digits = to_bcd(adj_magnitude);

  always_comb begin
    special = '0;
    special_hit = 1'b1;
    special.cls = CLS_FINITE;
    if (is_nan) begin
      special.cls = CLS_QNAN;
      special.sign = i_sign;
      special.coef = rcoef_t'(i_norm);
      special.flags[FLAG_INVALID] = is_snan;
    end else if (i_func_exp || i_func_exp10) begin
      if (i_zero) begin
        special.coef = rcoef_t'(1);
      end else if (is_inf) begin
        special.cls = i_sign ? CLS_ZERO : CLS_INF;
      end else if (is_huge) begin
        special.coef = rcoef_t'(1) << (4 * (precision + 1));
        special.sticky = 1'b1;
        special.exp = exp_t'((i_sign ? -BIG_EXP : BIG_EXP) - precision - 1);
        special.pref_exp = special.exp;
      end else if (is_tiny) begin
        special.sticky = 1'b1;
        if (i_sign) begin
          for (int i = 0; i < RND_DIGITS; i++) begin
            if (i < precision + 2) special.coef[4*i+:4] = 4'd9;
          end
          special.exp = exp_t'(-(precision + 2));
        end else begin
          special.coef = rcoef_t'(1) << (4 * (precision + 1));
          special.exp  = exp_t'(-(precision + 1));
        end
        special.pref_exp = special.exp;
      end else if (is_near_one) begin
        special_hit = 1'b0;
      end else if (i_func_exp10 && is_integer) begin
        special.coef = rcoef_t'(1);
        special.exp  = i_sign ? -exp_t'(int_value) : exp_t'(int_value);
      end else begin
        special_hit = 1'b0;
      end
    end else begin
      if (i_zero) begin
        special.cls = CLS_INF;
        special.sign = 1'b1;
        special.flags[FLAG_DIVZERO] = 1'b1;
      end else if (i_sign) begin
        special.cls = CLS_QNAN;
        special.flags[FLAG_INVALID] = 1'b1;
      end else if (is_inf) begin
        special.cls = CLS_INF;
      end else if (is_power_ten && i_adj == '0) begin
        special.cls = CLS_ZERO;
      end else if (is_power_ten && i_func_log10) begin
        special.coef = rcoef_t'(log_digits);
        special.sign = i_adj[EXP_W-1];
      end else begin
        special_hit = 1'b0;
      end
    end
  end

  // the logarithm argument is split as x = m 10^k with m in [0.5, 5), and c1 is read from the
  // two leading digits of m
  elem_r_lead_t log_index;
  logic log_m_above_one;
  exp_t log_k;
  logic [EXP_W-2:0] log_k_magnitude;
  elem_k_digits_t log_k_digits;
  mul_b_t log_c1;
  logic log_c1_one;
  logic log_near;
  lz_t log_zeros;
  lz_t log_nines;
  elem_r_index_t log_sigma;

  assign log_index = i_norm[4*DIGITS-1-:4*ELEM_R_LEAD_DIGITS];
  assign log_m_above_one = i_norm[4*DIGITS-1-:4] < 4'd5;
  assign log_k = log_m_above_one ? i_adj : i_adj + 1'b1;
  assign log_k_magnitude = log_k[EXP_W-1] ? (EXP_W - 1)'(-log_k) : log_k[EXP_W-2:0];
  assign log_k_digits = to_bcd(log_k_magnitude);

  vdf_elem_c1_rom u_c1_rom (
      .i_index(log_index),
      .o_c1   (log_c1)
  );

  assign log_c1_one = log_c1 == mul_b_t'(1) << (4 * (MUL_B_DIGITS - 1));
  assign log_near   = log_c1_one && log_k == '0 && !i_func_exp && !i_func_exp10;

  // leading zeros or nines
  always_comb begin
    log_zeros = LZ_W'(DIGITS - 1);
    for (int i = 0; i < DIGITS - 1; i++) begin
      if (i_norm[4*i+:4] != 4'd0) log_zeros = LZ_W'(DIGITS - 2 - i);
    end
    log_nines = LZ_W'(DIGITS);
    for (int i = 0; i < DIGITS; i++) begin
      if (i_norm[4*i+:4] != 4'd9) log_nines = LZ_W'(DIGITS - 1 - i);
    end
    if (log_nines != '0) log_nines = log_nines - 1'b1;
  end

  always_comb begin
    int near_zeros;
    near_zeros = log_m_above_one ? int'(log_zeros) : int'(log_nines);
    log_sigma  = (log_near && near_zeros > 2) ? ELEM_R_INDEX_W'(near_zeros - 2) : '0;
  end

  assign o_special_hit = special_hit;
  assign o_near_one = is_near_one;
  assign o_special = special;
  assign o_int_value = exp_t'(int_value);
  assign o_frac_digits = frac_digits;
  assign o_log_index = log_index;
  assign o_log_m_above_one = log_m_above_one;
  assign o_log_k = log_k;
  assign o_log_k_digits = log_k_digits;
  assign o_log_c1 = log_c1;
  assign o_log_c1_one = log_c1_one;
  assign o_log_sigma = log_sigma;

endmodule
