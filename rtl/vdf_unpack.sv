module vdf_unpack
  import vdf_pkg::*;
  import vdf_unpack_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_flush_valid,
    input  tag_t                  i_flush_tag,
    input  logic                  i_valid,
    input  ctl_t                  i_ctl,
    input  data_t [  NUM_SRC-1:0] i_opnd,
    input  logic                  i_bid_en,
    input  logic  [BID_SEL_W-1:0] i_bid_sel,
    output logic                  o_valid,
    output upk_t                  o_upk
);

  function automatic logic integer_op(opcode_e op);
    return op == OP_CVT_FROM_S64 || op == OP_CVT_FROM_U64;
  endfunction

  // sources that the shared converter takes from the immediate
  function automatic logic immediate_op(opcode_e op);
    return integer_op(op) || op == OP_CVT_FROM_B64;
  endfunction

  // stage 1
  logic s1_valid_r;
  ctl_t s1_ctl_r;
  logic s1_integer;
  logic s1_b64;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= i_valid && !flushed(i_flush_valid, i_flush_tag, i_ctl.tag);
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) s1_ctl_r <= i_ctl;
  end

  assign s1_integer = integer_op(s1_ctl_r.op) && !s1_ctl_r.illegal;
  assign s1_b64 = s1_ctl_r.op == OP_CVT_FROM_B64 && !s1_ctl_r.illegal;

  // operand lanes
  // the raw operand of lane c is not passed on
  /* verilator lint_off UNUSEDSIGNAL */
  data_t [NUM_SRC-1:0] s1_opnd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [NUM_SRC-1:0] wide;
  dec_t  [NUM_SRC-1:0] lane_dec;

  for (genvar k = 0; k < NUM_SRC; k++) begin : g_lane
    vdf_unpack_lane u_lane (
        .i_clk      (i_clk),
        .i_valid    (i_valid),
        .i_opnd     (i_opnd[k]),
        .i_load     (s1_valid_r),
        .i_d128     (s1_ctl_r.src_d128),
        .i_bid      (s1_ctl_r.src_bid),
        .i_int      (k == 0 && s1_integer),
        .i_int_sign (s1_ctl_r.op == OP_CVT_FROM_S64 && s1_ctl_r.imm[INT_W-1]),
        .i_int_zero (s1_ctl_r.imm == '0),
        .i_b64      (k == 0 && s1_b64),
        .i_b64_image(s1_ctl_r.imm),
        .o_raw      (s1_opnd[k]),
        .o_wide     (wide[k]),
        .o_dec      (lane_dec[k])
    );
  end

  // shared BID and integer converter
  coef_t [NUM_SRC-1:0] wide_coef;

  vdf_unpack_convert u_convert (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_bid_en (i_bid_en),
      .i_bid_sel(i_bid_sel),
      .i_opnd   (i_opnd),
      .i_op     (i_ctl.op),
      .i_imm    (i_ctl.imm),
      .i_load   (s1_valid_r),
      .i_wide   (wide),
      .o_coef   (wide_coef)
  );

  // output register
  logic out_valid_r;
  ctl_t out_ctl_r;
  data_t out_raw_a_r;
  data_t out_raw_b_r;
  dec_t [NUM_SRC-1:0] out_dec;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_valid_r <= 1'b0;
    else out_valid_r <= s1_valid_r && !flushed(i_flush_valid, i_flush_tag, s1_ctl_r.tag);
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      out_ctl_r   <= s1_ctl_r;
      out_raw_a_r <= s1_opnd[0];
      out_raw_b_r <= s1_opnd[1];
    end
  end

  // lane and converter merge
  always_comb begin
    for (int k = 0; k < NUM_SRC; k++) begin
      out_dec[k] = lane_dec[k];
      out_dec[k].coef = lane_dec[k].coef | wide_coef[k];
    end
  end

  assign o_valid     = out_valid_r;
  assign o_upk.ctl   = out_ctl_r;
  assign o_upk.a     = out_dec[0];
  assign o_upk.b     = out_dec[1];
  assign o_upk.c     = out_dec[2];
  assign o_upk.raw_a = out_raw_a_r;
  assign o_upk.raw_b = out_raw_b_r;

`ifndef SYNTHESIS
  logic                 in_immediate;
  logic [  NUM_SRC-1:0] in_reads;
  logic [  NUM_SRC-1:0] s1_reads;
  logic [  NUM_SRC-1:0] s1_from_held;
  logic                 converted_r;
  logic [BID_SEL_W-1:0] converted_sel_r;
  logic [  NUM_SRC-1:0] held_fresh_r;
  logic                 out_immediate;
  logic                 out_b64;
  logic [  NUM_SRC-1:0] out_reads;

  always_comb begin
    in_immediate  = immediate_op(i_ctl.op) && !i_ctl.illegal;
    in_reads      = i_ctl.illegal ? '0 : op_sources(i_ctl.op);
    s1_reads      = s1_ctl_r.illegal ? '0 : op_sources(s1_ctl_r.op);
    out_immediate = immediate_op(out_ctl_r.op) && !out_ctl_r.illegal;
    out_b64       = out_ctl_r.op == OP_CVT_FROM_B64 && !out_ctl_r.illegal;
    out_reads     = out_ctl_r.illegal ? '0 : op_sources(out_ctl_r.op);
    for (int k = 0; k < NUM_SRC; k++) begin
      s1_from_held[k] = s1_ctl_r.src_d128 && s1_ctl_r.src_bid && !s1_integer && s1_reads[k]
          && !(converted_r && converted_sel_r == BID_SEL_W'(k));
    end
  end

  // fresh held coefficients
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      converted_r  <= 1'b0;
      held_fresh_r <= '0;
    end else begin
      converted_r <= i_bid_en;
      if (s1_valid_r) held_fresh_r <= '0;
      else if (converted_r) held_fresh_r <= held_fresh_r | (NUM_SRC'(1) << converted_sel_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bid_en) converted_sel_r <= i_bid_sel;
  end

  a_integer_converts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && in_immediate |-> i_bid_en && i_bid_sel == '0);

  a_last_source_converts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_ctl.src_d128 && i_ctl.src_bid && in_reads != '0 |-> i_bid_en);

  a_held_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r |-> (s1_from_held & ~held_fresh_r) == '0);

  a_wide_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (lane_dec[0].coef & wide_coef[0]) == '0 && (lane_dec[1].coef & wide_coef[1]) == '0
        && (lane_dec[2].coef & wide_coef[2]) == '0);

  for (genvar k = 0; k < NUM_SRC; k++) begin : g_check
    a_digits_bcd :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && (out_reads[k] || (k == 0 && out_immediate)) |-> bcd_valid(
        bcd_wide_t'(out_dec[k].coef), DIGITS
    ));
  end

  a_binary64_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && out_b64 |-> out_dec[0].coef[COEF_W-1:4*SHIFTED_DIGITS] == '0);

  a_decimal64_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !out_ctl_r.src_d128 && !out_immediate && out_reads[0]
    |-> out_dec[0].coef[COEF_W-1:4*DIGITS_D64] == '0);

  a_reset_idle :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_valid);
`endif

endmodule
