module vdf_mul
  import vdf_pkg::*;
  import vdf_mul_pkg::*;
  import vdf_residue_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush_valid,
    input tag_t i_flush_tag,

    input  logic  i_valid,
    // the raw images and the integer operand are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  upk_t  i_upk,
    /* verilator lint_on UNUSEDSIGNAL */
    // borrowed passes of vdf_elem and vdf_bin, one product bus
    input  logic  i_pass_valid,
    input  pass_t i_pass,
    input  logic  i_bin_pass_valid,
    input  pass_t i_bin_pass,
    output logic  o_pass_valid,
    output logic  o_bin_pass_valid,
    output prod_t o_pass_prod,
    output logic  o_pass_error,

    output logic o_valid,
    output rnd_t o_rnd
);

  localparam int PASS_DELAY = MUL_LAT_D64 - ARRAY_LAT;
  localparam int DISTANCE_MAX = 2 * WINDOW_DIGITS;
  localparam int DIFF_W = EXP_W + 2;
  localparam int HOLD_DIGITS = DIGITS + MUL_B_DIGITS;
  localparam int HIGH_DIGITS = DIGITS - DIGITS_D64;
  localparam int NUM_OPERANDS = 3;
  localparam int PRODUCT_INDEX_W = 2 * RESIDUE_W;

  // residue products by table, which is far shallower than the multiplier form
  function automatic logic [2**PRODUCT_INDEX_W-1:0][RESIDUE_W-1:0] product_table();
    logic [2**PRODUCT_INDEX_W-1:0][RESIDUE_W-1:0] entries;
    for (int i = 0; i < 2 ** PRODUCT_INDEX_W; i++) begin
      entries[i] = RESIDUE_W'(((i >> RESIDUE_W) * (i % (2 ** RESIDUE_W))) % 9);
    end
    return entries;
  endfunction

  localparam logic [2**PRODUCT_INDEX_W-1:0][RESIDUE_W-1:0] PRODUCT_TABLE = product_table();

  function automatic residue_t residue_product(residue_t x, residue_t y);
    return PRODUCT_TABLE[{x, y}];
  endfunction

  // operand classes
  // the source format, immediate and hold fields and the non-canonical flags are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  ctl_t ctl;
  dec_t a;
  dec_t b;
  dec_t c;
  /* verilator lint_on UNUSEDSIGNAL */
  logic fma;
  logic a_snan;
  logic b_snan;
  logic c_snan;
  logic a_nan;
  logic b_nan;
  logic c_nan;
  logic a_inf;
  logic b_inf;
  logic c_inf;
  logic a_zero;
  logic b_zero;
  logic prod_inf;
  logic prod_sign;

  assign ctl = i_upk.ctl;
  assign a = i_upk.a;
  assign b = i_upk.b;
  assign c = i_upk.c;
  assign fma = ctl.op == OP_FMA;
  assign a_snan = a.cls == CLS_SNAN;
  assign b_snan = b.cls == CLS_SNAN;
  assign c_snan = fma && c.cls == CLS_SNAN;
  assign a_nan = a_snan || a.cls == CLS_QNAN;
  assign b_nan = b_snan || b.cls == CLS_QNAN;
  assign c_nan = c_snan || (fma && c.cls == CLS_QNAN);
  assign a_inf = a.cls == CLS_INF;
  assign b_inf = b.cls == CLS_INF;
  assign c_inf = fma && c.cls == CLS_INF;
  assign a_zero = a.cls == CLS_ZERO;
  assign b_zero = b.cls == CLS_ZERO;
  assign prod_inf = a_inf || b_inf;
  assign prod_sign = a.sign ^ b.sign;

  // NaN, infinity and invalid results
  logic   known;
  cls_e   known_cls;
  logic   known_sign;
  flags_t known_flags;
  coef_t  side_coef;

  always_comb begin
    known = 1'b1;
    known_cls = CLS_QNAN;
    known_sign = 1'b0;
    known_flags = '0;
    side_coef = '0;
    if (a_nan || b_nan || c_nan) begin
      known_flags[FLAG_INVALID] = a_snan || b_snan || c_snan;
      if (a_snan || (a_nan && !b_snan && !c_snan)) begin
        known_sign = a.sign;
        side_coef  = a.coef;
      end else if (b_snan || (b_nan && !c_snan)) begin
        known_sign = b.sign;
        side_coef  = b.coef;
      end else begin
        known_sign = c.sign;
        side_coef  = c.coef;
      end
    end else if ((a_zero && b_inf) || (a_inf && b_zero) ||
                 (prod_inf && c_inf && prod_sign != c.sign)) begin
      known_flags[FLAG_INVALID] = 1'b1;
    end else if (prod_inf) begin
      known_cls  = CLS_INF;
      known_sign = prod_sign;
    end else if (c_inf) begin
      known_cls  = CLS_INF;
      known_sign = c.sign;
    end else begin
      known = 1'b0;
      known_cls = CLS_FINITE;
      known_sign = prod_sign;
      side_coef = fma ? c.coef : '0;
    end
  end

  // exponents and alignment
  logic [DIGIT_COUNT_W-1:0] a_count;
  logic [DIGIT_COUNT_W-1:0] b_count;
  logic [DIGIT_COUNT_W-1:0] c_count;
  logic [LEAD_W-1:0] prod_count;
  logic [LEAD_W-1:0] hi_count;
  exp_t prod_exp;
  exp_t add_exp;
  exp_t hi_exp;
  exp_t lo_exp;
  logic signed [DIFF_W-1:0] exp_diff;
  logic signed [DIFF_W-1:0] distance_full;
  align_shift_t distance;
  align_shift_t window_top;
  align_shift_t max_shift;
  align_shift_t shift_hi;
  align_shift_t shift_lo;
  logic prod_is_hi;
  logic eff_sub;
  logic hi_zero;

  always_comb begin
    a_count = DIGIT_COUNT_W'(digit_count(window_t'(a.coef)));
    b_count = DIGIT_COUNT_W'(digit_count(window_t'(b.coef)));
    c_count = fma ? DIGIT_COUNT_W'(digit_count(window_t'(c.coef))) : '0;
    if (a_count == '0 || b_count == '0) prod_count = '0;
    else prod_count = LEAD_W'(a_count) + LEAD_W'(b_count);

    // a multiply is aligned as an FMA whose addend is zero at the product exponent
    prod_exp = a.exp + b.exp;
    add_exp = fma ? c.exp : prod_exp;
    exp_diff = DIFF_W'(prod_exp) - DIFF_W'(add_exp);
    prod_is_hi = exp_diff >= 0;
    distance_full = prod_is_hi ? exp_diff : -exp_diff;
    distance = distance_full > DIFF_W'(DISTANCE_MAX) ? ALIGN_SHIFT_W'(DISTANCE_MAX) : ALIGN_SHIFT_W'(distance_full);
    hi_exp = prod_is_hi ? prod_exp : add_exp;
    lo_exp = prod_is_hi ? add_exp : prod_exp;

    // larger term to window top
    eff_sub = fma && prod_sign != c.sign;
    window_top = (ctl.d128 ? ALIGN_SHIFT_W'(WINDOW_DIGITS) : ALIGN_SHIFT_W'(HALF_DIGITS)) -
        (eff_sub ? ALIGN_SHIFT_W'(0) : ALIGN_SHIFT_W'(1));
    hi_count = prod_is_hi ? prod_count : LEAD_W'(c_count);
    hi_zero = hi_count == '0;
    max_shift = window_top - ALIGN_SHIFT_W'(hi_count);
    if (hi_zero) begin
      shift_hi = '0;
      shift_lo = '0;
    end else if (distance > max_shift) begin
      shift_hi = max_shift;
      shift_lo = distance - max_shift;
    end else begin
      shift_hi = distance;
      shift_lo = '0;
    end
  end

  // operand residues
  // A decimal64 coefficient has no digit above 16, so the short trees give its residue in time for
  // the array. The full residues of a decimal128 operation are registered for its second pass.
  coef_t    operand_coef        [NUM_OPERANDS];
  residue_t operand_low_residue [NUM_OPERANDS];
  residue_t operand_high_residue[NUM_OPERANDS];

  assign operand_coef[0] = a.coef;
  assign operand_coef[1] = b.coef;
  assign operand_coef[2] = c.coef;

  for (genvar k = 0; k < NUM_OPERANDS; k++) begin : g_operand
    vdf_residue #(
        .NUM_DIGITS(DIGITS_D64)
    ) u_low_residue (
        .i_digits (operand_coef[k][DIGITS_D64*4-1:0]),
        .o_residue(operand_low_residue[k])
    );

    vdf_residue #(
        .NUM_DIGITS(HIGH_DIGITS)
    ) u_high_residue (
        .i_digits (operand_coef[k][COEF_W-1:DIGITS_D64*4]),
        .o_residue(operand_high_residue[k])
    );
  end

  // Second addend alignment, from the exponents alone. It is kept apart from the distance above
  // so that the sum stage can compare the two copies at the shifters.
  logic signed [DIFF_W-1:0] check_diff;
  logic signed [DIFF_W-1:0] check_magnitude;
  logic check_prod_is_hi;
  align_shift_t check_distance;

  always_comb begin
    check_diff = fma ? DIFF_W'(a.exp) - DIFF_W'(c.exp) + DIFF_W'(b.exp) : '0;
    check_prod_is_hi = !check_diff[DIFF_W-1];
    check_magnitude = check_prod_is_hi ? check_diff : '0 - check_diff;
    if (check_magnitude >= DIFF_W'(DISTANCE_MAX)) check_distance = ALIGN_SHIFT_W'(DISTANCE_MAX);
    else check_distance = ALIGN_SHIFT_W'(check_magnitude);
  end

  mul_op_t op_nxt;

  always_comb begin
    op_nxt = '0;
    op_nxt.tag = ctl.tag;
    op_nxt.cb_idx = ctl.cb_idx;
    op_nxt.dst_en = ctl.dst_en;
    op_nxt.dst = ctl.dst;
    op_nxt.kind = op_kind(ctl.op);
    op_nxt.d128 = ctl.d128;
    op_nxt.bid = ctl.bid;
    op_nxt.rmode = ctl.rmode;
    op_nxt.known = known;
    op_nxt.cls = known_cls;
    op_nxt.sign = known_sign;
    op_nxt.flags = known_flags;
    op_nxt.side_coef = side_coef;
    op_nxt.prod_is_hi = prod_is_hi;
    op_nxt.eff_sub = eff_sub;
    op_nxt.hi_sign = prod_is_hi ? prod_sign : c.sign;
    op_nxt.lo_sign = prod_is_hi ? c.sign : prod_sign;
    op_nxt.shift_hi = shift_hi;
    op_nxt.shift_lo = shift_lo;
    op_nxt.exp = hi_zero ? lo_exp : hi_exp - EXP_W'(shift_hi);
    op_nxt.pref_exp = (fma && add_exp < prod_exp) ? add_exp : prod_exp;
    op_nxt.check = !known;
    op_nxt.prod_residue = residue_product(operand_low_residue[0], operand_low_residue[1]);
    op_nxt.side_residue = fma && !known ? operand_low_residue[2] : '0;
    op_nxt.check_distance = check_distance;
    op_nxt.check_prod_is_hi = check_prod_is_hi;
  end

  // decimal128 second pass
  logic                       hold_valid_r;
  mul_op_t                    hold_op_r;
  coef_t                      hold_a_r;
  mul_b_t                     hold_b_r;
  logic     [HOLD_DIGITS-1:0] hold_parity_r;
  logic     [HOLD_DIGITS-1:0] hold_parity_nxt;
  residue_t                   hold_low_residue_r [NUM_OPERANDS];
  residue_t                   hold_high_residue_r[NUM_OPERANDS];
  logic                       hold_side_r;

  always_comb begin
    for (int i = 0; i < DIGITS; i++) hold_parity_nxt[i] = ^a.coef[4*i+:4];
    for (int i = 0; i < MUL_B_DIGITS; i++) hold_parity_nxt[DIGITS+i] = ^b.coef[4*i+:4];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) hold_valid_r <= 1'b0;
    else hold_valid_r <= i_valid && ctl.d128 && !flushed(i_flush_valid, i_flush_tag, ctl.tag);
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      hold_op_r <= op_nxt;
      hold_a_r <= a.coef;
      hold_b_r <= b.coef[MUL_B_DIGITS*4-1:0];
      hold_parity_r <= hold_parity_nxt;
      hold_low_residue_r <= operand_low_residue;
      hold_high_residue_r <= operand_high_residue;
      hold_side_r <= fma && !known;
    end
  end

  // A flip in a hold register moves the product by a multiple of the other operand, which the
  // product residue misses for one operand in nine, so each digit is checked on its own.
  logic [HOLD_DIGITS*4-1:0] hold_digits;
  logic [  HOLD_DIGITS-1:0] hold_digit_fail;
  logic                     hold_error;

  always_comb begin
    hold_digits = {hold_b_r, hold_a_r};
    for (int i = 0; i < HOLD_DIGITS; i++) begin
      hold_digit_fail[i] = (^hold_digits[4*i+:4]) != hold_parity_r[i] || hold_digits[4*i+:4] > 4'd9;
    end
    hold_error = |hold_digit_fail;
  end

  // borrowed pass select
  logic  borrowed_valid;
  pass_t borrowed;

  always_comb begin
    borrowed_valid = i_pass_valid || i_bin_pass_valid;
    borrowed = i_bin_pass_valid ? i_bin_pass : i_pass;
  end

  // each source has its own trees, so no select comes ahead of them
  residue_t pass_a_residue;
  residue_t pass_b_residue;
  residue_t bin_pass_a_residue;
  residue_t bin_pass_b_residue;
  residue_t borrowed_residue;

  vdf_residue #(
      .NUM_DIGITS(DIGITS)
  ) u_pass_a_residue (
      .i_digits (i_pass.a),
      .o_residue(pass_a_residue)
  );

  vdf_residue #(
      .NUM_DIGITS(MUL_B_DIGITS)
  ) u_pass_b_residue (
      .i_digits (i_pass.b),
      .o_residue(pass_b_residue)
  );

  vdf_residue #(
      .NUM_DIGITS(DIGITS)
  ) u_bin_pass_a_residue (
      .i_digits (i_bin_pass.a),
      .o_residue(bin_pass_a_residue)
  );

  vdf_residue #(
      .NUM_DIGITS(MUL_B_DIGITS)
  ) u_bin_pass_b_residue (
      .i_digits (i_bin_pass.b),
      .o_residue(bin_pass_b_residue)
  );

  assign borrowed_residue = i_bin_pass_valid ? residue_product(
      bin_pass_a_residue, bin_pass_b_residue
  ) : residue_product(
      pass_a_residue, pass_b_residue
  );

  // array input
  logic       array_valid;
  pass_kind_e array_kind;
  mul_op_t    array_op;
  coef_t      array_a;
  mul_b_t     array_b;

  always_comb begin
    array_valid = i_valid;
    array_kind  = ctl.d128 ? PASS_HIGH : PASS_SINGLE;
    array_op    = op_nxt;
    array_a     = a.coef;
    array_b     = ctl.d128 ? b.coef[2*MUL_B_DIGITS*4-1:MUL_B_DIGITS*4] : b.coef[MUL_B_DIGITS*4-1:0];
    if (hold_valid_r) begin
      array_valid = 1'b1;
      array_kind = PASS_LOW;
      array_op = hold_op_r;
      array_op.prod_residue = residue_product(
        mod9_add(
          hold_low_residue_r[0], hold_high_residue_r[0]
        ),
        mod9_add(
          hold_low_residue_r[1], hold_high_residue_r[1])
      );
      array_op.side_residue = hold_side_r ?
          mod9_add(hold_low_residue_r[2], hold_high_residue_r[2]) : '0;
      array_op.check_error = hold_op_r.check_error || hold_error;
      array_a = hold_a_r;
      array_b = hold_b_r;
    end else if (borrowed_valid) begin
      array_valid = 1'b1;
      array_kind = PASS_BORROWED;
      array_op = '0;
      array_op.tag = borrowed.tag;
      array_op.owner = i_bin_pass_valid ? OWNER_BIN : OWNER_ELEM;
      array_op.prod_residue = borrowed_residue;
      array_a = borrowed.a;
      array_b = borrowed.b;
    end
  end

  logic       prod_valid;
  pass_kind_e prod_kind;
  mul_op_t    prod_op;
  wide_t      prod;

  vdf_mul_array u_array (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush_valid(i_flush_valid),
      .i_flush_tag  (i_flush_tag),
      .i_valid      (array_valid),
      .i_kind       (array_kind),
      .i_op         (array_op),
      .i_a          (array_a),
      .i_b          (array_b),
      .o_valid      (prod_valid),
      .o_kind       (prod_kind),
      .o_op         (prod_op),
      .o_prod       (prod)
  );

  // product plus addend
  vdf_mul_sum u_sum (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush_valid(i_flush_valid),
      .i_flush_tag  (i_flush_tag),
      .i_valid      (prod_valid && prod_kind != PASS_BORROWED),
      .i_op         (prod_op),
      .i_prod       (prod),
      .o_valid      (o_valid),
      .o_rnd        (o_rnd)
  );

  // borrowed product delay, one valid per owner
  logic     pass_valid_r    [  PASS_DELAY];
  logic     bin_pass_valid_r[  PASS_DELAY];
  tag_t     pass_tag_r      [  PASS_DELAY];
  prod_t    pass_prod_r     [  PASS_DELAY];
  residue_t pass_residue_r  [PASS_DELAY-1];
  logic     pass_error_r    [  PASS_DELAY];
  logic     borrowed_out;
  logic     borrowed_cut;

  assign borrowed_out = prod_valid && prod_kind == PASS_BORROWED && !flushed(
      i_flush_valid, i_flush_tag, prod_op.tag
  );

  // digits above the 51 of a borrowed product never occur
  assign borrowed_cut = prod[WIDE_W-1:PROD_DIGITS*4] != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < PASS_DELAY; i++) begin
        pass_valid_r[i] <= 1'b0;
        bin_pass_valid_r[i] <= 1'b0;
      end
    end else begin
      pass_valid_r[0] <= borrowed_out && prod_op.owner == OWNER_ELEM;
      bin_pass_valid_r[0] <= borrowed_out && prod_op.owner == OWNER_BIN;
      for (int i = 1; i < PASS_DELAY; i++) begin
        pass_valid_r[i] <= pass_valid_r[i-1] && !flushed(
            i_flush_valid, i_flush_tag, pass_tag_r[i-1]
        );
        bin_pass_valid_r[i] <= bin_pass_valid_r[i-1] && !flushed(
            i_flush_valid, i_flush_tag, pass_tag_r[i-1]
        );
      end
    end
  end

  // The product is checked against its prediction one register before it leaves, and the last
  // register by parity per digit, which fits the output budget of the port.
  residue_t                   pass_prod_residue;
  logic     [PROD_DIGITS-1:0] pass_parity_nxt;
  logic     [PROD_DIGITS-1:0] pass_parity_r;
  logic     [PROD_DIGITS-1:0] pass_parity_fail;

  vdf_residue #(
      .NUM_DIGITS(PROD_DIGITS)
  ) u_pass_residue (
      .i_digits (pass_prod_r[PASS_DELAY-2]),
      .o_residue(pass_prod_residue)
  );

  always_comb begin
    for (int i = 0; i < PROD_DIGITS; i++) begin
      pass_parity_nxt[i]  = ^pass_prod_r[PASS_DELAY-2][4*i+:4];
      pass_parity_fail[i] = (^pass_prod_r[PASS_DELAY-1][4*i+:4]) != pass_parity_r[i];
    end
  end

  always_ff @(posedge i_clk) begin
    pass_tag_r[0]     <= prod_op.tag;
    pass_prod_r[0]    <= prod[PROD_DIGITS*4-1:0];
    pass_residue_r[0] <= prod_op.prod_residue;
    pass_error_r[0]   <= prod_op.check_error || borrowed_cut;
    for (int i = 1; i < PASS_DELAY; i++) begin
      pass_tag_r[i]  <= pass_tag_r[i-1];
      pass_prod_r[i] <= pass_prod_r[i-1];
    end
    for (int i = 1; i < PASS_DELAY - 1; i++) begin
      pass_residue_r[i] <= pass_residue_r[i-1];
      pass_error_r[i]   <= pass_error_r[i-1];
    end
    pass_error_r[PASS_DELAY-1] <= pass_error_r[PASS_DELAY-2] ||
        pass_prod_residue != pass_residue_r[PASS_DELAY-2];
    pass_parity_r <= pass_parity_nxt;
  end

  assign o_pass_valid = pass_valid_r[PASS_DELAY-1];
  assign o_bin_pass_valid = bin_pass_valid_r[PASS_DELAY-1];
  assign o_pass_prod = pass_prod_r[PASS_DELAY-1];
  assign o_pass_error = (o_pass_valid || o_bin_pass_valid) &&
      (pass_error_r[PASS_DELAY-1] || |pass_parity_fail);

