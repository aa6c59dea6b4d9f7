`timescale 1ns / 1ps

module tb_gate_reset;
  import vdf_pkg::*;

  localparam int WAIT_MAX = 200;
  localparam reg_t SRC_A = 5'd1;
  localparam reg_t SRC_B = 5'd2;
  localparam reg_t SRC_C = 5'd3;

  logic                 clk;
  logic                 rst_n;

  logic                 op_valid;
  logic                 op_ready;
  logic [OPC_W-1:0]     op_opcode;
  logic [FMT_W-1:0]     op_format;
  logic [RND_W-1:0]     op_round;
  reg_t                 op_src_a;
  reg_t                 op_src_b;
  reg_t                 op_src_c;
  reg_t                 op_dst;
  tag_t                 op_tag;
  int_t                 op_int;

  logic                 mem_valid;
  logic                 mem_ready;
  logic                 mem_store;
  logic                 mem_wide;
  reg_t                 mem_reg;
  tag_t                 mem_tag;

  logic                 ld_valid;
  tag_t                 ld_tag;
  data_t                ld_data;

  logic                 st_valid;
  logic                 st_ready;
  tag_t                 st_tag;
  logic                 st_wide;
  data_t                st_data;

  logic                 opc_valid;
  tag_t                 opc_tag;
  logic                 opc_trap;
  logic [CAUSE_W-1:0]   opc_cause;
  int_t                 opc_int;

  logic                 ldc_valid;
  tag_t                 ldc_tag;

  logic [NUM_CMT-1:0]   cmt_valid;
  logic [NUM_CMT*TAG_W-1:0] cmt_tag;

  logic                 flush_valid;
  tag_t                 flush_tag;

  logic                 trap_valid;
  tag_t                 trap_tag;
  logic [CAUSE_W-1:0]   trap_cause;

  vdf_top_gate dut (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_op_valid     (op_valid),
    .o_op_ready     (op_ready),
    .i_op_opcode    (op_opcode),
    .i_op_format    (op_format),
    .i_op_round     (op_round),
    .i_op_src_a     (op_src_a),
    .i_op_src_b     (op_src_b),
    .i_op_src_c     (op_src_c),
    .i_op_dst       (op_dst),
    .i_op_tag       (op_tag),
    .i_op_int       (op_int),
    .i_mem_valid    (mem_valid),
    .o_mem_ready    (mem_ready),
    .i_mem_store    (mem_store),
    .i_mem_wide     (mem_wide),
    .i_mem_reg      (mem_reg),
    .i_mem_tag      (mem_tag),
    .i_ld_valid     (ld_valid),
    .i_ld_tag       (ld_tag),
    .i_ld_data      (ld_data),
    .o_st_valid     (st_valid),
    .i_st_ready     (st_ready),
    .o_st_tag       (st_tag),
    .o_st_wide      (st_wide),
    .o_st_data      (st_data),
    .o_opc_valid    (opc_valid),
    .o_opc_tag      (opc_tag),
    .o_opc_trap     (opc_trap),
    .o_opc_cause    (opc_cause),
    .o_opc_int      (opc_int),
    .o_ldc_valid    (ldc_valid),
    .o_ldc_tag      (ldc_tag),
    .i_cmt_valid    (cmt_valid),
    .i_cmt_tag      (cmt_tag),
    .i_flush_valid  (flush_valid),
    .i_flush_tag    (flush_tag),
    .o_trap_valid   (trap_valid),
    .o_trap_tag     (trap_tag),
    .o_trap_cause   (trap_cause)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // run options
  int  reset_cycles;
  int  idle_cycles;
  bit  skip_reset;
  bit  skip_traffic;
  string vector_path;

  int  cycle;
  int  passed;
  int  failed;
  int  vectors;
  int  ops_passed;
  int  ops_failed;

  logic [15:0] reported;

  // the first failure of every output is printed, beyond the first fifty lines
  function automatic void fail(string what, int output_id = -1);
    failed++;
    if (failed <= 50 || (output_id >= 0 && !reported[output_id]))
      $display("gate_reset: cycle %0d: %0s", cycle, what);
    if (output_id >= 0) reported[output_id] = 1'b1;
  endfunction

  function automatic void op_check(bit ok, string what);
    if (ok) ops_passed++;
    else begin
      ops_failed++;
      $display("gate_ops: cycle %0d: %0s", cycle, what);
    end
  endfunction

  function automatic void expect_known(string name, int output_id, logic [127:0] value, int width);
    logic [127:0] mask;
    mask = (width >= 128) ? '1 : ((128'd1 << width) - 128'd1);
    if ($isunknown(value & mask)) fail($sformatf("%0s is %0b, not known", name, value[31:0]), output_id);
    else passed++;
  endfunction

  function automatic void expect_low(string name, logic value);
    if (value !== 1'b0) fail($sformatf("%0s is %b during reset, not 0", name, value));
    else passed++;
  endfunction

  // every ready and valid output must be low in every reset cycle
  function automatic void check_reset_cycle();
    expect_low("o_op_ready", op_ready);
    expect_low("o_mem_ready", mem_ready);
    expect_low("o_st_valid", st_valid);
    expect_low("o_opc_valid", opc_valid);
    expect_low("o_ldc_valid", ldc_valid);
    expect_low("o_trap_valid", trap_valid);
  endfunction

  // the strobes are always known, and each payload is known while its strobe is high
  function automatic void check_cycle();
    expect_known("o_op_ready", 0, op_ready, 1);
    expect_known("o_mem_ready", 1, mem_ready, 1);
    expect_known("o_st_valid", 2, st_valid, 1);
    expect_known("o_opc_valid", 3, opc_valid, 1);
    expect_known("o_ldc_valid", 4, ldc_valid, 1);
    expect_known("o_trap_valid", 5, trap_valid, 1);
    if (st_valid === 1'b1) begin
      expect_known("o_st_tag", 6, st_tag, TAG_W);
      expect_known("o_st_wide", 7, st_wide, 1);
    end
    if (opc_valid === 1'b1) begin
      expect_known("o_opc_tag", 8, opc_tag, TAG_W);
      expect_known("o_opc_trap", 9, opc_trap, 1);
      expect_known("o_opc_cause", 10, opc_cause, CAUSE_W);
      expect_known("o_opc_int", 11, opc_int, INT_W);
    end
    if (ldc_valid === 1'b1) expect_known("o_ldc_tag", 12, ldc_tag, TAG_W);
    if (trap_valid === 1'b1) begin
      expect_known("o_trap_tag", 13, trap_tag, TAG_W);
      expect_known("o_trap_cause", 14, trap_cause, CAUSE_W);
    end
  endfunction

  // outputs are sampled half a cycle after the edge that set them
  always @(negedge clk) begin
    if (rst_n === 1'b0) check_reset_cycle();
    else check_cycle();
    cycle++;
  end

  task automatic idle_inputs();
    op_valid = 1'b0;
    op_opcode = '0;
    op_format = '0;
    op_round = '0;
    op_src_a = '0;
    op_src_b = '0;
    op_src_c = '0;
    op_dst = '0;
    op_tag = '0;
    op_int = '0;
    mem_valid = 1'b0;
    mem_store = 1'b0;
    mem_wide = 1'b0;
    mem_reg = '0;
    mem_tag = '0;
    ld_valid = 1'b0;
    ld_tag = '0;
    ld_data = '0;
    st_ready = 1'b1;
    cmt_valid = '0;
    cmt_tag = '0;
    flush_valid = 1'b0;
    flush_tag = '0;
  endtask

  // dispatch on the operation lane, holding valid until ready
  task automatic send_op(logic [OPC_W-1:0] opcode, logic [FMT_W-1:0] format, logic [RND_W-1:0] rounding,
                         reg_t dst, tag_t tag, int_t operand);
    int waited;
    @(negedge clk);
    op_valid = 1'b1;
    op_opcode = opcode;
    op_format = format;
    op_round = rounding;
    op_src_a = SRC_A;
    op_src_b = SRC_B;
    op_src_c = SRC_C;
    op_dst = dst;
    op_tag = tag;
    op_int = operand;
    waited = 0;
    while (op_ready !== 1'b1 && waited < WAIT_MAX) begin
      @(negedge clk);
      waited++;
    end
    if (waited == WAIT_MAX) op_check(1'b0, $sformatf("o_op_ready stayed low for tag %0d", tag));
    @(negedge clk);
    op_valid = 1'b0;
  endtask

  task automatic send_mem(logic store, logic wide, reg_t register, tag_t tag);
    int waited;
    @(negedge clk);
    mem_valid = 1'b1;
    mem_store = store;
    mem_wide = wide;
    mem_reg = register;
    mem_tag = tag;
    waited = 0;
    while (mem_ready !== 1'b1 && waited < WAIT_MAX) begin
      @(negedge clk);
      waited++;
    end
    if (waited == WAIT_MAX) op_check(1'b0, $sformatf("o_mem_ready stayed low for tag %0d", tag));
    @(negedge clk);
    mem_valid = 1'b0;
  endtask

  // load data arrives in one cycle and is reported in the next
  task automatic load_data(tag_t tag, data_t data);
    int waited;
    @(negedge clk);
    ld_valid = 1'b1;
    ld_tag = tag;
    ld_data = data;
    @(negedge clk);
    ld_valid = 1'b0;
    waited = 0;
    while (ldc_valid !== 1'b1 && waited < WAIT_MAX) begin
      @(negedge clk);
      waited++;
    end
    if (waited == WAIT_MAX) op_check(1'b0, $sformatf("no load report for tag %0d", tag));
    else op_check(ldc_tag === tag, $sformatf("load report tag %0d, expected %0d", ldc_tag, tag));
  endtask

  // one tag on lane 0, or the next one on lane 1 as well
  task automatic commit(tag_t tag, bit pair);
    @(negedge clk);
    cmt_valid = pair ? 2'b11 : 2'b01;
    cmt_tag = {tag + TAG_W'(1), tag};
    @(negedge clk);
    cmt_valid = '0;
  endtask

  task automatic wait_opc(tag_t tag, int_t want_int);
    int waited;
    waited = 0;
    while (opc_valid !== 1'b1 && waited < WAIT_MAX) begin
      @(negedge clk);
      waited++;
    end
    if (waited == WAIT_MAX) op_check(1'b0, $sformatf("no operation report for tag %0d", tag));
    else
      op_check(opc_tag === tag && opc_trap === 1'b0 && opc_cause === '0 && opc_int === want_int,
               $sformatf("report tag %0d trap %b cause %0d int %016h, expected tag %0d int %016h", opc_tag,
                         opc_trap, opc_cause, opc_int, tag, want_int));
  endtask

  task automatic wait_store(tag_t tag, logic wide, data_t want);
    int waited;
    waited = 0;
    while (st_valid !== 1'b1 && waited < WAIT_MAX) begin
      @(negedge clk);
      waited++;
    end
    if (waited == WAIT_MAX) op_check(1'b0, $sformatf("store of tag %0d never left", tag));
    else
      op_check(st_tag === tag && st_wide === wide && st_data === want,
               $sformatf("store tag %0d wide %b data %032h, expected tag %0d wide %b data %032h", st_tag, st_wide,
                         st_data, tag, wide, want));
  endtask

  // each line of the vector file is one operation: three loads, the operation and a store of its
  // destination, each committed in order
  task automatic operations(string path);
    int file;
    int fields;
    logic [OPC_W-1:0] opcode;
    logic [FMT_W-1:0] format;
    logic [RND_W-1:0] rounding;
    logic source_wide;
    data_t source [3];
    int_t operand;
    data_t result;
    int_t result_int;
    int writes;
    int result_wide;
    tag_t tag;
    reg_t dst;

    file = $fopen(path, "r");
    if (file == 0) begin
      op_check(1'b0, $sformatf("cannot open %0s", path));
      return;
    end
    tag = 7'd100;
    dst = 5'd4;
    // the first failure ends the run, because the later operations would only time out behind it
    while (!$feof(file) && ops_failed == 0) begin
      fields = $fscanf(file, "%h %h %h %h %h %h %h %h %h %h %h %h\n", opcode, format, rounding, source_wide,
                       source[0], source[1], source[2], operand, result, result_int, writes, result_wide);
      if (fields <= 0) break;
      if (fields != 12) begin
        op_check(1'b0, $sformatf("vector %0d has %0d fields", vectors, fields));
        break;
      end
      vectors++;

      // sources, c first, with the load data returned youngest first
      for (int k = 2; k >= 0; k--) send_mem(1'b0, source_wide, SRC_A + reg_t'(k), tag + TAG_W'(2 - k));
      for (int k = 0; k < 3; k++) load_data(tag + TAG_W'(2 - k), source[k]);
      commit(tag, 1'b1);
      commit(tag + TAG_W'(2), 1'b0);
      tag += TAG_W'(3);

      // the operation, then a store of its result on the memory lane while it runs
      send_op(opcode, format, rounding, dst, tag, operand);
      if (writes != 0) send_mem(1'b1, 1'(result_wide), dst, tag + TAG_W'(1));
      wait_opc(tag, result_int);
      commit(tag, writes != 0);
      if (writes != 0) wait_store(tag + TAG_W'(1), 1'(result_wide), result);
      tag += TAG_W'(writes != 0 ? 2 : 1);
      dst = (dst == 5'd31) ? 5'd4 : dst + 5'd1;
    end
    $fclose(file);
    repeat (idle_cycles) @(negedge clk);
  endtask

  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 1;
    if (!$value$plusargs("vectors=%s", vector_path)) vector_path = "gate_vectors.txt";
    if (!$value$plusargs("idle_cycles=%d", idle_cycles)) idle_cycles = 40;
    skip_reset = $test$plusargs("no_reset");
    skip_traffic = $test$plusargs("no_traffic");
    cycle = 0;
    passed = 0;
    failed = 0;
    vectors = 0;
    ops_passed = 0;
    ops_failed = 0;
    reported = '0;

    // every flop starts at X, and reset is low from time zero unless it is skipped
    idle_inputs();
    rst_n = skip_reset;
    repeat (reset_cycles) @(posedge clk);
    #1 rst_n = 1'b1;
    @(negedge clk);

    // first cycle after reset accepts on both lanes
    if (op_ready !== 1'b1 || mem_ready !== 1'b1)
      fail($sformatf("ready is %b on the operation lane and %b on the memory lane after reset", op_ready,
                     mem_ready));
    else passed++;

    repeat (idle_cycles) begin
      @(negedge clk);
      if (st_valid !== 1'b0 || opc_valid !== 1'b0 || ldc_valid !== 1'b0 || trap_valid !== 1'b0)
        fail("a valid is raised with no traffic");
      else passed++;
    end

    if (!skip_traffic) operations(vector_path);

    $display("gate_reset: %0d cycles, reset for %0d, %0d idle", cycle, reset_cycles, idle_cycles);
    $display("gate_reset: %0d passed, %0d failed", passed, failed);
    $display("gate_ops: %0d operations", vectors);
    $display("gate_ops: %0d passed, %0d failed", ops_passed, ops_failed);
    if (failed > 0 || ops_failed > 0) $fatal(1, "%0d reset and %0d operation checks failed", failed, ops_failed);
    $finish;
  end

endmodule
