module vdf_elem_log
  import vdf_pkg::*;
  import vdf_elem_pkg::*;
  import vdf_elem_types_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                                i_clear,
    input logic                                i_d128,
    input logic                                i_log10,
    input logic                                i_start,
    input elem_r_index_t                       i_start_index,
    input elem_est_t                           i_w_lead,
    input logic          [ELEM_EST_DIGITS-1:0] i_w_lead_carry,

    // digit selection and accumulation
    input  logic           i_select,
    input  logic           i_apply,
    output elem_r_digit_t  o_digit,
    input  prod_t          i_pass_prod,
    input  coef_t          i_norm,
    input  elem_x_shift_t  i_x_shift,
    input  logic           i_product_low,
    input  logic           i_place_negate,
    input  logic           i_capture,
    input  logic           i_add_valid,
    input  logic           i_add_x,
    input  logic           i_init,
    input  logic           i_unit,
    input  elem_r_lead_t   i_first_index,
    input  elem_k_digits_t i_k_digits,
    input  logic           i_k_negative,

    // resolve and result
    input  logic      i_resolve,
    input  logic      i_settle,
    output elem_acc_t o_magnitude,
    output logic      o_negative
);

  localparam int B_BITS = 4 * ELEM_B_DIGITS;
  localparam int EST_DIGITS = ELEM_EST_DIGITS;
  localparam int T_DIGITS = ELEM_R_T_FRAC + 2;
  localparam int PAD_DIGITS = ELEM_R_A_FRAC - ELEM_R_T_FRAC;
  localparam int FILL_DIGITS = ELEM_B_DIGITS;
  localparam int SHIFT_LIMIT = T_DIGITS + PAD_DIGITS;
  localparam int HALF_UNIT = 500;
  localparam int HALF_STEPS = ELEM_HALF_STEPS;
  localparam int SHADOW_FIRST = 4;

  // a negative term is floored, and a shift past the whole term leaves only the fill
  function automatic elem_acc_t align(elem_r_t_t term, int shift);
    logic [4*(FILL_DIGITS+T_DIGITS+PAD_DIGITS)-1:0] wide;
    logic [3:0] fill;
    fill = term[4*T_DIGITS-1-:4] >= 4'd5 ? 4'd9 : 4'd0;
    wide = {{FILL_DIGITS{fill}}, term, {PAD_DIGITS{4'd0}}};
    return elem_acc_t'(wide >> (4 * (shift > SHIFT_LIMIT ? SHIFT_LIMIT : shift)));
  endfunction

  // Thresholds are compared against the estimate as unsigned BCD after adding 5 to its top digit,
  // which maps the ten's complement range -50.000 to 49.999 onto 0 to 99999 in order.
  function automatic int ceil_tenth(int value);
    return value >= 0 ? (value + 9) / 10 : -(-value / 10);
  endfunction

  function automatic elem_thresholds_t select_thresholds(logic first_step);
    elem_thresholds_t table_out;
    for (int h = 0; h < HALF_STEPS; h++) begin
      int count;
      int rest;
      // threshold in units of 10^-3
      count = first_step ? ceil_tenth(ELEM_R_THR_LOG2[h] - 5) : 1000 * h - 8500;
      rest  = count + 50000;
      for (int i = 0; i < EST_DIGITS; i++) begin
        table_out[h][4*i+:4] = 4'(rest % 10);
        rest = rest / 10;
      end
    end
    return table_out;
  endfunction

  localparam elem_thresholds_t SLOW_THR = select_thresholds(1'b0);
  localparam elem_thresholds_t FIRST_THR = select_thresholds(1'b1);

  // local copies, so that the table terms and their shifts start from registers of this module
  logic log10_r;
  logic d128_r;
  elem_r_index_t index_r;
  elem_r_index_t shift_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      log10_r <= i_log10;
      d128_r  <= i_d128;
      index_r <= i_start_index;
      shift_r <= ELEM_R_INDEX_W'(2);
    end else if (i_apply) begin
      index_r <= index_r + 1'b1;
      shift_r <= shift_r + 1'b1;
    end
  end

  // five-digit estimate of W
  elem_est_t west;
  logic west_carry;

  assign {west_carry, west} = elem_lead_sum(i_w_lead, i_w_lead_carry, EST_DIGITS);

  // slow selection
  elem_est_t biased_west;
  logic [HALF_STEPS-1:0] above;
  elem_r_digit_t slow_digit;

  always_comb begin
    biased_west = west;
    biased_west[4*EST_DIGITS-1-:4] = west[4*EST_DIGITS-1-:4] >= 4'd5 ?
        west[4*EST_DIGITS-1-:4] - 4'd5 : west[4*EST_DIGITS-1-:4] + 4'd5;
    for (int h = 0; h < HALF_STEPS; h++) begin
      above[h] = biased_west >= (int'(index_r) == 2 ? FIRST_THR[h] : SLOW_THR[h]);
    end
    slow_digit = above[0] ? elem_r_digit_t'(0) : elem_r_digit_t'(9);
    for (int h = 0; h < HALF_STEPS; h++) begin
      if (above[h] && (h == HALF_STEPS - 1 || !above[h+1])) begin
        slow_digit = slow_digit | elem_r_digit_t'(8 - h);
      end
    end
  end

  // fast selection
  elem_r_digit_t digit_r;
  elem_r_digit_t digit_nxt;
  logic [3:0] fast_high;
  logic [3:0] fast_low;
  elem_r_digit_t fast_digit;

  always_comb begin
    logic [4:0] units_sum;
    logic [3:0] digit_mod;
    logic [3:0] tenths;
    logic round_up;
    digit_mod = digit_r[ELEM_R_DIGIT_W-1] ? 4'(digit_r + elem_r_digit_t'(10)) : 4'(digit_r);
    units_sum = {1'b0, west[4*EST_DIGITS-5-:4]} + {1'b0, digit_mod};
    fast_high = units_sum >= 5'd10 ? 4'(units_sum - 5'd10) : units_sum[3:0];
    tenths = west[4*EST_DIGITS-9-:4];
    round_up = west[4*EST_DIGITS-13-:4] >= 4'd5;
    fast_low = tenths + 4'(round_up);
    if (fast_low == 4'd10) begin
      fast_low  = 4'd0;
      fast_high = fast_high == 4'd9 ? 4'd0 : fast_high + 4'd1;
    end
    fast_digit = fast_high >= 4'd5 ? elem_r_digit_t'(10) - elem_r_digit_t'(fast_low) :
        -elem_r_digit_t'(fast_low);
  end

  assign digit_nxt = i_select ? slow_digit : fast_digit;

  always_ff @(posedge i_clk) begin
    if (i_select || i_apply) digit_r <= digit_nxt;
  end

  assign o_digit = digit_r;

  // accumulator B
  elem_acc_t acc_sum_r;
  logic [ELEM_B_DIGITS-1:0] acc_carry_r;
  elem_cs_t acc_nxt;
  logic series;
  logic cube_in_range;
  int term_shift;

  assign series = int'(index_r) > (d128_r ? ELEM_R_J_TABLE : ELEM_R_J_TABLE_D64);
  assign term_shift = int'(shift_r);

  // The cubic term is left out once it lies wholly below the last digit of B. Its floor would
  // otherwise add a unit of B at every step with a negative digit.
  assign cube_in_range = term_shift + 2 * int'(index_r) < SHIFT_LIMIT;

  // a negative result starts one unit of B low, so that the nine's complement of B is its
  // magnitude
  logic result_negative;

  assign result_negative = i_k_negative ||
      (i_k_digits == '0 && i_first_index[4*ELEM_R_LEAD_DIGITS-1-:4] >= 4'd5);

  // products are registered before they are added, and without the flush, to keep the late
  // product and flush inputs out of the accumulator
  elem_acc_t x_placed;
  elem_acc_t product_high;
  elem_acc_t product_low;
  elem_acc_t product_r;
  logic product_negate_r;

  assign x_placed = elem_acc_t'(i_norm) >> (4 * int'(i_x_shift));
  assign product_high = elem_place(i_pass_prod, -elem_shift_t'(ELEM_R_A_FRAC - 33));
  assign product_low = elem_place(i_pass_prod, elem_shift_t'(67 - ELEM_R_A_FRAC));

  always_ff @(posedge i_clk) begin
    if (i_capture) begin
      product_r <= i_product_low ? product_low : product_high;
      product_negate_r <= i_place_negate;
    end
  end

  // four terms per cycle
  elem_acc_t term_product;
  elem_acc_t term_log;
  elem_acc_t term_extra;
  elem_acc_t term_cube;
  logic product_subtract;
  logic log_subtract;
  logic extra_subtract;
  logic cube_subtract;

  // logarithm tables
  elem_r_t_t table_term;
  elem_r_t_t linear_term;
  elem_r_t_t quadratic_term;
  elem_r_t_t cubic_term;
  elem_r_t_t first_term;

  vdf_elem_log_rom u_log_rom (
      .i_log10(log10_r),
      .i_index(index_r),
      .i_digit(digit_r),
      .o_term (table_term)
  );

  vdf_elem_series_rom u_series_rom (
      .i_log10    (log10_r),
      .i_digit    (digit_r),
      .o_linear   (linear_term),
      .o_quadratic(quadratic_term),
      .o_cubic    (cubic_term)
  );

  vdf_elem_log_first_rom u_first_rom (
      .i_log10(log10_r),
      .i_index(i_first_index),
      .o_term (first_term)
  );

  always_comb begin
    term_product = i_add_valid ? product_r : '0;
    product_subtract = i_add_valid && product_negate_r;

    term_log = '0;
    log_subtract = i_apply || i_init;
    if (i_apply && !series) term_log = align(table_term, term_shift);
    else if (i_apply) term_log = align(linear_term, term_shift);
    else if (i_init) term_log = align(first_term, 0);

    term_extra = '0;
    extra_subtract = 1'b0;
    if (i_apply && series) begin
      term_extra = align(quadratic_term, term_shift + int'(index_r));
    end else if (i_init && log10_r) begin
      term_extra = elem_acc_t'(i_k_digits) << (4 * ELEM_R_A_FRAC);
      extra_subtract = i_k_negative;
    end else if (i_unit) begin
      term_extra = elem_acc_t'(1) << (4 * ELEM_R_A_FRAC);
    end

    term_cube = '0;
    cube_subtract = i_apply && series && cube_in_range;
    if (i_add_x) begin
      term_cube = x_placed;
      cube_subtract = i_place_negate;
    end else if (i_init && result_negative) begin
      term_cube = {ELEM_B_DIGITS{4'd9}};
    end else if (cube_subtract) begin
      term_cube = align(cubic_term, term_shift + 2 * int'(index_r));
    end

    acc_nxt.digits = acc_sum_r;
    acc_nxt.carries = acc_carry_r;
    acc_nxt = elem_cs_add(acc_nxt, term_product, product_subtract, product_subtract);
    acc_nxt = elem_cs_add(acc_nxt, term_log, log_subtract, log_subtract);
    acc_nxt = elem_cs_add(acc_nxt, term_extra, extra_subtract, extra_subtract);
    acc_nxt = elem_cs_add(acc_nxt, term_cube, cube_subtract, cube_subtract);
  end

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      acc_sum_r   <= '0;
      acc_carry_r <= '0;
    end else begin
      acc_sum_r   <= acc_nxt.digits;
      acc_carry_r <= acc_nxt.carries;
    end
  end

  // resolve, then take the magnitude
  elem_cs_t acc_value;
  elem_acc_t resolved_r;
  elem_acc_t negated;
  elem_acc_t magnitude_r;
  logic negative_r;

  assign acc_value.digits  = acc_sum_r;
  assign acc_value.carries = acc_carry_r;

  // magnitude of a negative B
  always_comb begin
    for (int i = 0; i < ELEM_B_DIGITS; i++) negated[4*i+:4] = 4'd9 - resolved_r[4*i+:4];
  end

  always_ff @(posedge i_clk) begin
    if (i_resolve) resolved_r <= elem_cs_resolve(acc_value);
    if (i_settle) begin
      negative_r  <= resolved_r[B_BITS-1-:4] >= 4'd5;
      magnitude_r <= resolved_r[B_BITS-1-:4] >= 4'd5 ? negated : resolved_r;
    end
  end

  assign o_magnitude = magnitude_r;
  assign o_negative  = negative_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_select && i_apply));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({i_apply, i_init, i_unit}));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_add_x |-> !i_apply && !i_init);

  // later digits stay in -5..5
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_apply && index_r != ELEM_R_INDEX_W'(2) |-> digit_r >= -5'sd5 && digit_r <= 5'sd5);

  // unclamped digit inside -9..9
  function automatic int west_value(elem_est_t estimate);
    int value;
    value = 0;
    for (int i = EST_DIGITS - 1; i >= 0; i--) value = value * 10 + int'(estimate[4*i+:4]);
    return estimate[4*EST_DIGITS-1-:4] >= 4'd5 ? value - 100000 : value;
  endfunction

  int west_now;
  int west_next;

  assign west_now  = west_value(west);
  assign west_next = 10 * (west_now + 1000 * int'(digit_r));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_select && index_r != ELEM_R_INDEX_W'(2) |->
      west_now >= -19 * HALF_UNIT && west_now < 19 * HALF_UNIT);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_apply && int'(index_r) >= SHADOW_FIRST |->
      west_next >= -19 * HALF_UNIT && west_next < 19 * HALF_UNIT);

  // one-digit wrap agrees with estimate
  logic [4:0] lead_tens;

  assign lead_tens = {1'b0, i_w_lead[4*EST_DIGITS-1-:4]} + 5'(i_w_lead_carry[EST_DIGITS-1]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_apply |-> (lead_tens >= 5'd5) == (west_carry || west[4*EST_DIGITS-1-:4] >= 4'd5));

  // estimate from the leading digits
  int lead_sum;
  int west_plain;

  always_comb begin
    lead_sum   = 0;
    west_plain = 0;
    for (int i = EST_DIGITS - 1; i >= 0; i--) begin
      lead_sum   = lead_sum * 10 + int'(i_w_lead[4*i+:4]) + int'(i_w_lead_carry[i]);
      west_plain = west_plain * 10 + int'(west[4*i+:4]);
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      west_plain == lead_sum || west_plain == lead_sum - 100000);
`endif

endmodule
