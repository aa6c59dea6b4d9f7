module vdf_mul_sum
  import vdf_pkg::*;
  import vdf_mul_pkg::*;
  import vdf_residue_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  logic    i_flush_valid,
    input  tag_t    i_flush_tag,
    input  logic    i_valid,
    input  mul_op_t i_op,
    input  wide_t   i_prod,
    output logic    o_valid,
    output rnd_t    o_rnd
);

  localparam int EXCESS_W = 6;
  localparam int DISTANCE_W = ALIGN_SHIFT_W + 1;
  localparam int TOP_W = EXCESS_W + 1;
  localparam int EXCESS_DIGITS = WINDOW_DIGITS - RND_DIGITS;
  localparam logic [HALF_W-1:0] HALF_NINES = {HALF_DIGITS{4'd9}};

  // alignment of product and addend
  window_t hi;
  window_t lo;
  window_t hi_shifted;
  window_t lo_shifted;
  window_t dropped_mask;
  window_t lo_dropped;
  logic lo_sticky;

  always_comb begin
    hi = i_op.prod_is_hi ? WINDOW_W'(i_prod) : WINDOW_W'(i_op.side_coef);
    lo = i_op.prod_is_hi ? WINDOW_W'(i_op.side_coef) : WINDOW_W'(i_prod);
    hi_shifted = hi << {i_op.shift_hi, 2'b00};
    if (i_op.shift_lo >= ALIGN_SHIFT_W'(WINDOW_DIGITS)) begin
      lo_shifted   = '0;
      dropped_mask = '1;
    end else begin
      lo_shifted   = lo >> {i_op.shift_lo, 2'b00};
      dropped_mask = ~({WINDOW_W{1'b1}} << {i_op.shift_lo, 2'b00});
    end
    lo_dropped = lo & dropped_mask;
    lo_sticky  = |lo_dropped;
  end

  // two halves, added a stage later to keep the tree short
  residue_t dropped_low_residue;
  residue_t dropped_high_residue;

  vdf_residue #(
      .NUM_DIGITS(HALF_DIGITS)
  ) u_dropped_low_residue (
      .i_digits (lo_dropped[HALF_W-1:0]),
      .o_residue(dropped_low_residue)
  );

  vdf_residue #(
      .NUM_DIGITS(HALF_DIGITS)
  ) u_dropped_high_residue (
      .i_digits (lo_dropped[WINDOW_W-1:HALF_W]),
      .o_residue(dropped_high_residue)
  );

  // Relative shift against the second copy. A zero larger term is not shifted at all, which is
  // taken from the data so that the copy needs no digit count.
  logic [DISTANCE_W-1:0] applied_distance;
  logic [DISTANCE_W-1:0] expected_distance;
  logic align_error;
  mul_op_t align_op;

  always_comb begin
    applied_distance = DISTANCE_W'(i_op.shift_hi) + DISTANCE_W'(i_op.shift_lo);
    expected_distance = hi == '0 ? '0 : DISTANCE_W'(i_op.check_distance);
    align_error = i_op.check && (applied_distance != expected_distance ||
        i_op.prod_is_hi != i_op.check_prod_is_hi);
    align_op = i_op;
    align_op.check_error = i_op.check_error || align_error;
  end

  logic    align_valid_r;
  mul_op_t align_op_r;
  window_t align_x_r;
  window_t align_y_r;
  logic    align_plus_r;
  logic    align_sticky_r;
  residue_t align_dropped_low_residue_r;
  residue_t align_dropped_high_residue_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) align_valid_r <= 1'b0;
    else align_valid_r <= i_valid && !flushed(i_flush_valid, i_flush_tag, i_op.tag);
  end

  // An effective subtraction with sticky set leaves out the +1 of the ten's complement, which
  // subtracts one more unit in the last place and keeps the truncated difference exact.
  always_ff @(posedge i_clk) begin
    align_op_r                   <= align_op;
    align_x_r                    <= hi_shifted;
    align_y_r                    <= i_op.eff_sub ? nines_complement(lo_shifted) : lo_shifted;
    align_plus_r                 <= i_op.eff_sub && !lo_sticky;
    align_sticky_r               <= lo_sticky;
    align_dropped_low_residue_r  <= dropped_low_residue;
    align_dropped_high_residue_r <= dropped_high_residue;
  end

  // Residue of the sum for either sign. The positive difference follows the sticky copy rather
  // than the plus bit, so a flip of either one moves the record away from the prediction.
  residue_t hi_residue;
  residue_t lo_residue;
  residue_t kept_residue;
  residue_t positive_residue;
  residue_t negative_residue;
  logic window_spill;
  mul_op_t low_op;

  always_comb begin
    hi_residue = align_op_r.prod_is_hi ? align_op_r.prod_residue : align_op_r.side_residue;
    lo_residue = align_op_r.prod_is_hi ? align_op_r.side_residue : align_op_r.prod_residue;
    kept_residue =
        mod9_sub(mod9_sub(lo_residue, align_dropped_low_residue_r), align_dropped_high_residue_r);
    if (align_op_r.eff_sub)
      positive_residue = mod9_sub(mod9_sub(hi_residue, kept_residue), residue_t'(align_sticky_r));
    else positive_residue = mod9_add(hi_residue, kept_residue);
    negative_residue = mod9_sub(kept_residue, hi_residue);

    // a decimal64 sum never reaches the high half
    window_spill = align_op_r.check && !align_op_r.d128 &&
        (align_x_r[WINDOW_W-1:HALF_W] != '0 ||
         align_y_r[WINDOW_W-1:HALF_W] != (align_op_r.eff_sub ? HALF_NINES : '0));
    low_op = align_op_r;
    low_op.check_error = align_op_r.check_error || window_spill;
  end

  // low half of the sum
  logic [HALF_W-1:0] low_sum;
  logic [HALF_W-1:0] low_sum_plus;
  logic low_carry;
  logic low_carry_plus;

  vdf_mul_compound #(
      .NUM_DIGITS(HALF_DIGITS)
  ) u_low (
      .i_x         (align_x_r[HALF_W-1:0]),
      .i_y         (align_y_r[HALF_W-1:0]),
      .o_sum       (low_sum),
      .o_sum_plus  (low_sum_plus),
      .o_carry     (low_carry),
      .o_carry_plus(low_carry_plus)
  );

  logic                  low_valid_r;
  mul_op_t               low_op_r;
  logic     [HALF_W-1:0] low_sum_r;
  logic     [HALF_W-1:0] low_sum_plus_r;
  logic                  low_carry_r;
  logic                  low_carry_plus_r;
  logic     [HALF_W-1:0] low_x_high_r;
  logic     [HALF_W-1:0] low_y_high_r;
  logic                  low_plus_r;
  logic                  low_sticky_r;
  residue_t              low_positive_residue_r;
  residue_t              low_negative_residue_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) low_valid_r <= 1'b0;
    else low_valid_r <= align_valid_r && !flushed(i_flush_valid, i_flush_tag, align_op_r.tag);
  end

  always_ff @(posedge i_clk) begin
    low_op_r               <= low_op;
    low_sum_r              <= low_sum;
    low_sum_plus_r         <= low_sum_plus;
    low_carry_r            <= low_carry;
    low_carry_plus_r       <= low_carry_plus;
    low_x_high_r           <= align_x_r[WINDOW_W-1:HALF_W];
    low_y_high_r           <= align_y_r[WINDOW_W-1:HALF_W];
    low_plus_r             <= align_plus_r;
    low_sticky_r           <= align_sticky_r;
    low_positive_residue_r <= positive_residue;
    low_negative_residue_r <= negative_residue;
  end

  // high half, decimal128 only
  logic [HALF_W-1:0] high_sum;
  logic [HALF_W-1:0] high_sum_plus;
  logic high_carry;
  logic high_carry_plus;

  vdf_mul_compound #(
      .NUM_DIGITS(HALF_DIGITS)
  ) u_high (
      .i_x         (low_x_high_r),
      .i_y         (low_y_high_r),
      .o_sum       (high_sum),
      .o_sum_plus  (high_sum_plus),
      .o_carry     (high_carry),
      .o_carry_plus(high_carry_plus)
  );

  logic    wide_valid_r;
  mul_op_t wide_op_r;
  window_t wide_sum_r;
  window_t wide_sum_plus_r;
  logic    wide_carry_r;
  logic    wide_carry_plus_r;
  logic    wide_plus_r;
  logic    wide_sticky_r;
  residue_t wide_positive_residue_r;
  residue_t wide_negative_residue_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wide_valid_r <= 1'b0;
    else
      wide_valid_r <= low_valid_r && low_op_r.d128 && !flushed(
          i_flush_valid, i_flush_tag, low_op_r.tag
      );
  end

  always_ff @(posedge i_clk) begin
    wide_op_r <= low_op_r;
    wide_sum_r <= {low_carry_r ? high_sum_plus : high_sum, low_sum_r};
    wide_sum_plus_r <= {low_carry_plus_r ? high_sum_plus : high_sum, low_sum_plus_r};
    wide_carry_r <= low_carry_r ? high_carry_plus : high_carry;
    wide_carry_plus_r <= low_carry_plus_r ? high_carry_plus : high_carry;
    wide_plus_r <= low_plus_r;
    wide_sticky_r <= low_sticky_r;
    wide_positive_residue_r <= low_positive_residue_r;
    wide_negative_residue_r <= low_negative_residue_r;
  end

  // sign and magnitude
  logic    short_valid;
  mul_op_t finished_op;
  window_t finished_sum;
  window_t finished_sum_plus;
  logic    finished_carry;
  logic    finished_carry_plus;
  logic    finished_plus;
  logic    finished_sticky;
  residue_t finished_positive_residue;
  residue_t finished_negative_residue;
  residue_t finished_residue;
  logic    carry_error;
  mul_op_t checked_op;
  logic    carry_out;
  logic    negative;
  window_t magnitude;
  logic [LEAD_W-1:0] lead;
  logic [EXCESS_DIGITS-1:0] excess_select;

  assign short_valid = low_valid_r && !low_op_r.d128;

  // formats never meet here
  always_comb begin
    if (wide_valid_r) begin
      finished_op               = wide_op_r;
      finished_sum              = wide_sum_r;
      finished_sum_plus         = wide_sum_plus_r;
      finished_carry            = wide_carry_r;
      finished_carry_plus       = wide_carry_plus_r;
      finished_plus             = wide_plus_r;
      finished_sticky           = wide_sticky_r;
      finished_positive_residue = wide_positive_residue_r;
      finished_negative_residue = wide_negative_residue_r;
    end else begin
      finished_op               = low_op_r;
      finished_sum              = WINDOW_W'(low_sum_r);
      finished_sum_plus         = WINDOW_W'(low_sum_plus_r);
      finished_carry            = low_carry_r;
      finished_carry_plus       = low_carry_plus_r;
      finished_plus             = low_plus_r;
      finished_sticky           = low_sticky_r;
      finished_positive_residue = low_positive_residue_r;
      finished_negative_residue = low_negative_residue_r;
    end
    carry_out = finished_plus ? finished_carry_plus : finished_carry;
    negative  = finished_op.eff_sub && !carry_out;
    if (negative) magnitude = nines_complement(finished_sum);
    else magnitude = finished_plus ? finished_sum_plus : finished_sum;
    if (!finished_op.d128) magnitude[WINDOW_W-1:HALF_W] = '0;

    // an effective addition never carries out of the window
    finished_residue = negative ? finished_negative_residue : finished_positive_residue;
    carry_error = finished_op.check && !finished_op.eff_sub && carry_out;
    checked_op = finished_op;
    checked_op.check_error = finished_op.check_error || carry_error;

    // digits the reduction will drop, decoded a stage early for the residue
    lead = digit_count(magnitude);
    for (int i = 0; i < EXCESS_DIGITS; i++) excess_select[i] = lead > LEAD_W'(i + RND_DIGITS);
  end

  logic                         norm_valid_r;
  // the alignment fields are spent by now
  /* verilator lint_off UNUSEDSIGNAL */
  mul_op_t                      norm_op_r;
  /* verilator lint_on UNUSEDSIGNAL */
  window_t                      norm_magnitude_r;
  logic     [       LEAD_W-1:0] norm_lead_r;
  logic                         norm_sticky_r;
  logic                         norm_negative_r;
  residue_t                     norm_residue_r;
  logic     [EXCESS_DIGITS-1:0] norm_excess_select_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) norm_valid_r <= 1'b0;
    else
      norm_valid_r <= (short_valid && !flushed(
          i_flush_valid, i_flush_tag, low_op_r.tag
      )) || (wide_valid_r && !flushed(
          i_flush_valid, i_flush_tag, wide_op_r.tag
      ));
  end

  always_ff @(posedge i_clk) begin
    norm_op_r            <= checked_op;
    norm_magnitude_r     <= magnitude;
    norm_lead_r          <= lead;
    norm_sticky_r        <= finished_sticky;
    norm_negative_r      <= negative;
    norm_residue_r       <= finished_residue;
    norm_excess_select_r <= excess_select;
  end

  // keep the leading p+2 digits
  logic [EXCESS_W-1:0] excess;
  logic [TOP_W-1:0] kept_top;
  rcoef_t kept;
  window_t excess_mask;
  window_t cut_mask;
  logic [EXCESS_DIGITS*4-1:0] excess_digits;
  logic sticky;
  logic zero;
  logic cut_error;

  always_comb begin
    if (norm_lead_r > LEAD_W'(RND_DIGITS)) excess = EXCESS_W'(norm_lead_r - LEAD_W'(RND_DIGITS));
    else excess = '0;
    kept = RCOEF_W'(norm_magnitude_r >> {excess, 2'b00});
    excess_mask = ~({WINDOW_W{1'b1}} << {excess, 2'b00});
    sticky = norm_sticky_r || |(norm_magnitude_r & excess_mask);
    for (int i = 0; i < EXCESS_DIGITS; i++)
    excess_digits[4*i+:4] = norm_excess_select_r[i] ? norm_magnitude_r[4*i+:4] : 4'd0;
    zero = norm_lead_r == '0 && !norm_sticky_r;

    // digits above the kept ones never occur
    kept_top = TOP_W'(excess) + TOP_W'(RND_DIGITS);
    cut_mask = {WINDOW_W{1'b1}} << {kept_top, 2'b00};
    cut_error = norm_op_r.check && |(norm_magnitude_r & cut_mask);
  end

  residue_t excess_residue;

  vdf_residue #(
      .NUM_DIGITS(EXCESS_DIGITS)
  ) u_excess_residue (
      .i_digits (excess_digits),
      .o_residue(excess_residue)
  );

  // result record
  rnd_t result;

  always_comb begin
    result = '0;
    result.tag = norm_op_r.tag;
    result.cb_idx = norm_op_r.cb_idx;
    result.dst_en = norm_op_r.dst_en;
    result.dst = norm_op_r.dst;
    result.kind = norm_op_r.kind;
    result.d128 = norm_op_r.d128;
    result.bid = norm_op_r.bid;
    result.rmode = norm_op_r.rmode;
    result.flags = norm_op_r.flags;
    result.check_error = norm_op_r.check_error || cut_error;
    if (norm_op_r.known) begin
      result.cls  = norm_op_r.cls;
      result.sign = norm_op_r.sign;
      if (norm_op_r.cls != CLS_INF) result.coef = RCOEF_W'(norm_op_r.side_coef);
    end else begin
      result.cls = zero ? CLS_ZERO : CLS_FINITE;
      result.coef = kept;
      result.sticky = sticky;
      result.exp = norm_op_r.exp + EXP_W'(excess);
      result.pref_exp = norm_op_r.pref_exp;
      result.check = norm_op_r.check;
      result.residue = mod9_sub(norm_residue_r, excess_residue);
      if (zero) result.sign = norm_op_r.eff_sub ? norm_op_r.rmode == RM_DOWN : norm_op_r.hi_sign;
      else result.sign = norm_negative_r ? norm_op_r.lo_sign : norm_op_r.hi_sign;
    end
  end

  logic out_valid_r;
  rnd_t out_rnd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_valid_r <= 1'b0;
    else out_valid_r <= norm_valid_r && !flushed(i_flush_valid, i_flush_tag, norm_op_r.tag);
  end

  always_ff @(posedge i_clk) begin
    out_rnd_r <= result;
  end

  assign o_valid = out_valid_r;
  assign o_rnd   = out_rnd_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(short_valid && wide_valid_r));

  // truncated difference stays positive
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (short_valid || wide_valid_r) && !finished_op.known && finished_sticky |-> !negative);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      norm_valid_r && !norm_op_r.known && norm_sticky_r |->
      norm_lead_r > (norm_op_r.d128 ? LEAD_W'(DIGITS) : LEAD_W'(DIGITS_D64)));

  // records of known results are never checked
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && o_rnd.check |-> o_rnd.cls inside {CLS_FINITE, CLS_ZERO});

  // effective addition never carries out
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (short_valid || wide_valid_r) && !finished_op.known && !finished_op.eff_sub |-> !carry_out);
`endif

endmodule
