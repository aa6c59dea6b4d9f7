module vdf_regfile_slice
  import vdf_pkg::*;
#(
    parameter int WIDTH = DATA_W / 4
) (
    input logic i_clk,

    // commit writes, port 1 younger
    input logic [NUM_CMT-1:0] i_wr_en,
    input reg_t [NUM_CMT-1:0] i_wr_addr,
    input logic [NUM_CMT-1:0][WIDTH-1:0] i_wr_data,

    // operand reads
    input  reg_t [NUM_SRC-1:0]            i_rd_addr,
    output logic [NUM_SRC-1:0][WIDTH-1:0] o_rd_data,

    // store reads
    input  reg_t [NUM_CMT-1:0]            i_st_addr,
    output logic [NUM_CMT-1:0][WIDTH-1:0] o_st_data
);

  logic [WIDTH-1:0] registers_r[NUM_REGS];

  // younger port applied last
  always_ff @(posedge i_clk) begin
    for (int r = 0; r < NUM_REGS; r++) begin
      for (int w = 0; w < NUM_CMT; w++) begin
        if (i_wr_en[w] && i_wr_addr[w] == reg_t'(r)) begin
          registers_r[r] <= i_wr_data[w];
        end
      end
    end
  end

  for (genvar k = 0; k < NUM_SRC; k++) begin : g_rd
    assign o_rd_data[k] = registers_r[i_rd_addr[k]];
  end

  for (genvar k = 0; k < NUM_CMT; k++) begin : g_st
    assign o_st_data[k] = registers_r[i_st_addr[k]];
  end

`ifndef SYNTHESIS
  logic older_alone;

  assign older_alone = i_wr_en[0] && !(i_wr_en[1] && i_wr_addr[1] == i_wr_addr[0]);

  default clocking @(posedge i_clk);
  endclocking

  a_younger_write :
  assert property (i_wr_en[1] |=> registers_r[$past(i_wr_addr[1])] == $past(i_wr_data[1]));
  a_older_write :
  assert property (older_alone |=> registers_r[$past(i_wr_addr[0])] == $past(i_wr_data[0]));
`endif

endmodule
