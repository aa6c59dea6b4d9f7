`timescale 1ns / 1ps

module tb_gate_reset;
  import vdf_pkg::*;

  localparam int WAIT_MAX = 200;
  localparam int STALL_CYCLES = 8;
  localparam int STALL_MIN = 5;
  localparam int FLUSH_DELAY = 8;
  localparam int STORE_SLOTS = 16;
  localparam reg_t SRC_A = 5'd1;
  localparam reg_t SRC_B = 5'd2;
  localparam reg_t SRC_C = 5'd3;
  localparam logic [OPC_W-1:0] OPC_DIV = 6'h04;

  // send modes of a vector, as in gate_vectors.c
  localparam int SEND_PAIR = 1;
  localparam int SEND_STALL = 2;
  localparam int SEND_FLUSH = 4;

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

  // expected operation and load reports by tag
  bit                 report_due   [128];
  bit                 report_seen  [128];
  int_t               report_int   [128];
  logic               report_trap  [128];
  logic [CAUSE_W-1:0] report_cause [128];
  bit                 load_due     [128];
  bit                 load_seen    [128];
  int                 load_cycle   [128];

  // committed stores in commit order, each with the two results it may carry
  tag_t               store_tag    [STORE_SLOTS];
  logic               store_wide   [STORE_SLOTS];
  data_t              store_data   [STORE_SLOTS];
  data_t              store_other  [STORE_SLOTS];
  int                 store_head;
  int                 store_tail;

  // the trap output due in one cycle, or none when trap_cycle is negative
  int                 trap_cycle;
  tag_t               trap_expect_tag;
  logic [CAUSE_W-1:0] trap_expect_cause;

  // stimulus counts for the summary
  int  pairs;
  int  held_cycles;
  int  flushes;
  int  traps;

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

  // tag a is younger than tag b
  function automatic bit younger(tag_t a, tag_t b);
    tag_t distance;
    distance = b - a;
    return distance[TAG_W-1];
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

  // A report in the flush cycle for a tag younger than the flush tag is void, so it is skipped.
  function automatic void check_report();
    if (opc_valid !== 1'b1 || $isunknown(opc_tag)) return;
    if (flush_valid === 1'b1 && younger(opc_tag, flush_tag)) return;
    if (!report_due[opc_tag]) begin
      op_check(1'b0, $sformatf("report of tag %0d, which has no operation waiting", opc_tag));
      return;
    end
    op_check(opc_trap === report_trap[opc_tag] && opc_cause === report_cause[opc_tag] &&
             opc_int === report_int[opc_tag],
             $sformatf("report tag %0d trap %b cause %0d int %016h, expected trap %b cause %0d int %016h", opc_tag,
                       opc_trap, opc_cause, opc_int, report_trap[opc_tag], report_cause[opc_tag],
                       report_int[opc_tag]));
    report_due[opc_tag] = 1'b0;
    report_seen[opc_tag] = 1'b1;
  endfunction

  function automatic void check_load_report();
    if (ldc_valid !== 1'b1 || $isunknown(ldc_tag)) return;
    if (!load_due[ldc_tag]) begin
      op_check(1'b0, $sformatf("load report of tag %0d, which has no data delivered", ldc_tag));
      return;
    end
    op_check(cycle == load_cycle[ldc_tag] + 1,
             $sformatf("load report of tag %0d %0d cycles after its data", ldc_tag, cycle - load_cycle[ldc_tag]));
    load_due[ldc_tag] = 1'b0;
    load_seen[ldc_tag] = 1'b1;
  endfunction

  // a store leaves when valid and ready are both high, in commit order
  function automatic void check_store();
    int slot;
    if (st_valid !== 1'b1) return;
    if (st_ready !== 1'b1) begin
      held_cycles++;
      return;
    end
    if (store_head == store_tail) begin
      op_check(1'b0, $sformatf("store of tag %0d leaves with no store committed", st_tag));
      return;
    end
    slot = store_head % STORE_SLOTS;
    op_check(st_tag === store_tag[slot] && st_wide === store_wide[slot] &&
             (st_data === store_data[slot] || st_data === store_other[slot]),
             $sformatf("store tag %0d wide %b data %032h, expected tag %0d wide %b data %032h", st_tag, st_wide,
                       st_data, store_tag[slot], store_wide[slot], store_data[slot]));
    store_head++;
  endfunction

  function automatic void check_trap();
    if (trap_valid === 1'b1) begin
      op_check(cycle == trap_cycle && trap_tag === trap_expect_tag && trap_cause === trap_expect_cause,
               $sformatf("trap output tag %0d cause %0d, expected tag %0d cause %0d in cycle %0d", trap_tag,
                         trap_cause, trap_expect_tag, trap_expect_cause, trap_cycle));
      trap_cycle = -1;
    end else if (cycle == trap_cycle) begin
      op_check(1'b0, $sformatf("no trap output for tag %0d in the cycle after its commit", trap_expect_tag));
      trap_cycle = -1;
    end
  endfunction

  // The monitor runs just after the falling edge, once the tasks have set the inputs of the cycle,
  // and the registered outputs are stable until the next rising edge.
  always @(negedge clk) begin
    #1;
    if (rst_n === 1'b0) check_reset_cycle();
    else begin
      check_cycle();
      check_report();
      check_load_report();
      check_store();
      check_trap();
    end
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

  function automatic void expect_report(tag_t tag, int_t int_result, logic trap, logic [CAUSE_W-1:0] cause);
    report_due[tag] = 1'b1;
    report_seen[tag] = 1'b0;
    report_int[tag] = int_result;
    report_trap[tag] = trap;
    report_cause[tag] = cause;
  endfunction

  function automatic void expect_store(tag_t tag, logic wide, data_t data, data_t other);
    int slot;
    if (store_tail - store_head == STORE_SLOTS) begin
      op_check(1'b0, "more stores committed than the testbench holds");
      return;
    end
    slot = store_tail % STORE_SLOTS;
    store_tag[slot] = tag;
    store_wide[slot] = wide;
    store_data[slot] = data;
    store_other[slot] = other;
    store_tail++;
  endfunction

  function automatic void drive_op(logic [OPC_W-1:0] opcode, logic [FMT_W-1:0] format, logic [RND_W-1:0] rounding,
                                   reg_t dst, tag_t tag, int_t operand);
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
  endfunction

  function automatic void drive_mem(logic store, logic wide, reg_t register, tag_t tag);
    mem_valid = 1'b1;
    mem_store = store;
    mem_wide = wide;
    mem_reg = register;
    mem_tag = tag;
  endfunction

  // dispatch on the operation lane, holding valid until ready
  task automatic send_op(logic [OPC_W-1:0] opcode, logic [FMT_W-1:0] format, logic [RND_W-1:0] rounding,
                         reg_t dst, tag_t tag, int_t operand);
    int waited;
    @(negedge clk);
    drive_op(opcode, format, rounding, dst, tag, operand);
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
    drive_mem(store, wide, register, tag);
    waited = 0;
    while (mem_ready !== 1'b1 && waited < WAIT_MAX) begin
      @(negedge clk);
      waited++;
    end
    if (waited == WAIT_MAX) op_check(1'b0, $sformatf("o_mem_ready stayed low for tag %0d", tag));
    @(negedge clk);
    mem_valid = 1'b0;
  endtask

  // An operation and the younger load or store on the memory lane, offered together only once both
  // lanes are ready, since the memory lane may not be offered while the older lane is not ready.
  task automatic send_pair(logic [OPC_W-1:0] opcode, logic [FMT_W-1:0] format, logic [RND_W-1:0] rounding,
                           reg_t dst, tag_t tag, int_t operand, logic store, logic wide, reg_t register,
                           tag_t mem_tag_value);
    int waited;
    @(negedge clk);
    waited = 0;
    while ((op_ready !== 1'b1 || mem_ready !== 1'b1) && waited < WAIT_MAX) begin
      @(negedge clk);
      waited++;
    end
    if (waited == WAIT_MAX) begin
      op_check(1'b0, $sformatf("the two lanes were never ready together for tag %0d", tag));
      return;
    end
    drive_op(opcode, format, rounding, dst, tag, operand);
    drive_mem(store, wide, register, mem_tag_value);
    @(negedge clk);
    op_valid = 1'b0;
    mem_valid = 1'b0;
    pairs++;
  endtask

  // load data arrives in one cycle and is reported in the next
  task automatic load_data(tag_t tag, data_t data);
    int waited;
    @(negedge clk);
    ld_valid = 1'b1;
    ld_tag = tag;
    ld_data = data;
    load_due[tag] = 1'b1;
    load_seen[tag] = 1'b0;
    load_cycle[tag] = cycle;
    @(negedge clk);
    ld_valid = 1'b0;
    waited = 0;
    while (!load_seen[tag] && waited < WAIT_MAX) begin
      @(negedge clk);
      waited++;
    end
    if (waited == WAIT_MAX) op_check(1'b0, $sformatf("no load report for tag %0d", tag));
  endtask

  // one tag on lane 0, or the next one on lane 1 as well
  task automatic commit(tag_t tag, bit pair);
    @(negedge clk);
    cmt_valid = pair ? 2'b11 : 2'b01;
    cmt_tag = {tag + TAG_W'(1), tag};
    @(negedge clk);
    cmt_valid = '0;
  endtask

  // a trapping operation commits alone, and the trap output follows in the next cycle
  task automatic commit_trap(tag_t tag, logic [CAUSE_W-1:0] cause);
    @(negedge clk);
    cmt_valid = 2'b01;
    cmt_tag = {TAG_W'(0), tag};
    trap_cycle = cycle + 1;
    trap_expect_tag = tag;
    trap_expect_cause = cause;
    @(negedge clk);
    cmt_valid = '0;
    @(negedge clk);
    traps++;
  endtask

  task automatic flush(tag_t tag);
    @(negedge clk);
    flush_valid = 1'b1;
    flush_tag = tag;
    @(negedge clk);
    flush_valid = 1'b0;
    flushes++;
  endtask

  task automatic wait_report(tag_t tag);
    int waited;
    waited = 0;
    while (!report_seen[tag] && waited < WAIT_MAX) begin
      @(negedge clk);
      waited++;
    end
    if (waited == WAIT_MAX) op_check(1'b0, $sformatf("no operation report for tag %0d", tag));
  endtask

  task automatic wait_stores();
    int waited;
    waited = 0;
    while (store_head != store_tail && waited < WAIT_MAX) begin
      @(negedge clk);
      waited++;
    end
    if (waited == WAIT_MAX) op_check(1'b0, $sformatf("%0d committed stores never left", store_tail - store_head));
  endtask

  task automatic hold_stores();
    @(negedge clk);
    st_ready = 1'b0;
  endtask

  task automatic release_stores(int held_before);
    @(negedge clk);
    st_ready = 1'b1;
    op_check(held_cycles - held_before >= STALL_MIN,
             $sformatf("a store waited only %0d cycles under backpressure", held_cycles - held_before));
  endtask

  // sources, c first, with the load data returned youngest first, then committed
  task automatic load_sources(tag_t first, logic wide, data_t a, data_t b, data_t c);
    for (int k = 2; k >= 0; k--) send_mem(1'b0, wide, SRC_A + reg_t'(k), first + TAG_W'(2 - k));
    load_data(first + TAG_W'(2), a);
    load_data(first + TAG_W'(1), b);
    load_data(first, c);
    commit(first, 1'b1);
    commit(first + TAG_W'(2), 1'b0);
  endtask

  // Each line of the vector file is one operation with its three loads and a store of its
  // destination, each committed in order. A trapping operation writes the first source register,
  // which must keep its loaded value.
  task automatic operations(string path);
    int file;
    int fields;
    int mode;
    tag_t tag;
    logic [OPC_W-1:0] opcode;
    logic [FMT_W-1:0] format;
    logic [RND_W-1:0] rounding;
    logic source_wide;
    data_t source [3];
    int_t operand;
    data_t result;
    data_t result_other;
    int_t result_int;
    int store;
    int result_wide;
    int trap;
    logic [CAUSE_W-1:0] cause;
    reg_t dst;
    reg_t target;
    int held_before;

    file = $fopen(path, "r");
    if (file == 0) begin
      op_check(1'b0, $sformatf("cannot open %0s", path));
      return;
    end
    dst = 5'd4;
    // the first failure ends the run, because the later operations would only time out behind it
    while (!$feof(file) && ops_failed == 0) begin
      fields = $fscanf(file, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n", mode, tag, opcode, format,
                       rounding, source_wide, source[0], source[1], source[2], operand, result, result_other,
                       result_int, store, result_wide, trap, cause);
      if (fields <= 0) break;
      if (fields != 17) begin
        op_check(1'b0, $sformatf("vector %0d has %0d fields", vectors, fields));
        break;
      end
      vectors++;
      target = trap != 0 ? SRC_A : dst;
      expect_report(tag, result_int, 1'(trap), cause);

      if ((mode & SEND_FLUSH) != 0) begin
        load_sources(tag - TAG_W'(5), source_wide, source[0], source[1], source[2]);

        // two committed stores wait under backpressure through the flush
        held_before = held_cycles;
        hold_stores();
        send_mem(1'b1, source_wide, SRC_A, tag - TAG_W'(2));
        send_mem(1'b1, source_wide, SRC_B, tag - TAG_W'(1));
        expect_store(tag - TAG_W'(2), source_wide, source[0], source[0]);
        expect_store(tag - TAG_W'(1), source_wide, source[1], source[1]);
        commit(tag - TAG_W'(2), 1'b1);

        // The divide into b and the load into c are younger than the flush tag, so they are
        // dropped, and their tags are used again by the two stores after it.
        send_op(opcode, format, rounding, target, tag, operand);
        send_pair(OPC_DIV, format, rounding, SRC_B, tag + TAG_W'(1), '0, 1'b0, source_wide, SRC_C,
                  tag + TAG_W'(2));
        repeat (FLUSH_DELAY) @(negedge clk);
        flush(tag);
        repeat (2) @(negedge clk);
        release_stores(held_before);

        send_mem(1'b1, 1'(result_wide), target, tag + TAG_W'(1));
        wait_report(tag);
        expect_store(tag + TAG_W'(1), 1'(result_wide), result, result_other);
        commit(tag, 1'b1);
        send_mem(1'b1, source_wide, SRC_B, tag + TAG_W'(2));
        expect_store(tag + TAG_W'(2), source_wide, source[1], source[1]);
        commit(tag + TAG_W'(2), 1'b0);
      end else begin
        load_sources(tag - TAG_W'(3), source_wide, source[0], source[1], source[2]);

        // the operation, then a store of its result on the memory lane while it runs
        if (store != 0 && (mode & SEND_PAIR) != 0)
          send_pair(opcode, format, rounding, target, tag, operand, 1'b1, 1'(result_wide), target, tag + TAG_W'(1));
        else begin
          send_op(opcode, format, rounding, target, tag, operand);
          if (store != 0) send_mem(1'b1, 1'(result_wide), target, tag + TAG_W'(1));
        end
        wait_report(tag);

        held_before = held_cycles;
        if ((mode & SEND_STALL) != 0) hold_stores();
        if (store != 0) expect_store(tag + TAG_W'(1), 1'(result_wide), result, result_other);
        if (trap != 0) begin
          commit_trap(tag, cause);
          if (store != 0) commit(tag + TAG_W'(1), 1'b0);
        end else commit(tag, store != 0);
        if ((mode & SEND_STALL) != 0) begin
          repeat (STALL_CYCLES) @(negedge clk);
          release_stores(held_before);
        end
      end
      wait_stores();
      if (trap == 0) dst = (dst == 5'd31) ? 5'd4 : dst + 5'd1;
    end
    if (ops_failed != 0 && !$feof(file))
      $display("gate_ops: stopped after vector %0d at the first failure, so the later vectors were not sent", vectors);
    $fclose(file);
    repeat (idle_cycles) @(negedge clk);

    // nothing may be left waiting
    for (int t = 0; t < 128; t++) begin
      if (report_due[t]) op_check(1'b0, $sformatf("tag %0d never reported", t));
      if (load_due[t]) op_check(1'b0, $sformatf("load of tag %0d never reported", t));
    end
    if (store_head != store_tail) op_check(1'b0, "committed stores are left");
    if (trap_cycle >= 0) op_check(1'b0, "a trap output is still due");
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
    store_head = 0;
    store_tail = 0;
    trap_cycle = -1;
    pairs = 0;
    held_cycles = 0;
    flushes = 0;
    traps = 0;
    for (int t = 0; t < 128; t++) begin
      report_due[t] = 1'b0;
      report_seen[t] = 1'b0;
      load_due[t] = 1'b0;
      load_seen[t] = 1'b0;
    end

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
    #2;

    $display("gate_reset: %0d cycles, reset for %0d, %0d idle", cycle, reset_cycles, idle_cycles);
    $display("gate_reset: %0d passed, %0d failed", passed, failed);
    $display("gate_ops: %0d operations", vectors);
    $display("gate_ops: %0d dispatches on both lanes in one cycle, %0d store cycles under backpressure, %0d flushes, %0d traps",
             pairs, held_cycles, flushes, traps);
    $display("gate_ops: %0d passed, %0d failed", ops_passed, ops_failed);
    if (failed > 0 || ops_failed > 0) $fatal(1, "%0d reset and %0d operation checks failed", failed, ops_failed);
    $finish;
  end

endmodule
