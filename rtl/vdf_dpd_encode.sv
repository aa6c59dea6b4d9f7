module vdf_dpd_encode
  import vdf_pkg::*;
(
    input logic [4*DECLET_DIGITS-1:0] i_bcd,
    output logic [DECLET_W-1:0] o_declet
);

  digit_t hundreds;
  digit_t tens;
  digit_t ones;
  logic [DECLET_DIGITS-1:0] big_digits;

  assign hundreds   = i_bcd[11:8];
  assign tens       = i_bcd[7:4];
  assign ones       = i_bcd[3:0];
  assign big_digits = {hundreds[3], tens[3], ones[3]};

  // canonical declets, IEEE 754-2008 section 3.5.2, keyed by the large digits
  always_comb begin
    case (big_digits)
      3'b000:  o_declet = {hundreds[2:0], tens[2:0], 1'b0, ones[2:0]};
      3'b001:  o_declet = {hundreds[2:0], tens[2:0], 1'b1, 2'b00, ones[0]};
      3'b010:  o_declet = {hundreds[2:0], ones[2:1], tens[0], 1'b1, 2'b01, ones[0]};
      3'b011:  o_declet = {hundreds[2:0], 2'b10, tens[0], 1'b1, 2'b11, ones[0]};
      3'b100:  o_declet = {ones[2:1], hundreds[0], tens[2:0], 1'b1, 2'b10, ones[0]};
      3'b101:  o_declet = {tens[2:1], hundreds[0], 2'b01, tens[0], 1'b1, 2'b11, ones[0]};
      3'b110:  o_declet = {ones[2:1], hundreds[0], 2'b00, tens[0], 1'b1, 2'b11, ones[0]};
      default: o_declet = {2'b00, hundreds[0], 2'b11, tens[0], 1'b1, 2'b11, ones[0]};
    endcase
  end

endmodule
