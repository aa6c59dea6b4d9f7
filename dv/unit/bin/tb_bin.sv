module tb_bin;

  import vdf_pkg::*;

  localparam int NUM_RMODES = 5;
  localparam int WINDOW_DIGITS = DIGITS_D64 + 2;
  localparam int DRAIN_CYCLES = 40;
  localparam int BIN_W = 128;

  typedef struct {
    string direction;
    int sign;
    int cls;
    int exponent;
    coef_t coef;
    int rmode;
    int gap;
    int flush_at;
    int flush_self;
    logic [63:0] value[NUM_RMODES];
    int value_exp[NUM_RMODES];
    int flags[NUM_RMODES];
  } vector_t;

  typedef struct {
    int index;
    tag_t tag;
    int start;
    int flushed_at;
    cb_idx_t cb_idx;
    reg_t dst;
    logic dst_en;
    logic bid;
    int fail_pass;
    bit error_returned;
  } op_t;

  typedef struct {
    int due;
    int op;
    prod_t prod;
    bit error;
  } product_t;

  logic  clk;
  logic  rst_n;
  logic  flush_valid;
  tag_t  flush_tag;
  logic  in_valid;
  upk_t  upk;
  logic  pass_valid;
  pass_t pass;
  logic  prod_valid;
  prod_t prod;
  logic  prod_error;
  logic  out_valid;
  rnd_t  out_rnd;

  vdf_bin u_bin (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_flush_valid(flush_valid),
      .i_flush_tag  (flush_tag),
      .i_valid      (in_valid),
      .i_upk        (upk),
      .o_pass_valid (pass_valid),
      .o_pass       (pass),
      .i_pass_valid (prod_valid),
      .i_pass_prod  (prod),
      .i_pass_error (prod_error),
      .o_valid      (out_valid),
      .o_rnd        (out_rnd)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  vector_t  vectors         [         $];
  op_t      ops             [         $];
  product_t in_flight       [         $];
  int       cycle;
  int       failed;
  int       checked_b2d;
  int       checked_d2b;
  int       checked_special;
  int       flushed_ops;
  int       back_to_back;
  int       passes_seen;
  int       oldest;
  int       failed_verdicts [BIN_PASSES];

  task automatic fail(string message);
    failed++;
    if (failed <= 30) $display("tb_bin: FAIL cycle %0d: %s", cycle, message);
  endtask

  task automatic load_vectors();
    string path;
    string line;
    int fd;
    int count;
    vector_t v;
    if (!$value$plusargs("vectors=%s", path)) begin
      fail("no +vectors= file given");
      return;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail({"cannot open ", path});
      return;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 2) continue;
      count = $sscanf(
          line,
          "%s %d %d %d %h %d %d %d %d %h %d %d %h %d %d %h %d %d %h %d %d %h %d %d",
          v.direction,
          v.sign,
          v.cls,
          v.exponent,
          v.coef,
          v.rmode,
          v.gap,
          v.flush_at,
          v.flush_self,
          v.value[0],
          v.value_exp[0],
          v.flags[0],
          v.value[1],
          v.value_exp[1],
          v.flags[1],
          v.value[2],
          v.value_exp[2],
          v.flags[2],
          v.value[3],
          v.value_exp[3],
          v.flags[3],
          v.value[4],
          v.value_exp[4],
          v.flags[4]
      );
      if (count != 24) begin
        fail({"bad vector line ", line});
        continue;
      end
      vectors.push_back(v);
    end
    $fclose(fd);
  endtask

  // exact 34-by-17-digit product, as the multiplier returns it
  function automatic prod_t multiply(coef_t a, mul_b_t b);
    int digits[PROD_DIGITS];
    int carry;
    prod_t result;
    foreach (digits[i]) digits[i] = 0;
    for (int i = 0; i < DIGITS; i++) begin
      for (int j = 0; j < MUL_B_DIGITS; j++) digits[i+j] += int'(a[4*i+:4]) * int'(b[4*j+:4]);
    end
    carry = 0;
    for (int i = 0; i < PROD_DIGITS; i++) begin
      digits[i] += carry;
      carry = digits[i] / 10;
      result[4*i+:4] = 4'(digits[i] % 10);
    end
    return result;
  endfunction

  function automatic int lead_digit(rcoef_t coef);
    int lead;
    lead = -1;
    for (int i = 0; i < RND_DIGITS; i++) if (coef[4*i+:4] != 4'd0) lead = i;
    return lead;
  endfunction

  function automatic bit round_up(int rmode, bit sign, bit half, bit above_half, bit odd,
                                  bit inexact);
    case (rmode_e'(rmode))
      RM_TIES_EVEN: return above_half || (half && odd);
      RM_TIES_AWAY: return half || above_half;
      RM_UP: return inexact && !sign;
      RM_DOWN: return inexact && sign;
      default: return 1'b0;
    endcase
  endfunction

  // decimal record rounded to 16 digits in one direction
  function automatic void round_decimal(rnd_t r, int rmode, output logic [63:0] coef,
                                        output int exponent, output int flags);
    int lead;
    int drop;
    logic [3:0] first;
    bit rest;
    bit inexact;
    coef = '0;
    exponent = int'(r.exp);
    lead = lead_digit(r.coef);
    drop = lead + 1 - DIGITS_D64;
    first = '0;
    rest = r.sticky;
    for (int i = 0; i < drop - 1; i++) if (r.coef[4*i+:4] != 4'd0) rest = 1'b1;
    if (drop > 0) first = r.coef[4*(drop-1)+:4];
    inexact = rest || first != 4'd0;
    for (int i = 0; i < DIGITS_D64; i++) begin
      if (i + drop >= 0) coef[4*i+:4] = r.coef[4*(i+drop)+:4];
    end
    exponent += drop;
    if (round_up(
            rmode,
            r.sign,
            first == 4'd5 && !rest,
            first > 4'd5 || (first == 4'd5 && rest),
            coef[0],
            inexact
        )) begin
      bit ripple;
      ripple = 1'b1;
      for (int i = 0; i < DIGITS_D64 && ripple; i++) begin
        if (coef[4*i+:4] == 4'd9) begin
          coef[4*i+:4] = 4'd0;
        end else begin
          coef[4*i+:4] = coef[4*i+:4] + 4'd1;
          ripple = 1'b0;
        end
      end
      if (ripple) begin
        coef = 64'h1000000000000000;
        exponent++;
      end
    end
    flags = inexact ? 1 << FLAG_INEXACT : 0;
  endfunction

  // binary record (N + phi) * 2^exp rounded to binary64 in one direction
  function automatic void round_binary(rnd_t r, int rmode, output logic [63:0] image,
                                       output int flags);
    logic [BIN_W-1:0] n;
    logic [BIN_W-1:0] kept;
    int lead;
    int position;
    int lsb;
    bit half_bit;
    bit rest;
    bit inexact;
    bit tiny;
    n = '0;
    for (int i = RND_DIGITS - 1; i >= 0; i--) n = n * 10 + BIN_W'(r.coef[4*i+:4]);
    lead = -1;
    for (int i = 0; i < BIN_W; i++) if (n[i]) lead = i;
    image = '0;
    flags = 0;
    if (lead < 0) return;
    tiny = int'(r.exp) + lead < B64_EMIN;
    position = tiny ? B64_ETINY - int'(r.exp) : lead - B64_FRAC_W;
    if (position < 1) begin
      image = '1;
      return;
    end
    kept = position >= BIN_W ? '0 : n >> position;
    half_bit = position - 1 < BIN_W ? n[position-1] : 1'b0;
    rest = r.sticky;
    for (int i = 0; i < position - 1 && i < BIN_W; i++) if (n[i]) rest = 1'b1;
    inexact = half_bit || rest;
    lsb = int'(r.exp) + position;
    if (round_up(rmode, r.sign, half_bit && !rest, half_bit && rest, kept[0], inexact)) begin
      kept = kept + 1'b1;
    end
    if (kept == BIN_W'(1) << B64_PREC) begin
      kept = kept >> 1;
      lsb++;
    end
    if (kept < BIN_W'(1) << B64_FRAC_W) begin
      image = kept[63:0];
    end else begin
      image = {1'b0, 11'(lsb + B64_FRAC_W + B64_BIAS), kept[B64_FRAC_W-1:0]};
      if (lsb + B64_FRAC_W > B64_EMAX) begin
        bit toward;
        toward = rmode_e'(rmode) inside {RM_TIES_EVEN, RM_TIES_AWAY} ||
            (rmode_e'(rmode) == RM_UP && !r.sign) || (rmode_e'(rmode) == RM_DOWN && r.sign);
        image = toward ? 64'h7ff0000000000000 : 64'h7fefffffffffffff;
        flags = (1 << FLAG_OVERFLOW) | (1 << FLAG_INEXACT);
      end
    end
    image[63] = r.sign;
    if (inexact) flags |= 1 << FLAG_INEXACT;
    if (tiny && inexact) flags |= 1 << FLAG_UNDERFLOW;
  endfunction

  function automatic string check_record(vector_t v, op_t op, rnd_t r);
    bit b2d;
    b2d = v.direction == "b2d";
    if (r.tag != op.tag || r.cb_idx != op.cb_idx || r.dst != op.dst || r.dst_en != op.dst_en)
      return "routing fields";
    if (r.bid != op.bid || r.rmode != rmode_e'(v.rmode) || r.d128) return "format or direction";
    if (r.kind != (b2d ? KIND_DEC : KIND_BIN)) return "kind";
    if (r.pref_exp != '0 || r.fixed_exp || r.quiet_inexact || r.pass_through || r.data_exc ||
        r.illegal || r.int_val != '0 || r.int_unsigned || r.packed_high)
      return "fields that stay zero";
    if (r.sign != 1'(v.sign) || r.cls != cls_e'(v.cls)) return "sign or class";
    if (cls_e'(v.cls) != CLS_FINITE) begin
      if (r.flags != flags_t'(v.flags[0])) return "flags of a special";
      if (r.sticky || r.exp != '0) return "sticky or exponent of a special";
      if (r.coef != rcoef_t'(v.value[0])) return "payload";
      checked_special++;
      return "";
    end
    if (r.flags != '0) return "flags of a finite value";
    if (b2d && lead_digit(r.coef) != WINDOW_DIGITS - 1) return "window is not 18 digits";
    for (int m = 0; m < NUM_RMODES; m++) begin
      logic [63:0] value;
      int exponent;
      int flags;
      if (b2d) begin
        round_decimal(r, m, value, exponent, flags);
        if (value != v.value[m] || exponent != v.value_exp[m] || flags != v.flags[m]) begin
          return $sformatf(
              "rounding %0d gives %h e%0d flags %0d, expected %h e%0d flags %0d",
              m,
              value,
              exponent,
              flags,
              v.value[m],
              v.value_exp[m],
              v.flags[m]
          );
        end
      end else begin
        round_binary(r, m, value, flags);
        if (value != v.value[m] || flags != v.flags[m]) begin
          return $sformatf(
              "rounding %0d gives %h flags %0d, expected %h flags %0d",
              m,
              value,
              flags,
              v.value[m],
              v.flags[m]
          );
        end
      end
    end
    if (b2d) checked_b2d++;
    else checked_d2b++;
    return "";
  endfunction

  function automatic bit live_at(op_t op, int at);
    return op.flushed_at < 0 || op.flushed_at >= at;
  endfunction

  // outputs of the cycle against the operations in flight
  task automatic check_outputs();
    int pass_owner;
    int record_owner;
    pass_owner   = -1;
    record_owner = -1;
    while (oldest < ops.size() && cycle - ops[oldest].start > BIN_LAT + MUL_LAT_D64) oldest++;
    for (int i = oldest; i < ops.size(); i++) begin
      if (cycle - ops[i].start >= BIN_PASS_FIRST && cycle - ops[i].start < BIN_PASS_FIRST +
          BIN_PASSES && live_at(
              ops[i], cycle
          ))
        pass_owner = i;
      if (cycle - ops[i].start == BIN_LAT && live_at(ops[i], cycle)) record_owner = i;
    end
    if (pass_valid !== (pass_owner >= 0)) begin
      fail($sformatf("pass valid %b, expected %b", pass_valid, pass_owner >= 0));
    end else if (pass_valid) begin
      product_t entry;
      passes_seen++;
      if (pass.tag != ops[pass_owner].tag) fail("pass tag");
      entry.due = cycle + MUL_LAT_D64;
      entry.op = pass_owner;
      entry.prod = multiply(pass.a, pass.b);
      entry.error = cycle - ops[pass_owner].start - BIN_PASS_FIRST == ops[pass_owner].fail_pass;
      in_flight.push_back(entry);
    end
    if (out_valid !== (record_owner >= 0)) begin
      fail($sformatf("record valid %b, expected %b", out_valid, record_owner >= 0));
    end else if (out_valid) begin
      string   why;
      vector_t v;
      v   = vectors[ops[record_owner].index];
      why = check_record(v, ops[record_owner], out_rnd);
      if (out_rnd.check !== 1'b0 || out_rnd.residue !== '0) why = "residue check set";
      if (out_rnd.check_error !== ops[record_owner].error_returned) begin
        why = "pass verdict lost or made up";
      end
      if (why == "" && ops[record_owner].error_returned) begin
        failed_verdicts[ops[record_owner].fail_pass]++;
      end
      if (why != "") begin
        fail($sformatf(
             "%s sign %0d cls %0d %h e%0d: %s (record %h e%0d sticky %0d)",
             v.direction,
             v.sign,
             v.cls,
             v.coef,
             v.exponent,
             why,
             out_rnd.coef,
             int'(out_rnd.exp),
             out_rnd.sticky
             ));
      end
    end
  endtask

  task automatic issue(int index, tag_t tag);
    vector_t v;
    op_t op;
    v = vectors[index];
    op.index = index;
    op.tag = tag;
    op.start = cycle;
    op.flushed_at = -1;
    op.cb_idx = cb_idx_t'($urandom);
    op.dst = reg_t'($urandom);
    op.dst_en = v.direction == "b2d";
    op.bid = 1'($urandom);
    // every fifth conversion gets a failed verdict on one of its passes, the last one included
    op.fail_pass = index % 5 == 1 ? (index / 5) % BIN_PASSES : -1;
    op.error_returned = 1'b0;
    ops.push_back(op);
    upk = '0;
    upk.ctl.tag = tag;
    upk.ctl.cb_idx = op.cb_idx;
    upk.ctl.op = v.direction == "b2d" ? OP_CVT_FROM_B64 : OP_CVT_TO_B64;
    upk.ctl.bid = op.bid;
    upk.ctl.src_bid = op.bid;
    upk.ctl.rmode = rmode_e'(v.rmode);
    upk.ctl.dst_en = op.dst_en;
    upk.ctl.dst = op.dst;
    upk.ctl.imm = int_t'($urandom);
    upk.a.sign = 1'(v.sign);
    upk.a.cls = cls_e'(v.cls);
    upk.a.exp = exp_t'(v.exponent);
    upk.a.coef = v.coef;
    in_valid = 1'b1;
  endtask

  initial begin
    int   next;
    int   wait_cycles;
    int   last_start;
    tag_t next_tag;
    failed = 0;
    cycle = 0;
    checked_b2d = 0;
    checked_d2b = 0;
    checked_special = 0;
    flushed_ops = 0;
    back_to_back = 0;
    passes_seen = 0;
    oldest = 0;
    foreach (failed_verdicts[i]) failed_verdicts[i] = 0;
    rst_n = 1'b0;
    flush_valid = 1'b0;
    flush_tag = '0;
    in_valid = 1'b0;
    upk = '0;
    prod_valid = 1'b0;
    prod = '0;
    prod_error = 1'b0;
    load_vectors();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    next = 0;
    next_tag = tag_t'($urandom);
    wait_cycles = 0;
    last_start = -100;
    while (next < vectors.size() || cycle - last_start <= BIN_LAT + 1) begin
      check_outputs();

      // a new conversion
      in_valid = 1'b0;
      if (next < vectors.size() && cycle - last_start >= vectors[next].gap) begin
        if (cycle - last_start == BIN_PASSES) back_to_back++;
        issue(next, next_tag);
        next_tag   = next_tag + 1'b1;
        last_start = cycle;
        next++;
      end

      // a flush that removes an operation and everything younger, or only what is younger
      flush_valid = 1'b0;
      for (int i = oldest; i < ops.size(); i++) begin
        if (ops[i].flushed_at < 0 && vectors[ops[i].index].flush_at == cycle - ops[i].start) begin
          flush_valid = 1'b1;
          flush_tag   = vectors[ops[i].index].flush_self != 0 ? ops[i].tag : ops[i].tag - 1'b1;
        end
      end
      if (flush_valid) begin
        for (int i = oldest; i < ops.size(); i++) begin
          if (ops[i].flushed_at < 0 && tag_older(flush_tag, ops[i].tag)) begin
            ops[i].flushed_at = cycle;
            if (cycle - ops[i].start < BIN_LAT) flushed_ops++;
          end
        end
      end

      // products of the passes that the multiplier kept, and a verdict that counts only with one
      prod_valid = 1'b0;
      prod = prod_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      prod_error = 1'($urandom);
      while (in_flight.size() > 0 && in_flight[0].due == cycle) begin
        if (live_at(ops[in_flight[0].op], cycle)) begin
          prod_valid = 1'b1;
          prod = in_flight[0].prod;
          prod_error = in_flight[0].error;
          ops[in_flight[0].op].error_returned |= in_flight[0].error;
        end
        void'(in_flight.pop_front());
      end

      @(negedge clk);
      cycle++;
    end

    $display(
        "measure: records checked, binary64 to decimal64 %0d, decimal64 to binary64 %0d, specials %0d",
        checked_b2d, checked_d2b, checked_special);
    $display("measure: flushed in flight %0d, back-to-back starts %0d, passes %0d", flushed_ops,
             back_to_back, passes_seen);
    if (vectors.size() == 0) fail("no vectors");
    if (checked_b2d + checked_d2b + checked_special + flushed_ops != vectors.size())
      fail("some conversions neither completed nor were flushed");
    $display("measure: records with a failed verdict on pass 1 %0d, pass 2 %0d, pass 3 %0d",
             failed_verdicts[0], failed_verdicts[1], failed_verdicts[2]);
    if (flushed_ops == 0 || back_to_back == 0 || checked_special == 0) fail("a scenario never ran");
    foreach (failed_verdicts[i]) if (failed_verdicts[i] == 0) fail("a failed verdict never ran");
    $display("tb_bin: %0d passed, %0d failed",
             failed > vectors.size() ? 0 : vectors.size() - failed, failed);
    if (failed > 0) $fatal(1);
    $finish;
  end

endmodule
