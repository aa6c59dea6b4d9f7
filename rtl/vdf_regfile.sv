// Synthesis keeps this level, which has no cells of its own, because the gate-level testbench observes
// its write ports.
(* keep_hierarchy *)
module vdf_regfile
  import vdf_pkg::*;
(
    input logic i_clk,

    // commit writes, port 1 younger
    input logic  [NUM_CMT-1:0] i_wr_en,
    input reg_t  [NUM_CMT-1:0] i_wr_addr,
    input data_t [NUM_CMT-1:0] i_wr_data,

    // operand reads
    input  reg_t  [NUM_SRC-1:0] i_rd_addr,
    output data_t [NUM_SRC-1:0] o_rd_data,

    // store reads
    input  reg_t  [NUM_CMT-1:0] i_st_addr,
    output data_t [NUM_CMT-1:0] o_st_data
);

  // Every slice is one layout partition, and the layout builds it with its default width, which
  // must stay equal to SLICE_W.
  localparam int NUM_SLICES = 4;
  localparam int SLICE_W = DATA_W / NUM_SLICES;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    logic [NUM_CMT-1:0][SLICE_W-1:0] wr_data;
    logic [NUM_SRC-1:0][SLICE_W-1:0] rd_data;
    logic [NUM_CMT-1:0][SLICE_W-1:0] st_data;

    for (genvar w = 0; w < NUM_CMT; w++) begin : g_write
      assign wr_data[w] = i_wr_data[w][s*SLICE_W+:SLICE_W];
      assign o_st_data[w][s*SLICE_W+:SLICE_W] = st_data[w];
    end

    for (genvar k = 0; k < NUM_SRC; k++) begin : g_read
      assign o_rd_data[k][s*SLICE_W+:SLICE_W] = rd_data[k];
    end

    vdf_regfile_slice #(
        .WIDTH(SLICE_W)
    ) u_slice (
        .i_clk    (i_clk),
        .i_wr_en  (i_wr_en),
        .i_wr_addr(i_wr_addr),
        .i_wr_data(wr_data),
        .i_rd_addr(i_rd_addr),
        .o_rd_data(rd_data),
        .i_st_addr(i_st_addr),
        .o_st_data(st_data)
    );
  end

  if (DATA_W % NUM_SLICES != 0) begin : g_slice_check
    $error("the register width must divide into %0d slices", NUM_SLICES);
  end

endmodule
