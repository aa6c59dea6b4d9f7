module vdf_elem_final
  import vdf_pkg::*;
  import vdf_elem_pkg::*;
  import vdf_elem_types_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic          i_decode,
    input logic          i_from_acc,
    input logic          i_snap,
    // only the format and rounding direction are used
    /* verilator lint_off UNUSEDSIGNAL */
    input ctl_t          i_ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    input elem_r_e_t     i_e,
    input exp_t          i_scale,
    input elem_acc_t     i_magnitude,
    input logic          i_negative,
    input elem_r_index_t i_sigma,

    output rnd_t o_record
);

  localparam int LEAD_W = 6;
  localparam int EMIN_D64 = QMIN_D64 + DIGITS_D64 - 1;
  localparam int EMIN_D128 = QMIN_D128 + DIGITS - 1;
  localparam int WINDOW_DIGITS = RND_DIGITS + ELEM_R_SNAP_DIGITS - 2;
  localparam int HELD_DIGITS = WINDOW_DIGITS + 2;

  int precision;

  assign precision = i_ctl.d128 ? DIGITS : DIGITS_D64;

  // only the directed modes snap, because the bias would move near-midpoint values across when
  // rounding to nearest
  elem_acc_t final_value;
  int final_lead;
  logic [4*HELD_DIGITS-1:0] held_r;
  logic [LEAD_W-1:0] lead_r;
  exp_t base_r;
  logic from_acc_r;
  logic directed;

  assign final_value = from_acc_r ? i_magnitude : elem_acc_t'(i_e);
  assign directed = i_ctl.rmode == RM_UP || i_ctl.rmode == RM_DOWN || i_ctl.rmode == RM_ZERO;

  always_comb begin
    final_lead = 0;
    for (int i = 0; i < ELEM_B_DIGITS; i++) if (final_value[4*i+:4] != 4'd0) final_lead = i;
  end

  // cut at the bias digit
  always_ff @(posedge i_clk) begin
    if (i_decode) from_acc_r <= i_from_acc;
    if (i_snap) begin
      held_r <= (4 * HELD_DIGITS)'(final_value >> (4 * (final_lead - precision - ELEM_R_SNAP_DIGITS)));
      lead_r <= LEAD_W'(final_lead);
      base_r   <= from_acc_r ? -exp_t'(ELEM_R_A_FRAC) - exp_t'(i_sigma) : i_scale - exp_t'(ELEM_R_FRAC);
    end
  end

  // result record
  rnd_t record;
  int lead;
  logic snap;
  rcoef_t kept;
  int emin;

  assign emin = i_ctl.d128 ? EMIN_D128 : EMIN_D64;

  // bias and snap window
  logic [4*(HELD_DIGITS-1)-1:0] biased;
  logic [  4*WINDOW_DIGITS-1:0] window;

  always_comb begin
    logic ripple;
    ripple = directed && held_r[3:0] >= 4'd5;
    for (int i = 0; i < HELD_DIGITS - 1; i++) begin
      if (ripple && held_r[4*(i+1)+:4] == 4'd9) begin
        biased[4*i+:4] = 4'd0;
      end else begin
        biased[4*i+:4] = held_r[4*(i+1)+:4] + 4'(ripple);
        ripple = 1'b0;
      end
    end
    lead   = int'(lead_r);
    window = (4 * WINDOW_DIGITS)'(biased);
    if (biased[4*(precision+ELEM_R_SNAP_DIGITS)+:4] != 4'd0) begin
      lead   = lead + 1;
      window = (4 * WINDOW_DIGITS)'(biased >> 4);
    end
    snap = directed && window[4*ELEM_R_SNAP_DIGITS-1:0] == '0;
    kept = rcoef_t'(window >> (4 * (ELEM_R_SNAP_DIGITS - 2)));
    for (int i = 0; i < RND_DIGITS; i++) begin
      if (i >= precision + 2 || (snap && i < 2)) kept[4*i+:4] = 4'd0;
    end
  end

  // control fields from the parent
  always_comb begin
    record = '0;
    record.cls = CLS_FINITE;
    record.sign = from_acc_r && i_negative;
    if (snap) begin
      record.coef = kept >> 8;
      record.exp = base_r + exp_t'(lead - precision + 1);
      record.flags[FLAG_INEXACT] = 1'b1;
      record.flags[FLAG_UNDERFLOW] = int'(base_r) + lead < emin;
    end else begin
      record.coef = kept;
      record.sticky = 1'b1;
      record.exp = base_r + exp_t'(lead - precision - 1);
    end
    record.pref_exp = record.exp;
  end

  assign o_record = record;

`ifndef SYNTHESIS
  // bias digit inside the value
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_snap |-> final_lead >= precision + ELEM_R_SNAP_DIGITS);
`endif

endmodule
