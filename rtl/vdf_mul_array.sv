module vdf_mul_array
  import vdf_pkg::*;
  import vdf_mul_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_flush_valid,
    input  tag_t       i_flush_tag,
    input  logic       i_valid,
    input  pass_kind_e i_kind,
    input  mul_op_t    i_op,
    input  coef_t      i_a,
    input  mul_b_t     i_b,
    output logic       o_valid,
    output pass_kind_e o_kind,
    output mul_op_t    o_op,
    output wide_t      o_prod
);

  localparam int NUM_TERMS = 2 * NUM_SUBTREES + 2;
  localparam int ADD_DIGITS = WIDE_DIGITS / 2;
  localparam int ADD_W = ADD_DIGITS * 4;
  localparam int MERGE_W = MERGE_DIGITS * 4;

  function automatic logic [3:0] to_4221(logic [3:0] digit);
    case (digit)
      4'd1: to_4221 = 4'b0001;
      4'd2: to_4221 = 4'b0010;
      4'd3: to_4221 = 4'b0011;
      4'd4: to_4221 = 4'b1000;
      4'd5: to_4221 = 4'b1001;
      4'd6: to_4221 = 4'b1010;
      4'd7: to_4221 = 4'b1011;
      4'd8: to_4221 = 4'b1110;
      4'd9: to_4221 = 4'b1111;
      default: to_4221 = 4'b0000;
    endcase
  endfunction

  function automatic logic [3:0] from_4221(logic [3:0] code);
    return {code[3], 2'b00} + {2'b00, code[2], 1'b0} + {2'b00, code[1], 1'b0} + {3'b000, code[0]};
  endfunction

  // doubled digit with carry in
  function automatic logic [3:0] double_digit(logic [3:0] digit, logic [3:0] below);
    logic [4:0] twice;
    twice = {digit, 1'b0};
    return 4'(twice >= 5'd10 ? twice - 5'd10 : twice) + {3'b000, below >= 4'd5};
  endfunction

  // multiples of a
  logic [3:0] a_digit[MULTIPLE_DIGITS];
  logic [3:0] twice_digit[MULTIPLE_DIGITS];
  multiple_t once_nxt;
  multiple_t twice_nxt;
  multiple_t quad_nxt;
  multiple_t five_nxt;

  always_comb begin
    for (int i = 0; i < MULTIPLE_DIGITS; i++) a_digit[i] = i < DIGITS ? i_a[4*i+:4] : 4'd0;
    for (int i = 0; i < MULTIPLE_DIGITS; i++) begin
      twice_digit[i] = double_digit(a_digit[i], i > 0 ? a_digit[i-1] : 4'd0);
      once_nxt[4*i+:4] = to_4221(a_digit[i]);
      twice_nxt[4*i+:4] = to_4221(twice_digit[i]);
      five_nxt[4*i+:4] =
          to_4221((a_digit[i][0] ? 4'd5 : 4'd0) + (i > 0 ? {1'b0, a_digit[i-1][3:1]} : 4'd0));
    end
    for (int i = 0; i < MULTIPLE_DIGITS; i++) begin
      quad_nxt[4*i+:4] = to_4221(double_digit(twice_digit[i], i > 0 ? twice_digit[i-1] : 4'd0));
    end
  end

  // parity per digit
  multiple_parity_t once_parity;
  multiple_parity_t twice_parity;
  multiple_parity_t quad_parity;
  multiple_parity_t five_parity;

  always_comb begin
    for (int i = 0; i < MULTIPLE_DIGITS; i++) begin
      once_parity[i]  = ^once_nxt[4*i+:4];
      twice_parity[i] = ^twice_nxt[4*i+:4];
      quad_parity[i]  = ^quad_nxt[4*i+:4];
      five_parity[i]  = ^five_nxt[4*i+:4];
    end
  end

  // multiples registered in sub-trees
  logic                                           multiples_valid_r;
  pass_kind_e                                     multiples_kind_r;
  mul_op_t                                        multiples_op_r;
  logic       [NUM_SUBTREES*SUBTREE_DIGITS*4-1:0] multiplier;
  logic       [  NUM_SUBTREES*SUBTREE_DIGITS-1:0] multiplier_parity;

  assign multiplier = (NUM_SUBTREES * SUBTREE_DIGITS * 4)'(i_b);

  for (genvar j = 0; j < NUM_SUBTREES * SUBTREE_DIGITS; j++) begin : g_multiplier_parity
    assign multiplier_parity[j] = ^multiplier[4*j+:4];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) multiples_valid_r <= 1'b0;
    else multiples_valid_r <= i_valid && !flushed(i_flush_valid, i_flush_tag, i_op.tag);
  end

  always_ff @(posedge i_clk) begin
    multiples_kind_r <= i_kind;
    multiples_op_r   <= i_op;
  end

  // sub-trees of six digits
  subtree_wide_t subtree_sum[NUM_SUBTREES];
  subtree_wide_t subtree_double[NUM_SUBTREES];
  logic [NUM_SUBTREES-1:0] subtree_error;

  for (genvar s = 0; s < NUM_SUBTREES; s++) begin : g_subtree
    vdf_mul_subtree u_subtree (
        .i_clk              (i_clk),
        .i_once             (once_nxt),
        .i_twice            (twice_nxt),
        .i_quad             (quad_nxt),
        .i_five             (five_nxt),
        .i_once_parity      (once_parity),
        .i_twice_parity     (twice_parity),
        .i_quad_parity      (quad_parity),
        .i_five_parity      (five_parity),
        .i_multiplier       (multiplier[s*SUBTREE_DIGITS*4+:SUBTREE_DIGITS*4]),
        .i_multiplier_parity(multiplier_parity[s*SUBTREE_DIGITS+:SUBTREE_DIGITS]),
        .o_sum              (subtree_sum[s]),
        .o_double           (subtree_double[s]),
        .o_error            (subtree_error[s])
    );
  end

  logic          tree_valid_r;
  pass_kind_e    tree_kind_r;
  mul_op_t       tree_op_r;
  subtree_wide_t tree_sum_r   [NUM_SUBTREES];
  subtree_wide_t tree_double_r[NUM_SUBTREES];
  logic          tree_error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) tree_valid_r <= 1'b0;
    else
      tree_valid_r <= multiples_valid_r && !flushed(i_flush_valid, i_flush_tag, multiples_op_r.tag);
  end

  always_ff @(posedge i_clk) begin
    tree_kind_r   <= multiples_kind_r;
    tree_op_r     <= multiples_op_r;
    tree_sum_r    <= subtree_sum;
    tree_double_r <= subtree_double;
    tree_error_r  <= multiples_valid_r && (|subtree_error);
  end

  logic [MERGE_W-1:0] merge_sum_r;
  logic [MERGE_W-1:0] merge_double_r;
  logic merge_error_r;
  logic [NUM_TERMS-1:0][WIDE_W-1:0] terms;
  logic merge;
  wide_t product_sum;
  wide_t product_double;
  logic tree_overflow;

  assign merge = tree_kind_r == PASS_LOW;

  always_comb begin
    for (int s = 0; s < NUM_SUBTREES; s++) begin
      terms[2*s]   = WIDE_W'(tree_sum_r[s]) << (4 * SUBTREE_DIGITS * s);
      terms[2*s+1] = WIDE_W'(tree_double_r[s]) << (4 * SUBTREE_DIGITS * s);
    end
    terms[2*NUM_SUBTREES]   = merge ? {merge_sum_r, (4 * MUL_B_DIGITS)'(0)} : '0;
    terms[2*NUM_SUBTREES+1] = merge ? {merge_double_r, (4 * MUL_B_DIGITS)'(0)} : '0;
  end

  vdf_mul_tree #(
      .NUM_IN    (NUM_TERMS),
      .NUM_DIGITS(WIDE_DIGITS)
  ) u_tree (
      .i_terms   (terms),
      .o_sum     (product_sum),
      .o_double  (product_double),
      .o_overflow(tree_overflow)
  );

  // The high pass product is below 10^51, so its vectors have no digit above the merge. A digit there
  // is an error that goes with the merged vectors to the low pass.
  logic merge_cut;
  logic tree_error;

  assign merge_cut  = (|product_sum[WIDE_W-1:MERGE_W]) || (|product_double[WIDE_W-1:MERGE_W]);
  assign tree_error = tree_error_r || tree_overflow;

  always_ff @(posedge i_clk) begin
    merge_sum_r    <= product_sum[MERGE_W-1:0];
    merge_double_r <= product_double[MERGE_W-1:0];
    merge_error_r  <= tree_valid_r && tree_kind_r == PASS_HIGH && (tree_error || merge_cut);
  end

  // back to BCD, low half
  wide_t sum_bcd;
  wide_t double_bcd;
  logic [ADD_W-1:0] low_sum;
  logic low_carry;
  // the high half adds the registered carry a stage later, so no all-nines flag is needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic low_all_nine;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar i = 0; i < WIDE_DIGITS; i++) begin : g_bcd
    assign sum_bcd[4*i+:4]    = from_4221(product_sum[4*i+:4]);
    assign double_bcd[4*i+:4] = from_4221(product_double[4*i+:4]);
  end

  vdf_bcd_add #(
      .NUM_DIGITS(ADD_DIGITS)
  ) u_low (
      .i_x       (sum_bcd[ADD_W-1:0]),
      .i_y       (double_bcd[ADD_W-1:0]),
      .i_carry   (1'b0),
      .o_sum     (low_sum),
      .o_carry   (low_carry),
      .o_all_nine(low_all_nine)
  );

  logic                   add_valid_r;
  pass_kind_e             add_kind_r;
  mul_op_t                add_op_r;
  logic       [ADD_W-1:0] add_low_r;
  logic                   add_carry_r;
  logic       [ADD_W-1:0] add_sum_high_r;
  logic       [ADD_W-1:0] add_double_high_r;
  logic                   add_error_r;

  // The high pass stops here. Its vectors stay in the tree registers for the low pass to merge.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) add_valid_r <= 1'b0;
    else
      add_valid_r <= tree_valid_r && tree_kind_r != PASS_HIGH && !flushed(
          i_flush_valid, i_flush_tag, tree_op_r.tag
      );
  end

  always_ff @(posedge i_clk) begin
    add_kind_r        <= tree_kind_r;
    add_op_r          <= tree_op_r;
    add_low_r         <= low_sum;
    add_carry_r       <= low_carry;
    add_sum_high_r    <= sum_bcd[WIDE_W-1:ADD_W];
    add_double_high_r <= double_bcd[WIDE_W-1:ADD_W];
    add_error_r       <= tree_error || (merge && merge_error_r);
  end

  // high half
  logic [ADD_W-1:0] high_sum;
  logic high_carry;
  // nothing is added above the high half, so its all-nines flag is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic high_all_nine;
  /* verilator lint_on UNUSEDSIGNAL */

  vdf_bcd_add #(
      .NUM_DIGITS(ADD_DIGITS)
  ) u_high (
      .i_x       (add_sum_high_r),
      .i_y       (add_double_high_r),
      .i_carry   (add_carry_r),
      .o_sum     (high_sum),
      .o_carry   (high_carry),
      .o_all_nine(high_all_nine)
  );

  logic       prod_valid_r;
  pass_kind_e prod_kind_r;
  mul_op_t    prod_op_r;
  wide_t      prod_r;
  logic       prod_error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) prod_valid_r <= 1'b0;
    else prod_valid_r <= add_valid_r && !flushed(i_flush_valid, i_flush_tag, add_op_r.tag);
  end

  always_ff @(posedge i_clk) begin
    prod_kind_r  <= add_kind_r;
    prod_op_r    <= add_op_r;
    prod_r       <= {high_sum, add_low_r};
    // the product is below 10^68, so the carry out of the high half is an error
    prod_error_r <= add_error_r || high_carry;
  end

  // product residue and verdict
  residue_t prod_residue;
  logic     borrowed_cut;
  logic     prod_wrong;

  vdf_residue #(
      .NUM_DIGITS(WIDE_DIGITS),
      .CODE_4221 (1'b0)
  ) u_prod_residue (
      .i_digits (prod_r),
      .o_residue(prod_residue)
  );

  assign borrowed_cut = prod_kind_r == PASS_BORROWED && (|prod_r[WIDE_W-1:PROD_DIGITS*4]);
  assign prod_wrong   = prod_residue != prod_op_r.prod_residue;

  always_comb begin
    o_op = prod_op_r;
    o_op.check_error = prod_op_r.check_error || prod_error_r || prod_wrong || borrowed_cut;
  end

  assign o_valid = prod_valid_r;
  assign o_kind  = prod_kind_r;
  assign o_prod  = prod_r;

`ifndef SYNTHESIS
  // low pass merges high pass
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tree_valid_r && merge |-> $past(
      tree_valid_r && tree_kind_r == PASS_HIGH && tree_op_r.tag == multiples_op_r.tag
  ));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_kind == PASS_LOW |-> multiples_valid_r && multiples_kind_r == PASS_HIGH);

  // the high pass leaves no product, its verdict goes with the low pass
  assert property (@(posedge i_clk) disable iff (!i_rst_n) add_valid_r |-> add_kind_r != PASS_HIGH);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
      o_op.check_error
  ));
`endif

endmodule
