module vdf_align
  import vdf_pkg::*;
#(
    parameter int SHIFT_W = 6,
    parameter int DIST_W  = 7
) (
    input  logic                   i_d128,
    input  logic                   i_eff_sub,
    input  coef_t                  i_hi_coef,
    input  coef_t                  i_lo_coef,
    input  logic     [   LZ_W-1:0] i_hi_lz,
    input  logic     [ DIST_W-1:0] i_dist,
    output logic     [RCOEF_W-1:0] o_hi_shifted,
    output logic     [RCOEF_W-1:0] o_lo_shifted,
    output logic                   o_sticky,
    output logic     [SHIFT_W-1:0] o_shift_hi,
    output logic     [ DIST_W-1:0] o_shift_lo,
    output logic                   o_hi_zero,
    output residue_t               o_dropped_residue,
    output logic                   o_hi_cut
);

  localparam int PAD_W = RCOEF_W - COEF_W;
  localparam int WINDOW_D64 = DIGITS_D64 + 2;

  // alignment window and shifts
  logic [ SHIFT_W:0] window;
  logic [DIST_W-1:0] max_shift;

  assign o_hi_zero = i_hi_lz == LZ_W'(DIGITS);
  assign window = (i_d128 ? (SHIFT_W + 1)'(RND_DIGITS) : (SHIFT_W + 1)'(WINDOW_D64)) -
      (i_eff_sub ? (SHIFT_W + 1)'(0) : (SHIFT_W + 1)'(1));
  assign max_shift = DIST_W'(window) + DIST_W'(i_hi_lz) - DIST_W'(DIGITS);

  always_comb begin
    if (o_hi_zero) begin
      o_shift_hi = '0;
      o_shift_lo = '0;
    end else if (i_dist > max_shift) begin
      o_shift_hi = SHIFT_W'(max_shift);
      o_shift_lo = i_dist - max_shift;
    end else begin
      o_shift_hi = SHIFT_W'(i_dist);
      o_shift_lo = '0;
    end
  end

  // shifts and sticky
  logic [RCOEF_W-1:0] hi_wide;
  logic [RCOEF_W-1:0] lo_wide;
  logic [RCOEF_W-1:0] dropped_mask;

  assign hi_wide = {{PAD_W{1'b0}}, i_hi_coef};
  assign lo_wide = {{PAD_W{1'b0}}, i_lo_coef};
  assign o_hi_shifted = hi_wide << {o_shift_hi, 2'b00};

  always_comb begin
    if (o_shift_lo >= DIST_W'(RND_DIGITS)) begin
      o_lo_shifted = '0;
      dropped_mask = '1;
    end else begin
      o_lo_shifted = lo_wide >> {o_shift_lo, 2'b00};
      dropped_mask = ~({RCOEF_W{1'b1}} << {o_shift_lo, 2'b00});
    end
  end

  assign o_sticky = |(lo_wide & dropped_mask);

  // residue of the digits folded into sticky
  vdf_residue #(
      .NUM_DIGITS(DIGITS)
  ) u_dropped_residue (
      .i_digits (i_lo_coef & dropped_mask[COEF_W-1:0]),
      .o_residue(o_dropped_residue)
  );

  // hi digits shifted past the window
  logic signed [DIST_W:0] hi_room;
  logic [DIGITS-1:0] hi_beyond;

  assign hi_room = $signed((DIST_W + 1)'(window)) - $signed((DIST_W + 1)'(o_shift_hi));

  for (genvar i = 0; i < DIGITS; i++) begin : g_hi_beyond
    assign hi_beyond[i] = |i_hi_coef[4*i+:4] && $signed((DIST_W + 1)'(i)) >= hi_room;
  end

  assign o_hi_cut = |hi_beyond;

endmodule
