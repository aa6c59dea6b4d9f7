  // A flipped bit breaks the data invariants that the RTL assertions check, and Verilator can
  // only turn assertions off as a whole, so the fault tests run without them. The scoreboard and
  // the invariant monitors still check every outcome.
  task run_fault_test(output bit found);
    found = 1'b1;
    if (name.substr(0, 5) == "fault_") begin
      $assertoff;
      enabled = 1'b1;
    end
    case (name)
      "fault_add": test_fault_campaign("add");
      "fault_mul": test_fault_campaign("mul");
      "fault_pass": test_fault_campaign("pass");
      "fault_directed": test_fault_directed();
      default: found = 1'b0;
    endcase
  endtask

  localparam logic [OPC_W-1:0] FAULT_ELEM_OPS[4] = '{OP_EXP, OP_LN, OP_LOG10, OP_EXP10};

  // a campaign ends once every bit is covered and every group has this many classified flips
  localparam int FAULT_GROUP_MINIMUM = 40;
  localparam int FAULT_ELEM_MINIMUM = 12;

  // campaign state, per row of the register table
  bit       fault_flip_row  [$];
  bit       fault_cover_row [$];
  int       fault_classified[$][$];
  int       fault_open      [$];
  longint   fault_held      [$];
  int       fault_open_total;
  longint   fault_group_flips[NUM_GROUPS];
  bit       fault_group_used[NUM_GROUPS];
  bit       fault_campaign_on;
  string    fault_owner;
  int       fault_log_seen;
  longint   fault_flips_made;
  longint   fault_elem_flips;
  longint   fault_skipped_ops;
  vdf_instr fault_current;
  logic [NUM_GROUPS-1:0] fault_skip_seen[longint];

  // flips armed by a directed test: a fixed bit, or a bit of the lowest digit holding a value
  vdf_instr fault_arm_ins   [$];
  int       fault_arm_row   [$];
  int       fault_arm_bit   [$];
  int       fault_arm_digit [$];
  fault_flip_t fault_made[$];

  // a campaign splits the table by unit; a row of another unit fails every campaign
  static function string fault_row_owner(string register);
    if (register.substr(0, 5) == "u_add." || register.substr(0, 6) == "u_hold." ||
        register.substr(0, 7) == "u_round.")
      return "add";
    if (register.substr(0, 10) == "u_mul.pass_" || register.substr(0, 6) == "u_elem." ||
        register.substr(0, 5) == "u_bin.")
      return "pass";
    if (register.substr(0, 5) == "u_mul.") return "mul";
    return "";
  endfunction

  function void fault_setup(string owner);
    fault_flip_row.delete();
    fault_cover_row.delete();
    fault_classified.delete();
    fault_open.delete();
    fault_held.delete();
    fault_skip_seen.delete();
    fault_open_total = 0;
    fault_owner = owner;
    fault_current = null;
    foreach (fault_group_flips[g]) begin
      fault_group_flips[g] = 0;
      fault_group_used[g] = 1'b0;
    end
    foreach (rows[r]) begin
      int zeros[$];
      string home = fault_row_owner(rows[r].name);
      bit mine = home == owner;
      if (rows[r].declared_width != rows[r].width)
        core.fail($sformatf("register table: %0s has %0d bits, the table says %0d",
                            rows[r].name, rows[r].declared_width, rows[r].width));
      if (home == "") core.fail($sformatf("register table: %0s is in no campaign", rows[r].name));
      fault_flip_row.push_back(mine);
      fault_cover_row.push_back(mine);
      for (int b = 0; b < rows[r].width; b++) zeros.push_back(0);
      fault_classified.push_back(zeros);
      fault_open.push_back(mine ? rows[r].width : 0);
      fault_held.push_back(0);
      if (mine) begin
        fault_open_total += rows[r].width;
        fault_group_used[rows[r].group] = 1'b1;
      end
    end
    if (rows.size() == 0) core.fail("register table is empty");
    fault_log_seen = core.fault_log.size();
  endfunction

  function bit fault_covered();
    return fault_open_total == 0;
  endfunction

  function bit fault_done();
    if (!fault_covered()) return 1'b0;
    foreach (fault_group_used[g])
    if (fault_group_used[g] && fault_group_flips[g] < FAULT_GROUP_MINIMUM) return 1'b0;
    return fault_owner != "pass" || fault_elem_flips >= FAULT_ELEM_MINIMUM;
  endfunction

  function bit fault_target(vdf_instr ins);
    return ins != null && ins.accepted && ins.lane == LANE_OP && !ins.fault && !ins.fault_retry &&
        !ins.reported && !ins.committed && ins.operands_known;
  endfunction

  static function bit fault_special(logic [FMT_W-1:0] fmt, data_t image);
    return fmt[1] ? image[126:123] == 4'hf : image[62:59] == 4'hf;
  endfunction

  static function bit fault_binary_special(int_t image);
    return image[62:52] == 11'h7ff;
  endfunction

  // The check covers finite operands with a finite result, so NaN, infinity, invalid and status
  // operations stay in the stimulus but are never flipped. The model's result decides, never the
  // design.
  function bit fault_eligible(vdf_instr ins);
    logic [NUM_SRC-1:0] used = op_sources(opcode_e'(ins.opcode));
    if (ins.illegal || ins.trap || ins.sources_open || !ins.operands_known) return 1'b0;
    if (ins.opcode inside {OP_SR_READ, OP_SR_WRITE}) return 1'b0;
    for (int s = 0; s < NUM_SRC; s++)
    if (used[s] && fault_special(ins.format, ins.operand[s])) return 1'b0;
    case (ins.opcode)
      OP_CMPQ, OP_CMPS: return 1'b1;
      OP_CVT_FROM_B64:
      return !fault_binary_special(ins.int_operand) && !fault_special(ins.format, ins.result);
      OP_CVT_TO_B64: return !fault_binary_special(ins.int_result);
      default: return ins.writes_reg && !fault_special(ins.format, ins.result);
    endcase
  endfunction

  // counted once per operation and group
  function void fault_note_skip(vdf_instr ins, int row);
    fault_group_e group = rows[row].group;
    if (!fault_skip_seen.exists(ins.seq)) begin
      fault_skip_seen[ins.seq] = '0;
      fault_skipped_ops++;
    end
    if (fault_skip_seen[ins.seq][group]) return;
    fault_skip_seen[ins.seq][group] = 1'b1;
    core.fault_skip(group);
  endfunction

  function void fault_flip(vdf_instr ins, int row, int bit_index);
    request(row, bit_index, ins.tag);
    core.note_fault(ins.tag, rows[row].group, rows[row].name, bit_index);
    fault_current = ins;
    fault_flips_made++;
  endfunction

  function int fault_random_bit(int row);
    return $urandom_range(rows[row].width - 1);
  endfunction

  function int fault_open_bit(int row);
    int open[$];
    foreach (fault_classified[row][b]) if (fault_classified[row][b] == 0) open.push_back(b);
    if (open.size() == 0) return fault_random_bit(row);
    return open[$urandom_range(open.size()-1)];
  endfunction

  // outcomes that came in since the last cycle
  function void fault_collect();
    while (fault_log_seen < core.fault_log.size()) begin
      vdf_instr ins = core.fault_log[fault_log_seen++];
      int row = find_row(ins.fault_register);
      if (ins == fault_current) fault_current = null;
      if (row < 0 || row >= fault_classified.size() || ins.fault_outcome == core.FAULT_FLUSHED)
        continue;
      if (fault_classified[row][ins.fault_bit] == 0 && fault_cover_row[row]) begin
        fault_open[row]--;
        fault_open_total--;
      end
      fault_classified[row][ins.fault_bit]++;
      fault_group_flips[rows[row].group]++;
      if (vdf_core::elementary(ins.opcode)) fault_elem_flips++;
    end
  endfunction

  // flips the engine made before the last edge
  function void fault_check_flips();
    while (flips.size() > 0) begin
      fault_flip_t flip = flips.pop_front();
      if (!flip.flipped)
        core.fail($sformatf("testbench: flip of bit %0d of %0s for tag %0d missed", flip.bit_index,
                            rows[flip.row].name, flip.tag));
      else if ((flip.old_value ^ flip.new_value) != (fault_value_t'(1) << flip.bit_index))
        core.fail($sformatf("testbench: flip of bit %0d of %0s changed %0h into %0h", flip.bit_index,
                            rows[flip.row].name, flip.old_value, flip.new_value));
      else core.pass();
      fault_made.push_back(flip);
    end
  endfunction

  function void fault_armed();
    for (int i = 0; i < fault_arm_ins.size(); i++) begin
      vdf_instr ins = fault_arm_ins[i];
      int row = fault_arm_row[i];
      int bit_index = fault_arm_bit[i];
      if (!row_valid[row] || row_tag[row] != ins.tag || core.live[ins.tag] != ins) continue;
      if (fault_arm_digit[i] >= 0) begin
        fault_value_t value = watch_trace.size() > 0 ? watch_trace[$] : '0;
        int digit = -1;
        for (int d = 0; d < rows[row].width / 4 && digit < 0; d++)
        if (value[4*d+:4] == 4'(fault_arm_digit[i])) digit = d;
        if (digit < 0) begin
          core.fail($sformatf("testbench: no digit %0d in %0s (%0h) for %0s", fault_arm_digit[i],
                              rows[row].name, value, ins.describe()));
          digit = 0;
        end
        bit_index += 4 * digit;
      end
      fault_flip(ins, row, bit_index);
      fault_arm_ins.delete(i);
      fault_arm_row.delete(i);
      fault_arm_bit.delete(i);
      fault_arm_digit.delete(i);
      i--;
    end
  endfunction

  // Rows that are seldom held and still have open bits go first. An elementary operation holds
  // the multiplier for many passes, so it is flipped only in its own unit's rows or until the
  // elementary minimum is met.
  function real fault_score(vdf_instr ins, int row);
    real score;
    if (fault_open[row] > 0) score = 1000.0 * fault_open[row] / (fault_held[row] + 1);
    else if (fault_group_flips[rows[row].group] < FAULT_GROUP_MINIMUM) score = 1.0;
    else if (fault_owner == "pass" && vdf_core::elementary(ins.opcode) &&
             fault_elem_flips < FAULT_ELEM_MINIMUM)
      score = 1.0;
    else return 0.0;
    if (vdf_core::elementary(ins.opcode) && rows[row].name.substr(0, 6) != "u_elem." &&
        fault_elem_flips >= FAULT_ELEM_MINIMUM)
      score = score / 50.0;
    return score;
  endfunction

  // One flipped operation at a time, because a detected flip flushes every younger operation and
  // a flip on one of them would be lost.
  function void fault_cycle();
    vdf_instr best_ins = null;
    int best_row = -1;
    real best_score = 0.0;
    fault_check_flips();
    fault_collect();
    fault_armed();
    if (!fault_campaign_on || core.in_reset) return;
    foreach (rows[r]) begin
      vdf_instr ins;
      real score;
      if (!row_valid[r] || !fault_flip_row[r]) continue;
      ins = core.live[row_tag[r]];
      if (!fault_target(ins)) continue;
      if (!fault_eligible(ins)) begin
        fault_note_skip(ins, r);
        continue;
      end
      fault_held[r]++;
      if (fault_current != null) continue;
      score = fault_score(ins, r) * (0.5 + real'($urandom_range(1000)) / 1000.0);
      if (score > best_score) begin
        best_ins = ins;
        best_row = r;
        best_score = score;
      end
    end
    if (best_ins != null)
      fault_flip(best_ins, best_row,
                 fault_open[best_row] > 0 ? fault_open_bit(best_row) : fault_random_bit(best_row));
  endfunction

  task fault_step();
    core.step();
    fault_cycle();
  endtask

  task fault_run(int cycles);
    repeat (cycles) begin
      if (core.hung) return;
      fault_step();
    end
  endtask

  task fault_drain(int limit = 20000);
    int spent = 0;
    while (core.busy() && !core.hung && spent < limit) begin
      fault_step();
      spent++;
    end
    if (core.busy() && !core.hung) begin
      core.fail($sformatf("work left after %0d cycles of drain", limit));
      core.hung = 1'b1;
    end
    fault_run(8);
  endtask

  // silent corruptions, coverage and counts
  function void fault_results(bit check_coverage);
    int silent[string];
    foreach (core.fault_log[i]) begin
      vdf_instr ins = core.fault_log[i];
      string text;
      if (ins.fault_outcome != core.FAULT_SILENT) continue;
      text = $sformatf("silent %0s: %0s, expected %0s, seen %0s", core.fault_text(ins), ins.describe(),
                       ins.fault_expected, ins.fault_seen);
      if (ins.fault_group == DIGIT) core.fail(text);
      else begin
        $display("%0s", text);
        if (silent.exists(ins.fault_register)) silent[ins.fault_register]++;
        else silent[ins.fault_register] = 1;
      end
    end
    foreach (silent[register])
      $display("measure: silent flips of %0s: %0d", register, silent[register]);
    core.fault_summary();
    $display("measure: %0d flips made, %0d operations outside the check left unflipped",
             fault_flips_made, fault_skipped_ops);
    if (!check_coverage) return;
    foreach (fault_cover_row[r]) begin
      int open = 0;
      int total = 0;
      if (!fault_cover_row[r]) continue;
      foreach (fault_classified[r][b]) begin
        total += fault_classified[r][b];
        if (fault_classified[r][b] == 0) open++;
      end
      $display("measure: fault coverage %0s: %0d of %0d bits, %0d flips", rows[r].name,
               rows[r].width - open, rows[r].width, total);
      if (open > 0)
        core.fail($sformatf("%0d of the %0d bits of %0s were never flipped", open, rows[r].width,
                            rows[r].name));
      else core.pass();
    end
  endfunction

  // operands
  function data_t fault_value(logic [FMT_W-1:0] fmt, int exponent, bit sign = 1'($urandom));
    int p = vdf_stimulus::precision(fmt);
    logic [127:0] coefficient;
    case ($urandom_range(5))
      0: coefficient = 128'd9 * random_below(ten(p) / 128'd9);
      1: coefficient = ten(p) - 128'd1;
      2: coefficient = ten(vdf_stimulus::urange(1, p)) - 128'd1;
      3: coefficient = random_coefficient(vdf_stimulus::urange(1, p));
      default: coefficient = random_coefficient(p);
    endcase
    return value_at(fmt, sign, coefficient, exponent);
  endfunction

  function logic [FMT_W-1:0] fault_format();
    return FMT_W'($urandom_range(3));
  endfunction

  function reg_t fault_reg(int first, int count);
    return reg_t'(first + $urandom_range(count - 1));
  endfunction

  // add pipe traffic with operand pairs for effective subtraction, and FMAs ahead of adds so
  // that the adds wait for a round slot
  function void fault_add_batch();
    logic [FMT_W-1:0] fmt = fault_format();
    int p = vdf_stimulus::precision(fmt);
    int base = vdf_stimulus::urange(-p, p);
    reg_t ra = fault_reg(0, 12);
    reg_t rb = fault_reg(12, 12);
    bit sub = vdf_stimulus::chance(50);
    bit sign = 1'($urandom);
    int gap = vdf_stimulus::chance(60) ? vdf_stimulus::urange(1, p + 3) : vdf_stimulus::urange(0, 40);
    core.push(load_operand(ra, fmt, fault_value(fmt, base, sign)));
    core.push(load_operand(rb, fmt, fault_value(fmt, base - gap, sub ? sign : !sign)));
    if (vdf_stimulus::chance(35)) begin
      int count = vdf_stimulus::urange(2, 4);
      for (int n = 0; n < count; n++)
      core.push(op(OP_FMA, fmt, stim.rounding(10), ra, rb, fault_reg(24, 8), '0, rb));
    end
    for (int n = vdf_stimulus::urange(1, 5); n > 0; n--) begin
      logic [OPC_W-1:0] opcode = ADD_PIPE_OPS[$urandom_range(12)];
      reg_t a = vdf_stimulus::chance(50) ? ra : fault_reg(0, 24);
      reg_t b = vdf_stimulus::chance(50) ? rb : fault_reg(0, 24);
      if (vdf_stimulus::chance(40)) opcode = sub ? OP_SUB : OP_ADD;
      core.push(op(opcode, fmt, stim.rounding(10), a, b, fault_reg(24, 8),
                   int_operand_for(opcode, fmt)));
    end
  endfunction

  // multiply and FMA, cancelling FMAs among them
  function void fault_mul_batch();
    logic [FMT_W-1:0] fmt = fault_format();
    int p = vdf_stimulus::precision(fmt);
    reg_t ra = fault_reg(0, 8);
    reg_t rb = fault_reg(8, 8);
    reg_t rc = fault_reg(16, 8);
    if (vdf_stimulus::chance(30)) begin
      int half = p / 2;
      logic [127:0] x = random_coefficient(vdf_stimulus::urange(1, half));
      logic [127:0] y = random_coefficient(vdf_stimulus::urange(1, half));
      int ex = vdf_stimulus::urange(-p, p);
      int ey = vdf_stimulus::urange(-p, p);
      bit sign = 1'($urandom);
      logic [127:0] z = x * y;
      if (vdf_stimulus::chance(70)) z = z + 128'($urandom_range(999)) - 128'd500;
      core.push(load_operand(ra, fmt, value_at(fmt, sign, x, ex)));
      core.push(load_operand(rb, fmt, value_at(fmt, 1'b0, y, ey)));
      core.push(load_operand(rc, fmt, value_at(fmt, !sign, z, ex + ey)));
    end else begin
      core.push(load_operand(ra, fmt, fault_value(fmt, vdf_stimulus::urange(-p, p))));
      core.push(load_operand(rb, fmt, fault_value(fmt, vdf_stimulus::urange(-p, p))));
      core.push(load_operand(rc, fmt, fault_value(fmt, vdf_stimulus::urange(-3 * p, 2 * p))));
    end
    for (int n = vdf_stimulus::urange(1, 4); n > 0; n--) begin
      bit fused = vdf_stimulus::chance(60);
      reg_t a = vdf_stimulus::chance(70) ? ra : fault_reg(0, 24);
      reg_t b = vdf_stimulus::chance(70) ? rb : fault_reg(0, 24);
      core.push(op(fused ? OP_FMA : OP_MUL, fmt, stim.rounding(10), a, b, fault_reg(24, 8), '0, rc));
    end
  endfunction

  // elementary functions and binary64 conversions, whose products take borrowed passes
  function void fault_pass_batch();
    logic [FMT_W-1:0] fmt = fault_format();
    int p = vdf_stimulus::precision(fmt);
    reg_t ra = fault_reg(0, 16);
    if (vdf_stimulus::chance(30)) begin
      logic [OPC_W-1:0] opcode = FAULT_ELEM_OPS[$urandom_range(3)];
      bit sign = opcode inside {OP_LN, OP_LOG10} ? 1'b0 : 1'($urandom);
      core.push(load_operand(ra, fmt, fault_value(fmt, -p + vdf_stimulus::urange(-2, 1), sign)));
      core.push(op(opcode, fmt, RM_TIES_EVEN, ra, ra, fault_reg(24, 8)));
      return;
    end
    fmt = FMT_W'($urandom_range(1));
    for (int n = vdf_stimulus::urange(1, 4); n > 0; n--) begin
      if (vdf_stimulus::chance(50)) begin
        core.push(op(OP_CVT_FROM_B64, fmt, stim.rounding(10), ra, ra, fault_reg(24, 8),
                     stim.binary64()));
      end else begin
        core.push(load_operand(ra, fmt, fault_value(fmt, vdf_stimulus::urange(-300, 300))));
        core.push(op(OP_CVT_TO_B64, fmt, stim.rounding(10), ra, ra, fault_reg(24, 8)));
      end
    end
  endfunction

  task test_fault_campaign(string owner);
    longint limit = owner == "mul" ? 600000 : 300000;
    int batches = 0;
    calm();
    core.load_latency_max = 3;
    core.commit_delay_max = 2;
    settle();
    fault_setup(owner);
    for (int r = 0; r < 24; r++) begin
      logic [FMT_W-1:0] fmt = fault_format();
      core.push(load_operand(reg_t'(r), fmt, fault_value(fmt, 0)));
    end
    fault_campaign_on = 1'b1;
    while (!core.hung && !fault_done() && core.cycle < limit) begin
      while (core.upcoming.size() < 8) begin
        case (owner)
          "add": fault_add_batch();
          "mul": fault_mul_batch();
          default: fault_pass_batch();
        endcase
        batches++;
      end
      fault_step();
    end
    fault_campaign_on = 1'b0;
    fault_drain();
    $display("measure: %0d batches, %0d cycles", batches, core.cycle);
    fault_results(1'b1);
  endtask

  // directed flips
  function void fault_arm(vdf_instr ins, string register, int bit_index, int digit = -1);
    int row = find_row(register);
    if (row < 0) begin
      core.fail($sformatf("register table has no %0s", register));
      return;
    end
    fault_arm_ins.push_back(ins);
    fault_arm_row.push_back(row);
    fault_arm_bit.push_back(bit_index);
    fault_arm_digit.push_back(digit);
    watch_row = row;
  endfunction

  function bit fault_logged(vdf_instr ins);
    foreach (core.fault_log[i]) if (core.fault_log[i] == ins) return 1'b1;
    return 1'b0;
  endfunction

  function string outcome_name(int outcome);
    case (outcome)
      core.FAULT_MASKED: return "masked";
      core.FAULT_DETECTED: return "detected";
      core.FAULT_SILENT: return "silent";
      default: return "flushed";
    endcase
  endfunction

  function void fault_expect(string what, vdf_instr ins, int outcome);
    if (!ins.fault) core.fail($sformatf("%0s: no flip made for %0s", what, ins.describe()));
    else if (!fault_logged(ins))
      core.fail($sformatf("%0s: %0s not classified", what, core.fault_text(ins)));
    else if (ins.fault_outcome != outcome)
      core.fail($sformatf(
                "%0s: %0s %0s, expected %0s: %0s, expected %0s, seen %0s",
                what,
                core.fault_text(ins),
                outcome_name(ins.fault_outcome),
                outcome_name(outcome),
                ins.describe(),
                ins.fault_expected,
                ins.fault_seen
                ));
    else begin
      $display("directed %0s: %0s %0s", what, core.fault_text(ins), outcome_name(outcome));
      core.pass();
    end
  endfunction

  // the last flip made, for the value it changed
  function fault_flip_t fault_last();
    fault_flip_t none;
    none.row = -1;
    return fault_made.size() > 0 ? fault_made[$] : none;
  endfunction

  // one operation with fresh operands, its flip armed, then drained
  task fault_case(string what, logic [OPC_W-1:0] opcode, logic [FMT_W-1:0] fmt, data_t a,
                  data_t b, data_t c, string register, int bit_index, int digit,
                  int outcome = core.FAULT_DETECTED, int_t value = '0);
    longint retries = core.fault_retries;
    vdf_instr ins;
    core.push(load_operand(5'd1, fmt, a));
    core.push(load_operand(5'd2, fmt, b));
    core.push(load_operand(5'd3, fmt, c));
    ins = op(opcode, fmt, RM_TIES_EVEN, 5'd1, 5'd2, 5'd4, value, 5'd3);
    core.push(ins);
    core.push(store(5'd4, fmt[1]));
    fault_arm(ins, register, bit_index, digit);
    fault_drain();
    fault_expect(what, ins, outcome);
    if (outcome == core.FAULT_DETECTED && core.fault_retries != retries + 1)
      core.fail($sformatf("%0s: %0d operations executed again, expected 1", what,
                          core.fault_retries - retries));
    watch_row = -1;
  endtask

  function data_t d64(bit sign, logic [127:0] coefficient, int exponent);
    return value_at(FMT_D64_DPD, sign, coefficient, exponent);
  endfunction

  // the flip is in the register for one cycle, and the register takes its next value after it
  task fault_engine_check();
    vdf_instr adds[2][$];
    int start[2];
    int row = find_row("u_add.s1_hi_coef_r");
    int flipped_bit = -1;
    for (int r = 0; r < 8; r++) core.push(load_operand(reg_t'(r), FMT_D64_DPD, d64(1'b0, 128'd1111 * 128'(r + 1), 0)));
    fault_drain();
    watch_row = row;
    for (int run = 0; run < 3; run++) begin
      int trace_base = watch_trace.size();
      for (int n = 0; n < 6; n++) begin
        vdf_instr ins = op(OP_ADD, FMT_D64_DPD, RM_TIES_EVEN, reg_t'(n), reg_t'(n + 1), reg_t'(16 + n));
        core.push(ins);
        if (run > 0) adds[run-1].push_back(ins);
      end
      if (run > 0) start[run-1] = -1;
      while (core.busy() && !core.hung) begin
        fault_step();
        if (run == 0) continue;
        if (start[run-1] < 0 && row_valid[row] && row_tag[row] == adds[run-1][0].tag)
          start[run-1] = watch_trace.size() - 1;
        if (run == 2 && row_valid[row] && row_tag[row] == adds[1][2].tag && !adds[1][2].fault) begin
          fault_value_t value = watch_trace[$];
          for (int b = 0; b < rows[row].width && flipped_bit < 0; b++) if (value[b]) flipped_bit = b;
          fault_flip(adds[1][2], row, flipped_bit);
        end
      end
      fault_run(8);
    end
    if (start[0] < 0 || start[1] < 0 || flipped_bit < 0) begin
      core.fail("engine check: the adds were not seen in u_add.s1_hi_coef_r");
      return;
    end
    for (int k = 0; k < 7; k++) begin
      fault_value_t reference = watch_trace[start[0] + k];
      fault_value_t seen = watch_trace[start[1] + k];
      if (seen != reference)
        core.fail($sformatf("engine check: cycle %0d of the run, u_add.s1_hi_coef_r %0h, expected %0h",
                            k, seen, reference));
      else core.pass();
    end
    begin
      fault_flip_t flip = fault_last();
      if (flip.row != row || flip.old_value != watch_trace[start[0] + 2] ||
          flip.new_value != (watch_trace[start[0] + 2] ^ (fault_value_t'(1) << flipped_bit)))
        core.fail($sformatf("engine check: flip of bit %0d changed %0h into %0h, reference %0h",
                            flipped_bit, flip.old_value, flip.new_value, watch_trace[start[0] + 2]));
      else core.pass();
    end
    // the next edge took the flipped value, so the sum of the third add is not the model's
    if (!fault_logged(adds[1][2]) || adds[1][2].fault_outcome == core.FAULT_MASKED ||
        adds[1][2].fault_outcome == core.FAULT_FLUSHED)
      core.fail($sformatf("engine check: %0s %0s", core.fault_text(adds[1][2]),
                          outcome_name(adds[1][2].fault_outcome)));
    else begin
      $display("directed engine check: %0s %0s, the register held the flip for one cycle",
               core.fault_text(adds[1][2]), outcome_name(adds[1][2].fault_outcome));
      core.pass();
    end
    watch_row = -1;
  endtask

  // cause 8 ahead of an enabled invalid, overflow and inexact trap
  task fault_priority();
    logic [FLAG_W-1:0] enables = '0;
    enables[FLAG_INVALID] = 1'b1;
    enables[FLAG_OVERFLOW] = 1'b1;
    enables[FLAG_INEXACT] = 1'b1;
    core.push(op(OP_SR_WRITE, FMT_D64_DPD, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0, status_word(3'd0, enables)));
    fault_drain();
    fault_case("priority over invalid", OP_QUANT, FMT_D64_DPD, d64(1'b0, 128'd1234567890123456, 0),
               d64(1'b0, 128'd1, -5), d64(1'b0, 128'd0, 0), "u_add.out_rnd_r.check_error", 0, -1);
    fault_case("priority over overflow", OP_ADD, FMT_D64_DPD, d64(1'b0, ten(16) - 128'd1, QMAX_D64),
               d64(1'b0, ten(16) - 128'd1, QMAX_D64), d64(1'b0, 128'd0, 0),
               "u_add.out_rnd_r.check_error", 0, -1);
    fault_case("priority over inexact", OP_ADD, FMT_D64_DPD, d64(1'b0, 128'd1234567890123456, 0),
               d64(1'b0, 128'd5, -1), d64(1'b0, 128'd0, 0), "u_add.out_rnd_r.check_error", 0, -1);
    core.push(op(OP_SR_WRITE, FMT_D64_DPD, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0, status_word(3'd0, '0)));
    fault_drain();
  endtask

  task fault_review();
    fault_flip_t flip;
    logic [FMT_W-1:0] wide = FMT_D128_DPD;
    fault_case("3 x 6, multiplier digit 6 made 14", OP_MUL, FMT_D64_DPD, d64(1'b0, 128'd3, 0),
               d64(1'b0, 128'd6, 0), d64(1'b0, 128'd0, 0),
               "u_mul.u_array.g_subtree[0].u_subtree.multiplier_r", 3, 6);
    fault_case("(10^34-1) squared, 10^35 added to the high sum", OP_MUL, wide,
               value_at(wide, 1'b0, ten(34) - 128'd1, 0), value_at(wide, 1'b0, ten(34) - 128'd1, 0),
               value_at(wide, 1'b0, 128'd0, 0), "u_mul.u_array.add_sum_high_r", 4, -1);
    // the high pass of a small decimal128 product has no digit at the merge cut, so a weight-1 flip
    // at product digit 51 is dropped whole at the merge and only the cut check can report it
    fault_case("decimal128 3 x 7, a digit above the merge in the high pass", OP_MUL, wide,
               value_at(wide, 1'b0, 128'd3, 0), value_at(wide, 1'b0, 128'd7, 0),
               value_at(wide, 1'b0, 128'd0, 0), "u_mul.u_array.tree_sum_r[2]", 156, -1);
    fault_case("max(5, 3), the 5 made 1", OP_MAX, FMT_D64_DPD, d64(1'b0, 128'd5, 0),
               d64(1'b0, 128'd3, 0), d64(1'b0, 128'd0, 0), "u_add.s2_hi_r", 2, 5);
    fault_case("FMA leading-digit count 31 made 63", OP_FMA, FMT_D64_DPD,
               d64(1'b0, 128'd3333333333333333, 0), d64(1'b0, 128'd1500000000000000, 0),
               d64(1'b0, 128'd0, 0), "u_mul.u_sum.norm_lead_r", 5, -1);
    flip = fault_last();
    if (flip.row != find_row("u_mul.u_sum.norm_lead_r") || flip.old_value[6:0] != 7'd31)
      core.fail($sformatf("FMA leading-digit count: %0d before the flip, expected 31",
                          flip.old_value[6:0]));
    else core.pass();
  endtask

  // A faulty sum bypassed to a younger add and stored: the stores must see the values of the
  // operations executed again. The error bit of the record gives the same flush with a right sum.
  task fault_bypass(string register, int bit_index, int digit);
    longint retries = core.fault_retries;
    string what = {"bypassed and stored, ", register};
    vdf_instr first = op(OP_ADD, FMT_D64_DPD, RM_TIES_EVEN, 5'd1, 5'd2, 5'd3);
    vdf_instr second = op(OP_ADD, FMT_D64_DPD, RM_TIES_EVEN, 5'd3, 5'd2, 5'd5);
    core.push(load_operand(5'd1, FMT_D64_DPD, d64(1'b0, 128'd1234, 0)));
    core.push(load_operand(5'd2, FMT_D64_DPD, d64(1'b0, 128'd5, 0)));
    core.push(first);
    core.push(second);
    core.push(store(5'd3, 1'b0));
    core.push(store(5'd5, 1'b0));
    fault_arm(first, register, bit_index, digit);
    fault_drain();
    fault_expect(what, first, core.FAULT_DETECTED);
    if (!(second.accepted && second.accept_cycle < first.report_cycle))
      core.fail($sformatf("%0s: the reader was not dispatched ahead of the faulty report", what));
    if (core.fault_retries != retries + 1)
      core.fail($sformatf("%0s: %0d operations executed again, expected 1", what,
                          core.fault_retries - retries));
  endtask

  // a flush that removes the faulty add before its commit leaves no trap
  task fault_flush_first();
    vdf_instr ins = op(OP_ADD, FMT_D64_DPD, RM_TIES_EVEN, 5'd1, 5'd2, 5'd3);
    bit asked = 1'b0;
    core.push(load_operand(5'd1, FMT_D64_DPD, d64(1'b0, 128'd987654321, -3)));
    core.push(load_operand(5'd2, FMT_D64_DPD, d64(1'b0, 128'd123, 0)));
    fault_drain();
    core.push(ins);
    core.push(store(5'd3, 1'b0));
    fault_arm(ins, "u_add.s1_hi_coef_r", 0, -1);
    while (core.busy() && !core.hung) begin
      fault_step();
      if (ins.fault && !asked) begin
        core.request_flush(ins.tag - 1);
        asked = 1'b1;
      end
    end
    fault_drain();
    fault_expect("flushed before its commit", ins, core.FAULT_FLUSHED);
    if (ins.reported && ins.seen_trap)
      core.fail($sformatf("flushed before its commit: reported trap cause %0d", ins.seen_cause));
  endtask

  // cause 8 committed in lane 0, and in lane 1 beside an older operation
  task fault_lanes();
    vdf_instr older = op(OP_ADD, FMT_D64_DPD, RM_TIES_EVEN, 5'd1, 5'd2, 5'd6);
    vdf_instr alone = op(OP_SUB, FMT_D64_DPD, RM_TIES_EVEN, 5'd1, 5'd2, 5'd3);
    vdf_instr beside = op(OP_SUB, FMT_D64_DPD, RM_TIES_EVEN, 5'd1, 5'd2, 5'd4);
    core.push(load_operand(5'd1, FMT_D64_DPD, d64(1'b0, 128'd9081726354, -2)));
    core.push(load_operand(5'd2, FMT_D64_DPD, d64(1'b0, 128'd777, 0)));
    fault_drain();
    core.push(alone);
    fault_arm(alone, "u_add.out_rnd_r.check_error", 0, -1);
    fault_drain();
    fault_expect("lane 0", alone, core.FAULT_DETECTED);
    older.commit_delay = 2;
    beside.commit_delay = 1;
    core.push(older);
    core.push(beside);
    fault_arm(beside, "u_add.out_rnd_r.check_error", 0, -1);
    fault_drain();
    fault_expect("lane 1", beside, core.FAULT_DETECTED);
    if (older.commit_cycle != beside.commit_cycle)
      core.fail($sformatf("lane 1: the older add committed in cycle %0d, the faulty one in %0d",
                          older.commit_cycle, beside.commit_cycle));
    else core.pass();
  endtask

  // a reset in the middle of the campaign, and work in the first cycle after it
  task fault_reset();
    longint accepted;
    longint classified;
    fault_setup("add");
    fault_campaign_on = 1'b1;
    for (int n = 0; n < 160; n++) begin
      while (core.upcoming.size() < 12) fault_add_batch();
      fault_step();
    end
    core.request_reset(3);
    while (core.reset_cycles > 0 || core.in_reset) begin
      accepted = core.op_accepts + core.load_accepts;
      fault_step();
    end
    if (core.op_accepts + core.load_accepts == accepted)
      core.fail("reset: nothing accepted in the first cycle after reset");
    else core.pass();
    classified = core.fault_log.size();
    for (int n = 0; n < 160; n++) begin
      while (core.upcoming.size() < 12) fault_add_batch();
      fault_step();
    end
    fault_drain();
    fault_campaign_on = 1'b0;
    fault_drain();
    if (core.fault_log.size() == classified) core.fail("reset: no flip after the reset");
    else core.pass();
  endtask

  task test_fault_directed();
    core.print_limit = 400;
    calm();
    settle();
    fault_setup("");
    fault_engine_check();
    fault_priority();
    fault_review();
    fault_bypass("u_add.s2_hi_r", 0, 4);
    fault_bypass("u_add.out_rnd_r.check_error", 0, -1);
    fault_flush_first();
    fault_lanes();
    fault_reset();
    fault_results(1'b0);
  endtask
