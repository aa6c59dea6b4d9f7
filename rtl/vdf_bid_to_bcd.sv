module vdf_bid_to_bcd
  import vdf_unpack_pkg::*;
#(
    parameter int BIN_W = 113,
    parameter int NUM_DIGITS = 34
) (
    input  logic                    i_clk,
    input  logic                    i_en,
    input  logic [       BIN_W-1:0] i_bin,
    input  logic                    i_plus_one,
    output logic [4*NUM_DIGITS-1:0] o_bcd
);

  localparam int SUM_W = $clog2(9 * BIN_W + 2);
  localparam int HIGH_W = SUM_W - LOW_TABLE_W;

  // table size check
  if (BIN_W > CONVERT_BIN_W || NUM_DIGITS > CONVERT_DIGITS || HIGH_W > HIGH_TABLE_W) begin : g_width_check
    $error("the converter is wider than the tables of vdf_unpack_pkg");
  end

  localparam weight_t WEIGHTS = pow2_weights();
  localparam high_table_t HIGH_TABLE = high_digits();
  localparam low_table_t LOW_TABLE = low_digits();

  // column sums
  logic [NUM_DIGITS-1:0][SUM_W-1:0] column_sum;

  always_comb begin
    for (int d = 0; d < NUM_DIGITS; d++) begin
      column_sum[d] = (d == 0) ? SUM_W'(i_plus_one) : '0;
      for (int k = 0; k < BIN_W; k++) begin
        column_sum[d] = column_sum[d] + SUM_W'(WEIGHTS[k][4*d+:4] & {4{i_bin[k]}});
      end
    end
  end

  logic [NUM_DIGITS-1:0][SUM_W-1:0] column_sum_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      column_sum_r <= column_sum;
    end
  end

  // column sum halves from tables
  logic [NUM_DIGITS-1:0][HIGH_W-1:0] high_part;
  logic [NUM_DIGITS-1:0][LOW_TABLE_W-1:0] low_part;
  logic [NUM_DIGITS-1:0][HIGH_ENTRY_W-1:0] high_bcd;
  logic [NUM_DIGITS-1:0][LOW_ENTRY_W-1:0] low_bcd;
  logic [NUM_DIGITS-1:0][5:0] position_sum;
  logic [NUM_DIGITS-1:0][1:0] position_tens;
  logic [NUM_DIGITS-1:0][3:0] position_units;
  logic [NUM_DIGITS-1:0][3:0] digit_sum;

  always_comb begin
    for (int d = 0; d < NUM_DIGITS; d++) begin
      high_part[d] = HIGH_W'(column_sum_r[d] >> LOW_TABLE_W);
      low_part[d]  = column_sum_r[d][LOW_TABLE_W-1:0];
      high_bcd[d]  = HIGH_TABLE[high_part[d]];
      low_bcd[d]   = LOW_TABLE[low_part[d]];
    end

    for (int d = 0; d < NUM_DIGITS; d++) begin
      position_sum[d] = 6'(high_bcd[d][3:0]) + 6'(low_bcd[d][3:0]);
      if (d >= 1) begin
        position_sum[d] = position_sum[d] + 6'(high_bcd[d-1][7:4]) + 6'(low_bcd[d-1][5:4]);
      end
      if (d >= 2) begin
        position_sum[d] = position_sum[d] + 6'(high_bcd[d-2][11:8]);
      end
      position_tens[d] = (position_sum[d] >= 6'd30) ? 2'd3 :
                         (position_sum[d] >= 6'd20) ? 2'd2 :
                         (position_sum[d] >= 6'd10) ? 2'd1 : 2'd0;
      position_units[d] = 4'(position_sum[d] - 6'(position_tens[d]) * 6'd10);
    end

    for (int d = 0; d < NUM_DIGITS; d++) begin
      digit_sum[d] = position_units[d] + ((d == 0) ? 4'd0 : 4'(position_tens[d-1]));
    end
  end

  // decimal carry chain
  logic [NUM_DIGITS-1:0] generate_carry;
  logic [NUM_DIGITS-1:0] propagate_carry;
  logic [NUM_DIGITS-1:0] carry_in;

  logic [NUM_DIGITS-1:0] group_generate;
  logic [NUM_DIGITS-1:0] group_propagate;

  always_comb begin
    for (int d = 0; d < NUM_DIGITS; d++) begin
      generate_carry[d]  = digit_sum[d] >= 4'd10;
      propagate_carry[d] = digit_sum[d] == 4'd9;
    end

    group_generate  = generate_carry;
    group_propagate = propagate_carry;
    for (int span = 1; span < NUM_DIGITS; span = 2 * span) begin
      for (int d = NUM_DIGITS - 1; d >= span; d--) begin
        group_generate[d]  = group_generate[d] | (group_propagate[d] & group_generate[d-span]);
        group_propagate[d] = group_propagate[d] & group_propagate[d-span];
      end
    end
    carry_in = {group_generate[NUM_DIGITS-2:0], 1'b0};
  end

  always_comb begin
    for (int d = 0; d < NUM_DIGITS; d++) begin
      if (generate_carry[d]) o_bcd[4*d+:4] = digit_sum[d] - 4'd10 + 4'(carry_in[d]);
      else if (propagate_carry[d] && carry_in[d]) o_bcd[4*d+:4] = 4'd0;
      else o_bcd[4*d+:4] = digit_sum[d] + 4'(carry_in[d]);
    end
  end

endmodule
