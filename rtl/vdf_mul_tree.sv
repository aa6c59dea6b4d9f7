module vdf_mul_tree #(
    parameter int NUM_IN = 36,
    parameter int NUM_DIGITS = 68
) (
    input  logic [      NUM_IN-1:0][4*NUM_DIGITS-1:0] i_terms,
    output logic [4*NUM_DIGITS-1:0]                   o_sum,
    output logic [4*NUM_DIGITS-1:0]                   o_double,
    output logic                                      o_overflow
);

  function automatic int count_after(int levels);
    int count;
    count = NUM_IN;
    for (int l = 0; l < levels; l++) count = count / 3 * 2 + count % 3;
    return count;
  endfunction

  function automatic int level_total();
    int count;
    int levels;
    count  = NUM_IN;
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
  logic [NUM_IN-1:0][4*NUM_DIGITS-1:0] terms[LEVELS+1];
  /* verilator lint_on UNUSEDSIGNAL */

  logic [NUM_IN-1:0] overflow[LEVELS];

  assign terms[0] = i_terms;

  // 3:2 levels
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int COUNT = count_after(l);
    localparam int GROUPS = COUNT / 3;
    localparam int NEXT = count_after(l + 1);

    for (genvar g = 0; g < GROUPS; g++) begin : g_csa
      vdf_mul_csa #(
          .NUM_DIGITS(NUM_DIGITS)
      ) u_csa (
          .i_x       (terms[l][3*g]),
          .i_y       (terms[l][3*g+1]),
          .i_z       (terms[l][3*g+2]),
          .o_sum     (terms[l+1][2*g]),
          .o_double  (terms[l+1][2*g+1]),
          .o_overflow(overflow[l][g])
      );
    end

    for (genvar g = GROUPS; g < NUM_IN; g++) begin : g_no_csa
      assign overflow[l][g] = 1'b0;
    end

    for (genvar r = 0; r < COUNT - 3 * GROUPS; r++) begin : g_carry_over
      assign terms[l+1][2*GROUPS+r] = terms[l][3*GROUPS+r];
    end

    for (genvar u = NEXT; u < NUM_IN; u++) begin : g_idle
      assign terms[l+1][u] = '0;
    end
  end

  assign o_sum = terms[LEVELS][0];
  assign o_double = terms[LEVELS][1];

  // carry out of any level
  always_comb begin
    o_overflow = 1'b0;
    for (int l = 0; l < LEVELS; l++) o_overflow = o_overflow || (|overflow[l]);
  end

endmodule
