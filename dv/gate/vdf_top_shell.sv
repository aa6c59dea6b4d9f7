// the top-level testbench reads a few unit ports by hierarchical name and through their struct fields,
// so this vdf_top wraps the synthesized top (renamed vdf_top_gate) and rebuilds those names, typed,
// from the unit ports of the netlist
module vdf_top
  import vdf_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,

  input  logic                  i_op_valid,
  output logic                  o_op_ready,
  input  logic [OPC_W-1:0]      i_op_opcode,
  input  logic [FMT_W-1:0]      i_op_format,
  input  logic [RND_W-1:0]      i_op_round,
  input  reg_t                  i_op_src_a,
  input  reg_t                  i_op_src_b,
  input  reg_t                  i_op_src_c,
  input  reg_t                  i_op_dst,
  input  tag_t                  i_op_tag,
  input  int_t                  i_op_int,

  input  logic                  i_mem_valid,
  output logic                  o_mem_ready,
  input  logic                  i_mem_store,
  input  logic                  i_mem_wide,
  input  reg_t                  i_mem_reg,
  input  tag_t                  i_mem_tag,

  input  logic                  i_ld_valid,
  input  tag_t                  i_ld_tag,
  input  data_t                 i_ld_data,

  output logic                  o_st_valid,
  input  logic                  i_st_ready,
  output tag_t                  o_st_tag,
  output logic                  o_st_wide,
  output data_t                 o_st_data,

  output logic                  o_opc_valid,
  output tag_t                  o_opc_tag,
  output logic                  o_opc_trap,
  output logic [CAUSE_W-1:0]    o_opc_cause,
  output int_t                  o_opc_int,

  output logic                  o_ldc_valid,
  output tag_t                  o_ldc_tag,

  input  logic [NUM_CMT-1:0]    i_cmt_valid,
  input  tag_t [NUM_CMT-1:0]    i_cmt_tag,

  input  logic                  i_flush_valid,
  input  tag_t                  i_flush_tag,

  output logic                  o_trap_valid,
  output tag_t                  o_trap_tag,
  output logic [CAUSE_W-1:0]    o_trap_cause
);

  vdf_top_gate u_gate (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_op_valid     (i_op_valid),
    .o_op_ready     (o_op_ready),
    .i_op_opcode    (i_op_opcode),
    .i_op_format    (i_op_format),
    .i_op_round     (i_op_round),
    .i_op_src_a     (i_op_src_a),
    .i_op_src_b     (i_op_src_b),
    .i_op_src_c     (i_op_src_c),
    .i_op_dst       (i_op_dst),
    .i_op_tag       (i_op_tag),
    .i_op_int       (i_op_int),
    .i_mem_valid    (i_mem_valid),
    .o_mem_ready    (o_mem_ready),
    .i_mem_store    (i_mem_store),
    .i_mem_wide     (i_mem_wide),
    .i_mem_reg      (i_mem_reg),
    .i_mem_tag      (i_mem_tag),
    .i_ld_valid     (i_ld_valid),
    .i_ld_tag       (i_ld_tag),
    .i_ld_data      (i_ld_data),
    .o_st_valid     (o_st_valid),
    .i_st_ready     (i_st_ready),
    .o_st_tag       (o_st_tag),
    .o_st_wide      (o_st_wide),
    .o_st_data      (o_st_data),
    .o_opc_valid    (o_opc_valid),
    .o_opc_tag      (o_opc_tag),
    .o_opc_trap     (o_opc_trap),
    .o_opc_cause    (o_opc_cause),
    .o_opc_int      (o_opc_int),
    .o_ldc_valid    (o_ldc_valid),
    .o_ldc_tag      (o_ldc_tag),
    .i_cmt_valid    (i_cmt_valid),
    .i_cmt_tag      (i_cmt_tag),
    .i_flush_valid  (i_flush_valid),
    .i_flush_tag    (i_flush_tag),
    .o_trap_valid   (o_trap_valid),
    .o_trap_tag     (o_trap_tag),
    .o_trap_cause   (o_trap_cause)
  );

  // status_r drives o_status directly in the RTL
  vdf_gate_retire_probe u_retire (
    .status_r   (u_gate.u_retire.o_status),
    .wr_en      (u_gate.u_retire.u_regfile.i_wr_en),
    .wr_addr    (u_gate.u_retire.u_regfile.i_wr_addr),
    .wr_data    (u_gate.u_retire.u_regfile.i_wr_data)
  );

  vdf_gate_pipe_probe u_add (
    .i_valid  (u_gate.u_add.i_valid),
    .i_upk    (u_gate.u_add.i_upk),
    .o_valid  (u_gate.u_add.o_valid),
    .o_rnd    (u_gate.u_add.o_rnd),
    .o_req    (1'b0)
  );

  vdf_gate_pipe_probe u_mul (
    .i_valid  (u_gate.u_mul.i_valid),
    .i_upk    (u_gate.u_mul.i_upk),
    .o_valid  (u_gate.u_mul.o_valid),
    .o_rnd    (u_gate.u_mul.o_rnd),
    .o_req    (1'b0)
  );

  vdf_gate_pipe_probe u_div (
    .i_valid  (u_gate.u_div.i_valid),
    .i_upk    (u_gate.u_div.i_upk),
    .o_valid  (u_gate.u_div.o_valid),
    .o_rnd    (u_gate.u_div.o_rnd),
    .o_req    (u_gate.u_div.o_req)
  );

  vdf_gate_pipe_probe u_elem (
    .i_valid  (u_gate.u_elem.i_valid),
    .i_upk    (u_gate.u_elem.i_upk),
    .o_valid  (u_gate.u_elem.o_valid),
    .o_rnd    (u_gate.u_elem.o_rnd),
    .o_req    (u_gate.u_elem.o_req)
  );

  vdf_gate_pipe_probe u_cvt (
    .i_valid  (u_gate.u_cvt.i_valid),
    .i_upk    (u_gate.u_cvt.i_upk),
    .o_valid  (u_gate.u_cvt.o_valid),
    .o_rnd    (u_gate.u_cvt.o_rnd),
    .o_req    (1'b0)
  );

  vdf_gate_pipe_probe u_bin (
    .i_valid  (u_gate.u_bin.i_valid),
    .i_upk    (u_gate.u_bin.i_upk),
    .o_valid  (u_gate.u_bin.o_valid),
    .o_rnd    (u_gate.u_bin.o_rnd),
    .o_req    (1'b0)
  );

endmodule

module vdf_gate_retire_probe
  import vdf_pkg::*;
(
  input int_t                  status_r,
  input logic  [NUM_CMT-1:0]   wr_en,
  input reg_t  [NUM_CMT-1:0]   wr_addr,
  input data_t [NUM_CMT-1:0]   wr_data
);

  vdf_gate_regfile_probe u_regfile (
    .i_wr_en    (wr_en),
    .i_wr_addr  (wr_addr),
    .i_wr_data  (wr_data)
  );

endmodule

module vdf_gate_regfile_probe
  import vdf_pkg::*;
(
  input logic  [NUM_CMT-1:0]   i_wr_en,
  input reg_t  [NUM_CMT-1:0]   i_wr_addr,
  input data_t [NUM_CMT-1:0]   i_wr_data
);
endmodule

module vdf_gate_pipe_probe
  import vdf_pkg::*;
(
  input logic  i_valid,
  input upk_t  i_upk,
  input logic  o_valid,
  input rnd_t  o_rnd,
  input logic  o_req
);
endmodule
