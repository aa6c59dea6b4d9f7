module tb_div;

  import vdf_pkg::*;

  localparam int REF_DIGITS = 40;
  localparam int REF_W = REF_DIGITS * 4;
  localparam int FLUSH_COVER = 1;
  localparam int FLUSH_YOUNGER = 2;
  localparam int DRAIN_CYCLES = 6;
  localparam int TIMEOUT_CYCLES = 20_000;

  typedef logic [REF_W-1:0] ref_t;

  typedef struct {
    string label;
    int op;
    int d128;
    int rmode;
    dec_t a;
    dec_t b;
    int cls;
    int sign;
    int flags;
    int pref;
    int exact;
    int exp;
    ref_t digits;
    int bound;
    int delay;
    int flush_kind;
    int flush_at;
  } vector_t;

  logic clk;
  logic rst_n;
  logic flush_valid;
  tag_t flush_tag;
  logic in_valid;
  upk_t upk;
  logic req;
  logic req_d128;
  logic grant;
  logic out_valid;
  rnd_t out_rnd;

  vdf_div u_div (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_flush_valid(flush_valid),
      .i_flush_tag  (flush_tag),
      .i_valid      (in_valid),
      .i_upk        (upk),
      .o_req        (req),
      .o_req_d128   (req_d128),
      .i_grant      (grant),
      .o_valid      (out_valid),
      .o_rnd        (out_rnd)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  string lines[$];
  int    passed;
  int    failed;
  int    cycle;
  tag_t  next_tag;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(int line, string message);
    failed++;
    if (failed <= 30) $display("tb_div: FAIL vector %0d cycle %0d: %s", line, cycle, message);
  endtask

  task automatic load_vectors();
    string path;
    int fd;
    string line;
    if (!$value$plusargs("vectors=%s", path)) begin
      fail(0, "no +vectors= file given");
      return;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail(0, {"cannot open ", path});
      return;
    end
    while ($fgets(line, fd) > 0) if (line.len() > 1) lines.push_back(line);
    $fclose(fd);
  endtask

  // field order follows the generator's emit
  function automatic int parse_vector(string line, output vector_t v);
    int a_sign, a_cls, a_exp, b_sign, b_cls, b_exp;
    coef_t a_coef, b_coef;
    int count;
    count = $sscanf(
        line,
        "%s %d %d %d %d %d %d %h %d %d %d %h %d %d %d %d %d %d %h %d %d %d %d",
        v.label,
        v.op,
        v.d128,
        v.rmode,
        a_sign,
        a_cls,
        a_exp,
        a_coef,
        b_sign,
        b_cls,
        b_exp,
        b_coef,
        v.cls,
        v.sign,
        v.flags,
        v.pref,
        v.exact,
        v.exp,
        v.digits,
        v.bound,
        v.delay,
        v.flush_kind,
        v.flush_at
    );
    v.a = '{
        sign: a_sign[0],
        cls: cls_e'(a_cls),
        exp: exp_t'(a_exp),
        coef: a_coef,
        noncanon: 1'b0
    };
    v.b = '{
        sign: b_sign[0],
        cls: cls_e'(b_cls),
        exp: exp_t'(b_exp),
        coef: b_coef,
        noncanon: 1'b0
    };
    return count;
  endfunction

  function automatic int digit_count(ref_t value);
    for (int i = REF_DIGITS - 1; i >= 0; i--) if (value[4*i+:4] != 4'd0) return i + 1;
    return 0;
  endfunction

  // strip trailing zeros so two exact values can be compared digit by digit
  function automatic void strip(inout ref_t value, inout int exponent);
    if (value == '0) return;
    while (value[3:0] == 4'd0) begin
      value = value >> 4;
      exponent++;
    end
  endfunction

  task automatic check_value(int line, vector_t v, rnd_t r);
    ref_t coef;
    ref_t truth;
    int   coef_exp;
    int   truth_exp;
    int   shift;
    int   precision;
    precision = v.d128 ? DIGITS : DIGITS_D64;
    coef = REF_W'(r.coef);
    if (digit_count(coef) > precision + 2) fail(line, "record wider than p+2 digits");
    if (!r.sticky) begin
      coef_exp = int'(r.exp);
      truth = v.digits;
      truth_exp = v.exp;
      strip(coef, coef_exp);
      strip(truth, truth_exp);
      if (!v.exact) fail(line, "sticky clear on an inexact result");
      else if (coef != truth || (coef != '0 && coef_exp != truth_exp)) begin
        fail(line, $sformatf(
             "exact value %h e%0d, expected %h e%0d", coef, coef_exp, truth, truth_exp));
      end
      return;
    end
    if (digit_count(coef) < precision + 1) fail(line, "sticky record with fewer than p+1 digits");
    shift = int'(r.exp) - v.exp;
    if (shift < 0 || shift > REF_DIGITS) begin
      fail(line, $sformatf("record exponent %0d against reference %0d", r.exp, v.exp));
      return;
    end
    truth = v.digits >> (4 * shift);
    if (truth != coef) begin
      fail(line, $sformatf("truncated value %h e%0d, expected %h", coef, r.exp, truth));
    end else if (v.exact && (v.digits << (4 * (REF_DIGITS - shift))) == '0) begin
      fail(line, "sticky set on an exact result");
    end
  endtask

  task automatic check_record(int line, vector_t v, rnd_t r, tag_t tag);
    if (r.tag != tag) fail(line, "tag");
    if (r.kind != KIND_DEC || r.d128 != v.d128[0] || r.rmode != rmode_e'(v.rmode)) begin
      fail(line, "control fields");
    end
    if (r.fixed_exp || r.pass_through || r.quiet_inexact || r.illegal) fail(line, "controls");
    if (int'(r.cls) != v.cls) begin
      fail(line, $sformatf("class %0d, expected %0d", r.cls, v.cls));
      return;
    end
    if (int'(r.flags) != v.flags) fail(line, $sformatf("flags %b, expected %0d", r.flags, v.flags));
    if (r.sign != v.sign[0]) fail(line, "sign");
    case (v.cls)
      CLS_QNAN, CLS_SNAN: if (REF_W'(r.coef) != v.digits) fail(line, "payload");
      CLS_ZERO:
      if (int'(r.pref_exp) != v.pref) fail(line, $sformatf("zero exponent %0d", r.pref_exp));
      CLS_FINITE: begin
        if (int'(r.pref_exp) != v.pref) fail(line, $sformatf("preferred exponent %0d", r.pref_exp));
        check_value(line, v, r);
      end
      default: ;
    endcase
  endtask

  task automatic drive_idle();
    in_valid = 1'b0;
    flush_valid = 1'b0;
    grant = 1'b0;
    upk = '0;
  endtask

  task automatic run_vector(int line, vector_t v);
    tag_t tag;
    int   start;
    int   waited;
    int   elapsed;
    int   flushed_at;
    int   failed_before;
    logic done;
    failed_before = failed;
    tag = next_tag;
    next_tag = next_tag + 1'b1;

    @(negedge clk);
    upk = '0;
    upk.ctl.tag = tag;
    upk.ctl.cb_idx = cb_idx_t'($urandom);
    upk.ctl.op = opcode_e'(v.op);
    upk.ctl.d128 = v.d128[0];
    upk.ctl.src_d128 = v.d128[0];
    upk.ctl.bid = 1'($urandom);
    upk.ctl.src_bid = upk.ctl.bid;
    upk.ctl.rmode = rmode_e'(v.rmode);
    upk.ctl.dst_en = 1'b1;
    upk.ctl.dst = reg_t'($urandom);
    upk.a = v.a;
    upk.b = v.b;
    in_valid = 1'b1;
    start = cycle;
    waited = 0;
    flushed_at = -1;
    done = 1'b0;

    // cycle k of the operation is the k-th negedge after the one that raised i_valid
    for (int k = 0; !done; k++) begin
      if (k > 0) begin
        @(negedge clk);
        in_valid = 1'b0;
        flush_valid = 1'b0;
        grant = 1'b0;
        if (out_valid) begin
          elapsed = cycle - start;
          if (flushed_at >= 0) fail(line, "result after a flush");
          else begin
            check_record(line, v, out_rnd, tag);
            if (elapsed - v.delay > v.bound) begin
              fail(line, $sformatf("%0d cycles, bound %0d", elapsed - v.delay, v.bound));
            end
            if (v.label != "-") begin
              $display("measure: %s %0d cycles from i_valid to o_valid", v.label, elapsed);
            end
          end
          done = 1'b1;
        end
      end
      if (!done && flushed_at < 0 && v.flush_kind != 0 && k == v.flush_at) begin
        flush_valid = 1'b1;
        flush_tag   = v.flush_kind == FLUSH_COVER ? tag - 1'b1 : tag + 1'b1;
        if (v.flush_kind == FLUSH_COVER) flushed_at = k;
      end
      #1;
      if (flushed_at >= 0) begin
        if (req) fail(line, "request during or after a flush");
        if (k >= flushed_at + DRAIN_CYCLES) done = 1'b1;
      end else if (req) begin
        if (req_d128 != v.d128[0]) fail(line, "request format");
        if (waited >= v.delay) grant = 1'b1;
        waited++;
      end
      if (k > TIMEOUT_CYCLES + v.bound) begin
        fail(line, "timeout");
        done = 1'b1;
      end
    end
    if (failed == failed_before) passed++;
    drive_idle();
  endtask

  initial begin
    vector_t v;
    int count;
    passed = 0;
    failed = 0;
    cycle = 0;
    next_tag = '0;
    flush_tag = '0;
    drive_idle();
    rst_n = 1'b0;
    load_vectors();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < lines.size(); i++) begin
      count = parse_vector(lines[i], v);
      if (count != 23) begin
        fail(i + 1, "malformed vector line");
        continue;
      end
      run_vector(i + 1, v);
    end
    if (lines.size() == 0) fail(0, "no vectors");
    $display("tb_div: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