`ifndef SYNTHESIS
  // one array input per cycle
  a_pass_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_pass_valid && i_bin_pass_valid));

  a_pass_no_multiply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_valid && (i_pass_valid || i_bin_pass_valid)));

  // decimal128 second cycle free
  a_second_cycle_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_valid_r |-> !i_valid && !i_pass_valid && !i_bin_pass_valid);

  a_multiply_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !ctl.illegal && op_pipe(
      ctl.op
  ) == PIPE_MUL);

  a_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_valid && (o_pass_valid || o_bin_pass_valid)));

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_valid, o_pass_valid, o_bin_pass_valid}
  ));

  // prediction fields
  a_check_finite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> op_nxt.check == !op_nxt.known);

  a_check_distance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && op_nxt.check && !hi_zero |->
      9'(check_distance) == 9'(shift_hi) + 9'(shift_lo) && check_prod_is_hi == prod_is_hi);

  a_multiply_distance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !fma |-> check_distance == '0 && op_nxt.side_residue == '0);

  a_borrowed_unchecked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      array_valid && array_kind == PASS_BORROWED |-> !array_op.check);

  a_pass_error_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pass_error |-> o_pass_valid || o_bin_pass_valid);

  // borrowed product is 51 digits
  a_borrowed_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      prod_valid && prod_kind == PASS_BORROWED |-> prod[WIDE_W-1:PROD_DIGITS*4] == '0);
`endif

endmodule
