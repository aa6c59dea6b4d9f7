module tb_elem;

  import vdf_pkg::*;

  localparam int TIMEOUT_CYCLES = 400;
  localparam int QUIET_CYCLES = 14;
  localparam int NUM_FUNCS = 4;
  localparam int LIMIT_D64 = ELEM_LAT_D64;
  localparam int LIMIT_D128 = ELEM_LAT_D128;

  typedef struct {
    string op;
    int d128;
    int rmode;
    int sign;
    int cls;
    int exponent;
    coef_t coef;
    string kind;
    coef_t field1;
    int field2;
    coef_t field3;
    int field4;
    int field5;
    int flush_at;
    int nearest_upper;
    int hold;
  } vector_t;

  typedef struct {
    int due;
    tag_t tag;
    prod_t prod;
    bit error;
  } product_t;

  logic  clk;
  logic  rst_n;
  logic  flush_valid;
  tag_t  flush_tag;
  logic  in_valid;
  upk_t  upk;
  logic  announce;
  logic  req;
  logic  req_d128;
  logic  grant;
  logic  out_valid;
  rnd_t  out_rnd;
  logic  borrow_req;
  logic  borrow_grant;
  logic  pass_valid;
  pass_t pass;
  logic  prod_valid;
  prod_t prod;
  logic  prod_error;

  vdf_elem u_elem (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_flush_valid (flush_valid),
      .i_flush_tag   (flush_tag),
      .i_valid       (in_valid),
      .i_upk         (upk),
      .o_announce    (announce),
      .o_req         (req),
      .o_req_d128    (req_d128),
      .i_grant       (grant),
      .o_valid       (out_valid),
      .o_rnd         (out_rnd),
      .o_borrow_req  (borrow_req),
      .i_borrow_grant(borrow_grant),
      .o_pass_valid  (pass_valid),
      .o_pass        (pass),
      .i_pass_valid  (prod_valid),
      .i_pass_prod   (prod),
      .i_pass_error  (prod_error)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  vector_t  vectors         [        $];
  product_t in_flight       [        $];
  int       passed;
  int       failed;
  int       cycle;
  int       worst           [NUM_FUNCS] [2];
  int       refuse_pct;
  tag_t     next_tag;
  bit       trace;
  int       nearest_total;
  int       nearest_correct;
  int       drains;
  int       announced;
  // failed pass verdicts: the pass of each operation that fails, and what came back
  int       fail_pass;
  int       passes_seen;
  bit       error_returned;
  int       error_results;

  task automatic step();
    @(negedge clk);
    cycle++;
  endtask

  task automatic fail(string message);
    failed++;
    if (failed <= 30) $display("tb_elem: FAIL cycle %0d: %s", cycle, message);
  endtask

  // the result register is loaded only by a grant, so it holds between results
  rnd_t held_rnd;
  logic held_valid;
  logic reset_seen = 1'b0;
  logic granted;

  always @(posedge clk) begin
    if (rst_n && held_valid && !granted && out_rnd !== held_rnd)
      fail("o_rnd changed without a grant");
    held_rnd   <= out_rnd;
    held_valid <= rst_n && reset_seen;
    reset_seen <= reset_seen || !rst_n;
    granted    <= req && grant;
  end

  function automatic int func_index(string op);
    case (op)
      "exp": return 0;
      "ln": return 1;
      "log10": return 2;
      default: return 3;
    endcase
  endfunction

  function automatic opcode_e func_opcode(string op);
    case (op)
      "exp": return OP_EXP;
      "ln": return OP_LN;
      "log10": return OP_LOG10;
      default: return OP_EXP10;
    endcase
  endfunction

  task automatic load_vectors();
    string path;
    string line;
    int fd;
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
      if ($sscanf(
              line,
              "%s %d %d %d %d %d %h %s %h %d %h %d %d %d %d %d",
              v.op,
              v.d128,
              v.rmode,
              v.sign,
              v.cls,
              v.exponent,
              v.coef,
              v.kind,
              v.field1,
              v.field2,
              v.field3,
              v.field4,
              v.field5,
              v.flush_at,
              v.nearest_upper,
              v.hold
          ) != 16) begin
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

  // record magnitude cut to p digits: coefficient, exponent, and whether anything was dropped
  // record magnitude rounded to p digits in the record's own direction
  function automatic void round_record(rnd_t value, int p, output coef_t coef, output int exponent,
                                       output bit inexact);
    int lead;
    int drop;
    bit round_up;
    bit away;
    logic [3:0] first_dropped;
    bit rest;
    lead = -1;
    for (int i = 0; i < RND_DIGITS; i++) if (value.coef[4*i+:4] != 4'd0) lead = i;
    inexact = value.sticky;
    coef = '0;
    exponent = int'(value.exp);
    if (lead < 0) return;
    drop = lead + 1 - p;
    first_dropped = '0;
    rest = value.sticky;
    if (drop > 0) begin
      for (int i = 0; i < drop; i++) if (value.coef[4*i+:4] != 4'd0) inexact = 1'b1;
      for (int i = 0; i < drop - 1; i++) if (value.coef[4*i+:4] != 4'd0) rest = 1'b1;
      first_dropped = value.coef[4*(drop-1)+:4];
      coef = coef_t'(value.coef >> (4 * drop));
    end else begin
      coef = coef_t'(value.coef << (4 * -drop));
    end
    exponent += drop;
    // the magnitude moves away from zero under RM_UP for a positive value, RM_DOWN for a negative
    away = value.sign ? value.rmode == RM_DOWN : value.rmode == RM_UP;
    case (value.rmode)
      RM_TIES_EVEN: round_up = first_dropped > 4'd5 || (first_dropped == 4'd5 && (rest || coef[0]));
      RM_TIES_AWAY: round_up = first_dropped >= 4'd5;
      default: round_up = away && inexact;
    endcase
    if (round_up) begin
      logic [4*DIGITS+3:0] wide;
      bit ripple;
      wide   = {4'd0, coef};
      ripple = 1'b1;
      for (int i = 0; i <= DIGITS; i++) begin
        if (ripple && wide[4*i+:4] == 4'd9) begin
          wide[4*i+:4] = 4'd0;
        end else if (ripple) begin
          wide[4*i+:4] = wide[4*i+:4] + 4'd1;
          ripple = 1'b0;
        end
      end
      if (wide[4*p+:4] != 4'd0) begin
        wide = wide >> 4;
        exponent++;
      end
      coef = wide[4*DIGITS-1:0];
    end
  endfunction

  function automatic int adjusted_of(rnd_t value);
    int lead;
    lead = -1;
    for (int i = 0; i < RND_DIGITS; i++) if (value.coef[4*i+:4] != 4'd0) lead = i;
    return int'(value.exp) + lead;
  endfunction

  // compare a record with the expected outcome of its vector
  function automatic string check_record(vector_t v, rnd_t r);
    int p;
    coef_t coef;
    int exponent;
    bit inexact;
    p = v.d128 != 0 ? DIGITS : DIGITS_D64;
    if (r.kind != KIND_DEC) return "kind";
    if (r.d128 != 1'(v.d128) || r.rmode != rmode_e'(v.rmode)) return "control fields";
    case (v.kind)
      "nan": begin
        if (r.cls != CLS_QNAN && r.cls != CLS_SNAN) return "not a NaN";
        if (r.sign != 1'(v.field2)) return "NaN sign";
        if (coef_t'(r.coef) != v.field1) return "NaN payload";
        if (r.flags != flags_t'(v.field5)) return "NaN flags";
      end
      "inf": begin
        if (r.cls != CLS_INF || r.sign != 1'(v.field1)) return "not the infinity";
        if (r.flags != flags_t'(v.field5)) return "infinity flags";
      end
      "zero": begin
        if (r.cls != CLS_ZERO && !(r.cls == CLS_FINITE && r.coef == '0 && !r.sticky))
          return "not a zero";
        if (r.sign != 1'(v.field1) || r.flags != '0) return "zero sign or flags";
      end
      "ovf", "unf": begin
        // an exact power of ten outside the range overflows or underflows in vdf_round as well
        if (r.cls != CLS_FINITE || r.sign || r.flags != '0) return "class";
        if (v.kind == "ovf" && adjusted_of(r) <= (v.d128 != 0 ? 6144 : 384)) return "no overflow";
        if (v.kind == "unf" && adjusted_of(r) >= (v.d128 != 0 ? -6177 : -399))
          return "no underflow";
      end
      default: begin
        if (r.cls != CLS_FINITE) return "class";
        if ((r.flags & ~flags_t'(5'b11000)) != '0) return "flags";
        if (v.kind == "val" && !r.sticky && !r.flags[FLAG_INEXACT]) return "inexact lost";
        if (r.sticky && r.flags != '0) return "flags with sticky";
        if (r.sign != 1'(v.field5)) return "sign";
        round_record(r, p, coef, exponent, inexact);
        if (v.kind == "exact") begin
          if (inexact || coef != v.field1 || exponent != v.field2) return "exact value";
          if (r.flags != '0) return "flags of an exact value";
          if (r.pref_exp != '0) return "preferred exponent";
        end else if (r.rmode == RM_TIES_EVEN) begin
          nearest_total++;
          if (v.nearest_upper != 0 ? coef == v.field3 && exponent == v.field4 :
                                     coef == v.field1 && exponent == v.field2) begin
            nearest_correct++;
          end else if (trace) begin
            $display("tb_elem: not nearest %s %h e%0d, expected upper %0d", v.op, coef, exponent,
                     v.nearest_upper);
          end
        end
        if (v.kind != "exact" && !(coef == v.field1 && exponent == v.field2) &&
                     !(coef == v.field3 && exponent == v.field4)) begin
          return $sformatf("not a neighbour: %h e%0d", coef, exponent);
        end
      end
    endcase
    return "";
  endfunction

  // one operation from issue to result, with the grant, pass and flush models
  task automatic run_vector(vector_t v);
    tag_t tag;
    int start;
    int stalls;
    int elapsed;
    bit done;
    bit flushed;
    bit drain_seen;
    bit drain_flush;
    string why;
    tag = next_tag;
    next_tag = next_tag + 1'b1;

    repeat ($urandom_range(2)) step();
    upk = '0;
    upk.ctl.tag = tag;
    upk.ctl.cb_idx = cb_idx_t'($urandom);
    upk.ctl.op = func_opcode(v.op);
    upk.ctl.d128 = 1'(v.d128);
    upk.ctl.src_d128 = 1'(v.d128);
    upk.ctl.bid = 1'($urandom);
    upk.ctl.src_bid = upk.ctl.bid;
    upk.ctl.rmode = rmode_e'(v.rmode);
    upk.ctl.dst_en = 1'b1;
    upk.ctl.dst = reg_t'($urandom);
    upk.a.sign = 1'(v.sign);
    upk.a.cls = cls_e'(v.cls);
    upk.a.exp = exp_t'(v.exponent);
    upk.a.coef = v.coef;
    in_valid = 1'b1;
    start = cycle;
    if (trace)
      $display(
          "tb_elem: cycle %0d %s d128=%0d x=%s%h e%0d",
          cycle,
          v.op,
          v.d128,
          v.sign != 0 ? "-" : "+",
          v.coef,
          v.exponent
      );
    stalls = 0;
    done = 1'b0;
    flushed = 1'b0;
    drain_seen = 1'b0;
    drain_flush = 1'b0;
    passes_seen = 0;
    error_returned = 1'b0;

    while (!done) begin
      // inputs for this cycle
      flush_valid = v.flush_at >= 0 && cycle - start == v.flush_at && !flushed;
      flush_tag = tag - 1'b1;
      prod_valid = 1'b0;
      prod = '0;
      prod_error = 1'b0;
      for (int i = 0; i < in_flight.size(); i++) begin
        if (flush_valid && tag_older(flush_tag, in_flight[i].tag)) begin
          in_flight.delete(i);
          i--;
        end
      end
      if (in_flight.size() > 0 && in_flight[0].due == cycle) begin
        prod_valid = 1'b1;
        prod = in_flight[0].prod;
        prod_error = in_flight[0].error;
        error_returned |= in_flight[0].error;
        void'(in_flight.pop_front());
      end
      #1;
      grant = req && ($urandom_range(99) < 60 || v.flush_at >= 0);
      // a vector with a hold refuses every borrow request for its first cycles
      borrow_grant = borrow_req && $urandom_range(99) >= refuse_pct && cycle - start >= v.hold;
      if (u_elem.state_r == u_elem.ST_LDRAIN) begin
        drain_seen = 1'b1;
        if (flush_valid) drain_flush = 1'b1;
      end
      if (announce) announced++;
      if (req && !grant) stalls++;
      if (borrow_req && !borrow_grant) stalls++;
      if (flush_valid) begin
        flushed = 1'b1;
        if (req) fail("request kept in the flush cycle");
      end
      if (out_valid) begin
        done = 1'b1;
        elapsed = cycle - start;
        why = check_record(v, out_rnd);
        if (out_rnd.check !== 1'b0 || out_rnd.residue !== '0) why = "residue check set";
        if (out_rnd.check_error !== error_returned) why = "pass verdict lost or made up";
        if (out_rnd.tag != tag) why = "tag";
        if (error_returned && why == "") error_results++;
        if (flushed && v.flush_at < elapsed) why = "result after a flush";
        if (why != "") begin
          fail($sformatf(
               "%s d128=%0d x=%s%h e%0d: %s (record %h e%0d sticky %0d)",
               v.op,
               v.d128,
               v.sign != 0 ? "-" : "+",
               v.coef,
               v.exponent,
               why,
               out_rnd.coef,
               int'(out_rnd.exp),
               int'(out_rnd.sticky)
               ));
        end else begin
          passed++;
        end
        if (elapsed - stalls > worst[func_index(v.op)][v.d128]) begin
          worst[func_index(v.op)][v.d128] = elapsed - stalls;
        end
        if (elapsed - stalls > (v.d128 != 0 ? LIMIT_D128 : LIMIT_D64)) begin
          fail($sformatf("%s d128=%0d took %0d cycles", v.op, v.d128, elapsed - stalls));
        end
      end
      if (flushed && cycle - start > v.flush_at + QUIET_CYCLES) begin
        done = 1'b1;
        passed++;
      end
      if (flushed && cycle - start > v.flush_at && (req || out_valid)) begin
        fail($sformatf("%s flushed at %0d still requests", v.op, v.flush_at));
        done = 1'b1;
      end
      if (flushed && cycle - start > v.flush_at + 1 && (borrow_req || pass_valid)) begin
        fail($sformatf("%s flushed at %0d still borrows", v.op, v.flush_at));
        done = 1'b1;
      end
      if (cycle - start > TIMEOUT_CYCLES) begin
        fail($sformatf("%s d128=%0d timed out", v.op, v.d128));
        done = 1'b1;
      end
      if (done && v.hold > 0) begin
        if (!drain_seen) fail($sformatf("%s d128=%0d never drained", v.op, v.d128));
        else drains++;
        if (v.flush_at >= 0 && !drain_flush) begin
          fail($sformatf("%s d128=%0d flush at %0d outside the drain", v.op, v.d128, v.flush_at));
        end
      end
      step();
      in_valid = 1'b0;
      // passes leave on the cycle after their grant
      if (pass_valid) begin
        product_t entry;
        entry.due   = cycle + MUL_LAT_D64;
        entry.tag   = pass.tag;
        entry.prod  = multiply(pass.a, pass.b);
        entry.error = passes_seen == fail_pass;
        passes_seen++;
        in_flight.push_back(entry);
      end
    end
    grant = 1'b0;
    borrow_grant = 1'b0;
    flush_valid = 1'b0;
  endtask

  // every pass of a finished operation has returned before the next one starts
  task automatic drain_products();
    while (in_flight.size() > 0) begin
      prod_valid = in_flight[0].due == cycle;
      prod = in_flight[0].prod;
      prod_error = prod_valid && in_flight[0].error;
      if (prod_valid) void'(in_flight.pop_front());
      step();
      prod_valid = 1'b0;
      prod_error = 1'b0;
    end
  endtask

  initial begin
    static string names[NUM_FUNCS] = '{"exp", "ln", "log10", "exp10"};
    passed = 0;
    failed = 0;
    cycle = 0;
    next_tag = '0;
    refuse_pct = 30;
    nearest_total = 0;
    nearest_correct = 0;
    drains = 0;
    announced = 0;
    fail_pass = -1;
    error_results = 0;
    trace = $test$plusargs("trace");
    foreach (worst[i, j]) worst[i][j] = 0;
    rst_n = 1'b0;
    flush_valid = 1'b0;
    flush_tag = '0;
    in_valid = 1'b0;
    upk = '0;
    grant = 1'b0;
    borrow_grant = 1'b0;
    prod_valid = 1'b0;
    prod = '0;
    prod_error = 1'b0;
    load_vectors();
    repeat (4) step();
    rst_n = 1'b1;
    step();

    foreach (vectors[i]) begin
      refuse_pct = (i % 3 == 0) ? 0 : 30;
      run_vector(vectors[i]);
      drain_products();
    end

    // A failed verdict on the first or the last pass must reach the record of its operation,
    // and neither a finished nor a flushed operation may pass it on to the next one.
    foreach (vectors[i]) begin
      int passes;
      if (vectors[i].hold == 0 && i % 7 != 0) continue;
      fail_pass = -1;
      run_vector(vectors[i]);
      drain_products();
      passes = passes_seen;
      if (passes == 0) continue;
      fail_pass = 0;
      run_vector(vectors[i]);
      drain_products();
      fail_pass = passes - 1;
      run_vector(vectors[i]);
      drain_products();
    end
    fail_pass = -1;

    foreach (names[f]) begin
      $display("measure: %s decimal64 worst %0d cycles, decimal128 worst %0d cycles", names[f],
               worst[f][0], worst[f][1]);
    end
    $display("measure: roundTiesToEven correctly rounded %0d of %0d", nearest_correct,
             nearest_total);
    if (nearest_correct * 1000 < nearest_total * 999) fail("fewer than 99.9% correctly rounded");
    $display("measure: ln operations through the drain state %0d", drains);
    if (drains < 4) fail("fewer than four drain cases ran");
    $display("measure: announced results %0d", announced);
    $display("measure: records with a failed pass verdict %0d", error_results);
    if (error_results < 8) fail("fewer than eight failed pass verdicts reached a record");
    if (announced == 0) fail("no result was announced");
    if (passed == 0) fail("nothing ran");
    $display("tb_elem: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1);
    $finish;
  end

endmodule
