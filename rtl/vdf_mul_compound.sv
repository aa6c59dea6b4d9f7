module vdf_mul_compound #(
    parameter int NUM_DIGITS = 35
) (
    input  logic [4*NUM_DIGITS-1:0] i_x,
    input  logic [4*NUM_DIGITS-1:0] i_y,
    output logic [4*NUM_DIGITS-1:0] o_sum,
    output logic [4*NUM_DIGITS-1:0] o_sum_plus,
    output logic                    o_carry,
    output logic                    o_carry_plus
);

  localparam int LEVELS = $clog2(NUM_DIGITS);

  logic [4:0] digit_sum[NUM_DIGITS];
  logic [3:0] sum_no_carry[NUM_DIGITS];
  logic [3:0] sum_with_carry[NUM_DIGITS];
  logic [NUM_DIGITS-1:0] generate_level[LEVELS+1];
  logic [NUM_DIGITS-1:0] propagate_level[LEVELS+1];
  logic [NUM_DIGITS:0] carry;
  logic [NUM_DIGITS:0] carry_plus;

  // digit generate and propagate
  for (genvar i = 0; i < NUM_DIGITS; i++) begin : g_digit
    assign digit_sum[i] = {1'b0, i_x[4*i+:4]} + {1'b0, i_y[4*i+:4]};
    assign sum_no_carry[i] = (digit_sum[i] >= 5'd10) ? 4'(digit_sum[i] - 5'd10) : digit_sum[i][3:0];
    assign sum_with_carry[i] = (digit_sum[i] >= 5'd9) ? 4'(digit_sum[i] - 5'd9) :
        4'(digit_sum[i] + 5'd1);
    assign generate_level[0][i] = digit_sum[i] >= 5'd10;
    assign propagate_level[0][i] = digit_sum[i] == 5'd9;
  end

  // kogge-stone prefix from digit 0
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    for (genvar i = 0; i < NUM_DIGITS; i++) begin : g_node
      if (i >= (1 << level)) begin : g_merge
        assign generate_level[level+1][i] = generate_level[level][i] ||
            (propagate_level[level][i] && generate_level[level][i-(1<<level)]);
        assign propagate_level[level+1][i] = propagate_level[level][i] &&
            propagate_level[level][i-(1<<level)];
      end else begin : g_pass
        assign generate_level[level+1][i]  = generate_level[level][i];
        assign propagate_level[level+1][i] = propagate_level[level][i];
      end
    end
  end

  // plus-one carries
  assign carry = {generate_level[LEVELS], 1'b0};
  assign carry_plus = {generate_level[LEVELS] | propagate_level[LEVELS], 1'b1};

  for (genvar i = 0; i < NUM_DIGITS; i++) begin : g_out
    assign o_sum[4*i+:4] = carry[i] ? sum_with_carry[i] : sum_no_carry[i];
    assign o_sum_plus[4*i+:4] = carry_plus[i] ? sum_with_carry[i] : sum_no_carry[i];
  end

  assign o_carry = carry[NUM_DIGITS];
  assign o_carry_plus = carry_plus[NUM_DIGITS];

endmodule
