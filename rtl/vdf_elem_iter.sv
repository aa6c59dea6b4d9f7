module vdf_elem_iter
  import vdf_pkg::*;
  import vdf_elem_pkg::*;
  import vdf_elem_types_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic          i_clear,
    input prod_t         i_pass_prod,
    input coef_t         i_norm,
    input logic          i_place,
    input logic          i_place_norm,
    input elem_shift_t   i_place_shift,
    input logic          i_place_negate,
    input logic          i_add_ten_ln10,
    input logic          i_first,
    input logic          i_step,
    input elem_r_index_t i_index,
    input logic          i_log_step,
    input elem_r_digit_t i_log_digit,

    output elem_r_w_t                             o_w_sum,
    output logic            [ELEM_R_W_DIGITS-1:0] o_w_carry,
    output elem_r_digit_t                         o_digit,
    output elem_r_first_e_t                       o_first_e
);

  localparam int WD = ELEM_R_W_DIGITS;
  localparam int W_BITS = 4 * WD;
  localparam int FIRST_DIGITS = 4;
  localparam int ROWS = 2 * ELEM_R_DIGIT_MAX;

  // carry-save remainder W
  elem_r_w_t              w_sum_r;
  logic          [WD-1:0] w_carry_r;
  logic                   w_update;
  elem_r_w_t              w_sum_nxt;
  logic          [WD-1:0] w_carry_nxt;

  // digit selection
  elem_r_lead_t           first_index;
  logic          [   4:0] lead_tens;
  logic          [   4:0] lead_units;
  logic          [   4:0] lead_tenths;
  logic                   round_up;
  logic          [   6:0] lead_value;
  elem_r_digit_t          digit;

  // first factor index
  assign first_index = elem_r_lead_t'(elem_lead_sum(
      w_sum_r[W_BITS-1-:4*ELEM_EST_DIGITS], w_carry_r[WD-1-:ELEM_EST_DIGITS], FIRST_DIGITS
  ) >> (4 * (FIRST_DIGITS - ELEM_R_LEAD_DIGITS)));

  // first factor table
  elem_r_first_e_t first_e;
  elem_r_w_t       first_term;

  vdf_elem_first_rom u_first_rom (
      .i_index(first_index),
      .o_e    (first_e),
      .o_term (first_term)
  );

  // leading position sums
  assign lead_tens = {1'b0, w_sum_r[4*(WD-1)+:4]} + 5'(w_carry_r[WD-1]);
  assign lead_units = {1'b0, w_sum_r[4*(WD-2)+:4]} + 5'(w_carry_r[WD-2]);
  assign lead_tenths = {1'b0, w_sum_r[4*(WD-3)+:4]} + 5'(w_carry_r[WD-3]);

  // the hundredths are left out of the round-up to shorten the step
  assign round_up = lead_tenths >= 5'd5;

  always_comb begin
    lead_value = 7'(lead_tens == 5'd10 ? 5'd0 : lead_tens) * 7'd10 + 7'(lead_units) + 7'(round_up);
    if (lead_value >= 7'd100) lead_value = lead_value - 7'd100;
    digit = lead_value >= 7'd50 ? elem_r_digit_t'(lead_value - 7'd100) :
        elem_r_digit_t'(lead_value);
  end

  // log step product table
  function automatic elem_product_table_t product_table();
    elem_product_table_t table_out;
    table_out = '0;
    for (int e = -9; e <= 9; e++) begin
      for (int v = 0; v <= 10; v++) begin
        int product;
        product = (e < 0 ? -e : e) * v;
        if (e < 0) begin
          table_out[e+2**ELEM_R_DIGIT_W][v] = {4'(9 - product / 10), 4'(9 - product % 10)};
        end else begin
          table_out[e][v] = {4'(product / 10), 4'(product % 10)};
        end
      end
    end
    return table_out;
  endfunction

  localparam elem_product_table_t DIGIT_PRODUCT = product_table();

  logic log_wrap;
  logic [3:0] log_magnitude;
  logic log_negative;
  logic [W_BITS+3:0] shifted_sum;
  logic [WD:0] shifted_carry;
  elem_r_w_t units_term;
  elem_r_w_t tens_term;
  elem_r_w_t wrap_term;

  // the wrap is read from the tens position alone, without the ripple of the estimate
  assign log_wrap = lead_tens >= 5'd5;
  assign log_negative = i_log_digit[ELEM_R_DIGIT_W-1];
  assign log_magnitude = log_negative ? 4'(-i_log_digit) : 4'(i_log_digit);

  // W shifted before the digit
  assign shifted_sum = {w_sum_r, 4'd0} >> (4 * (int'(i_index) - 1));
  assign shifted_carry = {w_carry_r, 1'b0} >> (int'(i_index) - 1);

  // the carry out of the digit term 10 e leaves the register, so only the digit sum mod 10 is
  // kept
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

  // step rows from index register
  elem_r_rows_t row_table;
  logic [ROWS-1:0] row_select;
  elem_r_row_t step_row;
  elem_r_w_t step_term;
  elem_r_w_t repeat_term;
  logic repeat_step;

  // index 1 repeats step 2
  assign repeat_step = i_step && i_index == ELEM_R_INDEX_W'(1);

  function automatic logic signed [3:0] row_digit(int row);
    return row < ELEM_R_DIGIT_MAX ? 4'(row - ELEM_R_DIGIT_MAX) : 4'(row - ELEM_R_DIGIT_MAX + 1);
  endfunction

  vdf_elem_row_rom u_row_rom (
      .i_index(elem_r_row_index_t'(i_index)),
      .o_rows (row_table)
  );

  always_comb begin
    for (int r = 0; r < ROWS; r++) row_select[r] = digit == elem_r_digit_t'(row_digit(r));
    step_row = '0;
    for (int r = 0; r < ROWS; r++) if (row_select[r]) step_row = step_row | row_table[r];
    step_term = elem_r_w_t'(step_row);
    step_term[4*(WD-1)+:4] = digit[ELEM_R_DIGIT_W-1] ? 4'(-digit) :
        (digit == '0 ? 4'd0 : 4'(5'd10 - digit));
    repeat_term = elem_r_w_t'(step_row);
    repeat_term[4*(WD-2)+:4] = step_term[4*(WD-1)+:4];
    repeat_term[4*(WD-1)+:4] = !digit[ELEM_R_DIGIT_W-1] && digit != '0 ? 4'd9 : 4'd0;
  end

  // a negated operand takes the nine's complement without the unit, so it lands one unit of the
  // last W digit low
  elem_r_w_t placed;

  always_comb begin
    placed = elem_r_w_t'(elem_place(i_place_norm ? prod_t'(i_norm) : i_pass_prod, i_place_shift));
    if (i_place_negate) begin
      for (int i = 0; i < WD; i++) placed[4*i+:4] = 4'd9 - placed[4*i+:4];
    end
  end

  // next remainder
  always_comb begin
    elem_cs_t  held;
    elem_cs_t  shifted;
    elem_cs_t  loaded;
    elem_cs_t  log_next;
    elem_acc_t operand;
    logic      complement;
    w_update = i_place || i_add_ten_ln10 || i_first || i_step || i_log_step;
    held.digits = elem_acc_t'(w_sum_r);
    held.carries = ELEM_CS_DIGITS'(w_carry_r);
    shifted.digits = elem_acc_t'({w_sum_r[W_BITS-5:0], 4'd0});
    shifted.carries = ELEM_CS_DIGITS'({w_carry_r[WD-2:0], 1'b0});

    operand = elem_acc_t'(placed);
    complement = 1'b0;
    if (i_first) begin
      operand = elem_acc_t'(first_term);
      complement = 1'b1;
    end else if (repeat_step) begin
      operand = elem_acc_t'(repeat_term);
    end else if (i_step) begin
      operand = elem_acc_t'(step_term);
    end else if (i_add_ten_ln10) begin
      operand = elem_acc_t'(ELEM_R_W_NEG_TEN_LN10);
    end
    loaded = elem_cs_add((i_first || (i_step && !repeat_step)) ? shifted : held, operand,
                         complement, complement);

    log_next = elem_cs_add(shifted, elem_acc_t'(wrap_term), !log_negative, !log_negative);
    log_next = elem_cs_add(log_next, elem_acc_t'(units_term), 1'b0, log_negative);
    log_next = elem_cs_add(log_next, elem_acc_t'(tens_term), 1'b0, log_negative);

    w_sum_nxt = i_log_step ? log_next.digits[W_BITS-1:0] : loaded.digits[W_BITS-1:0];
    w_carry_nxt = i_log_step ? log_next.carries[WD-1:0] : loaded.carries[WD-1:0];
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

  assign o_w_sum   = w_sum_r;
  assign o_w_carry = w_carry_r;
  assign o_digit   = digit;
  assign o_first_e = first_e;

`ifndef SYNTHESIS
  // each digit has a row
  logic [3:0] digit_magnitude;

  assign digit_magnitude = digit[ELEM_R_DIGIT_W-1] ? 4'(-digit) : 4'(digit);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_step |-> digit_magnitude <= 4'(ELEM_R_DIGIT_MAX) &&
      (i_index != ELEM_R_INDEX_W'(2) || digit_magnitude <= 4'd1));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_step |-> i_index >= ELEM_R_INDEX_W'(1) && i_index <= ELEM_R_INDEX_W'(ELEM_R_ITER_D128));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_log_step |-> i_index >= ELEM_R_INDEX_W'(2));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_place, i_add_ten_ln10, i_first, i_step, i_log_step}
  ));

  // placements inside shifter range
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_place |-> int'(i_place_shift) >= -ELEM_SHIFT_BIAS &&
      int'(i_place_shift) < (1 << (ELEM_SHIFT_W - 1)) - ELEM_SHIFT_BIAS);
`endif

endmodule
