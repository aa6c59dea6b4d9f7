module vdf_unpack_lane
  import vdf_pkg::*;
  import vdf_unpack_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_valid,
    input  data_t i_opnd,
    input  logic  i_load,
    input  logic  i_d128,
    input  logic  i_bid,
    input  logic  i_int,
    input  logic  i_int_sign,
    input  logic  i_int_zero,
    input  logic  i_b64,
    input  int_t  i_b64_image,
    output data_t o_raw,
    output logic  o_wide,
    output dec_t  o_dec
);

  // largest canonical coefficient and payload
  localparam logic [BID_COEF_W_D64-1:0] COEF_MAX_D64 = 54'h2386f26fc0ffff;
  localparam logic [COEF_CONTINUATION_W_D64-1:0] PAYLOAD_MAX_D64 = 50'h38d7ea4c67fff;
  localparam logic [BID_COEF_W_D128-1:0] COEF_MAX_D128 = 113'h1ed09bead87c0378d8e63ffffffff;
  localparam logic [COEF_CONTINUATION_W_D128-1:0] PAYLOAD_MAX_D128 =
      110'h314dc6448d9338c15b09ffffffff;

  // BID coefficient or payload
  function automatic logic [BID_COEF_W_D64-1:0] bid64_binary(logic [COMBINATION_W-1:0] combination,
                                                             logic [BID_SMALL_W_D64-1:0] low);
    if (combination == COMBINATION_NAN) return BID_COEF_W_D64'(low[COEF_CONTINUATION_W_D64-1:0]);
    else if (combination[COMBINATION_W-1-:2] == COMBINATION_LARGE)
      return {3'b100, low[BID_LARGE_W_D64-1:0]};
    else return BID_COEF_W_D64'(low);
  endfunction

  // stage 1
  data_t                    raw_r;
  logic  [4*DIGITS_D64-1:0] bid64_coef;

  always_ff @(posedge i_clk) begin
    if (i_valid) raw_r <= i_opnd;
  end

  vdf_bid_to_bcd #(
      .BIN_W     (BID_COEF_W_D64),
      .NUM_DIGITS(DIGITS_D64)
  ) u_convert (
      .i_clk(i_clk),
      .i_en(i_valid),
      .i_bin(bid64_binary(i_opnd[COMBINATION_LSB_D64+:COMBINATION_W], i_opnd[BID_SMALL_W_D64-1:0])),
      .i_plus_one(1'b0),
      .o_bcd(bid64_coef)
  );

  // sign and combination field
  logic                     sign;
  logic [COMBINATION_W-1:0] combination;
  logic                     special;
  logic                     large_form;
  logic                     signaling;
  logic                     nan_extra_bits;
  logic                     inf_extra_bits;

  always_comb begin
    sign = i_d128 ? raw_r[SIGN_BIT_D128] : raw_r[SIGN_BIT_D64];
    combination = i_d128 ? raw_r[COMBINATION_LSB_D128+:COMBINATION_W] :
        raw_r[COMBINATION_LSB_D64+:COMBINATION_W];
    special = combination[COMBINATION_W-1:1] == COMBINATION_NAN[COMBINATION_W-1:1];
    large_form = combination[COMBINATION_W-1-:2] == COMBINATION_LARGE;
    signaling = i_d128 ? raw_r[SIGNALING_BIT_D128] : raw_r[SIGNALING_BIT_D64];
    nan_extra_bits = i_d128 ? |raw_r[SIGNALING_BIT_D128-1:COEF_CONTINUATION_W_D128] :
        |raw_r[SIGNALING_BIT_D64-1:COEF_CONTINUATION_W_D64];
    inf_extra_bits = i_d128 ? |raw_r[COMBINATION_LSB_D128-1:0] : |raw_r[COMBINATION_LSB_D64-1:0];
  end

  // DPD decode
  logic [DECLETS_D128-1:0][4*DECLET_DIGITS-1:0] declet_digits;
  logic [DECLETS_D128-1:0]                      declet_noncanon;

  for (genvar k = 0; k < DECLETS_D128; k++) begin : g_declet
    vdf_dpd_decode u_decode (
        .i_declet  (raw_r[DECLET_W*k+:DECLET_W]),
        .o_digits  (declet_digits[k]),
        .o_noncanon(declet_noncanon[k])
    );
  end

  logic   [                  1:0] dpd_exp_top;
  digit_t                         dpd_lead;
  logic   [BIASED_EXP_W_D128-1:0] dpd_biased;
  coef_t                          dpd_coef;
  coef_t                          dpd_payload;
  logic                           dpd_noncanon;
  logic                           dpd_zero;

  always_comb begin
    dpd_exp_top = large_form ? combination[2:1] : combination[4:3];
    dpd_lead = large_form ? {3'b100, combination[0]} : {1'b0, combination[2:0]};
    if (i_d128) begin
      dpd_biased = {dpd_exp_top, raw_r[COEF_CONTINUATION_W_D128+:EXP_CONTINUATION_W_D128]};
      dpd_payload = {4'd0, declet_digits};
      dpd_noncanon = |declet_noncanon;
      dpd_zero = dpd_lead == 4'd0 && raw_r[COEF_CONTINUATION_W_D128-1:0] == '0;
    end else begin
      dpd_biased = BIASED_EXP_W_D128'({
        dpd_exp_top, raw_r[COEF_CONTINUATION_W_D64+:EXP_CONTINUATION_W_D64]
      });
      dpd_payload = COEF_W'(declet_digits[DECLETS_D64-1:0]);
      dpd_noncanon = |declet_noncanon[DECLETS_D64-1:0];
      dpd_zero = dpd_lead == 4'd0 && raw_r[COEF_CONTINUATION_W_D64-1:0] == '0;
    end
    dpd_coef = dpd_payload;
    dpd_coef[(i_d128?DIGITS-1 : DIGITS_D64-1)*4+:4] = dpd_lead;
  end

  // BID decode
  logic  [BIASED_EXP_W_D128-1:0] bid_biased;
  logic  [   BID_COEF_W_D64-1:0] bid64_value;
  logic                          bid_coef_over;
  logic                          bid_payload_over;
  logic                          bid_zero;
  coef_t                         bid_coef;

  always_comb begin
    bid64_value = large_form ? {3'b100, raw_r[BID_LARGE_W_D64-1:0]} :
        {1'b0, raw_r[BID_SMALL_W_D64-1:0]};
    if (i_d128) begin
      bid_biased = large_form ? raw_r[BID_LARGE_W_D128+:BIASED_EXP_W_D128] :
          raw_r[BID_SMALL_W_D128+:BIASED_EXP_W_D128];
      bid_coef_over = large_form || raw_r[BID_SMALL_W_D128-1:0] > COEF_MAX_D128;
      bid_payload_over = raw_r[COEF_CONTINUATION_W_D128-1:0] > PAYLOAD_MAX_D128;
      bid_zero = raw_r[BID_SMALL_W_D128-1:0] == '0;
      bid_coef = '0;
    end else begin
      bid_biased = BIASED_EXP_W_D128'(large_form ? raw_r[BID_LARGE_W_D64+:BIASED_EXP_W_D64] :
          raw_r[BID_SMALL_W_D64+:BIASED_EXP_W_D64]);
      bid_coef_over = bid64_value > COEF_MAX_D64;
      bid_payload_over = raw_r[COEF_CONTINUATION_W_D64-1:0] > PAYLOAD_MAX_D64;
      bid_zero = bid64_value == '0;
      bid_coef = COEF_W'(bid64_coef);
    end
  end

  // binary64 source
  logic [ B64_EXP_W-1:0] b64_biased;
  logic [B64_FRAC_W-1:0] b64_trailing;
  exp_t                  b64_exp;

  always_comb begin
    b64_biased = i_b64_image[B64_FRAC_W+:B64_EXP_W];
    b64_trailing = i_b64_image[B64_FRAC_W-1:0];
    b64_exp = EXP_W'(b64_biased == '0 ? B64_EXP_W'(1) : b64_biased) - EXP_W'(B64_BIAS + B64_FRAC_W);
  end

  // operand classification
  logic [BIASED_EXP_W_D128-1:0] biased;
  dec_t                         decoded;

  always_comb begin
    biased = i_bid ? bid_biased : dpd_biased;
    decoded.sign = sign;
    decoded.exp = '0;
    decoded.coef = '0;
    o_wide = 1'b0;
    if (i_int) begin
      decoded.sign = i_int_sign;
      decoded.cls = i_int_zero ? CLS_ZERO : CLS_FINITE;
      decoded.noncanon = 1'b0;
      o_wide = 1'b1;
    end else if (i_b64) begin
      decoded.sign = i_b64_image[B64_W-1];
      decoded.noncanon = 1'b0;
      if (b64_biased == '1 && b64_trailing == '0) begin
        decoded.cls = CLS_INF;
      end else if (b64_biased == '1) begin
        decoded.cls = b64_trailing[B64_QUIET_BIT] ? CLS_QNAN : CLS_SNAN;
        o_wide = 1'b1;
      end else if (b64_biased == '0 && b64_trailing == '0) begin
        decoded.cls = CLS_ZERO;
      end else begin
        decoded.cls = CLS_FINITE;
        decoded.exp = b64_exp & ~exp_t'(FINE_STEP - 1);
        o_wide = 1'b1;
      end
    end else if (special && !combination[0]) begin
      decoded.cls = CLS_INF;
      decoded.noncanon = inf_extra_bits;
    end else if (special) begin
      decoded.cls = signaling ? CLS_SNAN : CLS_QNAN;
      if (!i_bid) decoded.coef = dpd_payload;
      else if (!bid_payload_over) decoded.coef = bid_coef;
      decoded.noncanon = nan_extra_bits | (i_bid ? bid_payload_over : dpd_noncanon);
      o_wide = i_bid && i_d128 && !bid_payload_over;
    end else begin
      decoded.exp = EXP_W'(biased) - EXP_W'(i_d128 ? BIAS_D128 : BIAS_D64);
      if (!i_bid) decoded.coef = dpd_coef;
      else if (!bid_coef_over) decoded.coef = bid_coef;
      if (i_bid) decoded.cls = (bid_zero || bid_coef_over) ? CLS_ZERO : CLS_FINITE;
      else decoded.cls = dpd_zero ? CLS_ZERO : CLS_FINITE;
      decoded.noncanon = i_bid ? bid_coef_over : dpd_noncanon;
      o_wide = i_bid && i_d128 && !bid_coef_over;
    end
  end

  // output register
  dec_t dec_r;

  always_ff @(posedge i_clk) begin
    if (i_load) dec_r <= decoded;
  end

  assign o_raw = raw_r;
  assign o_dec = dec_r;

endmodule
