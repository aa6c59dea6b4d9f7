module vdf_residue
  import vdf_pkg::*;
  import vdf_residue_pkg::*;
#(
    parameter int NUM_DIGITS = 34,
    parameter bit CODE_4221  = 1'b0
) (
    input  logic     [4*NUM_DIGITS-1:0] i_digits,
    output residue_t                    o_residue
);

  localparam int LEVELS = NUM_DIGITS > 1 ? $clog2(NUM_DIGITS) : 0;
  localparam int LEAVES = 1 << LEVELS;

  // slots past the digit count stay zero
  /* verilator lint_off UNUSEDSIGNAL */
  residue_t node[LEVELS+1][LEAVES]  /* verilator split_var */;
  /* verilator lint_on UNUSEDSIGNAL */

  // digit residues
  for (genvar i = 0; i < LEAVES; i++) begin : g_leaf
    if (i >= NUM_DIGITS) begin : g_pad
      assign node[0][i] = '0;
    end else if (CODE_4221) begin : g_4221
      assign node[0][i] = code4221_digit_residue(i_digits[4*i+:4]);
    end else begin : g_bcd
      assign node[0][i] = bcd_digit_residue(i_digits[4*i+:4]);
    end
  end

  // pairwise sums modulo 9
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    for (genvar i = 0; i < (LEAVES >> (level + 1)); i++) begin : g_node
      assign node[level+1][i] = mod9_add(node[level][2*i], node[level][2*i+1]);
    end
    for (genvar i = LEAVES >> (level + 1); i < LEAVES; i++) begin : g_idle
      assign node[level+1][i] = '0;
    end
  end

  assign o_residue = node[LEVELS][0];

endmodule
