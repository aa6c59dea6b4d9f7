module vdf_unpack
  import vdf_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_flush_valid,
    input  tag_t                i_flush_tag,
    input  logic                i_valid,
    input  ctl_t                i_ctl,
    input  data_t [NUM_SRC-1:0] i_opnd,
    input  logic                i_bid_en,
    input  logic  [        1:0] i_bid_sel,
    output logic                o_valid,
    output upk_t                o_upk
);

  localparam int BID64_W = 54;

  function automatic logic flushed(tag_t tag);
    return i_flush_valid && tag_older(i_flush_tag, tag);
  endfunction

  function automatic logic integer_op(opcode_e op);
    return op == OP_CVT_FROM_S64 || op == OP_CVT_FROM_U64;
  endfunction

  // BID coefficient or payload
  function automatic logic [BID64_W-1:0] bid64_binary(logic [4:0] combination, logic [52:0] low);
    if (combination == 5'b11111) return BID64_W'(low[49:0]);
    else if (combination[4:3] == 2'b11) return {3'b100, low[50:0]};
    else return BID64_W'(low);
  endfunction

  function automatic logic [BID_COEF_W_D128-1:0] bid128_binary(logic [4:0] combination,
                                                               logic [112:0] low);
    if (combination == 5'b11111) return BID_COEF_W_D128'(low[109:0]);
    else return low;
  endfunction

  // stage 1
  logic                s1_valid_r;
  ctl_t                s1_ctl_r;
  data_t [NUM_SRC-1:0] s1_opnd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= i_valid && !flushed(i_ctl.tag);
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_ctl_r  <= i_ctl;
      s1_opnd_r <= i_opnd;
    end
  end

  // decimal64 BID converter of each lane
  logic [NUM_SRC-1:0][4*DIGITS_D64-1:0] bid64_coef;

  for (genvar k = 0; k < NUM_SRC; k++) begin : g_bid64
    vdf_bid_to_bcd #(
        .BIN_W     (BID64_W),
        .NUM_DIGITS(DIGITS_D64)
    ) u_convert (
        .i_clk     (i_clk),
        .i_en      (i_valid),
        .i_bin     (bid64_binary(i_opnd[k][62:58], i_opnd[k][52:0])),
        .i_plus_one(1'b0),
        .o_bcd     (bid64_coef[k])
    );
  end

  // shared decimal128 BID and integer converter
  logic  [                4:0] shared_combination;
  logic  [BID_COEF_W_D128-1:0] shared_low;
  logic                        shared_negative;
  int_t                        integer_bits;
  logic  [BID_COEF_W_D128-1:0] shared_binary;
  coef_t                       shared_coef;
  logic                        shared_valid_r;
  logic  [                1:0] shared_sel_r;

  always_comb begin
    case (i_bid_sel)
      2'd1:    {shared_combination, shared_low} = {i_opnd[1][126:122], i_opnd[1][112:0]};
      2'd2:    {shared_combination, shared_low} = {i_opnd[2][126:122], i_opnd[2][112:0]};
      default: {shared_combination, shared_low} = {i_opnd[0][126:122], i_opnd[0][112:0]};
    endcase
    shared_negative = i_ctl.op == OP_CVT_FROM_S64 && i_ctl.imm[INT_W-1];

    // A negative integer is converted as its complement with one added in the units column,
    // which keeps a 64-bit negate off the converter input.
    integer_bits = shared_negative ? ~i_ctl.imm : i_ctl.imm;
    if (integer_op(i_ctl.op)) begin
      shared_binary = BID_COEF_W_D128'(integer_bits);
    end else begin
      shared_binary = bid128_binary(shared_combination, shared_low);
    end
  end

  vdf_bid_to_bcd #(
      .BIN_W     (BID_COEF_W_D128),
      .NUM_DIGITS(DIGITS)
  ) u_shared_convert (
      .i_clk     (i_clk),
      .i_en      (i_bid_en),
      .i_bin     (shared_binary),
      .i_plus_one(shared_negative),
      .o_bcd     (shared_coef)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) shared_valid_r <= 1'b0;
    else shared_valid_r <= i_bid_en;
  end

  always_ff @(posedge i_clk) begin
    if (i_bid_en) shared_sel_r <= i_bid_sel;
  end

  // Earlier sources of a multi-cycle decimal128 BID operation wait here until its last cycle.
  coef_t [NUM_SRC-1:0] held_coef_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_SRC; k++) begin
      if (shared_valid_r && shared_sel_r == 2'(k)) held_coef_r[k] <= shared_coef;
    end
  end

  // stage 2
  logic                s1_integer;
  coef_t [NUM_SRC-1:0] bid128_coef;
  dec_t  [NUM_SRC-1:0] decoded;

  always_comb begin
    s1_integer = integer_op(s1_ctl_r.op) && !s1_ctl_r.illegal;
    for (int k = 0; k < NUM_SRC; k++) begin
      bid128_coef[k] = (shared_valid_r && shared_sel_r == 2'(k)) ? shared_coef : held_coef_r[k];
    end
  end

  for (genvar k = 0; k < NUM_SRC; k++) begin : g_lane
    vdf_unpack_lane u_lane (
        .i_raw        (s1_opnd_r[k]),
        .i_d128       (s1_ctl_r.src_d128),
        .i_bid        (s1_ctl_r.src_bid),
        .i_bid64_coef (bid64_coef[k]),
        .i_bid128_coef(bid128_coef[k]),
        .i_int        (k == 0 && s1_integer),
        .i_int_sign   (s1_ctl_r.op == OP_CVT_FROM_S64 && s1_ctl_r.imm[INT_W-1]),
        .i_int_zero   (s1_ctl_r.imm == '0),
        .o_dec        (decoded[k])
    );
  end

  // output register
  logic out_valid_r;
  upk_t out_upk_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_valid_r <= 1'b0;
    else out_valid_r <= s1_valid_r && !flushed(s1_ctl_r.tag);
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      out_upk_r.ctl   <= s1_ctl_r;
      out_upk_r.a     <= decoded[0];
      out_upk_r.b     <= decoded[1];
      out_upk_r.c     <= decoded[2];
      out_upk_r.raw_a <= s1_opnd_r[0];
      out_upk_r.raw_b <= s1_opnd_r[1];
    end
  end

  assign o_valid = out_valid_r;
  assign o_upk   = out_upk_r;

`ifndef SYNTHESIS
  function automatic logic bcd_valid(coef_t coef);
    for (int d = 0; d < DIGITS; d++) begin
      if (coef[4*d+:4] > 4'd9) return 1'b0;
    end
    return 1'b1;
  endfunction

  logic               in_integer;
  logic [NUM_SRC-1:0] in_reads;
  logic [NUM_SRC-1:0] s1_reads;
  logic [NUM_SRC-1:0] s1_from_held;
  logic [NUM_SRC-1:0] held_fresh_r;

  always_comb begin
    in_integer = integer_op(i_ctl.op) && !i_ctl.illegal;
    in_reads   = i_ctl.illegal ? '0 : op_sources(i_ctl.op);
    s1_reads   = s1_ctl_r.illegal ? '0 : op_sources(s1_ctl_r.op);
    for (int k = 0; k < NUM_SRC; k++) begin
      s1_from_held[k] = s1_ctl_r.src_d128 && s1_ctl_r.src_bid && !s1_integer && s1_reads[k]
          && !(shared_valid_r && shared_sel_r == 2'(k));
    end
  end

  // held coefficients converted since the last operation left stage 2
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) held_fresh_r <= '0;
    else if (s1_valid_r) held_fresh_r <= '0;
    else if (shared_valid_r) held_fresh_r <= held_fresh_r | (NUM_SRC'(1) << shared_sel_r);
  end

  a_bid_sel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bid_en |-> i_bid_sel < 2'(NUM_SRC));

  a_integer_converts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && in_integer |-> i_bid_en && i_bid_sel == 2'd0);

  a_last_source_converts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_ctl.src_d128 && i_ctl.src_bid && in_reads != '0 |-> i_bid_en);

  a_held_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r |-> (s1_from_held & ~held_fresh_r) == '0);

  for (genvar k = 0; k < NUM_SRC; k++) begin : g_check
    a_digits_bcd :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && (s1_reads[k] || (k == 0 && s1_integer)) |-> bcd_valid(
        decoded[k].coef
    ));
  end

  a_decimal64_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r && !s1_ctl_r.src_d128 && !s1_integer && s1_reads[0]
    |-> decoded[0].coef[COEF_W-1:4*DIGITS_D64] == '0);

  a_reset_idle :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_valid);
`endif

endmodule
