module tb_mul;

  import vdf_pkg::*;
  import "DPI-C" function void tb_mul_exit(input int code);

  localparam int TIMEOUT_CYCLES = 2_000_000;
  localparam int CHECK_DIGITS = 80;
  localparam int CHECK_W = CHECK_DIGITS * 4;

  typedef struct {
    logic is_pass;
    logic bin_pass;
    int line;
    tag_t tag;
    prod_t prod;
    ctl_t ctl;
    cls_e cls;
    logic sign;
    flags_t flags;
    int pref;
    logic [CHECK_W-1:0] digits;
    int exponent;
    logic more;
  } expect_t;

  logic  clk;
  logic  rst_n;
  logic  flush_valid;
  tag_t  flush_tag;
  logic  in_valid;
  upk_t  upk;
  logic  pass_valid;
  pass_t pass;
  logic  bin_pass_valid;
  pass_t bin_pass;
  logic  out_pass_valid;
  logic  out_bin_pass_valid;
  prod_t out_pass_prod;
  logic  out_pass_error;
  logic  out_valid;
  rnd_t  out_rnd;

  vdf_mul u_mul (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_flush_valid   (flush_valid),
      .i_flush_tag     (flush_tag),
      .i_valid         (in_valid),
      .i_upk           (upk),
      .i_pass_valid    (pass_valid),
      .i_pass          (pass),
      .i_bin_pass_valid(bin_pass_valid),
      .i_bin_pass      (bin_pass),
      .o_pass_valid    (out_pass_valid),
      .o_bin_pass_valid(out_bin_pass_valid),
      .o_pass_prod     (out_pass_prod),
      .o_pass_error    (out_pass_error),
      .o_valid         (out_valid),
      .o_rnd           (out_rnd)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  string   lines               [$];
  expect_t expected            [int];
  int      dropped             [int];
  tag_t    issued_tags         [$];
  int      passed;
  int      failed;
  int      cycle;
  int      next_line;
  int      gap;
  int      flush_distance;
  logic    second_cycle;
  tag_t    next_tag;
  int      last_wide_cycle;

  // traffic seen, printed ahead of the summary
  int      sticky_records;
  int      exact_records;
  int      products;
  int      bin_products;
  int      removed;
  int      wide_pairs;
  int      passes_after_wide;
  int      second_pass_flushes;
  tag_t    last_wide_tag;

  task automatic fail(string message);
    failed++;
    if (failed <= 20) $display("tb_mul: FAIL cycle %0d: %s", cycle, message);
  endtask

  task automatic load_vectors();
    string path;
    int fd;
    string line;
    if (!$value$plusargs("vectors=%s", path)) begin
      fail("no +vectors= file given");
      return;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail({"cannot open ", path});
      return;
    end
    while ($fgets(line, fd) > 0) if (line.len() > 1) lines.push_back(line);
    $fclose(fd);
  endtask

  function automatic int check_digit(logic [CHECK_W-1:0] value, int index);
    if (index < 0 || index >= CHECK_DIGITS) return 0;
    return int'(value[4*index+:4]);
  endfunction

  // The record stands for digits * 10^exponent exactly when sticky is clear. With sticky set the
  // value must lie strictly between coef and coef+1 units of 10^exp, so coef is the value cut
  // below 10^exp and at least one cut digit is nonzero.
  function automatic string value_error(rnd_t record, expect_t entry);
    int shift;
    int lead;
    shift = int'(record.exp) - entry.exponent;
    lead  = 0;
    for (int i = 0; i < RND_DIGITS; i++) if (record.coef[4*i+:4] != 4'd0) lead = i + 1;
    if (!record.sticky && entry.more) return "sticky clear on an inexact value";
    if (!record.sticky && shift > 0) return "sticky clear, exponent above the last nonzero digit";
    if (record.sticky && shift < 1) return "sticky set on a value that the record holds exactly";
    for (int i = 0; i < RND_DIGITS; i++) begin
      if (int'(record.coef[4*i+:4]) != check_digit(entry.digits, i + shift)) begin
        return $sformatf("coefficient digit %0d differs", i);
      end
    end
    for (int j = 0; j < CHECK_DIGITS; j++) begin
      if (j - shift >= RND_DIGITS && check_digit(entry.digits, j) != 0) begin
        return "value wider than the record";
      end
    end
    if (record.sticky && lead <= (record.d128 ? DIGITS : DIGITS_D64)) begin
      return "sticky set with fewer than p+1 digits";
    end
    return "";
  endfunction

  function automatic int digit_sum_mod9(rcoef_t coef);
    int sum;
    sum = 0;
    for (int i = 0; i < RND_DIGITS; i++) sum += int'(coef[4*i+:4]);
    return sum % 9;
  endfunction

  function automatic int significant_digits(rcoef_t coef);
    int count;
    count = 0;
    for (int i = 0; i < RND_DIGITS; i++) if (coef[4*i+:4] != 4'd0) count = i + 1;
    return count;
  endfunction

  function automatic string record_error(rnd_t record, expect_t entry);
    if (record.tag !== entry.ctl.tag || record.cb_idx !== entry.ctl.cb_idx ||
        record.dst_en !== entry.ctl.dst_en || record.dst !== entry.ctl.dst ||
        record.d128 !== entry.ctl.d128 || record.bid !== entry.ctl.bid ||
        record.rmode !== entry.ctl.rmode) begin
      return "control fields not copied";
    end
    if (record.kind !== KIND_DEC || record.fixed_exp || record.quiet_inexact ||
        record.pass_through || record.data_exc || record.illegal) begin
      return "record controls";
    end
    if (record.cls !== entry.cls)
      return $sformatf("class %0d, expected %0d", record.cls, entry.cls);
    if (record.check_error !== 1'b0) return "check error";
    if (record.check !== (entry.cls inside {CLS_FINITE, CLS_ZERO})) return "check bit";
    if (record.check && int'(record.residue) != digit_sum_mod9(record.coef))
      return $sformatf("residue %0d, coefficient %0d", record.residue, digit_sum_mod9(record.coef));
    if (record.check && record.sticky &&
        significant_digits(record.coef) <= (record.d128 ? DIGITS : DIGITS_D64))
      return "sticky below p+1 digits";
    if (record.flags !== entry.flags)
      return $sformatf("flags %h, expected %h", record.flags, entry.flags);
    if (record.sign !== entry.sign) return "sign";
    case (entry.cls)
      CLS_QNAN: begin
        if (record.coef !== entry.digits[RCOEF_W-1:0]) return "NaN payload";
      end
      CLS_ZERO: begin
        if (record.sticky) return "sticky on a zero";
        if (int'(record.pref_exp) != entry.pref) return "preferred exponent";
      end
      CLS_FINITE: begin
        if (int'(record.pref_exp) != entry.pref) return "preferred exponent";
        return value_error(record, entry);
      end
      default: ;
    endcase
    return "";
  endfunction

  function automatic logic slot_taken(int exit_cycle);
    return expected.exists(exit_cycle) || dropped.exists(exit_cycle);
  endfunction

  // a result leaves exactly its latency after entry, and nothing leaves without one
  task automatic check_output();
    if (expected.exists(cycle)) begin
      expect_t entry;
      string   error;
      entry = expected[cycle];
      expected.delete(cycle);
      if (entry.is_pass) begin
        if (out_pass_valid !== !entry.bin_pass || out_bin_pass_valid !== entry.bin_pass ||
            out_valid !== 1'b0) begin
          fail($sformatf("line %0d: no product, or the valid of the other owner", entry.line));
        end else if (out_pass_error !== 1'b0) begin
          fail($sformatf("line %0d: pass verdict failed", entry.line));
        end else if (out_pass_prod !== entry.prod) begin
          fail($sformatf("line %0d: product %h", entry.line, out_pass_prod));
          $display("tb_mul:   expected %h", entry.prod);
        end else begin
          passed++;
          products++;
          if (entry.bin_pass) bin_products++;
        end
      end else if (out_valid !== 1'b1 || out_pass_valid !== 1'b0 ||
                   out_bin_pass_valid !== 1'b0) begin
        fail($sformatf("line %0d: no record", entry.line));
      end else begin
        error = record_error(out_rnd, entry);
        if (error != "") begin
          fail($sformatf("line %0d: %s", entry.line, error));
          $display("tb_mul:   got cls %0d sign %b coef %h sticky %b exp %0d pref %0d flags %h",
                   out_rnd.cls, out_rnd.sign, out_rnd.coef, out_rnd.sticky, out_rnd.exp,
                   out_rnd.pref_exp, out_rnd.flags);
          $display("tb_mul:   expected cls %0d sign %b digits %h exp %0d more %b pref %0d",
                   entry.cls, entry.sign, entry.digits, entry.exponent, entry.more, entry.pref);
        end else begin
          passed++;
          if (out_rnd.sticky) sticky_records++;
          else exact_records++;
        end
      end
    end else if (out_valid !== 1'b0 || out_pass_valid !== 1'b0 || out_bin_pass_valid !== 1'b0) begin
      fail("unexpected result");
    end else if (dropped.exists(cycle)) begin
      passed++;
      removed++;
    end
    if (dropped.exists(cycle)) dropped.delete(cycle);
  endtask

  task automatic drop_younger(tag_t tag);
    int keys[$];
    foreach (expected[key])
      if (key > cycle && tag_older(tag, expected[key].tag)) keys.push_back(key);
    foreach (keys[i]) begin
      dropped[keys[i]] = expected[keys[i]].line;
      expected.delete(keys[i]);
    end
  endtask

  task automatic drive_idle();
    in_valid = 1'b0;
    upk = '0;
    pass_valid = 1'b0;
    pass = '0;
    bin_pass_valid = 1'b0;
    bin_pass = '0;
  endtask

  function automatic dec_t operand(int sign, int cls, int exponent, coef_t coef);
    dec_t value;
    value = '0;
    value.sign = sign[0];
    value.cls = cls_e'(cls);
    value.exp = exp_t'(exponent);
    value.coef = coef;
    return value;
  endfunction

  // field order follows the generator's m_line
  task automatic try_operation(string line);
    int op, d128, bid, rmode, sa, ca, ea, sb, cb, eb, sc, cc, ec;
    int cls, sign, pref, exponent, more;
    coef_t a_coef, b_coef, c_coef;
    logic [FLAG_W-1:0] flags;
    logic [CHECK_W-1:0] digits;
    int exit_cycle;
    expect_t entry;
    if ($sscanf(
            line,
            "M %d %d %d %d %d %d %d %h %d %d %d %h %d %d %d %h %d %d %h %d %h %d %d",
            op,
            d128,
            bid,
            rmode,
            sa,
            ca,
            ea,
            a_coef,
            sb,
            cb,
            eb,
            b_coef,
            sc,
            cc,
            ec,
            c_coef,
            cls,
            sign,
            flags,
            pref,
            digits,
            exponent,
            more
        ) != 23) begin
      fail($sformatf("line %0d does not parse", next_line + 1));
      next_line++;
      return;
    end
    exit_cycle = cycle + (d128 != 0 ? MUL_LAT_D128 : MUL_LAT_D64);
    if (slot_taken(exit_cycle)) return;
    upk = '0;
    upk.ctl.tag = next_tag;
    upk.ctl.cb_idx = cb_idx_t'(next_tag);
    upk.ctl.op = opcode_e'(op);
    upk.ctl.d128 = d128[0];
    upk.ctl.bid = bid[0];
    upk.ctl.src_d128 = d128[0];
    upk.ctl.src_bid = bid[0];
    upk.ctl.rmode = rmode_e'(rmode);
    upk.ctl.dst_en = 1'b1;
    upk.ctl.dst = reg_t'(next_tag);
    upk.a = operand(sa, ca, ea, a_coef);
    upk.b = operand(sb, cb, eb, b_coef);
    upk.c = operand(sc, cc, ec, c_coef);
    in_valid = 1'b1;
    entry = '{
        is_pass: 1'b0,
        bin_pass: 1'b0,
        line: next_line + 1,
        tag: next_tag,
        prod: '0,
        ctl: upk.ctl,
        cls: cls_e'(cls),
        sign: sign[0],
        flags: flags,
        pref: pref,
        digits: digits,
        exponent: exponent,
        more: more[0]
    };
    expected[exit_cycle] = entry;
    second_cycle = d128 != 0;
    if (d128 != 0) begin
      if (cycle == last_wide_cycle + 2) wide_pairs++;
      last_wide_cycle = cycle;
      last_wide_tag   = next_tag;
    end
    issued_tags.push_back(next_tag);
    if (issued_tags.size() > 16) void'(issued_tags.pop_front());
    next_tag++;
    next_line++;
  endtask

  task automatic try_pass(string line);
    coef_t a;
    mul_b_t b;
    prod_t product;
    int exit_cycle;
    expect_t entry;
    logic from_bin;
    from_bin = line.getc(0) == "B";
    if ($sscanf(line.substr(1, line.len() - 1), "%h %h %h", a, b, product) != 3) begin
      fail($sformatf("line %0d does not parse", next_line + 1));
      next_line++;
      return;
    end
    exit_cycle = cycle + MUL_LAT_D64;
    if (slot_taken(exit_cycle)) return;
    if (cycle == last_wide_cycle + 3) passes_after_wide++;
    if (from_bin) begin
      bin_pass_valid = 1'b1;
      bin_pass.tag = next_tag;
      bin_pass.a = a;
      bin_pass.b = b;
      // the other input carries a stale pass, which the select must ignore
      pass.a = ~a;
      pass.b = ~b;
    end else begin
      pass_valid = 1'b1;
      pass.tag = next_tag;
      pass.a = a;
      pass.b = b;
      bin_pass.a = ~a;
      bin_pass.b = ~b;
    end
    entry = '{
        is_pass: 1'b1,
        bin_pass: from_bin,
        line: next_line + 1,
        tag: next_tag,
        prod: product,
        ctl: '0,
        cls: CLS_ZERO,
        sign: 1'b0,
        flags: '0,
        pref: 0,
        digits: '0,
        exponent: 0,
        more: 1'b0
    };
    expected[exit_cycle] = entry;
    issued_tags.push_back(next_tag);
    if (issued_tags.size() > 16) void'(issued_tags.pop_front());
    next_tag++;
    next_line++;
  endtask

  // directives: M operation, P borrowed pass, G idle cycles, F flush
  task automatic step();
    string line;
    byte   directive;
    drive_idle();
    flush_valid = 1'b0;
    flush_tag = '0;
    rst_n = 1'b1;
    if (gap > 0) begin
      gap--;
      return;
    end
    if (next_line >= lines.size()) return;
    line = lines[next_line];
    directive = line.getc(0);
    if (directive == "G") begin
      void'($sscanf(line, "G %d", gap));
      next_line++;
      return;
    end
    if (directive == "F") begin
      void'($sscanf(line, "F %d", flush_distance));
      next_line++;
      if (issued_tags.size() > flush_distance) begin
        flush_valid = 1'b1;
        flush_tag   = issued_tags[issued_tags.size()-1-flush_distance];
      end
      line = next_line < lines.size() ? lines[next_line] : "";
    end
    // the second array cycle of a decimal128 operation takes no input
    if (second_cycle) begin
      second_cycle = 1'b0;
      if (flush_valid && tag_older(flush_tag, last_wide_tag)) second_pass_flushes++;
    end else if (line.len() > 0 && line.getc(0) == "M") begin
      try_operation(line);
    end else if (line.len() > 0 && (line.getc(0) == "P" || line.getc(0) == "B")) begin
      try_pass(line);
    end
    if (flush_valid) drop_younger(flush_tag);
  endtask

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    next_line = 0;
    gap = 0;
    second_cycle = 1'b0;
    next_tag = '0;
    last_wide_cycle = -10;
    sticky_records = 0;
    exact_records = 0;
    products = 0;
    bin_products = 0;
    removed = 0;
    wide_pairs = 0;
    passes_after_wide = 0;
    second_pass_flushes = 0;
    load_vectors();
    drive_idle();
    flush_valid = 1'b0;
    flush_tag = '0;
    rst_n = 1'b0;
    repeat (4) begin
      @(negedge clk);
      if (out_valid !== 1'b0 || out_pass_valid !== 1'b0 || out_bin_pass_valid !== 1'b0) begin
        fail("valid during reset");
      end else begin
        passed++;
      end
    end
    while (cycle < TIMEOUT_CYCLES) begin
      @(negedge clk);
      cycle++;
      check_output();
      if (next_line >= lines.size() && expected.size() == 0 && dropped.size() == 0) break;
      step();
    end
    if (cycle >= TIMEOUT_CYCLES) fail("time-out");
    if (next_line < lines.size()) fail($sformatf("%0d lines not run", lines.size() - next_line));
    if (passed == 0) fail("nothing ran");
    $display("tb_mul: %0d exact and %0d sticky records, %0d products (%0d of vdf_bin), %0d flushed",
             exact_records, sticky_records, products, bin_products, removed);
    $display("tb_mul: %0d decimal128 pairs two cycles apart, %0d passes one cycle behind one",
             wide_pairs, passes_after_wide);
    $display("tb_mul: %0d flushes in the second cycle of a decimal128 operation",
             second_pass_flushes);
    $display("tb_mul: %0d passed, %0d failed", passed, failed);
    tb_mul_exit(failed > 0 ? 1 : 0);
  end

endmodule
