module vdf_mul_subtree
  import vdf_pkg::*;
  import vdf_mul_pkg::*;
(
    input  logic          i_clk,
    input  multiple_t     i_once,
    input  multiple_t     i_twice,
    input  multiple_t     i_quad,
    input  multiple_t     i_five,
    input  subtree_b_t    i_multiplier,
    output subtree_wide_t o_sum,
    output subtree_wide_t o_double
);

  localparam int NUM_TERMS = 2 * SUBTREE_DIGITS;

  // multiples and multiplier digits
  multiple_t  once_r;
  multiple_t  twice_r;
  multiple_t  quad_r;
  multiple_t  five_r;
  subtree_b_t multiplier_r;

  always_ff @(posedge i_clk) begin
    once_r       <= i_once;
    twice_r      <= i_twice;
    quad_r       <= i_quad;
    five_r       <= i_five;
    multiplier_r <= i_multiplier;
  end

  // two partial products per digit
  logic [NUM_TERMS-1:0][SUBTREE_WIDE_W-1:0] terms;
  multiple_t first;
  multiple_t second;

  always_comb begin
    for (int j = 0; j < SUBTREE_DIGITS; j++) begin
      case (multiplier_r[4*j+:4])
        4'd1, 4'd3: first = once_r;
        4'd4, 4'd6, 4'd8: first = quad_r;
        4'd5, 4'd7, 4'd9: first = five_r;
        default: first = '0;
      endcase
      case (multiplier_r[4*j+:4])
        4'd2, 4'd3, 4'd6, 4'd7: second = twice_r;
        4'd8, 4'd9: second = quad_r;
        default: second = '0;
      endcase
      terms[2*j]   = SUBTREE_WIDE_W'(first) << (4 * j);
      terms[2*j+1] = SUBTREE_WIDE_W'(second) << (4 * j);
    end
  end

  // The vectors sum to a times at most six digits of b, below 10^40, so the tree drops no carry.
  vdf_mul_tree #(
      .NUM_IN    (NUM_TERMS),
      .NUM_DIGITS(SUBTREE_WIDE_DIGITS)
  ) u_tree (
      .i_terms (terms),
      .o_sum   (o_sum),
      .o_double(o_double)
  );

endmodule
