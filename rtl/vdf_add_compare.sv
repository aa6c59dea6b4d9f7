module vdf_add_compare
  import vdf_pkg::*;
(
    input  logic             i_a_is_hi,
    input  exp_t             i_hi_exp,
    input  exp_t             i_lo_exp,
    input  logic             i_a_inf,
    input  logic             i_b_inf,
    input  logic             i_a_sign,
    input  logic             i_b_sign,
    input  logic             i_both_zero,
    input  logic             i_unordered,
    input  logic             i_min,
    // difference of the aligned magnitudes
    input  logic             i_sticky,
    input  logic             i_all_nine,
    input  logic             i_carry,
    output logic [CMP_W-1:0] o_cmp,
    output logic             o_pick_a,
    output logic             o_pick_hi,
    output exp_t             o_a_exp,
    output exp_t             o_b_exp
);

  // compare a with b
  logic mag_eq;
  logic mag_a_gt;
  logic mag_a_lt;
  logic cmp_lt;
  logic cmp_eq;
  logic cmp_gt;

  assign o_a_exp = i_a_is_hi ? i_hi_exp : i_lo_exp;
  assign o_b_exp = i_a_is_hi ? i_lo_exp : i_hi_exp;

  always_comb begin
    mag_eq   = 1'b0;
    mag_a_gt = 1'b0;
    mag_a_lt = 1'b0;
    if (i_a_inf || i_b_inf) begin
      mag_eq   = i_a_inf && i_b_inf;
      mag_a_gt = i_a_inf && !i_b_inf;
      mag_a_lt = i_b_inf && !i_a_inf;
    end else if (i_all_nine && !i_sticky) begin
      mag_eq = 1'b1;
    end else if (i_carry) begin
      mag_a_gt = i_a_is_hi;
      mag_a_lt = !i_a_is_hi;
    end else begin
      mag_a_gt = !i_a_is_hi;
      mag_a_lt = i_a_is_hi;
    end

    if (i_both_zero) begin
      cmp_lt = 1'b0;
      cmp_eq = 1'b1;
      cmp_gt = 1'b0;
    end else if (i_a_sign != i_b_sign) begin
      cmp_lt = i_a_sign;
      cmp_eq = 1'b0;
      cmp_gt = !i_a_sign;
    end else begin
      cmp_lt = i_a_sign ? mag_a_gt : mag_a_lt;
      cmp_eq = mag_eq;
      cmp_gt = i_a_sign ? mag_a_lt : mag_a_gt;
    end

    o_cmp = '0;
    if (i_unordered) o_cmp[CMP_UN] = 1'b1;
    else begin
      o_cmp[CMP_LT] = cmp_lt;
      o_cmp[CMP_EQ] = cmp_eq;
      o_cmp[CMP_GT] = cmp_gt;
    end
  end

  // min and max, totalOrder ties
  logic tie_a_first;
  logic a_first;

  always_comb begin
    if (i_a_sign != i_b_sign) tie_a_first = i_a_sign;
    else if (i_a_sign) tie_a_first = o_a_exp >= o_b_exp;
    else tie_a_first = o_a_exp <= o_b_exp;
    a_first   = cmp_lt || (cmp_eq && tie_a_first);
    o_pick_a  = i_min ? a_first : !a_first;
    o_pick_hi = o_pick_a == i_a_is_hi;
  end

endmodule
