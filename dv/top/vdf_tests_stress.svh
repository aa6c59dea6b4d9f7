  // classes of committed work that the mixed stream must reach
  localparam int STRESS_ADD = 0;
  localparam int STRESS_MUL64 = 1;
  localparam int STRESS_MUL128 = 2;
  localparam int STRESS_FMA64 = 3;
  localparam int STRESS_FMA128 = 4;
  localparam int STRESS_DIV = 5;
  localparam int STRESS_SQRT = 6;
  localparam int STRESS_REM = 7;
  localparam int STRESS_EXP = 8;
  localparam int STRESS_LN = 9;
  localparam int STRESS_LOG10 = 10;
  localparam int STRESS_EXP10 = 11;
  localparam int STRESS_CVT = 12;
  localparam int STRESS_LOAD = 13;
  localparam int STRESS_STORE = 14;
  localparam int STRESS_STATUS = 15;
  localparam int STRESS_CLASSES = 16;

  localparam string STRESS_CLASS_NAMES[STRESS_CLASSES] = '{
      "add pipe",
      "decimal64 multiply",
      "decimal128 multiply",
      "decimal64 FMA",
      "decimal128 FMA",
      "divide",
      "square root",
      "remainder",
      "exp",
      "ln",
      "log10",
      "10^x",
      "conversion",
      "load",
      "store",
      "status"
  };

  localparam logic [OPC_W-1:0] STRESS_CHAIN_OPS[20] = '{
      OP_ADD,
      OP_SUB,
      OP_MUL,
      OP_FMA,
      OP_FMA,
      OP_DIV,
      OP_SQRT,
      OP_MIN,
      OP_EXP,
      OP_LN,
      OP_LOG10,
      OP_EXP10,
      OP_CVT_D64DPD,
      OP_CVT_D64BID,
      OP_CVT_D128DPD,
      OP_CVT_D128BID,
      OP_QUANT,
      OP_RINTX,
      OP_MAX,
      OP_NEG
  };

  // The divider needs up to 12,327 cycles for a decimal128 remainder at the largest exponent
  // difference, so the watchdog is relaxed while one is in flight.
  localparam int STRESS_WATCHDOG = 3000;
  localparam int STRESS_REM_WATCHDOG = 15000;

  longint stress_committed        [STRESS_CLASSES];
  bit     stress_div_inside       [           128];
  bit     stress_elem_inside      [           128];
  int     stress_div_flushed;
  int     stress_div_kept;
  int     stress_elem_flushed;
  int     stress_elem_kept;
  int     stress_resets;
  longint stress_remainder_cycles;
  int     stress_block_left;
  int     stress_hold_left;
  longint stress_trigger_cycle;
  int     stress_flush_permille;
  longint stress_cycle_limit;

  function int stress_class(vdf_instr ins);
    case (ins.lane)
      LANE_LOAD: return STRESS_LOAD;
      LANE_STORE: return STRESS_STORE;
      default: ;
    endcase
    case (ins.opcode)
      OP_MUL: return ins.format[1] ? STRESS_MUL128 : STRESS_MUL64;
      OP_FMA: return ins.format[1] ? STRESS_FMA128 : STRESS_FMA64;
      OP_DIV: return STRESS_DIV;
      OP_SQRT: return STRESS_SQRT;
      OP_REM: return STRESS_REM;
      OP_EXP: return STRESS_EXP;
      OP_LN: return STRESS_LN;
      OP_LOG10: return STRESS_LOG10;
      OP_EXP10: return STRESS_EXP10;
      OP_SR_READ, OP_SR_WRITE: return STRESS_STATUS;
      default:
      return ins.opcode >= OP_CVT_D64DPD && ins.opcode <= OP_CVT_TO_PACKED_HI ?
          STRESS_CVT : STRESS_ADD;
    endcase
  endfunction

  function bit stress_remainder_busy();
    foreach (core.inflight[i])
    if (core.inflight[i].on_op_lane() && core.inflight[i].opcode == OP_REM &&
        !core.inflight[i].reported)
      return 1'b1;
    return 1'b0;
  endfunction

  // flushes that meet a divide or elementary operation inside its unit
  function void stress_sample_flush();
    tag_t flush_tag = core.plan_flush_tag;
    for (int t = 0; t < 128; t++) begin
      if (stress_div_inside[t]) begin
        if (tag_older(flush_tag, tag_t'(t))) begin
          stress_div_flushed++;
          stress_div_inside[t] = 1'b0;
        end else stress_div_kept++;
      end
      if (stress_elem_inside[t]) begin
        if (tag_older(flush_tag, tag_t'(t))) begin
          stress_elem_flushed++;
          stress_elem_inside[t] = 1'b0;
        end else stress_elem_kept++;
      end
    end
  endfunction

  function void stress_sample();
    longint now = core.cycle - 1;
    if (!vif.rst_n) begin
      foreach (stress_div_inside[t]) stress_div_inside[t] = 1'b0;
      foreach (stress_elem_inside[t]) stress_elem_inside[t] = 1'b0;
      return;
    end
    if (vif.div_in_valid) stress_div_inside[vif.div_in_tag] = 1'b1;
    if (vif.div_out_valid) stress_div_inside[vif.div_out_tag] = 1'b0;
    if (vif.elem_in_valid) stress_elem_inside[vif.elem_in_tag] = 1'b1;
    if (vif.elem_out_valid) stress_elem_inside[vif.elem_out_tag] = 1'b0;
    if (core.plan_flush) stress_sample_flush();
    foreach (core.plan_commit[k]) begin
      vdf_instr ins = core.plan_commit[k];
      if (ins.committed && ins.commit_cycle == now) stress_committed[stress_class(ins)]++;
    end
  endfunction

  // one cycle with the backpressure bursts and the watchdog set for the work in flight
  task stress_step();
    bit remainder = stress_remainder_busy();
    core.watchdog_limit = remainder ? STRESS_REM_WATCHDOG : STRESS_WATCHDOG;
    if (remainder) stress_remainder_cycles++;

    // Random flushes pause while a remainder is in flight, because one that runs for thousands of
    // cycles would otherwise be flushed and replayed without end. Flushes set on it still land.
    core.flush_permille = remainder ? 0 : stress_flush_permille;
    if (core.cycle > stress_cycle_limit && !core.hung) begin
      core.fail($sformatf("stress: the stream has not ended after %0d cycles", core.cycle));
      core.hung = 1'b1;
    end
    core.st_block = stress_block_left > 0;
    core.commit_hold = stress_hold_left > 0;
    if (stress_block_left > 0) stress_block_left--;
    if (stress_hold_left > 0) stress_hold_left--;
    core.step();
    stress_sample();
  endtask

  task stress_run(int cycles);
    repeat (cycles) begin
      if (core.hung) return;
      stress_step();
    end
  endtask

  task stress_drain(int limit = 400000);
    int spent = 0;
    stress_block_left = 0;
    stress_hold_left  = 0;
    while (core.busy() && !core.hung && spent < limit) begin
      stress_step();
      spent++;
    end
    if (core.busy() && !core.hung) begin
      core.fail($sformatf("work left after %0d cycles of drain", limit));
      core.hung = 1'b1;
    end
    stress_run(8);
  endtask

  // the core behaviour of the next stretch of the stream
  function void stress_reshape();
    int pick = $urandom_range(3);
    stim.recenter();

    // a tight stretch keeps every pipe busy, so that round slots and booked passes are contested
    if (vdf_stimulus::chance(25)) begin
      core.commit_delay_max = 1;
      core.load_latency_max = 3;
      core.st_ready_percent = 100;
      core.idle_percent = 0;
      core.commit_single_percent = 0;
      core.commit_skip_percent = 0;
      stress_flush_permille = $urandom_range(1);
    end else begin
      core.commit_delay_max = vdf_stimulus::chance(20) ? 40 : 4;
      core.load_latency_max = vdf_stimulus::chance(20) ? 40 : 15;
      core.st_ready_percent = pick == 0 ? 10 : pick == 1 ? 40 : pick == 2 ? 80 : 100;
      core.idle_percent = vdf_stimulus::chance(30) ? 10 : 0;
      core.commit_single_percent = vdf_stimulus::chance(30) ? 60 : 20;
      core.commit_skip_percent = 10;
      pick = $urandom_range(3);
      stress_flush_permille = pick == 0 ? 0 : pick == 1 ? 1 : pick == 2 ? 3 : 8;
      if (vdf_stimulus::chance(15)) stress_block_left = vdf_stimulus::urange(20, 300);
      if (vdf_stimulus::chance(10)) stress_hold_left = vdf_stimulus::urange(10, 120);
    end

    // Trap enables come in stretches, and inexact is enabled in few of them because nearly every
    // result then traps and flushes the work behind it.
    if (vdf_stimulus::chance(40)) begin
      logic [FLAG_W-1:0] enables = vdf_stimulus::chance(50) ? FLAG_W'($urandom) : '0;
      int_t value = stim.status_value(0, 3);
      if (!vdf_stimulus::chance(30)) enables[FLAG_INEXACT] = 1'b0;
      value[SR_ENABLES_LSB+:FLAG_W] = enables;
      core.push(op(
                OP_SR_WRITE,
                FMT_W'($urandom_range(
                    3
                )),
                RND_W'($urandom_range(
                    4
                )),
                any_reg(),
                any_reg(),
                any_reg(),
                value
                ));
    end
  endfunction

  // multiply or FMA in either format, on fresh operands or on earlier results
  function void stress_mul();
    logic [FMT_W-1:0] fmt = any_format();
    int target = product_target(fmt);
    reg_t a = any_reg();
    reg_t b = any_reg();
    reg_t c = any_reg();
    reg_t dst = vdf_stimulus::chance(20) ? a : any_reg();
    logic [OPC_W-1:0] opcode = vdf_stimulus::chance(50) ? OP_MUL : OP_FMA;
    if (vdf_stimulus::chance(70))
      core.push(load_operand(a, fmt, mul_operand(fmt, target / 2 + exponent_offset())));
    else if (recent.size() > 0) a = recent[$urandom_range(recent.size()-1)];
    if (vdf_stimulus::chance(70))
      core.push(load_operand(b, fmt, mul_operand(fmt, target / 2 + exponent_offset())));
    if (opcode == OP_FMA && vdf_stimulus::chance(70))
      core.push(load_operand(c, fmt, mul_operand(fmt, target + vdf_stimulus::urange(-20, 20))));
    core.push(op(opcode, fmt, stim.rounding(20, 1), a, b, dst, '0, c));
    recent.push_back(dst);
    if (recent.size() > 4) void'(recent.pop_front());
    if (vdf_stimulus::chance(30)) core.push(store(dst, fmt[1] || vdf_stimulus::chance(20)));
  endfunction

  // divide, square root or remainder on whatever the registers hold
  function void stress_divider_raw();
    int pick = $urandom_range(9);
    logic [OPC_W-1:0] opcode = pick < 5 ? OP_DIV : pick < 9 ? OP_SQRT : OP_REM;
    logic [FMT_W-1:0] fmt = any_format();
    reg_t a = any_reg();
    reg_t b = any_reg();
    reg_t dst = any_reg();
    if (vdf_stimulus::chance(60)) core.push(load_operand(a, fmt, stim.operand(fmt)));
    if (vdf_stimulus::chance(60)) core.push(load_operand(b, fmt, stim.operand(fmt)));
    core.push(op(opcode, fmt, stim.rounding(20, 1), a, b, dst));
    recent.push_back(dst);
    if (recent.size() > 4) void'(recent.pop_front());
  endfunction

  function void stress_elem();
    logic [OPC_W-1:0] opcode = ELEM_OPS[$urandom_range(3)];
    logic [FMT_W-1:0] fmt = any_format();
    reg_t source = any_reg();
    reg_t dst = vdf_stimulus::chance(30) ? source : any_reg();
    if (recent.size() > 0 && vdf_stimulus::chance(20)) begin
      source = recent[$urandom_range(recent.size()-1)];
      fmt = reg_format[source];
    end else begin
      core.push(load_operand(source, fmt, elem_operand(opcode, fmt)));
    end
    core.push(op(opcode, fmt, stim.rounding(20, 1), source, source, dst));
    recent.push_back(dst);
    if (recent.size() > 4) void'(recent.pop_front());
    if (vdf_stimulus::chance(25)) core.push(store(dst, fmt[1]));
  endfunction

  // a run of operations, each reading the result of the one before
  function void stress_chain();
    int   length = vdf_stimulus::urange(2, 6);
    reg_t source = recent.size() > 0 ? recent[recent.size()-1] : any_reg();
    for (int k = 0; k < length; k++) begin
      logic [OPC_W-1:0] opcode = STRESS_CHAIN_OPS[$urandom_range(19)];
      logic [FMT_W-1:0] fmt = vdf_stimulus::chance(85) ? reg_format[source] : any_format();
      reg_t other = vdf_stimulus::chance(30) ? source : any_reg();
      reg_t dst = vdf_stimulus::chance(25) ? source : any_reg();
      core.push(op(opcode, fmt, stim.rounding(20, 1), source, other, dst, '0, any_reg()));
      if (opcode >= OP_CVT_D64DPD && opcode <= OP_CVT_D128BID)
        reg_format[dst] = cvt_result_format(opcode, fmt);
      if (vdf_stimulus::chance(20)) core.push(store(dst, reg_format[dst][1]));
      source = dst;
    end
    recent.push_back(source);
    if (recent.size() > 4) void'(recent.pop_front());
  endfunction

  function void stress_memory();
    repeat (vdf_stimulus::urange(
        1, 4
    )) begin
      reg_t target = any_reg();
      if (vdf_stimulus::chance(60)) begin
        logic [FMT_W-1:0] fmt = any_format();
        core.push(load_operand(
                  target, fmt, vdf_stimulus::chance(20) ? stim.junk() : stim.operand(fmt)));
      end else core.push(store(target, reg_format[target][1] || vdf_stimulus::chance(40)));
    end
  endfunction

  // the youngest divide or elementary operation queued, for a flush in its lifetime
  function void stress_arm_flush();
    if (core.trigger_ins != null && !core.trigger_done && core.cycle < stress_trigger_cycle + 400)
      return;
    for (int i = core.upcoming.size() - 1; i >= 0; i--) begin
      vdf_instr ins = core.upcoming[i];
      if (ins.on_op_lane() && ins.opcode inside {OP_DIV, OP_SQRT, OP_REM, OP_EXP, OP_LN, OP_LOG10,
                                                   OP_EXP10}) begin
        int last = vdf_core::elementary(ins.opcode) ? 110 : 60;
        core.set_trigger(ins, $urandom_range(last), 1'($urandom_range(1)));
        stress_trigger_cycle = core.cycle;
        return;
      end
    end
  endfunction

  function void stress_group();
    int pick = $urandom_range(99);
    if (pick < 20) core.push(random_instr(25, 10, 3, 2, 1));
    else if (pick < 34) stress_mul();
    else if (pick < 41) push_divider_op();
    else if (pick < 44) stress_divider_raw();
    else if (pick < 54) stress_elem();
    else if (pick < 62) cvt_push(CVT_OPS[$urandom_range(10)], any_format(), stim.rounding(20, 1));
    else if (pick < 72) stress_chain();
    else if (pick < 82) stress_memory();
    else if (pick < 84)
      core.push(op(OP_SR_READ, any_format(), RM_TIES_EVEN, any_reg(), any_reg(), any_reg()));
    else core.push(random_instr(20, 8, 2, 20, 1));
    if (pick >= 34 && pick < 54 && vdf_stimulus::chance(25)) stress_arm_flush();
  endfunction

  function void stress_report();
    string missing = "";
    string counts = "";
    for (int k = 0; k < STRESS_CLASSES; k++) begin
      counts = {counts, $sformatf(" %0s %0d,", STRESS_CLASS_NAMES[k], stress_committed[k])};
      if (stress_committed[k] == 0) missing = {missing, " ", STRESS_CLASS_NAMES[k], ","};
    end
    $display("measure: committed%0s", counts);
    $display(
        "measure: %0d flushes, %0d traps, %0d resets, divides flushed %0d kept %0d, elementary flushed %0d kept %0d, %0d cycles with a remainder in flight",
        core.flushes, core.traps, stress_resets, stress_div_flushed, stress_div_kept,
        stress_elem_flushed, stress_elem_kept, stress_remainder_cycles);
    core.elem_summary();
    if (missing == "") core.pass();
    else core.fail($sformatf("stress: nothing committed of%0s", missing));
    if (core.traps > 0 && stress_resets > 0 && core.elem_checked > 0) core.pass();
    else
      core.fail($sformatf(
                "stress: %0d traps, %0d resets, %0d elementary results checked",
                core.traps,
                stress_resets,
                core.elem_checked
                ));
    if (stress_div_flushed > 0 && stress_elem_flushed > 0) core.pass();
    else
      core.fail($sformatf(
                "stress: no flush removed a divide (%0d) or an elementary operation (%0d) in its unit",
                stress_div_flushed,
                stress_elem_flushed
                ));
  endfunction

  // every operation class in one stream on both lanes, with flushes, traps, backpressure and resets
  task test_stress();
    int count = size > 0 ? size : 4000;
    int reset_at[2];
    reset_at[0] = vdf_stimulus::urange(count / 4, count / 2);
    reset_at[1] = vdf_stimulus::chance(50) ? vdf_stimulus::urange(count / 2 + 1, count - 1) : -1;
    lively();
    stress_flush_permille = 5;
    stress_cycle_limit = 60 * longint'(count) + 200000;
    core.trap_flush_wait_max = 4;
    settle();
    for (int n = 0; n < count; n++) begin
      if (n % 150 == 0) stress_reshape();
      stress_group();
      while (core.upcoming.size() > 40 && !core.hung) stress_step();
      if (n % 60 == 59) stress_run($urandom_range(40));
      if (n == reset_at[0] || n == reset_at[1]) begin
        stress_run($urandom_range(20));
        core.request_reset(1 + $urandom_range(2));
        stress_resets++;
      end
      if (core.hung) return;
    end
    stress_drain();
    if (!core.hung) stress_report();
  endtask
