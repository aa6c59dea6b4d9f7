module vdf_div_select
  import vdf_pkg::*;
  import vdf_div_pkg::*;
(
    input  logic        [ESTIMATE_DIGITS*4-1:0] i_residual_top,
    input  thresholds_t                         i_thresholds,
    input  logic                                i_final,
    input  logic                                i_final_negative,
    output digit_t                              o_magnitude,
    output logic                                o_negative,
    output steer_t                              o_steer
);

  // doubled residual estimate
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

  // compare against divisor multiples
  logic [DIGIT_MAX:0] above;
  logic [DIGIT_MAX:0] below;

  for (genvar k = 0; k < DIGIT_MAX; k++) begin : g_compare
    assign above[k] = twice >= $signed(i_thresholds[k]);
    assign below[k] = twice <= -$signed(i_thresholds[k]);
  end

  assign above[DIGIT_MAX] = 1'b0;
  assign below[DIGIT_MAX] = 1'b0;

  logic [DIGIT_MAX:1] positive;
  logic [DIGIT_MAX:1] negative;

  for (genvar k = 1; k <= DIGIT_MAX; k++) begin : g_select
    assign positive[k] = above[k-1] && !above[k] && !i_final;
    assign negative[k] = below[k-1] && !below[k] && !i_final;
  end

  // the remainder rounding override of the final state sits here so that it merges into the last
  // gates of the selection
  assign o_steer.five_subtract = |positive[7:3] || i_final && !i_final_negative;
  assign o_steer.five_add = |negative[7:3] || i_final && i_final_negative;
  assign o_steer.ten_subtract = |positive[9:8];
  assign o_steer.ten_add = |negative[9:8];
  assign o_steer.one_subtract = positive[1] || positive[6] || negative[4] || negative[9];
  assign o_steer.one_add = negative[1] || negative[6] || positive[4] || positive[9];
  assign o_steer.two_subtract = positive[2] || positive[7] || negative[3] || negative[8];
  assign o_steer.two_add = negative[2] || negative[7] || positive[3] || positive[8];

  // square root digit squares
  always_comb begin
    o_steer.square_tens = '0;
    o_steer.square_ones = '0;
    for (int k = 1; k <= DIGIT_MAX; k++) begin
      if (positive[k] || negative[k]) begin
        o_steer.square_tens = o_steer.square_tens | 4'((k * k) / 10);
        o_steer.square_ones = o_steer.square_ones | 4'((k * k) % 10);
      end
    end
  end

  always_comb begin
    o_magnitude = '0;
    for (int k = 0; k < DIGIT_MAX; k++) begin
      if (above[k] || below[k]) o_magnitude = 4'(k + 1);
    end
  end

  assign o_negative = below[0];

endmodule
