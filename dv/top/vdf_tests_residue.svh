  // inexact effective subtractions, which leave out the +1 of the ten's complement

  localparam int RESIDUE_CLASSES = 3;
  localparam int RESIDUE_DYNAMIC = 5;
  localparam int RESIDUE_DIRECTIONS = 6;
  localparam int RESIDUE_PAIR_KINDS = 9;
  localparam int RESIDUE_FMA_KINDS = 5;
  localparam int RESIDUE_FAR[3] = '{40, 100, 400};
  localparam string RESIDUE_CLASS_NAME[RESIDUE_CLASSES] = '{"add", "subtract", "FMA"};
  localparam string RESIDUE_DIRECTION_NAME[RESIDUE_DIRECTIONS] = '{
      "ties-even",
      "ties-away",
      "up",
      "down",
      "zero",
      "dynamic"
  };

  typedef enum int {
    RESIDUE_UNKNOWN,
    RESIDUE_EXACT,
    RESIDUE_INEXACT
  } residue_outcome_e;

  vdf_instr         residue_ops     [              $];
  int               residue_op_class[              $];
  residue_outcome_e residue_expect  [              $];
  int               residue_count   [RESIDUE_CLASSES] [4] [RESIDUE_DIRECTIONS];
  int               residue_inexact [RESIDUE_CLASSES] [4];
  int               residue_cases;
  bit               residue_dynamic;
  reg_t             residue_dst;

  task run_residue_test(output bit found);
    found = 1'b1;
    case (name)
      "residue_subtract": test_residue_subtract();
      default: found = 1'b0;
    endcase
  endtask

  // coefficients
  static function logic [127:0] residue_nines(int count);
    return vdf_stimulus::bcd_to_binary(vdf_stimulus::nines(count));
  endfunction

  static function logic [127:0] residue_multiple_of_nine(int count);
    logic [127:0] low = (ten(count - 1) + 128'd8) / 128'd9;
    logic [127:0] high = (ten(count) - 128'd1) / 128'd9;
    return 128'd9 * (low + random_below(high - low + 128'd1));
  endfunction

  // random digits whose last digit is nonzero, so that dropping it sets sticky
  static function logic [127:0] residue_sticky(int count);
    logic [127:0] value = random_coefficient(count);
    if (value % 128'd10 == 0) value = value + 128'(1 + $urandom_range(8));
    return value;
  endfunction

  static function int residue_wide_digits(logic [255:0] value);
    int count = 0;
    while (value != 0) begin
      value = value / 256'd10;
      count++;
    end
    return count;
  endfunction

  static function int residue_clamp(int value, int low, int high);
    return value < low ? low : value > high ? high : value;
  endfunction

  static function int residue_floor_half(int value);
    return value >= 0 ? value / 2 : -((1 - value) / 2);
  endfunction

  // one operation and the store of its result
  function void residue_push(int op_class, logic [OPC_W-1:0] opcode, logic [FMT_W-1:0] fmt,
                             int variant, reg_t a, reg_t b, reg_t c, residue_outcome_e outcome);
    int direction = residue_dynamic ? RESIDUE_DYNAMIC : (residue_cases + variant) % 5;
    logic [RND_W-1:0] rnd = residue_dynamic ? RM_DYNAMIC : RND_W'(direction);
    reg_t rd = residue_dst;
    vdf_instr ins = op(opcode, fmt, rnd, a, b, rd, '0, c);
    residue_dst = residue_dst == 5'd31 ? 5'd8 : residue_dst + 5'd1;
    core.push(ins);
    core.push(store(rd, fmt[1] || vdf_stimulus::chance(20)));
    residue_ops.push_back(ins);
    residue_op_class.push_back(op_class);
    residue_expect.push_back(outcome);
    residue_count[op_class][fmt[1:0]][direction]++;
  endfunction

  task residue_keep_up();
    while (core.upcoming.size() > 64 && !core.hung) core.step();
  endtask

  // Both operands and their negations are loaded, and the eight orders of add and subtract are
  // issued, so that either operand comes first and the result takes either sign.
  task residue_pair(logic [FMT_W-1:0] fmt, logic [127:0] ca, int ea, logic [127:0] cb, int eb,
                    residue_outcome_e outcome);
    bit sign = 1'($urandom_range(1));
    core.push(load_operand(5'd1, fmt, value_at(fmt, sign, ca, ea)));
    core.push(load_operand(5'd2, fmt, value_at(fmt, !sign, ca, ea)));
    core.push(load_operand(5'd3, fmt, value_at(fmt, sign, cb, eb)));
    core.push(load_operand(5'd4, fmt, value_at(fmt, !sign, cb, eb)));
    residue_push(0, OP_ADD, fmt, 0, 5'd1, 5'd4, 5'd0, outcome);
    residue_push(0, OP_ADD, fmt, 1, 5'd4, 5'd1, 5'd0, outcome);
    residue_push(0, OP_ADD, fmt, 2, 5'd2, 5'd3, 5'd0, outcome);
    residue_push(0, OP_ADD, fmt, 3, 5'd3, 5'd2, 5'd0, outcome);
    residue_push(1, OP_SUB, fmt, 4, 5'd1, 5'd3, 5'd0, outcome);
    residue_push(1, OP_SUB, fmt, 5, 5'd3, 5'd1, 5'd0, outcome);
    residue_push(1, OP_SUB, fmt, 6, 5'd2, 5'd4, 5'd0, outcome);
    residue_push(1, OP_SUB, fmt, 7, 5'd4, 5'd2, 5'd0, outcome);
    residue_cases++;
    residue_keep_up();
  endtask

  // The operand a has the larger exponent, and b lies distance digits below it. The kinds of b:
  // full length, one digit, top digit 1 to 4 places below the last digit of a, all nines, a
  // multiple of 9, and trailing zeros down to the last digit of a.
  task residue_pair_case(logic [FMT_W-1:0] fmt, int distance, int kind);
    int p = vdf_stimulus::precision(fmt);
    int low = low_exponent(fmt) + distance;
    int high = high_exponent(fmt);
    int place;
    int ea;
    int lowest;
    logic [127:0] ca;
    logic [127:0] cb;
    residue_outcome_e outcome = RESIDUE_UNKNOWN;

    case ((kind + distance) % 4)
      0: ca = random_coefficient(p);
      1: ca = residue_nines(p);
      2: ca = residue_multiple_of_nine(p);
      default: ca = random_coefficient(vdf_stimulus::urange(1, p - 1));
    endcase

    case (kind)
      0: cb = residue_sticky(p);
      1: cb = 128'(1 + $urandom_range(8));
      2, 3, 4, 5: begin
        int length = distance + 2 - kind;
        if (length < 1 || length > p) return;
        cb = residue_sticky(length);
      end
      6: cb = residue_nines(p);
      7: cb = residue_multiple_of_nine(p);
      default:
      cb = distance < p ? random_coefficient(p - distance) * ten(distance) :
          128'(1 + $urandom_range(8)) * ten(p - 1);
    endcase

    place = $urandom_range(9);
    case (place)
      0: ea = low + vdf_stimulus::urange(0, 3);
      1: ea = high - vdf_stimulus::urange(0, 3);
      default: ea = distance / 2 + vdf_stimulus::urange(-8, 8);
    endcase
    ea = residue_clamp(ea, low, high);

    // With a full-length a, digits of b at or above the last digit of a give an exact result, and
    // a nonzero digit two places below it always rounds.
    lowest = trailing_zeros(cb) - distance;
    if (digit_count(ca) == p && lowest >= 0) outcome = RESIDUE_EXACT;
    else if (digit_count(ca) == p && distance >= 2 && lowest <= -2) outcome = RESIDUE_INEXACT;
    residue_pair(fmt, ca, ea, cb, ea - distance, outcome);
  endtask

  // The top digit of the larger term sits distance digits above that of the smaller one, and the
  // largest distance puts the two terms at opposite ends of their exponent ranges. Kinds: full
  // length, a short smaller term, all nines, multiples of 9, and an exact sum.
  task residue_fma_case(logic [FMT_W-1:0] fmt, int distance, int kind, bit product_larger);
    int p = vdf_stimulus::precision(fmt);
    string fmt_name = format_text(fmt);
    int qmin = low_exponent(fmt);
    int qmax = high_exponent(fmt);
    int product_length;
    int addend_length;
    int product_offset;
    int addend_offset;
    int low;
    int high;
    int top;
    int ep;
    int ec;
    int ea;
    int eb;
    bit sa = 1'($urandom_range(1));
    bit sb = 1'($urandom_range(1));
    logic [127:0] ca;
    logic [127:0] cb;
    logic [127:0] cc;
    residue_outcome_e outcome = RESIDUE_UNKNOWN;

    case (kind)
      0: begin
        ca = random_coefficient(p);
        cb = random_coefficient(p);
        cc = random_coefficient(p);
      end
      1: begin
        ca = random_coefficient(product_larger ? p : vdf_stimulus::urange(1, 2));
        cb = random_coefficient(product_larger ? p : vdf_stimulus::urange(1, 2));
        cc = random_coefficient(product_larger ? vdf_stimulus::urange(1, 3) : p);
      end
      2: begin
        ca = residue_nines(p);
        cb = residue_nines(p);
        cc = residue_nines(p);
      end
      3: begin
        ca = residue_multiple_of_nine(p);
        cb = random_coefficient(p);
        cc = residue_multiple_of_nine(p);
      end
      default: begin
        // both terms have their digits at or above the smaller exponent
        int room = product_larger ? p : distance < 0 ? 0 : p - distance;
        int la = room >= 2 ? vdf_stimulus::urange(1, room / 2) : 1;
        int lb = room >= 2 ? vdf_stimulus::urange(1, room - la) : 1;
        ca = random_coefficient(la);
        cb = random_coefficient(lb);
        if (product_larger) begin
          int length = distance < 0 ? 0 : residue_wide_digits(256'(ca) * 256'(cb)) - distance;
          cc = random_coefficient(length >= 1 ? length : 1);
          if (length >= 1) outcome = RESIDUE_EXACT;
        end else begin
          cc = random_coefficient(p);
          if (room >= 2) outcome = RESIDUE_EXACT;
        end
      end
    endcase
    product_length = residue_wide_digits(256'(ca) * 256'(cb));
    addend_length  = digit_count(cc);

    if (distance < 0)
      distance = product_larger ? 2 * qmax + product_length - qmin - addend_length :
          qmax + addend_length - 2 * qmin - product_length;
    product_offset = product_larger ? 0 : distance;
    addend_offset = product_larger ? distance : 0;
    low = 2 * qmin + product_length - 1 + product_offset;
    if (qmin + addend_length - 1 + addend_offset > low)
      low = qmin + addend_length - 1 + addend_offset;
    high = 2 * qmax + product_length - 1 + product_offset;
    if (qmax + addend_length - 1 + addend_offset < high)
      high = qmax + addend_length - 1 + addend_offset;
    if (low > high) begin
      core.fail($sformatf("testbench: no FMA at distance %0d fits %0s", distance, fmt_name));
      return;
    end
    top = residue_clamp(distance / 2 + p + vdf_stimulus::urange(-8, 8), low, high);
    ep  = top - product_offset - product_length + 1;
    ec  = top - addend_offset - addend_length + 1;
    ea  = residue_floor_half(ep);
    eb  = ep - ea;

    // the product and c have opposite signs in every order
    core.push(load_operand(5'd1, fmt, value_at(fmt, sa, ca, ea)));
    core.push(load_operand(5'd2, fmt, value_at(fmt, !sa, ca, ea)));
    core.push(load_operand(5'd3, fmt, value_at(fmt, sb, cb, eb)));
    core.push(load_operand(5'd4, fmt, value_at(fmt, sa ^ sb, cc, ec)));
    core.push(load_operand(5'd5, fmt, value_at(fmt, !(sa ^ sb), cc, ec)));
    residue_push(2, OP_FMA, fmt, 0, 5'd1, 5'd3, 5'd5, outcome);
    residue_push(2, OP_FMA, fmt, 1, 5'd3, 5'd1, 5'd5, outcome);
    residue_push(2, OP_FMA, fmt, 2, 5'd2, 5'd3, 5'd4, outcome);
    residue_push(2, OP_FMA, fmt, 3, 5'd3, 5'd2, 5'd4, outcome);
    residue_cases++;
    residue_keep_up();
  endtask

  // every distance up to p+3, the far ones, and the largest the format allows
  function void residue_distances(logic [FMT_W-1:0] fmt, output int distances[$]);
    distances = {};
    for (int d = 0; d <= vdf_stimulus::precision(fmt) + 3; d++) distances.push_back(d);
    foreach (RESIDUE_FAR[i]) distances.push_back(RESIDUE_FAR[i]);
    distances.push_back(-1);
  endfunction

  task residue_sweep(logic [FMT_W-1:0] fmt);
    int qspan = high_exponent(fmt) - low_exponent(fmt);
    int distances[$];
    residue_distances(fmt, distances);
    foreach (distances[i]) begin
      int d = distances[i];
      for (int kind = 0; kind < RESIDUE_PAIR_KINDS; kind++)
      residue_pair_case(fmt, d < 0 ? qspan : d, kind);
      for (int kind = 0; kind < RESIDUE_FMA_KINDS; kind++) begin
        residue_fma_case(fmt, d, kind, 1'b1);
        residue_fma_case(fmt, d, kind, 1'b0);
      end
      if (core.hung) return;
    end
  endtask

  // the operations once more under the dynamic rounding direction of the status register
  task residue_dynamic_sweep(logic [FMT_W-1:0] fmt, logic [2:0] rmode);
    int qspan = high_exponent(fmt) - low_exponent(fmt);
    int distances[$];
    residue_distances(fmt, distances);
    core.push(op(OP_SR_WRITE, FMT_D64_DPD, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0, status_word(rmode, '0)));
    residue_dynamic = 1'b1;
    foreach (distances[i]) begin
      int d = distances[i];
      residue_pair_case(fmt, d < 0 ? qspan : d, i % RESIDUE_PAIR_KINDS);
      residue_fma_case(fmt, d, i % RESIDUE_FMA_KINDS, 1'(i % 2));
    end
    residue_dynamic = 1'b0;
    core.push(op(OP_SR_WRITE, FMT_D64_DPD, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0, status_word(3'd0, '0)));
  endtask

  // 1234567890123456 - 0.001, and its decimal128 match, in each direction and order
  task residue_known_case(logic [FMT_W-1:0] fmt);
    logic [127:0] ca = fmt[1] ? 128'd1234567890123456789012345678901234 : 128'd1234567890123456;
    for (int n = 0; n < 5; n++) residue_pair(fmt, ca, 0, 128'd1, -3, RESIDUE_INEXACT);
  endtask

  task residue_check();
    foreach (residue_ops[i]) begin
      vdf_instr ins = residue_ops[i];
      int op_class = residue_op_class[i];
      if (!ins.reported) core.fail($sformatf("no report: %0s", ins.describe()));
      else if (ins.seen_cause == CAUSE_DATAPATH)
        core.fail($sformatf("datapath check on a fault-free operation: %0s", ins.describe()));
      else core.pass();
      if (ins.flags[FLAG_INEXACT]) residue_inexact[op_class][ins.format[1:0]]++;
      if (residue_expect[i] == RESIDUE_EXACT && ins.flags[FLAG_INEXACT])
        core.fail($sformatf("testbench: the model rounds a case built exact: %0s", ins.describe()));
      if (residue_expect[i] == RESIDUE_INEXACT && !ins.flags[FLAG_INEXACT])
        core.fail($sformatf(
                  "testbench: the model gives a case built to round exactly: %0s", ins.describe()));
    end
  endtask

  // operations by direction, and both exact and inexact results in every class and format
  function void residue_summary(int op_class, logic [FMT_W-1:0] fmt);
    string counts = "";
    string what = {RESIDUE_CLASS_NAME[op_class], " ", format_text(fmt)};
    int total = 0;
    int inexact = residue_inexact[op_class][fmt[1:0]];
    for (int r = 0; r < RESIDUE_DIRECTIONS; r++) begin
      int count = residue_count[op_class][fmt[1:0]][r];
      counts = {counts, r > 0 ? ", " : "", $sformatf("%0s %0d", RESIDUE_DIRECTION_NAME[r], count)};
      total += count;
      if (count == 0) core.fail($sformatf("%0s: none in %0s", what, RESIDUE_DIRECTION_NAME[r]));
    end
    if (inexact == 0 || inexact == total)
      core.fail($sformatf("%0s: %0d of %0d results inexact, expected both", what, inexact, total));
    $display("measure: %0s, %0d operations (%0s), %0d inexact", what, total, counts, inexact);
  endfunction

  task test_residue_subtract();
    residue_dst = 5'd8;
    calm();
    core.load_latency_max = 6;
    settle();
    for (int f = 0; f < 4; f++) begin
      residue_sweep(FMT_W'(f));
      residue_known_case(FMT_W'(f));
      residue_dynamic_sweep(FMT_W'(f), 3'((2 * f + 1) % 5));
      if (core.hung) return;
    end
    core.drain();
    if (core.hung) return;
    residue_check();

    for (int c = 0; c < RESIDUE_CLASSES; c++)
      for (int f = 0; f < 4; f++) residue_summary(c, FMT_W'(f));
  endtask
