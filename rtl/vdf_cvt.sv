module vdf_cvt
  import vdf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush_valid,
    input tag_t i_flush_tag,

    input logic i_valid,
    // sources b and c are read only as raw images
    /* verilator lint_off UNUSEDSIGNAL */
    input upk_t i_upk,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic o_valid,
    output rnd_t o_rnd
);

  localparam int PACKED_HIGH_W = 4 * PACKED_HIGH_DIGITS;
  localparam int STAGES = CVT_LAT;

  // operation decode
  opcode_e op;
  logic    op_format;
  logic    op_from_int;
  logic    op_to_int;
  logic    op_from_packed;
  logic    op_to_packed;
  // the non-canonical flag does not change the value
  /* verilator lint_off UNUSEDSIGNAL */
  dec_t    a;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    a_nan;
  logic    a_special;

  assign op = i_upk.ctl.op;
  assign op_format = op inside {OP_CVT_D64DPD, OP_CVT_D64BID, OP_CVT_D128DPD, OP_CVT_D128BID};
  assign op_from_int = op == OP_CVT_FROM_S64 || op == OP_CVT_FROM_U64;
  assign op_to_int = op == OP_CVT_TO_S64 || op == OP_CVT_TO_U64;
  assign op_from_packed = op == OP_CVT_FROM_PACKED;
  assign op_to_packed = op == OP_CVT_TO_PACKED_LO || op == OP_CVT_TO_PACKED_HI;

  assign a = i_upk.a;
  assign a_nan = a.cls == CLS_QNAN || a.cls == CLS_SNAN;
  assign a_special = a_nan || a.cls == CLS_INF;

  // packed source check
  coef_t                     packed_digits;
  logic  [PACKED_SIGN_W-1:0] packed_sign;
  logic  [       DIGITS-1:0] digit_bad;
  logic                      packed_bad;
  logic                      packed_zero;
  logic  [PACKED_HIGH_W-1:0] packed_top;

  assign packed_top = i_upk.raw_b[PACKED_HIGH_W-1:0];
  assign packed_digits = {packed_top, i_upk.raw_a[DATA_W-1:PACKED_SIGN_W]};
  assign packed_sign = i_upk.raw_a[PACKED_SIGN_W-1:0];

  for (genvar i = 0; i < DIGITS; i++) begin : g_digit
    assign digit_bad[i] = packed_digits[4*i+:4] > 4'd9;
  end

  assign packed_bad  = |digit_bad || packed_sign < 4'ha || |i_upk.raw_b[DATA_W-1:PACKED_HIGH_W];
  assign packed_zero = packed_digits == '0;

  // rounding record
  rnd_t record;

  always_comb begin
    record = rounding_record(i_upk.ctl, op_kind(op));
    record.illegal = i_upk.ctl.illegal;
    record.cls = a.cls;
    record.sign = a.sign;
    record.coef = RCOEF_W'(a.coef);
    record.exp = a.exp;
    record.pref_exp = a.exp;

    if (op_format) begin
      record.flags[FLAG_INVALID] = a.cls == CLS_SNAN;
    end else if (op_from_int) begin
      record.pref_exp = '0;
    end else if (op_to_int) begin
      record.fixed_exp = 1'b1;
      record.pref_exp = '0;
      record.int_unsigned = op == OP_CVT_TO_U64;
    end else if (op_from_packed) begin
      record.exp = '0;
      record.pref_exp = '0;
      record.data_exc = packed_bad;
      record.sign = packed_sign == 4'hb || packed_sign == 4'hd;
      if (packed_bad || packed_zero) begin
        record.cls  = CLS_ZERO;
        record.coef = '0;
      end else begin
        record.cls  = CLS_FINITE;
        record.coef = RCOEF_W'(packed_digits);
      end
    end else if (op_to_packed) begin
      // a NaN or infinity becomes a positive packed zero with invalid
      record.fixed_exp = 1'b1;
      record.exp = '0;
      record.pref_exp = '0;
      record.packed_high = op == OP_CVT_TO_PACKED_HI;
      if (a_special) begin
        record.flags[FLAG_INVALID] = 1'b1;
        record.cls = CLS_ZERO;
        record.sign = 1'b0;
        record.coef = '0;
      end
    end
  end

  // delay to the booked entry
  logic [STAGES-1:0] valid_r;
  rnd_t              stage_r [STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r[0] <= i_valid && !flushed(i_flush_valid, i_flush_tag, i_upk.ctl.tag);
      for (int s = 1; s < STAGES; s++) begin
        valid_r[s] <= valid_r[s-1] && !flushed(i_flush_valid, i_flush_tag, stage_r[s-1].tag);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) stage_r[0] <= record;
    for (int s = 1; s < STAGES; s++) begin
      if (valid_r[s-1]) stage_r[s] <= stage_r[s-1];
    end
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_rnd   = stage_r[STAGES-1];

`ifndef SYNTHESIS
  a_conversions_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> !i_upk.ctl.illegal && op_pipe(
      op
  ) == PIPE_CVT);

  // to-integer in decimal128 class
  a_to_int_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && op_to_int |-> i_upk.ctl.d128);

  a_format_sides :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && op_format |->
      i_upk.ctl.d128 == op[FMT_D128_BIT] && i_upk.ctl.bid == op[FMT_BID_BIT]);

  a_from_int_exponent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && op_from_int |-> a.exp == '0 && !a_special);

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !flushed(
      i_flush_valid, i_flush_tag, i_upk.ctl.tag
  ) ##1 !flushed(
      i_flush_valid, i_flush_tag, stage_r[0].tag
  ) ##1 !flushed(
      i_flush_valid, i_flush_tag, stage_r[1].tag
  ) |=> o_valid && o_rnd.tag == $past(
      i_upk.ctl.tag, STAGES
  ));

  a_reset_idle :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_valid);

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));
`endif

endmodule
