module vdf_align
  import vdf_pkg::*;
#(
    parameter int SHIFT_W = 6,
    parameter int DIST_W  = 7
) (
    input  logic                i_d128,
    input  logic                i_eff_sub,
    input  coef_t               i_hi_coef,
    input  coef_t               i_lo_coef,
    input  logic  [   LZ_W-1:0] i_hi_lz,
    input  logic  [ DIST_W-1:0] i_dist,
    output logic  [RCOEF_W-1:0] o_hi_shifted,
    output logic  [RCOEF_W-1:0] o_lo_shifted,
    output logic                o_sticky,
    output logic  [SHIFT_W-1:0] o_shift_hi,
    output logic                o_hi_zero
);

  localparam int PAD_W = RCOEF_W - COEF_W;
  localparam int WINDOW_D64 = DIGITS_D64 + 2;

  // alignment window and shifts
  logic [ SHIFT_W:0] window;
  logic [DIST_W-1:0] max_shift;
  logic [DIST_W-1:0] shift_lo;

  assign o_hi_zero = i_hi_lz == LZ_W'(DIGITS);
  assign window = (i_d128 ? (SHIFT_W + 1)'(RND_DIGITS) : (SHIFT_W + 1)'(WINDOW_D64)) -
      (i_eff_sub ? (SHIFT_W + 1)'(0) : (SHIFT_W + 1)'(1));
  assign max_shift = DIST_W'(window) + DIST_W'(i_hi_lz) - DIST_W'(DIGITS);

  always_comb begin
    if (o_hi_zero) begin
      o_shift_hi = '0;
      shift_lo   = '0;
    end else if (i_dist > max_shift) begin
      o_shift_hi = SHIFT_W'(max_shift);
      shift_lo   = i_dist - max_shift;
    end else begin
      o_shift_hi = SHIFT_W'(i_dist);
      shift_lo   = '0;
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
    if (shift_lo >= DIST_W'(RND_DIGITS)) begin
      o_lo_shifted = '0;
      dropped_mask = '1;
    end else begin
      o_lo_shifted = lo_wide >> {shift_lo, 2'b00};
      dropped_mask = ~({RCOEF_W{1'b1}} << {shift_lo, 2'b00});
    end
  end

  assign o_sticky = |(lo_wide & dropped_mask);

endmodule
