module vdf_bin
  import vdf_pkg::*;
  import vdf_bin_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush_valid,
    input tag_t i_flush_tag,

    input logic i_valid,
    // only source a and the routing fields of the control are read
    /* verilator lint_off UNUSEDSIGNAL */
    input upk_t i_upk,
    /* verilator lint_on UNUSEDSIGNAL */

    // borrowed passes
    output logic  o_pass_valid,
    output pass_t o_pass,
    input  logic  i_pass_valid,
    input  prod_t i_pass_prod,
    input  logic  i_pass_error,

    output logic o_valid,
    output rnd_t o_rnd
);

  localparam int KD = BIN_CONST_DIGITS;
  localparam int SLICE = MUL_B_DIGITS;
  localparam int SLICE_W = 4 * SLICE;
  localparam int PAYLOAD_DIGITS = DIGITS_D64 - 1;

  // stage numbers count cycles from the input
  localparam int PROD_FIRST = BIN_PASS_FIRST + MUL_LAT_D64;
  localparam int SUM_STAGE = PROD_FIRST + BIN_PASSES;
  localparam int EXTRACT_STAGE = SUM_STAGE + 1;
  localparam int STAGES = BIN_LAT;

  // P is kept from the lowest digit that a sticky bit reads up to the top of N
  localparam int SUM_LOW = D2B_NOISE_DIGITS;
  localparam int SUM_TOP = KD + D2B_N_DIGITS;

  // leading digit of a binary64 to decimal64 product, and its window
  localparam int LEAD_MIN = KD - 1;
  localparam int LEAD_MAX = KD + B2D_SOURCE_DIGITS - 1;
  localparam int WINDOW_LOW_MIN = LEAD_MIN - BIN_WINDOW_DIGITS + 1;
  localparam int WINDOW_W = 4 * BIN_WINDOW_DIGITS;

  // a NaN payload is multiplied by 10^KD, so it comes back as N
  localparam pass_const_t NAN_CONST = pass_const_t'(1) << (4 * KD);

  // stage valids and what each operation carries along
  logic [STAGES:1] valid_r;
  logic [STAGES:1] valid_nxt;
  bin_meta_t meta_r[1:EXTRACT_STAGE];

  always_comb begin
    valid_nxt[1] = i_valid && !flushed(i_flush_valid, i_flush_tag, i_upk.ctl.tag);
    for (int s = 2; s <= STAGES; s++) begin
      valid_nxt[s] = valid_r[s-1] && !flushed(i_flush_valid, i_flush_tag, meta_r[s-1].tag);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= valid_nxt;
  end

  // input decode
  // the non-canonical flag does not change the value
  /* verilator lint_off UNUSEDSIGNAL */
  dec_t a;
  /* verilator lint_on UNUSEDSIGNAL */
  logic to_bin;
  logic a_finite;
  logic a_nan;

  assign a = i_upk.a;
  assign to_bin = i_upk.ctl.op == OP_CVT_TO_B64;
  assign a_finite = a.cls == CLS_FINITE;
  assign a_nan = a.cls == CLS_QNAN || a.cls == CLS_SNAN;

  // decimal64 source: digit count, leading-digit exponent split into coarse and fine
  logic       [DIGIT_COUNT_W-1:0] length;
  logic       [   D2B_LEAD_W-1:0] exp_offset;
  logic       [   D2B_FINE_W-1:0] d2b_fine;
  d2b_index_t                     d2b_index;

  always_comb begin
    length = '0;
    for (int i = 0; i < DIGITS_D64; i++) begin
      if (a.coef[4*i+:4] != 4'd0) length = DIGIT_COUNT_W'(i + 1);
    end
  end

  assign exp_offset = D2B_LEAD_W'(a.exp + exp_t'(length) - exp_t'(D2B_EXP10_MIN + 1));
  assign d2b_fine   = exp_offset[D2B_FINE_W-1:0];
  assign d2b_index  = exp_offset[D2B_LEAD_W-1:D2B_FINE_W];

  // binary64 source: the exponent is 32 * coarse already
  exp_t       b2d_coarse;
  b2d_index_t b2d_index;

  assign b2d_coarse = a.exp >>> B2D_FINE_W;
  assign b2d_index  = b2d_index_t'(b2d_coarse - exp_t'(B2D_COARSE_MIN));

  // operand and its digit shift
  source_t                   operand;
  logic    [BIN_SHIFT_W-1:0] shift;

  always_comb begin
    operand = '0;
    shift   = '0;
    if (a_finite && to_bin) begin
      operand = source_t'(a.coef[4*DIGITS_D64-1:0]);
      shift   = BIN_SHIFT_W'(D2B_NORM_DIGITS) - BIN_SHIFT_W'(length) + BIN_SHIFT_W'(d2b_fine);
    end else if (a_finite) begin
      operand = a.coef[4*B2D_SOURCE_DIGITS-1:0];
    end else if (a_nan && a.coef[COEF_W-1:4*PAYLOAD_DIGITS] == '0) begin
      operand = source_t'(a.coef[4*PAYLOAD_DIGITS-1:0]);
    end
  end

  bin_meta_t meta_in;

  always_comb begin
    meta_in = '0;
    meta_in.tag = i_upk.ctl.tag;
    meta_in.cb_idx = i_upk.ctl.cb_idx;
    meta_in.dst_en = i_upk.ctl.dst_en;
    meta_in.dst = i_upk.ctl.dst;
    meta_in.bid = i_upk.ctl.bid;
    meta_in.rmode = i_upk.ctl.rmode;
    meta_in.to_bin = to_bin;
    meta_in.sign = a.sign;
    meta_in.cls = a.cls;
    meta_in.fine = d2b_fine;
  end

  // stage 1 registers
  source_t                      operand_r;
  logic       [BIN_SHIFT_W-1:0] shift_r;
  b2d_index_t                   b2d_index_r;
  d2b_index_t                   d2b_index_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      operand_r   <= operand;
      shift_r     <= shift;
      b2d_index_r <= b2d_index;
      d2b_index_r <= d2b_index;
    end
  end

  // constant tables
  bin_const_t b2d_const;
  bin_scale_t b2d_scale;
  bin_const_t d2b_const;
  bin_scale_t d2b_scale;

  vdf_bin_b2d_rom u_b2d_rom (
      .i_index(b2d_index_r),
      .o_const(b2d_const),
      .o_scale(b2d_scale)
  );

  vdf_bin_d2b_rom u_d2b_rom (
      .i_index(d2b_index_r),
      .o_const(d2b_const),
      .o_scale(d2b_scale)
  );

  // operand shift and constant select
  coef_t       shifted;
  pass_const_t constant;
  bin_scale_t  scale;
  logic        pass_nan;

  assign pass_nan = meta_r[1].cls == CLS_QNAN || meta_r[1].cls == CLS_SNAN;
  assign shifted = coef_t'(operand_r) << {shift_r, 2'b00};
  assign scale = meta_r[1].to_bin ? d2b_scale : b2d_scale;

  always_comb begin
    if (pass_nan) constant = NAN_CONST;
    else if (meta_r[1].to_bin) constant = pass_const_t'(d2b_const);
    else constant = pass_const_t'(b2d_const);
  end

  // operation record shift, with the scale from the table
  bin_meta_t meta_scaled;

  always_comb begin
    meta_scaled = meta_r[1];
    meta_scaled.scale = scale;
  end

  // The verdict of each pass joins the record of the conversion whose product is on the bus.
  bin_meta_t meta_nxt[2:EXTRACT_STAGE];

  always_comb begin
    meta_nxt[2] = meta_scaled;
    for (int s = 3; s <= EXTRACT_STAGE; s++) begin
      meta_nxt[s] = meta_r[s-1];
      if (s > PROD_FIRST && s <= PROD_FIRST + BIN_PASSES) begin
        meta_nxt[s].check_error = meta_r[s-1].check_error || (i_pass_valid && i_pass_error);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) meta_r[1] <= meta_in;
    for (int s = 2; s <= EXTRACT_STAGE; s++) begin
      if (valid_r[s-1]) meta_r[s] <= meta_nxt[s];
    end
  end

  // passes, low constant slice first
  logic                                        pass_valid_r;
  pass_t                                       pass_r;
  logic  [4*(BIN_PASS_CONST_DIGITS-SLICE)-1:0] const_rest_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pass_valid_r <= 1'b0;
    else pass_valid_r <= |valid_nxt[BIN_PASS_FIRST+:BIN_PASSES];
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      pass_r.tag   <= meta_r[1].tag;
      pass_r.a     <= shifted;
      pass_r.b     <= constant[SLICE_W-1:0];
      const_rest_r <= constant[4*BIN_PASS_CONST_DIGITS-1:SLICE_W];
    end else if (|valid_r[BIN_PASS_FIRST+:BIN_PASSES-1]) begin
      pass_r.b     <= const_rest_r[SLICE_W-1:0];
      const_rest_r <= const_rest_r >> SLICE_W;
    end
  end

  assign o_pass_valid = pass_valid_r;
  assign o_pass = pass_r;

  // first product, digits 17 to 50
  coef_t first_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[PROD_FIRST]) first_r <= i_pass_prod[4*PROD_DIGITS-1:SLICE_W];
  end

  // The sum of two products of a 34-digit by a 17-digit number stays below 10^51, so neither
  // the second nor the third sum carries out of its top slice.
  coef_t               middle_low;
  logic                middle_carry;
  logic  [SLICE_W-1:0] middle_high;
  logic  [SLICE_W-1:0] middle_high_plus;
  logic                middle_high_carry;
  logic                middle_high_carry_plus;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                middle_all_nine;
  /* verilator lint_on UNUSEDSIGNAL */

  // second product, digits 17 to 67 of P
  vdf_bcd_add #(
      .NUM_DIGITS(DIGITS)
  ) u_middle_add (
      .i_x       (first_r),
      .i_y       (i_pass_prod[COEF_W-1:0]),
      .i_carry   (1'b0),
      .o_sum     (middle_low),
      .o_carry   (middle_carry),
      .o_all_nine(middle_all_nine)
  );

  vdf_mul_compound #(
      .NUM_DIGITS(SLICE)
  ) u_middle_high (
      .i_x         (i_pass_prod[4*PROD_DIGITS-1:COEF_W]),
      .i_y         ('0),
      .o_sum       (middle_high),
      .o_sum_plus  (middle_high_plus),
      .o_carry     (middle_high_carry),
      .o_carry_plus(middle_high_carry_plus)
  );

  logic [4*PROD_DIGITS-1:0] middle_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[PROD_FIRST+1]) begin
      middle_r <= {middle_carry ? middle_high_plus : middle_high, middle_low};
    end
  end

  // third product, digits 34 to 84 of P
  coef_t               upper_low;
  logic                upper_carry;
  logic  [SLICE_W-1:0] upper_high;
  logic  [SLICE_W-1:0] upper_high_plus;
  logic                upper_high_carry;
  logic                upper_high_carry_plus;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                upper_all_nine;
  /* verilator lint_on UNUSEDSIGNAL */

  vdf_bcd_add #(
      .NUM_DIGITS(DIGITS)
  ) u_upper_add (
      .i_x       (middle_r[4*PROD_DIGITS-1:SLICE_W]),
      .i_y       (i_pass_prod[COEF_W-1:0]),
      .i_carry   (1'b0),
      .o_sum     (upper_low),
      .o_carry   (upper_carry),
      .o_all_nine(upper_all_nine)
  );

  vdf_mul_compound #(
      .NUM_DIGITS(SLICE)
  ) u_upper_high (
      .i_x         (i_pass_prod[4*PROD_DIGITS-1:COEF_W]),
      .i_y         ('0),
      .o_sum       (upper_high),
      .o_sum_plus  (upper_high_plus),
      .o_carry     (upper_high_carry),
      .o_carry_plus(upper_high_carry_plus)
  );

  // P from digit 17 up, kept from SUM_LOW
  // digits 17 and 18 lie below every sticky range
  /* verilator lint_off UNUSEDSIGNAL */
  logic [4*(PROD_DIGITS+SLICE)-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  sum_t                             product_r;

  assign product = {upper_carry ? upper_high_plus : upper_high, upper_low, middle_r[SLICE_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (valid_r[SUM_STAGE-1]) product_r <= product[4*(SUM_TOP-SLICE)-1:4*(SUM_LOW-SLICE)];
  end

  // nonzero digits of P
  logic [SUM_TOP-1:SUM_LOW] nonzero;

  for (genvar i = SUM_LOW; i < SUM_TOP; i++) begin : g_nonzero
    assign nonzero[i] = product_r[4*(i-SUM_LOW)+:4] != 4'd0;
  end

  // binary64 to decimal64: leading digit, and the noise-free digits below its window
  logic [LEAD_MAX-LEAD_MIN:0] below_window;
  logic [     BIN_LEAD_W-1:0] lead;
  logic                       b2d_sticky;

  assign below_window[0] = |nonzero[WINDOW_LOW_MIN-1:B2D_NOISE_DIGITS];

  for (genvar k = 1; k <= LEAD_MAX - LEAD_MIN; k++) begin : g_below_window
    assign below_window[k] = below_window[k-1] | nonzero[WINDOW_LOW_MIN+k-1];
  end

  always_comb begin
    lead = '0;
    b2d_sticky = below_window[0];
    for (int k = 0; k <= LEAD_MAX - LEAD_MIN; k++) begin
      if (nonzero[LEAD_MIN+k]) begin
        lead = BIN_LEAD_W'(k);
        b2d_sticky = below_window[k];
      end
    end
  end

  // decimal64 to binary64: digits from 19 + fine up to N
  logic [D2B_STEP-1:0] below_n;
  logic                d2b_sticky;

  assign below_n[D2B_STEP-1] = |nonzero[KD-1:D2B_NOISE_DIGITS+D2B_STEP-1];

  for (genvar j = 0; j < D2B_STEP - 1; j++) begin : g_below_n
    assign below_n[j] = below_n[j+1] | nonzero[D2B_NOISE_DIGITS+j];
  end

  assign d2b_sticky = below_n[meta_r[SUM_STAGE].fine];

  // extraction registers
  extract_t                  extract_r;
  logic     [BIN_LEAD_W-1:0] lead_r;
  logic                      sticky_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[SUM_STAGE]) begin
      extract_r <= product_r[4*(SUM_TOP-SUM_LOW)-1:4*(WINDOW_LOW_MIN-SUM_LOW)];
      lead_r <= lead;
      sticky_r <= meta_r[SUM_STAGE].cls == CLS_FINITE &&
          (meta_r[SUM_STAGE].to_bin ? d2b_sticky : b2d_sticky);
    end
  end

  // rounding record
  // the fine part was read a stage earlier
  /* verilator lint_off UNUSEDSIGNAL */
  bin_meta_t                           last;
  /* verilator lint_on UNUSEDSIGNAL */
  ctl_t                                ctl;
  logic      [4*BIN_WINDOW_DIGITS-1:0] window;
  logic      [     4*D2B_N_DIGITS-1:0] n_value;
  rnd_t                                record;

  assign last = meta_r[EXTRACT_STAGE];
  assign window = WINDOW_W'(extract_r >> {lead_r, 2'b00});
  assign n_value = extract_r[4*BIN_EXTRACT_DIGITS-1:4*(KD-WINDOW_LOW_MIN)];

  always_comb begin
    ctl = '0;
    ctl.tag = last.tag;
    ctl.cb_idx = last.cb_idx;
    ctl.dst_en = last.dst_en;
    ctl.dst = last.dst;
    ctl.bid = last.bid;
    ctl.rmode = last.rmode;
    record = rounding_record(ctl, last.to_bin ? KIND_BIN : KIND_DEC);
    record.sign = last.sign;
    record.cls = last.cls;
    record.sticky = sticky_r;
    record.flags[FLAG_INVALID] = last.cls == CLS_SNAN;
    record.check_error = last.check_error;
    if (last.cls == CLS_FINITE && !last.to_bin) begin
      record.coef = RCOEF_W'(window);
      record.exp  = exp_t'(last.scale) + exp_t'(lead_r) + exp_t'(WINDOW_LOW_MIN);
    end else begin
      record.coef = RCOEF_W'(n_value);
      record.exp  = last.cls == CLS_FINITE ? exp_t'(last.scale) : '0;
    end
  end

  // output register
  rnd_t out_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[EXTRACT_STAGE]) out_r <= record;
  end

  assign o_valid = valid_r[STAGES];
  assign o_rnd   = out_r;

  // parameter checks
  if (STAGES != EXTRACT_STAGE + 1) begin : g_stage_check
    $error("BIN_LAT must end one stage after the extraction registers");
  end

  if (WINDOW_LOW_MIN < B2D_NOISE_DIGITS + 1) begin : g_window_check
    $error("the lowest binary64 to decimal64 window must start above the noise digits");
  end

  if (KD >= BIN_PASS_CONST_DIGITS || SUM_TOP >= PROD_DIGITS + 2 * SLICE) begin : g_pass_check
    $error("the constant and its product with the source must fit the borrowed passes");
  end

  if (D2B_NOISE_DIGITS + D2B_STEP > KD) begin : g_sticky_check
    $error("every decimal64 to binary64 sticky range must lie below N");
  end

  if (BIN_SUM_DIGITS != SUM_TOP - SUM_LOW || BIN_EXTRACT_DIGITS != SUM_TOP - WINDOW_LOW_MIN)
  begin : g_width_check
    $error("the sum and extraction widths of vdf_bin_pkg must match the digit positions of P");
  end

