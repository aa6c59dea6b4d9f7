module vdf_div_step
  import vdf_div_pkg::*;
(
    input  frame_t                   i_residual,
    input  logic                     i_shift,
    input  work_t                    i_base,
    input  logic   [WORK_DIGITS-1:0] i_pointer,
    input  logic   [  DIGIT_MAX-1:0] i_positive_select,
    input  logic   [  DIGIT_MAX-1:0] i_negative_select,
    output frame_t                   o_residual,
    output logic                     o_overflow
);

  localparam int SUM_W = 6;

  // digit products split into tens and ones, so each column of a multiple is at most 17
  function automatic logic [7:0] digit_product(logic [3:0] digit, logic [3:0] factor);
    logic [6:0] product;
    logic [3:0] tens;
    product = 7'(digit * factor);
    tens = '0;
    for (int t = 1; t <= 8; t++) if (product >= 7'(10 * t)) tens = 4'(t);
    return {tens, 4'(product - 7'(10 * tens))};
  endfunction

  // Every multiple k*base is formed in parallel with the digit selection, which then only
  // steers one of them into the adder. The square root adds k*k at the new digit position for a
  // positive digit and subtracts it for a negative one, with the pointer clear for a divide.
  typedef logic signed [SUM_W-1:0] column_t;

  column_t subtrahend[DIGIT_MAX][WORK_DIGITS];
  column_t addend[DIGIT_MAX][WORK_DIGITS];

  for (genvar k = 0; k < DIGIT_MAX; k++) begin : g_multiple
    localparam int SQUARE = (k + 1) * (k + 1);
    localparam logic [3:0] SQUARE_ONES = 4'(SQUARE % 10);
    localparam logic [3:0] SQUARE_TENS = 4'(SQUARE / 10);
    logic [3:0] tens[WORK_DIGITS];
    logic [3:0] ones[WORK_DIGITS];

    for (genvar i = 0; i < WORK_DIGITS; i++) begin : g_column
      column_t product;
      column_t square;
      assign {tens[i], ones[i]} = digit_product(i_base[4*i+:4], 4'(k + 1));
      if (i == 0) begin : g_low
        assign product = column_t'(ones[i]);
        assign square  = i_pointer[i] ? column_t'(SQUARE_ONES) : '0;
      end else begin : g_rest
        assign product = column_t'(ones[i]) + column_t'(tens[i-1]);
        assign square = (i_pointer[i] ? column_t'(SQUARE_ONES) : '0) +
            (i_pointer[i-1] ? column_t'(SQUARE_TENS) : '0);
      end
      assign subtrahend[k][i] = -(product + square);
      assign addend[k][i] = product - square;
    end
  end

  // shifted residual
  logic signed [3:0] shifted[WORK_DIGITS];

  for (genvar i = 0; i < WORK_DIGITS; i++) begin : g_shift
    if (i == 0) begin : g_low
      assign shifted[i] = i_shift ? 4'sd0 : $signed(i_residual[3:0]);
    end else if (i == WORK_DIGITS - 1) begin : g_top
      assign shifted[i] = i_shift ? $signed(i_residual[4*(i-1)+:4]) : 4'sd0;
    end else begin : g_mid
      assign shifted[i] = $signed(i_shift ? i_residual[4*(i-1)+:4] : i_residual[4*i+:4]);
    end
  end

  // Each column sum lies in -24..24 and is split into a transfer in -2..2 and a digit in -5..5,
  // so the new digit stays in -7..7 and no carry moves further than one column.
  column_t chosen[WORK_DIGITS];
  column_t sum[WORK_DIGITS];
  logic signed [2:0] transfer[WORK_DIGITS+1];
  column_t interim[WORK_DIGITS];
  column_t digit_out[WORK_DIGITS];

  assign transfer[0] = '0;

  for (genvar i = 0; i < WORK_DIGITS; i++) begin : g_add
    always_comb begin
      chosen[i] = '0;
      for (int k = 0; k < DIGIT_MAX; k++) begin
        chosen[i] = chosen[i] | (i_positive_select[k] ? subtrahend[k][i] : '0) |
            (i_negative_select[k] ? addend[k][i] : '0);
      end
    end
    assign sum[i] = SUM_W'(shifted[i]) + chosen[i];
    always_comb begin
      if (sum[i] >= 6'sd15) transfer[i+1] = 3'sd2;
      else if (sum[i] >= 6'sd5) transfer[i+1] = 3'sd1;
      else if (sum[i] >= -6'sd4) transfer[i+1] = 3'sd0;
      else if (sum[i] >= -6'sd14) transfer[i+1] = -3'sd1;
      else transfer[i+1] = -3'sd2;
    end
    assign interim[i]   = sum[i] - SUM_W'(transfer[i+1]) * 6'sd10;
    assign digit_out[i] = interim[i] + SUM_W'(transfer[i]);
  end

  for (genvar i = 0; i < FRAME_DIGITS; i++) begin : g_out
    assign o_residual[4*i+:4] = digit_out[i][3:0];
  end

  assign o_overflow = digit_out[WORK_DIGITS-1] != '0 || transfer[WORK_DIGITS] != '0;

endmodule
