module vdf_mul_subtree
  import vdf_pkg::*;
  import vdf_mul_pkg::*;
(
    input  logic              i_clk,
    input  multiple_t         i_once,
    input  multiple_t         i_twice,
    input  multiple_t         i_quad,
    input  multiple_t         i_five,
    input  multiple_parity_t  i_once_parity,
    input  multiple_parity_t  i_twice_parity,
    input  multiple_parity_t  i_quad_parity,
    input  multiple_parity_t  i_five_parity,
    input  subtree_b_t        i_multiplier,
    input  subtree_b_parity_t i_multiplier_parity,
    output subtree_wide_t     o_sum,
    output subtree_wide_t     o_double,
    output logic              o_error
);

  localparam int NUM_TERMS = 2 * SUBTREE_DIGITS;

  // multiples and multiplier digits
  multiple_t         once_r;
  multiple_t         twice_r;
  multiple_t         quad_r;
  multiple_t         five_r;
  subtree_b_t        multiplier_r;
  multiple_parity_t  once_parity_r;
  multiple_parity_t  twice_parity_r;
  multiple_parity_t  quad_parity_r;
  multiple_parity_t  five_parity_r;
  subtree_b_parity_t multiplier_parity_r;

  always_ff @(posedge i_clk) begin
    once_r              <= i_once;
    twice_r             <= i_twice;
    quad_r              <= i_quad;
    five_r              <= i_five;
    multiplier_r        <= i_multiplier;
    once_parity_r       <= i_once_parity;
    twice_parity_r      <= i_twice_parity;
    quad_parity_r       <= i_quad_parity;
    five_parity_r       <= i_five_parity;
    multiplier_parity_r <= i_multiplier_parity;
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

  logic tree_overflow;

  vdf_mul_tree #(
      .NUM_IN    (NUM_TERMS),
      .NUM_DIGITS(SUBTREE_WIDE_DIGITS)
  ) u_tree (
      .i_terms   (terms),
      .o_sum     (o_sum),
      .o_double  (o_double),
      .o_overflow(tree_overflow)
  );

  // parity of multiples and multiplier
  multiple_parity_t  once_wrong;
  multiple_parity_t  twice_wrong;
  multiple_parity_t  quad_wrong;
  multiple_parity_t  five_wrong;
  subtree_b_parity_t multiplier_wrong;
  subtree_b_parity_t multiplier_above_nine;

  always_comb begin
    for (int i = 0; i < MULTIPLE_DIGITS; i++) begin
      once_wrong[i]  = ^{once_r[4*i+:4], once_parity_r[i]};
      twice_wrong[i] = ^{twice_r[4*i+:4], twice_parity_r[i]};
      quad_wrong[i]  = ^{quad_r[4*i+:4], quad_parity_r[i]};
      five_wrong[i]  = ^{five_r[4*i+:4], five_parity_r[i]};
    end
    for (int j = 0; j < SUBTREE_DIGITS; j++) begin
      multiplier_wrong[j] = ^{multiplier_r[4*j+:4], multiplier_parity_r[j]};
      multiplier_above_nine[j] = multiplier_r[4*j+3] && (multiplier_r[4*j+2] || multiplier_r[4*j+1]);
    end
  end

  assign o_error = (|once_wrong) || (|twice_wrong) || (|quad_wrong) || (|five_wrong) ||
      (|multiplier_wrong) || (|multiplier_above_nine) || tree_overflow;

endmodule
