  task run_bin_test(output bit found);
    found = 1'b1;
    case (name)
      "bin_directed": test_bin_directed();
      "bin_exponents": test_bin_exponents();
      "bin_subnormal": test_bin_subnormal();
      "bin_encoder": test_bin_encoder();
      "bin_length": test_bin_length();
      "bin_random": test_bin_random();
      "bin_latency": test_bin_latency();
      "bin_fma_mix": test_bin_fma_mix();
      "bin_accuracy": test_bin_accuracy();
      default: found = 1'b0;
    endcase
  endtask

  // figures of the Latency table
  localparam int BIN_UNIT_CYCLES = 15;
  localparam int BIN_FROM_REPORT = 21;
  localparam int BIN_TO_REPORT = 23;
  localparam int BIN_ISSUE_SPACING = 3;

  // a decimal64 result rounds in 2 cycles, and a binary64 result takes the 2 more that separate
  // the two dispatch to report figures
  localparam int BIN_ROUND_D64 = 2;
  localparam int BIN_ROUND_B64 = BIN_ROUND_D64 + BIN_TO_REPORT - BIN_FROM_REPORT;

  localparam int_t B64_MAX = 64'h7fef_ffff_ffff_ffff;
  localparam int_t B64_MIN_NORMAL = 64'h0010_0000_0000_0000;
  localparam int_t B64_INF = 64'h7ff0_0000_0000_0000;

  // 2^-1074 times 10^363, truncated
  localparam logic [255:0] B64_TINY_SCALED = 256'd4940656458412465441765687928682213723650;
  localparam int B64_TINY_SCALE = 363;

  localparam string BIN_WORST_FILE = "dv/tests/cases/bin_worst.txt";

  // observations
  longint bin_entry_cycle[128];
  longint bin_exit_cycle [128];
  longint bin_mul_entry  [128];
  longint bin_mul_exit   [128];
  longint bin_cvt_exit   [128];
  data_t  bin_store_data [128];
  longint bin_store_cycle[128];
  int     bin_entries;
  int     bin_unit_wrong;
  int     bin_unit_seen;
  reg_t   bin_next_reg;

  typedef struct {
    string    what;
    vdf_instr ins;
    vdf_instr stored;
    vdf_instr read;
    int_t     want;
    flags_t   want_flags;
  } bin_example_t;

  bin_example_t bin_examples[$];

  function void sample_bin(longint at);
    if (!vif.rst_n) return;
    if (vif.bin_in_valid) begin
      bin_entry_cycle[vif.bin_in_tag] = at;
      bin_entries++;
    end

    // once issued, a conversion never waits
    if (vif.bin_out_valid) begin
      longint entry = bin_entry_cycle[vif.bin_out_tag];
      bin_exit_cycle[vif.bin_out_tag] = at;
      bin_unit_seen++;
      if (at - entry != longint'(BIN_UNIT_CYCLES)) begin
        bin_unit_wrong++;
        core.fail($sformatf("tag %0d left vdf_bin %0d cycles after its entry, expected %0d",
                            vif.bin_out_tag, at - entry, BIN_UNIT_CYCLES));
      end
    end

    if (vif.mul_in_valid) bin_mul_entry[vif.mul_in_tag] = at;
    if (vif.mul_out_valid) bin_mul_exit[vif.mul_out_tag] = at;
    if (vif.cvt_out_valid) bin_cvt_exit[vif.cvt_out_tag] = at;
    if (vif.st_valid && vif.st_ready) begin
      bin_store_data[vif.st_tag]  = vif.st_data;
      bin_store_cycle[vif.st_tag] = at;
    end
  endfunction

  task watch_bin();
    forever begin
      @(negedge vif.clk);
      #1;
      sample_bin(core.cycle - 1);
    end
  endtask

  task bin_start();
    foreach (bin_entry_cycle[t]) bin_entry_cycle[t] = -1;
    fork
      watch_bin();
    join_none
  endtask

  function void bin_unit_summary();
    $display("measure: %0d exits from vdf_bin, %0d not %0d cycles after their entry", bin_unit_seen,
             bin_unit_wrong, BIN_UNIT_CYCLES);
    if (bin_unit_seen > 0) core.pass();
    else core.fail("no operation left vdf_bin");
  endfunction

  // builders
  function reg_t bin_reg();
    bin_next_reg = bin_next_reg == 5'd15 ? 5'd1 : bin_next_reg + 5'd1;
    return bin_next_reg;
  endfunction

  function vdf_instr bin_from(int_t image, logic [FMT_W-1:0] fmt, logic [RND_W-1:0] rnd);
    return op(OP_CVT_FROM_B64, fmt, rnd, any_reg(), any_reg(), reg_t'(16 + $urandom_range(15)), image,
              any_reg());
  endfunction

  function vdf_instr bin_to(reg_t source, logic [FMT_W-1:0] fmt, logic [RND_W-1:0] rnd);
    return op(OP_CVT_TO_B64, fmt, rnd, source, any_reg(), any_reg(), {$urandom, $urandom}, any_reg());
  endfunction

  function data_t bin_decimal(logic [FMT_W-1:0] fmt, bit sign, logic [127:0] coefficient, int exponent);
    return finite_image(fmt, sign, coefficient, exponent);
  endfunction

  function int_t bin_low(data_t image);
    return image[63:0];
  endfunction

  function bit bin_fits(int exponent);
    return exponent >= QMIN_D64 && exponent <= QMAX_D64;
  endfunction

  function void bin_from_every(int_t image);
    for (int f = 0; f < 2; f++)
    for (int r = 0; r < 5; r++) core.push(bin_from(image, FMT_W'(f), RND_W'(r)));
  endfunction

  // one source image of the given encoding in every direction
  function void bin_to_image(logic [FMT_W-1:0] fmt, data_t image);
    reg_t source = bin_reg();
    core.push(load_operand(source, fmt, image));
    for (int r = 0; r < 5; r++) core.push(bin_to(source, fmt, RND_W'(r)));
  endfunction

  function void bin_to_every(bit sign, logic [127:0] coefficient, int exponent);
    if (!bin_fits(exponent) || coefficient >= tens_power(DIGITS_D64)) begin
      core.fail($sformatf("testbench: %0d E %0d is not a decimal64 value", coefficient, exponent));
      return;
    end
    for (int f = 0; f < 2; f++) bin_to_image(FMT_W'(f), bin_decimal(FMT_W'(f), sign, coefficient, exponent));
  endfunction

  // the same value with the coefficient padded by zeros, when it fits
  function void bin_to_padded(bit sign, logic [127:0] coefficient, int exponent);
    bin_to_every(sign, coefficient, exponent);
    if (value_digits(coefficient) < DIGITS_D64 && bin_fits(exponent - 1))
      bin_to_every(sign, coefficient * 128'd10, exponent - 1);
  endfunction

  // binary64 of m * 2^e for a 53-bit m, with e the exponent of the least significant bit
  function int_t bin_scaled(bit sign, logic [52:0] significand, int exponent);
    while (significand != '0 && !significand[52] && exponent > -1074) begin
      significand = significand << 1;
      exponent--;
    end
    if (!significand[52]) return stim.binary64_image(sign, 0, significand[51:0]);
    return stim.binary64_image(sign, exponent + 1075, significand[51:0]);
  endfunction

  // the integer as a binary64, exact below 2^53
  function int_t bin_integer(bit sign, longint value);
    int_t image = $realtobits(real'(value));
    image[63] = sign;
    return image;
  endfunction

  // manual examples, checked on the ports against the figures of the interface manual
  function void bin_example(string what, vdf_instr ins, int_t want, flags_t want_flags);
    bin_example_t example;
    example.what = what;
    example.ins = ins;
    example.want = want;
    example.want_flags = want_flags;
    example.stored = null;
    core.push(op(OP_SR_WRITE, FMT_D64_DPD, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0, '0));
    core.push(ins);
    if (ins.opcode == OP_CVT_FROM_B64) begin
      example.stored = store(ins.dst, 1'b0);
      core.push(example.stored);
    end
    example.read = op(OP_SR_READ, FMT_D64_DPD, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0);
    core.push(example.read);
    bin_examples.push_back(example);
  endfunction

  function void bin_example_to(string what, logic [FMT_W-1:0] fmt, data_t image, int_t want,
                               flags_t want_flags);
    reg_t source = bin_reg();
    core.push(load_operand(source, fmt, image));
    bin_example(what, bin_to(source, fmt, RM_TIES_EVEN), want, want_flags);
  endfunction

  function void bin_check_examples();
    foreach (bin_examples[i]) begin
      bin_example_t example = bin_examples[i];
      int_t seen;
      int_t status;
      if (!example.ins.reported || !example.read.reported) begin
        core.fail($sformatf("%0s: no report", example.what));
        continue;
      end
      if (example.stored != null) begin
        if (bin_store_cycle[example.stored.tag] < example.stored.accept_cycle) begin
          core.fail($sformatf("%0s: no store data", example.what));
          continue;
        end
        seen = bin_store_data[example.stored.tag][63:0];
      end else seen = example.ins.seen_int;
      status = example.read.seen_int;
      if (seen != example.want || status[SR_FLAGS_LSB+:FLAG_W] != example.want_flags)
        core.fail($sformatf(
                  "%0s: result %016h flags %02h, the interface manual gives %016h flags %02h",
                  example.what,
                  seen,
                  status[SR_FLAGS_LSB+:FLAG_W],
                  example.want,
                  example.want_flags
                  ));
      else core.pass();
    end
    bin_examples.delete();
  endfunction

  function flags_t bin_flags(bit invalid, bit overflow, bit underflow, bit inexact);
    flags_t value = '0;
    value[FLAG_INVALID] = invalid;
    value[FLAG_OVERFLOW] = overflow;
    value[FLAG_UNDERFLOW] = underflow;
    value[FLAG_INEXACT] = inexact;
    return value;
  endfunction

  // worst cases of the numerics analysis
  function bit bin_parse_decimal(string text, output bit sign, output logic [127:0] coefficient,
                                 output int exponent);
    int i = 0;
    bit negative = 1'b0;
    sign = 1'b0;
    coefficient = '0;
    exponent = 0;
    if (text.len() == 0) return 1'b0;
    if (text[0] == 8'h2d || text[0] == 8'h2b) begin
      sign = text[0] == 8'h2d;
      i = 1;
    end
    if (i >= text.len() || text[i] < 8'h30 || text[i] > 8'h39) return 1'b0;
    while (i < text.len() && text[i] >= 8'h30 && text[i] <= 8'h39) begin
      coefficient = coefficient * 128'd10 + 128'(text[i] - 8'h30);
      i++;
    end
    if (i == text.len()) return 1'b1;
    if (text[i] != 8'h45 && text[i] != 8'h65) return 1'b0;
    i++;
    if (i < text.len() && (text[i] == 8'h2d || text[i] == 8'h2b)) begin
      negative = text[i] == 8'h2d;
      i++;
    end
    if (i >= text.len()) return 1'b0;
    while (i < text.len()) begin
      if (text[i] < 8'h30 || text[i] > 8'h39) return 1'b0;
      exponent = exponent * 10 + int'(text[i] - 8'h30);
      i++;
    end
    if (negative) exponent = -exponent;
    return 1'b1;
  endfunction

  task bin_worst_cases(output int count);
    string path = BIN_WORST_FILE;
    string line;
    string kind;
    string value;
    int handle;
    int number = 0;
    count = 0;
    void'($value$plusargs("bin_worst=%s", path));
    handle = $fopen(path, "r");
    if (handle == 0) begin
      core.fail($sformatf("cannot open %0s", path));
      return;
    end
    while ($fgets(line, handle) > 0) begin
      number++;
      if (line.len() == 0 || line[0] == 8'h23 || $sscanf(line, "%s %s", kind, value) != 2) continue;
      if (kind == "b2d") begin
        int_t image;
        if ($sscanf(value, "0x%h", image) != 1) begin
          core.fail($sformatf("%0s line %0d: bad binary64 image %0s", path, number, value));
          continue;
        end
        bin_from_every(image);
        count++;
      end else if (kind == "d2b") begin
        bit sign;
        logic [127:0] coefficient;
        int exponent;
        if (!bin_parse_decimal(value, sign, coefficient, exponent) || !bin_fits(exponent) ||
            coefficient >= tens_power(DIGITS_D64)) begin
          core.fail($sformatf("%0s line %0d: bad decimal64 value %0s", path, number, value));
          continue;
        end
        bin_to_every(sign, coefficient, exponent);
        count++;
      end else core.fail($sformatf("%0s line %0d: unknown kind %0s", path, number, kind));
      if (core.upcoming.size() > 200) core.run(100);
    end
    $fclose(handle);
    if (count == 0) core.fail($sformatf("%0s holds no case", path));
  endtask

  // directed cases
  typedef struct {
    vdf_instr ins;
    int_t     landing;
    int       group;
  } bin_watch_t;

  bin_watch_t bin_watch[$];
  int         bin_groups;

  function void bin_to_watched(bit sign, logic [127:0] coefficient, int exponent, int_t landing);
    for (int f = 0; f < 2; f++) begin
      logic [FMT_W-1:0] fmt = FMT_W'(f);
      reg_t source = bin_reg();
      core.push(load_operand(source, fmt, bin_decimal(fmt, sign, coefficient, exponent)));
      for (int r = 0; r < 5; r++) begin
        bin_watch_t watch;
        watch.ins = bin_to(source, fmt, RND_W'(r));
        watch.landing = landing;
        watch.group = bin_groups;
        core.push(watch.ins);
        bin_watch.push_back(watch);
      end
      bin_groups++;
    end
  endfunction

  function void bin_from_watched(int_t image, bit sign, int exponent);
    for (int f = 0; f < 2; f++) begin
      for (int r = 0; r < 5; r++) begin
        bin_watch_t watch;
        watch.ins = bin_from(image, FMT_W'(f), RND_W'(r));
        watch.landing = bin_low(bin_decimal(FMT_W'(f), sign, tens_power(DIGITS_D64 - 1), exponent));
        watch.group = bin_groups;
        core.push(watch.ins);
        bin_watch.push_back(watch);
      end
      bin_groups++;
    end
  endfunction

  // Conversions per direction whose expected result is the landing value, reached from below. A
  // source above the landing value is known by its roundTowardZero result, and is counted apart.
  function void bin_count_landings(output int landed[5], output int above);
    bit from_above[int];
    foreach (landed[r]) landed[r] = 0;
    foreach (bin_watch[i]) begin
      vdf_instr ins = bin_watch[i].ins;
      int_t result = ins.opcode == OP_CVT_TO_B64 ? ins.int_result : bin_low(ins.result);
      if (!ins.reported) core.fail($sformatf("no report: %0s", ins.describe()));
      else if (ins.rounding == RND_W'(RM_ZERO) && result == bin_watch[i].landing && ins.flags[FLAG_INEXACT])
        from_above[bin_watch[i].group] = 1'b1;
    end
    above = from_above.num();
    foreach (bin_watch[i]) begin
      vdf_instr ins = bin_watch[i].ins;
      int_t result = ins.opcode == OP_CVT_TO_B64 ? ins.int_result : bin_low(ins.result);
      if (ins.reported && !from_above.exists(bin_watch[i].group) && result == bin_watch[i].landing &&
          ins.flags[FLAG_INEXACT])
        landed[ins.rounding]++;
    end
    bin_watch.delete();
  endfunction

  // Decimal64 holds a binary64 midpoint exactly when it is c * 10^q with c * 5^q odd and between
  // 2^53 and 2^54, which leaves q from 0 to 23. Both parities of the lower neighbour are taken
  // where the range has them.
  function int bin_to_midpoints();
    int count = 0;
    for (int q = 0; q <= 23; q++) begin
      logic [127:0] five = 128'd1;
      logic [127:0] coefficient;
      bit taken[2] = '{1'b0, 1'b0};
      for (int i = 0; i < q; i++) five = five * 128'd5;
      coefficient = ((128'd1 << 53) / five) | 128'd1;
      while (coefficient * five < (128'd1 << 53)) coefficient += 128'd2;
      while (coefficient * five < (128'd1 << 54) && coefficient < tens_power(DIGITS_D64) &&
             !(taken[0] && taken[1])) begin
        logic [127:0] odd = coefficient * five;
        if (!taken[odd[1]]) begin
          taken[odd[1]] = 1'b1;
          for (int sign = 0; sign < 2; sign++) bin_to_padded(1'(sign), coefficient, q);
          if (coefficient * 128'd2 < tens_power(DIGITS_D64)) bin_to_every(coin_flip(), coefficient * 128'd2, q);
          count++;
        end
        coefficient += 128'd2;
      end
    end
    return count;
  endfunction

  // binary64 values m * 2^-j with m odd and m * 5^j of 17 digits, which end in 5 and so lie
  // halfway between two 16-digit decimals
  function int bin_from_midpoints();
    int count = 0;
    for (int j = 1; j <= 24; j++) begin
      logic [127:0] five = 128'd1;
      logic [127:0] low;
      logic [127:0] high;
      logic [127:0] odd;
      bit taken[2] = '{1'b0, 1'b0};
      for (int i = 0; i < j; i++) five = five * 128'd5;
      low = ((tens_power(DIGITS_D64) + five - 128'd1) / five) | 128'd1;
      high = (tens_power(DIGITS_D64 + 1) - 128'd1) / five;
      if (high >= (128'd1 << 53)) high = (128'd1 << 53) - 128'd1;
      for (odd = low; odd <= high && !(taken[0] && taken[1]); odd += 128'd2) begin
        logic [127:0] kept = odd * five / 128'd10;
        if (taken[kept[0]]) continue;
        taken[kept[0]] = 1'b1;
        for (int sign = 0; sign < 2; sign++) bin_from_every(bin_scaled(1'(sign), 53'(odd), -j));
        count++;
      end
      odd = (low + 128'({$urandom, $urandom}) % (high - low + 128'd1)) | 128'd1;
      if (odd > high) odd -= 128'd2;
      bin_from_every(bin_scaled(coin_flip(), 53'(odd), -j));
    end
    return count;
  endfunction

  // The two 16-digit decimals below 2^k, with opposite signs. Those within an ulp of 2^k round
  // up into its binade in some directions.
  function void bin_to_below_power(int k);
    logic [255:0] exact = 256'd1;
    logic [255:0] scale = 256'd1;
    logic [127:0] coefficient;
    int exponent = 0;
    int digits;
    bit sign = 1'(k);
    if (k >= 0) exact = exact << k;
    else begin
      for (int i = 0; i < -k; i++) exact = exact * 256'd5;
      exponent = k;
    end
    digits = bin_big_digits(exact);
    if (digits <= DIGITS_D64) begin
      for (int i = digits; i < DIGITS_D64; i++) exact = exact * 256'd10;
      coefficient = 128'(exact) - 128'd1;
      exponent -= DIGITS_D64 - digits;
    end else begin
      for (int i = DIGITS_D64; i < digits; i++) scale = scale * 256'd10;
      coefficient = 128'(exact / scale);
      if (exact % scale == '0) coefficient--;
      exponent += digits - DIGITS_D64;
    end
    if (coefficient < tens_power(DIGITS_D64 - 1)) begin
      coefficient = nines_run(DIGITS_D64);
      exponent--;
    end
    bin_to_watched(sign, coefficient, exponent, stim.binary64_image(sign, k + 1023, '0));
    bin_to_watched(!sign, coefficient - 128'd1, exponent, stim.binary64_image(!sign, k + 1023, '0));
  endfunction

  // the double nearest 10^n and the one below it, which can round up to 10^n
  function void bin_from_below_ten(int n);
    int_t closest = $realtobits(10.0 ** n);
    for (int k = -1; k <= 0; k++) begin
      bit sign = coin_flip();
      int_t image = closest + int_t'(k);
      image[63] = sign;
      bin_from_watched(image, sign, n - DIGITS_D64 + 1);
    end
  endfunction

  task bin_rounding_edges();
    int to_midpoints;
    int from_midpoints;
    int landed[5];
    int above;

    to_midpoints = bin_to_midpoints();
    from_midpoints = bin_from_midpoints();
    core.drain();
    $display("measure: %0d binary64 midpoints held by decimal64 and %0d decimal64 midpoints held by binary64, each with both signs",
             to_midpoints, from_midpoints);
    if (to_midpoints >= 40 && from_midpoints >= 40) core.pass();
    else core.fail($sformatf("testbench: only %0d and %0d midpoints found", to_midpoints, from_midpoints));

    // rounding up into the next binade, and to the next power of ten
    for (int k = -110; k <= 160; k++) begin
      bin_to_below_power(k);
      if (core.upcoming.size() > 200) core.run(100);
    end
    core.drain();
    bin_count_landings(landed, above);
    $display("measure: decimals below 2^k that round to 2^k, %0d %0d %0d %0d by direction", landed[0],
             landed[1], landed[2], landed[3]);
    if (landed[0] > 0 && landed[1] > 0 && landed[2] > 0 && landed[3] > 0 && above == 0) core.pass();
    else core.fail("decimals below 2^k: a direction has no result on 2^k, or roundTowardZero has one");

    for (int n = -307; n <= 308; n++) begin
      if (n >= -40 && n <= 40 || n % 5 == 0 || n <= -300 || n >= 300) bin_from_below_ten(n);
      if (core.upcoming.size() > 200) core.run(100);
    end
    core.drain();
    bin_count_landings(landed, above);
    $display("measure: binary64 values below 10^n that round to 10^n, %0d %0d %0d %0d by direction, and %0d sources above 10^n",
             landed[0], landed[1], landed[2], landed[3], above);
    if (landed[0] > 0 && landed[1] > 0 && landed[2] + landed[3] > 0) core.pass();
    else core.fail("binary64 values below 10^n: a direction has no result on 10^n");

    // the overflow and normal thresholds with the other sign
    bin_to_every(1'b1, 128'd1797693134862315, 293);
    bin_to_every(1'b1, 128'd2225073858507201, -323);
    bin_to_every(1'b1, 128'd2225073858507202, -323);
    bin_from_every($realtobits(1.0e21));
    bin_from_every($realtobits(1.0e22));
    bin_from_every($realtobits(1.0e23));
    core.drain();
  endtask

  task test_bin_directed();
    int worst;
    bin_start();
    lively();
    settle();

    bin_worst_cases(worst);
    core.drain();
    $display("measure: %0d worst cases read from %0s, each in 5 directions and 2 encodings", worst,
             BIN_WORST_FILE);

    // examples of the interface manual
    bin_example("0.5 to decimal64", bin_from(64'h3fe0_0000_0000_0000, FMT_D64_DPD, RM_TIES_EVEN),
                bin_low(bin_decimal(FMT_D64_DPD, 1'b0, 128'd5, -1)), '0);
    bin_example("2^70 to decimal64", bin_from(64'h4450_0000_0000_0000, FMT_D64_BID, RM_TIES_EVEN),
                bin_low(bin_decimal(FMT_D64_BID, 1'b0, 128'd1180591620717411, 6)), bin_flags(0, 0, 0, 1));
    bin_example("1E+20 to decimal64", bin_from(64'h4415_af1d_78b5_8c40, FMT_D64_DPD, RM_TIES_EVEN),
                bin_low(bin_decimal(FMT_D64_DPD, 1'b0, 128'd1000000000000000, 5)), '0);
    bin_example("-0 to decimal64", bin_from(64'h8000_0000_0000_0000, FMT_D64_BID, RM_TIES_EVEN),
                bin_low(bin_decimal(FMT_D64_BID, 1'b1, 128'd0, 0)), '0);
    bin_example("signaling NaN to decimal64", bin_from(
                stim.binary64_nan(1'b1, 1'b1, 51'd123456789), FMT_D64_BID, RM_TIES_EVEN),
                bin_low(vdf_stimulus::encode_special(FMT_D64_BID, vdf_stimulus::SPECIAL_QNAN, 1'b1,
                                                     coefficient_digits(128'd123456789))),
                bin_flags(1, 0, 0, 0));
    bin_example("quiet NaN with a long payload to decimal64", bin_from(
                stim.binary64_nan(1'b0, 1'b0, 51'd1000000000000000), FMT_D64_DPD, RM_TIES_EVEN),
                bin_low(vdf_stimulus::encode_special(FMT_D64_DPD, vdf_stimulus::SPECIAL_QNAN, 1'b0, '0)), '0);
    bin_example_to("3E-324 to binary64", FMT_D64_DPD, bin_decimal(FMT_D64_DPD, 1'b0, 128'd3, -324),
                   64'h1, bin_flags(0, 0, 1, 1));
    bin_example_to("8E-324 to binary64", FMT_D64_BID, bin_decimal(FMT_D64_BID, 1'b0, 128'd8, -324),
                   64'h2, bin_flags(0, 0, 1, 1));
    // Decimal64 holds 16 digits, so the manual's 17-digit examples are taken at the nearest 16-digit
    // values either side of 2^-1022. The one above is 1.25 ulp above it and not tiny.
    bin_example_to("2.225073858507201E-308 to binary64", FMT_D64_DPD,
                   bin_decimal(FMT_D64_DPD, 1'b0, 128'd2225073858507201, -323),
                   64'h000f_ffff_ffff_ffff, bin_flags(0, 0, 1, 1));
    bin_example_to("2.225073858507202E-308 to binary64", FMT_D64_BID,
                   bin_decimal(FMT_D64_BID, 1'b0, 128'd2225073858507202, -323), B64_MIN_NORMAL + 64'd1,
                   bin_flags(0, 0, 0, 1));
    bin_example_to("1E+309 to binary64", FMT_D64_DPD, bin_decimal(FMT_D64_DPD, 1'b0, 128'd1, 309),
                   B64_INF, bin_flags(0, 1, 0, 1));
    bin_example_to("-0E+200 to binary64", FMT_D64_BID, bin_decimal(FMT_D64_BID, 1'b1, 128'd0, 200),
                   64'h8000_0000_0000_0000, '0);
    bin_example_to("signaling NaN to binary64", FMT_D64_DPD,
                   vdf_stimulus::encode_special(FMT_D64_DPD, vdf_stimulus::SPECIAL_SNAN, 1'b1,
                                                coefficient_digits(128'd999999999999999)),
                   {1'b1, 11'h7ff, 1'b1, 51'd999999999999999}, bin_flags(1, 0, 0, 0));
    core.drain();
    bin_check_examples();

    // exact values, in 1 to 16 digits
    for (int k = 1; k <= DIGITS_D64; k++) bin_from_every(stim.binary64_image(1'b0, 1023 - k, '0));
    bin_from_every(bin_integer(1'b0, 64'd9007199254740992));
    bin_from_every(bin_integer(1'b1, 64'd9007199254740991));
    for (int length = 1; length <= DIGITS_D64; length++) begin
      logic [127:0] whole = drawn_coefficient(length);
      if (whole < (128'd1 << 53)) bin_from_every(bin_integer(coin_flip(), longint'(whole)));
      bin_from_every(stim.binary64_decimal(longint'(drawn_coefficient(length > 15 ? 15 : length)),
                                           -vdf_stimulus::urange(1, 20)));
    end

    // ties: k + 0.5 with k of 16 digits, and 2^53 + 1 and + 3 from decimal64
    for (int n = 0; n < 8; n++) begin
      logic [127:0] whole = vdf_stimulus::power_of_ten(15) + 128'({$urandom, $urandom}) % 128'd3000000000000000;
      bin_from_every(bin_scaled(coin_flip(), 53'(whole * 128'd2 + 128'd1), -1));
    end
    bin_to_every(1'b0, 128'd9007199254740993, 0);
    bin_to_every(1'b1, 128'd9007199254740995, 0);
    bin_to_every(1'b0, 128'd5, -1);
    bin_to_every(1'b0, 128'd125, -3);
    core.drain();

    // subnormals and the normal boundary
    bin_from_every(64'h1);
    bin_from_every(64'h2);
    bin_from_every(64'h000f_ffff_ffff_ffff);
    bin_from_every(B64_MIN_NORMAL);
    bin_from_every(B64_MIN_NORMAL + 64'd1);
    bin_from_every(64'h8000_0000_0000_0001);
    for (int n = 0; n < 6; n++) bin_from_every(stim.binary64_image(coin_flip(), 0, 52'({$urandom, $urandom})));
    bin_to_every(1'b0, 128'd3, -324);
    bin_to_every(1'b1, 128'd8, -324);
    bin_to_every(1'b0, 128'd2225073858507201, -323);
    bin_to_every(1'b0, 128'd2225073858507202, -323);
    bin_to_every(1'b1, 128'd1, -398);
    bin_to_every(1'b0, 128'd2470328229206232, -339);
    bin_to_every(1'b0, 128'd2470328229206233, -339);

    // overflow and the extremes
    bin_to_every(1'b0, 128'd1, 309);
    bin_to_every(1'b1, 128'd1, 309);
    bin_to_every(1'b0, nines_run(DIGITS_D64), QMAX_D64);
    bin_to_every(1'b1, nines_run(DIGITS_D64), QMAX_D64);
    bin_to_every(1'b0, 128'd1797693134862315, 293);
    bin_to_every(1'b0, 128'd1797693134862316, 293);
    bin_to_every(1'b1, 128'd1797693134862316, 293);
    bin_to_every(1'b0, 128'd1, -383);
    bin_from_every(B64_MAX);
    bin_from_every(B64_MAX | 64'h8000_0000_0000_0000);
    bin_from_every(64'h3ff0_0000_0000_0000);
    core.drain();
    bin_rounding_edges();

    // zeros, infinities and NaNs
    for (int sign = 0; sign < 2; sign++) begin
      bin_from_every(stim.binary64_image(1'(sign), 0, '0));
      bin_from_every(stim.binary64_image(1'(sign), 2047, '0));
      for (int signaling = 0; signaling < 2; signaling++) begin
        bin_from_every(stim.binary64_nan(1'(sign), 1'(signaling), stim.binary64_payload(1'b1)));
        bin_from_every(stim.binary64_nan(1'(sign), 1'(signaling), stim.binary64_payload(1'b0)));
        bin_from_every(stim.binary64_nan(1'(sign), 1'(signaling), 51'd999999999999999));
        bin_from_every(stim.binary64_nan(1'(sign), 1'(signaling), 51'd1000000000000000));
        bin_from_every(stim.binary64_nan(1'(sign), 1'(signaling), 51'h7ffffffffffff));
      end
      for (int f = 0; f < 2; f++) begin
        logic [FMT_W-1:0] fmt = FMT_W'(f);
        bin_to_image(fmt, bin_decimal(fmt, 1'(sign), 128'd0, 0));
        bin_to_image(fmt, bin_decimal(fmt, 1'(sign), 128'd0, QMIN_D64));
        bin_to_image(fmt, bin_decimal(fmt, 1'(sign), 128'd0, QMAX_D64));
        bin_to_image(fmt, vdf_stimulus::encode_special(fmt, vdf_stimulus::SPECIAL_INF, 1'(sign), '0));
        for (int kind = vdf_stimulus::SPECIAL_QNAN; kind <= vdf_stimulus::SPECIAL_SNAN; kind++) begin
          data_t long_payload = vdf_stimulus::encode_special(fmt, kind, 1'(sign), '0);
          bin_to_image(fmt, vdf_stimulus::encode_special(fmt, kind, 1'(sign), '0));
          bin_to_image(fmt, vdf_stimulus::encode_special(fmt, kind, 1'(sign), vdf_stimulus::nines(DIGITS_D64 - 1)));
          bin_to_image(fmt, vdf_stimulus::encode_special(
                       fmt, kind, 1'(sign), vdf_stimulus::random_digits(vdf_stimulus::urange(1, 15))));
          // a BID payload of 10^15 or more, and a DPD payload in non-canonical declets
          if (fmt[0]) long_payload[49:0] = 50'd1000000000000000 + 50'($urandom);
          else long_payload[49:0] = {5{vdf_stimulus::noncanonical_declet()}};
          bin_to_image(fmt, long_payload);
        end
      end
    end

    // non-canonical sources
    for (int n = 0; n < 40; n++) begin
      logic [FMT_W-1:0] fmt = FMT_W'(n % 2);
      bin_to_image(fmt, stim.noncanonical(fmt));
    end
    for (int n = 0; n < 10; n++) begin
      data_t image = stim.finite(FMT_D64_BID);
      logic [127:0] big = vdf_stimulus::power_of_ten(DIGITS_D64) + 128'({$urandom, $urandom}) % (128'd1 << 40);
      image[62:61] = 2'b11;
      image[50:0] = big[50:0];
      bin_to_image(FMT_D64_BID, image);
    end
    core.drain();

    // a decimal128 format is an illegal operation for both, and so is an undefined format
    for (int f = 2; f < 8; f++) begin
      reg_t source = bin_reg();
      vdf_instr from = bin_from(stim.binary64(), FMT_W'(f), stim.rounding(20));
      vdf_instr to = bin_to(source, FMT_W'(f), stim.rounding(20));
      core.push(load_operand(source, FMT_W'(f & 3), stim.operand(FMT_W'(f & 3))));

      // a trap flushes and replays everything younger, so each waits for the one before
      core.push(from);
      core.drain();
      core.push(to);
      core.drain();
      bin_illegal.push_back(from);
      bin_illegal.push_back(to);
    end

    // undefined rounding fields with a decimal64 format
    for (int n = 0; n < 4; n++) begin
      logic [FMT_W-1:0] fmt = FMT_W'(n % 2);
      logic [RND_W-1:0] rnd = RND_W'(5 + n / 2);
      reg_t source = bin_reg();
      vdf_instr from = bin_from(stim.binary64(), fmt, rnd);
      vdf_instr to = bin_to(source, fmt, rnd);
      core.push(load_operand(source, fmt, stim.finite(fmt)));
      core.push(from);
      core.drain();
      core.push(to);
      core.drain();
      bin_illegal.push_back(from);
      bin_illegal.push_back(to);
    end
    core.drain();
    bin_check_illegal();
    bin_unit_summary();
  endtask

  vdf_instr bin_illegal[$];

  function void bin_check_illegal();
    foreach (bin_illegal[i]) begin
      vdf_instr ins = bin_illegal[i];
      if (ins.reported && ins.seen_trap && ins.seen_cause == CAUSE_ILLEGAL && ins.seen_int == '0) core.pass();
      else
        core.fail($sformatf(
                  "%0s: reported %0d trap %0d cause %0d, expected an illegal operation",
                  ins.describe(),
                  ins.reported,
                  ins.seen_trap,
                  ins.seen_cause
                  ));
    end
    bin_illegal.delete();
  endfunction


  task bin_keep_short(int limit = 64);
    while (core.upcoming.size() > limit && !core.hung) core.step();
  endtask

  // finding 11: every exponent of both sides
  task test_bin_exponents();
    int per = size > 0 ? size : 3;
    bin_start();
    lively();
    core.load_latency_max = 8;
    settle();

    // binary64: the exponent of the least significant bit of a 53-bit significand
    for (int exponent = -1074; exponent <= 971; exponent++) begin
      for (int n = 0; n < per; n++) begin
        logic [52:0] significand = {1'b1, 52'({$urandom, $urandom})};
        if (n == 1) significand = exponent % 2 == 0 ? 53'h10_0000_0000_0000 : 53'h1f_ffff_ffff_ffff;
        if (exponent == -1074 && n == 2) significand[52] = 1'b0;
        core.push(bin_from(bin_scaled(coin_flip(), significand, exponent), FMT_W'($urandom_range(1)),
                           RND_W'($urandom_range(4))));
      end
      bin_keep_short();
      if (core.hung) return;
    end
    core.drain();

    // decimal64: the exponent of the leading digit
    for (int lead = QMIN_D64; lead <= QMAX_D64 + DIGITS_D64 - 1; lead++) begin
      int shortest = lead - QMAX_D64 + 1 > 1 ? lead - QMAX_D64 + 1 : 1;
      int longest = lead - QMIN_D64 + 1 < DIGITS_D64 ? lead - QMIN_D64 + 1 : DIGITS_D64;
      for (int n = 0; n < per; n++) begin
        int length = n == 0 ? longest : n == 1 ? shortest : vdf_stimulus::urange(shortest, longest);
        logic [FMT_W-1:0] fmt = FMT_W'($urandom_range(1));
        logic [127:0] coefficient = n == 1 && coin_flip() ? nines_run(length) : drawn_coefficient(length);
        reg_t source = bin_reg();
        core.push(load_operand(source, fmt, bin_decimal(fmt, coin_flip(), coefficient, lead - length + 1)));
        core.push(bin_to(source, fmt, RND_W'($urandom_range(4))));
      end
      bin_keep_short();
      if (core.hung) return;
    end
    core.drain();
    bin_unit_summary();
  endtask

  // 256-bit values of x * 10^-B64_TINY_SCALE, rounded down to 16 digits
  function int bin_big_digits(logic [255:0] value);
    int count = 0;
    while (value != '0) begin
      value = value / 256'd10;
      count++;
    end
    return count;
  endfunction

  function void bin_big_floor(logic [255:0] value, output logic [127:0] coefficient, output int exponent,
                              output bit exact);
    int drop = bin_big_digits(value) - DIGITS_D64;
    logic [255:0] scale = 256'd1;
    if (drop < 0) drop = 0;
    for (int i = 0; i < drop; i++) scale = scale * 256'd10;
    coefficient = 128'(value / scale);
    exact = value % scale == '0;
    exponent = drop - B64_TINY_SCALE;
  endfunction

  // the 16-digit decimals either side of a scaled value, in every direction
  function void bin_to_around(logic [255:0] value);
    logic [127:0] coefficient;
    int exponent;
    bit exact;
    bin_big_floor(value, coefficient, exponent, exact);
    if (bin_fits(exponent) && coefficient != '0) bin_to_every(coin_flip(), coefficient, exponent);
    if (exact) return;
    coefficient++;
    if (coefficient == tens_power(DIGITS_D64)) begin
      coefficient = tens_power(DIGITS_D64 - 1);
      exponent++;
    end
    if (bin_fits(exponent)) bin_to_every(coin_flip(), coefficient, exponent);
  endfunction

  // finding 12: decimal64 at and between the binary64 subnormal values
  task test_bin_subnormal();
    logic [255:0] steps[$];
    bin_start();
    lively();
    core.load_latency_max = 8;
    settle();

    for (int k = 1; k <= 12; k++) steps.push_back(256'(k));
    for (int k = -4; k <= 4; k++) steps.push_back((256'd1 << 52) + 256'(k));
    for (int k = 1; k <= 4; k++) steps.push_back(256'd1 << (12 * k));
    for (int n = 0; n < (size > 0 ? size : 24); n++) steps.push_back(256'({$urandom, $urandom}) % (256'd1 << 52));

    // at k ulp and halfway to the next, with the 16-digit neighbours of each
    foreach (steps[i]) begin
      bin_to_around(steps[i] * B64_TINY_SCALED);
      bin_to_around((steps[i] * 256'd2 + 256'd1) * B64_TINY_SCALED / 256'd2);
      bin_keep_short();
      if (core.hung) return;
    end

    // short decimals from 0 to 4 ulp
    for (int tenths = 1; tenths < 200; tenths++) begin
      bin_to_every(1'b0, 128'(tenths), -325);
      bin_keep_short();
    end
    for (int n = 0; n < 40; n++) begin
      int length = vdf_stimulus::urange(1, DIGITS_D64);
      bin_to_every(coin_flip(), drawn_coefficient(length), -323 - length + vdf_stimulus::urange(-1, 0));
      bin_keep_short();
    end
    core.drain();
    bin_unit_summary();
  endtask

  // finding 14: coefficient lengths and the normal boundary
  task test_bin_length();
    localparam logic [127:0] NORMAL_EDGE = 128'd22250738585072014;
    int exponents[$] = '{-398, -360, -340, -324, -323, -310, -300, -200, -100, -20, -1, 0, 1, 20,
                          100, 200, 280, 290, 300, 309, 340, 369};
    bin_start();
    lively();
    core.load_latency_max = 8;
    settle();

    // c = 1000 and c = 9999 at q = 0 and elsewhere
    bin_to_padded(1'b0, 128'd1000, 0);
    bin_to_padded(1'b0, 128'd9999, 0);
    bin_to_padded(1'b1, 128'd1000, -300);
    bin_to_padded(1'b1, 128'd9999, -300);
    bin_to_padded(1'b0, 128'd1000, 300);
    bin_to_padded(1'b0, 128'd9999, 300);

    // 16 digits at q = -323, from 1E-308 (subnormal) to about 1E-307
    bin_to_every(1'b0, tens_power(15), -323);
    bin_to_every(1'b0, nines_run(16), -323);
    bin_to_every(1'b0, 128'd2225073858507201, -323);
    bin_to_every(1'b1, 128'd2225073858507202, -323);
    for (int n = 0; n < 12; n++) bin_to_every(coin_flip(), drawn_coefficient(16), -323);

    // every length either side of 2^-1022, in every direction
    for (int length = 1; length <= DIGITS_D64; length++) begin
      logic [127:0] near = (NORMAL_EDGE + tens_power(17 - length) / 128'd2) / tens_power(17 - length);
      for (int k = -1; k <= 1; k++) begin
        if (near + 128'(k) == 0 || near + 128'(k) >= tens_power(length)) continue;
        bin_to_every(coin_flip(), near + 128'(k), -307 - length);
      end
      bin_keep_short();
    end

    // every length at exponents across the range, with the shortest and longest coefficient
    for (int length = 1; length <= DIGITS_D64; length++) begin
      foreach (exponents[i]) begin
        logic [127:0] values[3] = '{tens_power(length - 1), nines_run(length), drawn_coefficient(length)};
        foreach (values[j]) begin
          logic [FMT_W-1:0] fmt = FMT_W'($urandom_range(1));
          reg_t source = bin_reg();
          int exponent = clamped_exponent(FMT_D64_DPD, exponents[i]);
          core.push(load_operand(source, fmt, bin_decimal(fmt, coin_flip(), values[j], exponent)));
          core.push(bin_to(source, fmt, RND_W'($urandom_range(4))));
        end
        bin_keep_short();
      end
      if (core.hung) return;
    end

    // binary64 values of exactly 1 to 16 digits, and longer ones
    for (int length = 1; length <= DIGITS_D64; length++) begin
      bin_from_every(stim.binary64_image(coin_flip(), 1023 - length, '0));
      bin_from_every(bin_integer(coin_flip(), longint'(tens_power(length - 1))));
      if (length < 16) bin_from_every(bin_integer(coin_flip(), longint'(nines_run(length))));
      bin_from_every(stim.binary64_decimal(longint'(drawn_coefficient(length < 16 ? length : 15)),
                                           vdf_stimulus::urange(-300, 300)));
      bin_keep_short();
    end
    core.drain();
    bin_unit_summary();
  endtask

  // finding 13: a binary64 conversion entering vdf_round one cycle after a decimal128 BID result or
  // a to-integer conversion, both of which use the BCD to binary encoder
  localparam int BIN_OTHER_KINDS = 5;

  function string bin_other_name(int kind);
    case (kind)
      0: return "decimal128 BID multiply";
      1: return "decimal128 BID FMA";
      2: return "conversion to decimal128 BID";
      3: return "decimal128 DPD to signed integer";
      default: return "decimal128 BID to unsigned integer";
    endcase
  endfunction

  function vdf_instr bin_other(int kind);
    case (kind)
      0: return op(OP_MUL, FMT_D128_BID, RND_W'($urandom_range(4)), 5'd1, 5'd2, 5'd10);
      1: return op(OP_FMA, FMT_D128_BID, RND_W'($urandom_range(4)), 5'd1, 5'd2, 5'd11, '0, 5'd3);
      2: return op(OP_CVT_D128BID, FMT_D64_DPD, RND_W'($urandom_range(4)), 5'd4, 5'd4, 5'd12);
      3: return op(OP_CVT_TO_S64, FMT_D128_DPD, RND_W'($urandom_range(4)), 5'd5, 5'd5, 5'd0);
      default: return op(OP_CVT_TO_U64, FMT_D128_BID, RND_W'($urandom_range(4)), 5'd6, 5'd6, 5'd0);
    endcase
  endfunction

  function longint bin_other_exit(int kind, vdf_instr ins);
    return kind <= 1 ? bin_mul_exit[ins.tag] : bin_cvt_exit[ins.tag];
  endfunction

  task bin_encoder_operands();
    core.push(load_operand(5'd1, FMT_D128_BID, finite_image(FMT_D128_BID, coin_flip(), drawn_coefficient(34),
                                                         vdf_stimulus::urange(-40, 0))));
    core.push(load_operand(5'd2, FMT_D128_BID, finite_image(FMT_D128_BID, coin_flip(), drawn_coefficient(17),
                                                         vdf_stimulus::urange(-20, 20))));
    core.push(load_operand(5'd3, FMT_D128_BID, finite_image(FMT_D128_BID, coin_flip(), drawn_coefficient(34),
                                                         vdf_stimulus::urange(-40, 0))));
    core.push(load_operand(5'd4, FMT_D64_DPD, stim.finite(FMT_D64_DPD)));
    core.push(load_operand(5'd5, FMT_D128_DPD, cvt_integer_edge(FMT_D128_DPD)));
    core.push(load_operand(5'd6, FMT_D128_BID, finite_image(FMT_D128_BID, 1'b0, drawn_coefficient(
                           vdf_stimulus::urange(15, 20)), vdf_stimulus::urange(-3, 0))));
    core.push(load_operand(5'd7, FMT_D64_BID, stim.finite(FMT_D64_BID)));
    core.push(load_operand(5'd8, FMT_D64_DPD, stim.finite(FMT_D64_DPD)));
    core.drain();
  endtask

  task test_bin_encoder();
    int after[2][BIN_OTHER_KINDS];
    int ahead[2][BIN_OTHER_KINDS];
    int trials = 0;
    bin_start();
    calm();
    core.load_latency_max = 2;
    settle();
    for (int rep = 0; rep < (size > 0 ? size : 2); rep++) begin
      for (int kind = 0; kind < BIN_OTHER_KINDS; kind++) begin
        for (int direction = 0; direction < 2; direction++) begin
          for (int order = 0; order < 2; order++) begin
            for (int spacers = 0; spacers <= 18; spacers++) begin
              vdf_instr other;
              vdf_instr convert;
              longint convert_exit;
              longint other_exit;
              bin_encoder_operands();
              other = bin_other(kind);
              convert = direction == 0 ?
                  bin_to(coin_flip() ? 5'd7 : 5'd8, coin_flip() ? FMT_D64_BID : FMT_D64_DPD,
                         RND_W'($urandom_range(4))) :
                  bin_from(stim.binary64(), FMT_W'($urandom_range(1)), RND_W'($urandom_range(4)));
              // reload the right encoding for the source of a conversion to binary64
              if (direction == 0)
                core.push(load_operand(convert.src[0], convert.format, stim.finite(convert.format)));
              core.push(order == 0 ? other : convert);
              for (int s = 0; s < spacers; s++)
                core.push(load_operand(reg_t'(20 + s % 8), FMT_D64_DPD, stim.finite(FMT_D64_DPD)));
              core.push(order == 0 ? convert : other);
              core.drain();
              if (core.hung) return;
              trials++;
              if (!other.committed || !convert.committed) begin
                core.fail($sformatf("encoder trial not committed: %0s / %0s", other.describe(),
                                    convert.describe()));
                continue;
              end
              convert_exit = bin_exit_cycle[convert.tag];
              other_exit = bin_other_exit(kind, other);
              if (convert_exit < convert.accept_cycle || other_exit < other.accept_cycle) begin
                core.fail($sformatf("no exit seen for %0s or %0s", other.describe(), convert.describe()));
                continue;
              end
              if (convert_exit == other_exit + 1) begin
                after[direction][kind]++;
                core.trace($sformatf("conversion tag %0d entered vdf_round at %0d, one cycle after tag %0d",
                                     convert.tag, convert_exit, other.tag));
              end
              if (other_exit == convert_exit + 1) ahead[direction][kind]++;
            end
          end
        end
      end
    end

    for (int kind = 0; kind < BIN_OTHER_KINDS; kind++) begin
      $display("measure: %0s, a conversion to binary64 entered vdf_round one cycle after it %0d times, before it %0d times",
               bin_other_name(kind), after[0][kind], ahead[0][kind]);
      $display("measure: %0s, a conversion from binary64 entered vdf_round one cycle after it %0d times, before it %0d times",
               bin_other_name(kind), after[1][kind], ahead[1][kind]);
    end

    // the binary64 result is the one that shares the encoder stages with a decimal128 BID result
    if (after[0][0] + after[0][1] + after[0][2] > 0) core.pass();
    else core.fail("no conversion to binary64 entered vdf_round one cycle after a decimal128 BID result");
    if (after[0][3] + after[0][4] > 0) core.pass();
    else core.fail("no conversion to binary64 entered vdf_round one cycle after a to-integer conversion");
    $display("measure: %0d encoder trials", trials);
    bin_unit_summary();
  endtask

  // mixed traffic with flushes and an enabled inexact trap
  function vdf_instr bin_random_instr();
    int pick = $urandom_range(99);
    reg_t target = reg_t'($urandom_range(NUM_REGS - 1));
    reg_t a = recent.size() > 0 && vdf_stimulus::chance(50) ? recent[$urandom_range(recent.size()-1)] :
        reg_t'($urandom_range(NUM_REGS - 1));
    reg_t b = reg_t'($urandom_range(NUM_REGS - 1));
    reg_t c = reg_t'($urandom_range(NUM_REGS - 1));
    logic [FMT_W-1:0] fmt = vdf_stimulus::chance(90) ? reg_format[a] : any_format();
    logic [FMT_W-1:0] narrow = vdf_stimulus::chance(95) ? FMT_W'($urandom_range(1)) : FMT_W'($urandom_range(2, 3));
    logic [RND_W-1:0] rnd = stim.rounding(20);
    logic [OPC_W-1:0] opcode;
    vdf_instr ins;
    if (pick < 22) begin
      logic [FMT_W-1:0] load_fmt = vdf_stimulus::chance(80) ? FMT_W'($urandom_range(1)) : any_format();
      ins = load_operand(target, load_fmt, stim.operand(load_fmt));
      recent.push_back(target);
      if (recent.size() > 4) void'(recent.pop_front());
      return ins;
    end
    if (pick < 30) return store(target, reg_format[target][1] || vdf_stimulus::chance(20));
    if (pick < 48) opcode = OP_CVT_FROM_B64;
    else if (pick < 66) opcode = OP_CVT_TO_B64;
    else if (pick < 76) opcode = vdf_stimulus::chance(50) ? OP_ADD : OP_SUB;
    else if (pick < 88) opcode = vdf_stimulus::chance(70) ? OP_FMA : OP_MUL;
    else if (pick < 92) opcode = ELEM_OPS[$urandom_range(3)];
    else if (pick < 96) opcode = ADD_PIPE_OPS[$urandom_range(12)];
    else opcode = LATER_PIPE_OPS[$urandom_range(23)];
    if (op_binary(opcode_e'(opcode))) fmt = opcode == OP_CVT_TO_B64 && !reg_format[a][1] &&
        vdf_stimulus::chance(90) ? reg_format[a] : narrow;
    ins = op(opcode, fmt, rnd, a, b, target, int_operand_for(opcode, fmt), c);
    if (op_writes_dst(opcode_e'(opcode))) begin
      recent.push_back(target);
      if (recent.size() > 4) void'(recent.pop_front());
    end
    return ins;
  endfunction

  // each trap that a conversion can take, one conversion per status write
  vdf_instr bin_trap_seen[$];

  task bin_trap_case(vdf_instr ins, logic [FLAG_W-1:0] enables);
    core.push(op(OP_SR_WRITE, FMT_D64_DPD, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0, status_word(3'd0, enables)));
    core.push(ins);
    core.drain();
    bin_trap_seen.push_back(ins);
  endtask

  task bin_trap_cases();
    logic [FLAG_W-1:0] enable_sets[7];
    int hits[2][16];
    int quiet = 0;
    foreach (enable_sets[e]) enable_sets[e] = '0;
    enable_sets[0][FLAG_INVALID] = 1'b1;
    enable_sets[1][FLAG_OVERFLOW] = 1'b1;
    enable_sets[2][FLAG_UNDERFLOW] = 1'b1;
    enable_sets[3][FLAG_INEXACT] = 1'b1;
    enable_sets[4] = enable_sets[1] | enable_sets[3];
    enable_sets[5] = enable_sets[2] | enable_sets[3];
    enable_sets[6] = '1;
    foreach (hits[side, cause]) hits[side][cause] = 0;

    for (int f = 0; f < 2; f++) begin
      logic [FMT_W-1:0] fmt = FMT_W'(f);
      data_t sources[8] = '{
          bin_decimal(fmt, 1'b0, 128'd3, -324),
          bin_decimal(fmt, 1'b0, 128'd2225073858507201, -323),
          bin_decimal(fmt, 1'b1, 128'd1, QMIN_D64),
          bin_decimal(fmt, 1'b0, 128'd1, 309),
          bin_decimal(fmt, 1'b1, 128'd1797693134862316, 293),
          bin_decimal(fmt, 1'b0, 128'd1, -1),
          bin_decimal(fmt, 1'b0, 128'd5, -1),
          vdf_stimulus::encode_special(fmt, vdf_stimulus::SPECIAL_SNAN, 1'b1, coefficient_digits(128'd123))
      };
      int_t images[6] = '{
          64'h4450_0000_0000_0000,
          64'h3fb9_9999_9999_999a,
          64'h3fe0_0000_0000_0000,
          stim.binary64_nan(1'b0, 1'b1, 51'd77),
          64'h1,
          B64_MAX
      };
      foreach (enable_sets[e]) begin
        for (int r = 0; r < 5; r++) begin
          foreach (sources[i]) begin
            reg_t source = bin_reg();
            core.push(load_operand(source, fmt, sources[i]));
            bin_trap_case(bin_to(source, fmt, RND_W'(r)), enable_sets[e]);
          end
          foreach (images[i]) bin_trap_case(bin_from(images[i], fmt, RND_W'(r)), enable_sets[e]);
          if (core.hung) return;
        end
      end
    end

    foreach (bin_trap_seen[i]) begin
      vdf_instr ins = bin_trap_seen[i];
      int side = ins.opcode == OP_CVT_TO_B64 ? 1 : 0;
      if (!ins.reported) core.fail($sformatf("no report: %0s", ins.describe()));
      else if (ins.trap && ins.seen_trap && ins.seen_cause == ins.cause) hits[side][ins.cause]++;
      else if (!ins.trap && !ins.seen_trap && ins.flags != '0 &&
               ins.status_in[SR_ENABLES_LSB+:FLAG_W] != '0) quiet++;
    end
    bin_trap_seen.delete();
    $display("measure: traps of conversions to binary64, %0d invalid, %0d overflow, %0d underflow, %0d inexact",
             hits[1][CAUSE_INVALID], hits[1][CAUSE_OVERFLOW], hits[1][CAUSE_UNDERFLOW], hits[1][CAUSE_INEXACT]);
    $display("measure: traps of conversions from binary64, %0d invalid, %0d inexact", hits[0][CAUSE_INVALID],
             hits[0][CAUSE_INEXACT]);
    $display("measure: %0d conversions raised flags whose traps were disabled while others were enabled", quiet);
    if (hits[1][CAUSE_INVALID] > 0 && hits[1][CAUSE_OVERFLOW] > 0 && hits[1][CAUSE_UNDERFLOW] > 0 &&
        hits[1][CAUSE_INEXACT] > 0 && hits[0][CAUSE_INVALID] > 0 && hits[0][CAUSE_INEXACT] > 0 && quiet > 0)
      core.pass();
    else core.fail("a trap cause of the binary64 conversions was not taken");
  endtask

  // the dynamic field against the same direction in the rounding field
  task bin_dynamic_cases();
    vdf_instr pairs[$];
    int per_mode = 0;
    int moved[5];
    int wrong = 0;
    for (int rmode = 0; rmode < 5; rmode++) begin
      core.push(op(OP_SR_WRITE, FMT_D64_DPD, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0, status_word(3'(rmode), '0)));
      for (int f = 0; f < 2; f++) begin
        logic [FMT_W-1:0] fmt = FMT_W'(f);
        data_t sources[8] = '{
            bin_decimal(fmt, 1'b0, 128'd1, -1),
            bin_decimal(fmt, 1'b1, 128'd1, -1),
            bin_decimal(fmt, 1'b0, 128'd9007199254740993, 0),
            bin_decimal(fmt, 1'b1, 128'd9007199254740995, 0),
            bin_decimal(fmt, 1'b0, 128'd2225073858507201, -323),
            bin_decimal(fmt, 1'b1, 128'd2470328229206232, -339),
            bin_decimal(fmt, 1'b0, 128'd1797693134862316, 293),
            bin_decimal(fmt, 1'b1, 128'd1797693134862316, 293)
        };
        int_t images[6] = '{
            64'h4450_0000_0000_0000,
            64'hc450_0000_0000_0000,
            bin_scaled(1'b0, 53'd2000000000000001, -1),
            bin_scaled(1'b1, 53'd2000000000000003, -1),
            64'h3fb9_9999_9999_999a,
            64'hbfb9_9999_9999_999a
        };
        foreach (sources[i]) begin
          reg_t source = bin_reg();
          core.push(load_operand(source, fmt, sources[i]));
          pairs.push_back(bin_to(source, fmt, RM_DYNAMIC));
          pairs.push_back(bin_to(source, fmt, RND_W'(rmode)));
          core.push(pairs[pairs.size()-2]);
          core.push(pairs[pairs.size()-1]);
        end
        foreach (images[i]) begin
          pairs.push_back(bin_from(images[i], fmt, RM_DYNAMIC));
          pairs.push_back(bin_from(images[i], fmt, RND_W'(rmode)));
          core.push(pairs[pairs.size()-2]);
          core.push(pairs[pairs.size()-1]);
        end
      end
      core.drain();
      if (core.hung) return;
      if (rmode == 0) per_mode = pairs.size();
    end

    foreach (moved[r]) moved[r] = 0;
    for (int i = 0; i < pairs.size(); i += 2) begin
      vdf_instr dynamic = pairs[i];
      vdf_instr fixed = pairs[i+1];
      vdf_instr even = pairs[i % per_mode];
      if (!dynamic.reported || !fixed.reported) begin
        core.fail($sformatf("no report: %0s", dynamic.describe()));
        continue;
      end
      if (dynamic.result != fixed.result || dynamic.int_result != fixed.int_result ||
          dynamic.flags != fixed.flags)
        wrong++;
      if (dynamic.result != even.result || dynamic.int_result != even.int_result) moved[fixed.rounding]++;
    end
    $display("measure: dynamic rounding, results that differ from roundTiesToEven, %0d %0d %0d %0d by direction",
             moved[1], moved[2], moved[3], moved[4]);
    if (wrong == 0) core.pass();
    else core.fail($sformatf("the model gives %0d dynamic conversions another outcome than the same direction in the field",
                             wrong));
    if (moved[1] > 0 && moved[2] > 0 && moved[3] > 0 && moved[4] > 0) core.pass();
    else core.fail("dynamic rounding: a direction gave no result of its own");
  endtask

  // Flush a conversion in every cycle from its dispatch to its report, and with the conversion kept,
  // the FMA and the conversion behind it.
  task bin_flush_sweep();
    int missed = 0;
    int removed = 0;
    int behind = 0;
    core.push(op(OP_SR_WRITE, FMT_D64_DPD, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0, status_word(3'd0, '0)));
    for (int direction = 0; direction < 2; direction++)
    for (int keep = 0; keep < 2; keep++) begin
      int report = direction == 0 ? BIN_FROM_REPORT : BIN_TO_REPORT;
      for (int offset = 0; offset <= report + 2; offset++) begin
        logic [FMT_W-1:0] fmt = FMT_W'($urandom_range(1));
        logic [RND_W-1:0] rnd = RND_W'($urandom_range(4));
        vdf_instr target;
        vdf_instr partner;
        vdf_instr multiply;
        core.push(load_operand(5'd1, fmt, stim.finite(fmt)));
        core.push(load_operand(5'd2, FMT_D64_DPD, stim.finite(FMT_D64_DPD)));
        core.drain();
        target = direction == 0 ? bin_from(stim.binary64(), fmt, rnd) : bin_to(5'd1, fmt, rnd);
        partner = direction == 0 ? bin_to(5'd1, fmt, rnd) : bin_from(stim.binary64(), fmt, rnd);
        multiply = op(OP_FMA, FMT_D64_DPD, rnd, 5'd2, 5'd2, 5'd3, '0, 5'd2);
        core.push(target);
        core.push(multiply);
        core.push(partner);
        if (direction == 0) core.push(store(target.dst, 1'b0));
        core.set_trigger(target, offset, 1'(keep));
        core.drain();
        if (core.hung) return;
        if (keep == 0 && offset <= report && target.reported) begin
          missed++;
          core.fail($sformatf("a flush %0d cycles after dispatch did not remove %0s", offset, target.describe()));
        end else if (keep == 0 && offset <= report) removed++;
        if (keep == 1 && !target.committed)
          core.fail($sformatf("a flush %0d cycles after dispatch removed the kept %0s", offset, target.describe()));
        if (keep == 1 && !partner.reported) behind++;
      end
    end
    $display("measure: flush sweep, %0d conversions removed from dispatch to report, %0d removed behind a kept one",
             removed, behind);
    if (missed == 0 && behind > 0) core.pass();
    else core.fail("flush sweep: a conversion was not removed where the flush was placed");
  endtask

  task test_bin_random();
    int count = size > 0 ? size : 8000;
    int traps_before;
    int flushes_before;
    int entries_before;
    bin_start();
    calm();
    settle();
    bin_trap_cases();
    bin_dynamic_cases();
    bin_flush_sweep();
    if (core.hung) return;
    traps_before = core.traps;
    flushes_before = core.flushes;
    entries_before = bin_entries;

    lively();
    core.flush_permille = 5;
    settle();
    for (int n = 0; n < count; n++) begin
      if (n % 400 == 0) begin
        logic [FLAG_W-1:0] enables = '0;
        stim.recenter();
        core.commit_delay_max = vdf_stimulus::chance(20) ? 30 : 4;
        core.load_latency_max = vdf_stimulus::chance(20) ? 30 : 12;
        core.st_ready_percent = vdf_stimulus::chance(20) ? 30 : 85;
        // every other block traps on inexact, and a few on other flags as well
        if (n % 800 == 400) enables[FLAG_INEXACT] = 1'b1;
        if (vdf_stimulus::chance(20)) enables |= FLAG_W'($urandom);
        core.push(op(OP_SR_WRITE, FMT_D64_DPD, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0,
                     status_word(3'($urandom_range(4)), enables)));
      end
      core.push(bin_random_instr());
      if (n % 100 == 99) core.run(40);
      if (n == count / 2) core.request_reset(1 + $urandom_range(2));
      bin_keep_short(200);
      if (core.hung) return;
    end
    core.drain();
    $display("measure: %0d traps and %0d flushes in the stream", core.traps - traps_before,
             core.flushes - flushes_before);
    if (core.traps - traps_before > 20 && core.flushes - flushes_before > 20) core.pass();
    else core.fail($sformatf("only %0d traps and %0d flushes", core.traps - traps_before,
                             core.flushes - flushes_before));
    if (bin_entries - entries_before > count / 4) core.pass();
    else core.fail($sformatf("only %0d conversions entered vdf_bin", bin_entries - entries_before));
    bin_unit_summary();
  endtask

  // latency and throughput
  localparam int BIN_ITEM_FMA = 0;
  localparam int BIN_ITEM_FROM = 1;
  localparam int BIN_ITEM_TO = 2;
  localparam int BIN_CB_ENTRIES = 16;

  function int bin_item_latency(int kind);
    case (kind)
      BIN_ITEM_FMA: return 14;
      BIN_ITEM_FROM: return BIN_FROM_REPORT;
      default: return BIN_TO_REPORT;
    endcase
  endfunction

  // Issue cycles of an in-order stream under the booking rules of the interface manual. A
  // conversion takes the array in the fifth to seventh cycle after its issue. The manual gives no
  // array cycle for a decimal64 FMA, but one that can wait up to three cycles behind passes booked
  // there takes the array 2 to 4 cycles after its issue, so the check accepts any of the three and
  // holds every stream to the same one. Round entry and exit follow from the pipe latencies, and a
  // completion-buffer entry is held from issue through the commit cycle, the commit coming one
  // cycle after the report, two per cycle.
  function void bin_booking(int kinds[$], int fma_array, bit with_round, bit with_buffer,
                            output longint issue[$], output int peak);
    bit     array_booked[longint];
    bit     entry_booked[longint];
    bit     exit_booked [longint];
    int     commits     [longint];
    longint commit      [$];
    longint last_commit = 0;
    longint t = 0;
    issue.delete();
    peak = 0;
    foreach (kinds[i]) begin
      longint round_in;
      longint round_out;
      longint report;
      longint done;
      int first = kinds[i] == BIN_ITEM_FMA ? fma_array : 5;
      int passes = kinds[i] == BIN_ITEM_FMA ? 1 : 3;
      int pipe = kinds[i] == BIN_ITEM_FMA ? 8 : BIN_UNIT_CYCLES;
      int rounding = kinds[i] == BIN_ITEM_TO ? BIN_ROUND_B64 : BIN_ROUND_D64;
      int held;
      forever begin
        bit free = 1'b1;
        for (int k = 0; k < passes; k++) if (array_booked.exists(t + first + k)) free = 1'b0;
        if (with_round && (entry_booked.exists(t + pipe) || exit_booked.exists(t + pipe + rounding)))
          free = 1'b0;
        held = 0;
        foreach (commit[j]) if (commit[j] >= t) held++;
        if (with_buffer && held >= BIN_CB_ENTRIES) free = 1'b0;
        if (free) break;
        t++;
      end
      if (held + 1 > peak) peak = held + 1;
      for (int k = 0; k < passes; k++) array_booked[t+first+k] = 1'b1;
      entry_booked[t+pipe] = 1'b1;
      exit_booked[t+pipe+rounding] = 1'b1;
      issue.push_back(t);

      report = t + longint'(bin_item_latency(kinds[i]) - 1);
      done = report + 1 > last_commit ? report + 1 : last_commit;
      while (commits.exists(done) && commits[done] >= NUM_CMT) done++;
      commits[done] = commits.exists(done) ? commits[done] + 1 : 1;
      commit.push_back(done);
      last_commit = done;
      t++;
    end
  endfunction

  function vdf_instr bin_stream_item(int kind, int n);
    reg_t source = reg_t'(1 + n % 8);
    logic [FMT_W-1:0] fmt = source > 4 ? FMT_D64_BID : FMT_D64_DPD;
    case (kind)
      BIN_ITEM_FMA:
      return op(OP_FMA, FMT_D64_DPD, RM_TIES_EVEN, reg_t'(1 + n % 4), reg_t'(1 + (n + 1) % 4),
                reg_t'(16 + n % 16), '0, reg_t'(1 + (n + 2) % 4));
      BIN_ITEM_FROM: return bin_from(stim.binary64(), fmt, RND_W'($urandom_range(4)));
      default: return bin_to(source, fmt, RND_W'($urandom_range(4)));
    endcase
  endfunction

  task bin_stream_operands();
    for (int r = 1; r <= 8; r++) begin
      logic [FMT_W-1:0] fmt = r > 4 ? FMT_D64_BID : FMT_D64_DPD;
      core.push(load_operand(reg_t'(r), fmt, stim.finite(fmt)));
    end
    core.drain();
  endtask

  // entry cycles of a stream into vdf_mul or vdf_bin, relative to its first item
  task bin_run_stream(int kinds[$], output longint offsets[$], output bit complete);
    vdf_instr items[$];
    longint start;
    bin_stream_operands();
    foreach (kinds[i]) begin
      items.push_back(bin_stream_item(kinds[i], i));
      core.push(items[i]);
    end
    core.drain();
    complete = !core.hung;
    offsets.delete();
    foreach (items[i]) begin
      longint entry = kinds[i] == BIN_ITEM_FMA ? bin_mul_entry[items[i].tag] : bin_entry_cycle[items[i].tag];
      if (!items[i].accepted || entry < items[i].accept_cycle) complete = 1'b0;
      if (i == 0) start = entry;
      offsets.push_back(entry - start);
    end
  endtask

  function string bin_kind_text(int kinds[$]);
    string text = "";
    foreach (kinds[i]) text = {text, kinds[i] == BIN_ITEM_FMA ? "F" : kinds[i] == BIN_ITEM_FROM ? "C" : "D"};
    return text;
  endfunction

  int bin_fma_array = -1;

  // measured against the booking rules, with the array-only figure beside it
  task bin_measure_stream(string what, int kinds[$]);
    longint measured[$];
    longint full[$];
    longint array_only[$];
    int peak;
    int unused_peak;
    int matched = -1;
    bit complete;
    int fmas = 0;
    int last = kinds.size() - 1;
    string seen = "";
    bin_run_stream(kinds, measured, complete);
    foreach (kinds[i]) if (kinds[i] == BIN_ITEM_FMA) fmas++;
    if (!complete) begin
      core.fail($sformatf("%0s: the stream did not complete", what));
      return;
    end
    for (int offset = 2; offset <= 4; offset++) begin
      bit same = 1'b1;
      bin_booking(kinds, offset, 1'b1, 1'b1, full, peak);
      foreach (measured[i]) if (measured[i] != full[i] - full[0]) same = 1'b0;
      if (same && matched < 0 && (bin_fma_array < 0 || bin_fma_array == offset)) matched = offset;
    end
    bin_booking(kinds, matched < 0 ? 3 : matched, 1'b1, 1'b1, full, peak);
    bin_booking(kinds, 5, 1'b0, 1'b0, array_only, unused_peak);
    $display("measure: %0s, %0d FMAs and %0d conversions issued in %0d cycles, %0d beyond the array cycles of the conversions",
             what, fmas, kinds.size() - fmas, measured[last] + 1,
             measured[last] - (array_only[last] - array_only[0]));
    $display("measure: %0s, %0d completion-buffer entries at most by the booking rules", what, peak);
    if (matched >= 0) begin
      bin_fma_array = matched;
      $display("measure: %0s, entry cycles as the booking rules give with the FMA array cycle %0d after issue",
               what, matched);
      core.pass();
      return;
    end
    for (int i = 0; i < 24 && i < measured.size(); i++) seen = {seen, $sformatf(" %0d", measured[i])};
    core.fail($sformatf("%0s: stream %0s, entry offsets%0s match the booking rules for no FMA array cycle%0s",
                        what, bin_kind_text(kinds), seen,
                        bin_fma_array < 0 ? "" : $sformatf(" (earlier streams %0d)", bin_fma_array)));
  endtask

  task test_bin_latency();
    vdf_instr multiply;
    int lag;
    int kinds[$];
    bin_start();
    calm();
    core.load_latency_max = 1;
    settle();

    // cycles from entering vdf_round to the report beyond the rounding itself
    core.push(load_operand(5'd1, FMT_D64_DPD, stim.finite(FMT_D64_DPD)));
    core.push(load_operand(5'd2, FMT_D64_DPD, stim.finite(FMT_D64_DPD)));
    core.drain();
    multiply = op(OP_MUL, FMT_D64_DPD, RM_TIES_EVEN, 5'd1, 5'd2, 5'd3);
    core.push(multiply);
    core.drain();
    lag = int'(multiply.report_cycle - bin_mul_exit[multiply.tag]) - BIN_ROUND_D64;
    $display("measure: decimal64 multiply, report %0d cycles after entering vdf_round", lag + BIN_ROUND_D64);

    for (int direction = 0; direction < 2; direction++) begin
      string what = direction == 0 ? "binary64 to decimal64" : "decimal64 to binary64";
      int report_want = direction == 0 ? BIN_FROM_REPORT : BIN_TO_REPORT;
      int round_want = direction == 0 ? BIN_ROUND_D64 : BIN_ROUND_B64;
      int unit_seen[$];
      int round_seen[$];
      int report_seen[$];
      for (int draw = 0; draw < 8; draw++) begin
        logic [FMT_W-1:0] fmt = FMT_W'(draw % 2);
        vdf_instr target;
        int unit_cycles;
        int round_cycles;
        int report_cycles;
        if (direction == 1) begin
          core.push(load_operand(5'd4, fmt, draw < 4 ? stim.finite(fmt) : stim.operand(fmt)));
          core.drain();
          target = bin_to(5'd4, fmt, RND_W'($urandom_range(4)));
        end else target = bin_from(stim.binary64(), fmt, RND_W'($urandom_range(4)));
        core.push(target);
        core.drain();
        if (core.hung) return;
        if (!target.reported || bin_entry_cycle[target.tag] < target.accept_cycle ||
            bin_exit_cycle[target.tag] < bin_entry_cycle[target.tag]) begin
          core.fail($sformatf("%0s: nothing to measure for %0s", what, target.describe()));
          continue;
        end
        unit_cycles = int'(bin_exit_cycle[target.tag] - bin_entry_cycle[target.tag]);
        round_cycles = int'(target.report_cycle - bin_exit_cycle[target.tag]) - lag;
        report_cycles = int'(target.report_cycle - target.accept_cycle);
        if (!(unit_cycles inside {unit_seen})) unit_seen.push_back(unit_cycles);
        if (!(round_cycles inside {round_seen})) round_seen.push_back(round_cycles);
        if (!(report_cycles inside {report_seen})) report_seen.push_back(report_cycles);
        if (unit_cycles == BIN_UNIT_CYCLES && round_cycles == round_want && report_cycles == report_want)
          core.pass();
        else
          core.fail($sformatf(
                    "%0s %0s: %0d cycles in vdf_bin (%0d), %0d in vdf_round (%0d), dispatch to report %0d (%0d)",
                    what, format_words(fmt), unit_cycles, BIN_UNIT_CYCLES, round_cycles, round_want,
                    report_cycles, report_want));
      end
      $display("measure: %0s, %0s cycles in vdf_bin (manual %0d)", what, cvt_join(unit_seen), BIN_UNIT_CYCLES);
      $display("measure: %0s, %0s cycles in vdf_round (expected %0d)", what, cvt_join(round_seen), round_want);
      $display("measure: %0s, dispatch to report %0s cycles (table %0d)", what, cvt_join(report_seen),
               report_want);
    end

    // independent conversions issue one every three cycles
    for (int variant = 0; variant < 3; variant++) begin
      longint offsets[$];
      bit complete;
      int wrong = 0;
      string what = variant == 0 ? "from binary64" : variant == 1 ? "to binary64" : "mixed";
      kinds.delete();
      for (int n = 0; n < 60; n++)
        kinds.push_back(variant == 0 ? BIN_ITEM_FROM : variant == 1 ? BIN_ITEM_TO :
                        coin_flip() ? BIN_ITEM_FROM : BIN_ITEM_TO);
      bin_run_stream(kinds, offsets, complete);
      for (int n = 1; n < offsets.size(); n++)
        if (offsets[n] - offsets[n-1] != longint'(BIN_ISSUE_SPACING)) wrong++;
      $display("measure: independent conversions %0s, %0d conversions entered vdf_bin in %0d cycles, %0.2f cycles apart (manual %0d)",
               what, offsets.size(), offsets[offsets.size()-1] + 1,
               real'(offsets[offsets.size()-1]) / real'(offsets.size() - 1), BIN_ISSUE_SPACING);
      if (complete && wrong == 0) core.pass();
      else core.fail($sformatf("independent conversions %0s: %0d spacings other than %0d", what, wrong,
                               BIN_ISSUE_SPACING));
    end

    // FMAs with conversions: a conversion from binary64 every fourth item takes no round slot that
    // an FMA wants and leaves the buffer below full, so the array alone sets the pace
    kinds.delete();
    for (int n = 0; n < 96; n++) kinds.push_back(n % 4 == 0 ? BIN_ITEM_FROM : BIN_ITEM_FMA);
    bin_measure_stream("FMA stream with every fourth item a conversion from binary64", kinds);

    for (int round = 0; round < 3; round++) begin
      kinds.delete();
      for (int n = 0; n < 96; n++) begin
        int pick = $urandom_range(99);
        kinds.push_back(pick < 12 ? BIN_ITEM_FROM : pick < 20 ? BIN_ITEM_TO : BIN_ITEM_FMA);
      end
      bin_measure_stream($sformatf("random FMA stream %0d with conversions", round), kinds);
      if (core.hung) return;
    end
    bin_unit_summary();
  endtask

  // An FMA stream with a conversion from binary64 in every fourth item must lose no cycle beyond the
  // array cycles that the conversions take.
  task test_bin_fma_mix();
    longint measured[$];
    longint array_only[$];
    int unused_peak;
    int kinds[$];
    int last;
    longint excess;
    bit complete;
    bin_start();
    calm();
    core.load_latency_max = 1;
    settle();
    for (int n = 0; n < 96; n++) kinds.push_back(n % 4 == 0 ? BIN_ITEM_FROM : BIN_ITEM_FMA);
    bin_run_stream(kinds, measured, complete);
    if (!complete) begin
      core.fail("FMA stream with conversions: the stream did not complete");
      return;
    end
    last = kinds.size() - 1;
    bin_booking(kinds, 5, 1'b0, 1'b0, array_only, unused_peak);
    excess = measured[last] - (array_only[last] - array_only[0]);
    $display("measure: FMA stream with every fourth item a conversion from binary64, %0d cycles against %0d for the array cycles alone",
             measured[last] + 1, array_only[last] - array_only[0] + 1);
    if (excess == 0) core.pass();
    else
      core.fail($sformatf("FMA stream with conversions: %0d cycles beyond the array cycles of the conversions",
                          excess));
  endtask

  // Vectors of "opcode format rounding image" lines, each result written as "index image".
  typedef struct {
    int       index;
    vdf_instr ins;
    vdf_instr kept;
  } bin_pending_t;

  task test_bin_accuracy();
    bin_pending_t waiting[$];
    string vectors;
    string results;
    int source;
    int sink;
    int index = 0;
    int written = 0;
    bit more = 1'b1;
    if (!$value$plusargs("vectors=%s", vectors) || !$value$plusargs("results=%s", results)) begin
      core.fail("bin_accuracy needs +vectors= and +results=");
      return;
    end
    source = $fopen(vectors, "r");
    sink   = $fopen(results, "w");
    if (source == 0 || sink == 0) begin
      core.fail($sformatf("cannot open %0s or %0s", vectors, results));
      return;
    end
    bin_start();
    calm();
    core.load_latency_max = 2;
    settle();
    while (!core.hung && (more || core.busy() || waiting.size() > 0)) begin
      while (more && core.upcoming.size() < 12) begin
        int opcode;
        int fmt;
        int rnd;
        int_t image;
        bin_pending_t entry;
        if ($fscanf(source, "%h %d %d %h\n", opcode, fmt, rnd, image) != 4) begin
          more = 1'b0;
          break;
        end
        entry.index = index;
        entry.kept  = null;
        if (opcode == OP_CVT_FROM_B64) begin
          entry.ins  = bin_from(image, FMT_W'(fmt), RND_W'(rnd));
          entry.kept = store(entry.ins.dst, 1'b0);
          core.push(entry.ins);
          core.push(entry.kept);
        end else begin
          reg_t r = reg_t'(1 + index % 15);
          core.push(load_operand(r, FMT_W'(fmt), {64'd0, image}));
          entry.ins = bin_to(r, FMT_W'(fmt), RND_W'(rnd));
          core.push(entry.ins);
        end
        waiting.push_back(entry);
        index++;
      end
      core.step();
      while (waiting.size() > 0) begin
        bin_pending_t entry = waiting[0];
        if (entry.kept != null) begin
          if (!entry.kept.committed || bin_store_cycle[entry.kept.tag] < entry.kept.accept_cycle) break;
          $fdisplay(sink, "%0d %016h", entry.index, bin_store_data[entry.kept.tag][63:0]);
        end else begin
          if (!entry.ins.reported) break;
          $fdisplay(sink, "%0d %016h", entry.index, entry.ins.seen_int);
        end
        void'(waiting.pop_front());
        written++;
      end
      if (!more && !core.busy() && waiting.size() > 0) begin
        core.fail($sformatf("%0d conversions without a result", waiting.size()));
        break;
      end
    end
    $fclose(source);
    $fclose(sink);
    $display("measure: binary64 accuracy shard, %0d vectors, %0d results written", index, written);
    if (written == index && index > 0) core.pass();
    else core.fail($sformatf("%0d of %0d results written", written, index));
  endtask
