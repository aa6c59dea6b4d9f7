  // youngest-producer lookup of the CB and the LSQ with every operation on two to four registers

  localparam logic [OPC_W-1:0] PRESS_ADD_OPS[8] = '{
      OP_ADD,
      OP_ADD,
      OP_SUB,
      OP_MIN,
      OP_MAX,
      OP_QUANT,
      OP_RINTX,
      OP_NEG
  };
  localparam logic [OPC_W-1:0] PRESS_CVT_OPS[10] = '{
      OP_CVT_D64DPD,
      OP_CVT_D64BID,
      OP_CVT_D128DPD,
      OP_CVT_D128BID,
      OP_CVT_TO_S64,
      OP_CVT_TO_U64,
      OP_CVT_FROM_S64,
      OP_CVT_FROM_U64,
      OP_CVT_TO_PACKED_LO,
      OP_CVT_TO_PACKED_HI
  };
  localparam int PRESS_HISTORY = 160;

  reg_t     press_regs          [$];
  vdf_instr press_history       [$];
  vdf_instr press_before        [$];
  longint   press_entry         [5] [128];
  int       press_hold_left;
  longint   press_cycle_limit;
  int       press_block_left;

  // situations reached
  longint   press_readers;
  longint   press_sources;
  longint   press_writers       [5];
  longint   press_multi_cb;
  longint   press_cb_and_load;
  longint   press_multi_load;
  longint   press_several;
  longint   press_cb_wraps;
  longint   press_cb_below;
  longint   press_lsq_below;
  int       press_flush_waiting;
  longint   press_flush_pairs;
  int       press_flush_kept;
  int       press_flush_beside;
  longint   press_cb_full;
  longint   press_lsq_full;
  int       press_reset_ops;
  int       press_reset_mem;
  int       press_reset_pairs;

  function reg_t press_reg();
    return press_regs[$urandom_range(press_regs.size()-1)];
  endfunction

  // writes register r, as a CB entry or as a load
  function bit press_writes(vdf_instr ins, reg_t r);
    if (ins.lane == LANE_LOAD) return ins.mem_reg == r;
    if (ins.lane != LANE_OP || ins.illegal) return 1'b0;
    return op_writes_dst(opcode_e'(ins.opcode)) && ins.dst == r;
  endfunction

  // the result can be bypassed or read before cycle now
  function bit press_done(vdf_instr ins, longint now);
    if (ins.lane == LANE_LOAD) return ins.data_sent && ins.data_cycle < now;
    return ins.reported && ins.report_cycle < now;
  endfunction

  // A decimal128 BID operation spends one issue cycle per used source and enters its pipe from the
  // last, so the first is taken as its issue.
  function longint press_issue(vdf_instr ins);
    logic [NUM_SRC-1:0] used = op_sources(opcode_e'(ins.opcode));
    longint entry = press_entry[op_pipe(opcode_e'(ins.opcode))][ins.tag];
    int extra = ins.format == FMT_D128_BID && used != '0 ? $countones(used) - 1 : 0;
    if (entry <= ins.accept_cycle) return -1;
    return entry - longint'(PIPE_BASE) - longint'(extra);
  endfunction

  function void press_probe(pipe_e pipe, logic valid, tag_t tag, longint now);
    vdf_instr ins;
    if (!valid) return;
    ins = core.live[tag];
    if (ins == null || !ins.accepted || ins.lane != LANE_OP) return;
    if (op_pipe(opcode_e'(ins.opcode)) != pipe) return;
    if (now < ins.accept_cycle + 1 + longint'(PIPE_BASE) || press_entry[pipe][tag] > ins.accept_cycle)
      return;
    press_entry[pipe][tag] = now;
  endfunction

  // The CB and the LSQ allocate in program order from reset and a flush gives back the youngest
  // entries, so the allocation counts of the core model give each entry's ring position.
  function void press_reader(vdf_instr reader);
    logic [NUM_SRC-1:0] used = op_sources(opcode_e'(reader.opcode));
    longint issue = press_issue(reader);
    if (issue < 0) begin
      core.fail($sformatf("no pipe entry seen for %0s", reader.describe()));
      return;
    end

    // allocation at ring position 0 while the entry at the last position is held
    if (reader.cb_index > 0 && reader.cb_index % CB_DEPTH == 0) begin
      for (int i = press_history.size() - 1; i >= 0; i--) begin
        if (!press_history[i].on_op_lane()) continue;
        if (press_history[i].commit_cycle >= issue) press_cb_wraps++;
        break;
      end
    end

    if (reader.illegal || used == '0) return;
    press_readers++;
    for (int s = 0; s < NUM_SRC; s++) begin
      int writers = 0;
      int loads = 0;
      longint youngest_cb = 0;
      longint youngest_load = 0;
      bit cb_below = 1'b0;
      bit lsq_below = 1'b0;
      if (!used[s]) continue;
      press_sources++;
      for (int i = press_history.size() - 1; i >= 0; i--) begin
        vdf_instr producer = press_history[i];
        if (producer.commit_cycle < issue) break;
        if (!press_writes(producer, reader.src[s])) continue;
        if (producer.lane == LANE_LOAD) begin
          if (loads == 0) youngest_load = producer.mem_index % LSQ_DEPTH;
          else if (producer.mem_index % LSQ_DEPTH > youngest_load) lsq_below = 1'b1;
          loads++;
        end else begin
          if (writers == 0) youngest_cb = producer.cb_index % CB_DEPTH;
          else if (producer.cb_index % CB_DEPTH > youngest_cb) cb_below = 1'b1;
          writers++;
        end
      end
      if (writers >= 2) press_multi_cb++;
      if (writers >= 1 && loads >= 1) press_cb_and_load++;
      if (loads >= 2) press_multi_load++;
      if (writers + loads >= 2) press_several++;
      if (cb_below) press_cb_below++;
      if (lsq_below) press_lsq_below++;
      if (writers > 4) writers = 4;
      press_writers[writers]++;
    end
  endfunction

  // removed producers whose readers wait for them, from the work in flight before the flush
  function void press_flush(longint now);
    vdf_instr seen[$] = press_before;
    tag_t flush_tag = core.plan_flush_tag;
    int pairs = 0;
    bit kept = 1'b0;
    bit beside = 1'b0;
    vdf_instr fresh[$];
    if (core.plan_op != null && core.plan_op.accepted && core.plan_op.accept_cycle == now)
      fresh.push_back(core.plan_op);
    if (core.plan_mem != null && core.plan_mem.accepted && core.plan_mem.accept_cycle == now) begin
      if (fresh.size() > 0 && core.plan_mem.seq < fresh[0].seq) fresh.push_front(core.plan_mem);
      else fresh.push_back(core.plan_mem);
    end
    foreach (fresh[i]) seen.push_back(fresh[i]);

    foreach (seen[i]) begin
      vdf_instr reader = seen[i];
      logic [NUM_SRC-1:0] used;
      if (!reader.on_op_lane() || reader.illegal || reader.committed) continue;
      used = op_sources(opcode_e'(reader.opcode));
      for (int s = 0; s < NUM_SRC; s++) begin
        int producer = -1;
        if (!used[s]) continue;
        for (int j = i - 1; j >= 0 && producer < 0; j--)
        if (press_writes(seen[j], reader.src[s])) producer = j;
        if (producer < 0 || seen[producer].committed || press_done(seen[producer], now)) continue;

        // the reader waits, and the flush removes its producer or a younger one
        if (tag_older(flush_tag, seen[producer].tag)) begin
          pairs++;
          for (int k = producer - 1; k >= 0; k--) begin
            if (!press_writes(seen[k], reader.src[s])) continue;
            if (!seen[k].committed) kept = 1'b1;
            break;
          end
        end else if (!tag_older(flush_tag, reader.tag)) begin
          for (int k = i + 1; k < seen.size(); k++)
          if (press_writes(seen[k], reader.src[s]) && tag_older(flush_tag, seen[k].tag))
            beside = 1'b1;
        end
      end
    end
    if (pairs > 0) press_flush_waiting++;
    if (kept) press_flush_kept++;
    if (beside) press_flush_beside++;
    press_flush_pairs += pairs;
  endfunction

  // the CB and the IQ full, and the LSQ full, as the work in flight shows
  function void press_occupancy();
    int ops = 0;
    int entries = core.store_out.size();
    foreach (core.inflight[i]) begin
      if (core.inflight[i].on_op_lane()) ops++;
      else entries++;
    end
    if (ops >= CB_DEPTH + IQ_DEPTH) press_cb_full++;
    if (entries >= LSQ_DEPTH) press_lsq_full++;
  endfunction

  function void press_sample();
    longint now = core.cycle - 1;
    if (core.in_reset) begin
      press_history.delete();
      return;
    end
    press_probe(PIPE_ADD, vif.add_in_valid, vif.add_in_tag, now);
    press_probe(PIPE_MUL, vif.mul_in_valid, vif.mul_in_tag, now);
    press_probe(PIPE_DIV, vif.div_in_valid, vif.div_in_tag, now);
    press_probe(PIPE_ELEM, vif.elem_in_valid, vif.elem_in_tag, now);
    press_probe(PIPE_CVT, vif.cvt_in_valid, vif.cvt_in_tag, now);
    if (core.plan_flush) press_flush(now);
    foreach (core.plan_commit[k]) begin
      vdf_instr ins = core.plan_commit[k];
      if (!ins.committed || ins.commit_cycle != now) continue;
      if (ins.on_op_lane()) press_reader(ins);
      if (ins.lane == LANE_STORE) continue;
      press_history.push_back(ins);
      if (press_history.size() > PRESS_HISTORY) void'(press_history.pop_front());
    end
    press_occupancy();
  endfunction

  // A flush or trap that keeps coming back replays the same work without end while the watchdog
  // sees progress, so the stream also has a cycle limit.
  task press_step();
    if (core.cycle > press_cycle_limit && !core.hung) begin
      core.fail($sformatf("regpress: the stream has not ended after %0d cycles", core.cycle));
      core.hung = 1'b1;
    end
    core.st_block = press_block_left > 0;
    core.commit_hold = press_hold_left > 0;
    if (press_block_left > 0) press_block_left--;
    if (press_hold_left > 0) press_hold_left--;
    press_before = core.inflight;
    core.step();
    press_sample();
  endtask

  task press_drain(int limit = 200000);
    int spent = 0;
    press_hold_left  = 0;
    press_block_left = 0;
    while (core.busy() && !core.hung && spent < limit) begin
      press_step();
      spent++;
    end
    if (core.busy() && !core.hung) begin
      core.fail($sformatf("work left after %0d cycles of drain", limit));
      core.hung = 1'b1;
    end
  endtask

  // new registers and core behaviour for the next stretch
  function void press_reshape();
    int count = vdf_stimulus::urange(2, 4);
    int pick = $urandom_range(3);
    press_regs.delete();
    while (press_regs.size() < count) begin
      reg_t r = any_reg();
      bit   taken = 1'b0;
      foreach (press_regs[i]) taken = taken || press_regs[i] == r;
      if (!taken) press_regs.push_back(r);
    end
    stim.recenter();

    // commits held for long keep several writers of each register in the CB
    if (vdf_stimulus::chance(90)) begin
      core.commit_delay_min = 20;
      core.commit_delay_max = 100;
    end else begin
      core.commit_delay_min = 1;
      core.commit_delay_max = 6;
    end
    core.load_latency_max = vdf_stimulus::chance(40) ? 60 : 20;
    core.st_ready_percent = pick == 0 ? 15 : pick == 1 ? 50 : 90;
    core.commit_single_percent = vdf_stimulus::chance(30) ? 60 : 20;
    pick = $urandom_range(3);
    core.flush_permille = pick == 0 ? 2 : pick == 1 ? 6 : 12;
    if (vdf_stimulus::chance(50)) press_hold_left = vdf_stimulus::urange(20, 150);
    if (vdf_stimulus::chance(30)) press_block_left = vdf_stimulus::urange(20, 200);
  endfunction

  // 64- and 128-bit loads, a quarter of them with their data late
  function vdf_instr press_load();
    reg_t r = press_reg();
    logic [FMT_W-1:0] fmt = any_format();
    vdf_instr ins = load_operand(
        r, fmt, vdf_stimulus::chance(70) ? stim.finite(fmt) : stim.operand(fmt)
    );
    if (fmt[1] && vdf_stimulus::chance(15)) ins.wide = 1'b0;
    if (vdf_stimulus::chance(25)) ins.latency = vdf_stimulus::urange(30, 90);
    return ins;
  endfunction

  function vdf_instr press_op();
    int pick = $urandom_range(99);
    reg_t a = press_reg();
    reg_t b = press_reg();
    reg_t c = press_reg();
    reg_t dst = press_reg();
    logic [FMT_W-1:0] fmt = vdf_stimulus::chance(80) ? reg_format[a] : any_format();
    logic [OPC_W-1:0] opcode;
    int_t value = '0;
    vdf_instr ins;
    if (pick < 26) opcode = PRESS_ADD_OPS[$urandom_range(7)];
    else if (pick < 42) opcode = OP_FMA;
    else if (pick < 56) opcode = OP_MUL;
    else if (pick < 66) opcode = vdf_stimulus::chance(50) ? OP_CMPQ : OP_CMPS;
    else if (pick < 88) opcode = PRESS_CVT_OPS[$urandom_range(9)];
    else if (pick < 89) opcode = OP_CVT_FROM_PACKED;
    else if (pick < 95) opcode = vdf_stimulus::chance(70) ? OP_DIV : OP_SQRT;
    else begin
      opcode = ELEM_OPS[$urandom_range(3)];
      fmt = reg_format[a];
    end
    if (opcode inside {OP_CVT_FROM_S64, OP_CVT_FROM_U64}) value = cvt_integer();
    else value = int_operand_for(opcode, fmt);
    ins = op(opcode, fmt, stim.rounding(20), a, b, dst, value, c);
    if (op_writes_dst(opcode_e'(opcode))) reg_format[dst] = cvt_result_format(opcode, fmt);
    return ins;
  endfunction

  function vdf_instr press_instr();
    int pick = $urandom_range(99);
    if (pick < 25) return press_load();
    if (pick < 33) begin
      reg_t r = press_reg();
      return store(r, reg_format[r][1] || vdf_stimulus::chance(30));
    end
    return press_op();
  endfunction

  // Reset with the CB, the IQ and much of the LSQ held, then a load and a reader of its register in
  // the first cycle after it. The register file is undefined after reset, so the reader has no other
  // source.
  task press_reset();
    reg_t r = press_reg();
    reg_t dst = press_reg();
    logic [FMT_W-1:0] fmt = any_format();
    int waited = 0;
    int idle = core.idle_percent;
    vdf_instr value;
    vdf_instr reader;
    press_hold_left = 400;
    while (waited < 400 && !core.hung) begin
      int ops = 0;
      int entries = core.store_out.size();
      foreach (core.inflight[i]) begin
        if (core.inflight[i].on_op_lane()) ops++;
        else entries++;
      end
      if (ops >= CB_DEPTH + IQ_DEPTH / 2 && entries >= LSQ_DEPTH / 2) break;
      if (core.upcoming.size() < 8) core.push(press_instr());
      press_step();
      waited++;
    end
    foreach (core.inflight[i]) begin
      if (core.inflight[i].on_op_lane()) press_reset_ops++;
      else press_reset_mem++;
    end
    press_reset_mem += core.store_out.size();

    value = load_operand(r, fmt, stim.finite(fmt));
    value.latency = 1 + $urandom_range(3);
    reader = op(OP_FMA, fmt, stim.rounding(0), r, r, dst, '0, r);
    core.after_reset.push_back(value);
    core.after_reset.push_back(reader);
    core.after_reset.push_back(store(dst, fmt[1]));
    core.idle_percent = 0;
    press_hold_left   = 0;
    core.request_reset(1);
    press_step();
    press_step();
    core.idle_percent = idle;
    if (value.accepted && reader.accepted && value.accept_cycle == core.reset_end_cycle &&
        reader.accept_cycle == core.reset_end_cycle)
      press_reset_pairs++;
    else
      core.fail($sformatf(
                "load %0s and reader %0s not taken in the first cycle after reset",
                value.describe(),
                reader.describe()
                ));
  endtask

  function void press_report();
    string missing = "";
    $display(
        "measure: %0d readers, %0d sources, CB writers in flight at issue 0/1/2/3/4+ %0d %0d %0d %0d %0d",
        press_readers, press_sources, press_writers[0], press_writers[1], press_writers[2],
        press_writers[3], press_writers[4]);
    $display(
        "measure: sources with two or more CB writers %0d, with a CB writer and an older load %0d, with two or more loads %0d, with two or more producers %0d",
        press_multi_cb, press_cb_and_load, press_multi_load, press_several);
    $display(
        "measure: CB allocations that wrap %0d, sources whose youngest CB writer sits below an older one %0d, whose youngest load sits below an older one %0d",
        press_cb_wraps, press_cb_below, press_lsq_below);
    $display(
        "measure: flushes that remove a producer while its reader waits %0d (%0d pairs, %0d with an older producer kept), that remove a producer younger than a kept waiting reader %0d",
        press_flush_waiting, press_flush_pairs, press_flush_kept, press_flush_beside);
    $display(
        "measure: cycles with the CB and IQ full %0d, with the LSQ full %0d; reset with %0d operations and %0d loads and stores in flight, %0d first-cycle pairs after it",
        press_cb_full, press_lsq_full, press_reset_ops, press_reset_mem, press_reset_pairs);
    core.elem_summary();
    if (press_multi_cb == 0) missing = {missing, " two CB writers of a source,"};
    if (press_cb_and_load == 0) missing = {missing, " a CB writer beside an older load,"};
    if (press_cb_wraps == 0) missing = {missing, " a CB allocation that wraps,"};
    if (press_flush_waiting == 0) missing = {missing, " a flush of a waited-for producer,"};
    if (press_cb_below == 0) missing = {missing, " a youngest CB writer below an older one,"};
    if (press_lsq_below == 0) missing = {missing, " a youngest load below an older one,"};
    if (press_cb_full == 0) missing = {missing, " a full CB,"};
    if (press_lsq_full == 0) missing = {missing, " a full LSQ,"};
    if (press_reset_pairs == 0) missing = {missing, " traffic in the first cycle after reset,"};
    if (missing == "") core.pass();
    else core.fail($sformatf("regpress: not reached:%0s", missing));
  endfunction

  task test_regpress();
    int   count = size > 0 ? size : 10000;
    int   reset_at = vdf_stimulus::urange(count / 3, 2 * count / 3);
    int_t status;
    press_cycle_limit = 30 * longint'(count) + 100000;
    lively();
    core.flush_data_percent = 20;
    core.dispatch_data_percent = 2;
    settle();
    status = status_word(3'($urandom_range(4)), '0);
    core.push(op(OP_SR_WRITE, FMT_D64_DPD, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0, status));
    for (int n = 0; n < count; n++) begin
      if (n % 200 == 0) press_reshape();
      core.push(press_instr());
      while (core.upcoming.size() > 24 && !core.hung) press_step();
      if (n == reset_at) press_reset();
      if (core.hung) return;
    end
    press_drain();
    if (!core.hung) press_report();
  endtask