`ifndef SYNTHESIS
  a_binary_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> op_pipe(
      i_upk.ctl.op
  ) == PIPE_BIN && !i_upk.ctl.illegal && !i_upk.ctl.d128);

  // the booking spaces conversions by the pass count
  a_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$past(
      i_valid
  ) && !$past(
      i_valid, 2
  ));

  a_b2d_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !to_bin && a_finite |->
      a.exp[B2D_FINE_W-1:0] == '0 && int'(b2d_coarse) >= B2D_COARSE_MIN &&
      int'(b2d_coarse) < B2D_COARSE_MIN + B2D_ENTRIES &&
      a.coef[COEF_W-1:4*B2D_SOURCE_DIGITS] == '0 && a.coef != '0);

  a_d2b_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && to_bin && a_finite |->
      length != '0 && a.coef[COEF_W-1:4*DIGITS_D64] == '0 &&
      int'(a.exp) >= QMIN_D64 && int'(a.exp) <= QMAX_D64 && int'(d2b_index) < D2B_ENTRIES);

  // products return exactly when due
  a_products :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pass_valid == |valid_r[PROD_FIRST+:BIN_PASSES]);

  a_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pass_valid == |valid_r[BIN_PASS_FIRST+:BIN_PASSES]);

  a_middle_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[SUM_STAGE-2] |-> !middle_high_carry && !(middle_carry && middle_high_carry_plus));

  a_sum_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[SUM_STAGE-1] |->
      !upper_high_carry && !upper_high_carry_plus &&
      product[4*(PROD_DIGITS+SLICE)-1:4*(SUM_TOP-SLICE)] == '0);

  a_lead_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[SUM_STAGE] && meta_r[SUM_STAGE].cls == CLS_FINITE && !meta_r[SUM_STAGE].to_bin |->
      nonzero[SUM_TOP-1:LEAD_MAX+1] == '0 && nonzero[LEAD_MAX:LEAD_MIN] != '0);

  a_reset_idle :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_valid && !o_pass_valid);

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_valid, o_pass_valid}));
`endif

endmodule
