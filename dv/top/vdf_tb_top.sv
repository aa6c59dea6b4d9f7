module vdf_tb_top;
  import vdf_pkg::*;
  import vdf_tb_pkg::*;

  logic clk;

  vdf_tb_if tb_if (.clk(clk));

  initial clk = 1'b0;
  always #5 clk = !clk;

  vdf_top dut (
      .i_clk(clk),
      .i_rst_n(tb_if.rst_n),
      .i_op_valid(tb_if.op_valid),
      .o_op_ready(tb_if.op_ready),
      .i_op_opcode(tb_if.op_opcode),
      .i_op_format(tb_if.op_format),
      .i_op_round(tb_if.op_round),
      .i_op_src_a(tb_if.op_src_a),
      .i_op_src_b(tb_if.op_src_b),
      .i_op_src_c(tb_if.op_src_c),
      .i_op_dst(tb_if.op_dst),
      .i_op_tag(tb_if.op_tag),
      .i_op_int(tb_if.op_int),
      .i_mem_valid(tb_if.mem_valid),
      .o_mem_ready(tb_if.mem_ready),
      .i_mem_store(tb_if.mem_store),
      .i_mem_wide(tb_if.mem_wide),
      .i_mem_reg(tb_if.mem_reg),
      .i_mem_tag(tb_if.mem_tag),
      .i_ld_valid(tb_if.ld_valid),
      .i_ld_tag(tb_if.ld_tag),
      .i_ld_data(tb_if.ld_data),
      .o_st_valid(tb_if.st_valid),
      .i_st_ready(tb_if.st_ready),
      .o_st_tag(tb_if.st_tag),
      .o_st_wide(tb_if.st_wide),
      .o_st_data(tb_if.st_data),
      .o_opc_valid(tb_if.opc_valid),
      .o_opc_tag(tb_if.opc_tag),
      .o_opc_trap(tb_if.opc_trap),
      .o_opc_cause(tb_if.opc_cause),
      .o_opc_int(tb_if.opc_int),
      .o_ldc_valid(tb_if.ldc_valid),
      .o_ldc_tag(tb_if.ldc_tag),
      .i_cmt_valid(tb_if.cmt_valid),
      .i_cmt_tag(tb_if.cmt_tag),
      .i_flush_valid(tb_if.flush_valid),
      .i_flush_tag(tb_if.flush_tag),
      .o_trap_valid(tb_if.trap_valid),
      .o_trap_tag(tb_if.trap_tag),
      .o_trap_cause(tb_if.trap_cause)
  );

  // observation points named in the interface manual
  assign tb_if.rf_wr_en = dut.u_retire.u_regfile.i_wr_en;
  assign tb_if.rf_wr_addr = dut.u_retire.u_regfile.i_wr_addr;
  assign tb_if.rf_wr_data = dut.u_retire.u_regfile.i_wr_data;
  assign tb_if.status = dut.u_retire.status_r;
  assign tb_if.add_in_valid = dut.u_add.i_valid;
  assign tb_if.add_in_tag = dut.u_add.i_upk.ctl.tag;
  assign tb_if.add_out_valid = dut.u_add.o_valid;
  assign tb_if.add_out_tag = dut.u_add.o_rnd.tag;
  assign tb_if.mul_in_valid = dut.u_mul.i_valid;
  assign tb_if.mul_in_tag = dut.u_mul.i_upk.ctl.tag;
  assign tb_if.mul_out_valid = dut.u_mul.o_valid;
  assign tb_if.mul_out_tag = dut.u_mul.o_rnd.tag;
  assign tb_if.div_in_valid = dut.u_div.i_valid;
  assign tb_if.div_in_tag = dut.u_div.i_upk.ctl.tag;
  assign tb_if.div_out_valid = dut.u_div.o_valid;
  assign tb_if.div_out_tag = dut.u_div.o_rnd.tag;
  assign tb_if.div_req = dut.u_div.o_req;
  assign tb_if.elem_in_valid = dut.u_elem.i_valid;
  assign tb_if.elem_in_tag = dut.u_elem.i_upk.ctl.tag;
  assign tb_if.elem_out_valid = dut.u_elem.o_valid;
  assign tb_if.elem_out_tag = dut.u_elem.o_rnd.tag;
  assign tb_if.elem_req = dut.u_elem.o_req;
  assign tb_if.cvt_in_valid = dut.u_cvt.i_valid;
  assign tb_if.cvt_in_tag = dut.u_cvt.i_upk.ctl.tag;
  assign tb_if.cvt_out_valid = dut.u_cvt.o_valid;
  assign tb_if.cvt_out_tag = dut.u_cvt.o_rnd.tag;
  assign tb_if.bin_in_valid = dut.u_bin.i_valid;
  assign tb_if.bin_in_tag = dut.u_bin.i_upk.ctl.tag;
  assign tb_if.bin_out_valid = dut.u_bin.o_valid;
  assign tb_if.bin_out_tag = dut.u_bin.o_rnd.tag;
  assign tb_if.invariant_failures = int'(dut.u_invariants.failures);

`ifndef VDF_GATE
  vdf_fault_engine u_fault (.i_clk(clk));
`endif

  initial begin
    vdf_tests tests;
    vdf_tb_error_setup();
    tests = new(tb_if);
    tests.run();
  end

endmodule
