module vdf_dpd_decode
  import vdf_pkg::*;
(
    input  logic [       DECLET_W-1:0] i_declet,
    output logic [4*DECLET_DIGITS-1:0] o_digits,
    output logic                       o_noncanon
);

  logic p, q, r, s, t, u, v, w, x, y;

  assign {p, q, r, s, t, u, v, w, x, y} = i_declet;

  always_comb begin
    o_noncanon = 1'b0;
    if (!v) begin
      o_digits = {1'b0, p, q, r, 1'b0, s, t, u, 1'b0, w, x, y};
    end else begin
      case ({
        w, x
      })
        2'b00: o_digits = {1'b0, p, q, r, 1'b0, s, t, u, 3'b100, y};
        2'b01: o_digits = {1'b0, p, q, r, 3'b100, u, 1'b0, s, t, y};
        2'b10: o_digits = {3'b100, r, 1'b0, s, t, u, 1'b0, p, q, y};
        default: begin
          case ({
            s, t
          })
            2'b00: o_digits = {3'b100, r, 3'b100, u, 1'b0, p, q, y};
            2'b01: o_digits = {3'b100, r, 1'b0, p, q, u, 3'b100, y};
            2'b10: o_digits = {1'b0, p, q, r, 3'b100, u, 3'b100, y};
            // With three large digits p and q carry nothing, and the 24 declets that set either
            // are the non-canonical ones.
            default: begin
              o_digits   = {3'b100, r, 3'b100, u, 3'b100, y};
              o_noncanon = p | q;
            end
          endcase
        end
      endcase
    end
  end

endmodule
