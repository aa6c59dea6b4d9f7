module vdf_add
  import vdf_pkg::*;
  import vdf_residue_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_flush_valid,
    input  tag_t              i_flush_tag,
    input  logic              i_valid,
    // source c and the raw images are not used in this pipe
    /* verilator lint_off UNUSEDSIGNAL */
    input  upk_t              i_upk,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              o_valid,
    output rnd_t              o_rnd,
    output logic [HOLD_W-1:0] o_hold
);

  localparam int SUM_DIGITS = RND_DIGITS;
  localparam int SUM_W = RCOEF_W;
  localparam int PAD_W = SUM_W - COEF_W;
  localparam int SHIFT_W = 6;
  localparam int DIST_W = 7;
  localparam int DIST_MAX = 2 * SUM_DIGITS;
  localparam int WINDOW_D64 = DIGITS_D64 + 2;

  dec_t a;
  dec_t b;

  assign a = i_upk.a;
  assign b = i_upk.b;

  // exponent difference and leading zeros
  logic [LZ_W-1:0] a_lz;
  logic [LZ_W-1:0] b_lz;
  logic [EXP_W:0] diff_ab;
  logic [EXP_W:0] diff_ba;
  logic [EXP_W:0] dist_full;
  logic [DIST_W-1:0] dist_sat;
  logic a_is_hi;

  assign a_lz = lead_zeros(a.coef);
  assign b_lz = lead_zeros(b.coef);
  assign diff_ab = {a.exp[EXP_W-1], a.exp} - {b.exp[EXP_W-1], b.exp};
  assign diff_ba = {b.exp[EXP_W-1], b.exp} - {a.exp[EXP_W-1], a.exp};
  assign a_is_hi = !diff_ab[EXP_W];
  assign dist_full = a_is_hi ? diff_ab : diff_ba;
  assign dist_sat = (dist_full > (EXP_W + 1)'(DIST_MAX)) ? DIST_W'(DIST_MAX) :
      dist_full[DIST_W-1:0];

  // operand residues
  residue_t a_residue;
  residue_t b_residue;

  vdf_residue #(
      .NUM_DIGITS(DIGITS)
  ) u_a_residue (
      .i_digits (a.coef),
      .o_residue(a_residue)
  );

  vdf_residue #(
      .NUM_DIGITS(DIGITS)
  ) u_b_residue (
      .i_digits (b.coef),
      .o_residue(b_residue)
  );

  // stage 1 registers
  logic s1_valid_r;
  ctl_t s1_ctl_r;
  kind_e s1_kind_r;
  logic s1_arith_r;
  logic s1_cmp_mode_r;
  logic s1_is_cmp_r;
  logic s1_is_min_r;
  logic s1_known_r;
  cls_e s1_cls_r;
  logic s1_sign_r;
  flags_t s1_flags_r;
  logic s1_fixed_r;
  logic s1_quiet_r;
  logic s1_keep_r;
  exp_t s1_pref_r;
  logic s1_unordered_r;
  coef_t s1_hi_coef_r;
  coef_t s1_lo_coef_r;
  residue_t s1_hi_residue_r;
  residue_t s1_lo_residue_r;
  exp_t s1_hi_exp_r;
  exp_t s1_lo_exp_r;
  logic [LZ_W-1:0] s1_hi_lz_r;
  logic [DIST_W-1:0] s1_dist_r;
  logic s1_eff_sub_r;
  logic s1_hi_sign_r;
  logic s1_lo_sign_r;
  logic s1_a_is_hi_r;
  logic s1_a_sign_r;
  logic s1_b_sign_r;
  logic s1_a_inf_r;
  logic s1_b_inf_r;
  logic s1_both_zero_r;

  kind_e s1_kind_nxt;
  logic s1_arith_nxt;
  logic s1_cmp_mode_nxt;
  logic s1_known_nxt;
  cls_e s1_cls_nxt;
  logic s1_sign_nxt;
  flags_t s1_flags_nxt;
  logic s1_invalid_nxt;
  logic s1_fixed_nxt;
  logic s1_quiet_nxt;
  logic s1_keep_nxt;
  exp_t s1_pref_nxt;
  logic s1_unordered_nxt;
  coef_t s1_hi_coef_nxt;
  coef_t s1_lo_coef_nxt;
  residue_t s1_hi_residue_nxt;
  residue_t s1_lo_residue_nxt;
  exp_t s1_hi_exp_nxt;
  exp_t s1_lo_exp_nxt;
  logic [LZ_W-1:0] s1_hi_lz_nxt;
  logic [DIST_W-1:0] s1_dist_nxt;
  logic s1_eff_sub_nxt;
  logic s1_hi_sign_nxt;
  logic s1_lo_sign_nxt;
  logic s1_is_cmp_nxt;
  logic s1_is_min_nxt;

  logic pass_from_b;
  logic pass_zero;
  logic a_inf;
  logic b_inf;
  logic b_sign_eff;

  // special cases and result controls
  vdf_add_special u_special (
      .i_ctl        (i_upk.ctl),
      .i_a          (a),
      .i_b          (b),
      .i_a_is_hi    (a_is_hi),
      .o_kind       (s1_kind_nxt),
      .o_arith      (s1_arith_nxt),
      .o_cmp_mode   (s1_cmp_mode_nxt),
      .o_cmp        (s1_is_cmp_nxt),
      .o_min        (s1_is_min_nxt),
      .o_known      (s1_known_nxt),
      .o_cls        (s1_cls_nxt),
      .o_sign       (s1_sign_nxt),
      .o_invalid    (s1_invalid_nxt),
      .o_fixed      (s1_fixed_nxt),
      .o_quiet      (s1_quiet_nxt),
      .o_keep       (s1_keep_nxt),
      .o_pref       (s1_pref_nxt),
      .o_unordered  (s1_unordered_nxt),
      .o_pass_from_b(pass_from_b),
      .o_pass_zero  (pass_zero),
      .o_a_inf      (a_inf),
      .o_b_inf      (b_inf),
      .o_b_sign_eff (b_sign_eff)
  );

  // Only the invalid flag crosses the port, so that the other flags of stage 1 stay constant
  // when synthesis keeps vdf_add_special as a module of its own.
  always_comb begin
    s1_flags_nxt = '0;
    s1_flags_nxt[FLAG_INVALID] = s1_invalid_nxt;
  end

  // datapath operands
  always_comb begin
    if (s1_arith_nxt || s1_cmp_mode_nxt) begin
      s1_hi_coef_nxt = a_is_hi ? a.coef : b.coef;
      s1_lo_coef_nxt = a_is_hi ? b.coef : a.coef;
      s1_hi_residue_nxt = a_is_hi ? a_residue : b_residue;
      s1_lo_residue_nxt = a_is_hi ? b_residue : a_residue;
      s1_hi_exp_nxt = a_is_hi ? a.exp : b.exp;
      s1_lo_exp_nxt = a_is_hi ? b.exp : a.exp;
      s1_hi_lz_nxt = a_is_hi ? a_lz : b_lz;
      s1_dist_nxt = dist_sat;
      s1_eff_sub_nxt = s1_cmp_mode_nxt || (a.sign != b_sign_eff);
      s1_hi_sign_nxt = a_is_hi ? a.sign : b_sign_eff;
      s1_lo_sign_nxt = a_is_hi ? b_sign_eff : a.sign;
    end else begin
      s1_hi_coef_nxt = pass_zero ? '0 : (pass_from_b ? b.coef : a.coef);
      s1_lo_coef_nxt = '0;
      s1_hi_residue_nxt = pass_zero ? '0 : (pass_from_b ? b_residue : a_residue);
      s1_lo_residue_nxt = '0;
      s1_hi_exp_nxt = pass_from_b ? b.exp : a.exp;
      s1_lo_exp_nxt = s1_hi_exp_nxt;
      s1_hi_lz_nxt = pass_zero ? LZ_ZERO : (pass_from_b ? b_lz : a_lz);
      s1_dist_nxt = '0;
      s1_eff_sub_nxt = 1'b0;
      s1_hi_sign_nxt = s1_sign_nxt;
      s1_lo_sign_nxt = s1_sign_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= i_valid && !flushed(i_flush_valid, i_flush_tag, i_upk.ctl.tag);
  end

  always_ff @(posedge i_clk) begin
    s1_ctl_r <= i_upk.ctl;
    s1_kind_r <= s1_kind_nxt;
    s1_arith_r <= s1_arith_nxt;
    s1_cmp_mode_r <= s1_cmp_mode_nxt;
    s1_is_cmp_r <= s1_is_cmp_nxt;
    s1_is_min_r <= s1_is_min_nxt;
    s1_known_r <= s1_known_nxt;
    s1_cls_r <= s1_cls_nxt;
    s1_sign_r <= s1_sign_nxt;
    s1_flags_r <= s1_flags_nxt;
    s1_fixed_r <= s1_fixed_nxt;
    s1_quiet_r <= s1_quiet_nxt;
    s1_keep_r <= s1_keep_nxt;
    s1_pref_r <= s1_pref_nxt;
    s1_unordered_r <= s1_unordered_nxt;
    s1_hi_coef_r <= s1_hi_coef_nxt;
    s1_lo_coef_r <= s1_lo_coef_nxt;
    s1_hi_residue_r <= s1_hi_residue_nxt;
    s1_lo_residue_r <= s1_lo_residue_nxt;
    s1_hi_exp_r <= s1_hi_exp_nxt;
    s1_lo_exp_r <= s1_lo_exp_nxt;
    s1_hi_lz_r <= s1_hi_lz_nxt;
    s1_dist_r <= s1_dist_nxt;
    s1_eff_sub_r <= s1_eff_sub_nxt;
    s1_hi_sign_r <= s1_hi_sign_nxt;
    s1_lo_sign_r <= s1_lo_sign_nxt;
    s1_a_is_hi_r <= a_is_hi;
    s1_a_sign_r <= a.sign;
    s1_b_sign_r <= b.sign;
    s1_a_inf_r <= a_inf;
    s1_b_inf_r <= b_inf;
    s1_both_zero_r <= !a_inf && !b_inf && a_lz == LZ_ZERO && b_lz == LZ_ZERO;
  end

  // operand alignment
  logic hi_zero;
  logic [SHIFT_W-1:0] shift_hi;
  logic [DIST_W-1:0] shift_lo;
  logic [SUM_W-1:0] hi_shifted;
  logic [SUM_W-1:0] lo_shifted;
  logic lo_sticky;
  residue_t dropped_residue;
  logic hi_cut;

  vdf_align #(
      .SHIFT_W(SHIFT_W),
      .DIST_W (DIST_W)
  ) u_align (
      .i_d128           (s1_ctl_r.d128),
      .i_eff_sub        (s1_eff_sub_r),
      .i_hi_coef        (s1_hi_coef_r),
      .i_lo_coef        (s1_lo_coef_r),
      .i_hi_lz          (s1_hi_lz_r),
      .i_dist           (s1_dist_r),
      .o_hi_shifted     (hi_shifted),
      .o_lo_shifted     (lo_shifted),
      .o_sticky         (lo_sticky),
      .o_shift_hi       (shift_hi),
      .o_shift_lo       (shift_lo),
      .o_hi_zero        (hi_zero),
      .o_dropped_residue(dropped_residue),
      .o_hi_cut         (hi_cut)
  );

  // Second alignment amount from the exponent registers. A zero hi is not shifted at all, and both
  // copies saturate at the same distance, so only a fault makes them differ.
  logic [EXP_W:0] exp_gap;
  logic hi_coef_zero;
  logic [DIST_W:0] expected_shift;
  logic [DIST_W:0] applied_shift;
  logic align_error;

  assign exp_gap = {s1_hi_exp_r[EXP_W-1], s1_hi_exp_r} - {s1_lo_exp_r[EXP_W-1], s1_lo_exp_r};
  assign hi_coef_zero = s1_hi_coef_r == '0;
  assign applied_shift = (DIST_W + 1)'(shift_hi) + (DIST_W + 1)'(shift_lo);

  always_comb begin
    if (hi_coef_zero) expected_shift = '0;
    else if (exp_gap > (EXP_W + 1)'(DIST_MAX)) expected_shift = (DIST_W + 1)'(DIST_MAX);
    else expected_shift = exp_gap[DIST_W:0];
  end

  assign align_error = applied_shift != expected_shift || (!hi_coef_zero && exp_gap[EXP_W]);

  // stage 2 registers
  logic s2_valid_r;
  ctl_t s2_ctl_r;
  kind_e s2_kind_r;
  logic s2_arith_r;
  logic s2_cmp_mode_r;
  logic s2_is_cmp_r;
  logic s2_is_min_r;
  logic s2_known_r;
  cls_e s2_cls_r;
  logic s2_sign_r;
  flags_t s2_flags_r;
  logic s2_fixed_r;
  logic s2_quiet_r;
  logic s2_keep_r;
  exp_t s2_pref_r;
  logic s2_unordered_r;
  logic [SUM_W-1:0] s2_hi_r;
  logic [SUM_W-1:0] s2_addend_r;
  logic s2_carry_in_r;
  logic s2_sticky_r;
  coef_t s2_lo_coef_r;
  residue_t s2_hi_residue_r;
  residue_t s2_lo_residue_r;
  residue_t s2_dropped_residue_r;
  logic s2_check_error_r;
  exp_t s2_hi_exp_r;
  exp_t s2_hi_shifted_exp_r;
  exp_t s2_lo_exp_r;
  exp_t s2_res_exp_r;
  logic s2_eff_sub_r;
  logic s2_hi_sign_r;
  logic s2_lo_sign_r;
  logic s2_a_is_hi_r;
  logic s2_a_sign_r;
  logic s2_b_sign_r;
  logic s2_a_inf_r;
  logic s2_b_inf_r;
  logic s2_both_zero_r;

  exp_t hi_shifted_exp;

  assign hi_shifted_exp = s1_hi_exp_r - EXP_W'(shift_hi);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s2_valid_r <= 1'b0;
    else s2_valid_r <= s1_valid_r && !flushed(i_flush_valid, i_flush_tag, s1_ctl_r.tag);
  end

  always_ff @(posedge i_clk) begin
    s2_ctl_r <= s1_ctl_r;
    s2_kind_r <= s1_kind_r;
    s2_arith_r <= s1_arith_r;
    s2_cmp_mode_r <= s1_cmp_mode_r;
    s2_is_cmp_r <= s1_is_cmp_r;
    s2_is_min_r <= s1_is_min_r;
    s2_known_r <= s1_known_r;
    s2_cls_r <= s1_cls_r;
    s2_sign_r <= s1_sign_r;
    s2_flags_r <= s1_flags_r;
    s2_fixed_r <= s1_fixed_r;
    s2_quiet_r <= s1_quiet_r;
    s2_keep_r <= s1_keep_r;
    s2_pref_r <= s1_pref_r;
    s2_unordered_r <= s1_unordered_r;
    s2_hi_r <= hi_shifted;
    s2_addend_r <= s1_eff_sub_r ? SUM_W'(nines_complement(bcd_wide_t'(lo_shifted))) : lo_shifted;
    s2_carry_in_r <= s1_eff_sub_r && !lo_sticky;
    s2_sticky_r <= lo_sticky;
    s2_lo_coef_r <= s1_lo_coef_r;
    s2_hi_residue_r <= s1_hi_residue_r;
    s2_lo_residue_r <= s1_lo_residue_r;
    s2_dropped_residue_r <= dropped_residue;
    s2_check_error_r <= align_error || hi_cut;
    s2_hi_exp_r <= s1_hi_exp_r;
    s2_hi_shifted_exp_r <= hi_shifted_exp;
    s2_lo_exp_r <= s1_lo_exp_r;
    s2_res_exp_r <= hi_zero ? s1_lo_exp_r : hi_shifted_exp;
    s2_eff_sub_r <= s1_eff_sub_r;
    s2_hi_sign_r <= s1_hi_sign_r;
    s2_lo_sign_r <= s1_lo_sign_r;
    s2_a_is_hi_r <= s1_a_is_hi_r;
    s2_a_sign_r <= s1_a_sign_r;
    s2_b_sign_r <= s1_b_sign_r;
    s2_a_inf_r <= s1_a_inf_r;
    s2_b_inf_r <= s1_b_inf_r;
    s2_both_zero_r <= s1_both_zero_r;
  end

  // add or subtract
  logic [SUM_W-1:0] raw_sum;
  logic raw_carry;
  logic all_nine;

  vdf_bcd_add #(
      .NUM_DIGITS(SUM_DIGITS)
  ) u_sum (
      .i_x       (s2_hi_r),
      .i_y       (s2_addend_r),
      .i_carry   (s2_carry_in_r),
      .o_sum     (raw_sum),
      .o_carry   (raw_carry),
      .o_all_nine(all_nine)
  );

  // compare, minimum and maximum
  logic [CMP_W-1:0] cmp_bits;
  logic pick_a;
  logic pick_hi;
  exp_t a_exp;
  exp_t b_exp;

  vdf_add_compare u_compare (
      .i_a_is_hi  (s2_a_is_hi_r),
      .i_hi_exp   (s2_hi_exp_r),
      .i_lo_exp   (s2_lo_exp_r),
      .i_a_inf    (s2_a_inf_r),
      .i_b_inf    (s2_b_inf_r),
      .i_a_sign   (s2_a_sign_r),
      .i_b_sign   (s2_b_sign_r),
      .i_both_zero(s2_both_zero_r),
      .i_unordered(s2_unordered_r),
      .i_min      (s2_is_min_r),
      .i_sticky   (s2_sticky_r),
      .i_all_nine (all_nine),
      .i_carry    (raw_carry),
      .o_cmp      (cmp_bits),
      .o_pick_a   (pick_a),
      .o_pick_hi  (pick_hi),
      .o_a_exp    (a_exp),
      .o_b_exp    (b_exp)
  );

  // stage 3 registers
  logic s3_valid_r;
  // the opcode is fully decoded by now
  /* verilator lint_off UNUSEDSIGNAL */
  ctl_t s3_ctl_r;
  /* verilator lint_on UNUSEDSIGNAL */
  kind_e s3_kind_r;
  logic s3_arith_r;
  logic s3_is_cmp_r;
  logic s3_known_r;
  cls_e s3_cls_r;
  logic s3_sign_r;
  flags_t s3_flags_r;
  logic s3_fixed_r;
  logic s3_quiet_r;
  logic s3_keep_r;
  exp_t s3_pref_r;
  logic [SUM_W-1:0] s3_sum_r;
  logic [SUM_W-1:0] s3_adder_sum_r;
  logic s3_carry_r;
  logic s3_sticky_r;
  exp_t s3_exp_r;
  logic s3_eff_sub_r;
  logic s3_hi_sign_r;
  logic s3_lo_sign_r;
  logic [CMP_W-1:0] s3_cmp_r;
  residue_t s3_hi_residue_r;
  residue_t s3_lo_residue_r;
  residue_t s3_adder_residue_r;
  logic s3_check_error_r;

  logic minmax_select;

  assign minmax_select = s2_cmp_mode_r && !s2_is_cmp_r;

  // residues of the kept lo digits and of the adder output with its carry
  residue_t kept_residue;
  residue_t adder_residue_nxt;
  logic sticky_error;

  assign kept_residue = mod9_sub(s2_lo_residue_r, s2_dropped_residue_r);

  always_comb begin
    if (s2_eff_sub_r) begin
      adder_residue_nxt =
          mod9_add(mod9_sub(s2_hi_residue_r, kept_residue), residue_t'(!s2_sticky_r));
    end else begin
      adder_residue_nxt = mod9_add(s2_hi_residue_r, kept_residue);
    end
  end

  assign sticky_error = !s2_sticky_r && s2_dropped_residue_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s3_valid_r <= 1'b0;
    else s3_valid_r <= s2_valid_r && !flushed(i_flush_valid, i_flush_tag, s2_ctl_r.tag);
  end

  always_ff @(posedge i_clk) begin
    s3_ctl_r <= s2_ctl_r;
    s3_kind_r <= s2_kind_r;
    s3_arith_r <= s2_arith_r;
    s3_is_cmp_r <= s2_is_cmp_r;
    s3_flags_r <= s2_flags_r;
    s3_fixed_r <= s2_fixed_r;
    s3_quiet_r <= s2_quiet_r;
    s3_keep_r <= s2_keep_r;
    s3_carry_r <= raw_carry;
    s3_sticky_r <= s2_sticky_r && !minmax_select;
    s3_eff_sub_r <= s2_eff_sub_r;
    s3_hi_sign_r <= s2_hi_sign_r;
    s3_lo_sign_r <= s2_lo_sign_r;
    s3_cmp_r <= cmp_bits;
    s3_adder_sum_r <= raw_sum;
    s3_adder_residue_r <= adder_residue_nxt;
    s3_check_error_r <= s2_check_error_r || sticky_error;
    s3_hi_residue_r <= minmax_select && !pick_hi ? s2_lo_residue_r : s2_hi_residue_r;
    s3_lo_residue_r <= minmax_select ? '0 : kept_residue;
    if (minmax_select) begin
      s3_known_r <= pick_a ? s2_a_inf_r : s2_b_inf_r;
      s3_cls_r   <= CLS_INF;
      s3_sign_r  <= pick_a ? s2_a_sign_r : s2_b_sign_r;
      s3_pref_r  <= pick_a ? a_exp : b_exp;
      s3_sum_r   <= pick_hi ? s2_hi_r : {{PAD_W{1'b0}}, s2_lo_coef_r};
      s3_exp_r   <= pick_hi ? s2_hi_shifted_exp_r : s2_lo_exp_r;
    end else begin
      s3_known_r <= s2_known_r;
      s3_cls_r   <= s2_cls_r;
      s3_sign_r  <= s2_sign_r;
      s3_pref_r  <= s2_pref_r;
      s3_sum_r   <= raw_sum;
      s3_exp_r   <= s2_res_exp_r;
    end
  end

  // sign fix
  logic [SUM_W-1:0] negated_sum;
  logic negated_carry;
  // only the carry of the negation is checked
  /* verilator lint_off UNUSEDSIGNAL */
  logic negated_all_nine;
  /* verilator lint_on UNUSEDSIGNAL */
  logic negative;
  logic sum_zero;
  logic [SUM_W-1:0] magnitude;

  vdf_bcd_add #(
      .NUM_DIGITS(SUM_DIGITS)
  ) u_negate (
      .i_x       (SUM_W'(nines_complement(bcd_wide_t'(s3_sum_r)))),
      .i_y       ('0),
      .i_carry   (1'b1),
      .o_sum     (negated_sum),
      .o_carry   (negated_carry),
      .o_all_nine(negated_all_nine)
  );

  assign negative  = s3_arith_r && s3_eff_sub_r && !s3_carry_r;
  assign sum_zero  = s3_sum_r == '0 && !s3_sticky_r;
  assign magnitude = negative ? negated_sum : s3_sum_r;

  // predicted residue of the magnitude
  residue_t predicted_residue;

  always_comb begin
    if (negative) predicted_residue = mod9_sub(s3_lo_residue_r, s3_hi_residue_r);
    else if (s3_arith_r && s3_eff_sub_r)
      predicted_residue = mod9_sub(
        mod9_sub(s3_hi_residue_r, s3_lo_residue_r), residue_t'(s3_sticky_r)
      );
    else predicted_residue = mod9_add(s3_hi_residue_r, s3_lo_residue_r);
  end

  // The adder output is checked for every operation, so that the subtraction of compare,
  // minimum and maximum is checked before its sign picks the result.
  residue_t adder_residue;
  logic adder_error;

  vdf_residue #(
      .NUM_DIGITS(SUM_DIGITS)
  ) u_adder_residue (
      .i_digits (s3_adder_sum_r),
      .o_residue(adder_residue)
  );

  assign adder_error = mod9_add(adder_residue, residue_t'(s3_carry_r)) != s3_adder_residue_r;

  // Carries and signs that fault-free operation cannot produce. An effective addition never
  // carries out of the window, a negated sum is never zero and never inexact, and the effective
  // operation of an add always follows the operand signs.
  logic carry_error;
  logic negate_error;
  logic sign_error;
  logic check_error;

  assign carry_error = !s3_eff_sub_r && s3_carry_r;
  assign negate_error = negative && (negated_carry || s3_sticky_r);
  assign sign_error = s3_arith_r && s3_eff_sub_r != (s3_hi_sign_r != s3_lo_sign_r);
  assign check_error = s3_check_error_r || adder_error || carry_error || negate_error || sign_error;

  // result record
  rnd_t result;

  always_comb begin
    result = rounding_record(s3_ctl_r, s3_kind_r);
    result.flags = s3_flags_r;
    result.illegal = s3_ctl_r.illegal;
    result.cls = CLS_ZERO;

    if (s3_kind_r == KIND_DEC) begin
      result.pass_through = s3_keep_r;
      if (s3_known_r) begin
        result.cls  = s3_cls_r;
        result.sign = s3_sign_r;
        if (s3_cls_r != CLS_INF) result.coef = s3_sum_r;
      end else begin
        result.cls = sum_zero ? CLS_ZERO : CLS_FINITE;
        result.coef = magnitude;
        result.sticky = s3_sticky_r;
        result.exp = s3_exp_r;
        result.pref_exp = s3_pref_r;
        result.fixed_exp = s3_fixed_r;
        result.quiet_inexact = s3_quiet_r;
        result.check = 1'b1;
        result.residue = predicted_residue;
        if (!s3_arith_r) result.sign = s3_sign_r;
        else if (sum_zero) result.sign = s3_eff_sub_r ? s3_ctl_r.rmode == RM_DOWN : s3_hi_sign_r;
        else result.sign = negative ? s3_lo_sign_r : s3_hi_sign_r;
      end
    end else if (s3_kind_r == KIND_INT) begin
      result.int_val = s3_is_cmp_r ? INT_W'(s3_cmp_r) : s3_ctl_r.imm;
    end else if (s3_kind_r == KIND_STATUS) begin
      result.int_val = s3_ctl_r.imm;
    end

    result.check_error = check_error && (s3_kind_r == KIND_DEC || s3_is_cmp_r);
  end

  // decimal128 takes one more cycle
  logic s3_long;
  logic s4_valid_r;
  rnd_t s4_rnd_r;
  logic [HOLD_W-1:0] s4_hold_r;
  logic out_valid_r;
  rnd_t out_rnd_r;
  logic [HOLD_W-1:0] out_hold_r;

  assign s3_long = s3_ctl_r.d128 && !s3_ctl_r.illegal;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r  <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r && s3_long && !flushed(i_flush_valid, i_flush_tag, s3_ctl_r.tag);
      out_valid_r <= (s3_valid_r && !s3_long && !flushed(
          i_flush_valid, i_flush_tag, s3_ctl_r.tag
      )) || (s4_valid_r && !flushed(
          i_flush_valid, i_flush_tag, s4_rnd_r.tag
      ));
    end
  end

  always_ff @(posedge i_clk) begin
    s4_rnd_r  <= result;
    s4_hold_r <= s3_ctl_r.hold;
    if (s4_valid_r) begin
      out_rnd_r  <= s4_rnd_r;
      out_hold_r <= s4_hold_r;
    end else begin
      out_rnd_r  <= result;
      out_hold_r <= s3_ctl_r.hold;
    end
  end

  assign o_valid = out_valid_r;
  assign o_rnd   = out_rnd_r;
  assign o_hold  = out_hold_r;

`ifndef SYNTHESIS
  // decimal64 never meets decimal128
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(s3_valid_r && !s3_long && s4_valid_r));

  logic in_add_pipe;

  assign in_add_pipe = i_upk.ctl.illegal || op_pipe(i_upk.ctl.op) == PIPE_ADD;

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> in_add_pipe);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_upk.ctl.hold <= HOLD_W'(HOLD_MAX));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r && s3_sticky_r && s3_arith_r |-> !sum_zero);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_valid_r && negative |-> !s3_sticky_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));

  // only finite and zero results carry a prediction
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r && result.check |->
      s3_kind_r == KIND_DEC && !s3_known_r && result.cls inside {CLS_ZERO, CLS_FINITE});

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
      {o_rnd.check, o_rnd.residue, o_rnd.check_error}
  ));

  // a record holds at most p+2 digits, and at least p+1 when sticky is set
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r && !s3_ctl_r.d128 |-> result.coef[SUM_W-1:4*WINDOW_D64] == '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r && result.sticky |->
      (s3_ctl_r.d128 ? result.coef[SUM_W-1:4*DIGITS] != '0 :
                       result.coef[SUM_W-1:4*DIGITS_D64] != '0));
`endif

endmodule
