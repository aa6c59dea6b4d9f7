module vdf_elem_final
  import vdf_pkg::*;
  import vdf_elem_pkg::*;
#(
    parameter int INDEX_W  = 7,
    parameter int B_DIGITS = ELEM_R_A_FRAC + 5
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                       i_decode,
    input logic                       i_computed,
    input logic                       i_from_acc,
    input logic                       i_snap,
    // only the fields copied into the record are used
    /* verilator lint_off UNUSEDSIGNAL */
    input ctl_t                       i_ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    input rnd_t                       i_special,
    input elem_r_e_t                  i_e,
    input exp_t                       i_scale,
    input logic      [4*B_DIGITS-1:0] i_magnitude,
    input logic                       i_negative,
    input logic      [   INDEX_W-1:0] i_sigma,

    output rnd_t o_record
);

  localparam int B_BITS = 4 * B_DIGITS;
  localparam int LEAD_W = 6;
  localparam int EMIN_D64 = QMIN_D64 + DIGITS_D64 - 1;
  localparam int EMIN_D128 = QMIN_D128 + DIGITS - 1;
  localparam int WINDOW_DIGITS = RND_DIGITS + ELEM_R_SNAP_DIGITS - 2;

  int precision;

  assign precision = i_ctl.d128 ? DIGITS : DIGITS_D64;

  // In the directed modes a value within half a unit of digit p+4 of a p-digit number is handed
  // over as that number with sticky clear and inexact raised, which keeps the result faithful.
  // Rounding to nearest takes the plain p+2 digits, since the bias would move near-midpoint
  // values across.
  logic [B_BITS-1:0] final_value;
  int final_lead;
  logic [B_BITS-1:0] final_bias;
  logic [B_BITS-1:0] biased;
  logic [B_BITS-1:0] biased_r;
  logic [LEAD_W-1:0] lead_r;
  exp_t base_r;
  logic computed_r;
  logic from_acc_r;
  // the biased value never carries out of the frame
  /* verilator lint_off UNUSEDSIGNAL */
  logic bias_carry;
  logic bias_nine;
  /* verilator lint_on UNUSEDSIGNAL */

  logic directed;

  assign final_value = from_acc_r ? i_magnitude : B_BITS'(i_e);
  assign directed = i_ctl.rmode == RM_UP || i_ctl.rmode == RM_DOWN || i_ctl.rmode == RM_ZERO;

  always_comb begin
    final_lead = 0;
    for (int i = 0; i < B_DIGITS; i++) if (final_value[4*i+:4] != 4'd0) final_lead = i;
    final_bias = '0;
    for (int i = 0; i < B_DIGITS; i++) begin
      if (directed && i == final_lead - precision - ELEM_R_SNAP_DIGITS) final_bias[4*i+:4] = 4'd5;
    end
  end

  vdf_bcd_add #(
      .NUM_DIGITS(B_DIGITS)
  ) u_bias (
      .i_x       (final_value),
      .i_y       (final_bias),
      .i_carry   (1'b0),
      .o_sum     (biased),
      .o_carry   (bias_carry),
      .o_all_nine(bias_nine)
  );

  always_ff @(posedge i_clk) begin
    if (i_decode) begin
      computed_r <= i_computed;
      from_acc_r <= i_from_acc;
    end
    if (i_snap) begin
      biased_r <= biased;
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

  // The value is shifted once so that the snap window (digits p+1 to p+4) lies at the bottom,
  // and the kept digits sit above it.
  logic [4*WINDOW_DIGITS-1:0] window;

  always_comb begin
    lead = int'(lead_r);
    if (int'(lead_r) < B_DIGITS - 1 && biased_r[4*(int'(lead_r)+1)+:4] != 4'd0) lead = lead + 1;
    window = (4 * WINDOW_DIGITS)'(biased_r >> (4 * (lead - precision - ELEM_R_SNAP_DIGITS + 1)));
    snap   = directed && window[4*ELEM_R_SNAP_DIGITS-1:0] == '0;
    kept   = rcoef_t'(window >> (4 * (ELEM_R_SNAP_DIGITS - 2)));
    for (int i = 0; i < RND_DIGITS; i++) begin
      if (i >= precision + 2 || (snap && i < 2)) kept[4*i+:4] = 4'd0;
    end
  end

  always_comb begin
    record = i_special;
    if (computed_r) begin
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
    record.tag = i_ctl.tag;
    record.cb_idx = i_ctl.cb_idx;
    record.dst_en = i_ctl.dst_en;
    record.dst = i_ctl.dst;
    record.d128 = i_ctl.d128;
    record.bid = i_ctl.bid;
    record.rmode = i_ctl.rmode;
    record.kind = KIND_DEC;
  end

  assign o_record = record;

`ifndef SYNTHESIS
  // the bias and the snap window stay inside the value
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_snap |-> final_lead >= precision + ELEM_R_SNAP_DIGITS);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snap |-> !bias_carry);
`endif

endmodule
