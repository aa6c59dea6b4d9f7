module vdf_round_bin
  import vdf_pkg::*;
  import vdf_round_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_flush_valid,
    input  tag_t                   i_flush_tag,
    input  logic                   i_valid,
    // the decimal and integer fields of the record are not read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  rnd_align_t             i_align,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [BIN_W-1:0] i_bin,
    output logic                   o_valid,
    output res_t                   o_res
);

  localparam int GROUP_W = 8;
  localparam int GROUPS = LEAD_SPAN / GROUP_W;
  localparam int GROUP_SEL_W = $clog2(GROUPS);
  localparam int BIT_SEL_W = $clog2(GROUP_W);
  localparam int ROUND_BIT = LEAD_SPAN - 1 - B64_PREC;
  localparam logic [B64_EXP_W-1:0] EXP_ALL_ONES = '1;
  localparam bexp_t EXP_OVERFLOW = bexp_t'(B64_EMAX + B64_BIAS + 1);
  localparam bexp_t SUB_SHIFT_BASE = bexp_t'(B64_ETINY - 1 + B64_BIAS);
  localparam bexp_t TINY_BASE = bexp_t'(B64_EMIN + B64_BIAS);
  localparam bexp_t SUB_SHIFT_MAX = bexp_t'(LEAD_SPAN - 1);
  localparam bexp_t TINY_LIMIT_MAX = bexp_t'(LEAD_SPAN);

  logic     pending_valid_r;
  rnd_bin_t pending_nxt;
  rnd_bin_t pending_r;
  logic     final_valid_r;
  rnd_bin_t final_r;
  bin_num_t number_r;

  // exponent bounds ahead of the coefficient
  bexp_t    sub_shift;
  bexp_t    tiny_limit;

  assign sub_shift  = SUB_SHIFT_BASE - i_align.bexp;
  assign tiny_limit = TINY_BASE - i_align.bexp;

  always_comb begin
    pending_nxt.tag = i_align.ctl.tag;
    pending_nxt.cb_idx = i_align.ctl.cb_idx;
    pending_nxt.dst_en = i_align.ctl.dst_en;
    pending_nxt.dst = i_align.ctl.dst;
    pending_nxt.flags = i_align.ctl.flags;
    pending_nxt.trap_enables = i_align.ctl.trap_enables;
    pending_nxt.data_exc = i_align.ctl.data_exc;
    pending_nxt.illegal = i_align.ctl.illegal;
    pending_nxt.datapath = check_fails(i_align.ctl.check);
    pending_nxt.rmode = i_align.rmode;
    pending_nxt.sign = i_align.sign;
    pending_nxt.nan = i_align.nan;
    pending_nxt.infinite = i_align.infinite;
    pending_nxt.zero = !i_align.nan && !i_align.infinite && i_align.kept == '0 && !i_align.sticky;
    pending_nxt.sticky = i_align.sticky;
    pending_nxt.bexp = i_align.bexp;
    if (tiny_limit < 0) pending_nxt.tiny_limit = '0;
    else if (tiny_limit > TINY_LIMIT_MAX) pending_nxt.tiny_limit = tiny_limit_t'(TINY_LIMIT_MAX);
    else pending_nxt.tiny_limit = tiny_limit_t'(tiny_limit);
    if (sub_shift < 0) pending_nxt.sub_shift = '0;
    else if (sub_shift > SUB_SHIFT_MAX) pending_nxt.sub_shift = lead_t'(SUB_SHIFT_MAX);
    else pending_nxt.sub_shift = lead_t'(sub_shift);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pending_valid_r <= 1'b0;
    else pending_valid_r <= i_valid && !flushed(i_flush_valid, i_flush_tag, i_align.ctl.tag);
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) pending_r <= pending_nxt;
  end

  // binary coefficient from the shared encoder
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) final_valid_r <= 1'b0;
    else final_valid_r <= pending_valid_r && !flushed(i_flush_valid, i_flush_tag, pending_r.tag);
  end

  always_ff @(posedge i_clk) begin
    if (pending_valid_r) begin
      final_r  <= pending_r;
      number_r <= i_bin[BIN_N_W-1:0];
    end
  end

  // leading one, in groups of eight bits
  logic [LEAD_SPAN-1:0] field;
  logic [GROUPS-1:0] group_any;
  logic [GROUPS-1:0] group_top;
  logic [BIT_SEL_W-1:0] group_lead[GROUPS];
  lead_t lead;

  assign field = LEAD_SPAN'(number_r);

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_any[g]  = |field[GROUP_W*g+:GROUP_W];
      group_lead[g] = '0;
      for (int b = 0; b < GROUP_W; b++) begin
        if (field[GROUP_W*g+b]) group_lead[g] = BIT_SEL_W'(b);
      end
    end
    for (int g = 0; g < GROUPS; g++) group_top[g] = group_any[g] && (group_any >> (g + 1)) == '0;
    lead = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (group_top[g]) lead = lead | {GROUP_SEL_W'(g), group_lead[g]};
    end
  end

  // normal rounding position, 53 bits from the leading one
  logic [LEAD_SPAN-1:0] normalized;
  logic [B64_PREC-1:0] normal_sig;
  logic normal_round;
  logic normal_sticky;

  assign normalized    = field << ~lead;
  assign normal_sig    = normalized[LEAD_SPAN-1-:B64_PREC];
  assign normal_round  = normalized[ROUND_BIT];
  assign normal_sticky = |normalized[ROUND_BIT-1:0];

  // The subnormal position depends on the exponent alone, so this shift runs beside the leading-one
  // search. It can lie above the top of N, which then only feeds the sticky bit.
  logic [B64_PREC:0] shifted;
  logic [LEAD_SPAN-1:0] below_mask;
  logic [B64_PREC-1:0] sub_sig;
  logic sub_round;
  logic sub_sticky;

  assign shifted = (B64_PREC + 1)'(field >> final_r.sub_shift);

  always_comb begin
    for (int i = 0; i < LEAD_SPAN; i++) below_mask[i] = lead_t'(i) < final_r.sub_shift;
  end

  assign sub_sig    = shifted[B64_PREC:1];
  assign sub_round  = shifted[0];
  assign sub_sticky = |(field & below_mask);

  // tininess before rounding
  logic tiny;
  logic [B64_PREC-1:0] sig;
  logic round_bit;
  logic sticky;
  logic dropped;

  assign tiny      = TINY_LIMIT_W'(lead) < final_r.tiny_limit;
  assign sig       = tiny ? sub_sig : normal_sig;
  assign round_bit = tiny ? sub_round : normal_round;
  assign sticky    = (tiny ? sub_sticky : normal_sticky) || final_r.sticky;
  assign dropped   = round_bit || sticky;

  // rounding
  logic round_up;
  logic to_inf;
  logic [B64_PREC:0] rounded;

  always_comb begin
    case (final_r.rmode)
      RM_TIES_AWAY: round_up = round_bit;
      RM_UP: round_up = !final_r.sign && dropped;
      RM_DOWN: round_up = final_r.sign && dropped;
      RM_ZERO: round_up = 1'b0;
      default: round_up = round_bit && (sticky || sig[0]);
    endcase
  end

  always_comb begin
    case (final_r.rmode)
      RM_UP:   to_inf = !final_r.sign;
      RM_DOWN: to_inf = final_r.sign;
      RM_ZERO: to_inf = 1'b0;
      default: to_inf = 1'b1;
    endcase
  end

  assign rounded = {1'b0, sig} + (B64_PREC + 1)'(round_up);

  // exponent field and overflow
  bexp_t biased;
  bexp_t biased_carry;
  logic carry;
  logic [B64_EXP_W-1:0] exp_field;
  logic overflow;

  assign biased = final_r.bexp + bexp_t'(lead);
  assign biased_carry = biased + bexp_t'(1);
  assign carry = rounded[B64_PREC];

  always_comb begin
    if (tiny) exp_field = B64_EXP_W'(rounded[B64_FRAC_W]);
    else if (carry) exp_field = biased_carry[B64_EXP_W-1:0];
    else exp_field = biased[B64_EXP_W-1:0];
  end

  assign overflow = !tiny && (carry ? biased_carry >= EXP_OVERFLOW : biased >= EXP_OVERFLOW);

  // flags and trap
  logic finite;
  flags_t raised;
  flags_t flags_out;
  logic [CAUSE_W-1:0] cause;

  assign finite = !final_r.nan && !final_r.infinite && !final_r.zero;

  always_comb begin
    raised = '0;
    raised[FLAG_OVERFLOW] = finite && overflow;
    raised[FLAG_UNDERFLOW] = finite && tiny && dropped;
    raised[FLAG_INEXACT] = finite && (overflow || dropped);
  end

  assign flags_out = final_r.flags | raised;
  assign cause = trap_cause(
      final_r.datapath,
      final_r.illegal,
      final_r.data_exc,
      flags_out,
      final_r.trap_enables,
      finite && tiny
  );

  // binary64 image
  logic [B64_W-1:0] image;

  always_comb begin
    if (final_r.nan) begin
      image = {final_r.sign, EXP_ALL_ONES, 1'b1, number_r[B64_QUIET_BIT-1:0]};
    end else if (final_r.infinite || (finite && overflow && to_inf)) begin
      image = {final_r.sign, EXP_ALL_ONES, {B64_FRAC_W{1'b0}}};
    end else if (finite && overflow) begin
      image = {final_r.sign, EXP_ALL_ONES - 1'b1, {B64_FRAC_W{1'b1}}};
    end else if (final_r.zero) begin
      image = {final_r.sign, {(B64_W - 1) {1'b0}}};
    end else begin
      image = {final_r.sign, exp_field, rounded[B64_FRAC_W-1:0]};
    end
  end

  assign o_valid      = final_valid_r;
  assign o_res.tag    = final_r.tag;
  assign o_res.cb_idx = final_r.cb_idx;
  assign o_res.kind   = KIND_INT;
  assign o_res.dst_en = final_r.dst_en;
  assign o_res.dst    = final_r.dst;
  assign o_res.data   = DATA_W'(image);
  assign o_res.flags  = flags_out;
  assign o_res.trap   = cause != CAUSE_NONE;
  assign o_res.cause  = cause;

`ifndef SYNTHESIS
  // N is below 2^110, and a NaN payload fits its 51 bits
  a_number_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pending_valid_r |-> i_bin[BIN_W-1:BIN_N_W] == '0);

  a_payload_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    final_valid_r && final_r.nan |-> number_r[BIN_N_W-1:B64_QUIET_BIT] == '0);

  // the normal rounding position lies inside N
  a_normal_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    final_valid_r && finite |-> lead >= lead_t'(B64_PREC));

  a_subnormal_below_binade :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    final_valid_r && finite && tiny |-> !sub_sig[B64_FRAC_W]);

  a_datapath_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    final_valid_r |-> (cause == CAUSE_DATAPATH) == final_r.datapath);
`endif

endmodule
