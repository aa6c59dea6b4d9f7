module vdf_round
  import vdf_pkg::*;
  import vdf_round_pkg::*;
(
    input  logic   i_clk,
    input  logic   i_rst_n,
    input  logic   i_flush_valid,
    input  tag_t   i_flush_tag,
    input  logic   i_valid,
    input  rnd_t   i_rnd,
    input  flags_t i_trap_enables,
    output logic   o_valid,
    output res_t   o_res
);

  localparam bexp_t BIAS_B64 = bexp_t'(BIAS_D64);
  localparam bexp_t BIAS_BINARY = bexp_t'(B64_BIAS);
  localparam bexp_t BIAS_B128 = bexp_t'(BIAS_D128);
  localparam bexp_t EMAX_B64 = bexp_t'(QMAX_D64 + BIAS_D64);
  localparam bexp_t EMAX_B128 = bexp_t'(QMAX_D128 + BIAS_D128);
  localparam bcd_t PAYLOAD_D64 = digit_mask(DIGITS_D64 - 1);
  localparam bcd_t PAYLOAD_D128 = digit_mask(DIGITS - 1);
  localparam bcd_t NINES_D64 = bcd_t'({DIGITS_D64{4'd9}});
  localparam bcd_t NINES_D128 = {DIGITS{4'd9}};
  localparam bcd_t TEN_POWER_D64 = bcd_t'(1) << (4 * (DIGITS_D64 - 1));
  localparam bcd_t TEN_POWER_D128 = bcd_t'(1) << (4 * (DIGITS - 1));
  localparam logic [BIN_LOW_W-1:0] BIN_TEN_15 = BIN_LOW_W'(ten_power(DIGITS_D64 - 1));
  localparam logic [BIN_LOW_W-1:0] BIN_MAX_D64 = BIN_LOW_W'(ten_power(DIGITS_D64) - 1);
  localparam logic [BIN_W-1:0] BIN_TEN_33 = ten_power(DIGITS - 1);
  localparam logic [BIN_W-1:0] BIN_MAX_D128 = ten_power(DIGITS) - 1;

  function automatic exp_shift_t saturate(bexp_t value);
    if (value > bexp_t'(EXP_SHIFT_SAT)) return exp_shift_t'(EXP_SHIFT_SAT);
    if (value < -bexp_t'(EXP_SHIFT_SAT + 1)) return exp_shift_t'(-EXP_SHIFT_SAT - 1);
    return exp_shift_t'(value);
  endfunction

  // NaN and infinity images, with the NaN payload in the coefficient continuation
  function automatic data_t nan_d128(logic sign, logic snan,
                                     logic [COEF_CONTINUATION_W_D128-1:0] payload);
    return {sign, COMBINATION_NAN, snan, {(EXP_CONTINUATION_W_D128 - 1) {1'b0}}, payload};
  endfunction

  function automatic logic [ENCODING_W_D64-1:0] nan_d64(
      logic sign, logic snan, logic [COEF_CONTINUATION_W_D64-1:0] payload);
    return {sign, COMBINATION_NAN, snan, {(EXP_CONTINUATION_W_D64 - 1) {1'b0}}, payload};
  endfunction

  function automatic data_t inf_d128(logic sign);
    return {sign, COMBINATION_INF, {COMBINATION_LSB_D128{1'b0}}};
  endfunction

  function automatic logic [ENCODING_W_D64-1:0] inf_d64(logic sign);
    return {sign, COMBINATION_INF, {COMBINATION_LSB_D64{1'b0}}};
  endfunction

  logic                           align_valid_r;
  rnd_align_t                     align_nxt;
  rnd_align_t                     align_r;
  logic                           enc_valid_r;
  rnd_enc_t                       enc_nxt;
  rnd_enc_t                       enc_r;
  logic                           out_valid_r;
  res_t                           out_nxt;
  res_t                           out_r;

  // input class and format
  logic                           is_nan;
  logic                           is_inf;
  logic                           is_finite;
  logic                           is_zero_cls;
  logic                           is_binary;
  rcoef_t                         coef_in;
  logic                           sticky_in;
  logic       [DIGIT_COUNT_W-1:0] precision;
  bexp_t                          exp_in;
  bexp_t                          pref_in;
  bexp_t                          qmin;
  bexp_t                          qmax;
  bexp_t                          bias;
  bexp_t                          emax_biased;

  assign is_nan      = i_rnd.cls == CLS_QNAN || i_rnd.cls == CLS_SNAN;
  assign is_inf      = i_rnd.cls == CLS_INF;
  assign is_finite   = !is_nan && !is_inf;
  assign is_zero_cls = i_rnd.cls == CLS_ZERO;
  assign is_binary   = i_rnd.kind == KIND_BIN;
  assign coef_in     = is_zero_cls ? '0 : i_rnd.coef;
  assign sticky_in   = i_rnd.sticky && !is_zero_cls;
  assign precision   = i_rnd.d128 ? DIGIT_COUNT_W'(DIGITS) : DIGIT_COUNT_W'(DIGITS_D64);
  assign exp_in      = bexp_t'(i_rnd.exp);
  assign pref_in     = bexp_t'(i_rnd.pref_exp);
  assign qmin        = i_rnd.d128 ? bexp_t'(QMIN_D128) : bexp_t'(QMIN_D64);
  assign qmax        = i_rnd.d128 ? bexp_t'(QMAX_D128) : bexp_t'(QMAX_D64);
  assign bias        = i_rnd.d128 ? BIAS_B128 : BIAS_B64;
  assign emax_biased = i_rnd.d128 ? EMAX_B128 : EMAX_B64;

  // digit occupancy
  logic [RND_DIGITS-1:0] digit_nz;
  logic [RND_DIGITS:0] nz_below;
  logic [RND_DIGITS-1:0] nz_above;
  logic [DIGIT_COUNT_W-1:0] lead_count;
  logic [DIGIT_COUNT_W-1:0] trail_zeros;
  logic nonzero;

  for (genvar i = 0; i < RND_DIGITS; i++) begin : g_digit_nz
    assign digit_nz[i] = |coef_in[4*i+:4];
  end

  assign nz_below[0] = 1'b0;
  assign nz_above[RND_DIGITS-1] = 1'b0;

  for (genvar i = 0; i < RND_DIGITS; i++) begin : g_nz_below
    assign nz_below[i+1] = nz_below[i] | digit_nz[i];
  end

  for (genvar i = 0; i < RND_DIGITS - 1; i++) begin : g_nz_above
    assign nz_above[i] = nz_above[i+1] | digit_nz[i+1];
  end

  always_comb begin
    lead_count  = '0;
    trail_zeros = '0;
    for (int i = 0; i < RND_DIGITS; i++) begin
      if (digit_nz[i] && !nz_above[i]) lead_count = lead_count | DIGIT_COUNT_W'(i + 1);
      if (digit_nz[i] && !nz_below[i]) trail_zeros = trail_zeros | DIGIT_COUNT_W'(i);
    end
  end

  assign nonzero = nz_below[RND_DIGITS] || sticky_in;

  // datapath check of the record
  // The residues of the two coefficient halves are registered and compared with the prediction in
  // the second stage, which keeps the trees off the paths of the first. Rounding ignores the sticky
  // bit of a zero-class record, so the length rule reads sticky_in.
  residue_t   low_residue;
  residue_t   high_residue;
  logic       short_sticky;
  rnd_check_t check_in;

  vdf_residue #(
      .NUM_DIGITS(CHECK_HALF_DIGITS)
  ) u_low_residue (
      .i_digits (i_rnd.coef[4*CHECK_HALF_DIGITS-1:0]),
      .o_residue(low_residue)
  );

  vdf_residue #(
      .NUM_DIGITS(RND_DIGITS - CHECK_HALF_DIGITS)
  ) u_high_residue (
      .i_digits (i_rnd.coef[RCOEF_W-1:4*CHECK_HALF_DIGITS]),
      .o_residue(high_residue)
  );

  assign short_sticky = sticky_in && lead_count <= precision;

  always_comb begin
    check_in.flagged   = i_rnd.check_error || (i_rnd.check && short_sticky);
    check_in.compare   = i_rnd.check;
    check_in.predicted = i_rnd.residue;
    check_in.low       = low_residue;
    check_in.high      = high_residue;
  end

  // exponent choice
  exp_shift_t low_shift;
  exp_shift_t top_shift;
  exp_shift_t qmin_away;
  exp_shift_t qmax_away;
  exp_shift_t pref_away;
  bexp_t exp_biased;
  bexp_t low_biased;
  bexp_t top_biased;
  bexp_t pref_biased;
  logic exact_ok;
  logic pref_out;
  exp_shift_t lower_shift;
  exp_shift_t upper_shift;
  bexp_t lower_biased;
  bexp_t upper_biased;
  exp_shift_t shift;
  bexp_t result_biased;

  assign low_shift = exp_shift_t'(lead_count) - exp_shift_t'(precision);
  assign top_shift = exp_shift_t'(trail_zeros);
  assign qmin_away = saturate(qmin - exp_in);
  assign qmax_away = saturate(qmax - exp_in);
  assign pref_away = saturate(pref_in - exp_in);
  assign exp_biased = exp_in + bias;
  assign low_biased = exp_biased + bexp_t'(low_shift);
  assign top_biased = exp_biased + bexp_t'(top_shift);
  assign pref_biased = pref_in + bias;
  assign pref_out = pref_in < qmin || pref_in > qmax;

  // exact value kept whole
  assign exact_ok = !sticky_in && low_shift <= top_shift && top_shift >= qmin_away &&
                    low_shift <= qmax_away;

  always_comb begin
    if (low_shift >= qmin_away) begin
      lower_shift  = low_shift;
      lower_biased = low_biased;
    end else begin
      lower_shift  = qmin_away;
      lower_biased = '0;
    end
    if (top_shift <= qmax_away) begin
      upper_shift  = top_shift;
      upper_biased = top_biased;
    end else begin
      upper_shift  = qmax_away;
      upper_biased = emax_biased;
    end
  end

  always_comb begin
    shift = '0;
    result_biased = exp_biased;
    if (i_rnd.fixed_exp) begin
      shift = pref_away;
      result_biased = pref_biased;
    end else if (!nonzero) begin
      if (pref_in < qmin) result_biased = '0;
      else if (pref_in > qmax) result_biased = emax_biased;
      else result_biased = pref_biased;
    end else if (exact_ok) begin
      if (pref_away < lower_shift) begin
        shift = lower_shift;
        result_biased = lower_biased;
      end else if (pref_away > upper_shift) begin
        shift = upper_shift;
        result_biased = upper_biased;
      end else begin
        shift = pref_away;
        result_biased = pref_biased;
      end
    end else if (lower_shift >= 0) begin
      shift = lower_shift;
      result_biased = lower_biased;
    end
  end

  // coefficient alignment
  logic [ALIGN_SEL_W-1:0] align_sel;
  logic [ALIGN_DIGITS*4-1:0] window;
  logic [(DIGITS+1)*4-1:0] aligned;
  logic sticky_shift;
  bcd_t payload;

  always_comb begin
    if (shift < -exp_shift_t'(DIGITS)) align_sel = '0;
    else if (shift > exp_shift_t'(RND_DIGITS + 1)) align_sel = ALIGN_SEL_W'(ALIGN_DIGITS);
    else align_sel = ALIGN_SEL_W'(shift + exp_shift_t'(DIGITS));
  end

  assign window  = {coef_in, {(ALIGN_PAD * 4) {1'b0}}};
  assign aligned = ((DIGITS + 1) * 4)'(window >> {align_sel, 2'b00});

  always_comb begin
    sticky_shift = 1'b0;
    for (int k = 1; k <= RND_DIGITS; k++) begin
      if (align_sel == ALIGN_SEL_W'(k + DIGITS + 1)) sticky_shift = nz_below[k];
    end
  end

  assign payload = coef_in[DIGITS*4-1:0] & (i_rnd.d128 ? PAYLOAD_D128 : PAYLOAD_D64);

  // first stage record
  always_comb begin
    align_nxt.ctl.tag = i_rnd.tag;
    align_nxt.ctl.cb_idx = i_rnd.cb_idx;
    align_nxt.ctl.kind = i_rnd.kind;
    align_nxt.ctl.dst_en = i_rnd.dst_en;
    align_nxt.ctl.dst = i_rnd.dst;
    align_nxt.ctl.d128 = i_rnd.d128;
    align_nxt.ctl.bid = i_rnd.bid;
    align_nxt.ctl.flags = i_rnd.flags;
    align_nxt.ctl.trap_enables = i_trap_enables;
    align_nxt.ctl.data_exc = i_rnd.data_exc;
    align_nxt.ctl.illegal = i_rnd.illegal;
    align_nxt.ctl.check = check_in;
    align_nxt.int_val = i_rnd.int_val;
    align_nxt.rmode = i_rnd.rmode;
    align_nxt.sign = i_rnd.sign;
    align_nxt.nan = is_nan;
    align_nxt.snan = i_rnd.cls == CLS_SNAN && i_rnd.pass_through;
    align_nxt.infinite = is_inf;
    align_nxt.fixed_exp = i_rnd.fixed_exp;
    align_nxt.quiet_inexact = i_rnd.quiet_inexact;
    align_nxt.silent = i_rnd.pass_through;
    align_nxt.tiny = is_finite && nonzero && !i_rnd.fixed_exp && low_shift < qmin_away;
    align_nxt.invalid = is_finite && i_rnd.fixed_exp &&
                        (pref_out || (nonzero && low_shift > pref_away));
    align_nxt.bexp = is_binary ? exp_in + BIAS_BINARY : result_biased;
    align_nxt.int_unsigned = i_rnd.int_unsigned;
    align_nxt.packed_high = i_rnd.packed_high;
    if (is_binary) begin
      align_nxt.kept        = is_inf ? '0 : coef_in[DIGITS*4-1:0];
      align_nxt.round_digit = '0;
      align_nxt.sticky      = sticky_in;
    end else if (is_nan) begin
      align_nxt.kept        = payload;
      align_nxt.round_digit = '0;
      align_nxt.sticky      = 1'b0;
    end else if (is_inf) begin
      align_nxt.kept        = '0;
      align_nxt.round_digit = '0;
      align_nxt.sticky      = 1'b0;
    end else begin
      align_nxt.kept        = aligned[(DIGITS+1)*4-1:4];
      align_nxt.round_digit = aligned[3:0];
      align_nxt.sticky      = sticky_in || sticky_shift;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) align_valid_r <= 1'b0;
    else align_valid_r <= i_valid && !flushed(i_flush_valid, i_flush_tag, i_rnd.tag);
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) align_r <= align_nxt;
  end

  // rounding direction
  logic   wide;
  logic   binary;
  logic   finite;
  digit_t round_digit;
  logic   dropped;
  logic   round_up;
  logic   increment;

  assign wide        = align_r.ctl.d128;
  assign binary      = align_r.ctl.kind == KIND_BIN;
  assign finite      = !align_r.nan && !align_r.infinite;
  assign round_digit = align_r.round_digit;
  assign dropped     = round_digit != 4'd0 || align_r.sticky;

  always_comb begin
    case (align_r.rmode)
      RM_TIES_AWAY: round_up = round_digit >= 4'd5;
      RM_UP: round_up = !align_r.sign && dropped;
      RM_DOWN: round_up = align_r.sign && dropped;
      RM_ZERO: round_up = 1'b0;
      default:
      round_up = round_digit > 4'd5 || (round_digit == 4'd5 && (align_r.sticky || align_r.kept[0]));
    endcase
  end

  assign increment = round_up && finite && !binary;

  // coefficient increment
  logic [DIGITS:0] carry;
  bcd_t incremented;
  logic carry_out;
  bcd_t rounded;
  bexp_t rounded_biased;

  assign carry[0] = increment;

  for (genvar i = 0; i < DIGITS; i++) begin : g_increment
    digit_t digit;
    logic   nine;
    assign digit = align_r.kept[4*i+:4];
    assign nine = digit == 4'd9;
    assign carry[i+1] = carry[i] && nine;
    assign incremented[4*i+:4] = !carry[i] ? digit : nine ? 4'd0 : digit + 4'd1;
  end

  assign carry_out = wide ? carry[DIGITS] : carry[DIGITS_D64];
  assign rounded = !carry_out ? incremented : wide ? TEN_POWER_D128 : TEN_POWER_D64;
  assign rounded_biased = align_r.bexp + bexp_t'(carry_out);

  // integer and packed results
  flags_t int_flags;
  data_t  int_data;
  logic   int_from_bin;
  logic   int_negate;
  logic   int_convert;

  assign int_convert = align_r.ctl.kind == KIND_INT && align_r.fixed_exp;

  vdf_round_int u_int (
      .i_kind       (align_r.ctl.kind),
      .i_convert    (align_r.fixed_exp),
      .i_unsigned   (align_r.int_unsigned),
      .i_packed_high(align_r.packed_high),
      .i_sign       (align_r.sign),
      .i_special    (!finite),
      .i_too_wide   (align_r.invalid),
      .i_kept       (align_r.kept),
      .i_increment  (increment),
      .i_dropped    (dropped),
      .i_int_val    (align_r.int_val),
      .o_flags      (int_flags),
      .o_data       (int_data),
      .o_from_bin   (int_from_bin),
      .o_negate     (int_negate)
  );

  // exception flags
  bexp_t  emax_r;
  logic   overflow;
  logic   invalid;
  logic   inexact;
  logic   underflow;
  logic   to_inf;
  logic   out_nan;
  logic   out_inf;
  logic   out_largest;
  logic   out_sign;
  logic   out_snan;
  flags_t raised;
  flags_t flags_out;
  logic   tiny_trap;

  assign emax_r = wide ? EMAX_B128 : EMAX_B64;
  assign overflow = finite && !align_r.fixed_exp &&
                    (align_r.bexp > emax_r || (align_r.bexp == emax_r && carry_out));
  assign invalid = finite && align_r.fixed_exp && (align_r.invalid || carry_out);
  assign inexact = finite && !invalid && !align_r.quiet_inexact && (overflow || dropped);
  assign underflow = align_r.tiny && dropped;

  always_comb begin
    case (align_r.rmode)
      RM_UP:   to_inf = !align_r.sign;
      RM_DOWN: to_inf = align_r.sign;
      RM_ZERO: to_inf = 1'b0;
      default: to_inf = 1'b1;
    endcase
  end

  assign out_nan     = align_r.nan || invalid;
  assign out_inf     = align_r.infinite || (overflow && to_inf);
  assign out_largest = overflow && !to_inf;
  assign out_sign    = align_r.sign && !invalid;
  assign out_snan    = align_r.snan;

  always_comb begin
    raised = '0;
    raised[FLAG_INVALID] = invalid;
    raised[FLAG_OVERFLOW] = overflow;
    raised[FLAG_UNDERFLOW] = underflow;
    raised[FLAG_INEXACT] = inexact;
  end

  // A record that returns an operand (copy, negate, abs, minimum, maximum) sets pass_through and
  // raises nothing here, not even the underflow trap of a subnormal operand.
  assign flags_out = align_r.ctl.flags | int_flags |
                     (align_r.ctl.kind == KIND_DEC && !align_r.silent ? raised : '0);
  assign tiny_trap = align_r.ctl.kind == KIND_DEC && !align_r.silent && align_r.tiny;

  // result coefficient and exponent
  bcd_t coef_out;
  logic [BIASED_EXP_W_D128-1:0] exp_out;
  digit_t lead_digit;
  logic [1:0] exp_lead;
  logic [COMBINATION_W-1:0] combination;

  always_comb begin
    if (out_inf || invalid) coef_out = '0;
    else if (out_largest) coef_out = wide ? NINES_D128 : NINES_D64;
    else coef_out = rounded;
  end

  assign exp_out = BIASED_EXP_W_D128'(out_largest ? emax_r : rounded_biased);
  assign lead_digit = wide ? coef_out[4*(DIGITS-1)+:4] : coef_out[4*(DIGITS_D64-1)+:4];
  assign exp_lead = wide ? exp_out[BIASED_EXP_W_D128-1-:2] : exp_out[BIASED_EXP_W_D64-1-:2];
  assign combination = lead_digit[3] ? {COMBINATION_LARGE, exp_lead, lead_digit[0]} :
                                       {exp_lead, lead_digit[2:0]};

  // DPD encoding
  logic [DECLET_W-1:0] declet[DECLETS_D128];
  logic [DECLETS_D128*DECLET_W-1:0] trailing;
  data_t dpd_data;

  for (genvar i = 0; i < DECLETS_D128; i++) begin : g_declet
    vdf_dpd_encode u_dpd_encode (
        .i_bcd   (coef_out[4*DECLET_DIGITS*i+:4*DECLET_DIGITS]),
        .o_declet(declet[i])
    );
    assign trailing[DECLET_W*i+:DECLET_W] = declet[i];
  end

  always_comb begin
    if (wide) begin
      if (out_nan) dpd_data = nan_d128(out_sign, out_snan, trailing);
      else if (out_inf) dpd_data = inf_d128(out_sign);
      else dpd_data = {out_sign, combination, exp_out[EXP_CONTINUATION_W_D128-1:0], trailing};
    end else begin
      dpd_data = '0;
      if (out_nan) begin
        dpd_data[ENCODING_W_D64-1:0] =
            nan_d64(out_sign, out_snan, trailing[COEF_CONTINUATION_W_D64-1:0]);
      end else if (out_inf) begin
        dpd_data[ENCODING_W_D64-1:0] = inf_d64(out_sign);
      end else begin
        dpd_data[ENCODING_W_D64-1:0] = {
          out_sign,
          combination,
          exp_out[EXP_CONTINUATION_W_D64-1:0],
          trailing[COEF_CONTINUATION_W_D64-1:0]
        };
      end
    end
  end

  // BID encoding
  logic enc_load_dec;
  logic enc_load_bin;
  logic enc_load;
  logic [BIN_LOW_W-1:0] bin_low;
  logic [BIN_W-1:0] bin_full;
  coef_sel_e coef_sel;
  logic [BIN_LOW_W-1:0] coef_d64;
  data_t bid_data;

  // The to-integer conversions share the decimal128 BID converter, which is why they are booked
  // in the decimal128 timing class whatever their source format. A binary64 result loads it one
  // cycle after entry, as a decimal128 BID result does.
  assign enc_load_dec = align_valid_r && wide &&
                        ((align_r.ctl.bid && align_r.ctl.kind == KIND_DEC) || int_convert);
  assign enc_load_bin = align_valid_r && binary;
  assign enc_load = enc_load_dec || enc_load_bin;

  vdf_bcd_to_bin u_bcd_to_bin (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_load  (enc_load),
      .i_bcd   (align_r.kept),
      .i_carry (increment),
      .i_negate(int_negate),
      .o_low   (bin_low),
      .o_bin   (bin_full)
  );

  always_comb begin
    if (out_inf || invalid) coef_sel = COEF_ZERO;
    else if (out_largest) coef_sel = COEF_LARGEST;
    else if (carry_out) coef_sel = COEF_TEN_POWER;
    else coef_sel = COEF_RESULT;
  end

  always_comb begin
    case (coef_sel)
      COEF_RESULT: coef_d64 = bin_low;
      COEF_TEN_POWER: coef_d64 = BIN_TEN_15;
      COEF_LARGEST: coef_d64 = BIN_MAX_D64;
      default: coef_d64 = '0;
    endcase
  end

  // The decimal128 coefficient field is left zero here and ORed in by the last stage.
  always_comb begin
    if (wide) begin
      if (out_nan) bid_data = nan_d128(out_sign, out_snan, '0);
      else if (out_inf) bid_data = inf_d128(out_sign);
      else bid_data = {out_sign, exp_out[BIASED_EXP_W_D128-1:0], {BIN_W{1'b0}}};
    end else begin
      bid_data = '0;
      if (out_nan) begin
        bid_data[ENCODING_W_D64-1:0] =
            nan_d64(out_sign, out_snan, coef_d64[COEF_CONTINUATION_W_D64-1:0]);
      end else if (out_inf) begin
        bid_data[ENCODING_W_D64-1:0] = inf_d64(out_sign);
      end else if (coef_d64[BIN_LOW_W-1]) begin
        bid_data[ENCODING_W_D64-1:0] = {
          out_sign, COMBINATION_LARGE, exp_out[BIASED_EXP_W_D64-1:0], coef_d64[BID_LARGE_W_D64-1:0]
        };
      end else begin
        bid_data[ENCODING_W_D64-1:0] = {
          out_sign, exp_out[BIASED_EXP_W_D64-1:0], coef_d64[BID_SMALL_W_D64-1:0]
        };
      end
    end
  end

  // trap and cause
  logic datapath;
  logic [CAUSE_W-1:0] cause;

  assign datapath = check_fails(align_r.ctl.check);
  assign cause = trap_cause(
      datapath,
      align_r.ctl.illegal,
      align_r.ctl.data_exc,
      flags_out,
      align_r.ctl.trap_enables,
      tiny_trap
  );

  // second stage record
  always_comb begin
    enc_nxt.tag = align_r.ctl.tag;
    enc_nxt.cb_idx = align_r.ctl.cb_idx;
    enc_nxt.kind = align_r.ctl.kind;
    enc_nxt.dst_en = align_r.ctl.dst_en;
    enc_nxt.dst = align_r.ctl.dst;
    enc_nxt.flags = flags_out;
    enc_nxt.trap = cause != CAUSE_NONE;
    enc_nxt.cause = cause;
    enc_nxt.coef_sel = COEF_ZERO;
    enc_nxt.int_from_bin = int_from_bin;
    if (align_r.ctl.kind == KIND_DEC) begin
      enc_nxt.data = align_r.ctl.bid ? bid_data : dpd_data;
      if (align_r.ctl.bid && wide) enc_nxt.coef_sel = coef_sel;
    end else begin
      enc_nxt.data = int_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) enc_valid_r <= 1'b0;
    else
      enc_valid_r <= align_valid_r && wide && !flushed(i_flush_valid, i_flush_tag, align_r.ctl.tag);
  end

  always_ff @(posedge i_clk) begin
    if (align_valid_r && wide) enc_r <= enc_nxt;
  end

  // decimal128 BID coefficient or integer
  logic [BIN_W-1:0] coef_d128;
  data_t data_d128;

  always_comb begin
    case (enc_r.coef_sel)
      COEF_RESULT: coef_d128 = bin_full;
      COEF_TEN_POWER: coef_d128 = BIN_TEN_33;
      COEF_LARGEST: coef_d128 = BIN_MAX_D128;
      default: coef_d128 = '0;
    endcase
  end

  assign data_d128 = enc_r.int_from_bin ? DATA_W'(bin_full[INT_W-1:0]) :
                                          enc_r.data | DATA_W'(coef_d128);

  // binary64 result, one stage behind the decimal128 one
  logic last_bin;
  res_t bin_res;

  vdf_round_bin u_bin (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush_valid(i_flush_valid),
      .i_flush_tag  (i_flush_tag),
      .i_valid      (enc_load_bin),
      .i_align      (align_r),
      .i_bin        (bin_full),
      .o_valid      (last_bin),
      .o_res        (bin_res)
  );

  // shared output register
  logic last_d128;
  logic last_d64;

  assign last_d128 = enc_valid_r;
  assign last_d64  = align_valid_r && !wide && !binary;

  always_comb begin
    if (last_bin) begin
      out_nxt = bin_res;
    end else if (last_d128) begin
      out_nxt.tag    = enc_r.tag;
      out_nxt.cb_idx = enc_r.cb_idx;
      out_nxt.kind   = enc_r.kind;
      out_nxt.dst_en = enc_r.dst_en;
      out_nxt.dst    = enc_r.dst;
      out_nxt.data   = data_d128;
      out_nxt.flags  = enc_r.flags;
      out_nxt.trap   = enc_r.trap;
      out_nxt.cause  = enc_r.cause;
    end else begin
      out_nxt.tag    = enc_nxt.tag;
      out_nxt.cb_idx = enc_nxt.cb_idx;
      out_nxt.kind   = enc_nxt.kind;
      out_nxt.dst_en = enc_nxt.dst_en;
      out_nxt.dst    = enc_nxt.dst;
      out_nxt.data   = enc_nxt.data;
      out_nxt.flags  = enc_nxt.flags;
      out_nxt.trap   = enc_nxt.trap;
      out_nxt.cause  = enc_nxt.cause;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_valid_r <= 1'b0;
    else
      out_valid_r <= (last_d128 || last_d64 || last_bin) && !flushed(
          i_flush_valid, i_flush_tag, out_nxt.tag
      );
  end

  always_ff @(posedge i_clk) begin
    if (last_d128 || last_d64 || last_bin) out_r <= out_nxt;
  end

  assign o_valid = out_valid_r;
  assign o_res   = out_r;

`ifndef SYNTHESIS
  // the exit booking keeps the three writers of the output register apart
  a_one_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {last_d128, last_d64, last_bin}
  ));

  a_encoder_one_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(enc_load_dec && enc_load_bin));

  // the binary64 result has no decimal128 side and an N of at most 34 digits
  a_binary_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && is_binary |-> !i_rnd.d128 && !i_rnd.fixed_exp &&
    i_rnd.coef[RCOEF_W-1:COEF_W] == '0);

  // a digit above 9 in a record that fails its check is a detected fault
  logic record_fails;

  assign record_fails = check_fails(check_in);

  a_decimal_digits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_rnd.kind == KIND_DEC && i_rnd.cls == CLS_FINITE && !record_fails |-> bcd_valid(
      bcd_wide_t'(i_rnd.coef), RND_DIGITS
  ));

  a_known_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> i_rnd.kind inside {KIND_NONE, KIND_DEC, KIND_INT, KIND_PACKED, KIND_STATUS,
                                   KIND_BIN});

  a_d64_upper_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    last_d64 && out_nxt.kind == KIND_DEC |-> out_nxt.data[DATA_W-1:DATA_W/2] == '0);

  // to-integer in decimal128 class
  a_integer_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_rnd.kind == KIND_INT && i_rnd.fixed_exp |-> i_rnd.d128);

  a_packed_at_exponent_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_rnd.kind == KIND_PACKED |-> i_rnd.fixed_exp && i_rnd.exp == '0 &&
    i_rnd.pref_exp == '0 && i_rnd.coef[RCOEF_W-1:COEF_W] == '0 && !i_rnd.sticky);

  a_trap_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> o_res.trap == (o_res.cause != CAUSE_NONE));

  // datapath check
  a_check_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
      {i_rnd.check, i_rnd.check_error, i_rnd.check ? i_rnd.residue : residue_t'(0)}
  ));

  a_datapath_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    align_valid_r && !binary |-> (cause == CAUSE_DATAPATH) == datapath);

  a_datapath_trap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    align_valid_r && datapath && !binary |-> enc_nxt.trap);
`endif

endmodule
