class vdf_tests;

  virtual vdf_tb_if             vif;
  vdf_core                      core;
  vdf_stimulus                  stim;
  string                        name;
  int                           seed;
  int                           size;
  logic             [FMT_W-1:0] reg_format[NUM_REGS];
  reg_t                         recent    [       $];

  localparam logic [OPC_W-1:0] ADD_PIPE_OPS[13] = '{
      OP_ADD,
      OP_SUB,
      OP_CMPQ,
      OP_CMPS,
      OP_MIN,
      OP_MAX,
      OP_QUANT,
      OP_RESCALE,
      OP_RINT,
      OP_RINTX,
      OP_COPY,
      OP_NEG,
      OP_ABS
  };
  localparam logic [OPC_W-1:0] LATER_PIPE_OPS[24] = '{
      OP_MUL,
      OP_FMA,
      OP_DIV,
      OP_SQRT,
      OP_REM,
      OP_EXP,
      OP_LN,
      OP_LOG10,
      OP_EXP10,
      OP_CVT_D64DPD,
      OP_CVT_D64BID,
      OP_CVT_D128DPD,
      OP_CVT_D128BID,
      OP_CVT_FROM_S64,
      OP_CVT_FROM_U64,
      OP_CVT_TO_S64,
      OP_CVT_TO_U64,
      OP_CVT_FROM_PACKED,
      OP_CVT_TO_PACKED_LO,
      OP_CVT_TO_PACKED_HI,
      OP_CVT_FROM_B64,
      OP_CVT_TO_B64,
      OP_SR_READ,
      OP_SR_WRITE
  };

  function new(virtual vdf_tb_if bus);
    vif = bus;
  endfunction

  // builders
  function vdf_instr op(logic [OPC_W-1:0] opcode, logic [FMT_W-1:0] fmt, logic [RND_W-1:0] rnd,
                        reg_t a, reg_t b, reg_t dst, int_t value = '0, reg_t c = '0);
    vdf_instr ins = new();
    ins.lane = LANE_OP;
    ins.opcode = opcode;
    ins.format = fmt;
    ins.rounding = rnd;
    ins.src[0] = a;
    ins.src[1] = b;
    ins.src[2] = c;
    ins.dst = dst;
    ins.int_operand = value;
    if (op_writes_dst(opcode_e'(opcode))) reg_format[dst] = fmt;
    return ins;
  endfunction

  function vdf_instr load(reg_t r, data_t image, bit wide);
    vdf_instr ins = new();
    ins.lane = LANE_LOAD;
    ins.mem_reg = r;
    ins.image = image;
    ins.wide = wide;
    ins.upper_junk = {$urandom, $urandom};
    return ins;
  endfunction

  function vdf_instr store(reg_t r, bit wide);
    vdf_instr ins = new();
    ins.lane = LANE_STORE;
    ins.mem_reg = r;
    ins.wide = wide;
    return ins;
  endfunction

  // load an operand image for the given format into r
  function vdf_instr load_operand(reg_t r, logic [FMT_W-1:0] fmt, data_t image);
    reg_format[r] = fmt;
    return load(r, image, fmt[1] || image[127:64] != 64'd0 || vdf_stimulus::chance(30));
  endfunction

  function reg_t any_reg();
    return reg_t'($urandom);
  endfunction

  function logic [FMT_W-1:0] any_format();
    return FMT_W'($urandom_range(3));
  endfunction

  function data_t negate(logic [FMT_W-1:0] fmt, data_t image);
    if (fmt[1]) image[127] = !image[127];
    else image[63] = !image[63];
    return image;
  endfunction

  function int_t status_word(logic [2:0] rmode, logic [FLAG_W-1:0] enables);
    int_t value = '0;
    value[SR_RMODE_LSB+:3] = rmode;
    value[SR_ENABLES_LSB+:FLAG_W] = enables;
    return value;
  endfunction

  function int_t int_operand_for(logic [OPC_W-1:0] opcode, logic [FMT_W-1:0] fmt);
    case (opcode)
      OP_RESCALE: return stim.rescale_target(fmt);
      OP_SR_WRITE: return stim.status_value(10, 5);
      OP_CVT_FROM_B64: return stim.binary64();
      default: return {$urandom, $urandom};
    endcase
  endfunction

  // one operation of the add pipe with fresh operands in two registers
  function void push_fresh(logic [OPC_W-1:0] opcode, logic [FMT_W-1:0] fmt, data_t a, data_t b,
                           logic [RND_W-1:0] rnd, bit keep_result);
    reg_t ra = any_reg();
    reg_t rb = reg_t'(int'(ra) + 1 + int'($urandom_range(NUM_REGS - 2)));
    reg_t rd = vdf_stimulus::chance(30) ? ra : any_reg();
    core.push(load_operand(ra, fmt, a));
    core.push(load_operand(rb, fmt, b));
    core.push(op(opcode, fmt, rnd, ra, rb, rd, int_operand_for(opcode, fmt)));
    if (keep_result && op_writes_dst(opcode_e'(opcode)))
      core.push(store(rd, fmt[1] || vdf_stimulus::chance(20)));
  endfunction

  // random instruction for the mixed streams
  function vdf_instr random_instr(int load_percent = 25, int store_percent = 10,
                                  int status_percent = 2, int later_percent = 2,
                                  int illegal_percent = 1, int reg_span = NUM_REGS);
    int pick = $urandom_range(99);
    reg_t target = reg_t'($urandom_range(reg_span - 1));
    logic [OPC_W-1:0] opcode;
    logic [FMT_W-1:0] fmt;
    reg_t a;
    reg_t b;
    reg_t c;
    vdf_instr ins;
    if (pick < load_percent) begin
      fmt = any_format();
      ins = load_operand(target, fmt, stim.operand(fmt));
      recent.push_back(target);
      if (recent.size() > 4) void'(recent.pop_front());
      return ins;
    end
    if (pick < load_percent + store_percent)
      return store(target, reg_format[target][1] || vdf_stimulus::chance(20));
    pick = $urandom_range(99);
    if (pick < status_percent) opcode = vdf_stimulus::chance(50) ? OP_SR_READ : OP_SR_WRITE;
    else if (pick < status_percent + later_percent) opcode = LATER_PIPE_OPS[$urandom_range(23)];
    else if (pick < status_percent + later_percent + illegal_percent) opcode = OPC_W'($urandom);
    else opcode = ADD_PIPE_OPS[$urandom_range(12)];
    a = recent.size() > 0 && vdf_stimulus::chance(40) ? recent[$urandom_range(recent.size()-1)] :
        reg_t'($urandom_range(reg_span - 1));
    b = recent.size() > 0 && vdf_stimulus::chance(30) ? recent[$urandom_range(recent.size()-1)] :
        reg_t'($urandom_range(reg_span - 1));
    c = reg_t'($urandom_range(reg_span - 1));
    fmt = vdf_stimulus::chance(75) ? reg_format[a] : any_format();
    if (vdf_stimulus::chance(illegal_percent)) fmt = FMT_W'(4 + $urandom_range(3));
    ins = op(
        opcode,
        fmt,
        stim.rounding(
            20, illegal_percent
        ),
        a,
        b,
        target,
        int_operand_for(
            opcode, fmt
        ),
        c
    );
    if (op_writes_dst(opcode_e'(opcode))) begin
      recent.push_back(target);
      if (recent.size() > 4) void'(recent.pop_front());
    end
    return ins;
  endfunction

  // core behaviour presets
  function void calm();
    core.commit_delay_min = 1;
    core.commit_delay_max = 1;
    core.load_latency_min = 1;
    core.load_latency_max = 4;
    core.st_ready_percent = 100;
    core.idle_percent = 0;
    core.offer_unready_percent = 0;
    core.commit_single_percent = 0;
    core.commit_skip_percent = 0;
    core.flush_permille = 0;
    core.junk_load_percent = 0;
    core.trap_flush_wait_max = 0;
  endfunction

  function void lively();
    core.commit_delay_min = 1;
    core.commit_delay_max = 4;
    core.load_latency_min = 1;
    core.load_latency_max = 20;
    core.st_ready_percent = 75;
    core.idle_percent = 8;
    core.offer_unready_percent = 50;
    core.commit_single_percent = 20;
    core.commit_skip_percent = 10;
    core.junk_load_percent = 5;
    core.trap_flush_wait_max = 3;
  endfunction

  // run and summary
  task run();
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("size=%d", size)) size = 0;
    void'($urandom(seed));
    stim = new();
    core = new(vif, stim);
    foreach (reg_format[r]) reg_format[r] = FMT_D64_DPD;
    vif.rst_n = 1'b0;
    core.drive_reset();
    core.request_reset(2 + $urandom_range(3));
    lively();
    case (name)
      "smoke": test_smoke();
      "addops": test_addops();
      "corners": test_corners();
      "chains": test_chains();
      "waw": test_waw();
      "fullq": test_full_queues();
      "stpair": test_store_pairs();
      "lsqorder": test_lsq_order();
      "reset": test_reset();
      "reset1": test_reset1();
      "flush": test_flush();
      "illegal": test_illegal();
      "status": test_status();
      "random": test_random();
      "latency": test_latency();
      "throughput": test_throughput();
      "one": test_one();
      "stress": test_stress();
      "edges": test_edges();
      "trap_timing": test_trap_timing();
      "lsq_lookup": test_lsq_lookup();
      "cb_lookup": test_cb_lookup();
      "regpress": test_regpress();
      default: begin
        bit found = 1'b0;
        run_mul_test(found);
        if (!found) run_div_test(found);
        if (!found) run_cvt_test(found);
        if (!found) run_elem_test(found);
        if (!found) run_bin_test(found);
        if (!found) run_bin_traffic_test(found);
        if (!found) run_residue_test(found);
        if (!found) run_fault_test(found);
        if (!found) core.fail($sformatf("unknown test %0s", name));
      end
    endcase
    finish();
  endtask

  task finish();
    int failed;
    if (!core.hung) core.drain(20000);
    failed = core.failed + vif.invariant_failures + vdf_tb_error_count();
    $display(
        "top_%0s: seed %0d, %0d cycles, %0d operations, %0d loads, %0d dual dispatches, %0d flushes, %0d traps",
        name, seed, core.cycle, core.op_accepts, core.load_accepts, core.dual_dispatch_cycles,
        core.flushes, core.traps);
    $display("top_%0s: %0d passed, %0d failed", name, core.passed, failed);
    vdf_tb_exit(failed > 0 || core.passed == 0 ? 1 : 0);
  endtask

  // reload registers after the first reset, then wait until the unit is empty
  task settle();
    core.run(8);
    core.drain();
  endtask

  // tests
  task test_smoke();
    calm();
    settle();
    for (int f = 0; f < 4; f++) begin
      logic [FMT_W-1:0] fmt = FMT_W'(f);
      core.push(load_operand(5'd1, fmt, stim.finite(fmt)));
      core.push(load_operand(5'd2, fmt, stim.finite(fmt)));
      core.push(op(OP_ADD, fmt, RM_TIES_EVEN, 5'd1, 5'd2, 5'd3));
      core.push(store(5'd3, fmt[1]));
      core.drain();
    end
  endtask

  task test_addops();
    int count = size > 0 ? size : 30;
    lively();
    core.commit_delay_max = 3;
    core.load_latency_max = 8;
    settle();
    for (int f = 0; f < 4; f++) begin
      logic [FMT_W-1:0] fmt = FMT_W'(f);
      foreach (ADD_PIPE_OPS[i]) begin
        stim.recenter();
        for (int n = 0; n < count; n++) begin
          data_t a = vdf_stimulus::chance(70) ? stim.finite(fmt) : stim.operand(fmt);
          data_t b = vdf_stimulus::chance(70) ? stim.finite(fmt) : stim.operand(fmt);
          push_fresh(ADD_PIPE_OPS[i], fmt, a, b, stim.rounding(20), vdf_stimulus::chance(30));
        end
        core.run(20);
      end
    end
    core.drain();
  endtask

  task test_corners();
    lively();
    core.flush_permille = 0;
    settle();
    for (int f = 0; f < 4; f++) begin
      logic [FMT_W-1:0] fmt = FMT_W'(f);
      int p = vdf_stimulus::precision(fmt);
      int top = vdf_stimulus::max_biased_exp(fmt);

      // quantize to the ends of the exponent range
      for (int n = 0; n < 24; n++) begin
        int target = n % 4 == 0 ? 0 : n % 4 == 1 ? top : n % 4 == 2 ? 1 : top - 1;
        data_t b = vdf_stimulus::encode_finite(
            fmt, 1'($urandom), vdf_stimulus::random_digits(1), target
        );
        data_t a = vdf_stimulus::chance(80) ? stim.finite(fmt) : stim.extreme(fmt);
        push_fresh(OP_QUANT, fmt, a, b, stim.rounding(20), 1'b1);
      end

      // rescale to exponents in and out of range
      for (int n = 0; n < 24; n++) begin
        reg_t ra = any_reg();
        reg_t rd = any_reg();
        core.push(load_operand(
                  ra, fmt, vdf_stimulus::chance(80) ? stim.finite(fmt) : stim.extreme(fmt)));
        core.push(op(OP_RESCALE, fmt, stim.rounding(20), ra, ra, rd, stim.rescale_target(fmt)));
        core.push(store(rd, fmt[1]));
      end

      // non-canonical encodings in every operand position
      foreach (ADD_PIPE_OPS[i]) begin
        logic [OPC_W-1:0] opcode = ADD_PIPE_OPS[i];
        if (!(opcode inside {OP_ADD, OP_SUB, OP_CMPQ, OP_CMPS, OP_QUANT})) continue;
        for (int position = 0; position < 3; position++) begin
          for (int n = 0; n < 10; n++) begin
            data_t a = position == 1 ? stim.finite(fmt) : stim.noncanonical(fmt);
            data_t b = position == 0 ? stim.finite(fmt) : stim.noncanonical(fmt);
            push_fresh(opcode, fmt, a, b, stim.rounding(20), 1'b1);
          end
        end
      end

      // signaling NaN with the longest payload
      foreach (ADD_PIPE_OPS[i]) begin
        data_t snan = stim.longest_snan(fmt);
        push_fresh(ADD_PIPE_OPS[i], fmt, snan, stim.finite(fmt), stim.rounding(0), 1'b1);
        push_fresh(ADD_PIPE_OPS[i], fmt, stim.nan(fmt, 1'b0), snan, stim.rounding(0), 1'b1);
        push_fresh(ADD_PIPE_OPS[i], fmt, stim.finite(fmt), snan, stim.rounding(0), 1'b1);
      end

      // exact zero sums in every rounding direction, also through the dynamic mode
      for (int rnd = 0; rnd < 5; rnd++) begin
        for (int n = 0; n < 4; n++) begin
          data_t a = stim.finite(fmt);
          data_t zero_a = vdf_stimulus::encode_finite(
              fmt, 1'($urandom), '0, stim.random_exponent(fmt)
          );
          data_t zero_b = vdf_stimulus::encode_finite(
              fmt, 1'($urandom), '0, stim.random_exponent(fmt)
          );
          push_fresh(OP_ADD, fmt, a, negate(fmt, a), RND_W'(rnd), 1'b1);
          push_fresh(OP_SUB, fmt, a, a, RND_W'(rnd), 1'b1);
          push_fresh(OP_ADD, fmt, zero_a, zero_b, RND_W'(rnd), 1'b1);
          push_fresh(OP_SUB, fmt, zero_a, zero_b, RND_W'(rnd), 1'b1);
        end
        core.push(
            op(OP_SR_WRITE, FMT_D64_DPD, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0, status_word(3'(rnd), '0)));
        for (int n = 0; n < 4; n++) begin
          data_t a = stim.finite(fmt);
          push_fresh(OP_ADD, fmt, a, negate(fmt, a), RM_DYNAMIC, 1'b1);
          push_fresh(OP_SUB, fmt, a, a, RM_DYNAMIC, 1'b1);
        end
        core.push(op(OP_SR_WRITE, FMT_D64_DPD, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0, status_word(3'd0, '0)
                  ));
      end
      core.run(40);
    end
    core.drain();
  endtask

  task test_chains();
    lively();
    core.flush_permille = 0;
    settle();
    for (int f = 0; f < 4; f++) begin
      logic [FMT_W-1:0] fmt = FMT_W'(f);

      // back to back through the round-output bypass
      core.push(load_operand(5'd1, fmt, stim.finite(fmt)));
      core.push(load_operand(5'd2, fmt, stim.finite(fmt)));
      for (int n = 0; n < 16; n++) core.push(op(OP_ADD, fmt, stim.rounding(20), 5'd1, 5'd2, 5'd1));
      core.push(store(5'd1, fmt[1]));

      // through the completion buffer, where the producer waits for its commit
      for (int n = 0; n < 6; n++) begin
        vdf_instr producer = op(OP_SUB, fmt, stim.rounding(20), 5'd1, 5'd2, 5'd3);
        producer.commit_delay = 20 + $urandom_range(20);
        core.push(producer);
        for (int k = 0; k < n; k++) core.push(op(OP_MAX, fmt, RM_TIES_EVEN, 5'd4, 5'd5, 5'd6));
        core.push(op(OP_ADD, fmt, stim.rounding(20), 5'd3, 5'd1, 5'd7));
        core.push(op(OP_QUANT, fmt, stim.rounding(20), 5'd7, 5'd3, 5'd8));
        core.push(store(5'd8, fmt[1]));
      end

      // through the load queue, with the data before, during and after issue
      for (int n = 0; n < 12; n++) begin
        vdf_instr value = load_operand(
            5'd9, fmt, vdf_stimulus::chance(80) ? stim.finite(fmt) : stim.operand(fmt)
        );
        value.latency = $urandom_range(30);
        if (value.latency == 0) value.latency = 1;
        value.commit_delay = vdf_stimulus::chance(50) ? 1 : 25;
        core.push(value);
        for (int k = 0; k < n % 4; k++) core.push(op(OP_MIN, fmt, RM_TIES_EVEN, 5'd4, 5'd5, 5'd6));
        core.push(op(OP_ADD, fmt, stim.rounding(20), 5'd9, 5'd2, 5'd10));
        core.push(op(OP_CMPQ, fmt, RM_TIES_EVEN, 5'd9, 5'd10, 5'd0));
        core.push(store(5'd9, vdf_stimulus::chance(50)));
      end
      core.drain();
    end

    // dense random dependencies over six registers
    for (int n = 0; n < (size > 0 ? size : 1500); n++) core.push(random_instr(25, 10, 1, 0, 0, 6));
    core.drain();
  endtask

  // hold commits until every listed instruction is complete, then let them commit together
  task commit_together(vdf_instr group[$]);
    int spent = 0;
    bit all_done;
    core.commit_hold = 1'b1;
    foreach (group[i]) core.push(group[i]);
    do begin
      core.step();
      spent++;
      all_done = 1'b1;
      foreach (group[i]) if (!group[i].complete()) all_done = 1'b0;
    end while (!all_done && spent < 500 && !core.hung);
    core.commit_hold = 1'b0;
    core.drain();
    for (int i = 0; i + 1 < group.size(); i += 2) begin
      if (group[i].committed && group[i+1].committed && group[i].commit_cycle == group[i+1].commit_cycle)
        core.pass();
      else
        core.fail(
            $sformatf(
            "pair not committed in one cycle: %0s / %0s", group[i].describe(), group[i+1].describe()
            ));
    end
  endtask

  task test_waw();
    calm();
    settle();
    for (int n = 0; n < 24; n++) begin
      logic [FMT_W-1:0] fmt = any_format();
      reg_t r = reg_t'(8 + $urandom_range(7));
      vdf_instr group[$];
      core.push(load_operand(5'd1, fmt, stim.finite(fmt)));
      core.push(load_operand(5'd2, fmt, stim.finite(fmt)));
      core.drain();
      case (n % 4)
        0: begin
          group.push_back(op(OP_ADD, fmt, RM_TIES_EVEN, 5'd1, 5'd2, r));
          group.push_back(op(OP_SUB, fmt, RM_TIES_EVEN, 5'd1, 5'd2, r));
        end
        1: begin
          group.push_back(load_operand(r, fmt, stim.finite(fmt)));
          group.push_back(op(OP_ADD, fmt, RM_TIES_EVEN, 5'd1, 5'd2, r));
        end
        2: begin
          group.push_back(op(OP_ADD, fmt, RM_TIES_EVEN, 5'd1, 5'd2, r));
          group.push_back(load_operand(r, fmt, stim.finite(fmt)));
        end
        default: begin
          group.push_back(load_operand(r, fmt, stim.finite(fmt)));
          group.push_back(load_operand(r, fmt, stim.finite(fmt)));
        end
      endcase
      commit_together(group);
      core.push(store(r, 1'b1));
      core.push(op(OP_COPY, fmt, RM_TIES_EVEN, r, r, 5'd3));
      core.push(store(5'd3, 1'b1));
      core.drain();
    end

    // random write-after-write pressure on two registers
    lively();
    for (int n = 0; n < 600; n++) core.push(random_instr(30, 15, 1, 0, 0, 2));
    core.drain();
  endtask

  task test_store_pairs();
    calm();
    settle();
    for (int n = 0; n < 32; n++) begin
      logic [FMT_W-1:0] fmt = any_format();
      reg_t r = reg_t'(8 + $urandom_range(7));
      bit wide = fmt[1] || vdf_stimulus::chance(50);
      vdf_instr writer;
      vdf_instr group[$];
      core.push(load_operand(5'd1, fmt, stim.finite(fmt)));
      core.push(load_operand(5'd2, fmt, stim.finite(fmt)));
      core.drain();
      writer = (n / 2) % 2 == 0 ? op(OP_ADD, fmt, RM_TIES_EVEN, 5'd1, 5'd2, r) :
          load_operand(r, fmt, stim.operand(fmt));
      if (n % 2 == 0) begin
        group.push_back(writer);
        group.push_back(store(r, wide));
      end else begin
        group.push_back(store(r, wide));
        group.push_back(writer);
      end
      commit_together(group);
    end
  endtask

  task test_full_queues();
    int op_low_before;
    int mem_low_before;
    calm();
    settle();

    // issue queue behind a slow load
    op_low_before = core.op_ready_low_cycles;
    begin
      vdf_instr slow = load_operand(5'd1, FMT_D64_DPD, stim.finite(FMT_D64_DPD));
      slow.latency = 80;
      core.push(slow);
      for (int n = 0; n < 24; n++)
      core.push(op(OP_ADD, FMT_D64_DPD, RM_TIES_EVEN, 5'd1, 5'd2, reg_t'(3 + n % 4)));
    end
    core.drain();
    if (core.op_ready_low_cycles > op_low_before) core.pass();
    else core.fail("the issue queue never filled");

    // completion buffer with late commits
    op_low_before = core.op_ready_low_cycles;
    core.commit_delay_min = 120;
    core.commit_delay_max = 120;
    for (int n = 0; n < 40; n++)
      core.push(op(OP_ADD, any_format(), RM_TIES_EVEN, 5'd1, 5'd2, reg_t'(3 + n % 8)));
    core.drain();
    if (core.op_ready_low_cycles > op_low_before) core.pass();
    else core.fail("the completion buffer never filled");
    calm();

    // load and store queue held full by committed stores
    mem_low_before = core.mem_ready_low_cycles;
    core.st_block  = 1'b1;
    for (int n = 0; n < 30; n++) begin
      if (n % 3 == 2)
        core.push(load_operand(reg_t'(20 + n % 8), FMT_D128_DPD, stim.operand(FMT_D128_DPD)));
      else core.push(store(reg_t'(n), vdf_stimulus::chance(50)));
      core.push(op(OP_MIN, FMT_D64_BID, RM_TIES_EVEN, 5'd1, 5'd2, 5'd3));
    end
    core.run(150);
    core.st_block = 1'b0;
    core.drain();
    if (core.mem_ready_low_cycles > mem_low_before) core.pass();
    else core.fail("the load and store queue never filled");

    // everything at once
    lively();
    core.commit_delay_min = 1;
    core.commit_delay_max = 60;
    core.load_latency_max = 40;
    core.st_ready_percent = 20;
    for (int n = 0; n < 800; n++) core.push(random_instr(30, 20, 1, 1, 0));
    core.drain();
  endtask

  // load tag 20 refused for a full queue must hold back the add tag 21 that reads its register
  task test_lsq_order();
    vdf_instr value;
    vdf_instr reader;
    bit seen = 1'b0;
    calm();
    settle();
    core.offer_unready_percent = 100;
    core.next_tag = tag_t'(20 - LSQ_DEPTH);
    core.base_tag = core.next_tag - 1;
    core.st_block = 1'b1;
    for (int n = 0; n < LSQ_DEPTH; n++) core.push(store(reg_t'(n), vdf_stimulus::chance(50)));
    value  = load_operand(5'd5, FMT_D64_DPD, stim.finite(FMT_D64_DPD));
    reader = op(OP_ADD, FMT_D64_DPD, RM_TIES_EVEN, 5'd5, 5'd1, 5'd6);
    core.push(value);
    core.push(reader);
    core.push(op(OP_CMPQ, FMT_D64_DPD, RM_TIES_EVEN, 5'd5, 5'd1, 5'd0));
    core.push(store(5'd6, 1'b0));
    for (int n = 0; n < 60; n++) begin
      core.step();
      if (core.plan_mem == value && !vif.mem_ready && core.pending.size() > 1 && core.pending[1] == reader &&
          !reader.accepted)
        seen = 1'b1;
    end
    core.st_block = 1'b0;
    core.drain();
    if (seen && value.tag == tag_t'(20) && reader.tag == tag_t'(21)) core.pass();
    else
      core.fail($sformatf(
                "the refused load was not set up (seen %0d, tags %0d and %0d)",
                seen,
                value.tag,
                reader.tag
                ));
  endtask

  task test_reset();
    lively();
    core.idle_percent = 0;
    settle();
    for (int round = 0; round < 8; round++) begin
      longint start_cycle = core.cycle;
      for (int n = 0; n < 300; n++) core.push(random_instr());
      core.run(40 + $urandom_range(300));
      core.request_reset(1 + $urandom_range(3));
      core.run(6);
      // the reload puts a load and a status read side by side in the first cycle after reset
      if (core.reset_end_cycle > start_cycle && core.first_dual_after_reset) core.pass();
      else core.fail("no transfer on both lanes in the first cycle after reset");
    end
    core.drain();
  endtask

  // operations seen between the entry and the exit of each pipe
  bit reset1_inside[5][128];

  function void reset1_track(pipe_e pipe, logic in_valid, tag_t in_tag, logic out_valid,
                             tag_t out_tag);
    if (out_valid) reset1_inside[pipe][out_tag] = 1'b0;
    if (in_valid) reset1_inside[pipe][in_tag] = 1'b1;
  endfunction

  task reset1_step();
    core.step();
    if (core.in_reset) begin
      foreach (reset1_inside[p, t]) reset1_inside[p][t] = 1'b0;
      return;
    end
    reset1_track(PIPE_ADD, vif.add_in_valid, vif.add_in_tag, vif.add_out_valid, vif.add_out_tag);
    reset1_track(PIPE_MUL, vif.mul_in_valid, vif.mul_in_tag, vif.mul_out_valid, vif.mul_out_tag);
    reset1_track(PIPE_DIV, vif.div_in_valid, vif.div_in_tag, vif.div_out_valid, vif.div_out_tag);
    reset1_track(PIPE_ELEM, vif.elem_in_valid, vif.elem_in_tag, vif.elem_out_valid,
                 vif.elem_out_tag);
    reset1_track(PIPE_CVT, vif.cvt_in_valid, vif.cvt_in_tag, vif.cvt_out_valid, vif.cvt_out_tag);
  endtask

  // A tag counts only while its operation belongs to the pipe, so that a borrowed pass seen on the
  // vdf_mul probe never stands in for a multiply.
  function bit pipe_busy(pipe_e pipe);
    for (int t = 0; t < 128; t++) begin
      vdf_instr ins = core.live[t];
      if (reset1_inside[pipe][t] && ins != null && ins.lane == LANE_OP && op_pipe(
              opcode_e'(ins.opcode)
          ) == pipe)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // the state a one-cycle reset must meet: every pipe busy, loads waiting for data, a store not yet
  // committed and committed stores held by the load-store unit
  function bit reset1_ready();
    bit load_waiting = 1'b0;
    bit store_open = 1'b0;
    for (int p = 0; p < 5; p++) if (!pipe_busy(pipe_e'(p))) return 1'b0;
    foreach (core.inflight[i]) begin
      vdf_instr ins = core.inflight[i];
      if (ins.lane == LANE_LOAD && !ins.data_sent) load_waiting = 1'b1;
      if (ins.lane == LANE_STORE && !ins.committed) store_open = 1'b1;
    end
    return load_waiting && store_open && core.store_out.size() > 0 && vif.st_valid && !vif.st_ready;
  endfunction

  // The exp and the divide hold back the commit of everything younger, so only as many short
  // operations follow them as the 16-entry completion buffer takes.
  task reset1_traffic(int round);
    logic [FMT_W-1:0] wide_fmt = round % 2 == 0 ? FMT_D128_DPD : FMT_D128_BID;
    logic [FMT_W-1:0] narrow_fmt = round % 2 == 0 ? FMT_D64_BID : FMT_D64_DPD;
    int p = vdf_stimulus::precision(wide_fmt);
    vdf_instr slow;
    core.push(load_operand(5'd1, wide_fmt, elem_lead(wide_fmt, 1'($urandom_range(1)), 2, 1)));
    core.push(load_operand(5'd2, wide_fmt, elem_encode(wide_fmt, 1'b0, random_coefficient(p), -10)
              ));
    core.push(load_operand(5'd3, wide_fmt, elem_encode(wide_fmt, 1'b1, random_coefficient(p), -20)
              ));
    core.push(load_operand(5'd4, narrow_fmt, stim.finite(narrow_fmt)));
    core.push(load_operand(5'd5, narrow_fmt, stim.finite(narrow_fmt)));
    core.push(
        op(
        OP_SR_WRITE, FMT_D64_DPD, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0, status_word(3'(1 + round % 4), '0)
        ));
    core.drain();
    core.st_block = 1'b1;
    core.push(store(5'd4, 1'b0));
    core.push(store(5'd2, 1'b1));
    core.push(op(OP_EXP, wide_fmt, RM_TIES_EVEN, 5'd1, 5'd1, 5'd10));
    core.push(op(OP_DIV, wide_fmt, RM_TIES_EVEN, 5'd2, 5'd3, 5'd11));
    slow = load_operand(5'd20, narrow_fmt, stim.finite(narrow_fmt));
    slow.latency = 80;
    core.push(slow);
    core.push(store(5'd5, 1'b0));
    for (int n = 0; n < 12; n++) begin
      case (n % 3)
        0: core.push(op(OP_CVT_D128DPD, narrow_fmt, RM_TIES_EVEN, 5'd4, 5'd4, reg_t'(12 + n % 4)));
        1: core.push(op(OP_MUL, narrow_fmt, RM_TIES_EVEN, 5'd4, 5'd5, reg_t'(16 + n % 4)));
        default: core.push(op(OP_ADD, narrow_fmt, RM_TIES_EVEN, 5'd4, 5'd5, reg_t'(24 + n % 4)));
      endcase
      if (n % 4 == 3) begin
        vdf_instr value = load_operand(reg_t'(21 + n / 4), narrow_fmt, stim.finite(narrow_fmt));
        value.latency = 60;
        core.push(value);
      end
    end
  endtask

  // first instructions after reset: both lanes, the operation lane alone, the memory lane alone
  function void reset1_first(int variant, int round, ref vdf_instr first[$]);
    vdf_instr convert = op(
        OP_CVT_FROM_S64, any_format(), stim.rounding(0), 5'd0, 5'd0, 5'd0, {$urandom, $urandom}
    );
    vdf_instr read = op(OP_SR_READ, FMT_D64_DPD, RM_TIES_EVEN, 5'd0, 5'd0, 5'd9);
    logic [FMT_W-1:0] fmt = any_format();
    vdf_instr value = load_operand(5'd6, fmt, stim.operand(fmt));
    first.delete();
    case (variant)
      0: begin
        first.push_back(round < 3 ? convert : value);
        first.push_back(round < 3 ? value : read);
      end
      1: begin
        first.push_back(round < 3 ? read : convert);
        first.push_back(round < 3 ? convert : read);
      end
      default: begin
        first.push_back(value);
        first.push_back(round < 3 ? load_operand(5'd7, fmt, stim.operand(fmt)) : store(5'd6, fmt[1]
                        ));
      end
    endcase
  endfunction

  task test_reset1();
    calm();
    settle();
    for (int round = 0; round < 6; round++) begin
      int variant = round % 3;
      int waited = 0;
      int_t status_before;
      vdf_instr first[$];
      string what = variant == 0 ? "both lanes" : variant == 1 ? "operation lane alone" :
          "memory lane alone";
      calm();
      reset1_traffic(round);
      while (!reset1_ready() && waited < 400 && !core.hung) begin
        reset1_step();
        waited++;
      end
      if (core.hung) return;
      if (!reset1_ready()) begin
        core.fail($sformatf(
                  "round %0d: the traffic never reached every pipe, loads and held stores", round));
        core.st_block = 1'b0;
        core.drain();
        continue;
      end
      core.pass();
      core.trace($sformatf(
                 "round %0d: one-cycle reset after %0d cycles of traffic, %0d in flight, %0d stores held",
                 round,
                 waited,
                 core.inflight.size(),
                 core.store_out.size()
                 ));

      // one reset cycle, with offers on both lanes that must be refused
      status_before = vif.status;
      reset1_first(variant, round, first);
      foreach (first[i]) core.after_reset.push_back(first[i]);
      core.reset_stray = 1'b1;
      core.reset_stray_store = round >= 3;
      core.request_reset(1);
      core.st_block = 1'b0;
      reset1_step();
      core.reset_stray = 1'b0;
      if (!core.in_reset || core.reset_cycles != 0)
        core.fail($sformatf("round %0d: the testbench did not hold reset for one cycle", round));

      // first cycle after reset
      reset1_step();
      if (core.in_reset || core.reset_end_cycle != core.cycle - 1)
        core.fail($sformatf("round %0d: the testbench did not end reset after one cycle", round));
      if (status_before == SR_RESET)
        core.fail($sformatf(
                  "round %0d: the status register held its reset value before reset", round));
      else if (vif.status == SR_RESET) core.pass();
      else
        core.fail($sformatf(
                  "round %0d: status register %016h after reset (%016h before), reset value %016h",
                  round,
                  vif.status,
                  status_before,
                  SR_RESET
                  ));
      case (variant)
        0: begin
          if (first[0].accept_cycle == core.reset_end_cycle && first[1].accept_cycle == core.reset_end_cycle &&
              first[0].accepted && first[1].accepted)
            core.pass();
          else
            core.fail($sformatf(
                      "round %0d, %0s: %0s and %0s not both taken in the first cycle after reset",
                      round,
                      what,
                      first[0].describe(),
                      first[1].describe()
                      ));
        end
        default: begin
          bit idle = variant == 1 ? core.plan_mem == null : core.plan_op == null;
          if (first[0].accepted && first[0].accept_cycle == core.reset_end_cycle && idle &&
              !core.first_dual_after_reset)
            core.pass();
          else
            core.fail($sformatf(
                      "round %0d, %0s: %0s not taken alone in the first cycle after reset",
                      round,
                      what,
                      first[0].describe()
                      ));
        end
      endcase

      // normal traffic, checked by the scoreboard
      lively();
      for (int n = 0; n < 300; n++) core.push(random_instr());
      core.drain();
      if (core.hung) return;
      if (first[1].committed) core.pass();
      else core.fail($sformatf("round %0d: %0s was never committed", round, first[1].describe()));
    end
  endtask

  task test_flush();
    calm();
    settle();
    for (int kind = 0; kind < 6; kind++) begin
      for (int keep = 0; keep < 2; keep++) begin
        for (int offset = 0; offset < 30; offset++) begin
          logic [FMT_W-1:0] fmt = kind == 1 ? FMT_D128_BID : kind == 5 ? FMT_D128_DPD : FMT_D64_DPD;
          vdf_instr target;
          core.push(load_operand(5'd1, fmt, stim.finite(fmt)));
          core.push(load_operand(5'd2, fmt, stim.finite(fmt)));
          core.drain();
          case (kind)
            0, 1, 5: target = op(OP_ADD, fmt, RM_TIES_EVEN, 5'd1, 5'd2, 5'd3);
            2: target = load_operand(5'd3, fmt, stim.finite(fmt));
            3: target = store(5'd1, 1'b0);
            default:
            target = op(
                OP_SR_WRITE,
                fmt,
                RM_TIES_EVEN,
                5'd0,
                5'd0,
                5'd0,
                status_word(
                    3'($urandom_range(4)), '0)
            );
          endcase
          if (target.lane == LANE_LOAD) target.latency = 1 + offset % 7;
          core.push(target);
          core.push(op(OP_ADD, fmt, RM_TIES_EVEN, 5'd3, 5'd1, 5'd4));
          core.push(store(5'd4, fmt[1]));
          core.push(load_operand(5'd5, fmt, stim.finite(fmt)));
          core.push(op(OP_SR_READ, fmt, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0));
          core.set_trigger(target, offset, keep[0]);
          core.drain();
          if (core.hung) return;
        end
      end
    end
    if (core.flushes > 0) core.pass();
    else core.fail("no flush was injected");

    // random flushes over a mixed stream
    lively();
    core.flush_permille = 40;
    for (int n = 0; n < 1500; n++) core.push(random_instr());
    core.drain();
  endtask

  task test_illegal();
    lively();
    settle();
    for (int opc = 0; opc < 64; opc++) begin
      if (op_legal(OPC_W'(opc))) continue;
      core.push(op(
                OPC_W'(opc),
                any_format(),
                RM_TIES_EVEN,
                any_reg(),
                any_reg(),
                any_reg(),
                {
                  $urandom, $urandom
                }
                ));
      core.push(op(OP_ADD, FMT_D64_DPD, RM_TIES_EVEN, 5'd1, 5'd2, 5'd3));
      core.push(store(5'd3, 1'b1));
    end
    for (int fmt = 4; fmt < 8; fmt++) begin
      foreach (ADD_PIPE_OPS[i])
      core.push(op(ADD_PIPE_OPS[i], FMT_W'(fmt), RM_TIES_EVEN, 5'd1, 5'd2, 5'd4));
      core.push(store(5'd4, 1'b1));
    end
    for (int rnd = 5; rnd < 7; rnd++) begin
      foreach (ADD_PIPE_OPS[i])
      core.push(op(ADD_PIPE_OPS[i], FMT_D64_DPD, RND_W'(rnd), 5'd1, 5'd2, 5'd5));
      core.push(store(5'd5, 1'b1));
    end
    for (int rmode = 5; rmode < 8; rmode++) begin
      core.push(
          op(OP_SR_WRITE, FMT_D64_DPD, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0, status_word(3'(rmode), 5'h1f)
          ));
      core.push(op(OP_SR_READ, FMT_D64_DPD, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0));
    end
    foreach (LATER_PIPE_OPS[i]) begin
      for (int fmt = 0; fmt < 4; fmt++) begin
        core.push(op(
                  LATER_PIPE_OPS[i],
                  FMT_W'(fmt),
                  stim.rounding(
                      20
                  ),
                  any_reg(),
                  any_reg(),
                  5'd6,
                  int_operand_for(
                      LATER_PIPE_OPS[i], FMT_W'(fmt)
                  ),
                  any_reg()
                  ));
        core.push(store(5'd6, 1'b1));
      end
    end
    core.drain();
  endtask

  task test_status();
    lively();
    settle();
    for (int n = 0; n < (size > 0 ? size : 120); n++) begin
      logic [FMT_W-1:0] fmt = any_format();
      core.push(op(OP_SR_WRITE, fmt, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0, stim.status_value(30, 8)));
      for (int k = 0; k < 4; k++) begin
        data_t a = vdf_stimulus::chance(50) ? stim.extreme(fmt) : stim.finite(fmt);
        data_t b = vdf_stimulus::chance(50) ? stim.extreme(fmt) : stim.operand(fmt);
        logic [OPC_W-1:0] opcode = ADD_PIPE_OPS[$urandom_range(12)];
        push_fresh(opcode, fmt, a, b, vdf_stimulus::chance(60) ? RM_DYNAMIC : stim.rounding(0),
                   1'b1);
      end
      begin
        data_t a = stim.finite(fmt);
        push_fresh(OP_ADD, fmt, a, negate(fmt, a), RM_DYNAMIC, 1'b1);
      end
      core.push(op(OP_SR_READ, fmt, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0));
      if (n % 8 == 7) core.push(op(OP_SR_WRITE, fmt, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0, '0));
    end
    core.drain();
  endtask

  // one operation with operands and status register from plusargs, to reproduce a failure alone
  task test_one();
    logic [OPC_W-1:0] opcode;
    logic [FMT_W-1:0] fmt;
    logic [RND_W-1:0] rnd;
    data_t a;
    data_t b;
    data_t c;
    int_t value;
    int_t status;
    if (!$value$plusargs("opcode=%h", opcode)) opcode = OP_ADD;
    if (!$value$plusargs("format=%d", fmt)) fmt = FMT_D64_DPD;
    if (!$value$plusargs("round=%d", rnd)) rnd = RM_TIES_EVEN;
    if (!$value$plusargs("a=%h", a)) a = '0;
    if (!$value$plusargs("b=%h", b)) b = '0;
    if (!$value$plusargs("c=%h", c)) c = '0;
    if (!$value$plusargs("int=%h", value)) value = '0;
    if (!$value$plusargs("status=%h", status)) status = '0;
    core.verbose = 1'b1;
    calm();
    settle();
    core.push(op(OP_SR_WRITE, FMT_D64_DPD, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0, status));
    core.push(load(5'd1, a, 1'b1));
    core.push(load(5'd2, b, 1'b1));
    core.push(load(5'd3, c, 1'b1));
    core.push(op(opcode, fmt, rnd, 5'd1, 5'd2, 5'd4, value, 5'd3));
    core.push(store(5'd4, 1'b1));
    core.push(op(OP_SR_READ, FMT_D64_DPD, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0));
    core.drain();
  endtask

  task test_random();
    int count = size > 0 ? size : 20000;
    lively();
    core.flush_permille = 5;
    settle();
    for (int n = 0; n < count; n++) begin
      if (n % 500 == 0) begin
        stim.recenter();
        core.commit_delay_max = vdf_stimulus::chance(20) ? 40 : 4;
        core.load_latency_max = vdf_stimulus::chance(20) ? 40 : 15;
        core.st_ready_percent = vdf_stimulus::chance(20) ? 20 : 80;
      end
      core.push(random_instr());
      if (n % 100 == 99) core.run(60);
      if (n % 7000 == 6999) core.request_reset(1 + $urandom_range(2));
      if (core.hung) return;
    end
    core.drain();
  endtask

  // latency with empty queues
  task measure_latency(logic [OPC_W-1:0] opcode, logic [FMT_W-1:0] fmt, int unit_target,
                       int report_target, string what);
    vdf_instr target;
    int unit_cycles;
    int report_cycles;
    core.push(load_operand(5'd1, fmt, stim.finite(fmt)));
    core.push(load_operand(5'd2, fmt, stim.finite(fmt)));
    core.drain();
    target = op(opcode, fmt, RM_TIES_EVEN, 5'd1, 5'd2, 5'd3, '0);
    core.push(target);
    core.drain();
    if (!target.reported) begin
      core.fail($sformatf("no report to measure for %0s", what));
      return;
    end
    report_cycles = int'(target.report_cycle - target.accept_cycle);
    if (report_cycles == report_target) core.pass();
    else
      core.fail($sformatf(
                "%0s: dispatch to report %0d cycles, the interface manual gives %0d",
                what,
                report_cycles,
                report_target
                ));
    if (unit_target > 0) begin
      longint entry = core.add_in_cycle[target.tag];
      longint leave = core.add_out_cycle[target.tag];
      unit_cycles = entry > target.accept_cycle && leave > entry ? int'(leave - entry) : -1;
      if (unit_cycles == unit_target) core.pass();
      else
        core.fail($sformatf("%0s: %0d cycles in vdf_add, target %0d", what, unit_cycles, unit_target
                  ));
      $display(
          "measure: %0s, %0d cycles in vdf_add (target %0d), dispatch to report %0d cycles (table %0d)",
          what, unit_cycles, unit_target, report_cycles, report_target);
    end else begin
      $display("measure: %0s, dispatch to report %0d cycles (table %0d)", what, report_cycles,
               report_target);
    end
  endtask

  task test_latency();
    calm();
    core.load_latency_max = 1;
    settle();
    measure_latency(OP_ADD, FMT_D64_DPD, ADD_LAT_D64, 10, "decimal64 DPD add");
    measure_latency(OP_ADD, FMT_D64_BID, ADD_LAT_D64, 10, "decimal64 BID add");
    measure_latency(OP_ADD, FMT_D128_DPD, ADD_LAT_D128, 12, "decimal128 DPD add");
    measure_latency(OP_ADD, FMT_D128_BID, ADD_LAT_D128, 13, "decimal128 BID add (two BID sources)");
    measure_latency(OP_COPY, FMT_D128_BID, ADD_LAT_D128, 12, "decimal128 BID copy (one source)");
    measure_latency(OP_SR_READ, FMT_D64_DPD, 0, 10, "status read");
    measure_latency(6'h3f, FMT_D64_DPD, 0, 10, "illegal operation");
    measure_latency(OP_MUL, FMT_D64_DPD, 0, 14, "decimal64 DPD multiply");
    measure_latency(OP_MUL, FMT_D128_DPD, 0, 17, "decimal128 DPD multiply");
  endtask

  // independent decimal64 operations on the operation lane beside independent loads
  task measure_stream(logic [OPC_W-1:0] opcode, string what);
    vdf_instr stream[$];
    int count = size > 0 ? size : 1200;
    int warmup = count / 6;
    int steady = count - 1 - warmup;
    longint span;
    real rate;
    calm();
    core.load_latency_min = 10;
    core.load_latency_max = 10;
    for (int r = 0; r < 8; r++)
      core.push(load_operand(reg_t'(r), FMT_D64_DPD, stim.finite(FMT_D64_DPD)));
    core.drain();
    for (int n = 0; n < count; n++) begin
      vdf_instr work = op(
          opcode,
          FMT_D64_DPD,
          RM_TIES_EVEN,
          reg_t'(n % 8),
          reg_t'((n + 3) % 8),
          reg_t'(16 + n % 16),
          '0,
          reg_t'((n + 5) % 8)
      );
      stream.push_back(work);
      core.push(work);
      core.push(load(reg_t'(8 + n % 8), stim.operand(FMT_D64_DPD), 1'b0));
    end
    core.drain();
    span = stream[count-1].accept_cycle - stream[warmup].accept_cycle;
    rate = real'(steady) / real'(span);
    $display(
        "measure: %0s with one load per cycle, %0.3f operations per cycle over %0d operations (target 1)",
        what, rate, count - warmup);
    if (span == longint'(steady)) core.pass();
    else
      core.fail($sformatf("%0s: %0d cycles from operation %0d to %0d, %0d at full rate", what,
                          span, warmup, count - 1, steady));
  endtask

  task test_throughput();
    settle();
    measure_stream(OP_ADD, "sustained decimal64 add");
    measure_stream(OP_FMA, "sustained decimal64 FMA");
  endtask

  `include "vdf_tests_mul.svh"
  `include "vdf_tests_div.svh"
  `include "vdf_tests_cvt.svh"
  `include "vdf_tests_elem.svh"
  `include "vdf_tests_forward.svh"
  `include "vdf_tests_worst.svh"
  `include "vdf_tests_stress.svh"
  `include "vdf_tests_edges.svh"
  `include "vdf_tests_trap.svh"
  `include "vdf_tests_lsq.svh"
  `include "vdf_tests_cb.svh"
  `include "vdf_tests_regpress.svh"
  `include "vdf_tests_bin.svh"
  `include "vdf_tests_bin_traffic.svh"
  `include "vdf_tests_residue.svh"
  `include "vdf_tests_fault.svh"

endclass
