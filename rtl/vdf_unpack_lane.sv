module vdf_unpack_lane
  import vdf_pkg::*;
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
    output data_t o_raw,
    output logic  o_wide,
    output dec_t  o_dec
);

  localparam int BID64_W = 54;
  localparam int NUM_DECLETS = (DIGITS - 1) / 3;
  localparam int NUM_DECLETS_D64 = (DIGITS_D64 - 1) / 3;
  localparam int BIASED_W = 14;

  // largest canonical coefficient and payload
  localparam logic [53:0] COEF_MAX_D64 = 54'h2386f26fc0ffff;
  localparam logic [49:0] PAYLOAD_MAX_D64 = 50'h38d7ea4c67fff;
  localparam logic [112:0] COEF_MAX_D128 = 113'h1ed09bead87c0378d8e63ffffffff;
  localparam logic [109:0] PAYLOAD_MAX_D128 = 110'h314dc6448d9338c15b09ffffffff;

  // BID coefficient or payload
  function automatic logic [BID64_W-1:0] bid64_binary(logic [4:0] combination, logic [52:0] low);
    if (combination == 5'b11111) return BID64_W'(low[49:0]);
    else if (combination[4:3] == 2'b11) return {3'b100, low[50:0]};
    else return BID64_W'(low);
  endfunction

  // stage 1
  data_t                    raw_r;
  logic  [4*DIGITS_D64-1:0] bid64_coef;

  always_ff @(posedge i_clk) begin
    if (i_valid) raw_r <= i_opnd;
  end

  vdf_bid_to_bcd #(
      .BIN_W     (BID64_W),
      .NUM_DIGITS(DIGITS_D64)
  ) u_convert (
      .i_clk     (i_clk),
      .i_en      (i_valid),
      .i_bin     (bid64_binary(i_opnd[62:58], i_opnd[52:0])),
      .i_plus_one(1'b0),
      .o_bcd     (bid64_coef)
  );

  // sign and combination field
  logic       sign;
  logic [4:0] combination;
  logic       special;
  logic       large_form;
  logic       signaling;
  logic       nan_extra_bits;
  logic       inf_extra_bits;

  always_comb begin
    sign = i_d128 ? raw_r[127] : raw_r[63];
    combination = i_d128 ? raw_r[126:122] : raw_r[62:58];
    special = combination[4:1] == 4'b1111;
    large_form = combination[4:3] == 2'b11;
    signaling = i_d128 ? raw_r[121] : raw_r[57];
    nan_extra_bits = i_d128 ? |raw_r[120:110] : |raw_r[56:50];
    inf_extra_bits = i_d128 ? |raw_r[121:0] : |raw_r[57:0];
  end

  // DPD decode
  logic [NUM_DECLETS-1:0][11:0] declet_digits;
  logic [NUM_DECLETS-1:0]       declet_noncanon;

  for (genvar k = 0; k < NUM_DECLETS; k++) begin : g_declet
    vdf_dpd_decode u_decode (
        .i_declet  (raw_r[10*k+:10]),
        .o_digits  (declet_digits[k]),
        .o_noncanon(declet_noncanon[k])
    );
  end

  logic  [         1:0] dpd_exp_top;
  logic  [         3:0] dpd_lead;
  logic  [BIASED_W-1:0] dpd_biased;
  coef_t                dpd_coef;
  coef_t                dpd_payload;
  logic                 dpd_noncanon;
  logic                 dpd_zero;

  always_comb begin
    dpd_exp_top = large_form ? combination[2:1] : combination[4:3];
    dpd_lead = large_form ? {3'b100, combination[0]} : {1'b0, combination[2:0]};
    if (i_d128) begin
      dpd_biased = {dpd_exp_top, raw_r[121:110]};
      dpd_payload = {4'd0, declet_digits};
      dpd_noncanon = |declet_noncanon;
      dpd_zero = dpd_lead == 4'd0 && raw_r[109:0] == '0;
    end else begin
      dpd_biased = BIASED_W'({dpd_exp_top, raw_r[57:50]});
      dpd_payload = COEF_W'(declet_digits[NUM_DECLETS_D64-1:0]);
      dpd_noncanon = |declet_noncanon[NUM_DECLETS_D64-1:0];
      dpd_zero = dpd_lead == 4'd0 && raw_r[49:0] == '0;
    end
    dpd_coef = dpd_payload;
    dpd_coef[(i_d128?DIGITS-1 : DIGITS_D64-1)*4+:4] = dpd_lead;
  end

  // BID decode
  logic  [BIASED_W-1:0] bid_biased;
  logic  [        53:0] bid64_value;
  logic                 bid_coef_over;
  logic                 bid_payload_over;
  logic                 bid_zero;
  coef_t                bid_coef;

  always_comb begin
    bid64_value = large_form ? {3'b100, raw_r[50:0]} : {1'b0, raw_r[52:0]};
    if (i_d128) begin
      bid_biased = large_form ? raw_r[124:111] : raw_r[126:113];
      bid_coef_over = large_form || raw_r[112:0] > COEF_MAX_D128;
      bid_payload_over = raw_r[109:0] > PAYLOAD_MAX_D128;
      bid_zero = raw_r[112:0] == '0;
      bid_coef = '0;
    end else begin
      bid_biased = BIASED_W'(large_form ? raw_r[60:51] : raw_r[62:53]);
      bid_coef_over = bid64_value > COEF_MAX_D64;
      bid_payload_over = raw_r[49:0] > PAYLOAD_MAX_D64;
      bid_zero = bid64_value == '0;
      bid_coef = COEF_W'(bid64_coef);
    end
  end

  // operand classification
  logic [BIASED_W-1:0] biased;
  dec_t                decoded;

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
