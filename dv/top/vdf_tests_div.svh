  typedef struct {
    longint cycle;
    int     kind;
    tag_t   tag;
  } div_event_t;

  localparam int DIV_ENTRY = 0;
  localparam int DIV_REQ = 1;
  localparam int DIV_EXIT = 2;

  localparam int DIV_SHAPES = 17;
  localparam int DIV_SQRT_SHAPES = 12;
  localparam int DIV_REM_SHAPES = 12;
  localparam int DIV_REM_WATCHDOG = 15000;

  localparam logic [15:0] DIV_SMALL_DIVISORS[12] = '{
      3,
      7,
      9,
      11,
      13,
      17,
      19,
      49,
      81,
      97,
      999,
      9999
  };
  localparam logic [15:0] DIV_SMALL_RADICANDS[9] = '{2, 3, 5, 6, 7, 8, 10, 99, 999};

  // divider observation points
  longint     div_entry_cycle[128];
  longint     div_exit_cycle [128];
  longint     div_rise_cycle [128];
  int         div_entries;
  tag_t       div_inside_tag;
  bit         div_req_before;
  bit         div_logging;
  div_event_t div_events     [  $];

  task run_div_test(output bit found);
    found = 1'b1;
    case (name)
      "div_random": test_div_random();
      "div_flush_finish": test_div_flush_finish();
      "div_latency": test_div_latency();
      default: found = 1'b0;
    endcase
  endtask

  function void log_div(longint at, int kind, tag_t tag);
    div_event_t entry;
    if (!div_logging) return;
    entry.cycle = at;
    entry.kind  = kind;
    entry.tag   = tag;
    div_events.push_back(entry);
  endfunction

  // sampled after the core has observed the cycle, which is then core.cycle - 1
  function void sample_div(longint at);
    logic req;
    if (!vif.rst_n) begin
      div_req_before = 1'b0;
      return;
    end
    if (vif.div_in_valid) begin
      div_inside_tag = vif.div_in_tag;
      div_entry_cycle[div_inside_tag] = at;
      div_entries++;
      log_div(at, DIV_ENTRY, div_inside_tag);
    end
    req = vif.div_req;
    if (req) begin
      log_div(at, DIV_REQ, div_inside_tag);
      if (!div_req_before) div_rise_cycle[div_inside_tag] = at;
    end
    div_req_before = req;
    if (vif.div_out_valid) begin
      div_exit_cycle[vif.div_out_tag] = at;
      log_div(at, DIV_EXIT, vif.div_out_tag);
    end
  endfunction

  task watch_div();
    forever begin
      @(negedge vif.clk);
      #1;
      sample_div(core.cycle - 1);
    end
  endtask

  // operand construction
  function coef_t coefficient_digits(logic [127:0] value);
    coef_t bcd = '0;
    for (int i = 0; i < DIGITS; i++) begin
      bcd[4*i+:4] = 4'(value % 128'd10);
      value = value / 128'd10;
    end
    return bcd;
  endfunction

  function logic [127:0] tens_power(int count);
    return vdf_stimulus::power_of_ten(count);
  endfunction

  function logic [127:0] nines_run(int count);
    return tens_power(count) - 128'd1;
  endfunction

  function logic [127:0] drawn_coefficient(int count);
    if (count <= 0) return '0;
    return vdf_stimulus::bcd_to_binary(vdf_stimulus::random_digits(count));
  endfunction

  function int format_min_exponent(logic [FMT_W-1:0] fmt);
    return fmt[1] ? QMIN_D128 : QMIN_D64;
  endfunction

  function int format_max_exponent(logic [FMT_W-1:0] fmt);
    return fmt[1] ? QMAX_D128 : QMAX_D64;
  endfunction

  function int centred_exponent(logic [FMT_W-1:0] fmt);
    return stim.random_exponent(fmt) - vdf_stimulus::bias(fmt);
  endfunction

  function int uniform_exponent(logic [FMT_W-1:0] fmt);
    return vdf_stimulus::urange(format_min_exponent(fmt), format_max_exponent(fmt));
  endfunction

  function bit coin_flip();
    return 1'($urandom_range(1));
  endfunction

  // finite image of coefficient * 10^exponent, with the exponent clamped into the format
  function data_t finite_image(logic [FMT_W-1:0] fmt, bit sign, logic [127:0] coefficient,
                               int exponent);
    if (exponent < format_min_exponent(fmt)) exponent = format_min_exponent(fmt);
    if (exponent > format_max_exponent(fmt)) exponent = format_max_exponent(fmt);
    return vdf_stimulus::encode_finite(
        fmt, sign, coefficient_digits(coefficient), exponent + vdf_stimulus::bias(fmt)
    );
  endfunction

  function int clamped_exponent(logic [FMT_W-1:0] fmt, int exponent);
    if (exponent < format_min_exponent(fmt)) return format_min_exponent(fmt);
    if (exponent > format_max_exponent(fmt)) return format_max_exponent(fmt);
    return exponent;
  endfunction

  function int value_digits(logic [127:0] value);
    int count = 0;
    while (value != 0) begin
      value = value / 128'd10;
      count++;
    end
    return count;
  endfunction

  // A non-canonical finite encoding with the given exponent. A DPD image gets a declet the
  // standard never writes, and a BID coefficient above 10^p-1 reads as zero.
  function data_t noncanonical_finite(logic [FMT_W-1:0] fmt, bit sign, int exponent);
    logic [13:0] biased = 14'(clamped_exponent(fmt, exponent) + vdf_stimulus::bias(fmt));
    data_t image = finite_image(
        fmt, sign, drawn_coefficient(vdf_stimulus::precision(fmt)), exponent
    );
    logic [127:0] big;
    case (fmt[1:0])
      2'b01: begin
        big = tens_power(DIGITS_D64) + drawn_coefficient(15);
        image[62:0] = {2'b11, biased[9:0], big[50:0]};
      end
      2'b11: begin
        big = tens_power(DIGITS) + drawn_coefficient(32);
        image[126:0] = {biased, big[112:0]};
      end
      default: image[10*$urandom_range(fmt[1]?10 : 4)+:10] = vdf_stimulus::noncanonical_declet();
    endcase
    return image;
  endfunction

  function data_t special_image(logic [FMT_W-1:0] fmt);
    case ($urandom_range(
        5
    ))
      0, 1: return stim.zero(fmt);
      2: return vdf_stimulus::encode_special(fmt, vdf_stimulus::SPECIAL_INF, coin_flip(), '0);
      3: return stim.nan(fmt, 1'b0);
      4: return stim.nan(fmt, 1'b1);
      default: return stim.finite(fmt);
    endcase
  endfunction

  function void divide_operands(logic [FMT_W-1:0] fmt, int shape, output data_t a, output data_t b);
    int p = vdf_stimulus::precision(fmt);
    int ea = centred_exponent(fmt);
    int eb = centred_exponent(fmt);
    int k;
    logic [127:0] x;
    logic [127:0] y;
    logic [127:0] q;
    case (shape)
      0: begin
        x = nines_run(p);
        y = nines_run(p);
      end
      1: begin
        x = nines_run(p);
        y = 128'd1;
      end
      2: begin
        x = 128'd1;
        y = nines_run(p);
      end
      3: begin
        x = 128'($urandom_range(1, 9));
        y = 128'(DIV_SMALL_DIVISORS[$urandom_range(11)]);
      end

      // quotients with long runs of nines and zeros
      4: begin
        k = vdf_stimulus::urange(2, p - 1);
        x = tens_power(k);
        y = tens_power(k) + 128'd1;
      end
      5: begin
        k = vdf_stimulus::urange(2, p - 1);
        x = tens_power(k) + 128'd1;
        y = tens_power(k);
      end
      6: begin
        k = vdf_stimulus::urange(1, p / 2);
        x = tens_power(2 * k) - 128'd1;
        y = tens_power(k) - 128'd1;
      end
      7: begin
        x = drawn_coefficient(vdf_stimulus::urange(1, 3));
        y = nines_run(vdf_stimulus::urange(2, p));
      end

      // exact quotient with trailing zeros
      8: begin
        int divisor_digits = vdf_stimulus::urange(1, p - 1);
        int quotient_digits = vdf_stimulus::urange(1, p - divisor_digits);
        int zeros = vdf_stimulus::urange(0, p - divisor_digits - quotient_digits);
        y = drawn_coefficient(divisor_digits);
        q = drawn_coefficient(quotient_digits) * tens_power(zeros);
        x = q * y;
      end

      // quotient exactly half way between two p-digit values
      9: begin
        q = tens_power(p - 1) + drawn_coefficient(p) % (tens_power(p - 1) * 128'd4);
        x = q * 128'd2 + 128'd1;
        y = 128'd2;
      end

      // tiny quotient, subnormal operands, overflow
      10: begin
        x  = drawn_coefficient(vdf_stimulus::urange(1, p));
        y  = drawn_coefficient(vdf_stimulus::urange(1, p));
        ea = format_min_exponent(fmt) + vdf_stimulus::urange(0, p);
        eb = vdf_stimulus::urange(-p, 2 * p);
      end
      11: begin
        x  = drawn_coefficient(vdf_stimulus::urange(1, p));
        y  = drawn_coefficient(vdf_stimulus::urange(1, p));
        ea = format_min_exponent(fmt) + vdf_stimulus::urange(0, 3);
        eb = format_min_exponent(fmt) + vdf_stimulus::urange(0, 3);
      end
      12: begin
        x = vdf_stimulus::chance(50) ? nines_run(p) : drawn_coefficient(p);
        y = drawn_coefficient(vdf_stimulus::urange(1, p));
        ea = format_max_exponent(fmt) - vdf_stimulus::urange(0, 2);
        eb = vdf_stimulus::chance(50) ? format_min_exponent(fmt) + vdf_stimulus::urange(0, p) :
            -vdf_stimulus::urange(0, 2 * p);
      end

      // unnormalized coefficients far apart
      13: begin
        x  = drawn_coefficient(vdf_stimulus::urange(1, 3));
        y  = drawn_coefficient(vdf_stimulus::urange(1, 3));
        ea = uniform_exponent(fmt);
        eb = uniform_exponent(fmt);
      end
      14: begin
        x = drawn_coefficient(p);
        y = drawn_coefficient(p);
      end
      15: begin
        a = special_image(fmt);
        b = special_image(fmt);
        return;
      end
      default: begin
        a = stim.noncanonical(fmt);
        b = stim.finite(fmt);
        if (coin_flip()) begin
          data_t swap = a;
          a = b;
          b = swap;
        end
        return;
      end
    endcase
    a = finite_image(fmt, coin_flip(), x, ea);
    b = finite_image(fmt, coin_flip(), y, eb);
  endfunction

  function data_t root_operand(logic [FMT_W-1:0] fmt, int shape);
    int p = vdf_stimulus::precision(fmt);
    int e = centred_exponent(fmt);
    int k;
    logic [127:0] x;
    logic [127:0] r;
    case (shape)
      0: x = nines_run(p);
      1: x = 128'(DIV_SMALL_RADICANDS[$urandom_range(8)]);

      // perfect squares, also with trailing zeros
      2: begin
        r = drawn_coefficient(vdf_stimulus::urange(1, p / 2));
        x = r * r;
      end
      3: begin
        int digits = vdf_stimulus::urange(1, p / 2);
        r = drawn_coefficient(vdf_stimulus::urange(1, digits)) *
            tens_power(vdf_stimulus::urange(0, p / 2 - digits));
        x = r * r;
      end
      4: begin
        x = drawn_coefficient(vdf_stimulus::urange(1, 3));
        e = format_min_exponent(fmt) + vdf_stimulus::urange(0, 3);
      end

      // roots with long runs of zeros, and of nines
      5: begin
        x = tens_power(p - 1) + 128'($urandom_range(1, 9));
        e = 1 - p + 2 * vdf_stimulus::urange(-3, 3);
      end
      6: begin
        k = vdf_stimulus::urange(1, (p - 1) / 2);
        r = tens_power(k) + 128'd1;
        x = r * r - 128'd1;
      end
      7: begin
        case ($urandom_range(
            2
        ))
          0: begin
            x = nines_run(p);
            e = format_max_exponent(fmt);
          end
          1: begin
            x = 128'd1;
            e = format_min_exponent(fmt);
          end
          default: begin
            x = 128'd1;
            e = format_min_exponent(fmt) + 1;
          end
        endcase
      end
      8: begin
        case ($urandom_range(
            4
        ))
          0: return finite_image(fmt, 1'b1, drawn_coefficient(vdf_stimulus::urange(1, p)), e);
          1: return finite_image(fmt, 1'b1, '0, e);
          2: return vdf_stimulus::encode_special(fmt, vdf_stimulus::SPECIAL_INF, coin_flip(), '0);
          3: return stim.nan(fmt, 1'b0);
          default: return stim.nan(fmt, 1'b1);
        endcase
      end
      9: x = drawn_coefficient(p);
      10: begin
        x = drawn_coefficient(vdf_stimulus::urange(1, 3));
        e = uniform_exponent(fmt);
      end
      default: return stim.noncanonical(fmt);
    endcase
    return finite_image(fmt, 1'b0, x, e);
  endfunction

  function void remainder_operands(logic [FMT_W-1:0] fmt, int shape, output data_t a,
                                   output data_t b);
    int p = vdf_stimulus::precision(fmt);
    int eb = centred_exponent(fmt);
    int ea = eb;
    logic [127:0] x;
    logic [127:0] y;
    logic [127:0] m;
    case (shape)
      // ties, so the quotient rounds to even
      0: begin
        m = drawn_coefficient(vdf_stimulus::urange(1, p - 4));
        x = 128'(2 * $urandom_range(999) + 1) * m;
        y = m * 128'd2;
      end
      1: begin
        x  = drawn_coefficient(vdf_stimulus::urange(1, p - 1)) * 128'd10 + 128'd5;
        y  = 128'd1;
        ea = eb - 1;
      end
      2: begin
        x  = nines_run(p);
        y  = drawn_coefficient(vdf_stimulus::urange(1, p));
        ea = eb + vdf_stimulus::urange(0, 3);
      end

      // just either side of half the divisor
      3: begin
        m = drawn_coefficient(vdf_stimulus::urange(2, p - 1));
        x = coin_flip() ? m + 128'd1 : m - 128'd1;
        y = m * 128'd2;
      end
      4: begin
        x  = drawn_coefficient(vdf_stimulus::urange(1, p));
        y  = drawn_coefficient(vdf_stimulus::urange(1, p));
        ea = eb + vdf_stimulus::urange(-p - 4, p - 2);
      end
      5: begin
        x  = drawn_coefficient(vdf_stimulus::urange(1, p));
        y  = drawn_coefficient(vdf_stimulus::urange(1, p));
        ea = eb - vdf_stimulus::urange(p + 3, 3 * p);
      end
      6: begin
        a = coin_flip() ? special_image(fmt) : stim.finite(fmt);
        b = special_image(fmt);
        return;
      end
      7: begin
        x  = drawn_coefficient(vdf_stimulus::urange(1, p));
        y  = drawn_coefficient(vdf_stimulus::urange(1, p));
        ea = format_min_exponent(fmt) + vdf_stimulus::urange(0, 3);
        eb = format_min_exponent(fmt) + vdf_stimulus::urange(0, 3);
      end
      8: begin
        x  = drawn_coefficient(vdf_stimulus::urange(1, p));
        y  = drawn_coefficient(vdf_stimulus::urange(1, p));
        ea = eb + vdf_stimulus::urange(-3, 3);
      end

      // a few quotient digits beyond p
      9: begin
        x  = drawn_coefficient(p);
        y  = drawn_coefficient(vdf_stimulus::urange(1, 3));
        ea = eb + vdf_stimulus::urange(p, p + 40);
      end

      // p+1 iterations for a quotient of p digits, the slowest within p digits
      11: begin
        x  = tens_power(p - 1);
        y  = nines_run(p);
        if (eb > format_max_exponent(fmt) - p) eb = format_max_exponent(fmt) - p;
        ea = eb + p;
      end

      // an integer quotient of exactly p digits
      default: begin
        x  = nines_run(p);
        y  = drawn_coefficient(vdf_stimulus::urange(1, 3));
        ea = eb + value_digits(y) - 1;
      end
    endcase
    ea = clamped_exponent(fmt, ea);
    eb = clamped_exponent(fmt, eb);

    // drop low digits of x where the integer quotient would pass p digits
    if (shape != 9 && shape != 11) begin
      int excess = value_digits(x) + ea - value_digits(y) - eb + 1 - p;
      if (excess > 0) x = x / tens_power(excess);
    end
    a = finite_image(fmt, coin_flip(), x, ea);
    b = finite_image(fmt, coin_flip(), y, eb);
    if (shape == 8) begin
      if (coin_flip()) a = noncanonical_finite(fmt, a[fmt[1]?127 : 63], ea);
      else b = noncanonical_finite(fmt, b[fmt[1]?127 : 63], eb);
    end
  endfunction

  function void divider_operands(logic [OPC_W-1:0] opcode, logic [FMT_W-1:0] fmt, int shape,
                                 output data_t a, output data_t b);
    case (opcode)
      OP_DIV:  divide_operands(fmt, shape, a, b);
      OP_SQRT: begin
        a = root_operand(fmt, shape);
        b = stim.operand(fmt);
      end
      default: remainder_operands(fmt, shape, a, b);
    endcase
  endfunction

  function int divider_shapes(logic [OPC_W-1:0] opcode);
    return opcode == OP_DIV ? DIV_SHAPES : opcode == OP_SQRT ? DIV_SQRT_SHAPES : DIV_REM_SHAPES;
  endfunction

  function string divider_name(logic [OPC_W-1:0] opcode);
    return opcode == OP_DIV ? "divide" : opcode == OP_SQRT ? "square root" : "remainder";
  endfunction

  function string format_words(logic [FMT_W-1:0] fmt);
    return $sformatf("%0s %0s", fmt[1] ? "decimal128" : "decimal64", fmt[0] ? "BID" : "DPD");
  endfunction

  // dispatch to report limit of the Latency table, with a cycle per extra decimal128 BID source
  function int divider_report_limit(logic [OPC_W-1:0] opcode, logic [FMT_W-1:0] fmt);
    int limit = fmt[1] ? 51 : 30;
    if (fmt == FMT_D128_BID && opcode != OP_SQRT) limit++;
    return limit;
  endfunction

  function int divider_unit_limit(logic [FMT_W-1:0] fmt);
    return fmt[1] ? 44 : 24;
  endfunction

  // random divider operations

  function void push_divider_op();
    int pick = $urandom_range(99);
    logic [OPC_W-1:0] opcode = pick < 45 ? OP_DIV : pick < 70 ? OP_SQRT : OP_REM;
    logic [FMT_W-1:0] fmt = any_format();
    reg_t ra = any_reg();
    reg_t rb = reg_t'(int'(ra) + 1 + int'($urandom_range(NUM_REGS - 2)));
    reg_t rd = vdf_stimulus::chance(30) ? ra : any_reg();
    data_t a;
    data_t b;
    divider_operands(opcode, fmt, $urandom_range(divider_shapes(opcode) - 1), a, b);

    // a divide or square root may take an earlier result, a remainder only built operands
    if (opcode != OP_REM && recent.size() > 0 && vdf_stimulus::chance(15)) begin
      ra = recent[$urandom_range(recent.size()-1)];
      if (ra == rb) rb = reg_t'(int'(rb) + 1);
    end else begin
      core.push(load_operand(ra, fmt, a));
    end
    if (opcode != OP_SQRT || vdf_stimulus::chance(20)) core.push(load_operand(rb, fmt, b));
    core.push(op(opcode, fmt, stim.rounding(15), ra, rb, rd));
    recent.push_back(rd);
    if (recent.size() > 4) void'(recent.pop_front());

    if (vdf_stimulus::chance(40)) core.push(store(rd, fmt[1] || vdf_stimulus::chance(20)));
    if (vdf_stimulus::chance(25)) core.push(op(OP_ADD, fmt, stim.rounding(20), rd, rb, any_reg()));
  endfunction

  function bit remainder_queued();
    foreach (core.upcoming[i])
    if (core.upcoming[i].on_op_lane() && core.upcoming[i].opcode == OP_REM) return 1'b1;
    foreach (core.pending[i])
    if (core.pending[i].on_op_lane() && core.pending[i].opcode == OP_REM) return 1'b1;
    return 1'b0;
  endfunction

  task test_div_random();
    int count = size > 0 ? size : 6000;
    int entries_before;
    fork
      watch_div();
    join_none
    lively();
    core.flush_permille = 4;
    settle();
    entries_before = div_entries;
    for (int n = 0; n < count; n++) begin
      if (n % 400 == 0) begin
        stim.recenter();
        core.commit_delay_max = vdf_stimulus::chance(20) ? 30 : 4;
        core.load_latency_max = vdf_stimulus::chance(20) ? 30 : 15;
        core.st_ready_percent = vdf_stimulus::chance(20) ? 30 : 80;
      end
      push_divider_op();
      repeat ($urandom_range(3)) core.push(random_instr(30, 10, 2, 0, 0));
      if (n % 40 == 39) core.run(30);
      // A reset drops the loads in flight, and a remainder behind them would read a reloaded
      // register with any exponent, so every queued remainder is dispatched first.
      if (n % 1000 == 999) begin
        while (!core.hung && remainder_queued()) core.step();
        core.request_reset(1 + $urandom_range(2));
      end
      if (core.hung) return;
    end
    core.drain();

    // the divider must have carried most of them, not the illegal-operation path
    if (div_entries - entries_before >= count / 2) core.pass();
    else
      core.fail($sformatf(
                "only %0d operations entered vdf_div for %0d divider operations",
                div_entries - entries_before,
                count
                ));
  endtask

  // latency

  task divider_run(logic [OPC_W-1:0] opcode, logic [FMT_W-1:0] fmt, data_t a, data_t b,
                   output int unit_cycles, output int report_cycles);
    vdf_instr target;
    longint   entry;
    longint   leave;
    core.push(load_operand(5'd1, fmt, a));
    core.push(load_operand(5'd2, fmt, b));
    core.drain();
    target = op(opcode, fmt, RND_W'($urandom_range(4)), 5'd1, 5'd2, 5'd3);
    core.push(target);
    core.push(store(5'd3, fmt[1]));
    core.drain();
    entry = div_entry_cycle[target.tag];
    leave = div_exit_cycle[target.tag];
    unit_cycles = entry >= target.accept_cycle && leave > entry ? int'(leave - entry) : -1;
    report_cycles = target.reported ? int'(target.report_cycle - target.accept_cycle) : -1;
    if (unit_cycles < 0 || report_cycles < 0)
      core.fail($sformatf(
                "%0s %0s not seen through vdf_div (unit %0d, report %0d): %0s",
                format_words(
                    fmt
                ),
                divider_name(
                    opcode
                ),
                unit_cycles,
                report_cycles,
                target.describe()
                ));
  endtask

  // the worst case over every shape of finite operands, five draws each
  task measure_divider(logic [OPC_W-1:0] opcode, logic [FMT_W-1:0] fmt);
    int unit_limit = divider_unit_limit(fmt);
    int report_limit = divider_report_limit(opcode, fmt);
    int unit_worst = -1;
    int report_worst = -1;
    int count = 0;
    string worst_text = "";
    for (int shape = 0; shape < divider_shapes(opcode); shape++) begin
      if (opcode == OP_DIV && shape >= 15) continue;
      if (opcode == OP_SQRT && shape inside {8, 11}) continue;
      if (opcode == OP_REM && shape inside {6, 8, 9}) continue;
      for (int draw = 0; draw < 5; draw++) begin
        data_t a;
        data_t b;
        int unit_cycles;
        int report_cycles;
        divider_operands(opcode, fmt, shape, a, b);
        divider_run(opcode, fmt, a, b, unit_cycles, report_cycles);
        if (core.hung) return;
        count++;
        if (unit_cycles > unit_worst) begin
          unit_worst = unit_cycles;
          worst_text = $sformatf("shape %0d, a %032h b %032h", shape, a, b);
        end
        if (report_cycles > report_worst) report_worst = report_cycles;
      end
    end
    $display(
        "measure: %0s %0s, worst %0d cycles in vdf_div (limit %0d), worst dispatch to report %0d cycles (table at most %0d), over %0d operands",
        format_words(fmt), divider_name(opcode), unit_worst, unit_limit, report_worst,
        report_limit, count);
    if (unit_worst >= 0 && unit_worst <= unit_limit) core.pass();
    else
      core.fail($sformatf(
                "%0s %0s: %0d cycles in vdf_div, limit %0d (%0s)",
                format_words(
                    fmt
                ),
                divider_name(
                    opcode
                ),
                unit_worst,
                unit_limit,
                worst_text
                ));
    if (report_worst >= 0 && report_worst <= report_limit) core.pass();
    else
      core.fail($sformatf(
                "%0s %0s: dispatch to report %0d cycles, the interface manual gives at most %0d",
                format_words(
                    fmt
                ),
                divider_name(
                    opcode
                ),
                report_worst,
                report_limit
                ));
  endtask

  function void largest_remainder_operands(logic [FMT_W-1:0] fmt, output data_t a, output data_t b);
    a = finite_image(fmt, 1'b0, nines_run(vdf_stimulus::precision(fmt)), format_max_exponent(fmt));
    b = finite_image(fmt, 1'b0, 128'd1, format_min_exponent(fmt));
  endfunction

  // A p-digit dividend and a divisor of 1 to p digits, placed at a random height in the exponent
  // range so that the integer quotient has the given number of digits.
  function void long_remainder_operands(logic [FMT_W-1:0] fmt, int digits, output data_t a,
                                        output data_t b);
    int p = vdf_stimulus::precision(fmt);
    int divisor_digits = vdf_stimulus::urange(1, p);
    int low = format_min_exponent(fmt) + divisor_digits - 1;
    int high = format_max_exponent(fmt) + divisor_digits - 1;
    int divisor_lead;
    if (low < format_min_exponent(fmt) + p - digits) low = format_min_exponent(fmt) + p - digits;
    if (high > format_max_exponent(fmt) + p - digits) high = format_max_exponent(fmt) + p - digits;
    divisor_lead = vdf_stimulus::urange(low, high);
    a = finite_image(fmt, coin_flip(), drawn_coefficient(p), divisor_lead + digits - p);
    b = finite_image(fmt, coin_flip(), drawn_coefficient(divisor_digits),
                     divisor_lead - divisor_digits + 1);
  endfunction

  // Exponent of the leading digit of a finite nonzero operand. The model widens the image to
  // decimal128 BID and keeps its exponent, so one field layout serves all four encodings.
  function bit leading_exponent(logic [FMT_W-1:0] fmt, data_t image, output int exponent);
    bit [127:0] wide;
    bit [63:0] int_result;
    bit [63:0] new_status;
    int unsigned flags;
    int unsigned trap;
    int unsigned cause;
    int unsigned writes_reg;
    int unsigned new_status_valid;
    logic [127:0] coefficient;
    vdf_model_exec(32'(OP_CVT_D128BID), 32'(fmt), 32'(RM_TIES_EVEN), image, '0, '0, '0, SR_RESET,
                   wide, int_result, flags, trap, cause, writes_reg, new_status_valid, new_status);
    coefficient = {15'd0, wide[112:0]};
    exponent = 0;
    if (wide[126:125] == 2'b11 || coefficient == 0) return 1'b0;
    exponent = int'(wide[126:113]) - BIAS_D128 + value_digits(coefficient) - 1;
    return 1'b1;
  endfunction

  // n = Ex - Ey + 1 of the microarchitecture manual, or 0 when an operand is not finite nonzero
  function int quotient_digits(logic [FMT_W-1:0] fmt, data_t a, data_t b);
    int dividend_lead;
    int divisor_lead;
    if (!leading_exponent(fmt, a, dividend_lead) || !leading_exponent(fmt, b, divisor_lead))
      return 0;
    return dividend_lead - divisor_lead + 1;
  endfunction

  // the Latency section grants one cycle per integer-quotient digit beyond p
  function int remainder_extra_cycles(logic [FMT_W-1:0] fmt, int digits);
    int p = vdf_stimulus::precision(fmt);
    return digits > p ? digits - p : 0;
  endfunction

  // A remainder whose integer quotient may pass p digits, held to the divide figures of the
  // Latency table plus the extra cycles. Its quotient can take up to 12,321 iterations, so the
  // watchdog is raised for it.
  task measure_long_remainder(logic [FMT_W-1:0] fmt, data_t a, data_t b, string label);
    vdf_instr target;
    int saved_watchdog = core.watchdog_limit;
    int spent = 0;
    int digits = quotient_digits(fmt, a, b);
    int extra = remainder_extra_cycles(fmt, digits);
    int unit_limit = divider_unit_limit(fmt) + extra;
    int report_limit = divider_report_limit(OP_REM, fmt) + extra;
    int unit_cycles = -1;
    int report_cycles = -1;
    string operands = $sformatf("a %032h b %032h", a, b);

    if (digits < 1) begin
      core.fail($sformatf(
                "%0s remainder (%0s): no quotient length from the operands, %0s",
                format_words(fmt), label, operands));
      return;
    end
    core.push(load_operand(5'd1, fmt, a));
    core.push(load_operand(5'd2, fmt, b));
    core.drain();
    core.watchdog_limit = DIV_REM_WATCHDOG + 100;
    target = op(OP_REM, fmt, RM_TIES_EVEN, 5'd1, 5'd2, 5'd3);
    core.push(target);
    core.push(store(5'd3, fmt[1]));
    while (!target.reported && spent < DIV_REM_WATCHDOG && !core.hung) begin
      core.step();
      if (target.accepted) spent++;
    end

    if (!target.reported) begin
      core.fail($sformatf(
                "%0s remainder (%0s), %0d quotient digits, did not complete within %0d cycles, %0s",
                format_words(fmt), label, digits, DIV_REM_WATCHDOG, operands));
      // recover the unit for the rest of the test
      core.request_reset(2);
      core.run(4);
    end else begin
      longint entry = div_entry_cycle[target.tag];
      longint leave = div_exit_cycle[target.tag];
      if (entry >= target.accept_cycle && leave > entry) unit_cycles = int'(leave - entry);
      report_cycles = int'(target.report_cycle - target.accept_cycle);
      $display(
          "measure: %0s remainder, %0s, %0d quotient digits, %0d cycles in vdf_div (limit %0d), dispatch to report %0d cycles (limit %0d)",
          format_words(fmt), label, digits, unit_cycles, unit_limit, report_cycles, report_limit);
      if (unit_cycles >= 0 && unit_cycles <= unit_limit) core.pass();
      else
        core.fail($sformatf(
                  "%0s remainder (%0s), %0d quotient digits: %0d cycles in vdf_div, limit %0d, %0s",
                  format_words(fmt), label, digits, unit_cycles, unit_limit, operands));
      if (report_cycles <= report_limit) core.pass();
      else
        core.fail($sformatf(
                  "%0s remainder (%0s), %0d quotient digits: dispatch to report %0d cycles, limit %0d, %0s",
                  format_words(fmt), label, digits, report_cycles, report_limit, operands));
    end
    core.drain();
    core.watchdog_limit = saved_watchdog;
  endtask

  task measure_long_remainders(logic [FMT_W-1:0] fmt);
    int lengths[$];
    data_t a;
    data_t b;
    if (fmt[1]) lengths = '{20, 35, 100, 1000, 4000};
    else lengths = '{17, 20, 100, 500};
    foreach (lengths[i]) begin
      long_remainder_operands(fmt, lengths[i], a, b);
      measure_long_remainder(fmt, a, b, "intermediate exponent difference");
      if (core.hung) return;
    end
  endtask

  // Flush a long remainder part way through and take the replayed remainder out of the program,
  // so the next divide meets the divider straight after the flush.
  task flush_long_remainder(logic [FMT_W-1:0] fmt, int midway, bit divide_waits);
    data_t a;
    data_t b;
    data_t c;
    data_t d;
    vdf_instr target;
    vdf_instr divide;
    vdf_instr kept[$];
    longint flush_at = -1;
    longint entry;
    longint divide_entry = -1;
    int saved_watchdog = core.watchdog_limit;
    int unit_cycles;
    int report_cycles;
    bit stale = 1'b0;

    largest_remainder_operands(fmt, a, b);
    divide_operands(fmt, 2, c, d);
    core.push(load_operand(5'd1, fmt, a));
    core.push(load_operand(5'd2, fmt, b));
    core.push(load_operand(5'd4, fmt, c));
    core.push(load_operand(5'd5, fmt, d));
    core.drain();
    core.watchdog_limit = DIV_REM_WATCHDOG + 100;
    div_events.delete();
    div_logging = 1'b1;

    target = op(OP_REM, fmt, RM_TIES_EVEN, 5'd1, 5'd2, 5'd3);
    divide = op(OP_DIV, fmt, RND_W'($urandom_range(4)), 5'd4, 5'd5, 5'd6);
    core.push(target);
    if (divide_waits) core.push(divide);
    while (!core.hung && !(target.accepted && div_entry_cycle[target.tag] >= target.accept_cycle))
      core.step();
    entry = div_entry_cycle[target.tag];
    while (!core.hung && core.cycle < entry + longint'(midway)) core.step();
    if (target.reported) begin
      core.fail(
          $sformatf(
          "%0s long remainder reported before the flush at %0d cycles", format_words(fmt), midway));
    end else begin
      core.request_flush(target.tag - 7'd1);
      core.step();
      if (core.plan_flush && core.plan_flush_tag == target.tag - 7'd1) flush_at = core.cycle - 1;
      foreach (core.upcoming[i])
      if (!(core.upcoming[i].on_op_lane() && core.upcoming[i].opcode == OP_REM))
        kept.push_back(core.upcoming[i]);
      core.upcoming = kept;
    end
    if (divide_waits) begin
      foreach (core.upcoming[i])
      if (core.upcoming[i].on_op_lane() && core.upcoming[i].opcode == OP_DIV)
        divide = core.upcoming[i];
    end else begin
      core.push(divide);
    end
    core.push(store(5'd6, fmt[1]));
    core.drain();
    div_logging = 1'b0;
    core.watchdog_limit = saved_watchdog;

    foreach (div_events[i]) begin
      div_event_t event_now = div_events[i];
      if (event_now.kind == DIV_ENTRY && event_now.cycle > flush_at && divide_entry < 0)
        divide_entry = event_now.cycle;
      if (flush_at >= 0 && event_now.cycle > flush_at && divide_entry < 0 &&
          event_now.kind inside {DIV_REQ, DIV_EXIT})
        stale = 1'b1;
    end
    unit_cycles = divide_entry >= 0 && div_exit_cycle[divide.tag] > divide_entry ?
        int'(div_exit_cycle[divide.tag] - divide_entry) : -1;
    report_cycles = divide.reported ? int'(divide.report_cycle - divide.accept_cycle) : -1;
    $display(
        "measure: %0s divide after flushing a long remainder at %0d cycles (%0s), %0d cycles in vdf_div, dispatch to report %0d cycles",
        format_words(fmt), midway,
        divide_waits ? "divide queued behind it" : "divide dispatched after", unit_cycles,
        report_cycles);
    if (flush_at >= 0 && !target.committed && !stale && divide.committed && unit_cycles >= 0 &&
        unit_cycles <= divider_unit_limit(
            fmt
        ) && report_cycles >= 0 && report_cycles <= divider_report_limit(
            OP_DIV, fmt
        ))
      core.pass();
    else
      core.fail($sformatf(
                "%0s divide after a flushed long remainder: flush at %0d, remainder committed %0d, stale request or result %0d, divide committed %0d, unit %0d cycles, report %0d cycles",
                format_words(
                    fmt
                ),
                flush_at,
                target.committed,
                stale,
                divide.committed,
                unit_cycles,
                report_cycles
                ));
  endtask

  task test_div_latency();
    data_t a;
    data_t b;
    fork
      watch_div();
    join_none
    calm();
    core.load_latency_max = 1;
    settle();
    for (int f = 0; f < 4; f++) begin
      logic [FMT_W-1:0] fmt = FMT_W'(f);
      stim.recenter();
      measure_divider(OP_DIV, fmt);
      measure_divider(OP_SQRT, fmt);
      measure_divider(OP_REM, fmt);
      if (core.hung) return;
    end
    for (int f = 0; f < 4; f++) measure_long_remainders(FMT_W'(f));
    largest_remainder_operands(FMT_D64_DPD, a, b);
    measure_long_remainder(FMT_D64_DPD, a, b, "largest exponent difference");
    largest_remainder_operands(FMT_D128_BID, a, b);
    measure_long_remainder(FMT_D128_BID, a, b, "largest exponent difference");
    flush_long_remainder(FMT_D64_BID, 300, 1'b0);
    flush_long_remainder(FMT_D64_DPD, 500, 1'b1);
    flush_long_remainder(FMT_D128_DPD, 2000, 1'b0);
    flush_long_remainder(FMT_D128_BID, 700, 1'b1);
  endtask

  // flush on the cycle the divider finishes

  typedef struct {
    vdf_instr target;
    vdf_instr follower;
    vdf_instr replay;
    longint   flush_at;
  } div_finish_t;

  // The operation, two followers and a store of its result. An add burst pushed at burst_offset
  // competes for the round slots, so that the request waits.
  task div_finish_run(logic [OPC_W-1:0] opcode, logic [FMT_W-1:0] fmt, logic [RND_W-1:0] rnd,
                      data_t a, data_t b, int flush_offset, int tag_shift, int burst_offset,
                      output div_finish_t run);
    run.replay   = null;
    run.flush_at = -1;
    core.push(load_operand(5'd1, fmt, a));
    core.push(load_operand(5'd2, fmt, b));
    core.drain();
    div_events.delete();
    div_logging  = 1'b1;
    run.target   = op(opcode, fmt, rnd, 5'd1, 5'd2, 5'd3);
    run.follower = op(OP_ADD, fmt, rnd, 5'd2, 5'd1, 5'd4);
    core.push(run.target);
    core.push(run.follower);
    core.push(op(OP_COPY, fmt, RM_TIES_EVEN, 5'd2, 5'd2, 5'd5));
    core.push(store(5'd3, fmt[1]));
    while (!run.target.accepted && !core.hung) core.step();

    // step k drives the cycle k after dispatch
    for (int k = 1; k <= flush_offset || k <= burst_offset; k++) begin
      if (k == burst_offset)
        for (int n = 0; n < 12; n++)
        core.push(op(OP_ADD, fmt, RM_TIES_EVEN, 5'd6, 5'd7, reg_t'(8 + n % 8)));
      if (k == flush_offset) core.request_flush(tag_t'(int'(run.target.tag) + tag_shift));
      core.step();
      if (k == flush_offset && core.plan_flush &&
          core.plan_flush_tag == tag_t'(int'(run.target.tag) + tag_shift)) begin
        run.flush_at = core.cycle - 1;
        foreach (core.upcoming[i]) begin
          vdf_instr again = core.upcoming[i];
          if (run.replay == null && again.on_op_lane() && again.opcode == opcode && again.dst == 5'd3)
            run.replay = again;
        end
      end
      if (core.hung) break;
    end
    core.drain();
    div_logging = 1'b0;
  endtask

  function longint div_event_cycle(int kind, tag_t tag, longint from_cycle);
    foreach (div_events[i])
    if (div_events[i].kind == kind && div_events[i].tag == tag && div_events[i].cycle > from_cycle)
      return div_events[i].cycle;
    return -1;
  endfunction

  function int div_event_count(int kind, tag_t tag, longint from_cycle, longint to_cycle);
    int count = 0;
    foreach (div_events[i])
    if (div_events[i].kind == kind && div_events[i].tag == tag && div_events[i].cycle > from_cycle &&
        (to_cycle < 0 || div_events[i].cycle < to_cycle))
      count++;
    return count;
  endfunction

  // outcome of one flushed run: removed and executed again, or kept with one completion
  function bit div_finish_outcome(div_finish_t run, int tag_shift, output string why);
    tag_t tag = run.target.tag;
    if (run.flush_at < 0) begin
      why = "the flush could not be placed";
      return 1'b0;
    end
    if (tag_shift < 0) begin
      longint again = div_event_cycle(DIV_ENTRY, tag, run.flush_at);
      if (run.target.committed) why = "the removed operation was committed";
      else if (run.replay == null || !run.replay.committed) why = "the operation did not run again";
      else if (div_event_count(DIV_REQ, tag, run.flush_at, again) > 0)
        why = "u_div.o_req stayed up after the flush";
      else if (div_event_count(DIV_EXIT, tag, run.flush_at, again) > 0)
        why = "the removed result left vdf_div after the flush";
      else if (again < 0 || div_event_count(DIV_EXIT, tag, again, -1) != 1)
        why = "the operation run again did not leave vdf_div exactly once";
      else return 1'b1;
      return 1'b0;
    end
    if (!run.target.reported || !run.target.committed) why = "the kept operation did not complete";
    else if (div_event_count(DIV_EXIT, tag, run.target.accept_cycle, -1) != 1)
      why = "the kept result did not leave vdf_div exactly once";
    else if (run.follower.committed != (tag_shift > 0))
      why = "the first follower was not kept or removed as its tag says";
    else return 1'b1;
    return 1'b0;
  endfunction

  task div_finish_group(logic [OPC_W-1:0] opcode, logic [FMT_W-1:0] fmt, int shape, bit busy,
                        inout int dropped, inout int kept, inout int waited);
    data_t a;
    data_t b;
    logic [RND_W-1:0] rnd = RND_W'($urandom_range(4));
    div_finish_t baseline;
    int rise;
    int leave;
    int commit;
    int burst = -1;
    divider_operands(opcode, fmt, shape, a, b);

    // reference runs without a flush, quiet and then with the add burst
    div_finish_run(opcode, fmt, rnd, a, b, -1, 0, -1, baseline);
    rise = int'(div_rise_cycle[baseline.target.tag] - baseline.target.accept_cycle);
    if (busy) begin
      burst = rise > 10 ? rise - 9 : 1;
      div_finish_run(opcode, fmt, rnd, a, b, -1, 0, burst, baseline);
      rise = int'(div_rise_cycle[baseline.target.tag] - baseline.target.accept_cycle);
    end
    leave  = int'(div_exit_cycle[baseline.target.tag] - baseline.target.accept_cycle);
    commit = int'(baseline.target.commit_cycle - baseline.target.accept_cycle);
    if (!baseline.target.committed || rise <= 0 || leave <= rise || commit <= leave) begin
      core.fail($sformatf(
                "%0s %0s reference run: request at %0d, exit at %0d, commit at %0d cycles after dispatch",
                format_words(
                    fmt
                ),
                divider_name(
                    opcode
                ),
                rise,
                leave,
                commit
                ));
      return;
    end
    if (leave - rise > 1) waited++;

    for (
        int offset = rise > 3 ? rise - 3 : 1; offset <= leave + 3 && offset < commit; offset++
    ) begin
      for (int shift = -1; shift <= 1; shift++) begin
        div_finish_t run;
        string why;
        div_finish_run(opcode, fmt, rnd, a, b, offset, shift, burst, run);
        if (core.hung) return;
        if (div_finish_outcome(run, shift, why)) begin
          core.pass();
          if (shift < 0) dropped++;
          else kept++;
        end else begin
          core.fail($sformatf(
                    "%0s %0s, flush tag %0s the operation at %0d cycles (request at %0d, exit at %0d%0s): %0s, %0s",
                    format_words(
                        fmt
                    ),
                    divider_name(
                        opcode
                    ),
                    shift < 0 ? "just older than" : shift == 0 ? "equal to" : "just younger than",
                    offset,
                    rise,
                    leave,
                    busy ? ", add burst" : "",
                    why,
                    run.target.describe()
                    ));
        end
      end
    end
  endtask

  task test_div_flush_finish();
    int dropped = 0;
    int kept = 0;
    int waited = 0;
    fork
      watch_div();
    join_none
    calm();
    core.load_latency_max = 2;
    settle();
    for (int f = 0; f < 4; f++) begin
      logic [FMT_W-1:0] fmt = FMT_W'(f);
      div_finish_group(OP_DIV, fmt, 2, 1'b0, dropped, kept, waited);
      div_finish_group(OP_DIV, fmt, 9, 1'b1, dropped, kept, waited);
      div_finish_group(OP_SQRT, fmt, 0, 1'b0, dropped, kept, waited);
      div_finish_group(OP_SQRT, fmt, 6, 1'b1, dropped, kept, waited);
      div_finish_group(OP_REM, fmt, 0, 1'b0, dropped, kept, waited);
      div_finish_group(OP_REM, fmt, 2, 1'b1, dropped, kept, waited);
      if (core.hung) return;
    end
    $display(
        "div_flush_finish: %0d flushes that removed the operation, %0d that kept it, %0d of 24 groups with a waiting request",
        dropped, kept, waited);
    if (dropped > 0 && kept > 0) core.pass();
    else core.fail("no flush case was run");
  endtask
