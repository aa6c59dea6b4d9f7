  task run_elem_test(output bit found);
    found = 1'b1;
    case (name)
      "elem_thresholds": test_elem_thresholds();
      "elem_near1": test_elem_near1();
      "elem_specials": test_elem_specials();
      "elem_d128_overflow": test_elem_d128_overflow();
      "elem_random": test_elem_random();
      "elem_flush_sweep": test_elem_flush_sweep();
      "elem_latency": test_elem_latency();
      "elem_contention": test_elem_contention();
      "elem_worst": test_elem_worst();
      "elem_forward": test_elem_forward();
      "late_pair": test_elem_late_pair();
      "accuracy": test_elem_accuracy();
      "elem_midpoint": test_elem_midpoint();
      default: found = 1'b0;
    endcase
  endtask

  localparam logic [OPC_W-1:0] ELEM_OPS[4] = '{OP_EXP, OP_LN, OP_LOG10, OP_EXP10};

  // thresholds of exp and 10^x: overflow, subnormal, smallest subnormal, zero under ties
  localparam string EXP_EDGES_D64[4] = '{
      "886.495260802707588346926710053480219926424073122",
      "-881.890090616719496978890727144111491511221870145",
      "-916.428867011630182239160598964376954625238392474",
      "-917.122014192190127548577831085835131193313892609"
  };
  localparam string EXP_EDGES_D128[4] = '{
      "14149.3853964484107282905574890354180557087686476",
      "-14144.7802262624226369225215061260493272935664446",
      "-14220.7655343312261444951152241306333461444027938",
      "-14221.4586815117860898045324562520915227124782939"
  };
  localparam string EXP10_EDGES_D64[4] = '{
      "385",
      "-383",
      "-398",
      "-398.301029995663981195213738894724493026768189881"
  };
  localparam string EXP10_EDGES_D128[4] = '{
      "6145",
      "-6143",
      "-6176",
      "-6176.30102999566398119521373889472449302676818988"
  };

  // observation points of the late pipes
  longint elem_in_cycle  [128];
  longint elem_out_cycle [128];
  longint elem_req_cycle;
  longint div_req_cycle;
  bit     elem_req_last;
  bit     div_req_last;

  static function coef_t elem_bcd(logic [127:0] value);
    coef_t bcd = '0;
    for (int i = 0; i < DIGITS; i++) begin
      bcd[4*i+:4] = 4'(value % 128'd10);
      value = value / 128'd10;
    end
    return bcd;
  endfunction

  function data_t elem_encode(logic [FMT_W-1:0] fmt, bit sign, logic [127:0] coef, int exponent);
    return
        vdf_stimulus::encode_finite(fmt, sign, elem_bcd(coef), exponent + vdf_stimulus::bias(fmt));
  endfunction

  // Decimal text cut to its leading p digits and padded to p digits, then moved by ulps units in
  // the last place, so that "385" with ulps -1 gives 384.9999999999999 in decimal64.
  function data_t elem_value(logic [FMT_W-1:0] fmt, string text, longint ulps = 0,
                             logic [127:0] offset = '0, bit below = 1'b0);
    int p = vdf_stimulus::precision(fmt);
    int low = fmt[1] ? QMIN_D128 : QMIN_D64;
    bit sign = 1'b0;
    bit point = 1'b0;
    logic [127:0] coef = '0;
    int count = 0;
    int exponent = 0;
    for (int i = 0; i < text.len(); i++) begin
      byte ch = text[i];
      if (ch == "-") sign = 1'b1;
      else if (ch == ".") point = 1'b1;
      else if (ch == "E" || ch == "e") begin
        exponent += text.substr(i + 1, text.len() - 1).atoi();
        break;
      end else if (count == 0 && ch == "0") begin
        if (point) exponent--;
      end else if (count < p) begin
        coef = coef * 128'd10 + 128'(ch - "0");
        count++;
        if (point) exponent--;
      end else if (!point) exponent++;
    end
    while (coef != '0 && count < p && exponent > low) begin
      coef = coef * 128'd10;
      count++;
      exponent--;
    end
    coef = ulps < 0 ? coef - 128'(-ulps) : coef + 128'(ulps);
    coef = below ? coef - offset : coef + offset;
    return elem_encode(fmt, sign, coef, exponent);
  endfunction

  function logic [127:0] elem_random_coef(int count);
    return vdf_stimulus::bcd_to_binary(vdf_stimulus::random_digits(count));
  endfunction

  function string elem_threshold(logic [OPC_W-1:0] opcode, logic [FMT_W-1:0] fmt, int index);
    if (opcode == OP_EXP) return fmt[1] ? EXP_EDGES_D128[index] : EXP_EDGES_D64[index];
    return fmt[1] ? EXP10_EDGES_D128[index] : EXP10_EDGES_D64[index];
  endfunction

  // arguments for the mixed streams, mostly inside the range where the result is a number
  function data_t elem_operand(logic [OPC_W-1:0] opcode, logic [FMT_W-1:0] fmt);
    int p = vdf_stimulus::precision(fmt);
    int length = stim.random_length(fmt);
    int pick = $urandom_range(99);
    int top = fmt[1] ? 4 : 2;
    bit sign = 1'($urandom_range(1));
    logic [127:0] near_one = vdf_stimulus::power_of_ten(p - 1) + 128'($urandom_range(30)) - 128'd15;
    if (pick < 12) return stim.operand(fmt);
    if (opcode inside {OP_LN, OP_LOG10}) begin
      if (pick < 30) return elem_encode(fmt, 1'b0, near_one, 1 - p + vdf_stimulus::urange(-3, 3));
      return elem_encode(
          fmt,
          vdf_stimulus::chance(
              5
          ),
          elem_random_coef(
              length
          ),
          stim.random_exponent(
              fmt
          ) - vdf_stimulus::bias(
              fmt)
      );
    end
    if (pick < 25)
      return elem_encode(
          fmt, sign, elem_random_coef(length), vdf_stimulus::urange(-p - 8, -p) - length + 1
      );
    if (pick < 35)
      return elem_value(
          fmt, elem_threshold(opcode, fmt, $urandom_range(3)), longint'(vdf_stimulus::urange(-3, 3))
      );
    return elem_encode(
        fmt, sign, elem_random_coef(length), vdf_stimulus::urange(-p, top) - length + 1
    );
  endfunction

  // one elementary operation on a fresh argument, with its result stored now and then
  function vdf_instr push_elem(logic [OPC_W-1:0] opcode, logic [FMT_W-1:0] fmt,
                               logic [RND_W-1:0] rnd, data_t arg, int slot, bit keep_result = 1'b0);
    reg_t source = reg_t'(slot % 8);
    reg_t target = reg_t'(8 + slot % 8);
    vdf_instr ins;
    core.push(load_operand(source, fmt, arg));
    ins = op(opcode, fmt, rnd, source, source, target);
    core.push(ins);
    if (keep_result) core.push(store(target, fmt[1]));
    return ins;
  endfunction

  // every elementary operation must reach its commit and be resolved there
  function void elem_expect_committed(int pushed, string what);
    if (core.elem_done.size() == pushed && pushed > 0) core.pass();
    else
      core.fail(
          $sformatf(
          "%0s: %0d of %0d elementary operations committed", what, core.elem_done.size(), pushed));
    core.elem_done.delete();
    core.elem_done_data.delete();
  endfunction

  task elem_step();
    bit elem_req;
    bit div_req;
    core.step();
    if (vif.elem_in_valid) elem_in_cycle[vif.elem_in_tag] = core.cycle - 1;
    if (vif.elem_out_valid) elem_out_cycle[vif.elem_out_tag] = core.cycle - 1;
    elem_req = vif.elem_req;
    div_req  = vif.div_req;
    if (elem_req && !elem_req_last) elem_req_cycle = core.cycle - 1;
    if (div_req && !div_req_last) div_req_cycle = core.cycle - 1;
    elem_req_last = elem_req;
    div_req_last  = div_req;
  endtask

  task elem_drain(int limit = 200000);
    int spent = 0;
    while (core.busy() && !core.hung && spent < limit) begin
      elem_step();
      spent++;
    end
    if (core.busy() && !core.hung) begin
      core.fail($sformatf("work left after %0d cycles of drain", limit));
      core.hung = 1'b1;
    end
  endtask

  task test_elem_thresholds();
    int pushed = 0;
    lively();
    core.flush_permille = 0;
    core.elem_collect   = 1'b1;
    settle();
    for (int f = 0; f < 4; f++) begin
      logic [FMT_W-1:0] fmt = FMT_W'(f);
      for (int threshold = 0; threshold < 4; threshold++) begin
        for (longint ulps = -3; ulps <= 3; ulps++) begin
          for (int rnd = 0; rnd < 5; rnd++) begin
            foreach (ELEM_OPS[i]) begin
              if (!(ELEM_OPS[i] inside {OP_EXP, OP_EXP10})) continue;
              void'(push_elem(
                  ELEM_OPS[i],
                  fmt,
                  RND_W'(rnd),
                  elem_value(
                      fmt, elem_threshold(ELEM_OPS[i], fmt, threshold), ulps
                  ),
                  pushed,
                  rnd == 0
              ));
              pushed++;
            end
          end
        end
      end
      core.drain();
      if (core.hung) break;
    end
    elem_expect_committed(pushed, "thresholds");
    core.elem_summary();
  endtask

  task test_elem_near1();
    int pushed = 0;
    lively();
    core.flush_permille = 0;
    core.elem_collect   = 1'b1;
    settle();
    for (int f = 0; f < 4; f++) begin
      logic [FMT_W-1:0] fmt = FMT_W'(f);
      int p = vdf_stimulus::precision(fmt);
      for (int k = 1; k <= p; k++) begin
        for (int side = 0; side < 2; side++) begin
          logic [127:0] coef;
          int exponent = -k;
          // 1 + 10^-p needs p + 1 digits
          if (side == 0 && k == p) continue;
          coef = side == 0 ? vdf_stimulus::power_of_ten(k) + 128'd1 :
              vdf_stimulus::power_of_ten(k) - 128'd1;
          // the same value with a coefficient of p digits, every other time
          if (k % 2 == 0) begin
            int digits = side == 0 ? k + 1 : k;
            coef = coef * vdf_stimulus::power_of_ten(p - digits);
            exponent -= p - digits;
          end
          foreach (ELEM_OPS[i]) begin
            if (!(ELEM_OPS[i] inside {OP_LN, OP_LOG10})) continue;
            for (int rnd = 0; rnd < 5; rnd++) begin
              void'(push_elem(
                  ELEM_OPS[i],
                  fmt,
                  RND_W'(rnd),
                  elem_encode(
                      fmt, 1'b0, coef, exponent
                  ),
                  pushed,
                  rnd == 0
              ));
              pushed++;
            end
          end
        end
      end
      core.drain();
      if (core.hung) break;
    end
    elem_expect_committed(pushed, "near 1");
    core.elem_summary();
  endtask

  // results given by the interface manual, checked here from its rule as well as by the model
  task elem_special(logic [OPC_W-1:0] opcode, logic [FMT_W-1:0] fmt, data_t arg, data_t want,
                    flags_t want_flags, string what);
    vdf_instr target;
    logic [RND_W-1:0] rnd = stim.rounding(0);
    data_t seen;
    int_t status;
    core.push(op(OP_SR_WRITE, FMT_D64_DPD, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0, '0));
    core.push(load_operand(5'd1, fmt, arg));
    target = op(opcode, fmt, rnd, 5'd1, 5'd1, 5'd2);
    core.push(target);
    core.push(store(5'd2, fmt[1]));
    core.drain();
    if (core.hung) return;
    if (core.elem_done.size() != 1 || core.elem_done[0] != target) begin
      core.fail($sformatf("%0s: no result committed", what));
    end else begin
      seen   = core.elem_done_data[0];
      status = vif.status;
      if (seen == want && status[SR_FLAGS_LSB+:FLAG_W] == want_flags) core.pass();
      else
        core.fail($sformatf(
                  "%0s %0s %0s rnd %0d of %032h: result %032h flags %02h, the manual gives %032h flags %02h",
                  what,
                  vdf_instr::op_name(
                      opcode
                  ),
                  vdf_instr::format_name(
                      fmt
                  ),
                  rnd,
                  arg,
                  seen,
                  status[SR_FLAGS_LSB+:FLAG_W],
                  want,
                  want_flags
                  ));
    end
    core.elem_done.delete();
    core.elem_done_data.delete();
  endtask

  task test_elem_specials();
    flags_t none = '0;
    flags_t invalid = flags_t'(1 << FLAG_INVALID);
    flags_t divzero = flags_t'(1 << FLAG_DIVZERO);
    calm();
    core.elem_collect = 1'b1;
    settle();
    for (int f = 0; f < 4; f++) begin
      logic [FMT_W-1:0] fmt = FMT_W'(f);
      int p = vdf_stimulus::precision(fmt);
      int emax = fmt[1] ? 6144 : 384;
      int low = fmt[1] ? QMIN_D128 : QMIN_D64;
      data_t one = elem_encode(fmt, 1'b0, 128'd1, 0);
      data_t plus_zero = elem_encode(fmt, 1'b0, '0, 0);
      data_t plus_inf = vdf_stimulus::encode_special(fmt, vdf_stimulus::SPECIAL_INF, 1'b0, '0);
      data_t minus_inf = vdf_stimulus::encode_special(fmt, vdf_stimulus::SPECIAL_INF, 1'b1, '0);
      data_t default_nan = vdf_stimulus::encode_special(fmt, vdf_stimulus::SPECIAL_QNAN, 1'b0, '0);
      coef_t payload = vdf_stimulus::random_digits(p - 1);
      int powers[$] = '{1, 2, 3, 15, 16, 20, 33, 34, 100, emax, -1, -3, -17, -100, 1 - emax, low};

      foreach (ELEM_OPS[i]) begin
        logic [OPC_W-1:0] opcode = ELEM_OPS[i];
        bit exponential = opcode inside {OP_EXP, OP_EXP10};
        for (int s = 0; s < 2; s++) begin
          bit sign = s[0];
          data_t zero = elem_encode(fmt, sign, '0, vdf_stimulus::urange(-20, 20));
          data_t infinity = sign ? minus_inf : plus_inf;
          data_t qnan = vdf_stimulus::encode_special(
              fmt, vdf_stimulus::SPECIAL_QNAN, sign, payload
          );
          data_t snan = vdf_stimulus::encode_special(
              fmt, vdf_stimulus::SPECIAL_SNAN, sign, payload
          );
          if (exponential) begin
            elem_special(opcode, fmt, zero, one, none, "zero");
            elem_special(opcode, fmt, infinity, sign ? plus_zero : plus_inf, none, "infinity");
          end else begin
            elem_special(opcode, fmt, zero, minus_inf, divzero, "zero");
            elem_special(opcode, fmt, infinity, sign ? default_nan : plus_inf,
                         sign ? invalid : none, "infinity");
          end
          elem_special(opcode, fmt, qnan, qnan, none, "quiet NaN");
          elem_special(opcode, fmt, snan, qnan, invalid, "signaling NaN");
        end
        if (!exponential) begin
          elem_special(opcode, fmt, elem_encode(fmt, 1'b1, elem_random_coef(p), -p + 3),
                       default_nan, invalid, "negative");
          elem_special(opcode, fmt, elem_encode(fmt, 1'b1, 128'd1, low), default_nan, invalid,
                       "negative");
          elem_special(opcode, fmt, one, plus_zero, none, "one");
          elem_special(opcode, fmt, elem_encode(fmt, 1'b0, vdf_stimulus::power_of_ten(p - 1), 1 - p
                       ), plus_zero, none, "one");
        end
      end

      // exact powers of ten
      foreach (powers[j]) begin
        int n = powers[j];
        int magnitude = n < 0 ? -n : n;
        int zeros = n > 0 ? (n < p - 1 ? n : p - 1) : 0;
        int scale = vdf_stimulus::urange(0, 2);
        int shift = n - (fmt[1] ? QMAX_D128 : QMAX_D64);
        data_t integral = elem_encode(
            fmt, n < 0, vdf_stimulus::power_of_ten(scale) * 128'(magnitude), -scale
        );
        data_t power = elem_encode(fmt, 1'b0, vdf_stimulus::power_of_ten(zeros), n - zeros);
        elem_special(OP_EXP10, fmt, integral, power, none, "integer");

        // the argument 10^n needs its exponent inside the format's range
        if (n - scale < low) scale = 0;
        if (shift > scale) scale = shift;
        elem_special(OP_LOG10, fmt, elem_encode(
                     fmt, 1'b0, vdf_stimulus::power_of_ten(scale), n - scale), elem_encode(
                     fmt, n < 0, 128'(magnitude), 0), none, "power of ten");
      end
    end
    core.elem_summary();
  endtask

  task test_elem_d128_overflow();
    int pushed = 0;
    lively();
    core.flush_permille = 0;
    core.elem_collect   = 1'b1;
    settle();
    for (int f = 2; f < 4; f++) begin
      logic [FMT_W-1:0] fmt = FMT_W'(f);

      // exp beside its overflow threshold, every argument with 34 digits
      for (longint ulps = -8; ulps <= 8; ulps++) begin
        void'(push_elem(
            OP_EXP, fmt, stim.rounding(10), elem_value(fmt, EXP_EDGES_D128[0], ulps), pushed, 1'b1
        ));
        pushed++;
      end
      for (int n = 0; n < 40; n++) begin
        int span = $urandom_range(1, 30);
        logic [127:0] offset = elem_random_coef(span) % vdf_stimulus::power_of_ten(span);
        void'(push_elem(
            OP_EXP,
            fmt,
            stim.rounding(
                10
            ),
            elem_value(
                fmt, EXP_EDGES_D128[0], 0, offset, 1'($urandom_range(1))
            ),
            pushed,
            vdf_stimulus::chance(
                30)
        ));
        pushed++;
      end
      for (int n = 0; n < 20; n++) begin
        logic [127:0] coef = 128'd14100 * vdf_stimulus::power_of_ten(
            29
        ) + elem_random_coef(
            31
        ) % (128'd50 * vdf_stimulus::power_of_ten(
            29
        ));
        void'(push_elem(OP_EXP, fmt, stim.rounding(10), elem_encode(fmt, 1'b0, coef, -29), pushed));
        pushed++;
      end

      // 10^x with 34-digit fractions
      for (int n = 0; n < 60; n++) begin
        int whole = n < 20 ? 0 : n < 40 ? $urandom_range(9) : $urandom_range(6144);
        string whole_text = $sformatf("%0d", whole);
        int places = whole == 0 ? 34 : 34 - whole_text.len();
        logic [127:0] fraction = elem_random_coef(places) % vdf_stimulus::power_of_ten(places);
        logic [127:0] coef = 128'(whole) * vdf_stimulus::power_of_ten(places) + fraction;
        if (fraction == '0) coef = coef + 128'd1;
        void'(push_elem(
            OP_EXP10,
            fmt,
            stim.rounding(
                10
            ),
            elem_encode(
                fmt, 1'($urandom_range(1)), coef, -places
            ),
            pushed,
            vdf_stimulus::chance(
                30)
        ));
        pushed++;
      end
      core.drain();
      if (core.hung) break;
    end
    elem_expect_committed(pushed, "decimal128 overflow");
    core.elem_summary();
  endtask

  task test_elem_random();
    int count = size > 0 ? size : 4000;
    lively();
    core.flush_permille = 5;
    settle();
    for (int n = 0; n < count; n++) begin
      int pick = $urandom_range(99);
      if (n % 400 == 0) begin
        stim.recenter();
        core.commit_delay_max = vdf_stimulus::chance(20) ? 40 : 4;
        core.load_latency_max = vdf_stimulus::chance(20) ? 40 : 15;
      end
      if (pick < 22) begin
        logic [OPC_W-1:0] opcode = ELEM_OPS[$urandom_range(3)];
        logic [FMT_W-1:0] fmt = any_format();
        reg_t source = any_reg();
        reg_t target = vdf_stimulus::chance(30) ? source : any_reg();
        vdf_instr producer;
        core.push(load_operand(source, fmt, elem_operand(opcode, fmt)));
        producer = op(opcode, fmt, stim.rounding(20), source, source, target);
        core.push(producer);
        if (vdf_stimulus::chance(40)) elem_push_readers(producer);
        recent.push_back(target);
        if (recent.size() > 4) void'(recent.pop_front());
      end else if (pick < 27) begin
        reg_t source = recent.size() > 0 ? recent[$urandom_range(recent.size()-1)] : any_reg();
        core.push(op(
                  ELEM_OPS[$urandom_range(
                      3
                  )],
                  reg_format[source],
                  stim.rounding(
                      20
                  ),
                  source,
                  source,
                  any_reg()
                  ));
      end else if (pick < 37) begin
        reg_t a = recent.size() > 0 ? recent[$urandom_range(recent.size()-1)] : any_reg();
        reg_t target = any_reg();
        core.push(op(
                  vdf_stimulus::chance(
                      70
                  ) ? OP_MUL : OP_FMA,
                  reg_format[a],
                  stim.rounding(
                      20
                  ),
                  a,
                  any_reg(),
                  target,
                  '0,
                  any_reg()
                  ));
        recent.push_back(target);
        if (recent.size() > 4) void'(recent.pop_front());
      end else begin
        core.push(random_instr(30, 12, 3, 0, 0));
      end
      if (n % 100 == 99) core.run(40);
      if (n % 1500 == 1499) core.request_reset(1 + $urandom_range(2));
      if (core.hung) return;
    end
    core.drain();
    if (core.elem_checked > 0) core.pass();
    else core.fail("no elementary result was checked at commit");
    $display("measure: %0d instructions read an open result, %0d report checks queued",
             core.open_reads, core.queued_checks);
    if (core.open_reads > 0 && core.queued_checks > 0) core.pass();
    else core.fail("no reader of an elementary result issued before the result was seen");
    core.elem_summary();
  endtask

  // readers of a fresh elementary result right behind it, now and then with its commit held
  function void elem_push_readers(vdf_instr producer);
    reg_t result = producer.dst;
    logic [FMT_W-1:0] fmt = producer.format;
    int readers = vdf_stimulus::urange(1, 3);
    if (vdf_stimulus::chance(25)) producer.commit_delay = vdf_stimulus::urange(20, 120);
    for (int n = 0; n < readers; n++) begin
      int pick = $urandom_range(7);
      logic [RND_W-1:0] rnd = stim.rounding(20);
      logic [OPC_W-1:0] follower = ELEM_OPS[$urandom_range(3)];
      reg_t target = any_reg();
      reg_t a = vdf_stimulus::chance(20) ? result : any_reg();
      reg_t b = vdf_stimulus::chance(20) ? result : any_reg();
      reg_t c = vdf_stimulus::chance(20) ? result : any_reg();
      int position = $urandom_range(pick == 2 ? 2 : 1);
      if (position == 0) a = result;
      else if (position == 1) b = result;
      else c = result;
      case (pick)
        0: core.push(op(OP_ADD, fmt, rnd, a, b, target));
        1: core.push(op(OP_MUL, fmt, rnd, a, b, target));
        2: core.push(op(OP_FMA, fmt, rnd, a, b, target, '0, c));
        3: core.push(op(OP_DIV, fmt, rnd, a, b, target));
        4: core.push(op(OP_CMPQ, fmt, RM_TIES_EVEN, result, b, target));
        5: core.push(op(follower, fmt, rnd, result, result, target));
        6: core.push(op(OP_CVT_TO_S64, fmt, rnd, result, result, target));
        default: core.push(store(result, fmt[1] || vdf_stimulus::chance(20)));
      endcase
    end
  endfunction

  // a flush just older than the operation in every cycle of its life, and its replay
  task test_elem_flush_sweep();
    int replays = 0;
    calm();
    core.elem_collect = 1'b1;
    settle();
    for (int f = 0; f < 4; f++) begin
      logic [FMT_W-1:0] fmt = FMT_W'(f);
      int last = fmt[1] ? ELEM_LAT_D128 + 12 : ELEM_LAT_D64 + 10;
      if (f == 1 || f == 2) continue;
      for (int kind = 0; kind < 2; kind++) begin
        logic [OPC_W-1:0] opcode = kind == 0 ? OP_EXP : OP_LN;
        for (int offset = 0; offset <= last; offset++) begin
          vdf_instr target;
          data_t arg = kind == 0 ? elem_encode(
              fmt,
              1'($urandom_range(
                  1
              )),
              elem_random_coef(
                  vdf_stimulus::precision(fmt)
              ),
              1 - vdf_stimulus::precision(
                  fmt
              ) + vdf_stimulus::urange(
                  0, 2)
          ) : elem_encode(
              fmt,
              1'b0,
              elem_random_coef(
                  vdf_stimulus::precision(fmt)
              ),
              vdf_stimulus::urange(
                  -40, 40)
          );
          core.push(load_operand(5'd1, fmt, arg));
          core.drain();
          core.elem_done.delete();
          core.elem_done_data.delete();
          target = op(opcode, fmt, stim.rounding(0), 5'd1, 5'd1, 5'd3);
          core.push(target);
          core.push(store(5'd3, fmt[1]));
          core.push(op(OP_ADD, fmt, RM_TIES_EVEN, 5'd1, 5'd1, 5'd4));
          core.set_trigger(target, offset, 1'b0);
          core.drain();
          if (core.hung) return;
          if (core.elem_done.size() == 1 && core.elem_done[0] != target) replays++;
          if (core.elem_done.size() == 1) core.pass();
          else
            core.fail($sformatf(
                      "flush %0d cycles after %0s %0s: %0d results committed, expected one",
                      offset,
                      vdf_instr::op_name(
                          opcode
                      ),
                      vdf_instr::format_name(
                          fmt
                      ),
                      core.elem_done.size()
                      ));
        end
      end
    end
    core.elem_done.delete();
    core.elem_done_data.delete();
    $display("measure: %0d flushes, %0d of them caught an elementary operation that was replayed",
             core.flushes, replays);
    if (replays > 0) core.pass();
    else core.fail("no flush caught an elementary operation");
    core.elem_summary();
  endtask

  // arguments that stress the range reduction and the series, per function
  function void elem_hard_arguments(logic [OPC_W-1:0] opcode, logic [FMT_W-1:0] fmt,
                                    ref data_t args[$]);
    int p = vdf_stimulus::precision(fmt);
    int low = fmt[1] ? QMIN_D128 : QMIN_D64;
    int high = fmt[1] ? QMAX_D128 : QMAX_D64;
    logic [127:0] top = vdf_stimulus::power_of_ten(p) - 128'd1;
    logic [127:0] unit = vdf_stimulus::power_of_ten(p - 1);
    args.delete();
    if (opcode inside {OP_LN, OP_LOG10}) begin
      args.push_back(elem_encode(fmt, 1'b0, unit + 128'd1, 1 - p));
      args.push_back(elem_encode(fmt, 1'b0, top, -p));
      args.push_back(elem_encode(fmt, 1'b0, unit + vdf_stimulus::power_of_ten(p / 2), 1 - p));
      args.push_back(elem_encode(fmt, 1'b0, top, high));
      args.push_back(elem_encode(fmt, 1'b0, 128'd1, low));
      args.push_back(elem_encode(fmt, 1'b0, top, low));
      args.push_back(elem_encode(fmt, 1'b0, unit + 128'd1, 7 - p));
      args.push_back(elem_encode(fmt, 1'b0, top, 5 - p));
      args.push_back(elem_value(fmt, "2.718281828459045235360287471352662497757247094"));
      args.push_back(elem_value(fmt, "3.162277660168379331998893544432718533719555139"));
      args.push_back(elem_value(fmt, "0.316227766016837933199889354443271853371955514"));
      args.push_back(elem_encode(fmt, 1'b0, elem_random_coef(p), -p));
    end else begin
      for (int e = 0; e < 4; e++)
      args.push_back(elem_value(fmt, elem_threshold(opcode, fmt, e), -1));
      args.push_back(elem_value(fmt, elem_threshold(opcode, fmt, 0), 1));
      args.push_back(elem_encode(fmt, 1'b0, top, -p));
      args.push_back(elem_encode(fmt, 1'b1, top, -p));
      args.push_back(elem_encode(fmt, 1'b0, 128'd1, low));
      args.push_back(elem_encode(fmt, 1'b1, top, -2 * p));
      args.push_back(elem_value(fmt, "2.302585092994045684017991454684364207601101489"));
      args.push_back(elem_value(fmt, "-230.2585092994045684017991454684364207601101489"));
      args.push_back(elem_value(fmt, "0.5"));
      args.push_back(elem_encode(fmt, 1'b1, elem_random_coef(p), 2 - p));
    end
  endfunction

  task test_elem_latency();
    calm();
    core.load_latency_max = 1;
    settle();
    for (int f = 0; f < 4; f++) begin
      logic [FMT_W-1:0] fmt = FMT_W'(f);
      int unit_limit = fmt[1] ? ELEM_LAT_D128 : ELEM_LAT_D64;
      int report_limit = fmt[1] ? 107 : 54;
      foreach (ELEM_OPS[i]) begin
        data_t args[$];
        int unit_worst = -1;
        int report_worst = -1;
        int unit_best = 1 << 30;
        elem_hard_arguments(ELEM_OPS[i], fmt, args);
        foreach (args[j]) begin
          vdf_instr target;
          int unit_cycles;
          int report_cycles;
          core.push(load_operand(5'd1, fmt, args[j]));
          elem_drain();
          target = op(ELEM_OPS[i], fmt, RND_W'($urandom_range(4)), 5'd1, 5'd1, 5'd2);
          elem_in_cycle[target.tag] = -1;
          elem_out_cycle[target.tag] = -1;
          core.push(target);
          elem_drain();
          if (core.hung) return;
          if (!target.reported || elem_in_cycle[target.tag] < 0 || elem_out_cycle[target.tag] < 0) begin
            core.fail($sformatf(
                      "%0s: no report or no pass through vdf_elem to measure", target.describe()));
            continue;
          end
          unit_cycles   = int'(elem_out_cycle[target.tag] - elem_in_cycle[target.tag]);
          report_cycles = int'(target.report_cycle - target.accept_cycle);
          if (unit_cycles > unit_worst) unit_worst = unit_cycles;
          if (unit_cycles < unit_best) unit_best = unit_cycles;
          if (report_cycles > report_worst) report_worst = report_cycles;
          if (unit_cycles <= unit_limit && report_cycles <= report_limit) core.pass();
          else
            core.fail($sformatf(
                      "%0s: %0d cycles in vdf_elem (limit %0d), dispatch to report %0d (limit %0d)",
                      target.describe(),
                      unit_cycles,
                      unit_limit,
                      report_cycles,
                      report_limit
                      ));
        end
        $display(
            "measure: %0s %0s, %0d to %0d cycles in vdf_elem (limit %0d), worst dispatch to report %0d (table %0d), %0d arguments",
            vdf_instr::op_name(ELEM_OPS[i]), vdf_instr::format_name(fmt), unit_best, unit_worst,
            unit_limit, report_worst, report_limit, args.size());
      end
    end
    core.elem_summary();
  endtask

  // divide and elementary requests for a round slot in neighbouring cycles
  task test_elem_late_pair();
    int pairs = 0;
    int trials = 0;
    calm();
    settle();
    for (int f = 0; f < 4; f++) begin
      logic [FMT_W-1:0] fmt = FMT_W'(f);
      int p = vdf_stimulus::precision(fmt);
      int reach = fmt[1] ? ELEM_LAT_D128 : ELEM_LAT_D64;
      for (int gap = 0; gap <= reach; gap++) begin
        vdf_instr first;
        vdf_instr second;
        data_t arg = elem_encode(fmt, 1'($urandom_range(1)), elem_random_coef(p), 1 - p);
        vdf_instr late;
        core.push(load_operand(5'd1, fmt, arg));
        core.push(load_operand(5'd2, fmt, stim.finite(fmt)));
        core.push(load_operand(5'd3, fmt, stim.finite(fmt)));
        elem_drain();
        elem_req_cycle = -1;
        div_req_cycle = -1;

        // the divide waits for a load whose data comes gap cycles later
        first = op(OP_EXP, fmt, stim.rounding(0), 5'd1, 5'd1, 5'd4);
        second = op(OP_DIV, fmt, stim.rounding(0), 5'd2, 5'd3, 5'd5);
        late = load_operand(5'd3, fmt, stim.finite(fmt));
        late.latency = 1 + gap;
        core.push(first);
        core.push(late);
        core.push(second);
        core.push(store(5'd4, fmt[1]));
        core.push(store(5'd5, fmt[1]));
        elem_drain();
        if (core.hung) return;
        trials++;
        core.trace($sformatf(
                   "late pair gap %0d: elementary request %0d, divide request %0d",
                   gap,
                   elem_req_cycle,
                   div_req_cycle
                   ));
        if (elem_req_cycle >= 0 && div_req_cycle >= 0 && elem_req_cycle - div_req_cycle <= 1 &&
              div_req_cycle - elem_req_cycle <= 1) begin
          pairs++;
          $display("late pair: %0s, elementary request at %0d, divide request at %0d",
                   vdf_instr::format_name(fmt), elem_req_cycle, div_req_cycle);
        end
      end
    end
    $display(
        "measure: %0d of %0d trials put the divide and elementary requests in neighbouring cycles",
        pairs, trials);
    if (pairs > 0) core.pass();
    else core.fail("the divide and elementary requests never met in neighbouring cycles");
    core.elem_summary();
  endtask

  // Vectors of "opcode format image" lines run in order under roundTiesToEven, each result
  // written as "index image" in the results file.
  task test_elem_accuracy();
    string vectors;
    string results;
    int source;
    int sink;
    int index = 0;
    int written = 0;
    bit more = 1'b1;
    vdf_instr issued[$];
    int issued_index[$];
    if (!$value$plusargs("vectors=%s", vectors) || !$value$plusargs("results=%s", results)) begin
      core.fail("accuracy needs +vectors= and +results=");
      return;
    end
    source = $fopen(vectors, "r");
    sink   = $fopen(results, "w");
    if (source == 0 || sink == 0) begin
      core.fail($sformatf("cannot open %0s or %0s", vectors, results));
      return;
    end
    calm();
    core.elem_collect = 1'b1;
    settle();
    while (!core.hung && (more || core.busy())) begin
      while (more && core.upcoming.size() < 12) begin
        int opcode;
        int fmt;
        data_t image;
        vdf_instr ins;
        if ($fscanf(source, "%h %d %h\n", opcode, fmt, image) != 3) begin
          more = 1'b0;
          break;
        end
        core.push(load_operand(reg_t'(index % 16), FMT_W'(fmt), image));
        ins = op(
            OPC_W'(opcode),
            FMT_W'(fmt),
            RM_TIES_EVEN,
            reg_t'(index % 16),
            reg_t'(index % 16),
            reg_t'(16 + index % 16)
        );
        core.push(ins);
        issued.push_back(ins);
        issued_index.push_back(index);
        index++;
      end
      core.step();
      while (core.elem_done.size() > 0) begin
        vdf_instr ins = core.elem_done.pop_front();
        data_t seen = core.elem_done_data.pop_front();
        while (issued.size() > 0 && issued[0] != ins) begin
          void'(issued.pop_front());
          void'(issued_index.pop_front());
        end
        if (issued.size() == 0) continue;
        $fdisplay(sink, "%0d %032h", issued_index[0], seen);
        void'(issued.pop_front());
        void'(issued_index.pop_front());
        written++;
      end
    end
    $fclose(source);
    $fclose(sink);
    $display("measure: accuracy shard, %0d vectors, %0d results written", index, written);
    if (written == index && index > 0) core.pass();
    else core.fail($sformatf("%0d of %0d results written", written, index));
    core.elem_summary();
  endtask

  // Cases of "function argument result" lines, with the correctly rounded decimal128 result under
  // roundTiesToEven. A result must equal the model's result toward +inf or toward -inf, and one
  // that is faithful but not correctly rounded is reported without failing.
  task test_elem_midpoint();
    localparam logic [FMT_W-1:0] FORMATS[2] = '{FMT_D128_DPD, FMT_D128_BID};
    string path;
    string line;
    int source;
    vdf_instr issued[$];
    data_t arguments[$];
    data_t expected[$];
    string texts[$];
    string results[$];
    if (!$value$plusargs("cases=%s", path)) begin
      core.fail("elem_midpoint needs +cases=");
      return;
    end
    source = $fopen(path, "r");
    if (source == 0) begin
      core.fail($sformatf("cannot open %0s", path));
      return;
    end
    calm();
    core.flush_permille = 0;
    core.elem_collect   = 1'b1;
    settle();
    core.push(op(OP_SR_WRITE, FMT_D64_DPD, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0, '0));

    while ($fgets(
        line, source
    ) > 0) begin
      string func;
      string argument;
      string result;
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%s %s %s", func, argument, result) != 3 || func != "exp") begin
        core.fail($sformatf("bad case line %0s", line));
        continue;
      end
      foreach (FORMATS[f]) begin
        data_t image = elem_value(FORMATS[f], argument);
        issued.push_back(push_elem(OP_EXP, FORMATS[f], RM_TIES_EVEN, image, issued.size(), 1'b1));
        arguments.push_back(image);
        expected.push_back(elem_value(FORMATS[f], result));
        texts.push_back($sformatf("exp(%0s) %0s", argument, vdf_instr::format_name(FORMATS[f])));
        results.push_back(result);
      end
    end
    $fclose(source);
    core.drain();
    if (core.hung) return;
    if (issued.size() == 0) core.fail("no case in the cases file");
    if (core.elem_done.size() != issued.size()) begin
      core.fail($sformatf("%0d of %0d cases committed", core.elem_done.size(), issued.size()));
    end

    // neighbours from the model
    foreach (core.elem_done[i]) begin
      int index = -1;
      data_t seen = core.elem_done_data[i];
      data_t neighbour[2];
      foreach (issued[j]) if (issued[j] == core.elem_done[i]) index = j;
      if (index < 0) continue;
      foreach (neighbour[k]) begin
        bit [63:0] int_result;
        bit [63:0] new_status;
        int unsigned flags;
        int unsigned trap;
        int unsigned cause;
        int unsigned writes_reg;
        int unsigned new_status_valid;
        vdf_model_exec(32'(OP_EXP), 32'(issued[index].format), k == 0 ? 32'(RM_DOWN) : 32'(RM_UP),
                       arguments[index], '0, '0, '0, '0, neighbour[k], int_result, flags, trap,
                       cause, writes_reg, new_status_valid, new_status);
      end
      if (expected[index] != neighbour[0] && expected[index] != neighbour[1]) begin
        core.fail($sformatf(
                  "%0s: the cases file gives %032h, outside the model's %032h and %032h",
                  texts[index],
                  expected[index],
                  neighbour[0],
                  neighbour[1]
                  ));
      end else if (seen != neighbour[0] && seen != neighbour[1]) begin
        core.fail($sformatf(
                  "%0s: result %032h is not faithful, the neighbours are %032h and %032h",
                  texts[index],
                  seen,
                  neighbour[0],
                  neighbour[1]
                  ));
      end else begin
        if (seen != expected[index]) begin
          $display("top_elem_midpoint: %0s gives %032h toward %0s, not the correctly rounded %0s",
                   texts[index], seen, seen == neighbour[1] ? "+inf" : "-inf", results[index]);
        end
        core.pass();
      end
    end
    core.elem_done.delete();
    core.elem_done_data.delete();
    core.elem_summary();
  endtask

  // p digits at lead.xxx * 10^decade, with a nonzero last digit
  function data_t elem_lead(logic [FMT_W-1:0] fmt, bit sign, int lead, int decade);
    int p = vdf_stimulus::precision(fmt);
    logic [127:0] unit = vdf_stimulus::power_of_ten(p - 1);
    logic [127:0] coef = 128'(lead) * unit + random_below(unit);
    if (coef % 128'd10 == 0) coef = coef + 128'(1 + $urandom_range(8));
    return elem_encode(fmt, sign, coef, decade - (p - 1));
  endfunction

  // Arguments with the most borrowed passes: exp and 10^x with |x| >= 1 and a full fraction, and
  // logarithms with k != 0 and a first factor other than one.
  function void elem_contention_arguments(logic [OPC_W-1:0] opcode, logic [FMT_W-1:0] fmt,
                                          ref data_t args[$]);
    int high_decade = fmt[1] ? 3 : 2;
    int exp_lead = fmt[1] ? 9 : 7;
    int exp10_lead = fmt[1] ? 5 : 2;
    int decades_d64[8] = '{1, 2, -1, -3, 20, -45, 300, -300};
    int decades_d128[8] = '{1, 2, -1, -3, 40, -400, 6000, -6000};
    args.delete();
    if (opcode inside {OP_LN, OP_LOG10}) begin
      for (int j = 0; j < 8; j++) begin
        int decade = fmt[1] ? decades_d128[j] : decades_d64[j];
        int lead = 2 + $urandom_range(6);
        // m in [0.5, 5), so a leading digit of 5 or more moves k up by one
        if (decade + (lead >= 5 ? 1 : 0) == 0) lead = 3;
        args.push_back(elem_lead(fmt, 1'b0, lead, decade));
      end
      return;
    end
    args.push_back(elem_lead(fmt, 1'b0, 1 + $urandom_range(8), 0));
    args.push_back(elem_lead(fmt, 1'b1, 1 + $urandom_range(8), 0));
    args.push_back(elem_lead(fmt, 1'($urandom_range(1)), 1 + $urandom_range(8), 1));
    if (opcode == OP_EXP) begin
      args.push_back(elem_lead(fmt, 1'b0, 1 + $urandom_range(exp_lead - 1), high_decade));
      args.push_back(elem_lead(fmt, 1'b1, 1 + $urandom_range(exp_lead - 1), high_decade));
      args.push_back(elem_value(fmt, "-230.2585092994045684017991454684364207601101489"));
    end else begin
      args.push_back(elem_lead(fmt, 1'b0, 1 + $urandom_range(exp10_lead - 1), high_decade));
      args.push_back(elem_lead(fmt, 1'b1, 1 + $urandom_range(exp10_lead - 1), high_decade));
      args.push_back(elem_lead(fmt, 1'b1, 1 + $urandom_range(8), 1));
    end
    // beside overflow and the subnormal threshold, with the largest k
    args.push_back(elem_value(fmt, elem_threshold(opcode, fmt, 0), -1));
    args.push_back(elem_value(fmt, elem_threshold(opcode, fmt, 1), -1));
  endfunction

  localparam string BACKGROUND_NAME[3] = '{
      "decimal64 FMA stream",
      "decimal128 multiply stream",
      "random add and FMA mix"
  };

  // worst cycles per stream, format and function, -1 when not measured
  int     contention_unit_worst   [3] [4][4];
  int     contention_unit_best    [3] [4][4];
  int     contention_report_worst [3] [4][4];
  int     contention_request_worst[3] [4][4];
  int     contention_count        [3] [4][4];
  longint contention_mul_entries  [3];
  bit     contention_elem_busy;
  int     contention_slot;

  // one slot of a stream: an operation on registers 0 to 7 into 12 to 19, and a load into 8 to 11
  function void push_background(int background, int n);
    logic [FMT_W-1:0] fmt = background == 1 ? FMT_D128_DPD : FMT_D64_DPD;
    bit fused = background == 0 || (background == 2 && vdf_stimulus::chance(50));
    logic [OPC_W-1:0] opcode = background == 1 ? OP_MUL : fused ? OP_FMA : OP_ADD;
    core.push(op(
              opcode,
              fmt,
              RM_TIES_EVEN,
              reg_t'(n % 8),
              reg_t'((n + 3) % 8),
              reg_t'(12 + n % 8),
              '0,
              reg_t'((n + 5) % 8)
              ));
    core.push(load(reg_t'(8 + n % 4), stim.operand(FMT_D64_DPD), 1'b0));
  endfunction

  task contention_step(int background);
    tag_t tag;
    elem_step();
    tag = vif.mul_in_tag;
    if (vif.elem_in_valid) contention_elem_busy = 1'b1;
    if (contention_elem_busy && vif.mul_in_valid && core.live[tag] != null && is_mul_op(
            core.live[tag]
        ))
      contention_mul_entries[background]++;
    if (vif.elem_out_valid) contention_elem_busy = 1'b0;
  endtask

  // one elementary operation issued into a running stream, which keeps going until it reports
  task contention_case(int background, logic [OPC_W-1:0] opcode, logic [FMT_W-1:0] fmt, data_t arg,
                       int index);
    int f = int'(fmt[1:0]);
    int e = opcode == OP_EXP ? 0 : opcode == OP_LN ? 1 : opcode == OP_LOG10 ? 2 : 3;
    int unit_limit = fmt[1] ? ELEM_LAT_D128 : ELEM_LAT_D64;
    int spent = 0;
    int lead = $urandom_range(3);
    int unit_cycles;
    int report_cycles;
    int request_cycles;
    vdf_instr target;

    // the argument is loaded early enough that the operation never waits for it at the IQ head
    core.push(load_operand(reg_t'(20 + index % 8), fmt, arg));
    for (int n = 0; n < 20 + lead; n++) push_background(background, contention_slot++);
    target = op(
        opcode,
        fmt,
        RND_W'($urandom_range(
            4
        )),
        reg_t'(20 + index % 8),
        reg_t'(20 + index % 8),
        reg_t'(28 + index % 4)
    );
    core.push(target);
    elem_req_cycle = -1;
    while (!target.reported && !core.hung && spent < 2000) begin
      while (core.upcoming.size() < 8) push_background(background, contention_slot++);
      contention_step(background);
      spent++;
    end
    if (!target.reported) begin
      core.fail($sformatf(
                "%0s behind the %0s: no report after %0d cycles",
                target.describe(),
                BACKGROUND_NAME[background],
                spent
                ));
      core.hung = 1'b1;
      return;
    end
    if (!(elem_in_cycle[target.tag] > target.accept_cycle &&
          elem_out_cycle[target.tag] > elem_in_cycle[target.tag])) begin
      core.fail($sformatf("%0s: no pass through vdf_elem to measure", target.describe()));
      return;
    end
    unit_cycles = int'(elem_out_cycle[target.tag] - elem_in_cycle[target.tag]);
    report_cycles = int'(target.report_cycle - target.accept_cycle);
    request_cycles = elem_req_cycle > elem_in_cycle[target.tag] ?
        int'(elem_req_cycle - elem_in_cycle[target.tag]) : -1;
    if (contention_request_worst[background][f][e] < request_cycles)
      contention_request_worst[background][f][e] = request_cycles;
    if (contention_unit_worst[background][f][e] < unit_cycles)
      contention_unit_worst[background][f][e] = unit_cycles;
    if (contention_unit_best[background][f][e] > unit_cycles)
      contention_unit_best[background][f][e] = unit_cycles;
    if (contention_report_worst[background][f][e] < report_cycles)
      contention_report_worst[background][f][e] = report_cycles;
    contention_count[background][f][e]++;
    if (unit_cycles <= unit_limit) core.pass();
    else
      core.fail($sformatf(
                "%0s behind the %0s: %0d cycles in vdf_elem from cycle %0d (limit %0d), o_req after %0d, dispatch to report %0d",
                target.describe(),
                BACKGROUND_NAME[background],
                unit_cycles,
                elem_in_cycle[target.tag],
                unit_limit,
                request_cycles,
                report_cycles
                ));
  endtask

  task test_elem_contention();
    int pushed = 0;
    calm();
    core.elem_collect = 1'b1;
    settle();
    foreach (contention_unit_worst[b, f, e]) begin
      contention_unit_worst[b][f][e] = -1;
      contention_unit_best[b][f][e] = 1 << 30;
      contention_report_worst[b][f][e] = -1;
      contention_request_worst[b][f][e] = -1;
      contention_count[b][f][e] = 0;
    end

    for (int background = 0; background < 3; background++) begin
      logic [FMT_W-1:0] stream_fmt = background == 1 ? FMT_D128_DPD : FMT_D64_DPD;
      int latency = background == 2 ? vdf_stimulus::urange(1, 13) : 13;
      contention_slot = 0;
      core.load_latency_min = latency;
      core.load_latency_max = latency;
      contention_elem_busy = 1'b0;
      for (int r = 0; r < 8; r++)
      core.push(load_operand(reg_t'(r), stream_fmt, stim.finite(stream_fmt)));
      elem_drain();
      for (int f = 0; f < 4; f++) begin
        foreach (ELEM_OPS[i]) begin
          data_t args[$];
          elem_contention_arguments(ELEM_OPS[i], FMT_W'(f), args);
          foreach (args[j]) begin
            contention_case(background, ELEM_OPS[i], FMT_W'(f), args[j], pushed);
            pushed++;
            if (core.hung) break;
          end
          if (core.hung) break;
        end
        if (core.hung) break;
      end
      elem_drain();
      if (core.hung) break;
      $display(
          "measure: %0s, %0d multiplies entered vdf_mul while an elementary operation was in vdf_elem",
          BACKGROUND_NAME[background], contention_mul_entries[background]);
      if (contention_mul_entries[background] > 0) core.pass();
      else
        core.fail($sformatf(
                  "%0s: no multiply met an elementary operation", BACKGROUND_NAME[background]));
    end
    elem_expect_committed(pushed, "contention");

    for (int f = 0; f < 4; f++) begin
      foreach (ELEM_OPS[e]) begin
        int unit_worst = -1;
        int unit_best = 1 << 30;
        int report_worst = -1;
        int request_worst = -1;
        int count = 0;
        string streams = "";
        for (int b = 0; b < 3; b++) begin
          if (contention_unit_worst[b][f][e] > unit_worst)
            unit_worst = contention_unit_worst[b][f][e];
          if (contention_unit_best[b][f][e] < unit_best) unit_best = contention_unit_best[b][f][e];
          if (contention_report_worst[b][f][e] > report_worst)
            report_worst = contention_report_worst[b][f][e];
          if (contention_request_worst[b][f][e] > request_worst)
            request_worst = contention_request_worst[b][f][e];
          count += contention_count[b][f][e];
          streams = {
            streams, $sformatf("%0s %0d", b == 0 ? "" : ",", contention_unit_worst[b][f][e])
          };
        end
        $display(
            "measure: %0s %0s under contention, %0d to %0d cycles in vdf_elem (limit %0d) with o_req after at most %0d, worst dispatch to report %0d (%0d with empty queues), worst per stream (FMA, decimal128 multiply, mix)%0s, %0d arguments",
            vdf_instr::op_name(ELEM_OPS[e]), vdf_instr::format_name(FMT_W'(f)), unit_best,
            unit_worst, f >= 2 ? ELEM_LAT_D128 : ELEM_LAT_D64, request_worst, report_worst,
            f >= 2 ? 107 : 54, streams, count);
      end
    end
    core.elem_summary();
  endtask
