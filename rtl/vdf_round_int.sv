module vdf_round_int
  import vdf_pkg::*;
  import vdf_round_pkg::*;
(
    input  kind_e  i_kind,
    input  logic   i_convert,
    input  logic   i_unsigned,
    input  logic   i_packed_high,
    input  logic   i_sign,
    input  logic   i_special,
    input  logic   i_too_wide,
    input  bcd_t   i_kept,
    input  logic   i_increment,
    input  logic   i_dropped,
    input  int_t   i_int_val,
    output flags_t o_flags,
    output data_t  o_data,
    output logic   o_from_bin,
    output logic   o_negate
);

  // largest magnitudes, in BCD
  localparam bcd_t UNSIGNED_MAX = bcd_t'(80'h18446744073709551615);
  localparam bcd_t SIGNED_POSITIVE_MAX = bcd_t'(76'h9223372036854775807);
  localparam bcd_t SIGNED_NEGATIVE_MAX = bcd_t'(76'h9223372036854775808);

  localparam int_t UNSIGNED_INVALID = '0;
  localparam int_t SIGNED_INVALID = {1'b1, {(INT_W - 1) {1'b0}}};

  localparam logic [PACKED_SIGN_W-1:0] SIGN_PLUS = 4'hc;
  localparam logic [PACKED_SIGN_W-1:0] SIGN_MINUS = 4'hd;

  // range of the rounded magnitude
  bcd_t limit;
  logic below;
  logic equal;
  logic fits;
  logic invalid;
  logic convert;

  always_comb begin
    if (i_unsigned) limit = i_sign ? '0 : UNSIGNED_MAX;
    else limit = i_sign ? SIGNED_NEGATIVE_MAX : SIGNED_POSITIVE_MAX;
  end

  assign below   = i_kept < limit;
  assign equal   = i_kept == limit;
  assign fits    = below || (equal && !i_increment);

  assign convert = i_kind == KIND_INT && i_convert;
  assign invalid = i_special || i_too_wide || !fits;

  always_comb begin
    o_flags = '0;
    o_flags[FLAG_INVALID] = convert && invalid;
    o_flags[FLAG_INEXACT] = convert && !invalid && i_dropped;
  end

  assign o_from_bin = convert && !invalid;
  assign o_negate   = convert && i_sign && !i_unsigned;

  // result image
  always_comb begin
    case (i_kind)
      KIND_INT: begin
        if (!i_convert) o_data = DATA_W'(i_int_val);
        else if (!invalid) o_data = '0;
        else o_data = DATA_W'(i_unsigned ? UNSIGNED_INVALID : SIGNED_INVALID);
      end
      KIND_STATUS: o_data = DATA_W'(i_int_val);
      KIND_PACKED: begin
        if (i_packed_high) o_data = DATA_W'(i_kept[4*PACKED_LOW_DIGITS+:4*PACKED_HIGH_DIGITS]);
        else o_data = {i_kept[4*PACKED_LOW_DIGITS-1:0], i_sign ? SIGN_MINUS : SIGN_PLUS};
      end
      default: o_data = '0;
    endcase
  end

`ifndef SYNTHESIS
  always_comb begin
    a_flags_of_conversion : assert (convert || o_flags == '0);
    a_from_bin_clean : assert (!o_from_bin || o_data == '0);
  end
`endif

endmodule
