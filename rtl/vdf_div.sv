module vdf_div
  import vdf_pkg::*;
  import vdf_div_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush_valid,
    input tag_t i_flush_tag,

    input  logic i_valid,
    // source c and the raw images are not used in this pipe
    /* verilator lint_off UNUSEDSIGNAL */
    input  upk_t i_upk,
    /* verilator lint_on UNUSEDSIGNAL */
    // late result
    output logic o_req,
    output logic o_req_d128,
    input  logic i_grant,

    output logic o_valid,
    output rnd_t o_rnd
);

  localparam int ROOT_MIN = 10;
  localparam int ROOT_MAX = 99;
  localparam int ROOT_W = 7;
  localparam int ROOT_TOP_W = 14;
  localparam int ROOT_REST_W = 8;

  // four-digit integer square root
  function automatic logic [ROOT_W-1:0] small_root(logic [ROOT_TOP_W-1:0] value);
    logic [ROOT_W-1:0] root;
    root = ROOT_W'(ROOT_MIN);
    for (int k = ROOT_MIN + 1; k <= ROOT_MAX; k++) begin
      if (value >= ROOT_TOP_W'(k * k)) root = ROOT_W'(k);
    end
    return root;
  endfunction

  function automatic logic [11:0] small_bcd(logic [ROOT_REST_W-1:0] value);
    logic [11:0] digits;
    digits = '0;
    for (int i = ROOT_REST_W - 1; i >= 0; i--) begin
      for (int d = 0; d < 3; d++) begin
        if (digits[4*d+:4] >= 4'd5) digits[4*d+:4] = digits[4*d+:4] + 4'd3;
      end
      digits = {digits[10:0], value[i]};
    end
    return digits;
  endfunction

  function automatic frame_t shift_down(frame_t value, int digits);
    return value >> (4 * digits);
  endfunction

  // twice the partial root
  function automatic work_t root_base(frame_t root);
    // the lowest Q digit is never written by a square root
    /* verilator lint_off UNUSEDSIGNAL */
    work_t twice;
    /* verilator lint_on UNUSEDSIGNAL */
    twice = double_digits(root);
    return {4'h0, twice[WORK_W-1:4]};
  endfunction

  logic       flush_hit;
  div_state_e state_r;
  div_state_e state_nxt;
  logic       req_r;
  // the hold, source format and immediate fields are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  ctl_t       ctl_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       op_sqrt_r;
  logic       op_rem_r;
  logic       start;

  assign flush_hit = state_r != ST_IDLE && flushed(i_flush_valid, i_flush_tag, ctl_r.tag);
  assign start = state_r == ST_IDLE && i_valid && !flushed(
      i_flush_valid, i_flush_tag, i_upk.ctl.tag
  );

  // operation decode
  opcode_e op;
  logic    op_sqrt;
  logic    op_rem;
  // the non-canonical flag does not change the value
  /* verilator lint_off UNUSEDSIGNAL */
  dec_t    a;
  dec_t    b;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    a_snan;
  logic    a_nan;
  logic    a_inf;
  logic    a_zero;
  logic    b_snan;
  logic    b_nan;
  logic    b_inf;
  logic    b_zero;
  logic    any_nan;
  logic    any_snan;
  logic    nan_from_b;
  exp_t    exp_min;

  assign op = i_upk.ctl.op;
  assign op_sqrt = op == OP_SQRT;
  assign op_rem = op == OP_REM;
  assign a = i_upk.a;
  assign b = i_upk.b;
  assign a_snan = a.cls == CLS_SNAN;
  assign a_nan = a_snan || a.cls == CLS_QNAN;
  assign a_inf = a.cls == CLS_INF;
  assign a_zero = a.cls == CLS_ZERO;
  assign b_snan = !op_sqrt && b.cls == CLS_SNAN;
  assign b_nan = !op_sqrt && (b_snan || b.cls == CLS_QNAN);
  assign b_inf = b.cls == CLS_INF;
  assign b_zero = b.cls == CLS_ZERO;
  assign any_nan = a_nan || b_nan;
  assign any_snan = a_snan || b_snan;
  assign nan_from_b = !a_snan && (b_snan || !a_nan);
  assign exp_min = $signed(a.exp) < $signed(b.exp) ? a.exp : b.exp;

  // results from the classes alone
  logic   known;
  logic   invalid;
  cls_e   known_cls;
  logic   known_sign;
  coef_t  known_coef;
  exp_t   known_exp;
  flags_t known_flags;
  logic   result_sign;
  exp_t   result_pref;

  always_comb begin
    known = 1'b1;
    invalid = 1'b0;
    known_cls = CLS_ZERO;
    known_sign = a.sign;
    known_coef = '0;
    known_exp = a.exp;
    known_flags = '0;
    result_sign = a.sign ^ b.sign;
    result_pref = a.exp - b.exp;
    if (op_sqrt) begin
      result_sign = 1'b0;
      result_pref = a.exp >>> 1;
    end else if (op_rem) begin
      result_sign = a.sign;
      result_pref = exp_min;
    end

    if (any_nan) begin
      known_cls = nan_from_b ? b.cls : a.cls;
      known_sign = nan_from_b ? b.sign : a.sign;
      known_coef = nan_from_b ? b.coef : a.coef;
      known_flags[FLAG_INVALID] = any_snan;
    end else if (op_sqrt) begin
      if (a_inf) begin
        invalid   = a.sign;
        known_cls = CLS_INF;
      end else if (a_zero) begin
        known_exp = result_pref;
      end else begin
        invalid = a.sign;
        known   = a.sign;
      end
    end else if (op_rem) begin
      if (a_inf || b_zero) begin
        invalid = 1'b1;
      end else if (b_inf) begin
        known_cls  = a.cls;
        known_coef = a.coef;
      end else if (a_zero) begin
        known_exp = result_pref;
      end else begin
        known = 1'b0;
      end
    end else begin
      known_sign = result_sign;
      if (a_inf) begin
        invalid   = b_inf;
        known_cls = CLS_INF;
      end else if (b_inf) begin
        known_exp = i_upk.ctl.d128 ? exp_t'(QMIN_D128) : exp_t'(QMIN_D64);
      end else if (b_zero) begin
        invalid = a_zero;
        known_cls = CLS_INF;
        known_flags[FLAG_DIVZERO] = !a_zero;
      end else if (a_zero) begin
        known_exp = result_pref;
      end else begin
        known = 1'b0;
      end
    end

    if (invalid) begin
      known_cls = CLS_QNAN;
      known_sign = 1'b0;
      known_coef = '0;
      known_flags[FLAG_INVALID] = 1'b1;
    end
  end

  // operand registers
  exp_t            a_exp_r;
  logic [LZ_W-1:0] a_lz_r;
  exp_t            b_exp_r;
  logic [LZ_W-1:0] b_lz_r;

  always_ff @(posedge i_clk) begin
    if (start) begin
      ctl_r <= i_upk.ctl;
      op_sqrt_r <= op_sqrt;
      op_rem_r <= op_rem;
      a_exp_r <= a.exp;
      a_lz_r <= lead_zeros(a.coef);
      b_exp_r <= b.exp;
      b_lz_r <= lead_zeros(b.coef);
    end
  end

  // iteration state
  frame_t                       residual_r;
  work_t                        base_r;
  frame_t                       quotient_minus_r;
  pointer_t                     pointer_r;
  thresholds_t                  thresholds_r;
  step_count_t                  count_r;
  logic        [    ROOT_W-1:0] root_r;
  logic        [ROOT_TOP_W-1:0] root_top_r;
  logic                         last_odd_r;
  logic        [           6:0] twice_top_r;
  logic                         rem_negative_r;
  logic                         rem_odd_r;

  // result fields
  cls_e                         res_cls_r;
  logic                         res_sign_r;
  rcoef_t                       res_coef_r;
  logic                         res_sticky_r;
  exp_t                         res_exp_r;
  exp_t                         res_pref_r;
  flags_t                       res_flags_r;

  // The divisor is normalized on arrival and the dividend in the next cycle, so that the two
  // share one shifter.
  coef_t                        shift_in;
  logic        [      LZ_W-1:0] shift_digits;
  coef_t                        shift_out;
  coef_t                        a_coef;

  assign shift_in = state_r == ST_IDLE ? b.coef : a_coef;
  assign shift_digits = state_r == ST_IDLE ? lead_zeros(b.coef) : a_lz_r;
  assign shift_out = shift_in << (4 * shift_digits);

  // operand normalization
  wide_exp_t   x_lead_exp;
  wide_exp_t   d_lead_exp;
  wide_exp_t   lead_diff;
  logic        root_odd;
  logic        rem_small;
  step_count_t norm_count;
  exp_t        norm_exp;
  frame_t      norm_frame;

  assign a_coef = residual_r[COEF_W-1:0];
  assign x_lead_exp = WIDE_EXP_W'(a_exp_r) + WIDE_EXP_W'(DIGITS - 1) - WIDE_EXP_W'(a_lz_r);
  assign d_lead_exp = WIDE_EXP_W'(b_exp_r) + WIDE_EXP_W'(DIGITS - 1) - WIDE_EXP_W'(b_lz_r);
  assign lead_diff = x_lead_exp - d_lead_exp;
  assign root_odd = x_lead_exp[0];
  assign rem_small = op_rem_r && lead_diff < wide_exp_t'(-1);

  always_comb begin
    if (op_sqrt_r) begin
      norm_count = ctl_r.d128 ? step_count_t'(ROOT_STEPS_D128) : step_count_t'(ROOT_STEPS_D64);
      norm_exp   = exp_t'(x_lead_exp >>> 1) - (ctl_r.d128 ? exp_t'(DIGITS) : exp_t'(DIGITS_D64));
      norm_frame = root_odd ? {shift_out, 8'h00} : {4'h0, shift_out, 4'h0};
    end else if (op_rem_r) begin
      norm_count = step_count_t'(lead_diff + wide_exp_t'(1));
      norm_exp = exp_t'(d_lead_exp) - exp_t'(UNIT_INDEX) +
          (ctl_r.d128 ? '0 : exp_t'(REM_SHIFT_D64));
      norm_frame = {8'h00, shift_out};
    end else begin
      norm_count = ctl_r.d128 ? step_count_t'(DIV_DIGITS_D128) : step_count_t'(DIV_DIGITS_D64);
      norm_exp = exp_t'(lead_diff) -
          (ctl_r.d128 ? exp_t'(DIV_DIGITS_D128 - 1) : exp_t'(DIV_DIGITS_D64 - 1));
      norm_frame = {8'h00, shift_out};
    end
  end

  // selection constants and root start
  estimate_t                   divisor_top;
  logic      [ ROOT_TOP_W-1:0] root_top;
  logic      [ROOT_REST_W-1:0] root_rest;
  logic      [     ROOT_W-1:0] root_minus;
  logic      [           11:0] root_rest_digits;
  logic      [            7:0] root_digits;
  logic      [            7:0] root_minus_digits;
  frame_t                      root_residual;

  assign divisor_top = estimate_t'(base_r[4*(UNIT_INDEX)+:4]) * estimate_t'(100) +
      estimate_t'(base_r[4*(UNIT_INDEX-1)+:4]) * estimate_t'(10) +
      estimate_t'(base_r[4*(UNIT_INDEX-2)+:4]);
  assign root_top = ROOT_TOP_W'(residual_r[4*(FRAME_DIGITS-1)+:4]) * ROOT_TOP_W'(1000) +
      ROOT_TOP_W'(residual_r[4*(FRAME_DIGITS-2)+:4]) * ROOT_TOP_W'(100) +
      ROOT_TOP_W'(residual_r[4*(FRAME_DIGITS-3)+:4]) * ROOT_TOP_W'(10) +
      ROOT_TOP_W'(residual_r[4*(FRAME_DIGITS-4)+:4]);
  assign root_rest = ROOT_REST_W'(root_top_r - ROOT_TOP_W'(root_r) * ROOT_TOP_W'(root_r));
  assign root_minus = root_r - 1'b1;
  assign root_rest_digits = small_bcd(root_rest);
  assign root_digits = small_bcd(ROOT_REST_W'(root_r)) [7:0];
  assign root_minus_digits = small_bcd(ROOT_REST_W'(root_minus)) [7:0];
  assign root_residual = {root_rest_digits, residual_r[4*(FRAME_DIGITS-4)-1:0], 4'h0};

  // setup and root recoding
  frame_t      start_residual;
  thresholds_t start_thresholds;

  assign start_residual = to_signed_digits(state_r == ST_ROOT ? root_residual : residual_r);
  assign start_thresholds = make_thresholds(
      state_r == ST_ROOT ? estimate_t'(root_r) * estimate_t'(20) : divisor_top
  );

  // digit selection
  digit_t magnitude;
  logic   negative;
  steer_t steer;
  logic   final_negative;

  vdf_div_select u_select (
      .i_residual_top  (residual_r[FRAME_W-1-:ESTIMATE_DIGITS*4]),
      .i_thresholds    (thresholds_r),
      .i_final         (state_r == ST_FINAL),
      .i_final_negative(final_negative),
      .o_magnitude     (magnitude),
      .o_negative      (negative),
      .o_steer         (steer)
  );

  // residual step
  logic   [WORK_DIGITS-1:0] base_pointer;
  frame_t                   residual_nxt;
  digit_t                   step_top;
  logic   [ TRANSFER_W-1:0] step_carry;

  assign base_pointer = op_sqrt_r ? WORK_DIGITS'(pointer_r >> 1) : '0;

  vdf_div_step u_step (
      .i_residual(residual_r),
      .i_base    (base_r),
      .i_pointer (base_pointer),
      .i_steer   (steer),
      .o_residual(residual_nxt),
      .o_top     (step_top),
      .o_carry   (step_carry)
  );

  // residual sign and remainder rounding
  logic   final_zero;
  logic   rem_up;
  frame_t final_remainder;

  vdf_div_final u_final (
      .i_residual   (residual_r),
      .i_divisor    (base_r[FRAME_W-1:0]),
      .i_twice      (quotient_minus_r),
      .i_twice_top  (twice_top_r[6:3]),
      .i_twice_carry(twice_top_r[2:0]),
      .i_negative   (rem_negative_r),
      .i_odd        (rem_odd_r),
      .o_negative   (final_negative),
      .o_zero       (final_zero),
      .o_round_up   (rem_up),
      .o_remainder  (final_remainder)
  );

  // on-the-fly conversion
  frame_t quotient_nxt;
  frame_t quotient_minus_nxt;

  always_comb begin
    for (int i = 0; i < FRAME_DIGITS; i++) begin
      if (pointer_r[i]) begin
        quotient_nxt[4*i+:4] = negative ? 4'd10 - magnitude : magnitude;
        quotient_minus_nxt[4*i+:4] = (negative || magnitude == '0) ? 4'd9 - magnitude :
            magnitude - 4'd1;
      end else begin
        quotient_nxt[4*i+:4] = negative ? quotient_minus_r[4*i+:4] : res_coef_r[4*i+:4];
        quotient_minus_nxt[4*i+:4] = (negative || magnitude == '0) ?
            quotient_minus_r[4*i+:4] : res_coef_r[4*i+:4];
      end
    end
  end

  // next root estimate 2*S
  estimate_t root_divisor_top;

  assign root_divisor_top = (estimate_t'(quotient_nxt[4*(FRAME_DIGITS-1)+:4]) * estimate_t'(100) +
      estimate_t'(quotient_nxt[4*(FRAME_DIGITS-2)+:4]) * estimate_t'(10) +
      estimate_t'(quotient_nxt[4*(FRAME_DIGITS-3)+:4])) * estimate_t'(2) +
      estimate_t'(quotient_nxt[4*(FRAME_DIGITS-4)+:4] >= 4'd5);

  frame_t final_quotient;

  assign final_quotient = final_negative ? quotient_minus_r : res_coef_r;

  // state sequencing
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: if (start) state_nxt = known ? ST_REQ : ST_NORM;
      ST_NORM: state_nxt = rem_small ? ST_REQ : ST_SETUP;
      ST_SETUP:
      if (op_sqrt_r) state_nxt = ST_ROOT;
      else if (count_r == '0) state_nxt = ST_FINAL;
      else state_nxt = ST_ITER;
      ST_ROOT: state_nxt = ST_ITER;
      ST_ITER: if (count_r == step_count_t'(1)) state_nxt = ST_FINAL;
      ST_FINAL: state_nxt = op_rem_r ? ST_REM_ROUND : ST_REQ;
      ST_REM_ROUND: state_nxt = ST_REQ;
      ST_REQ: if (i_grant) state_nxt = ST_IDLE;
      default: state_nxt = ST_IDLE;
    endcase
    if (flush_hit) state_nxt = ST_IDLE;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      req_r   <= 1'b0;
    end else begin
      state_r <= state_nxt;
      req_r   <= state_nxt == ST_REQ;
    end
  end

  // The iteration result enters the residual register through the last mux level, ahead of the
  // loads of the earlier states, because it arrives at the end of the cycle.
  frame_t residual_load;

  always_comb begin
    case (state_r)
      ST_IDLE:  residual_load = FRAME_W'(a.coef);
      ST_NORM:  residual_load = norm_frame;
      // radicand loaded in root state
      ST_SETUP: residual_load = op_sqrt_r ? residual_r : start_residual;
      ST_ROOT:  residual_load = start_residual;
      default:  residual_load = residual_r;
    endcase
  end

  always_ff @(posedge i_clk) begin
    residual_r <= state_r == ST_ITER ? residual_nxt : residual_load;
  end

  // the square-root constants enter last for the same reason
  always_ff @(posedge i_clk) begin
    if (state_r == ST_ITER && op_sqrt_r) thresholds_r <= make_thresholds(root_divisor_top);
    else if (state_r == ST_SETUP || state_r == ST_ROOT) thresholds_r <= start_thresholds;
  end

  // datapath registers
  always_ff @(posedge i_clk) begin
    case (state_r)
      ST_IDLE: begin
        base_r <= {8'h00, shift_out, 4'h0};
        res_cls_r <= known ? known_cls : CLS_FINITE;
        res_sign_r <= known ? known_sign : result_sign;
        res_coef_r <= RCOEF_W'(known_coef);
        res_sticky_r <= 1'b0;
        res_exp_r <= known_exp;
        res_pref_r <= known ? known_exp : result_pref;
        res_flags_r <= known_flags;
      end
      ST_NORM: begin
        count_r   <= norm_count;
        res_exp_r <= rem_small ? a_exp_r : norm_exp;
        if (rem_small) res_coef_r <= RCOEF_W'(a_coef);
      end
      ST_SETUP: begin
        res_coef_r <= '0;
        quotient_minus_r <= '0;
        pointer_r <= pointer_t'(1) << (FRAME_DIGITS - 1);
        last_odd_r <= 1'b0;
        root_r <= small_root(root_top);
        root_top_r <= root_top;
      end
      ST_ROOT: begin
        res_coef_r <= {root_digits, {(FRAME_W - 8) {1'b0}}};
        quotient_minus_r <= {root_minus_digits, {(FRAME_W - 8) {1'b0}}};
        pointer_r <= pointer_t'(1) << (FRAME_DIGITS - 3);
        base_r <= root_base({root_digits, {(FRAME_W - 8) {1'b0}}});
      end
      ST_ITER: begin
        res_coef_r <= quotient_nxt;
        quotient_minus_r <= quotient_minus_nxt;
        pointer_r <= pointer_r >> 1;
        if (op_sqrt_r) base_r <= root_base(quotient_nxt);
        last_odd_r <= magnitude[0];
        count_r <= count_r - 1'b1;
      end
      ST_FINAL: begin
        res_sticky_r <= !final_zero;
        if (op_sqrt_r) begin
          res_coef_r <= shift_down(final_quotient, ctl_r.d128 ? 1 : FRAME_DIGITS - DIGITS_D64 - 1);
        end else begin
          res_coef_r <= shift_down(final_quotient, ctl_r.d128 ? 0 : REM_SHIFT_D64);
        end
        quotient_minus_r <= residual_nxt;
        twice_top_r <= {step_top, step_carry};
        rem_negative_r <= final_negative;
        rem_odd_r <= last_odd_r ^ final_negative;
      end
      ST_REM_ROUND: begin
        res_sticky_r <= 1'b0;
        res_coef_r <= shift_down(final_remainder, ctl_r.d128 ? 0 : REM_SHIFT_D64);
        res_sign_r <= res_sign_r ^ rem_up;
        res_cls_r <= (rem_up || !final_zero) ? CLS_FINITE : CLS_ZERO;
      end
      default: ;
    endcase
  end

  // The record is read straight from the result registers, which hold until the end of the
  // cycle after the grant, so it needs no output register of its own.
  rnd_t record;
  logic out_valid_r;

  always_comb begin
    record = rounding_record(ctl_r, op_kind(ctl_r.op));
    record.sign = res_sign_r;
    record.cls = res_cls_r;
    record.coef = res_coef_r;
    record.sticky = res_sticky_r;
    record.exp = res_exp_r;
    record.pref_exp = res_pref_r;
    record.flags = res_flags_r;
  end

  assign o_req = req_r && !flushed(i_flush_valid, i_flush_tag, ctl_r.tag);
  assign o_req_d128 = ctl_r.d128;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_valid_r <= 1'b0;
    else out_valid_r <= o_req && i_grant;
  end

  assign o_valid = out_valid_r;
  assign o_rnd   = record;

`ifndef SYNTHESIS
  logic in_div_pipe;

  assign in_div_pipe = op_pipe(i_upk.ctl.op) == PIPE_DIV && !i_upk.ctl.illegal;

  a_div_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> in_div_pipe);

  // one operation at a time
  a_div_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> state_r == ST_IDLE);

  a_div_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> o_req);

  a_div_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req && !i_grant |=> req_r);

  a_div_req_reg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_r |-> state_r == ST_REQ);

  // residual stays inside the frame
  a_div_residual :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_ITER |-> step_top == '0 && step_carry == '0);

  a_div_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_ITER |-> count_r != '0);

  a_div_no_output_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> state_r == ST_IDLE);

  a_div_record_digits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req && !ctl_r.d128 && res_cls_r == CLS_FINITE |->
    res_coef_r[RCOEF_W-1:4*DIV_DIGITS_D64] == '0);

  a_div_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_req));
`endif

endmodule
