module vdf_cvt
  import vdf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush_valid,
    input tag_t i_flush_tag,

    input logic i_valid,
    input upk_t i_upk,

    output logic o_valid,
    output rnd_t o_rnd
);

  // placeholder until the unit is built
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{i_clk, i_rst_n, i_flush_valid, i_flush_tag, i_valid, i_upk};
  /* verilator lint_on UNUSEDSIGNAL */
  assign o_valid = 1'b0;
  assign o_rnd = '0;

endmodule
