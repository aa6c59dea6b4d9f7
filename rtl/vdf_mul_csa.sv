module vdf_mul_csa #(
    parameter int NUM_DIGITS = 68
) (
    input  logic [4*NUM_DIGITS-1:0] i_x,
    input  logic [4*NUM_DIGITS-1:0] i_y,
    input  logic [4*NUM_DIGITS-1:0] i_z,
    output logic [4*NUM_DIGITS-1:0] o_sum,
    output logic [4*NUM_DIGITS-1:0] o_double,
    output logic                    o_overflow
);

  // 4221 to 5211 recoding
  function automatic logic [3:0] to_5211(logic [3:0] code);
    logic [3:0] value;
    value = {code[3], 2'b00} + {2'b00, code[2], 1'b0} + {2'b00, code[1], 1'b0} + {3'b000, code[0]};
    case (value)
      4'd1: to_5211 = 4'b0001;
      4'd2: to_5211 = 4'b0011;
      4'd3: to_5211 = 4'b0101;
      4'd4: to_5211 = 4'b0111;
      4'd5: to_5211 = 4'b1000;
      4'd6: to_5211 = 4'b1001;
      4'd7: to_5211 = 4'b1011;
      4'd8: to_5211 = 4'b1101;
      4'd9: to_5211 = 4'b1111;
      default: to_5211 = 4'b0000;
    endcase
  endfunction

  logic [4*NUM_DIGITS-1:0] carry;
  logic [4*NUM_DIGITS-1:0] recoded;

  // bitwise full adders
  assign o_sum = i_x ^ i_y ^ i_z;
  assign carry = (i_x & i_y) | (i_x & i_z) | (i_y & i_z);

  // carry doubled into 4221
  for (genvar i = 0; i < NUM_DIGITS; i++) begin : g_double
    assign recoded[4*i+:4] = to_5211(carry[4*i+:4]);
    if (i == 0) begin : g_first
      assign o_double[3:0] = {recoded[2:0], 1'b0};
    end else begin : g_rest
      assign o_double[4*i+:4] = {recoded[4*i+:3], recoded[4*i-1]};
    end
  end

  // Every vector of the tree stays below the final product, so the weight-5 bit of the top digit is
  // never set in fault-free operation. It leaves as an error instead of being dropped.
  assign o_overflow = recoded[4*NUM_DIGITS-1];

endmodule
