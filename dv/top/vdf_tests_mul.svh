  // multiplier observations
  data_t  stored_data   [128];
  bit     stored_seen   [128];
  longint mul_in_cycle  [128];
  longint mul_out_cycle [128];
  longint mul_exits;
  longint mul_committed;
  longint mul_flag_count[4] [FLAG_W];
  longint mul_trap_count[4] [8];

  localparam logic [FLAG_W-1:0] RANGE_ENABLES[5] = '{5'h00, 5'h04, 5'h08, 5'h10, 5'h1f};

  task run_mul_test(output bit found);
    found = 1'b1;
    case (name)
      "mul_random": test_mul_random();
      "fma_cancel": test_fma_cancel();
      "fma_noncanon": test_fma_noncanon();
      "mul_range": test_mul_range();
      "mul_latency": test_mul_latency();
      "mul_throughput": test_mul_throughput();
      default: found = 1'b0;
    endcase
  endtask

  static function bit is_mul_op(vdf_instr ins);
    return ins.lane == LANE_OP && (ins.opcode == OP_MUL || ins.opcode == OP_FMA);
  endfunction

  static function string format_text(logic [FMT_W-1:0] fmt);
    return {fmt[1] ? "decimal128" : "decimal64", fmt[0] ? " BID" : " DPD"};
  endfunction

  // outcome counts per format
  function void tally(vdf_instr ins);
    int f = int'(ins.format[1:0]);
    mul_committed++;
    if (ins.trap) mul_trap_count[f][ins.cause[2:0]]++;
    else for (int k = 0; k < FLAG_W; k++) if (ins.flags[k]) mul_flag_count[f][k]++;
  endfunction

  function void clear_tally();
    mul_committed = 0;
    foreach (mul_flag_count[f, k]) mul_flag_count[f][k] = 0;
    foreach (mul_trap_count[f, k]) mul_trap_count[f][k] = 0;
  endfunction

  // stepping with the probes and the store lane sampled
  function void watch();
    longint now = core.cycle - 1;
    if (vif.st_valid && vif.st_ready) begin
      stored_data[vif.st_tag] = vif.st_data;
      stored_seen[vif.st_tag] = 1'b1;
    end
    if (vif.mul_in_valid) mul_in_cycle[vif.mul_in_tag] = now;
    if (vif.mul_out_valid) begin
      mul_out_cycle[vif.mul_out_tag] = now;
      mul_exits++;
    end
    foreach (core.plan_commit[k]) begin
      vdf_instr ins = core.plan_commit[k];
      if (ins.committed && ins.commit_cycle == now && is_mul_op(ins)) tally(ins);
    end
  endfunction

  task watched_step();
    core.step();
    watch();
  endtask

  task watched_run(int cycles);
    repeat (cycles) begin
      if (core.hung) return;
      watched_step();
    end
  endtask

  task watched_drain(int limit = 200000);
    int spent = 0;
    while (core.busy() && !core.hung && spent < limit) begin
      watched_step();
      spent++;
    end
    if (core.busy() && !core.hung) begin
      core.fail($sformatf("work left after %0d cycles of drain", limit));
      core.hung = 1'b1;
    end
    watched_run(8);
  endtask

  task keep_queue_short(int limit = 48);
    while (core.upcoming.size() > limit && !core.hung) watched_step();
  endtask

  function void forget_stores();
    foreach (stored_seen[t]) stored_seen[t] = 1'b0;
  endfunction

  // store data of one store, or a failure when it never left
  function bit stored_value(vdf_instr keep, output data_t value, input string what);
    value = '0;
    if (keep.accepted && stored_seen[keep.tag]) begin
      value = stored_data[keep.tag];
      return 1'b1;
    end
    core.fail($sformatf("no store data seen for %0s", what));
    return 1'b0;
  endfunction

  // integer coefficients
  static function coef_t to_bcd(logic [127:0] value);
    coef_t bcd = '0;
    for (int i = 0; i < DIGITS; i++) begin
      bcd[4*i+:4] = 4'(value % 128'd10);
      value = value / 128'd10;
    end
    return bcd;
  endfunction

  static function int digit_count(logic [127:0] value);
    int count = 0;
    while (value != 0) begin
      value = value / 128'd10;
      count++;
    end
    return count;
  endfunction

  static function int trailing_zeros(logic [127:0] value);
    int count = 0;
    if (value == 0) return 0;
    while (value % 128'd10 == 0) begin
      value = value / 128'd10;
      count++;
    end
    return count;
  endfunction

  static function logic [127:0] random_coefficient(int count);
    return vdf_stimulus::bcd_to_binary(vdf_stimulus::random_digits(count));
  endfunction

  static function logic [127:0] random_below(logic [127:0] bound);
    logic [127:0] value = {$urandom, $urandom, $urandom, $urandom};
    return value % bound;
  endfunction

  static function logic [127:0] ten(int count);
    return vdf_stimulus::power_of_ten(count);
  endfunction

  static function int low_exponent(logic [FMT_W-1:0] fmt);
    return fmt[1] ? QMIN_D128 : QMIN_D64;
  endfunction

  static function int high_exponent(logic [FMT_W-1:0] fmt);
    return fmt[1] ? QMAX_D128 : QMAX_D64;
  endfunction

  static function int clamp_exponent(logic [FMT_W-1:0] fmt, int exponent);
    if (exponent < low_exponent(fmt)) return low_exponent(fmt);
    if (exponent > high_exponent(fmt)) return high_exponent(fmt);
    return exponent;
  endfunction

  // finite image from an integer coefficient and an unbiased exponent, clamped into range
  static function data_t value_at(logic [FMT_W-1:0] fmt, bit sign, logic [127:0] coefficient,
                                  int exponent);
    return vdf_stimulus::encode_finite(fmt, sign, to_bcd(coefficient),
                                       clamp_exponent(fmt, exponent) + vdf_stimulus::bias(fmt));
  endfunction

  // random multiply and FMA traffic
  function int exponent_offset();
    case ($urandom_range(9))
      0: return vdf_stimulus::urange(-40, 40);
      1: return vdf_stimulus::urange(-400, 400);
      default: return vdf_stimulus::urange(-3, 3);
    endcase
  endfunction

  // unbiased product exponent of a phase: near overflow, near underflow or ordinary
  function int product_target(logic [FMT_W-1:0] fmt);
    int p = vdf_stimulus::precision(fmt);
    case ($urandom_range(9))
      0, 1: return vdf_stimulus::urange(high_exponent(fmt) - p - 2, high_exponent(fmt) + p + 2);
      2, 3: return vdf_stimulus::urange(low_exponent(fmt) - 2 * p - 2, low_exponent(fmt) + p);
      default: return vdf_stimulus::urange(-2 * p, p);
    endcase
  endfunction

  function data_t mul_operand(logic [FMT_W-1:0] fmt, int exponent);
    int p = vdf_stimulus::precision(fmt);
    int pick = $urandom_range(99);
    bit sign = 1'($urandom_range(1));
    if (pick < 50)
      return value_at(fmt, sign, random_coefficient(stim.random_length(fmt)), exponent);
    if (pick < 55) return value_at(fmt, sign, ten(p) - 1, exponent);
    if (pick < 58) return value_at(fmt, sign, ten(vdf_stimulus::urange(0, p - 1)), exponent);
    if (pick < 65) return value_at(fmt, sign, '0, exponent + exponent_offset());
    if (pick < 68) return vdf_stimulus::encode_special(fmt, vdf_stimulus::SPECIAL_INF, sign, '0);
    if (pick < 71) return stim.nan(fmt, 1'b0);
    if (pick < 74) return stim.nan(fmt, 1'b1);
    if (pick < 79)
      return value_at(fmt, sign, random_coefficient(vdf_stimulus::urange(1, 4)),
                      low_exponent(fmt) + vdf_stimulus::urange(0, p));
    if (pick < 84) return stim.extreme(fmt);
    if (pick < 93) return stim.noncanonical(fmt);
    return stim.junk();
  endfunction

  // registers 0 to 11 hold factors, 12 to 19 addends and 20 to 31 results
  function reg_t factor_reg();
    if (vdf_stimulus::chance(15)) return reg_t'(20 + $urandom_range(11));
    return reg_t'($urandom_range(11));
  endfunction

  function reg_t addend_reg();
    if (vdf_stimulus::chance(20)) return any_reg();
    return reg_t'(12 + $urandom_range(7));
  endfunction

  function vdf_instr operand_load(reg_t r, logic [FMT_W-1:0] fmt, int target);
    int p = vdf_stimulus::precision(fmt);
    int exponent = r < 12 ? target / 2 + exponent_offset() :
        target + vdf_stimulus::urange(-p - 2, p + 2);
    return load_operand(r, fmt, mul_operand(fmt, exponent));
  endfunction

  function void push_mul_step(logic [FMT_W-1:0] fmt, int target);
    int pick = $urandom_range(99);
    int memory = $urandom_range(99);
    logic [FMT_W-1:0] op_fmt = vdf_stimulus::chance(90) ? fmt : any_format();
    reg_t dst = reg_t'(20 + $urandom_range(11));
    logic [OPC_W-1:0] opcode;
    if (pick < 45) opcode = OP_MUL;
    else if (pick < 90) opcode = OP_FMA;
    else if (pick < 97) opcode = vdf_stimulus::chance(50) ? OP_ADD : OP_SUB;
    else opcode = ADD_PIPE_OPS[$urandom_range(12)];
    core.push(op(opcode, op_fmt, stim.rounding(10), factor_reg(), factor_reg(), dst,
                 int_operand_for(opcode, op_fmt), addend_reg()));
    if (memory < 85) begin
      reg_t r = reg_t'($urandom_range(19));
      core.push(operand_load(r, vdf_stimulus::chance(90) ? fmt : any_format(), target));
    end else if (memory < 93) begin
      reg_t r = reg_t'(20 + $urandom_range(11));
      core.push(store(r, reg_format[r][1] || vdf_stimulus::chance(30)));
    end
  endfunction

  function void check_coverage(string what, bit need_traps);
    for (int f = 0; f < 4; f++) begin
      string missing = "";
      $display(
          "%0s: %0s, flags invalid %0d overflow %0d underflow %0d inexact %0d, traps overflow %0d underflow %0d inexact %0d other %0d",
          what, format_text(FMT_W'(f)), mul_flag_count[f][FLAG_INVALID],
          mul_flag_count[f][FLAG_OVERFLOW], mul_flag_count[f][FLAG_UNDERFLOW],
          mul_flag_count[f][FLAG_INEXACT], mul_trap_count[f][int'(CAUSE_OVERFLOW)],
          mul_trap_count[f][int'(CAUSE_UNDERFLOW)], mul_trap_count[f][int'(CAUSE_INEXACT)],
          mul_trap_count[f][int'(CAUSE_INVALID)] + mul_trap_count[f][int'(CAUSE_ILLEGAL)]);
      if (mul_flag_count[f][FLAG_OVERFLOW] == 0) missing = {missing, " overflow"};
      if (mul_flag_count[f][FLAG_UNDERFLOW] == 0) missing = {missing, " underflow"};
      if (mul_flag_count[f][FLAG_INEXACT] == 0) missing = {missing, " inexact"};
      if (mul_flag_count[f][FLAG_INVALID] == 0 && !need_traps) missing = {missing, " invalid"};
      if (need_traps) begin
        if (mul_trap_count[f][int'(CAUSE_OVERFLOW)] == 0) missing = {missing, " overflow trap"};
        if (mul_trap_count[f][int'(CAUSE_UNDERFLOW)] == 0) missing = {missing, " underflow trap"};
        if (mul_trap_count[f][int'(CAUSE_INEXACT)] == 0) missing = {missing, " inexact trap"};
      end
      if (missing == "") core.pass();
      else
        core.fail($sformatf("%0s: no %0s multiply or FMA result with%0s", what,
                            format_text(FMT_W'(f)), missing));
    end
  endfunction

  // a flush at each offset from the dispatch of a multiply or FMA, with it kept or removed
  task mul_flush_sweep();
    int flushes_before = core.flushes;
    calm();
    for (int offset = 0; offset < 24; offset++)
      for (int keep = 0; keep < 2; keep++) begin
        logic [FMT_W-1:0] fmt = any_format();
        vdf_instr target;
        for (int s = 0; s < 3; s++)
        core.push(load_operand(reg_t'(1 + s), fmt, vdf_stimulus::chance(80) ? stim.finite(fmt) :
                                   stim.operand(fmt)));
        watched_drain();
        target = op(offset % 2 == 0 ? OP_MUL : OP_FMA, fmt, stim.rounding(10), 5'd1, 5'd2, 5'd4, '0,
                    5'd3);
        core.push(target);
        core.push(op(OP_FMA, fmt, stim.rounding(10), 5'd4, 5'd1, 5'd5, '0, 5'd2));
        core.push(op(OP_MUL, fmt, stim.rounding(10), 5'd2, 5'd3, 5'd6));
        core.push(store(5'd5, 1'b1));
        core.push(op(OP_ADD, fmt, RM_TIES_EVEN, 5'd6, 5'd4, 5'd7));
        core.push(store(5'd7, 1'b1));
        core.set_trigger(target, offset, keep[0]);
        watched_drain();
        if (core.hung) return;
      end
    if (core.flushes - flushes_before >= 20) core.pass();
    else core.fail($sformatf("only %0d flushes were injected behind a multiply",
                             core.flushes - flushes_before));
  endtask

  task test_mul_random();
    int count = size > 0 ? size : 100000;
    longint steps = 0;
    int phase_left = 0;
    bit enables_on = 1'b0;
    logic [FMT_W-1:0] fmt = FMT_D64_DPD;
    int target = 0;
    settle();
    mul_flush_sweep();
    lively();
    core.flush_permille = 2;
    clear_tally();
    while (mul_committed < longint'(count) && !core.hung) begin
      if (phase_left == 0) begin
        fmt = any_format();
        target = product_target(fmt);
        phase_left = vdf_stimulus::urange(150, 400);
        core.commit_delay_max = vdf_stimulus::chance(15) ? 30 : 3;
        core.load_latency_max = vdf_stimulus::chance(15) ? 30 : 13;
        core.st_ready_percent = vdf_stimulus::chance(15) ? 30 : 90;
        core.idle_percent = vdf_stimulus::chance(30) ? 8 : 0;

        // Inexact stays disabled here, because nearly every product would trap and flush.
        if (vdf_stimulus::chance(20) || enables_on) begin
          logic [FLAG_W-1:0] enables = vdf_stimulus::chance(25) ? FLAG_W'($urandom) & 5'h0f : '0;
          enables_on = enables != '0;
          core.push(op(OP_SR_WRITE, FMT_D64_DPD, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0,
                       status_word(3'($urandom_range(4)), enables)));
        end
        for (int r = 0; r < 20; r++) core.push(operand_load(reg_t'(r), fmt, target));
      end
      push_mul_step(fmt, target);
      phase_left--;
      steps++;
      if (steps % 30000 == 29999) core.request_reset(1 + $urandom_range(2));
      keep_queue_short();
    end
    watched_drain();
    $display("mul_random: %0d multiply and FMA results committed, %0d left vdf_mul", mul_committed,
             mul_exits);
    if (mul_committed >= longint'(count)) core.pass();
    else core.fail($sformatf("only %0d multiply and FMA results committed", mul_committed));
    check_coverage("mul_random", 1'b0);
  endtask

  // exact cancellation to zero
  function void push_cancel_case(logic [FMT_W-1:0] fmt, logic [RND_W-1:0] rnd, int direction,
                                 bit zero_terms, ref vdf_instr producers[$],
                                 ref vdf_instr keeps[$], ref data_t expected[$]);
    int p = vdf_stimulus::precision(fmt);
    bit sa = 1'($urandom_range(1));
    bit sb = 1'($urandom_range(1));
    bit sc;
    bit sign;
    int ea;
    int eb;
    int ec;
    logic [127:0] ca;
    logic [127:0] cb;
    logic [127:0] cc;
    vdf_instr fma;
    vdf_instr keep;
    if (zero_terms) begin
      int which = $urandom_range(2);
      ea = vdf_stimulus::urange(-p, p);
      eb = vdf_stimulus::urange(-p, p);
      ec = vdf_stimulus::urange(-2 * p, 2 * p);
      if (vdf_stimulus::chance(20)) begin
        ea = low_exponent(fmt) + vdf_stimulus::urange(0, 3);
        ec = low_exponent(fmt) + vdf_stimulus::urange(0, 3);
      end
      ca = which == 1 ? random_coefficient(vdf_stimulus::urange(1, p)) : '0;
      cb = which == 0 ? random_coefficient(vdf_stimulus::urange(1, p)) : '0;
      cc = '0;
      sc = 1'($urandom_range(1));
      sign = (sa ^ sb) == sc ? sc : direction == int'(RM_DOWN);
    end else begin
      int la = vdf_stimulus::urange(1, p - 1);
      int lb = vdf_stimulus::urange(1, p - la);
      int shift;
      logic [127:0] product;
      ca = random_coefficient(la);
      cb = random_coefficient(lb);
      if (la + lb < p && vdf_stimulus::chance(30))
        ca = ca * ten(vdf_stimulus::urange(1, p - la - lb));
      product = ca * cb;
      shift = vdf_stimulus::urange(-trailing_zeros(product), p - digit_count(product));
      cc = shift >= 0 ? product * ten(shift) : product / ten(-shift);
      case ($urandom_range(4))
        0: ec = low_exponent(fmt) + vdf_stimulus::urange(0, 4);
        1: ec = high_exponent(fmt) - vdf_stimulus::urange(0, 4);
        default: ec = vdf_stimulus::urange(-20, 20);
      endcase
      ea = clamp_exponent(fmt, (ec + shift) / 2 + vdf_stimulus::urange(-5, 5));
      eb = ec + shift - ea;
      if (eb != clamp_exponent(fmt, eb)) begin
        eb = clamp_exponent(fmt, eb);
        ea = ec + shift - eb;
      end
      sc = !(sa ^ sb);
      sign = direction == int'(RM_DOWN);
    end
    core.push(load_operand(5'd1, fmt, value_at(fmt, sa, ca, ea)));
    core.push(load_operand(5'd2, fmt, value_at(fmt, sb, cb, eb)));
    core.push(load_operand(5'd3, fmt, value_at(fmt, sc, cc, ec)));
    fma  = op(OP_FMA, fmt, rnd, 5'd1, 5'd2, 5'd4, '0, 5'd3);
    keep = store(5'd4, 1'b1);
    core.push(fma);
    core.push(keep);
    producers.push_back(fma);
    keeps.push_back(keep);
    expected.push_back(value_at(fmt, sign, '0, ea + eb < ec ? ea + eb : ec));
  endfunction

  task cancel_batch(logic [FMT_W-1:0] fmt, int direction, bit dynamic);
    vdf_instr producers[$];
    vdf_instr keeps[$];
    data_t expected[$];
    logic [RND_W-1:0] rnd = dynamic ? RM_DYNAMIC : RND_W'(direction);
    forget_stores();
    if (dynamic)
      core.push(op(OP_SR_WRITE, FMT_D64_DPD, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0,
                   status_word(3'(direction), '0)));
    for (int n = 0; n < 8; n++)
      push_cancel_case(fmt, rnd, direction, n >= 5, producers, keeps, expected);
    if (dynamic)
      core.push(op(OP_SR_WRITE, FMT_D64_DPD, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0, status_word(3'd0, '0)));
    watched_drain();
    foreach (producers[i]) begin
      data_t seen;
      string what = $sformatf("direction %0d%0s: %0s", direction, dynamic ? " (dynamic)" : "",
                              producers[i].describe());
      if (!stored_value(keeps[i], seen, what)) continue;
      if (seen == expected[i]) core.pass();
      else
        core.fail($sformatf("cancelled FMA wrote %032h, the zero rule gives %032h, %0s", seen,
                            expected[i], what));
      if (producers[i].result == expected[i] && producers[i].flags == '0) core.pass();
      else
        core.fail($sformatf("model gives %032h flags %02h, the zero rule %032h, %0s",
                            producers[i].result, producers[i].flags, expected[i], what));
    end
  endtask

  task test_fma_cancel();
    calm();
    settle();
    for (int f = 0; f < 4; f++)
      for (int direction = 0; direction < 5; direction++) begin
        cancel_batch(FMT_W'(f), direction, 1'b0);
        cancel_batch(FMT_W'(f), direction, 1'b0);
        cancel_batch(FMT_W'(f), direction, 1'b1);
        if (core.hung) return;
      end
  endtask

  // non-canonical operands: coefficient, NaN payload, infinity, decimal64 upper half
  function data_t odd_operand(logic [FMT_W-1:0] fmt, int kind);
    int p = vdf_stimulus::precision(fmt);
    bit sign = 1'($urandom_range(1));
    int biased = vdf_stimulus::bias(fmt) + vdf_stimulus::urange(-p, p);
    data_t image;
    logic [127:0] big;
    if (kind == 3 && fmt[1]) kind = 0;
    case (kind)
      0: begin
        image = value_at(fmt, sign, random_coefficient(vdf_stimulus::urange(1, p)), biased -
                         vdf_stimulus::bias(fmt));
        if (!fmt[0]) begin
          int count = fmt[1] ? 11 : 5;
          int first = $urandom_range(count - 1);
          for (int j = 0; j < count; j++)
          if (j == first || vdf_stimulus::chance(40))
            image[10*j+:10] = vdf_stimulus::noncanonical_declet();
        end else if (!fmt[1]) begin
          // the 11 form reaches 2^53 + 2^51 - 1, above 10^16 - 1
          big = ten(16) + random_below(128'd1258999068426240);
          image[62:61] = 2'b11;
          image[60:51] = 10'(biased);
          image[50:0]  = big[50:0];
        end else if (vdf_stimulus::chance(50)) begin
          big = ten(34) + random_below((128'd1 << 113) - ten(34));
          image[112:0] = big[112:0];
        end else begin
          image[126:125] = 2'b11;
          image[124:123] = 2'($urandom_range(2));
          image[122:0] = 123'({$urandom, $urandom, $urandom, $urandom});
        end
      end
      1: begin
        image = vdf_stimulus::encode_special(
            fmt,
            vdf_stimulus::chance(50) ? vdf_stimulus::SPECIAL_SNAN : vdf_stimulus::SPECIAL_QNAN,
            sign,
            '0
        );
        if (fmt[0]) begin
          int width = fmt[1] ? 110 : 50;
          big = ten(p - 1) + random_below((128'd1 << width) - ten(p - 1));
          if (fmt[1]) image[109:0] = big[109:0];
          else image[49:0] = big[49:0];
        end else begin
          int count = fmt[1] ? 11 : 5;
          int first = $urandom_range(count - 1);
          for (int j = 0; j < count; j++)
          image[10*j+:10] = j == first || vdf_stimulus::chance(50) ?
              vdf_stimulus::noncanonical_declet() : 10'($urandom);
        end
        if (vdf_stimulus::chance(50)) begin
          if (fmt[1]) image[120:110] = 11'($urandom | 1);
          else image[56:50] = 7'($urandom | 1);
        end
      end
      2: begin
        image = vdf_stimulus::encode_special(fmt, vdf_stimulus::SPECIAL_INF, sign, '0);
        if (fmt[1]) image[121:0] = {26'($urandom | 1), $urandom, $urandom, $urandom};
        else image[57:0] = {26'($urandom | 1), $urandom};
      end
      default: begin
        image = stim.finite(fmt);
        image[127:64] = {$urandom | 1, $urandom};
      end
    endcase
    return image;
  endfunction

  function data_t plain_operand(logic [FMT_W-1:0] fmt);
    int p = vdf_stimulus::precision(fmt);
    if (vdf_stimulus::chance(10)) return stim.operand(fmt);
    return value_at(fmt, 1'($urandom_range(1)), random_coefficient(stim.random_length(fmt)),
                    vdf_stimulus::urange(-p, p));
  endfunction

  // layout 0 to 2: one odd source, 3: all three, 4: one odd register in every position,
  // 5: a multiply with one or two odd sources
  function void push_noncanon_case(logic [FMT_W-1:0] fmt, int kind, int layout,
                                   ref vdf_instr producers[$], ref vdf_instr keeps[$],
                                   ref vdf_instr sources[$], ref vdf_instr source_keeps[$]);
    logic [2:0] odd;
    int count = layout == 4 ? 1 : 3;
    vdf_instr work;
    case (layout)
      0, 1, 2: odd = 3'b001 << layout;
      5: odd = 3'($urandom_range(1, 3));
      default: odd = 3'b111;
    endcase
    for (int s = 0; s < count; s++) begin
      vdf_instr value = load_operand(
          reg_t'(1 + s),
          fmt,
          odd[s] ? odd_operand(fmt, vdf_stimulus::chance(60) ? kind : $urandom_range(3)) :
              plain_operand(fmt)
      );
      core.push(value);
      sources.push_back(value);
    end
    if (layout == 4) work = op(OP_FMA, fmt, stim.rounding(0), 5'd1, 5'd1, 5'd4, '0, 5'd1);
    else work = op(layout == 5 ? OP_MUL : OP_FMA, fmt, stim.rounding(0), 5'd1, 5'd2, 5'd4, '0, 5'd3);
    core.push(work);
    producers.push_back(work);
    keeps.push_back(store(5'd4, 1'b1));
    core.push(keeps[$]);
    for (int s = 0; s < count; s++) begin
      source_keeps.push_back(store(reg_t'(1 + s), 1'b1));
      core.push(source_keeps[$]);
    end
  endfunction

  task noncanon_batch(logic [FMT_W-1:0] fmt, int kind);
    vdf_instr producers[$];
    vdf_instr keeps[$];
    vdf_instr sources[$];
    vdf_instr source_keeps[$];
    forget_stores();
    for (int layout = 0; layout < 6; layout++)
      push_noncanon_case(fmt, kind, layout, producers, keeps, sources, source_keeps);
    watched_drain();
    foreach (producers[i]) begin
      data_t seen;
      string what = producers[i].describe();
      if (!stored_value(keeps[i], seen, what)) continue;
      if (vdf_model_canonical(32'(fmt), seen) != 0) core.pass();
      else core.fail($sformatf("result %032h is not canonical in %0s: %0s", seen,
                               format_text(fmt), what));
      if (vdf_model_canonical(32'(fmt), producers[i].result) != 0) core.pass();
      else core.fail($sformatf("model result %032h is not canonical: %0s", producers[i].result,
                               what));
    end
    foreach (sources[i]) begin
      data_t seen;
      string what = $sformatf("source %0s", sources[i].describe());
      if (!stored_value(source_keeps[i], seen, what)) continue;
      if (seen == sources[i].load_value()) core.pass();
      else
        core.fail($sformatf("source register changed to %032h, loaded %032h: %0s", seen,
                            sources[i].load_value(), what));
    end
  endtask

  task test_fma_noncanon();
    calm();
    settle();
    for (int f = 0; f < 4; f++)
      for (int kind = 0; kind < 4; kind++)
        for (int repeat_count = 0; repeat_count < 3; repeat_count++) begin
          noncanon_batch(FMT_W'(f), kind);
          if (core.hung) return;
        end
  endtask

  // products and FMA results at the ends of the exponent range
  function void push_range_case(logic [FMT_W-1:0] fmt, logic [RND_W-1:0] rnd, int kind, reg_t dst);
    int p = vdf_stimulus::precision(fmt);
    int qmin = low_exponent(fmt);
    int qmax = high_exponent(fmt);
    logic [127:0] most = ten(p) - 1;
    bit s = 1'($urandom_range(1));
    bit sa = 1'($urandom_range(1));
    bit sb = 1'($urandom_range(1));
    bit sc = 1'($urandom_range(1));
    bit fused = 1'b1;
    data_t a;
    data_t b;
    data_t c = value_at(fmt, sc, random_coefficient(stim.random_length(fmt)),
                        vdf_stimulus::urange(-p, p));
    case (kind)
      0: begin
        a = value_at(fmt, sa, random_coefficient(p), qmax - vdf_stimulus::urange(0, 3));
        b = value_at(fmt, sb, random_coefficient(vdf_stimulus::urange(p - 3, p)),
                     vdf_stimulus::urange(0, 3));
        fused = 1'b0;
      end
      1: begin
        a = value_at(fmt, sa, random_coefficient(vdf_stimulus::urange(1, 3)), qmax);
        b = value_at(fmt, sb, random_coefficient(vdf_stimulus::urange(1, 3)),
                     vdf_stimulus::urange(p, p + 3));
        fused = 1'b0;
      end
      2, 3: begin
        // the largest finite value plus 0.4 or 0.5 of its last unit
        a = value_at(fmt, s, most, qmax);
        b = value_at(fmt, 1'b0, 128'd1, 0);
        c = value_at(fmt, s, kind == 2 ? 128'd4 : 128'd5, qmax - 1);
      end
      4: begin
        a = value_at(fmt, sa, random_coefficient(vdf_stimulus::urange(1, 3)), qmax);
        b = value_at(fmt, sb, 128'd1, vdf_stimulus::urange(1, p - 4));
        fused = 1'b0;
      end
      5: begin
        // the product exceeds the largest value and the addend brings it back
        a = value_at(fmt, s, ten(p - 1) + 1, qmax);
        b = value_at(fmt, 1'b0, 128'd1, 1);
        c = value_at(fmt, !s, most, qmax);
      end
      6: begin
        a = value_at(fmt, sa, random_coefficient(p), qmin + vdf_stimulus::urange(0, 3));
        b = value_at(fmt, sb, random_coefficient(vdf_stimulus::urange(p - 2, p)),
                     -p - vdf_stimulus::urange(3, p + 2));
        fused = 1'b0;
      end
      7: begin
        int split = vdf_stimulus::urange(0, 20);
        a = value_at(fmt, sa, random_coefficient(vdf_stimulus::urange(1, 3)),
                     qmin + vdf_stimulus::urange(0, p - 7) + split);
        b = value_at(fmt, sb, random_coefficient(vdf_stimulus::urange(1, 3)), -split);
        fused = 1'b0;
      end
      8: begin
        a = value_at(fmt, sa, random_coefficient(stim.random_length(fmt)),
                     qmin + vdf_stimulus::urange(0, 5));
        b = value_at(fmt, sb, random_coefficient(stim.random_length(fmt)),
                     -vdf_stimulus::urange(2 * p, 3 * p));
        fused = 1'b0;
      end
      9: begin
        int zeros = vdf_stimulus::urange(1, 4);
        a = value_at(fmt, sa, random_coefficient(2) * ten(zeros), qmin);
        b = value_at(fmt, sb, random_coefficient(1), -vdf_stimulus::urange(1, zeros));
        fused = 1'b0;
      end
      10: begin
        a = value_at(fmt, sa, most, qmin);
        b = value_at(fmt, sb, 128'd1, -1);
        fused = 1'b0;
      end
      11: begin
        a = value_at(fmt, sa, random_coefficient(stim.random_length(fmt)),
                     qmin + vdf_stimulus::urange(0, 3));
        b = value_at(fmt, sb, random_coefficient(vdf_stimulus::urange(1, 4)),
                     -vdf_stimulus::urange(1, p));
        c = value_at(fmt, sc, random_coefficient(vdf_stimulus::urange(1, 4)),
                     qmin + vdf_stimulus::urange(0, 3));
      end
      12: begin
        a = value_at(fmt, sa, random_coefficient(stim.random_length(fmt)), qmin);
        b = value_at(fmt, sb, random_coefficient(stim.random_length(fmt)), -p);
      end
      default: begin
        // exact cancellation down to a subnormal
        int exponent = qmin + vdf_stimulus::urange(0, 3);
        a = value_at(fmt, s, ten(p - 1) + 128'(vdf_stimulus::urange(1, 999)), exponent);
        b = value_at(fmt, 1'b0, 128'd1, 0);
        c = value_at(fmt, !s, ten(p - 1), exponent);
      end
    endcase
    core.push(load_operand(5'd1, fmt, a));
    core.push(load_operand(5'd2, fmt, b));
    if (fused) core.push(load_operand(5'd3, fmt, c));
    core.push(op(fused ? OP_FMA : OP_MUL, fmt, rnd, 5'd1, 5'd2, dst, '0, 5'd3));
    if (vdf_stimulus::chance(10)) core.push(store(dst, 1'b1));
  endfunction

  task test_mul_range();
    lively();
    core.flush_permille = 0;
    core.commit_delay_max = 3;
    core.load_latency_max = 13;
    settle();
    clear_tally();
    for (int f = 0; f < 4; f++) begin
      logic [FMT_W-1:0] fmt = FMT_W'(f);
      foreach (RANGE_ENABLES[e]) begin
        core.push(op(OP_SR_WRITE, FMT_D64_DPD, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0,
                     status_word(3'($urandom_range(4)), RANGE_ENABLES[e])));
        for (int direction = 0; direction < 6; direction++)
          for (int kind = 0; kind < 14; kind++) begin
            push_range_case(fmt, direction < 5 ? RND_W'(direction) : RM_DYNAMIC, kind,
                            reg_t'(4 + $urandom_range(7)));
            keep_queue_short();
          end
      end
    end
    core.push(op(OP_SR_WRITE, FMT_D64_DPD, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0, '0));
    watched_drain();
    check_coverage("mul_range", 1'b1);
  endtask

  // latency with empty queues
  task measure_mul_latency(logic [OPC_W-1:0] opcode, logic [FMT_W-1:0] fmt, bit special);
    vdf_instr target;
    int sources = opcode == OP_FMA ? 3 : 2;
    int unit_target = fmt[1] ? 10 : 8;
    int report_target = (fmt[1] ? 17 : 14) + (fmt == FMT_D128_BID ? sources - 1 : 0);
    int unit_cycles;
    int report_cycles;
    longint entry;
    longint leave;
    string what = {format_text(fmt), opcode == OP_FMA ? " FMA" : " multiply"};
    for (int s = 0; s < 3; s++)
    core.push(load_operand(reg_t'(1 + s), fmt, special ? stim.operand(fmt) : stim.finite(fmt)));
    if (special) what = {what, " on any operands"};
    watched_drain();
    foreach (mul_in_cycle[t]) begin
      mul_in_cycle[t]  = -1;
      mul_out_cycle[t] = -1;
    end
    target = op(opcode, fmt, RM_TIES_EVEN, 5'd1, 5'd2, 5'd4, '0, 5'd3);
    core.push(target);
    watched_drain();
    if (!target.reported) begin
      core.fail($sformatf("no report to measure for %0s", what));
      return;
    end
    report_cycles = int'(target.report_cycle - target.accept_cycle);
    entry = mul_in_cycle[target.tag];
    leave = mul_out_cycle[target.tag];
    unit_cycles = entry > target.accept_cycle && leave > entry ? int'(leave - entry) : -1;
    if (!special)
      $display(
          "measure: %0s, %0d cycles in vdf_mul (target %0d), dispatch to report %0d cycles (table %0d)",
          what, unit_cycles, unit_target, report_cycles, report_target);
    if (unit_cycles == unit_target) core.pass();
    else
      core.fail($sformatf("%0s: %0d cycles in vdf_mul, the interface manual gives %0d", what,
                          unit_cycles, unit_target));
    if (report_cycles == report_target) core.pass();
    else
      core.fail($sformatf("%0s: dispatch to report %0d cycles, the interface manual gives %0d",
                          what, report_cycles, report_target));
  endtask

  task test_mul_latency();
    calm();
    core.load_latency_max = 1;
    settle();
    for (int f = 0; f < 4; f++) begin
      measure_mul_latency(OP_MUL, FMT_W'(f), 1'b0);
      measure_mul_latency(OP_FMA, FMT_W'(f), 1'b0);
      for (int n = 0; n < 3; n++) begin
        measure_mul_latency(OP_MUL, FMT_W'(f), 1'b1);
        measure_mul_latency(OP_FMA, FMT_W'(f), 1'b1);
      end
    end
  endtask

  // pattern 0: FMA only, 1: four FMAs and an add, 2: random adds and FMAs
  task measure_mix(int pattern, int latency, string what);
    vdf_instr stream[$];
    vdf_instr loads[$];
    longint slowest = 0;
    int count = size > 0 ? size : 1200;
    int warmup = count / 6;
    int steady = count - 1 - warmup;
    longint span;
    real rate;
    calm();

    // The load data port takes one load per cycle, so random latencies would queue up behind it
    // and pass 13 cycles. Every load of a stream gets the same latency instead.
    core.load_latency_min = latency;
    core.load_latency_max = latency;
    for (int r = 0; r < 8; r++)
    core.push(load_operand(reg_t'(r), FMT_D64_DPD, stim.finite(FMT_D64_DPD)));
    watched_drain();
    for (int n = 0; n < count; n++) begin
      bit fused = pattern == 0 || (pattern == 1 && n % 5 != 4) ||
          (pattern == 2 && vdf_stimulus::chance(50));
      vdf_instr work = op(
          fused ? OP_FMA : OP_ADD,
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
      loads.push_back(load(reg_t'(8 + n % 8), stim.operand(FMT_D64_DPD), 1'b0));
      core.push(loads[$]);
    end
    watched_drain();
    foreach (loads[i])
    if (loads[i].data_cycle - loads[i].accept_cycle > slowest)
      slowest = loads[i].data_cycle - loads[i].accept_cycle;
    if (slowest <= 13) core.pass();
    else core.fail($sformatf("%0s: load data came %0d cycles after dispatch", what, slowest));
    span = stream[count-1].accept_cycle - stream[warmup].accept_cycle;
    rate = real'(steady) / real'(span);
    $display(
        "measure: %0s with one load per cycle (data after %0d cycles), %0.3f operations per cycle over %0d operations (target 1.000)",
        what, latency, rate, count - warmup);
    if (span == longint'(steady)) core.pass();
    else core.fail($sformatf("%0s: %0.3f operations per cycle, below one per cycle", what, rate));
  endtask

  task test_mul_throughput();
    settle();
    measure_mix(0, 13, "independent decimal64 FMA");
    measure_mix(1, 13, "decimal64 F F F F A pattern");
    measure_mix(2, vdf_stimulus::urange(1, 13), "random decimal64 add and FMA mix");
  endtask
