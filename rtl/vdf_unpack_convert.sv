module vdf_unpack_convert
  import vdf_pkg::*;
  import vdf_unpack_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_bid_en,
    input  logic    [BID_SEL_W-1:0] i_bid_sel,
    input  data_t   [  NUM_SRC-1:0] i_opnd,
    input  opcode_e                 i_op,
    input  int_t                    i_imm,
    input  logic                    i_load,
    input  logic    [  NUM_SRC-1:0] i_wide,
    output coef_t   [  NUM_SRC-1:0] o_coef
);

  function automatic logic [BID_COEF_W_D128-1:0] bid128_binary(
      logic [COMBINATION_W-1:0] combination, logic [BID_SMALL_W_D128-1:0] low);
    if (combination == COMBINATION_NAN) return BID_COEF_W_D128'(low[COEF_CONTINUATION_W_D128-1:0]);
    else return low;
  endfunction

  // binary64 significand at the fine shift
  logic     [ B64_EXP_W-1:0] b64_biased;
  logic     [B64_FRAC_W-1:0] b64_trailing;
  logic                      subnormal;
  logic     [    FINE_W-1:0] fine_index;
  logic     [  SCALED_W-1:0] scaled;
  logic                      fine_wrap;
  logic                      b64_special;
  shifted_t                  shifted;

  // A subnormal reads its exponent as one. Bit 0 of the shift goes last and the hidden bit is
  // cleared after the shift, where a subnormal always leaves it, so that the zero-exponent
  // detect runs beside the shift stages.
  always_comb begin
    b64_biased = i_imm[B64_FRAC_W+:B64_EXP_W];
    b64_trailing = i_imm[B64_FRAC_W-1:0];
    subnormal = b64_biased == '0;
    fine_index = {b64_biased[FINE_W-1:1], b64_biased[0] || subnormal};
    b64_special = &b64_biased;

    scaled = SCALED_W'({1'b1, b64_trailing}) << FINE_OFFSET;
    for (int s = FINE_W - 1; s >= 0; s--) begin
      if (fine_index[s]) scaled = scaled << (2 ** s);
    end
    if (subnormal) scaled[B64_FRAC_W+FINE_OFFSET+1] = 1'b0;
    fine_wrap = fine_index >= FINE_W'(FINE_WRAP);

    if (b64_special) shifted = SHIFTED_W'(b64_trailing[B64_QUIET_BIT-1:0]);
    else if (fine_wrap) shifted = SHIFTED_W'(scaled >> FINE_STEP);
    else shifted = SHIFTED_W'(scaled);
  end

  // source select
  logic     [  COMBINATION_W-1:0] combination;
  logic     [BID_COEF_W_D128-1:0] low;
  logic                           integer_op;
  logic                           immediate_op;
  logic                           negative;
  int_t                           integer_bits;
  shifted_t                       immediate_bits;
  logic     [BID_COEF_W_D128-1:0] binary;

  always_comb begin
    case (i_bid_sel)
      BID_SEL_W'(1): begin
        {combination, low} = {
          i_opnd[1][COMBINATION_LSB_D128+:COMBINATION_W], i_opnd[1][BID_SMALL_W_D128-1:0]
        };
      end
      BID_SEL_W'(2): begin
        {combination, low} = {
          i_opnd[2][COMBINATION_LSB_D128+:COMBINATION_W], i_opnd[2][BID_SMALL_W_D128-1:0]
        };
      end
      default: begin
        {combination, low} = {
          i_opnd[0][COMBINATION_LSB_D128+:COMBINATION_W], i_opnd[0][BID_SMALL_W_D128-1:0]
        };
      end
    endcase
    integer_op = i_op == OP_CVT_FROM_S64 || i_op == OP_CVT_FROM_U64;
    immediate_op = integer_op || i_op == OP_CVT_FROM_B64;
    negative = i_op == OP_CVT_FROM_S64 && i_imm[INT_W-1];

    // A negative integer is converted as its complement with one added in the units column,
    // which keeps a 64-bit negate off the converter input.
    integer_bits = negative ? ~i_imm : i_imm;
    if (integer_op) immediate_bits = SHIFTED_W'(integer_bits);
    else immediate_bits = shifted;
    if (immediate_op) begin
      binary = BID_COEF_W_D128'(immediate_bits);
    end else begin
      binary = bid128_binary(combination, low);
    end
  end

  // BID converter
  coef_t                 converted;
  logic                  converted_valid_r;
  logic  [BID_SEL_W-1:0] converted_sel_r;

  vdf_bid_to_bcd #(
      .BIN_W     (BID_COEF_W_D128),
      .NUM_DIGITS(DIGITS)
  ) u_convert (
      .i_clk     (i_clk),
      .i_en      (i_bid_en),
      .i_bin     (binary),
      .i_plus_one(negative),
      .o_bcd     (converted)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) converted_valid_r <= 1'b0;
    else converted_valid_r <= i_bid_en;
  end

  always_ff @(posedge i_clk) begin
    if (i_bid_en) converted_sel_r <= i_bid_sel;
  end

  // held earlier sources
  coef_t [NUM_SRC-1:0] held_r;
  coef_t [NUM_SRC-1:0] source_coef;

  always_comb begin
    for (int k = 0; k < NUM_SRC; k++) begin
      source_coef[k] = (converted_valid_r && converted_sel_r == BID_SEL_W'(k)) ? converted : held_r[k];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_SRC; k++) begin
      if (converted_valid_r && converted_sel_r == BID_SEL_W'(k)) held_r[k] <= converted;
    end
  end

  // output coefficients
  coef_t [NUM_SRC-1:0] coef_r;

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      for (int k = 0; k < NUM_SRC; k++) begin
        coef_r[k] <= i_wide[k] ? source_coef[k] : '0;
      end
    end
  end

  assign o_coef = coef_r;

`ifndef SYNTHESIS
  a_bid_sel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bid_en |-> i_bid_sel < BID_SEL_W'(NUM_SRC));
`endif

endmodule
