module vdf_div_select
  import vdf_div_pkg::*;
(
    input  logic        [ESTIMATE_DIGITS*4-1:0] i_residual_top,
    input  thresholds_t                         i_thresholds,
    output logic        [                  3:0] o_magnitude,
    output logic                                o_negative,
    output logic        [        DIGIT_MAX-1:0] o_positive_select,
    output logic        [        DIGIT_MAX-1:0] o_negative_select
);

  // twice the estimate of ten times the residual, in units of 0.01, as a sum of digit terms
  estimate_t twice;

  always_comb begin
    int weight;
    twice  = '0;
    weight = 2;
    for (int i = 0; i < ESTIMATE_DIGITS; i++) begin
      twice  = twice + estimate_t'($signed(i_residual_top[4*i+:4])) * estimate_t'(weight);
      weight = weight * 10;
    end
  end

  // compare against the divisor multiples on both sides of zero
  logic [DIGIT_MAX:0] above;
  logic [DIGIT_MAX:0] below;

  for (genvar k = 0; k < DIGIT_MAX; k++) begin : g_compare
    assign above[k] = twice >= $signed(i_thresholds[k]);
    assign below[k] = twice <= -$signed(i_thresholds[k]);
  end

  assign above[DIGIT_MAX] = 1'b0;
  assign below[DIGIT_MAX] = 1'b0;

  for (genvar k = 0; k < DIGIT_MAX; k++) begin : g_select
    assign o_positive_select[k] = above[k] && !above[k+1];
    assign o_negative_select[k] = below[k] && !below[k+1];
  end

  always_comb begin
    o_magnitude = '0;
    for (int k = 0; k < DIGIT_MAX; k++) begin
      if (above[k] || below[k]) o_magnitude = 4'(k + 1);
    end
  end

  assign o_negative = below[0];

endmodule
