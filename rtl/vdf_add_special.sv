module vdf_add_special
  import vdf_pkg::*;
(
    // only the opcode, the illegal flag, the format and the immediate are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctl_t  i_ctl,
    // the coefficients and the non-canonical flags do not decide a special result
    input  dec_t  i_a,
    input  dec_t  i_b,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic  i_a_is_hi,
    output kind_e o_kind,
    output logic  o_arith,
    output logic  o_cmp_mode,
    output logic  o_cmp,
    output logic  o_min,
    output logic  o_known,
    output cls_e  o_cls,
    output logic  o_sign,
    output logic  o_invalid,
    output logic  o_fixed,
    output logic  o_quiet,
    output logic  o_keep,
    output exp_t  o_pref,
    output logic  o_unordered,
    output logic  o_pass_from_b,
    output logic  o_pass_zero,
    output logic  o_a_inf,
    output logic  o_b_inf,
    output logic  o_b_sign_eff
);

  // operation decode
  opcode_e op;
  logic    illegal;
  logic    op_add;
  logic    op_minmax;
  logic    op_quant;
  logic    op_rescale;
  logic    op_rint;
  logic    op_sign;
  logic    two_sources;

  assign op = i_ctl.op;
  assign illegal = i_ctl.illegal;
  assign op_add = !illegal && (op == OP_ADD || op == OP_SUB);
  assign o_cmp = !illegal && (op == OP_CMPQ || op == OP_CMPS);
  assign op_minmax = !illegal && (op == OP_MIN || op == OP_MAX);
  assign op_quant = !illegal && op == OP_QUANT;
  assign op_rescale = !illegal && op == OP_RESCALE;
  assign op_rint = !illegal && (op == OP_RINT || op == OP_RINTX);
  assign op_sign = !illegal && (op == OP_COPY || op == OP_NEG || op == OP_ABS);
  assign two_sources = op_add || o_cmp || op_minmax || op_quant;
  assign o_min = op == OP_MIN;

  // operand classes
  logic a_nan;
  logic a_snan;
  logic b_nan;
  logic b_snan;
  logic any_nan;
  logic any_snan;
  logic nan_from_b;

  assign a_snan = i_a.cls == CLS_SNAN;
  assign a_nan = a_snan || i_a.cls == CLS_QNAN;
  assign o_a_inf = i_a.cls == CLS_INF;
  assign b_snan = two_sources && i_b.cls == CLS_SNAN;
  assign b_nan = two_sources && (i_b.cls == CLS_SNAN || i_b.cls == CLS_QNAN);
  assign o_b_inf = two_sources && i_b.cls == CLS_INF;
  assign any_nan = a_nan || b_nan;
  assign any_snan = a_snan || b_snan;
  assign nan_from_b = !a_snan && (b_snan || !a_nan);
  assign o_b_sign_eff = i_b.sign ^ (op == OP_SUB);

  // rescale target range
  logic rescale_range_ok;
  exp_t target_exp;

  always_comb begin
    if (i_ctl.d128) begin
      rescale_range_ok = $signed(i_ctl.imm) >= $signed(INT_W'(QMIN_D128)) &&
          $signed(i_ctl.imm) <= $signed(INT_W'(QMAX_D128));
    end else begin
      rescale_range_ok = $signed(i_ctl.imm) >= $signed(INT_W'(QMIN_D64)) &&
          $signed(i_ctl.imm) <= $signed(INT_W'(QMAX_D64));
    end
  end

  assign target_exp = exp_t'(i_ctl.imm[EXP_W-1:0]);

  // special cases and result controls
  always_comb begin
    o_kind = illegal ? KIND_NONE : op_kind(op);
    o_arith = 1'b0;
    o_cmp_mode = 1'b0;
    o_known = 1'b0;
    o_cls = CLS_FINITE;
    o_sign = i_a.sign;
    o_invalid = 1'b0;
    o_fixed = 1'b0;
    o_quiet = 1'b0;
    o_keep = 1'b0;
    o_pref = i_a.exp;
    o_unordered = 1'b0;
    o_pass_from_b = 1'b0;
    o_pass_zero = 1'b0;

    if (op_add) begin
      if (any_nan) begin
        o_known = 1'b1;
        o_pass_from_b = nan_from_b;
      end else if (o_a_inf && o_b_inf && i_a.sign != o_b_sign_eff) begin
        o_known = 1'b1;
        o_cls = CLS_QNAN;
        o_sign = 1'b0;
        o_invalid = 1'b1;
        o_pass_zero = 1'b1;
      end else if (o_a_inf || o_b_inf) begin
        o_known = 1'b1;
        o_cls = CLS_INF;
        o_sign = o_a_inf ? i_a.sign : o_b_sign_eff;
        o_pass_zero = 1'b1;
      end else begin
        o_arith = 1'b1;
        o_pref  = i_a_is_hi ? i_b.exp : i_a.exp;
      end
    end else if (o_cmp) begin
      if (any_nan) begin
        o_unordered = 1'b1;
        o_invalid   = op == OP_CMPS || any_snan;
      end else begin
        o_cmp_mode = 1'b1;
      end
    end else if (op_minmax) begin
      // a number returned by min or max is an operand and takes no tininess, so it is marked
      // with pass_through like copy
      if (any_snan || (a_nan && b_nan)) begin
        o_known = 1'b1;
        o_pass_from_b = nan_from_b;
      end else if (a_nan) begin
        o_keep = 1'b1;
        o_pass_from_b = 1'b1;
        o_known = o_b_inf;
        o_cls = CLS_INF;
        o_pref = i_b.exp;
      end else if (b_nan) begin
        o_keep  = 1'b1;
        o_known = o_a_inf;
        o_cls   = CLS_INF;
      end else begin
        o_keep = 1'b1;
        o_cmp_mode = 1'b1;
      end
    end else if (op_quant) begin
      if (any_nan) begin
        o_known = 1'b1;
        o_pass_from_b = nan_from_b;
      end else if (o_a_inf && o_b_inf) begin
        o_known = 1'b1;
        o_cls = CLS_INF;
        o_pass_zero = 1'b1;
      end else if (o_a_inf || o_b_inf) begin
        o_known = 1'b1;
        o_cls = CLS_QNAN;
        o_sign = 1'b0;
        o_invalid = 1'b1;
        o_pass_zero = 1'b1;
      end else begin
        o_fixed = 1'b1;
        o_pref  = i_b.exp;
      end
    end else if (op_rescale) begin
      if (a_nan) begin
        o_known = 1'b1;
      end else if (o_a_inf || !rescale_range_ok) begin
        o_known = 1'b1;
        o_cls = CLS_QNAN;
        o_sign = 1'b0;
        o_invalid = 1'b1;
        o_pass_zero = 1'b1;
      end else begin
        o_fixed = 1'b1;
        o_pref  = target_exp;
      end
    end else if (op_rint) begin
      if (a_nan) begin
        o_known = 1'b1;
      end else if (o_a_inf) begin
        o_known = 1'b1;
        o_cls = CLS_INF;
        o_pass_zero = 1'b1;
      end else begin
        o_fixed = 1'b1;
        o_quiet = op == OP_RINT;
        o_pref  = i_a.exp[EXP_W-1] ? '0 : i_a.exp;
      end
    end else if (op_sign) begin
      o_keep = 1'b1;
      o_known = a_nan || o_a_inf;
      o_cls = o_a_inf ? CLS_INF : i_a.cls;
      o_pass_zero = o_a_inf;
      if (op == OP_NEG) o_sign = !i_a.sign;
      else if (op == OP_ABS) o_sign = 1'b0;
    end

    // passed nan fields
    if (o_known && !o_pass_zero && (o_pass_from_b ? b_nan : a_nan)) begin
      o_cls = o_pass_from_b ? i_b.cls : i_a.cls;
      if (!op_sign) o_sign = o_pass_from_b ? i_b.sign : i_a.sign;
      o_invalid = !op_sign && any_snan;
    end else if (o_pass_from_b) begin
      o_sign = i_b.sign;
    end
  end

endmodule
