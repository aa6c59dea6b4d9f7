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

  localparam int NUM_TERMS = NUM_PP + 2;
  localparam int ADD_DIGITS = WIDE_DIGITS / 2;
  localparam int ADD_W = ADD_DIGITS * 4;

  function automatic logic flushed(tag_t tag);
    return i_flush_valid && tag_older(i_flush_tag, tag);
  endfunction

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

  // doubled digit, taking the carry from the digit below
  function automatic logic [3:0] double_digit(logic [3:0] digit, logic [3:0] below);
    logic [4:0] twice;
    twice = {digit, 1'b0};
    return 4'(twice >= 5'd10 ? twice - 5'd10 : twice) + {3'b000, below >= 4'd5};
  endfunction

  // multiples of a, each digit from its own and the next lower digits only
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

  // multiples and multiplier digits
  logic       multiples_valid_r;
  pass_kind_e multiples_kind_r;
  mul_op_t    multiples_op_r;
  multiple_t  once_r;
  multiple_t  twice_r;
  multiple_t  quad_r;
  multiple_t  five_r;
  mul_b_t     multiplier_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) multiples_valid_r <= 1'b0;
    else multiples_valid_r <= i_valid && !flushed(i_op.tag);
  end

  always_ff @(posedge i_clk) begin
    multiples_kind_r <= i_kind;
    multiples_op_r   <= i_op;
    once_r           <= once_nxt;
    twice_r          <= twice_nxt;
    quad_r           <= quad_nxt;
    five_r           <= five_nxt;
    multiplier_r     <= i_b;
  end

  // tree registers, read back by the low pass of a decimal128 operation
  logic                                   tree_valid_r;
  pass_kind_e                             tree_kind_r;
  mul_op_t                                tree_op_r;
  wide_t                                  tree_sum_r;
  wide_t                                  tree_double_r;

  // partial products, two per multiplier digit: 0, 1, 4 or 5 times a plus 0, 2 or 4 times a
  logic       [NUM_TERMS-1:0][WIDE_W-1:0] terms;
  multiple_t                              first;
  multiple_t                              second;
  logic                                   merge;

  assign merge = multiples_kind_r == PASS_LOW;

  always_comb begin
    for (int j = 0; j < MUL_B_DIGITS; j++) begin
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
      terms[2*j]   = WIDE_W'(first) << (4 * j);
      terms[2*j+1] = WIDE_W'(second) << (4 * j);
    end
    terms[NUM_PP]   = merge ? tree_sum_r << (4 * MUL_B_DIGITS) : '0;
    terms[NUM_PP+1] = merge ? tree_double_r << (4 * MUL_B_DIGITS) : '0;
  end

  wide_t tree_sum;
  wide_t tree_double;

  vdf_mul_tree #(
      .NUM_IN    (NUM_TERMS),
      .NUM_DIGITS(WIDE_DIGITS)
  ) u_tree (
      .i_terms (terms),
      .o_sum   (tree_sum),
      .o_double(tree_double)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) tree_valid_r <= 1'b0;
    else tree_valid_r <= multiples_valid_r && !flushed(multiples_op_r.tag);
  end

  always_ff @(posedge i_clk) begin
    tree_kind_r   <= multiples_kind_r;
    tree_op_r     <= multiples_op_r;
    tree_sum_r    <= tree_sum;
    tree_double_r <= tree_double;
  end

  // back to bcd, low half of the carry-propagate add
  wide_t sum_bcd;
  wide_t double_bcd;
  logic [ADD_W-1:0] low_sum;
  logic low_carry;
  /* verilator lint_off UNUSEDSIGNAL */
  logic low_all_nine;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar i = 0; i < WIDE_DIGITS; i++) begin : g_bcd
    assign sum_bcd[4*i+:4]    = from_4221(tree_sum_r[4*i+:4]);
    assign double_bcd[4*i+:4] = from_4221(tree_double_r[4*i+:4]);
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

  // The high pass stops here. Its vectors stay in the tree registers for the low pass to merge.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) add_valid_r <= 1'b0;
    else add_valid_r <= tree_valid_r && tree_kind_r != PASS_HIGH && !flushed(tree_op_r.tag);
  end

  always_ff @(posedge i_clk) begin
    add_kind_r        <= tree_kind_r;
    add_op_r          <= tree_op_r;
    add_low_r         <= low_sum;
    add_carry_r       <= low_carry;
    add_sum_high_r    <= sum_bcd[WIDE_W-1:ADD_W];
    add_double_high_r <= double_bcd[WIDE_W-1:ADD_W];
  end

  // high half
  logic [ADD_W-1:0] high_sum;
  logic high_carry;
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) prod_valid_r <= 1'b0;
    else prod_valid_r <= add_valid_r && !flushed(add_op_r.tag);
  end

  always_ff @(posedge i_clk) begin
    prod_kind_r <= add_kind_r;
    prod_op_r   <= add_op_r;
    prod_r      <= {high_sum, add_low_r};
  end

  assign o_valid = prod_valid_r;
  assign o_kind  = prod_kind_r;
  assign o_op    = prod_op_r;
  assign o_prod  = prod_r;

`ifndef SYNTHESIS
  // the low pass merges the high pass of the same operation, one cycle ahead of it
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      multiples_valid_r && merge |-> tree_valid_r && tree_kind_r == PASS_HIGH &&
      tree_op_r.tag == multiples_op_r.tag);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_kind == PASS_LOW |-> multiples_valid_r && multiples_kind_r == PASS_HIGH);

  // the product fits in 68 digits
  assert property (@(posedge i_clk) disable iff (!i_rst_n) add_valid_r |-> !high_carry);
`endif

endmodule
