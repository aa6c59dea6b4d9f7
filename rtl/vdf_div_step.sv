module vdf_div_step
  import vdf_pkg::*;
  import vdf_div_pkg::*;
(
    input  frame_t                   i_residual,
    input  work_t                    i_base,
    input  logic   [WORK_DIGITS-1:0] i_pointer,
    input  steer_t                   i_steer,
    output frame_t                   o_residual,
    output digit_t                   o_top,
    output logic   [ TRANSFER_W-1:0] o_carry
);

  localparam int SUM_W = $bits(column_t);

  function automatic column_t pick(logic subtract, logic add, logic [3:0] value);
    column_t magnitude;
    magnitude = column_t'(value);
    return (subtract ? -magnitude : '0) | (add ? magnitude : '0);
  endfunction

  // multiples without carry chains
  column_t high[WORK_DIGITS];
  column_t low[WORK_DIGITS];
  column_t square[WORK_DIGITS];

  for (genvar i = 0; i < WORK_DIGITS; i++) begin : g_multiple
    logic [3:0] digit;
    logic [3:0] below;
    logic [3:0] once;
    logic [3:0] twice;
    logic [3:0] five;
    logic [3:0] ten;
    logic [4:0] doubled;
    column_t five_term;
    column_t ten_term;
    column_t one_term;
    column_t two_term;

    assign digit = i_base[4*i+:4];
    assign below = i > 0 ? i_base[4*(i-1)+:4] : 4'd0;
    assign doubled = {digit, 1'b0};
    assign once = digit;
    assign twice = (doubled >= 5'd10 ? 4'(doubled - 5'd10) : doubled[3:0]) +
        {3'b000, below >= 4'd5};
    assign five = (digit[0] ? 4'd5 : 4'd0) + {1'b0, below[3:1]};
    assign ten = below;

    assign five_term = pick(i_steer.five_subtract, i_steer.five_add, five);
    assign ten_term = pick(i_steer.ten_subtract, i_steer.ten_add, ten);
    assign one_term = pick(i_steer.one_subtract, i_steer.one_add, once);
    assign two_term = pick(i_steer.two_subtract, i_steer.two_add, twice);
    assign high[i] = five_term | ten_term;
    assign low[i] = one_term | two_term;

    // square root subtracts s*s
    if (i == 0) begin : g_low
      assign square[i] = i_pointer[i] ? -column_t'(i_steer.square_ones) : '0;
    end else begin : g_rest
      assign square[i] = (i_pointer[i] ? -column_t'(i_steer.square_ones) : '0) |
          (i_pointer[i-1] ? -column_t'(i_steer.square_tens) : '0);
    end
  end

  // ten times the residual
  logic signed [3:0] shifted[WORK_DIGITS];

  assign shifted[0] = 4'sd0;

  for (genvar i = 1; i < WORK_DIGITS; i++) begin : g_shift
    assign shifted[i] = $signed(i_residual[4*(i-1)+:4]);
  end

  // signed-digit column sums
  column_t sum[WORK_DIGITS];
  transfer_t transfer[WORK_DIGITS+1];
  digit_t digit_out[WORK_DIGITS];

  assign transfer[0] = '0;

  for (genvar i = 0; i < WORK_DIGITS; i++) begin : g_add
    assign sum[i] = SUM_W'(shifted[i]) + high[i] + low[i] + square[i];
    assign transfer[i+1] = column_transfer(sum[i]);
    assign digit_out[i] = column_digit(sum[i], transfer[i]);
  end

  for (genvar i = 0; i < FRAME_DIGITS; i++) begin : g_out
    assign o_residual[4*i+:4] = digit_out[i];
  end

  // top digit and transfer
  assign o_top   = digit_out[WORK_DIGITS-1];
  assign o_carry = transfer[WORK_DIGITS];

endmodule
