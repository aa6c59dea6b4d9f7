module tb_round;

  import vdf_pkg::*;

  localparam int TIMEOUT_CYCLES = 2_000_000;

  typedef struct {
    res_t res;
    int   line;
  } expect_t;

  logic   clk;
  logic   rst_n;
  logic   flush_valid;
  tag_t   flush_tag;
  logic   in_valid;
  rnd_t   rnd;
  flags_t trap_enables;
  logic   out_valid;
  res_t   out_res;

  vdf_round u_round (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_flush_valid (flush_valid),
      .i_flush_tag   (flush_tag),
      .i_valid       (in_valid),
      .i_rnd         (rnd),
      .i_trap_enables(trap_enables),
      .o_valid       (out_valid),
      .o_res         (out_res)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  string   lines          [$];
  expect_t expected       [int];
  int      dropped        [int];
  tag_t    issued_tags    [$];
  int      passed;
  int      failed;
  int      datapath_traps;
  int      cycle;
  int      next_line;
  int      gap;
  int      reset_left;
  int      flush_distance;
  tag_t    next_tag;

  task automatic fail(string message);
    failed++;
    if (failed <= 20) $display("tb_round: FAIL cycle %0d: %s", cycle, message);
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

  // field order follows the generator's vector_line
  function automatic int parse_record(string line, output rnd_t value, output flags_t enables,
                                      output res_t result);
    logic [2:0] kind, rmode, cls;
    logic d128, bid, sign, sticky, fixed_exp, quiet_inexact, pass_through, data_exc, illegal, trap;
    logic int_unsigned, packed_high;
    logic check, check_error;
    logic [RESIDUE_W-1:0] residue;
    logic [  RCOEF_W-1:0] coef;
    logic [EXP_W-1:0] exponent, pref;
    flags_t flags_in, enable_bits, flags_out;
    logic [INT_W-1:0] int_val;
    logic [DATA_W-1:0] data;
    logic [3:0] cause;
    int count;
    count = $sscanf(
        line,
        "V %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
        kind,
        d128,
        bid,
        rmode,
        sign,
        cls,
        coef,
        sticky,
        exponent,
        pref,
        fixed_exp,
        quiet_inexact,
        pass_through,
        flags_in,
        data_exc,
        illegal,
        int_val,
        int_unsigned,
        packed_high,
        enable_bits,
        data,
        flags_out,
        trap,
        cause,
        check,
        residue,
        check_error
    );
    value = '0;
    value.kind = kind_e'(kind);
    value.d128 = d128;
    value.bid = bid;
    value.rmode = rmode_e'(rmode);
    value.sign = sign;
    value.cls = cls_e'(cls);
    value.coef = coef;
    value.sticky = sticky;
    value.exp = exp_t'(exponent);
    value.pref_exp = exp_t'(pref);
    value.fixed_exp = fixed_exp;
    value.quiet_inexact = quiet_inexact;
    value.pass_through = pass_through;
    value.flags = flags_t'(flags_in);
    value.data_exc = data_exc;
    value.illegal = illegal;
    value.int_val = int_val;
    value.int_unsigned = int_unsigned;
    value.packed_high = packed_high;
    value.check = check;
    value.residue = residue_t'(residue);
    value.check_error = check_error;
    enables = flags_t'(enable_bits);
    result = '0;
    // a binary64 result leaves as an integer result
    result.kind = kind_e'(kind) == KIND_BIN ? KIND_INT : kind_e'(kind);
    result.data = data;
    result.flags = flags_t'(flags_out);
    result.trap = trap;
    result.cause = cause;
    return count;
  endfunction

  function automatic int latency(kind_e kind, logic d128);
    if (kind == KIND_BIN) return RND_LAT_B64;
    return d128 ? RND_LAT_D128 : RND_LAT_D64;
  endfunction

  function automatic logic slot_taken(int exit_cycle);
    return expected.exists(exit_cycle) || dropped.exists(exit_cycle);
  endfunction

  // a record leaves exactly its latency after entry, and nothing leaves without one
  task automatic check_output();
    if (expected.exists(cycle)) begin
      expect_t entry;
      entry = expected[cycle];
      expected.delete(cycle);
      // a datapath trap writes nothing, so its data and flags are not compared
      if (entry.res.cause == CAUSE_DATAPATH) begin
        entry.res.data  = out_res.data;
        entry.res.flags = out_res.flags;
        datapath_traps++;
      end
      if (!out_valid) begin
        fail($sformatf("line %0d: no result", entry.line));
      end else if (out_res !== entry.res) begin
        fail($sformatf(
             "line %0d: got data %h flags %h trap %b cause %0d tag %h",
             entry.line,
             out_res.data,
             out_res.flags,
             out_res.trap,
             out_res.cause,
             out_res.tag
             ));
        $display("tb_round:   expected data %h flags %h trap %b cause %0d tag %h", entry.res.data,
                 entry.res.flags, entry.res.trap, entry.res.cause, entry.res.tag);
      end else begin
        passed++;
      end
    end else if (out_valid !== 1'b0) begin
      fail($sformatf("unexpected result, tag %h", out_res.tag));
    end else if (dropped.exists(cycle)) begin
      passed++;
    end
    if (dropped.exists(cycle)) dropped.delete(cycle);
  endtask

  task automatic drop_younger(tag_t tag);
    int keys[$];
    foreach (expected[key])
      if (key > cycle && tag_older(tag, expected[key].res.tag)) keys.push_back(key);
    foreach (keys[i]) begin
      dropped[keys[i]] = expected[keys[i]].line;
      expected.delete(keys[i]);
    end
  endtask

  task automatic drive_idle();
    in_valid = 1'b0;
    rnd = '0;
    trap_enables = '0;
  endtask

  // directives: V record, G idle cycles, F flush, R reset
  task automatic step();
    string line;
    byte   directive;
    drive_idle();
    flush_valid = 1'b0;
    flush_tag = '0;
    rst_n = 1'b1;
    if (reset_left > 0) begin
      reset_left--;
      rst_n = 1'b0;
      return;
    end
    if (gap > 0) begin
      gap--;
      return;
    end
    if (next_line >= lines.size()) return;
    line = lines[next_line];
    directive = line.getc(0);
    case (directive)
      "G": begin
        void'($sscanf(line, "G %d", gap));
        next_line++;
        return;
      end
      "R": begin
        void'($sscanf(line, "R %d", reset_left));
        next_line++;
        foreach (expected[key]) dropped[key] = expected[key].line;
        expected.delete();
        reset_left--;
        rst_n = 1'b0;
        return;
      end
      "F": begin
        void'($sscanf(line, "F %d", flush_distance));
        next_line++;
        if (next_line < lines.size()) line = lines[next_line];
        flush_valid = 1'b1;
        flush_tag   = issued_tags[issued_tags.size()-1-flush_distance];
      end
      default: ;
    endcase
    if (line.getc(0) == "V") begin
      rnd_t value;
      flags_t enables;
      res_t result;
      int exit_cycle;
      if (parse_record(line, value, enables, result) != 27) begin
        fail($sformatf("line %0d does not parse", next_line + 1));
        next_line++;
      end else begin
        exit_cycle = cycle + latency(value.kind, value.d128);
        if (!slot_taken(exit_cycle)) begin
          value.tag = next_tag;
          value.cb_idx = cb_idx_t'(next_tag);
          value.dst = reg_t'(next_tag);
          value.dst_en = value.kind == KIND_DEC;
          result.tag = value.tag;
          result.cb_idx = value.cb_idx;
          result.dst = value.dst;
          result.dst_en = value.dst_en;
          in_valid = 1'b1;
          rnd = value;
          trap_enables = enables;
          expected[exit_cycle] = '{res: result, line: next_line + 1};
          issued_tags.push_back(next_tag);
          if (issued_tags.size() > 16) void'(issued_tags.pop_front());
          next_tag++;
          next_line++;
        end
      end
    end
    if (flush_valid) drop_younger(flush_tag);
  endtask

  initial begin
    passed = 0;
    failed = 0;
    datapath_traps = 0;
    cycle = 0;
    next_line = 0;
    gap = 0;
    reset_left = 0;
    next_tag = '0;
    load_vectors();
    drive_idle();
    flush_valid = 1'b0;
    flush_tag = '0;
    rst_n = 1'b0;
    repeat (4) begin
      @(negedge clk);
      if (out_valid !== 1'b0) fail("valid during reset");
      else passed++;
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
    $display("tb_round: %0d datapath traps expected", datapath_traps);
    $display("tb_round: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1);
    $finish;
  end

endmodule
