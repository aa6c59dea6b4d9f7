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

  // The digit values are summed modulo 63, a multiple of 9, because 2^6 is 1 modulo 63: a carry-save
  // level then keeps six bits by rotating its carries, and only the last two words need an adder.
  localparam int WORD_W = 6;
  localparam int TERMS = NUM_DIGITS < 2 ? 2 : NUM_DIGITS;

  typedef logic [WORD_W-1:0] word_t;

  function automatic int count_after(int levels);
    int count;
    count = TERMS;
    for (int l = 0; l < levels; l++) count = count / 3 * 2 + count % 3;
    return count;
  endfunction

  function automatic int level_total();
    int count;
    int levels;
    count  = TERMS;
    levels = 0;
    while (count > 2) begin
      count = count / 3 * 2 + count % 3;
      levels++;
    end
    return levels;
  endfunction

  localparam int LEVELS = level_total();

  // slots past the live count of a level stay zero
  /* verilator lint_off UNUSEDSIGNAL */
  word_t terms[LEVELS+1][TERMS]  /* verilator split_var */;
  /* verilator lint_on UNUSEDSIGNAL */

  // digit values
  for (genvar i = 0; i < TERMS; i++) begin : g_digit
    if (i >= NUM_DIGITS) begin : g_pad
      assign terms[0][i] = '0;
    end else if (CODE_4221) begin : g_4221
      digit_t code;
      assign code = i_digits[4*i+:4];
      assign terms[0][i] = {
        2'b00,
        code[3] & code[2] & code[1],
        code[3] ^ (code[2] & code[1]),
        code[2] ^ code[1],
        code[0]
      };
    end else begin : g_bcd
      assign terms[0][i] = {2'b00, i_digits[4*i+:4]};
    end
  end

  // 3:2 levels with end-around carries
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int COUNT = count_after(l);
    localparam int GROUPS = COUNT / 3;
    localparam int NEXT = count_after(l + 1);

    for (genvar g = 0; g < GROUPS; g++) begin : g_csa
      word_t x;
      word_t y;
      word_t z;
      word_t carry;
      assign x = terms[l][3*g];
      assign y = terms[l][3*g+1];
      assign z = terms[l][3*g+2];
      assign carry = (x & y) | (x & z) | (y & z);
      assign terms[l+1][2*g] = x ^ y ^ z;
      assign terms[l+1][2*g+1] = {carry[WORD_W-2:0], carry[WORD_W-1]};
    end

    for (genvar r = 0; r < COUNT - 3 * GROUPS; r++) begin : g_carry_over
      assign terms[l+1][2*GROUPS+r] = terms[l][3*GROUPS+r];
    end

    for (genvar u = NEXT; u < TERMS; u++) begin : g_idle
      assign terms[l+1][u] = '0;
    end
  end

  // last add modulo 63, then 8 is -1 modulo 9
  logic [WORD_W:0] total;
  word_t folded;

  assign total = {1'b0, terms[LEVELS][0]} + {1'b0, terms[LEVELS][1]};
  assign folded = total[WORD_W-1:0] + word_t'(total[WORD_W]);
  assign o_residue = mod9_sub(residue_t'(folded[2:0]), residue_t'(folded[WORD_W-1:3]));

endmodule
