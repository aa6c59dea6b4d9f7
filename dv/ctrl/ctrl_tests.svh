  typedef struct {
    int mem_pct;
    int store_pct;
    int wide_pct;
    int w_add;
    int w_cmp;
    int w_mul;
    int w_cvt;
    int w_div;
    int w_elem;
    int w_status;
    int w_illegal;
    int w_bin;
    int src_lo;
    int src_hi;
    int dst_lo;
    int dst_hi;
    int d128_pct;
    int bid_pct;
    int dyn_pct;
    int enables_pct;
  } mix_t;

  mix_t mix;

  typedef struct {
    logic [OPC_W-1:0] opcode;
    logic [FMT_W-1:0] fmt;
    int latency;
  } latency_case_t;

  string test_name;
  int seq_next;
  int commit_delay_default;

  localparam logic [OPC_W-1:0] ADD_OPS[11] = '{
      OP_ADD,
      OP_SUB,
      OP_MIN,
      OP_MAX,
      OP_QUANT,
      OP_RESCALE,
      OP_RINT,
      OP_RINTX,
      OP_COPY,
      OP_NEG,
      OP_ABS
  };
  localparam logic [OPC_W-1:0] CVT_OPS[11] = '{
      OP_CVT_D64DPD,
      OP_CVT_D64BID,
      OP_CVT_D128DPD,
      OP_CVT_D128BID,
      OP_CVT_FROM_S64,
      OP_CVT_FROM_U64,
      OP_CVT_TO_S64,
      OP_CVT_TO_U64,
      OP_CVT_FROM_PACKED,
      OP_CVT_TO_PACKED_LO,
      OP_CVT_TO_PACKED_HI
  };
  localparam logic [OPC_W-1:0] ELEM_OPS[4] = '{OP_EXP, OP_LN, OP_LOG10, OP_EXP10};
  localparam logic [OPC_W-1:0] DIV_OPS[3] = '{OP_DIV, OP_SQRT, OP_REM};
  localparam logic [OPC_W-1:0] BIN_OPS[2] = '{OP_CVT_FROM_B64, OP_CVT_TO_B64};

  // wait of a divide or unannounced elementary result for its round slots, decimal64 and
  // decimal128
  localparam int LATE_WAIT_MAX[2] = '{21, 20};
  localparam logic [OPC_W-1:0] UNDEFINED_OPS[8] = '{
      6'h07,
      6'h13,
      6'h17,
      6'h1c,
      6'h2b,
      6'h2f,
      6'h32,
      6'h3f
  };

  // number the item so a test can find its dispatch and report cycles
  function automatic void add(ref instr_t in);
    in.seq = seq_next++;
    prog.push_back(in);
  endfunction

  function automatic void add_new(instr_t in);
    add(in);
  endfunction

  // tests act after the sample phase, so the next cycle sees their changes whole
  task automatic tick();
    @(posedge clk);
    #8;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) tick();
  endtask

  function automatic instr_t blank();
    /* verilator no_inline_task */
    instr_t in;
    in.mem = 1'b0;
    in.store = 1'b0;
    in.wide = 1'b0;
    in.mem_reg = '0;
    in.ld_data = '0;
    in.ld_delay = 0;
    in.ld_due = 0;
    in.opcode = OP_ADD;
    in.fmt = FMT_D64_DPD;
    in.rnd = RM_TIES_EVEN;
    for (int i = 0; i < NUM_SRC; i++) begin
      in.src[i] = '0;
      in.opnd[i] = '0;
      in.opnd_known[i] = 1'b0;
      in.producer[i] = -1;
    end
    in.dst = '0;
    in.imm = '0;
    in.gap = 0;
    in.seq = -1;
    in.mark = 1'b0;
    in.tag = '0;
    in.disp_cycle = 0;
    in.illegal = 1'b0;
    in.d128 = 1'b0;
    in.bid = 1'b0;
    in.kind = KIND_NONE;
    in.dst_en = 1'b0;
    in.rmode = '0;
    in.exp_imm = '0;
    in.used = '0;
    in.value = '0;
    in.value_known = 1'b0;
    in.cause = CAUSE_NONE;
    in.doomed = 1'b0;
    in.allocated = 1'b0;
    in.alloc_cycle = 0;
    in.cb_idx = '0;
    in.issued = 1'b0;
    in.iss_cycle = 0;
    in.data_in = 1'b0;
    in.data_cycle = 0;
    in.done = 1'b0;
    in.done_cycle = 0;
    in.rep_trap = 1'b0;
    in.rep_cause = CAUSE_NONE;
    return in;
  endfunction

  function automatic instr_t mk_op(logic [OPC_W-1:0] opcode, logic [FMT_W-1:0] fmt,
                                   logic [RND_W-1:0] rnd, int a, int b, int c, int dst,
                                   int_t imm = '0, int gap = 0);
    /* verilator no_inline_task */
    instr_t in;
    in = blank();
    in.opcode = opcode;
    in.fmt = fmt;
    in.rnd = rnd;
    in.src[0] = reg_t'(a);
    in.src[1] = reg_t'(b);
    in.src[2] = reg_t'(c);
    in.dst = reg_t'(dst);
    in.imm = imm;
    in.gap = gap;
    return in;
  endfunction

  function automatic instr_t mk_load(int register_index, bit wide, int gap = 0);
    /* verilator no_inline_task */
    instr_t in;
    in = blank();
    in.mem = 1'b1;
    in.wide = wide;
    in.mem_reg = reg_t'(register_index);
    in.ld_data = {$urandom, $urandom, $urandom, $urandom};
    in.gap = gap;
    return in;
  endfunction

  function automatic instr_t mk_store(int register_index, bit wide, int gap = 0);
    /* verilator no_inline_task */
    instr_t in;
    in = blank();
    in.mem = 1'b1;
    in.store = 1'b1;
    in.wide = wide;
    in.mem_reg = reg_t'(register_index);
    in.gap = gap;
    return in;
  endfunction

  function automatic int_t rand_status(bit enable_traps);
    /* verilator no_inline_task */
    int_t value;
    value = {$urandom, $urandom} & SR_MASK;
    value[SR_RMODE_LSB+:3] = 3'($urandom_range(4));
    value[SR_ENABLES_LSB+:FLAG_W] = enable_traps ? FLAG_W'(1 << $urandom_range(FLAG_W - 1)) : '0;
    return value;
  endfunction

  function automatic int pick(int range_lo, int range_hi);
    /* verilator no_inline_task */
    return range_lo + int'($urandom_range(range_hi - range_lo));
  endfunction

  function automatic instr_t rand_illegal();
    /* verilator no_inline_task */
    instr_t in;
    case ($urandom_range(
        3
    ))
      0:
      in = mk_op(
          UNDEFINED_OPS[$urandom_range(
              7
          )],
          3'($urandom_range(
              3
          )),
          3'd0,
          pick(
              0, 31
          ),
          pick(
              0, 31
          ),
          pick(
              0, 31
          ),
          pick(
              0, 31)
      );
      1:
      in = mk_op(OP_ADD, 3'($urandom_range(7, 4)), 3'd0, pick(0, 31), pick(0, 31), 0, pick(0, 31));
      2:
      in = mk_op(OP_ADD, FMT_D64_DPD, 3'($urandom_range(6, 5)), pick(0, 31), pick(0, 31), 0,
                 pick(0, 31));
      default: begin
        in = mk_op(OP_SR_WRITE, FMT_D64_DPD, 3'd0, 0, 0, 0, 0, rand_status(1'b0));
        in.imm[SR_RMODE_LSB+:3] = 3'($urandom_range(7, 5));
      end
    endcase
    return in;
  endfunction

  function automatic instr_t rand_instr(mix_t weights);
    /* verilator no_inline_task */
    instr_t in;
    int total;
    int draw;
    logic [OPC_W-1:0] opcode;
    logic [FMT_W-1:0] fmt;
    logic [RND_W-1:0] rnd;

    if (int'($urandom_range(99)) < weights.mem_pct) begin
      if (int'($urandom_range(99)) < weights.store_pct)
        return mk_store(
            pick(weights.src_lo, weights.src_hi), int'($urandom_range(99)) < weights.wide_pct
        );
      return mk_load(
          pick(weights.dst_lo, weights.dst_hi), int'($urandom_range(99)) < weights.wide_pct
      );
    end

    total = weights.w_add + weights.w_cmp + weights.w_mul + weights.w_cvt + weights.w_div + weights.w_elem +
          weights.w_status + weights.w_illegal + weights.w_bin;
    draw = int'($urandom_range(total - 1));
    fmt = {
      1'b0, int'($urandom_range(99)) < weights.d128_pct, int'($urandom_range(99)) < weights.bid_pct
    };
    rnd = int'($urandom_range(99)) < weights.dyn_pct ? RM_DYNAMIC : 3'($urandom_range(4));

    if ((draw -= weights.w_add) < 0) opcode = ADD_OPS[$urandom_range(10)];
    else if ((draw -= weights.w_cmp) < 0) opcode = $urandom_range(1) != 0 ? OP_CMPQ : OP_CMPS;
    else if ((draw -= weights.w_mul) < 0) opcode = $urandom_range(1) != 0 ? OP_MUL : OP_FMA;
    else if ((draw -= weights.w_cvt) < 0) opcode = CVT_OPS[$urandom_range(10)];
    else if ((draw -= weights.w_div) < 0) opcode = DIV_OPS[$urandom_range(2)];
    else if ((draw -= weights.w_elem) < 0) opcode = ELEM_OPS[$urandom_range(3)];
    else if ((draw -= weights.w_bin) < 0) opcode = BIN_OPS[$urandom_range(1)];
    else if ((draw -= weights.w_status) < 0) begin
      if ($urandom_range(1) != 0)
        return mk_op(
            OP_SR_READ, FMT_D64_DPD, RM_TIES_EVEN, 0, 0, 0, pick(weights.dst_lo, weights.dst_hi)
        );
      return mk_op(
          OP_SR_WRITE,
          FMT_D64_DPD,
          RM_TIES_EVEN,
          0,
          0,
          0,
          0,
          rand_status(
              int'($urandom_range(99)) < weights.enables_pct)
      );
    end else begin
      return rand_illegal();
    end

    in = mk_op(
        opcode,
        fmt,
        rnd,
        pick(
            weights.src_lo, weights.src_hi
        ),
        pick(
            weights.src_lo, weights.src_hi
        ),
        pick(
            weights.src_lo, weights.src_hi
        ),
        pick(
            weights.dst_lo, weights.dst_hi
        ),
        {
          $urandom, $urandom
        }
    );
    return in;
  endfunction

  function automatic mix_t base_mix();
    mix_t base;
    base.mem_pct = 35;
    base.store_pct = 30;
    base.wide_pct = 50;
    base.w_add = 8;
    base.w_cmp = 1;
    base.w_mul = 4;
    base.w_cvt = 2;
    base.w_div = 0;
    base.w_elem = 0;
    base.w_status = 0;
    base.w_illegal = 0;
    base.w_bin = 0;
    base.src_lo = 0;
    base.src_hi = 31;
    base.dst_lo = 0;
    base.dst_hi = 31;
    base.d128_pct = 30;
    base.bid_pct = 40;
    base.dyn_pct = 20;
    base.enables_pct = 0;
    return base;
  endfunction

  function automatic void default_knobs();
    cmt_delay = commit_delay_default;
    cmt_idle_pct = 0;
    commit_hold = 1'b0;
    flush_pct = 0;
    st_ready_pct = 100;
    disp_idle_pct = 0;
    ld_min = 1;
    ld_max = 8;
    ld_stray_pct = 0;
    borrow_pct = 0;
    borrow_force_cycle = -1;
    late_min = 10;
    late_max = 44;
    late_latency = '{-1, -1};
    elem_pass_pct = 70;
    mix = base_mix();
  endfunction

  task automatic wait_drain(int limit = 40000);
    int start;
    start = cycle;
    while ((prog.size() > 0 || rob.size() > 0 || st_q.size() > 0) && !hung &&
             cycle - start < limit) begin
      tick();
    end
    check(prog.size() == 0 && rob.size() == 0 && st_q.size() == 0, $sformatf(
          "drain: %0d to dispatch, %0d in flight, %0d stores left",
          prog.size(),
          rob.size(),
          st_q.size()
          ));
    wait_cycles(40);
  endtask

  task automatic wait_complete(int limit = 2000);
    int start;
    bit all;
    start = cycle;
    do begin
      tick();
      all = prog.size() == 0;
      foreach (rob[i]) all = all && complete(rob[i]);
    end while (!all && cycle - start < limit);
    check(all, "every operation in flight completed while commit was held");
  endtask

  task automatic preload();
    for (int r = 0; r < NUM_REGS; r++) add_new(mk_load(r, 1'b1));
    wait_drain();
  endtask

  task automatic dump_registers();
    for (int r = 0; r < NUM_REGS; r++) add_new(mk_store(r, 1'b1));
    wait_drain();
  endtask

  task automatic run_random(int count, int limit = 200000);
    for (int i = 0; i < count; i++) begin
      while (prog.size() > 64 && !hung) tick();
      add_new(rand_instr(mix));
    end
    wait_drain(limit);
  endtask

  // at an idle machine, dispatch the next item at a known cycle
  function automatic int plan_dispatch(ref instr_t in, input int ahead);
    in.gap = cycle - last_disp_cycle + ahead;
    return last_disp_cycle + in.gap;
  endfunction

  function automatic void expect_latency(int seq, int latency, string what);
    check(seq_disp.exists(seq) && seq_report.exists(seq
          ) && seq_report[seq] - seq_disp[seq] == latency, $sformatf(
          "%s: dispatch to report %0d cycles, expected %0d",
          what,
          (seq_disp.exists(
              seq
          ) && seq_report.exists(
              seq
          )) ? seq_report[seq] - seq_disp[seq] : -1,
          latency
          ));
  endfunction

  // a consumer waiting at the IQ head issues in the cycle its producer completes
  task automatic directed_bypass();
    for (int rep = 0; rep < 4; rep++) begin
      instr_t load;
      instr_t user;
      instr_t producer;
      instr_t consumer;
      logic [FMT_W-1:0] fmt;
      fmt = rep[0] ? FMT_D128_DPD : FMT_D64_DPD;

      load = mk_load(5, rep[1]);
      load.ld_delay = 6 + rep;
      user = mk_op(OP_ADD, FMT_D64_DPD, RM_TIES_EVEN, 5, 1, 0, 6);
      add(load);
      add(user);
      wait_drain();
      check(seq_data.exists(load.seq) && seq_report.exists(user.seq
            ) && seq_report[user.seq] == seq_data[load.seq] + PIPE_BASE + ADD_LAT_D64 + RND_LAT_D64,
            $sformatf(
            "add waiting on a load reported %0d cycles after the load data, expected %0d",
            seq_report[user.seq] - seq_data[load.seq],
            PIPE_BASE + ADD_LAT_D64 + RND_LAT_D64
            ));

      producer = mk_op(rep[1] ? OP_FMA : OP_ADD, fmt, RM_TIES_EVEN, 1, 2, 3, 7);
      consumer = mk_op(OP_ADD, FMT_D64_DPD, RM_TIES_EVEN, 7, 3, 0, 8);
      add(producer);
      add(consumer);
      wait_drain();
      check(seq_report.exists(producer.seq) && seq_report.exists(consumer.seq
            ) && seq_report[consumer.seq] ==
                seq_report[producer.seq] + PIPE_BASE + ADD_LAT_D64 + RND_LAT_D64,
            $sformatf(
            "add waiting on a result reported %0d cycles after it, expected %0d",
            seq_report[consumer.seq] - seq_report[producer.seq],
            PIPE_BASE + ADD_LAT_D64 + RND_LAT_D64
            ));
    end
  endtask

  // dependent chains through the CB, the LSQ and both bypasses
  task automatic test_chains();
    preload();
    directed_bypass();
    mix.src_lo = 0;
    mix.src_hi = 5;
    mix.dst_lo = 0;
    mix.dst_hi = 5;
    mix.mem_pct = 40;
    mix.store_pct = 25;
    ld_max = 10;
    st_ready_pct = 80;
    disp_idle_pct = 10;
    cmt_idle_pct = 10;
    run_random(3000);
    dump_registers();
    check(cov_src_rf > 0, "a source came from the register file");
    check(cov_src_cb > 0, "a source came from CB data");
    check(cov_src_round > 0, "a source was bypassed from the round output");
    check(cov_src_lsq > 0, "a source came from LSQ data");
    check(cov_src_ldport > 0, "a source was bypassed from the load-data port");
    $display("sources: rf %0d, cb %0d, round bypass %0d, lsq %0d, load bypass %0d", cov_src_rf,
             cov_src_cb, cov_src_round, cov_src_lsq, cov_src_ldport);
  endtask

  // many writers of one register, with readers and stores between them
  task automatic test_waw();
    preload();
    mix.src_lo = 5;
    mix.src_hi = 8;
    mix.dst_lo = 7;
    mix.dst_hi = 7;
    mix.mem_pct = 40;
    mix.store_pct = 35;
    mix.w_cvt = 3;
    run_random(1500);
    cmt_delay = 2;
    run_random(500);
    dump_registers();
    check(cov_waw_pair > 0, "both commit lanes wrote one register in one cycle");
  endtask

  // IQ, CB and LSQ full together while commit is held
  task automatic test_full();
    preload();
    commit_hold = 1'b1;
    for (int k = 0; k < 16; k++) begin
      add_new(mk_op(OP_ADD, FMT_D64_DPD, RM_TIES_EVEN, k % 8, (k + 3) % 8, 0, 16 + k));
      add_new(mk_load(8 + k % 8, k % 2 != 0));
    end
    for (int k = 0; k < 12; k++)
      add_new(mk_op(OP_FMA, FMT_D128_DPD, RM_TIES_EVEN, k % 8, 2, 3, 24 + k % 8));
    for (int k = 0; k < 4; k++) add_new(mk_load(9, 1'b1));
    max_ops_live  = 0;
    max_mem_live  = 0;
    cov_both_full = 0;
    wait_cycles(150);
    check(max_ops_live == OP_CAPACITY, $sformatf(
          "operation lane took %0d before stalling, expected %0d", max_ops_live, OP_CAPACITY));
    check(max_mem_live == LSQ_DEPTH, $sformatf(
          "memory lane took %0d before stalling, expected %0d", max_mem_live, LSQ_DEPTH));
    check(cov_both_full > 0, "both lanes stalled in one cycle");
    commit_hold = 1'b0;
    wait_drain();
    dump_registers();
  endtask

  // flush at every cycle offset from a reference dispatch
  task automatic test_flush_sweep();
    preload();
    mix.src_lo = 0;
    mix.src_hi = 7;
    mix.dst_lo = 0;
    mix.dst_hi = 7;
    mix.mem_pct = 40;
    ld_max = 6;
    for (int keep = 0; keep < 2; keep++) begin
      for (int offset = 0; offset <= 24; offset++) begin
        instr_t head;
        int planned;
        tag_t head_tag;
        head = mk_op(OP_ADD, FMT_D64_DPD, RM_TIES_EVEN, 1, 2, 0, 3);
        planned = plan_dispatch(head, 4);
        head_tag = next_tag;
        add(head);
        for (int k = 0; k < 40; k++) add_new(rand_instr(mix));
        while (cycle < planned + offset - 1) tick();
        force_flush_tag = keep != 0 ? head_tag : head_tag - 1'b1;
        force_flush = 1'b1;
        wait_drain();
        check(seq_disp.exists(head.seq) && seq_disp[head.seq] == planned,
              "flush reference dispatched in its planned cycle");
      end
    end
    check(cov_flush_result > 0, "a flush met a result of a flushed tag");
    check(cov_flush_dispatch > 0, "a flush met a dispatch");
    check(cov_flush_commit > 0, "a flush met a commit");
    $display("flushes %0d: with result %0d, with dispatch %0d, with commit %0d", cov_flush,
             cov_flush_result, cov_flush_dispatch, cov_flush_commit);
    dump_registers();
  endtask

  // reset alone in mid-traffic, with transfers in the first cycle after it
  task automatic test_reset();
    preload();
    mix.src_lo = 0;
    mix.src_hi = 9;
    mix.dst_lo = 0;
    mix.dst_hi = 9;
    flush_pct = 2;
    st_ready_pct = 70;
    for (int length = 1; length <= 3; length++) begin
      instr_t first_load;
      instr_t first_op;
      for (int i = 0; i < 60; i++) add_new(rand_instr(mix));
      wait_cycles(25 + 7 * length);
      for (int k = 0; k < 200 && rob.size() == 0; k++) begin
        add_new(rand_instr(mix));
        tick();
      end
      check(rob.size() > 0, "traffic in flight when reset is applied");
      // these are offered through the reset and must be taken in the first cycle after it
      prog.delete();
      first_load = mk_load(0, 1'b1);
      first_op   = mk_op(OP_ADD, FMT_D128_DPD, RM_TIES_EVEN, 0, 0, 0, 1);
      add(first_load);
      add(first_op);
      reset_left = length;
      wait_cycles(length + 3);
      check(seq_disp.exists(first_load.seq
            ) && seq_disp[first_load.seq] == reset_exit_cycle && seq_disp.exists(first_op.seq
            ) && seq_disp[first_op.seq] == reset_exit_cycle, $sformatf(
            "load and operation offered across a %0d-cycle reset not accepted in the first cycle after it",
            length
            ));
      wait_drain();
      preload();
      for (int i = 0; i < 100; i++) add_new(rand_instr(mix));
      wait_drain();
    end
    flush_pct = 0;
    dump_registers();
  endtask

  // everything at once from random initial state
  task automatic test_random();
    preload();
    mix.src_lo = 0;
    mix.src_hi = 11;
    mix.dst_lo = 0;
    mix.dst_hi = 11;
    mix.w_div = 1;
    mix.w_elem = 1;
    mix.w_status = 1;
    mix.w_illegal = 1;
    mix.enables_pct = 30;
    flush_pct = 2;
    st_ready_pct = 60;
    cmt_idle_pct = 15;
    disp_idle_pct = 10;
    ld_max = 20;
    ld_stray_pct = 5;
    for (int round = 0; round < 3; round++) begin
      cmt_delay = 1 + round;
      run_random(2500);
    end
    add_new(mk_op(OP_SR_WRITE, FMT_D64_DPD, RM_TIES_EVEN, 0, 0, 0, 0, '0));
    flush_pct = 0;
    dump_registers();
    check(cov_trap > 0, "traps were taken");
    check(elem_passes > 0, "borrowed passes were granted");
    check(elem_announced > 0, "elementary results were announced");
    check(late_grants > 0, "divide and elementary results were granted");
    $display("traps %0d, flushes %0d, borrowed passes %0d", cov_trap, cov_flush, elem_passes);
    $display("announced results %0d, %0d granted late, the latest %0d cycles after the request",
             elem_announced, elem_announce_late, elem_announce_worst);
  endtask

  // flush around the cycle a divide or elementary result finishes
  task automatic test_late_flush();
    preload();
    late_min = 12;
    late_max = 12;
    for (int unit = 0; unit < 2; unit++) begin
      for (int keep = 0; keep < 2; keep++) begin
        for (int offset = -3; offset <= 3; offset++) begin
          instr_t late;
          int planned;
          tag_t late_tag;
          late = mk_op(unit == 0 ? OP_DIV : OP_EXP, offset[0] ? FMT_D128_DPD : FMT_D64_DPD,
                       RM_TIES_EVEN, 1, 2, 0, 9);
          planned = plan_dispatch(late, 4);
          late_tag = next_tag;
          add(late);
          for (int k = 0; k < 12; k++)
            add_new(mk_op(k % 2 != 0 ? OP_FMA : OP_ADD, FMT_D64_DPD, RM_TIES_EVEN, k % 8,
                          (k + 1) % 8, (k + 2) % 8, 10 + k % 6));
          while (cycle < planned + 15 + offset) tick();
          force_flush_tag = keep != 0 ? late_tag : late_tag - 1'b1;
          force_flush = 1'b1;
          wait_drain();
        end
      end
    end
    check(late_flushed_requesting > 0, "a flush met a late result on the cycle it finished");
    $display("late results granted %0d, flushed while requesting %0d", late_grants,
             late_flushed_requesting);
    dump_registers();
  endtask

  // first grant cycle of a late result that neither shares a grant cycle nor meets the exit of
  // an earlier late grant
  function automatic int late_grant_after(int ready, int rl, int earlier_grant, int earlier_rl);
    int at;
    at = ready;
    while (at == earlier_grant || at + 1 + rl == earlier_grant + 1 + earlier_rl) at++;
    return at;
  endfunction

  function automatic string late_unit_name(int unit);
    return unit == 0 ? "divide" : "exp";
  endfunction

  task automatic late_pair_case(int first_unit, bit first_d128, bit second_d128, int offset,
                                bit stream, ref int moved, ref int delayed);
    instr_t first;
    instr_t second;
    int second_unit;
    int grants_before;
    int early;
    int later;
    int expect_grant;
    logic [OPC_W-1:0] first_op;
    logic [OPC_W-1:0] second_op;
    logic [FMT_W-1:0] first_fmt;
    logic [FMT_W-1:0] second_fmt;
    string first_name;
    string second_name;
    string label;

    second_unit = 1 - first_unit;
    first_op = first_unit == 0 ? OP_DIV : OP_EXP;
    second_op = second_unit == 0 ? OP_DIV : OP_EXP;
    first_fmt = first_d128 ? FMT_D128_DPD : FMT_D64_DPD;
    second_fmt = second_d128 ? FMT_D128_DPD : FMT_D64_DPD;
    first_name = $sformatf("%s d%0d", late_unit_name(first_unit), first_d128 ? 128 : 64);
    second_name = $sformatf("%s d%0d", late_unit_name(second_unit), second_d128 ? 128 : 64);
    label = $sformatf("%s then %s, %0d apart", first_name, second_name, offset);
    if (stream) label = {label, ", beside adds"};

    first  = mk_op(first_op, first_fmt, RM_TIES_EVEN, 1, 2, 0, 10);
    second = mk_op(second_op, second_fmt, RM_TIES_EVEN, 3, 4, 0, 11);
    void'(plan_dispatch(first, 4));
    add(first);
    add(second);
    if (stream) begin
      for (int k = 0; k < 40; k++)
      add_new(mk_op(OP_ADD, FMT_D64_DPD, RM_TIES_EVEN, k % 8, (k + 3) % 8, 0, 16 + k % 8));
    end

    // the second issues one cycle after the first
    late_latency[first_unit] = 16;
    late_latency[second_unit] = 15 + offset;
    grants_before = late_grants;
    wait_drain();

    check(late_grants - grants_before == 2, $sformatf(
          "%s: %0d late grants, expected 2", label, late_grants - grants_before));
    check(late_ready_at[second_unit] - late_ready_at[first_unit] == offset, $sformatf(
          "%s: results ready %0d cycles apart",
          label,
          late_ready_at[second_unit] - late_ready_at[first_unit]
          ));
    check(late_grant_at[first_unit] >= late_ready_at[first_unit], $sformatf(
          "%s: %s granted before its result was ready", label, first_name));
    check(late_grant_at[second_unit] >= late_ready_at[second_unit], $sformatf(
          "%s: %s granted before its result was ready", label, second_name));

    // the unit granted first when both are ready together is not specified
    early = first_unit;
    if (offset == 0 && late_grant_at[second_unit] < late_grant_at[first_unit]) early = second_unit;
    later = 1 - early;

    if (stream) begin
      for (int unit = 0; unit < 2; unit++) begin
        if (late_grant_at[unit] > late_ready_at[unit]) delayed++;
      end
    end else begin
      check(late_grant_at[early] == late_ready_at[early], $sformatf(
            "%s: first grant in cycle %0d, expected %0d with free round slots",
            label,
            late_grant_at[early],
            late_ready_at[early]
            ));
      expect_grant = late_grant_after(late_ready_at[later], late_rl[later], late_grant_at[early],
                                      late_rl[early]);
      check(late_grant_at[later] == expect_grant, $sformatf(
            "%s: second grant in cycle %0d, expected %0d", label, late_grant_at[later], expect_grant
            ));
      if (expect_grant > late_ready_at[later] && expect_grant > late_grant_at[early] + 1) moved++;
    end
  endtask

  // two late results whose round exits meet unless the earlier grant books its exit
  task automatic test_late_pair();
    int moved;
    int delayed;
    preload();
    moved   = 0;
    delayed = 0;
    for (int stream = 0; stream < 2; stream++) begin
      for (int order = 0; order < 2; order++) begin
        for (int formats = 0; formats < 4; formats++) begin
          for (int offset = 0; offset <= 3; offset++) begin
            late_pair_case(order, formats[1], formats[0], offset, stream != 0, moved, delayed);
          end
        end
      end
    end
    late_latency = '{-1, -1};
    check(moved > 0, "a second late result was moved off the exit of the first");
    check(delayed > 0, "a late result beside the add stream waited for free round slots");
    $display("late pairs: %0d second grants moved, %0d grants delayed by adds", moved, delayed);
    dump_registers();
  endtask

  // Multiplies and adds fill every array and round slot they can around an elementary operation,
  // whose passes must be granted as requested and whose result on its announced slot.
  task automatic test_elem_booking();
    int passes_expected;
    int passes_before;
    int beside_before;
    preload();
    elem_pass_pct = 100;
    passes_expected = 0;
    foreach (ELEM_OPS[f]) begin
      for (int wide = 0; wide < 2; wide++) begin
        for (int ahead = 0; ahead < 8; ahead++) begin
          instr_t elem;
          int announced_before;
          string label;
          label = $sformatf("opcode %0h d%0d after %0d multiplies", ELEM_OPS[f],
                            wide != 0 ? 128 : 64, ahead);
          late_latency[1] = (wide != 0 ? 57 : 38) + ahead % 3;
          announced_before = elem_announced;
          passes_before = elem_passes;
          beside_before = mul_beside_elem;
          for (int k = 0; k < ahead; k++) begin
            add_new(mk_op(k % 2 != 0 ? OP_FMA : OP_MUL, k % 3 == 0 ? FMT_D128_DPD : FMT_D64_DPD,
                          RM_TIES_EVEN, k % 8, (k + 1) % 8, (k + 2) % 8, 16 + k % 8));
          end
          elem = mk_op(ELEM_OPS[f], wide != 0 ? FMT_D128_DPD : FMT_D64_DPD, RM_TIES_EVEN, 1, 0, 0,
                       12);
          add_new(elem);
          for (int k = 0; k < 48; k++) begin
            add_new(mk_op(k % 4 == 3 ? OP_ADD : (k % 2 != 0 ? OP_FMA : OP_MUL),
                          (k + ahead) % 3 == 0 ? FMT_D128_DPD : FMT_D64_DPD, RM_TIES_EVEN, k % 8,
                          (k + 3) % 8, (k + 5) % 8, 24 + k % 8));
          end
          wait_drain();
          passes_expected += $countones(elem_pass_mask(opcode_e'(ELEM_OPS[f]), wide != 0));
          check(elem_passes - passes_before ==
                $countones(elem_pass_mask(opcode_e'(ELEM_OPS[f]), wide != 0)), $sformatf(
                "%s: %0d passes granted", label, elem_passes - passes_before));
          check(elem_announced - announced_before == 1, $sformatf("%s: result announced once",
                                                                    label));
          check(late_grant_at[1] == late_ready_at[1] && elem_announce_at == late_ready_at[1] -
                ELEM_LEAD, $sformatf(
                "%s: announced in cycle %0d, requested in %0d, granted in %0d",
                label,
                elem_announce_at,
                late_ready_at[1],
                late_grant_at[1]
                ));
          // the 16-entry CB, which commits in order, lets about a dozen younger operations issue
          check(mul_beside_elem - beside_before >= 10, $sformatf(
                "%s: %0d multiplies issued beside it", label, mul_beside_elem - beside_before));
        end
      end
    end
    check(elem_pass_refused == 0 && elem_announce_late == 0,
          "every pass and result granted at once");
    late_latency = '{-1, -1};
    elem_pass_pct = 70;
    $display("elementary booking: %0d passes of %0d granted as requested, %0d multiplies beside",
             elem_passes, passes_expected, mul_beside_elem);
    dump_registers();
  endtask

  // a decimal128 and a decimal64 add issued two apart, and other spacings
  task automatic test_review_round_exit();
    preload();
    for (int spacing = 1; spacing <= 6; spacing++) begin
      instr_t first;
      instr_t second;
      first  = mk_op(OP_ADD, FMT_D128_DPD, RM_TIES_EVEN, 1, 2, 0, 10);
      second = mk_op(OP_ADD, FMT_D64_DPD, RM_TIES_EVEN, 3, 4, 0, 11, '0, spacing);
      add(first);
      add(second);
      wait_drain();
      expect_latency(first.seq, 12, "decimal128 add");
      check(seq_disp[second.seq] - seq_disp[first.seq] == spacing, $sformatf(
            "second add dispatched %0d cycles after the first, planned %0d",
            seq_disp[second.seq] - seq_disp[first.seq],
            spacing
            ));
    end
    dump_registers();
  endtask

  // a decimal128 FMA and a decimal64 FMA three apart, and other spacings
  task automatic test_review_fma_exit();
    preload();
    for (int spacing = 1; spacing <= 6; spacing++) begin
      instr_t first;
      instr_t second;
      first  = mk_op(OP_FMA, FMT_D128_DPD, RM_TIES_EVEN, 1, 2, 3, 10);
      second = mk_op(OP_FMA, FMT_D64_DPD, RM_TIES_EVEN, 4, 5, 6, 11, '0, spacing);
      add(first);
      add(second);
      wait_drain();
      expect_latency(first.seq, 17, "decimal128 FMA");
    end
    dump_registers();
  endtask

  // a decimal128 add followed one cycle later by a decimal64 add
  task automatic test_review_add_arrival();
    preload();
    for (int rep = 0; rep < 4; rep++) begin
      instr_t first;
      instr_t second;
      first  = mk_op(OP_ADD, rep[0] ? FMT_D128_BID : FMT_D128_DPD, RM_TIES_EVEN, 1, 2, 0, 10);
      second = mk_op(OP_SUB, FMT_D64_DPD, RM_TIES_EVEN, 3, 4, 0, 11, '0, 1);
      add(first);
      add(second);
      wait_drain();
    end
    for (int k = 0; k < 200; k++) begin
      add_new(mk_op(
              OP_ADD,
              $urandom_range(
                  1
              ) != 0 ? FMT_D128_DPD : FMT_D64_DPD,
              RM_TIES_EVEN,
              k % 6,
              (k + 1) % 6,
              0,
              8 + k % 8
              ));
    end
    wait_drain();
    dump_registers();
  endtask

  // borrowed passes against both passes of a decimal128 multiply
  task automatic test_review_borrow();
    preload();
    for (int passes = 1; passes <= 2; passes++) begin
      for (int offset = -4; offset <= 12; offset++) begin
        instr_t mul;
        int planned;
        int grants_before;
        mul = mk_op(OP_MUL, FMT_D128_DPD, RM_TIES_EVEN, 1, 2, 0, 10);
        planned = plan_dispatch(mul, 6);
        add(mul);
        borrow_force_passes = passes;
        borrow_force_cycle = planned + 1 + offset;
        grants_before = borrow_grants;
        wait_drain();
        check(borrow_grants - grants_before == passes, $sformatf(
              "%0d of %0d borrowed passes granted at offset %0d",
              borrow_grants - grants_before,
              passes,
              offset
              ));
        check(seq_disp[mul.seq] == planned, "multiply dispatched in its planned cycle");
      end
    end
    borrow_force_cycle = -1;
    borrow_pct = 20;
    for (int k = 0; k < 300; k++) begin
      add_new(mk_op(
              $urandom_range(
                  1
              ) != 0 ? OP_MUL : OP_FMA,
              $urandom_range(
                  1
              ) != 0 ? FMT_D128_DPD : FMT_D64_DPD,
              RM_TIES_EVEN,
              k % 8,
              (k + 2) % 8,
              (k + 5) % 8,
              8 + k % 8
              ));
    end
    wait_drain();
    check(borrow_max_wait < 40, $sformatf(
          "a borrowed pass waited %0d cycles for its grant", borrow_max_wait));
    borrow_pct = 0;
    dump_registers();
  endtask

  // a store and a writer of its register committed together, in both lane orders
  task automatic test_review_store_pairs();
    preload();
    for (int rep = 0; rep < 4; rep++) begin
      bit wide;
      wide = rep[0];
      commit_hold = 1'b1;
      add_new(mk_op(OP_ADD, wide ? FMT_D128_DPD : FMT_D64_DPD, RM_TIES_EVEN, 1, 2, 0, 4));
      add_new(mk_store(4, wide));
      add_new(mk_store(5, wide));
      add_new(mk_op(OP_SUB, wide ? FMT_D128_DPD : FMT_D64_DPD, RM_TIES_EVEN, 2, 3, 0, 5));
      add_new(mk_load(6, wide));
      add_new(mk_store(6, !wide));
      add_new(mk_store(9, !wide));
      add_new(mk_load(9, wide));
      add_new(mk_op(OP_FMA, FMT_D64_DPD, RM_TIES_EVEN, 1, 2, 3, 12));
      add_new(mk_store(12, 1'b1));
      add_new(mk_store(13, 1'b1));
      add_new(mk_op(OP_MUL, FMT_D128_DPD, RM_TIES_EVEN, 2, 2, 0, 13));
      wait_complete();
      commit_hold = 1'b0;
      wait_drain();
    end
    check(cov_store_after_writer >= 8, $sformatf(
          "store in lane 1 beside a lane 0 writer: %0d pairs", cov_store_after_writer));
    check(cov_store_before_writer >= 8, $sformatf(
          "store in lane 0 beside a lane 1 writer: %0d pairs", cov_store_before_writer));
    dump_registers();
  endtask

  // a flushed status write must release issue
  task automatic test_review_status_flush();
    preload();
    for (int variant = 0; variant < 3; variant++) begin
      instr_t write;
      int idx;
      commit_hold = 1'b1;
      mark_seen = 1'b0;
      write = mk_op(OP_SR_WRITE, FMT_D64_DPD, RM_TIES_EVEN, 0, 0, 0, 0, 64'h0003_0000);
      write.mark = 1'b1;
      add(write);
      if (variant == 2) begin
        for (int k = 0; k < 4; k++)
        add_new(mk_op(OP_ADD, FMT_D64_DPD, RM_DYNAMIC, k, k + 1, 0, 20 + k));
      end
      while (!mark_seen) tick();
      do begin
        tick();
        idx = find_rob(mark_tag);
      end while (idx >= 0 && !(variant == 0 ? rob[idx].issued : rob[idx].done));
      check(idx >= 0, "status write still in flight before its flush");
      force_flush_tag = mark_tag - 1'b1;
      force_flush = 1'b1;
      wait_cycles(3);
      commit_hold = 1'b0;
      for (int k = 0; k < 20; k++)
      add_new(mk_op(
              k % 3 == 0 ? OP_FMA : OP_ADD,
              FMT_D64_DPD,
              RM_DYNAMIC,
              k % 8,
              (k + 1) % 8,
              (k + 2) % 8,
              16 + k % 8
              ));
      add_new(mk_op(OP_SR_READ, FMT_D64_DPD, RM_TIES_EVEN, 0, 0, 0, 0));
      wait_drain(5000);
    end
    dump_registers();
  endtask

  // dispatch order across the lanes while the LSQ is full
  task automatic test_review_lsq_full();
    preload();
    for (int order = 0; order < 2; order++) begin
      commit_hold  = 1'b1;
      max_mem_live = 0;
      for (int k = 0; k < LSQ_DEPTH; k++) add_new(mk_load(8 + k % 4, 1'b1));
      if (order == 0) begin
        add_new(mk_load(14, 1'b0));
        add_new(mk_op(OP_ADD, FMT_D64_DPD, RM_TIES_EVEN, 14, 1, 0, 15));
      end else begin
        add_new(mk_op(OP_ADD, FMT_D64_DPD, RM_TIES_EVEN, 14, 1, 0, 15));
        add_new(mk_load(14, 1'b0));
      end
      add_new(mk_store(15, 1'b0));
      wait_cycles(60);
      check(max_mem_live == LSQ_DEPTH, $sformatf(
            "memory lane took %0d while commit was held, expected %0d", max_mem_live, LSQ_DEPTH));
      check(!mem_ready, "memory lane not ready with a full LSQ");
      check(prog.size() == (order == 0 ? 3 : 2), $sformatf(
            "%0d items left to dispatch with a full LSQ", prog.size()));
      commit_hold = 1'b0;
      wait_drain();
    end
    dump_registers();
  endtask

  // throughput with modelled pipes, one load beside every operation
  task automatic run_stream(string label, int pattern, int count, int load_max, bit fixed_load);
    int  first_seq;
    int  warm;
    int  span;
    real rate;
    preload();
    ld_min = fixed_load ? load_max : 1;
    ld_max = load_max;
    warm = 64;
    first_seq = seq_next;
    for (int k = 0; k < count; k++) begin
      bit fma;
      case (pattern)
        0: fma = 1'b1;
        1: fma = 1'b0;
        2: fma = k % 5 != 4;
        default: fma = $urandom_range(1) != 0;
      endcase
      while (prog.size() > 64) tick();
      if (fma)
        add_new(mk_op(
                OP_FMA, FMT_D64_DPD, RM_TIES_EVEN, k % 8, (k + 3) % 8, (k + 5) % 8, 16 + k % 16));
      else add_new(mk_op(OP_ADD, FMT_D64_DPD, RM_TIES_EVEN, k % 8, (k + 3) % 8, 0, 16 + k % 16));
      add_new(mk_load(8 + k % 8, k % 3 != 0));
    end
    wait_drain();
    span = seq_disp[first_seq+2*(count-1)] - seq_disp[first_seq+2*warm];
    rate = real'(count - 1 - warm) / real'(span);
    $display("%s: %.3f operations per cycle over %0d operations (target 1.000)", label, rate,
             count - 1 - warm);
    check(span == count - 1 - warm, $sformatf(
          "%s: %.3f operations per cycle, below the target of one", label, rate));
    dump_registers();
  endtask

  // extra issue cycles of decimal128 BID and the latency of each class
  task automatic test_bid128();
    latency_case_t cases[$];
    preload();
    cases = '{
        '{OP_ADD, FMT_D64_DPD, 10},
        '{OP_ADD, FMT_D64_BID, 10},
        '{OP_ADD, FMT_D128_DPD, 12},
        '{OP_ADD, FMT_D128_BID, 13},
        '{OP_COPY, FMT_D128_BID, 12},
        '{OP_CMPQ, FMT_D128_BID, 13},
        '{OP_MUL, FMT_D64_BID, 14},
        '{OP_MUL, FMT_D128_BID, 18},
        '{OP_FMA, FMT_D64_DPD, 14},
        '{OP_FMA, FMT_D128_DPD, 17},
        '{OP_FMA, FMT_D128_BID, 19},
        '{OP_QUANT, FMT_D128_BID, 13},
        '{OP_CVT_D64DPD, FMT_D64_BID, 9},
        '{OP_CVT_D128DPD, FMT_D64_DPD, 10},
        '{OP_CVT_D64BID, FMT_D128_BID, 9},
        '{OP_SR_READ, FMT_D64_DPD, 10},
        '{6'h07, FMT_D128_BID, 10}
    };
    foreach (cases[i]) begin
      instr_t in;
      in = mk_op(cases[i].opcode, cases[i].fmt, RM_TIES_EVEN, 1, 2, 3, 10);
      add(in);
      wait_drain();
      expect_latency(in.seq, cases[i].latency, $sformatf(
                     "opcode %h format %0d", cases[i].opcode, cases[i].fmt));
    end
    for (int k = 0; k < 300; k++) begin
      add_new(mk_op(
              $urandom_range(
                  2
              ) == 0 ? OP_FMA : OP_ADD,
              3'($urandom_range(
                  3
              )),
              RM_TIES_EVEN,
              k % 6,
              (k + 1) % 6,
              (k + 2) % 6,
              k % 6
              ));
      if (k % 4 == 0) add_new(mk_load((k + 3) % 6, 1'b1));
    end
    wait_drain();
    check(cov_bid_extra > 0, "decimal128 BID operations took extra issue cycles");
    dump_registers();
  endtask

  // status operations behind traffic
  task automatic test_status_serial();
    preload();
    mix.src_lo = 0;
    mix.src_hi = 9;
    mix.dst_lo = 0;
    mix.dst_hi = 9;
    mix.w_status = 3;
    mix.enables_pct = 0;
    for (int delay = 1; delay <= 3; delay++) begin
      cmt_delay = delay;
      run_random(600);
    end
    for (int k = 0; k < 20; k++) begin
      add_new(mk_op(OP_FMA, FMT_D128_DPD, RM_TIES_EVEN, 1, 2, 3, 4));
      add_new(mk_op(OP_SR_READ, FMT_D64_DPD, RM_TIES_EVEN, 0, 0, 0, 0));
      add_new(mk_op(OP_SR_WRITE, FMT_D64_DPD, RM_TIES_EVEN, 0, 0, 0, 0, rand_status(0)));
      add_new(mk_op(OP_ADD, FMT_D64_DPD, RM_DYNAMIC, 4, 5, 0, 6));
      add_new(mk_load(7, 1'b0));
      add_new(mk_op(OP_SR_READ, FMT_D64_DPD, RM_TIES_EVEN, 0, 0, 0, 0));
    end
    wait_drain();
    dump_registers();
  endtask

  // dynamic rounding takes the status field at issue
  task automatic test_dyn_round();
    preload();
    for (int mode = 0; mode <= 4; mode++) begin
      int_t value;
      value = '0;
      value[SR_RMODE_LSB+:3] = 3'(4 - mode);
      add_new(mk_op(OP_ADD, FMT_D64_DPD, RM_DYNAMIC, 1, 2, 0, 3));
      add_new(mk_op(OP_SR_WRITE, FMT_D64_DPD, RM_TIES_EVEN, 0, 0, 0, 0, value));
      for (int k = 0; k < 8; k++) begin
        add_new(mk_op(
                k % 2 != 0 ? OP_FMA : OP_ADD,
                3'(k % 4),
                k % 3 != 0 ? RM_DYNAMIC : 3'(k % 5),
                k,
                k + 1,
                k + 2,
                10 + k
                ));
      end
      add_new(mk_op(OP_CVT_TO_S64, FMT_D64_DPD, RM_DYNAMIC, 3, 0, 0, 0));
      wait_drain();
    end
    dump_registers();
  endtask

  // undefined encodings complete as illegal operations and trap
  task automatic test_illegal();
    int traps_before;
    int expected;
    preload();
    traps_before = cov_cause[CAUSE_ILLEGAL];
    expected = 0;
    foreach (UNDEFINED_OPS[i]) begin
      add_new(mk_op(UNDEFINED_OPS[i], 3'(i % 4), RM_TIES_EVEN, 1, 2, 3, 4));
      add_new(mk_op(OP_ADD, FMT_D64_DPD, RM_TIES_EVEN, 4, 5, 0, 6));
      add_new(mk_load(7, 1'b1));
      wait_drain();
      expected++;
    end
    for (int fmt = 4; fmt < 8; fmt++) begin
      add_new(mk_op(OP_ADD, 3'(fmt), RM_TIES_EVEN, 1, 2, 0, 4));
      add_new(mk_op(OP_FMA, FMT_D64_DPD, RM_TIES_EVEN, 4, 5, 6, 6));
      wait_drain();
      expected++;
    end
    for (int rnd = 5; rnd < 7; rnd++) begin
      add_new(mk_op(OP_MUL, FMT_D128_DPD, 3'(rnd), 1, 2, 0, 4));
      add_new(mk_store(4, 1'b1));
      wait_drain();
      expected++;
    end
    for (int mode = 5; mode < 8; mode++) begin
      int_t value;
      value = '0;
      value[SR_RMODE_LSB+:3] = 3'(mode);
      add_new(mk_op(OP_SR_WRITE, FMT_D64_DPD, RM_TIES_EVEN, 0, 0, 0, 0, value));
      add_new(mk_op(OP_ADD, FMT_D64_DPD, RM_DYNAMIC, 1, 2, 0, 8));
      wait_drain();
      expected++;
    end
    check(cov_cause[CAUSE_ILLEGAL] - traps_before == expected, $sformatf(
          "%0d illegal-operation traps, expected %0d",
          cov_cause[CAUSE_ILLEGAL] - traps_before,
          expected
          ));

    // flag traps with each enable
    for (int flag = 0; flag < FLAG_W; flag++) begin
      int_t value;
      value = '0;
      value[SR_ENABLES_LSB+flag] = 1'b1;
      add_new(mk_op(OP_SR_WRITE, FMT_D64_DPD, RM_TIES_EVEN, 0, 0, 0, 0, value));

      // the modelled flags follow the operand values, so a batch can raise none
      for (int batch = 0; batch < 8 && cov_cause[flag+1] == 0; batch++) begin
        for (int k = 0; k < 40; k++)
        add_new(mk_op(
                k % 2 != 0 ? OP_FMA : OP_SUB,
                3'(k % 4),
                RM_TIES_EVEN,
                k % 8,
                (k + 1) % 8,
                (k + 2) % 8,
                k % 8
                ));
        wait_drain();
      end
      check(cov_cause[flag+1] > 0, $sformatf("a trap with cause %0d was taken", flag + 1));
    end
    add_new(mk_op(OP_SR_WRITE, FMT_D64_DPD, RM_TIES_EVEN, 0, 0, 0, 0, '0));
    wait_drain();
    dump_registers();
  endtask

  // source lookup among the loads of the LSQ

  localparam int LOOKUP_HOLD = 100000;
  localparam int DATA_BEFORE = 0;
  localparam int DATA_IN = 1;
  localparam int DATA_AFTER = 2;
  localparam string DATA_NAME[3] = '{"before", "in", "after"};

  // registers: 1 to 4 stable sources, 5 to 12 looked up, 13 to 15 blockers, 16 to 19 and
  // 28 to 31 destinations, 20 to 27 fillers
  function automatic int stable_reg();
    /* verilator no_inline_task */
    return pick(1, 4);
  endfunction

  function automatic int lookup_index(int seq);
    foreach (rob[i]) begin
      if (rob[i].seq == seq) return i;
    end
    return -1;
  endfunction

  function automatic bit dispatched(int seq);
    return seq_disp.exists(seq);
  endfunction

  function automatic bit issued(int seq);
    return seq_issue.exists(seq);
  endfunction

  function automatic bit committed(int seq);
    return seq_commit.exists(seq);
  endfunction

  function automatic bit reported(int seq);
    int idx;
    idx = lookup_index(seq);
    return idx >= 0 && rob[idx].done;
  endfunction

  function automatic bit next_to_dispatch(int seq);
    return prog.size() > 0 && prog[0].seq == seq;
  endfunction

  // the next item is a load or store that waits for a full LSQ
  function automatic bit lsq_blocked();
    return prog.size() > 0 && prog[0].mem && !mem_ready;
  endfunction

  function automatic bit store_taken_after(int seq, int after);
    return store_taken_tag == tag_t'(seq_tag[seq]) && store_taken_cycle > after;
  endfunction

  // a load whose data waits until a test sends it
  function automatic instr_t held_load(int register_index, bit wide);
    /* verilator no_inline_task */
    instr_t in;
    in = mk_load(register_index, wide);
    in.ld_delay = LOOKUP_HOLD;
    return in;
  endfunction

  function automatic instr_t quick_load(int register_index);
    /* verilator no_inline_task */
    instr_t in;
    in = mk_load(register_index, 1'($urandom_range(1)));
    in.ld_delay = pick(1, 3);
    return in;
  endfunction

  function automatic instr_t lookup_filler(bit loads_only);
    /* verilator no_inline_task */
    if (!loads_only && $urandom_range(99) < 30)
      return mk_store(stable_reg(), 1'($urandom_range(1)));
    return quick_load(pick(20, 27));
  endfunction

  localparam logic [OPC_W-1:0] READER_OPS[3] = '{OP_COPY, OP_ADD, OP_FMA};

  // a copy, add or FMA that reads r in source slot and stable registers elsewhere
  function automatic instr_t lookup_reader(int r, output int slot);
    /* verilator no_inline_task */
    instr_t in;
    int src[NUM_SRC];
    int kind;
    logic [FMT_W-1:0] fmt;
    kind = int'($urandom_range(2));
    for (int i = 0; i < NUM_SRC; i++) src[i] = stable_reg();
    if (kind == 0) begin
      slot = 0;
      fmt  = 3'($urandom_range(3));
    end else begin
      slot = int'($urandom_range(kind));
      fmt  = 3'($urandom_range(2));
    end
    src[slot] = r;
    in = mk_op(READER_OPS[kind], fmt, RM_TIES_EVEN, src[0], src[1], src[2], pick(16, 19));
    return in;
  endfunction

  // load data whose low half differs from every value given
  function automatic data_t distinct_data(data_t avoid[$]);
    /* verilator no_inline_task */
    data_t value;
    bit clash;
    do begin
      value = {$urandom, $urandom, $urandom, $urandom};
      clash = 1'b0;
      foreach (avoid[i]) clash = clash || value[INT_W-1:0] == avoid[i][INT_W-1:0];
    end while (clash);
    return value;
  endfunction

  // what a reader in flight must see in slot, fixed by the model at its dispatch
  function automatic data_t expected_operand(int seq, int slot);
    int idx;
    idx = lookup_index(seq);
    check(idx >= 0 && !rob[idx].mem, $sformatf(
          "testbench: item %0d is not an operation in flight", seq));
    return idx >= 0 ? rob[idx].opnd[slot] : '0;
  endfunction

  // move the data of a waiting load to cycle at
  function automatic void send_data(int seq, int at);
    int idx;
    idx = lookup_index(seq);
    check(idx >= 0 && rob[idx].mem && !rob[idx].store && !rob[idx].data_in && at > cycle, $sformatf(
          "testbench: item %0d is not a load waiting for data in cycle %0d", seq, at));
    if (idx < 0 || !rob[idx].mem || rob[idx].store || rob[idx].data_in) return;
    ld_slot.delete(rob[idx].ld_due);
    rob[idx].ld_due = at;
    ld_slot[at] = 1'b1;
  endfunction

  task automatic lookup_settle();
    int start;
    start = cycle;
    while ((prog.size() > 0 || rob.size() > 0 || st_q.size() > 0) && !hung && cycle - start < 4000)
      tick();
    check(prog.size() == 0 && rob.size() == 0 && st_q.size() == 0, $sformatf(
          "lookup case left %0d to dispatch, %0d in flight, %0d stores",
          prog.size(),
          rob.size(),
          st_q.size()
          ));
    wait_cycles(2);
  endtask

  // the next load or store takes LSQ entry index, counting allocations from reset
  task automatic lookup_align(int index);
    int count;
    lookup_settle();
    count = ((index - lsq_allocations) % LSQ_DEPTH + LSQ_DEPTH) % LSQ_DEPTH;
    for (int k = 0; k < count; k++) add_new(mk_store(stable_reg(), 1'($urandom_range(1))));
    if (count > 0) lookup_settle();
  endtask

  function automatic int iq_waiting();
    int count;
    count = 0;
    foreach (rob[i]) begin
      if (!rob[i].mem && !rob[i].allocated) count++;
    end
    return count;
  endfunction

  function automatic int data_relation(int data_cycle, int reference);
    if (data_cycle < reference) return DATA_BEFORE;
    if (data_cycle == reference) return DATA_IN;
    return DATA_AFTER;
  endfunction

  // step until cond holds, for at most limit cycles
  `define LOOKUP_UNTIL(cond, limit, what) \
    begin \
      int lookup_start; \
      lookup_start = cycle; \
      while (!(cond) && !hung && cycle - lookup_start < (limit)) tick(); \
      check(cond, $sformatf("testbench: %s not reached within %0d cycles", what, limit)); \
    end

  // load L1 commits and frees its entry, which a younger load L2 of the same register takes while
  // an older reader of the register waits in the IQ

  typedef struct {
    int position;
    int lane;
    int delay;
    int reader_wait;
    int data;
    int hold;
    int producer;
    bit pair_free;
    bit store_held;
  } realloc_t;

  localparam int HOLD_BLOCKER = 0;
  localparam int HOLD_CB_FULL = 1;
  localparam int PRODUCER_FIRST = 0;
  localparam int PRODUCER_LOAD = 1;
  localparam int PRODUCER_OP = 2;
  localparam string HOLD_NAME[2] = '{"a blocker", "a full CB"};
  localparam string PRODUCER_NAME[3] = '{"L1", "a younger load", "an operation"};

  int realloc_cases;
  int realloc_made;
  int realloc_delay[3];
  int realloc_wait[4];
  int realloc_data[3];
  int realloc_lane[2];
  int realloc_position[LSQ_DEPTH];
  int realloc_hold[2];
  int realloc_producer[3];
  int realloc_pair_free;
  int realloc_store_held;

  localparam string WAIT_NAME[4] = '{"1", "2", "3 to 7", "8 or more"};

  function automatic int wait_bin(int cycles);
    if (cycles <= 2) return cycles - 1;
    if (cycles <= 7) return 2;
    return 3;
  endfunction

  task automatic realloc_case(realloc_t rc);
    instr_t store_ahead;
    instr_t prior;
    instr_t first;
    instr_t blocker_load;
    instr_t blocker;
    instr_t writer;
    instr_t reader;
    instr_t second;
    instr_t filler;
    int slot;
    int last_filler;
    int x;
    int y;
    int ahead;
    int fill_a;
    int fill_b;
    int fill_c;
    int free_cycle;
    int push_cycle;
    int blocker_due;
    int issue_guess;
    int due;
    int first_index;
    int bin;
    bit made;
    data_t avoid[$];

    x = pick(5, 12);
    y = pick(13, 15);
    ahead = int'(rc.store_held) + int'(rc.pair_free);
    lookup_align(rc.position - ahead);
    st_ready_pct = rc.store_held ? 0 : 100;

    // L1 takes entry position, and exactly 15 loads and stores between it and L2 put L2 there too
    fill_a = pick(rc.producer == PRODUCER_LOAD ? 1 : 0, 5);
    fill_b = pick(0, 14 - ahead - fill_a < 6 ? 14 - ahead - fill_a : 6);
    fill_c = 14 - fill_a - fill_b;
    if (rc.store_held) begin
      store_ahead = mk_store(stable_reg(), 1'($urandom_range(1)));
      add(store_ahead);
    end
    if (rc.pair_free) prior = held_load(pick(16, 17), 1'($urandom_range(1)));
    else prior = mk_op(OP_COPY, FMT_D64_DPD, RM_TIES_EVEN, stable_reg(), 0, 0, pick(16, 17));
    add(prior);
    first = held_load(x, 1'($urandom_range(1)));
    add(first);
    for (int k = 0; k < fill_a; k++) begin
      filler = (rc.producer == PRODUCER_LOAD && k == fill_a - 1) ? quick_load(x) :
          lookup_filler(rc.store_held);
      add(filler);
    end
    if (rc.producer == PRODUCER_OP) begin
      writer = mk_op(OP_ADD, FMT_D128_DPD, RM_TIES_EVEN, stable_reg(), stable_reg(), 0, x);
      add(writer);
    end
    blocker_load = held_load(y, 1'($urandom_range(1)));
    add(blocker_load);
    for (int k = 0; k < fill_b; k++) add_new(lookup_filler(rc.store_held));
    if (rc.hold == HOLD_BLOCKER) begin
      blocker = mk_op(OP_ADD, FMT_D64_DPD, RM_TIES_EVEN, y, stable_reg(), 0, pick(28, 31));
      add(blocker);
    end else begin
      // these fill the CB behind the held load, so the reader waits for room
      for (int k = 0; k < CB_ENTRIES; k++) begin
        filler = mk_op(OP_ADD, 3'($urandom_range(2)), RM_TIES_EVEN, stable_reg(), stable_reg(), 0,
                       pick(28, 31));
        add(filler);
      end
    end
    reader = lookup_reader(x, slot);
    add(reader);
    for (int k = 0; k < fill_c; k++) begin
      filler = lookup_filler(rc.store_held);
      add(filler);
      last_filler = filler.seq;
    end

    // the older operation waits for L1 so that both commit in one cycle
    if (rc.lane == 1 && !rc.pair_free) begin
      `LOOKUP_UNTIL(dispatched(prior.seq) && (!rc.store_held || committed(store_ahead.seq)), 100,
                        "store ahead committed")
      commit_hold = 1'b1;
    end

    // the reader and the fillers are in, or the LSQ is full
    `LOOKUP_UNTIL(dispatched(reader.seq) && (dispatched(last_filler) || lsq_blocked()), 300,
                      "reader and fillers dispatched")
    if (rc.lane == 0 && !rc.pair_free) begin
      `LOOKUP_UNTIL(committed(prior.seq), 100, "older operation committed")
    end

    // L1 commits in the chosen lane
    if (rc.pair_free) begin
      if (rc.lane == 0) begin
        send_data(prior.seq, cycle + 1);
        send_data(first.seq, cycle + 3);
      end else begin
        send_data(first.seq, cycle + 1);
        send_data(prior.seq, cycle + 2);
      end
    end else begin
      send_data(first.seq, cycle + 1);
    end
    if (commit_hold) begin
      `LOOKUP_UNTIL(reported(first.seq), 100, "L1 reported")
      commit_hold = 1'b0;
    end
    `LOOKUP_UNTIL(committed(first.seq), 100, "L1 committed")
    free_cycle = seq_commit[first.seq];
    if (rc.store_held) begin
      wait_cycles(pick(0, 2));
      st_ready_pct = 100;
      `LOOKUP_UNTIL(store_taken_after(store_ahead.seq, free_cycle), 100, "held store taken")
      free_cycle = store_taken_cycle;
    end

    // L2 after the free, and the reader released reader_wait cycles after L2's dispatch
    `LOOKUP_UNTIL(dispatched(last_filler) && cycle >= free_cycle + rc.delay - 1, 100,
                      "fillers dispatched")
    push_cycle = cycle;
    second = held_load(x, 1'($urandom_range(1)));
    avoid.push_back(expected_operand(reader.seq, slot));
    second.ld_data = distinct_data(avoid);
    add(second);
    blocker_due = rc.hold == HOLD_BLOCKER ? push_cycle + rc.reader_wait :
        push_cycle + (rc.reader_wait > 3 ? rc.reader_wait - 3 : 1);
    send_data(blocker_load.seq, blocker_due);
    `LOOKUP_UNTIL(dispatched(second.seq), 50, "L2 dispatched")
    issue_guess = blocker_due + (rc.hold == HOLD_BLOCKER ? 1 : 3);
    case (rc.data)
      DATA_BEFORE: begin
        due = issue_guess - 1 - int'($urandom_range(2));
        if (due == blocker_due) due--;
      end
      DATA_IN: due = issue_guess;
      default: due = issue_guess + pick(1, 4);
    endcase
    if (due <= cycle) due = cycle + 1;
    send_data(second.seq, due);
    lookup_settle();
    st_ready_pct = 100;
    commit_hold  = 1'b0;

    // count what the case reached
    realloc_cases++;
    first_index = seq_lsq_index[first.seq];
    made = dispatched(second.seq) && committed(first.seq) && issued(reader.seq) &&
        seq_data.exists(second.seq);
    made = made && seq_lsq_index[second.seq] == first_index + LSQ_DEPTH;
    made = made && seq_disp[reader.seq] < seq_commit[first.seq];
    made = made && seq_disp[second.seq] > free_cycle;
    made = made && seq_issue[reader.seq] > seq_disp[second.seq];
    if (!made) return;
    realloc_made++;
    bin = seq_disp[second.seq] - free_cycle - 1;
    if (bin > 2) bin = 2;
    realloc_delay[bin]++;
    bin = wait_bin(seq_issue[reader.seq] - seq_disp[second.seq]);
    realloc_wait[bin]++;
    bin = data_relation(seq_data[second.seq], seq_issue[reader.seq]);
    realloc_data[bin]++;
    bin = seq_commit_lane[first.seq];
    realloc_lane[bin]++;
    bin = first_index % LSQ_DEPTH;
    realloc_position[bin]++;
    realloc_hold[rc.hold]++;
    realloc_producer[rc.producer]++;
    if (rc.pair_free && seq_commit[prior.seq] == seq_commit[first.seq]) realloc_pair_free++;
    if (rc.store_held && store_taken_cycle > seq_commit[first.seq]) realloc_store_held++;
  endtask

  function automatic int realloc_wait_pick();
    /* verilator no_inline_task */
    int choices[6] = '{1, 2, 3, 5, 9, 20};
    return choices[$urandom_range(5)];
  endfunction

  task automatic test_lsq_realloc();
    realloc_t rc;
    int count;
    int delays[4] = '{1, 2, 3, 5};
    int waits[6] = '{1, 2, 3, 6, 12, 25};
    preload();
    count = 0;

    // timing, behind a blocker
    foreach (delays[d]) begin
      foreach (waits[w]) begin
        for (int data = 0; data < 3; data++) begin
          if (waits[w] == 1 && data == DATA_BEFORE) continue;
          rc.position = count % LSQ_DEPTH;
          rc.lane = (count / LSQ_DEPTH) % 2;
          rc.delay = delays[d];
          rc.reader_wait = waits[w];
          rc.data = data;
          rc.hold = HOLD_BLOCKER;
          rc.producer = count % 3;
          rc.pair_free = 1'b0;
          rc.store_held = 1'b0;
          realloc_case(rc);
          count++;
          if (hung) return;
        end
      end
    end

    // every entry and commit lane, with two entries freed at once, a held store and a full CB
    for (int position = 0; position < LSQ_DEPTH; position++) begin
      for (int lane = 0; lane < 2; lane++) begin
        for (int variant = 0; variant < 4; variant++) begin
          rc.position = position;
          rc.lane = lane;
          rc.delay = pick(1, 3);
          rc.reader_wait = realloc_wait_pick();
          rc.data = int'($urandom_range(rc.reader_wait == 1 ? 1 : 0, 2));
          rc.hold = variant == 3 ? HOLD_CB_FULL : HOLD_BLOCKER;
          rc.producer = int'($urandom_range(2));
          rc.pair_free = variant == 1;
          rc.store_held = variant == 2;
          realloc_case(rc);
          if (hung) return;
        end
      end
    end

    $display("reallocation: %0d of %0d cases reached", realloc_made, realloc_cases);
    $display("  delay after the free 1, 2, 3+: %0d %0d %0d", realloc_delay[0], realloc_delay[1],
             realloc_delay[2]);
    $display("  reader wait 1, 2, 3-7, 8+: %0d %0d %0d %0d", realloc_wait[0], realloc_wait[1],
             realloc_wait[2], realloc_wait[3]);
    $display("  L2 data before, in, after the reader's issue: %0d %0d %0d", realloc_data[0],
             realloc_data[1], realloc_data[2]);
    $display("  L1 commit lane 0, 1: %0d %0d; blocker %0d, full CB %0d", realloc_lane[0],
             realloc_lane[1], realloc_hold[0], realloc_hold[1]);
    $display(
        "  producer L1, younger load, operation: %0d %0d %0d; two entries freed at once %0d, held store %0d",
        realloc_producer[0], realloc_producer[1], realloc_producer[2], realloc_pair_free,
        realloc_store_held);
    check(realloc_made * 10 >= realloc_cases * 9, $sformatf(
          "only %0d of %0d reallocation cases reached", realloc_made, realloc_cases));
    for (int i = 0; i < 3; i++)
      check(realloc_delay[i] > 0, $sformatf(
            "no reallocation %0d%0s cycles after the free", i + 1, i == 2 ? " or more" : ""));
    for (int i = 0; i < 4; i++)
      check(realloc_wait[i] > 0, $sformatf("no reader waited %s cycles after L2", WAIT_NAME[i]));
    for (int i = 0; i < 3; i++)
      check(realloc_data[i] > 0, $sformatf("no L2 data %s the reader's issue", DATA_NAME[i]));
    for (int i = 0; i < 2; i++)
      check(realloc_lane[i] > 0, $sformatf("no L1 commit in lane %0d", i));
    for (int i = 0; i < LSQ_DEPTH; i++)
      check(realloc_position[i] > 0, $sformatf("no reallocation of entry %0d", i));
    for (int i = 0; i < 2; i++)
      check(realloc_hold[i] > 0, $sformatf("no reader held by %s", HOLD_NAME[i]));
    for (int i = 0; i < 3; i++)
      check(realloc_producer[i] > 0, $sformatf("no reader whose producer is %s", PRODUCER_NAME[i]));
    check(realloc_pair_free > 0, "no case freed two entries in one cycle");
    check(realloc_store_held > 0, "no case held the free behind a store");
    dump_registers();
  endtask

  // a load and its reader dispatched in one cycle, in both lane orders

  int pair_cases;
  int pair_made;
  int pair_bins  [2] [3];
  int pair_next  [2];

  task automatic pair_case(bit reader_first, int unblock, int data, bit older_load, int position);
    instr_t blocker_load;
    instr_t blocker;
    instr_t older;
    instr_t load;
    instr_t reader;
    int slot;
    int x;
    int y;
    int pair_cycle;
    int unblock_at;
    int due;
    int reference;
    int younger_tag;
    int older_tag;
    int bin;
    bit made;
    data_t avoid[$];

    x = pick(5, 12);
    y = pick(13, 15);
    lookup_align(position - int'(unblock >= 2) - int'(older_load));
    avoid.push_back(spec_rf[x]);
    if (unblock >= 2) begin
      blocker_load = held_load(y, 1'($urandom_range(1)));
      add(blocker_load);
      blocker = mk_op(OP_ADD, FMT_D64_DPD, RM_TIES_EVEN, y, stable_reg(), 0, pick(28, 31));
      add(blocker);
    end
    if (older_load) begin
      older = held_load(x, 1'($urandom_range(1)));
      add(older);
      avoid.push_back(older.ld_data);
    end
    load = held_load(x, 1'($urandom_range(1)));
    load.ld_data = distinct_data(avoid);
    reader = lookup_reader(x, slot);
    if (reader_first) begin
      reader.gap = 2;
      add(reader);
      add(load);
    end else begin
      load.gap = 2;
      add(load);
      add(reader);
    end
    `LOOKUP_UNTIL(dispatched(load.seq) && dispatched(reader.seq), 60, "load and reader dispatched")
    pair_cycle = seq_disp[load.seq];
    unblock_at = pair_cycle + unblock;
    if (unblock >= 2) send_data(blocker_load.seq, unblock_at - 1);
    case (data)
      DATA_BEFORE: due = pair_cycle + 1 + int'($urandom_range(unblock - 3));
      DATA_IN: due = unblock_at;
      default: due = unblock_at + pick(1, 3);
    endcase
    send_data(load.seq, due);
    if (older_load) begin
      due = pair_cycle + 1 + int'($urandom_range(unblock + 1));
      if (due == unblock_at - 1 && unblock >= 2) due++;
      send_data(older.seq, due);
    end
    lookup_settle();

    pair_cases++;
    younger_tag = reader_first ? seq_tag[load.seq] : seq_tag[reader.seq];
    older_tag = reader_first ? seq_tag[reader.seq] : seq_tag[load.seq];
    made = seq_disp[reader.seq] == pair_cycle && issued(reader.seq) && seq_data.exists(load.seq);
    made = made && younger_tag == int'(tag_t'(older_tag + 1));
    if (!made) return;
    pair_made++;

    // a reader of the load could issue once the blocker has, the other one issues on its own
    if (reader_first) reference = seq_issue[reader.seq];
    else if (unblock >= 2) reference = seq_issue[blocker.seq] + 1;
    else reference = pair_cycle + 1;
    bin = data_relation(seq_data[load.seq], reference);
    pair_bins[reader_first][bin]++;
    if (unblock == 1) pair_next[reader_first]++;
  endtask

  task automatic test_lsq_pair();
    int count;
    preload();
    count = 0;
    for (int order = 0; order < 2; order++) begin
      for (int unblock = 1; unblock <= 6; unblock++) begin
        for (int data = 0; data < 3; data++) begin
          for (int rep = 0; rep < 2; rep++) begin
            if (data == DATA_BEFORE && unblock < 3) continue;
            pair_case(order != 0, unblock, data, order != 0 && rep == 1, count % LSQ_DEPTH);
            count++;
            if (hung) return;
          end
        end
      end
    end
    $display("pairs: %0d of %0d dispatched together", pair_made, pair_cases);
    for (int order = 0; order < 2; order++)
      $display(
          "  %s: data before %0d, in %0d, after %0d; reader free in the next cycle %0d",
          order != 0 ? "reader older" : "load older",
          pair_bins[order][0],
          pair_bins[order][1],
          pair_bins[order][2],
          pair_next[order]
      );
    check(pair_made == pair_cases, $sformatf(
          "%0d of %0d load and reader pairs dispatched in one cycle", pair_made, pair_cases));
    for (int order = 0; order < 2; order++) begin
      for (int i = 0; i < 3; i++)
      check(pair_bins[order][i] > 0, $sformatf(
            "no pair with the %s and load data %s the reader's issue",
            order != 0 ? "reader older" : "load older",
            DATA_NAME[i]
            ));
      check(pair_next[order] > 0, "no pair whose reader could issue in the next cycle");
    end
    dump_registers();
  endtask

  // tags that wrap past 127 while loads are in flight

  int wrap_groups;
  int wrap_older;
  int wrap_younger;

  task automatic wrap_group(int split, int order);
    instr_t items[10];
    int load_reg[10];
    int reader_src[10][2];
    int reg_a;
    int reg_b;
    int reg_c;
    int burn;
    int at;
    int slot;
    int loads[$];

    lookup_settle();
    reg_a = pick(5, 7);
    reg_b = pick(8, 10);
    reg_c = pick(11, 12);
    foreach (load_reg[i]) load_reg[i] = -1;
    load_reg[0] = reg_a;
    load_reg[2] = reg_b;
    load_reg[4] = reg_a;
    load_reg[6] = reg_c;
    load_reg[8] = reg_b;
    reader_src[1] = '{reg_a, reg_b};
    reader_src[3] = '{reg_b, reg_a};
    reader_src[5] = '{reg_a, reg_b};
    reader_src[7] = '{reg_c, reg_a};
    reader_src[9] = '{reg_b, reg_c};

    // tags up to the group, whose item split takes tag 0
    burn = int'(tag_t'(tag_t'(-split) - next_tag));
    for (int k = 0; k < burn; k++) begin
      instr_t item;
      if (k % 2 == 0)
        item = mk_op(
            OP_ADD, FMT_D64_DPD, RM_TIES_EVEN, stable_reg(), stable_reg(), 0, pick(28, 31)
        );
      else item = mk_store(stable_reg(), 1'($urandom_range(1)));
      add(item);
    end
    for (int i = 0; i < 10; i++) begin
      instr_t item;
      logic [FMT_W-1:0] fmt;
      fmt = 3'($urandom_range(2));
      if (load_reg[i] >= 0) begin
        item = held_load(load_reg[i], 1'($urandom_range(1)));
        loads.push_back(i);
      end else begin
        item =
            mk_op(OP_ADD, fmt, RM_TIES_EVEN, reader_src[i][0], reader_src[i][1], 0, pick(16, 19));
      end
      add(item);
      items[i] = item;
    end
    `LOOKUP_UNTIL(dispatched(items[9].seq), 200, "wrap group dispatched")
    check(seq_tag[items[split].seq] == 0, $sformatf(
          "testbench: item %0d of the wrap group has tag %0d", split, seq_tag[items[split].seq]));

    // data in program order, reversed or shuffled
    if (order == 1) loads.reverse();
    if (order == 2) loads.shuffle();
    at = cycle + 1;
    foreach (loads[k]) begin
      send_data(items[loads[k]].seq, at);
      at += pick(1, 3);
    end
    lookup_settle();
    wrap_groups++;

    for (int r = 1; r < 10; r += 2) begin
      int reader_tag;
      if (!issued(items[r].seq)) continue;
      reader_tag = seq_tag[items[r].seq];
      for (int s = 0; s < 2; s++) begin
        int producer;
        producer = -1;
        for (int i = 0; i < r; i++) if (load_reg[i] == reader_src[r][s]) producer = i;
        if (producer >= 0 && seq_tag[items[producer].seq] > reader_tag) wrap_older++;
        for (int i = r + 1; i < 10; i++) begin
          if (load_reg[i] == reader_src[r][s] && seq_disp[items[i].seq] < seq_issue[items[r].seq] &&
              seq_tag[items[i].seq] < reader_tag)
            wrap_younger++;
        end
      end
    end
  endtask

  task automatic test_lsq_wrap();
    preload();
    for (int split = 1; split <= 9; split++) begin
      for (int order = 0; order < 3; order++) begin
        wrap_group(split, order);
        if (hung) return;
      end
    end
    $display("wrap: %0d groups, %0d lookups of an older load across the wrap, %0d of a younger one",
             wrap_groups, wrap_older, wrap_younger);
    check(wrap_older > 0, "no reader after the wrap took an older load before it");
    check(wrap_younger > 0, "no reader before the wrap passed over a younger load after it");
    dump_registers();
  endtask

  // flushes that remove a load and its reader, or a younger load beside an older reader

  int flush_load_made;
  int flush_in_dispatch;
  int flush_reuse;
  int flush_beside_reuse;
  int flush_younger_made;
  int flush_younger_done;
  int flush_younger_waiting;
  int flush_younger_in_dispatch;
  int flush_younger_reuse;
  int flush_reader_ahead;

  // a reader dispatched after the flush and ahead of the new load waits beside it
  function automatic void count_reader_ahead(int reader_seq, int load_seq);
    bit beside;
    beside = issued(reader_seq) && seq_disp[reader_seq] <= seq_disp[load_seq];
    if (beside && seq_issue[reader_seq] > seq_disp[load_seq]) flush_reader_ahead++;
  endfunction

  // the load is next to dispatch, and the reader goes beside it
  function automatic bit reader_beside(int load_seq, int reader_seq);
    return next_to_dispatch(load_seq) && prog.size() > 1 && prog[1].seq == reader_seq &&
        prog[1].gap == 0;
  endfunction

  // flush tag set at the load, given the tag that it takes when it is next to dispatch
  function automatic tag_t tag_before(int seq);
    if (dispatched(seq)) return tag_t'(seq_tag[seq]) - 1'b1;
    return next_tag - 1'b1;
  endfunction

  task automatic flush_load_case(int offset, int later, int data, bit survivor, int position);
    instr_t blocker_load;
    instr_t blocker;
    instr_t survivor_reader;
    instr_t load;
    instr_t reader;
    instr_t fresh_load;
    instr_t fresh_reader;
    instr_t ahead_reader;
    bit reader_ahead;
    int slot;
    int x;
    int y;
    int flush_cycle;
    int push_cycle;
    int release_at;
    int due;
    bit made;
    bit reused;
    data_t avoid[$];

    x = pick(5, 12);
    y = pick(13, 15);
    lookup_align(position - int'(survivor));
    if (survivor) begin
      blocker_load = held_load(y, 1'($urandom_range(1)));
      add(blocker_load);
      blocker = mk_op(OP_ADD, FMT_D64_DPD, RM_TIES_EVEN, y, stable_reg(), 0, pick(28, 31));
      add(blocker);
      survivor_reader = lookup_reader(x, slot);
      add(survivor_reader);
    end
    load = held_load(x, 1'($urandom_range(1)));
    add(load);
    reader = lookup_reader(x, slot);
    reader.gap = int'($urandom_range(2));
    add(reader);

    // flush at the load while its reader waits, or in the reader's dispatch cycle
    if (offset == 0) begin
      `LOOKUP_UNTIL(next_to_dispatch(reader.seq) || reader_beside(load.seq, reader.seq), 60,
                        "reader next to dispatch")
      force_flush_tag = tag_before(load.seq);
    end else begin
      `LOOKUP_UNTIL(dispatched(reader.seq) && cycle >= seq_disp[reader.seq] + offset - 1, 60,
                    "reader dispatched")
      force_flush_tag = tag_before(load.seq);
    end
    force_flush = 1'b1;
    tick();
    flush_cycle = cycle;

    // new loads and readers in the freed entries, the older reader released after them
    while (cycle < flush_cycle + later - 1) tick();
    push_cycle   = cycle;
    reader_ahead = survivor && $urandom_range(1) != 0;
    if (reader_ahead) begin
      ahead_reader = lookup_reader(x, slot);
      add(ahead_reader);
    end
    fresh_load = held_load(x, 1'($urandom_range(1)));
    if (reader_ahead) fresh_load.gap = int'($urandom_range(1));
    avoid.push_back(spec_rf[x]);
    fresh_load.ld_data = distinct_data(avoid);
    add(fresh_load);
    fresh_reader = lookup_reader(x, slot);
    add(fresh_reader);
    add_new(quick_load(pick(20, 27)));
    release_at = push_cycle + pick(1, 4);
    if (survivor) send_data(blocker_load.seq, release_at);
    `LOOKUP_UNTIL(dispatched(fresh_load.seq), 30, "new load dispatched")

    // the older reader issues in the cycle after release_at
    case (data)
      DATA_BEFORE: due = release_at - 1;
      DATA_IN: due = release_at + 1;
      default: due = release_at + pick(2, 4);
    endcase
    if (due <= cycle) due = cycle + 1;
    if (due == release_at) due++;
    send_data(fresh_load.seq, due);
    lookup_settle();

    made = dispatched(reader.seq) && !issued(reader.seq) && !committed(load.seq);
    made = made && seq_disp[reader.seq] <= flush_cycle;
    if (!made) return;
    flush_load_made++;
    if (seq_disp[reader.seq] == flush_cycle) flush_in_dispatch++;
    reused = seq_lsq_index[fresh_load.seq] == seq_lsq_index[load.seq];
    if (reused && issued(fresh_reader.seq)) flush_reuse++;
    if (survivor) begin
      reused = issued(survivor_reader.seq);
      if (reused && seq_issue[survivor_reader.seq] > seq_disp[fresh_load.seq]) flush_beside_reuse++;
    end
    if (reader_ahead) count_reader_ahead(ahead_reader.seq, fresh_load.seq);
  endtask

  task automatic flush_younger_case(int offset, bit younger_data, int later, int reader_wait,
                                    int position);
    instr_t blocker_load;
    instr_t blocker;
    instr_t reader;
    instr_t younger;
    instr_t younger_reader;
    instr_t fresh_load;
    instr_t fresh_reader;
    instr_t ahead_reader;
    bit reader_ahead;
    int slot;
    int x;
    int y;
    int flush_cycle;
    int push_cycle;
    int due;
    bit older_load;
    bit made;
    data_t avoid[$];

    x = pick(5, 12);
    y = pick(13, 15);
    older_load = 1'($urandom_range(1));
    lookup_align(position - 1 - int'(older_load));
    blocker_load = held_load(y, 1'($urandom_range(1)));
    add(blocker_load);
    // an older load with data stays uncommitted behind the held one and supplies the reader
    if (older_load) add_new(quick_load(x));
    blocker = mk_op(OP_ADD, FMT_D64_DPD, RM_TIES_EVEN, y, stable_reg(), 0, pick(28, 31));
    add(blocker);
    reader = lookup_reader(x, slot);
    add(reader);
    younger = younger_data ? quick_load(x) : held_load(x, 1'($urandom_range(1)));
    younger.gap = 1;
    add(younger);
    younger_reader = lookup_reader(x, slot);
    add(younger_reader);

    if (offset == 0) begin
      `LOOKUP_UNTIL(next_to_dispatch(younger.seq) && dispatched(reader.seq), 60,
                        "younger load next to dispatch")
    end else begin
      `LOOKUP_UNTIL(dispatched(younger.seq) && cycle >= seq_disp[younger.seq] + offset - 1, 60,
                    "younger load dispatched")
    end
    force_flush_tag = tag_t'(seq_tag[reader.seq]);
    force_flush = 1'b1;
    tick();
    flush_cycle = cycle;

    while (cycle < flush_cycle + later - 1) tick();
    push_cycle   = cycle;
    reader_ahead = $urandom_range(1) != 0;
    if (reader_ahead) begin
      ahead_reader = lookup_reader(x, slot);
      add(ahead_reader);
    end
    fresh_load = held_load(x, 1'($urandom_range(1)));
    if (reader_ahead) fresh_load.gap = int'($urandom_range(1));
    avoid.push_back(expected_operand(reader.seq, slot));
    fresh_load.ld_data = distinct_data(avoid);
    add(fresh_load);
    fresh_reader = lookup_reader(x, slot);
    add(fresh_reader);
    send_data(blocker_load.seq, push_cycle + reader_wait);
    `LOOKUP_UNTIL(dispatched(fresh_load.seq), 30, "new load dispatched")
    due = push_cycle + reader_wait + pick(0, 3);
    if (due == push_cycle + reader_wait) due--;
    if (due <= cycle) due = cycle + 1;
    send_data(fresh_load.seq, due);
    lookup_settle();

    made = dispatched(younger.seq) && !committed(younger.seq) && issued(reader.seq);
    made = made && seq_disp[younger.seq] <= flush_cycle;
    made = made && seq_issue[reader.seq] > seq_disp[fresh_load.seq];
    made = made && seq_lsq_index[fresh_load.seq] == seq_lsq_index[younger.seq];
    if (!made) return;
    flush_younger_made++;
    if (seq_disp[younger.seq] == flush_cycle) flush_younger_in_dispatch++;
    else if (seq_data.exists(younger.seq) && seq_data[younger.seq] < flush_cycle)
      flush_younger_done++;
    else flush_younger_waiting++;
    if (issued(fresh_reader.seq)) flush_younger_reuse++;
    if (reader_ahead) count_reader_ahead(ahead_reader.seq, fresh_load.seq);
  endtask

  task automatic test_lsq_flush();
    int count;
    preload();
    count = 0;
    for (int offset = 0; offset <= 4; offset++) begin
      for (int later = 1; later <= 3; later++) begin
        for (int survivor = 0; survivor < 2; survivor++) begin
          flush_load_case(offset, later, count % 3, survivor != 0, count % LSQ_DEPTH);
          count++;
          if (hung) return;
        end
      end
    end
    // a younger load with data is flushed after its data has come
    for (int offset = 0; offset <= 4; offset++) begin
      for (int data = 0; data < 2; data++) begin
        for (int later = 1; later <= 3; later++) begin
          int flush_offset;
          int reader_wait;
          flush_offset = data != 0 && offset > 0 ? offset + 2 : offset;
          reader_wait  = pick(1, 5);
          flush_younger_case(flush_offset, data != 0, later, reader_wait, count % LSQ_DEPTH);
          count++;
          if (hung) return;
        end
      end
    end
    $display(
        "flushed load and reader: %0d (%0d in the reader's dispatch cycle), entry reused %0d, older reader beside it %0d",
        flush_load_made, flush_in_dispatch, flush_reuse, flush_beside_reuse);
    $display(
        "flushed younger load beside an older reader: %0d (in its dispatch cycle %0d, with data %0d, waiting %0d), entry reused %0d",
        flush_younger_made, flush_younger_in_dispatch, flush_younger_done, flush_younger_waiting,
        flush_younger_reuse);
    $display("readers dispatched after the flush and ahead of the new load: %0d",
             flush_reader_ahead);
    check(flush_load_made > 0, "no flush removed a load while its reader waited");
    check(flush_in_dispatch > 0, "no flush came in the reader's dispatch cycle");
    check(flush_load_made - flush_in_dispatch > 0, "no flush came after the reader's dispatch");
    check(flush_reuse > 0, "no new load and reader took a flushed entry");
    check(flush_beside_reuse > 0, "no older reader looked up beside a reused entry");
    check(flush_younger_made > 0, "no flush removed a younger load while an older reader waited");
    check(flush_younger_in_dispatch > 0, "no younger load was flushed in its dispatch cycle");
    check(flush_younger_done > 0, "no flushed younger load had its data");
    check(flush_younger_waiting > 0, "no flushed younger load was waiting for data");
    check(flush_younger_reuse > 0, "no new reader took the load in the freed entry");
    check(flush_reader_ahead > 0, "no reader dispatched after a flush waited beside a newer load");
    dump_registers();
  endtask

  // reset with the IQ full of readers waiting on loads, then a load and a reader at once

  int reset_full;
  int reset_pairs[2];

  task automatic reset_case(int length, bit reader_first, int loads, int position);
    instr_t load;
    instr_t reader;
    instr_t later_reader;
    instr_t stale_reader;
    int slot;
    int x;
    bit taken;

    // readers of a load with data go ahead into the pipes and the CB
    lookup_align(position);
    add_new(quick_load(13));
    for (int k = 0; k < 3; k++) begin
      reader = lookup_reader(13, slot);
      add(reader);
    end
    for (int k = 0; k < loads; k++) add_new(held_load(5 + k, 1'($urandom_range(1))));
    for (int k = 0; k < 12; k++) begin
      reader = lookup_reader(5 + k % loads, slot);
      add(reader);
    end
    `LOOKUP_UNTIL(iq_waiting() == IQ_DEPTH && !op_ready, 200, "IQ full of waiting readers")
    wait_cycles(int'($urandom_range(3)));
    if (iq_waiting() == IQ_DEPTH && !op_ready) reset_full++;

    // offered through the reset, taken in the first cycle after it
    prog.delete();
    x = pick(9, 12);
    load = mk_load(x, 1'($urandom_range(1)));
    load.ld_delay = reader_first ? 8 : pick(1, 3);
    reader = lookup_reader(x, slot);
    if (reader_first) begin
      add(reader);
      add(load);
      later_reader = lookup_reader(x, slot);
      add(later_reader);
    end else begin
      add(load);
      add(reader);
    end
    stale_reader = lookup_reader(5, slot);
    add(stale_reader);
    reset_left = length;
    wait_cycles(length + 2);
    lookup_settle();
    taken = dispatched(load.seq) && dispatched(reader.seq);
    taken = taken && seq_disp[load.seq] == reset_exit_cycle;
    taken = taken && seq_disp[reader.seq] == reset_exit_cycle;
    check(taken, $sformatf(
          "load and reader not both taken in the first cycle after a %0d-cycle reset", length));
    if (taken) reset_pairs[reader_first]++;

    // a reader older than the load has no producer in flight, and the queues are empty
    if (reader_first) begin
      int issue_cycle;
      issue_cycle = issued(reader.seq) ? seq_issue[reader.seq] : -1;
      check(issue_cycle == reset_exit_cycle + 1, $sformatf(
            "reader taken beside a younger load after reset issued in cycle %0d, expected %0d",
            issue_cycle,
            reset_exit_cycle + 1
            ));
    end
    check(issued(stale_reader.seq), "reader of a register loaded before the reset never issued");
    preload();
  endtask

  task automatic test_lsq_reset();
    int count;
    preload();
    count = 0;
    for (int length = 1; length <= 3; length++) begin
      for (int order = 0; order < 2; order++) begin
        for (int variant = 0; variant < 4; variant++) begin
          reset_case(length, order != 0, 1 + variant, (count * 5) % LSQ_DEPTH);
          count++;
          if (hung) return;
        end
      end
    end
    $display(
        "reset with the IQ full of waiting readers: %0d; first-cycle pairs, load older %0d, reader older %0d",
        reset_full, reset_pairs[0], reset_pairs[1]);
    check(reset_full == count, $sformatf(
          "the IQ was full of waiting readers at %0d of %0d resets", reset_full, count));
    check(reset_pairs[0] > 0 && reset_pairs[1] > 0, "a first-cycle pair order never ran");
    dump_registers();
  endtask

  // producer lookup over the completion buffer

  // registers: 1 to 4 stable sources, 5 to 12 looked up, 16 to 19 reader destinations, 28 to 31
  // fillers
  localparam int CB_FAST = 0;
  localparam int CB_MID = 1;
  localparam int CB_SLOW = 2;
  localparam int CB_LATE = 3;
  localparam logic [OPC_W-1:0] CB_WRITER_OPS[4] = '{OP_ADD, OP_MUL, OP_DIV, OP_EXP};

  int cb_cases;
  int cb_chain_cases[5];
  int cb_chain_made[5];
  int cb_chain_wrap[5];
  int cb_in_flight[5];
  int cb_high_catch;
  int cb_oldest_catch;
  int cb_young_done;
  int cb_old_done;
  int cb_old_committed;
  int cb_lsq_younger;
  int cb_lsq_older;
  int cb_positions[4];
  int cb_two_writers;
  int cb_flush_keep;
  int cb_flush_rf;
  int cb_flush_at_once;
  int cb_flush_reuse;
  int cb_flush_pending;
  int cb_pair[2];

  // add an item and return its number, for items kept in arrays
  function automatic int added(instr_t in);
    add(in);
    return in.seq;
  endfunction

  // the next operation to issue takes CB entry index, counting allocations from reset
  task automatic cb_align(int index);
    int count;
    lookup_settle();
    count = ((index - cb_allocations) % CB_ENTRIES + CB_ENTRIES) % CB_ENTRIES;
    for (int k = 0; k < count; k++)
      add_new(mk_op(OP_COPY, FMT_D64_DPD, RM_TIES_EVEN, stable_reg(), 0, 0, pick(28, 31)));
    if (count > 0) lookup_settle();
  endtask

  function automatic instr_t cb_writer(int r, int speed);
    /* verilator no_inline_task */
    logic [FMT_W-1:0] fmt;
    fmt = 3'($urandom_range(3));
    return mk_op(CB_WRITER_OPS[speed], fmt, RM_TIES_EVEN, stable_reg(), stable_reg(), stable_reg(),
                 r, {$urandom, $urandom});
  endfunction

  // a copy, add or FMA that reads r in positions source slots and stable registers elsewhere
  function automatic instr_t cb_reader(int r, int positions);
    /* verilator no_inline_task */
    int src[NUM_SRC];
    int used;
    int first;
    logic [OPC_W-1:0] opcode;
    logic [FMT_W-1:0] fmt;
    for (int i = 0; i < NUM_SRC; i++) src[i] = stable_reg();
    if (positions == 1) used = pick(1, 3);
    else used = positions == 3 ? 3 : pick(2, 3);
    opcode = used == 1 ? OP_COPY : (used == 2 ? OP_ADD : OP_FMA);
    fmt = used == 1 ? 3'($urandom_range(3)) : 3'($urandom_range(2));
    first = int'($urandom_range(used - 1));
    for (int k = 0; k < positions; k++) src[(first+k)%used] = r;
    return mk_op(opcode, fmt, RM_TIES_EVEN, src[0], src[1], src[2], pick(16, 19));
  endfunction

  // an add or FMA that reads r and s, in either order
  function automatic instr_t cb_reader_two(int r, int s);
    /* verilator no_inline_task */
    int src[NUM_SRC];
    bit fma;
    fma = $urandom_range(1) != 0;
    for (int i = 0; i < NUM_SRC; i++) src[i] = stable_reg();
    if ($urandom_range(1) != 0) begin
      src[0] = r;
      src[fma ? 2 : 1] = s;
    end else begin
      src[0] = s;
      src[1] = r;
    end
    return mk_op(fma ? OP_FMA : OP_ADD, 3'($urandom_range(2)), RM_TIES_EVEN, src[0], src[1], src[2],
                 pick(16, 19));
  endfunction

  function automatic int cb_report(int seq);
    return seq_report.exists(seq) ? seq_report[seq] : 1 << 30;
  endfunction

  // the value of item seq as a reader sees it in source key
  function automatic bit cb_differs(int key, int seq);
    data_t seen;
    data_t expect_value;
    seen = seq_value[seq];
    expect_value = lookup_expect[key];
    return lookup_wide[key] ? seen != expect_value : seen[INT_W-1:0] != expect_value[INT_W-1:0];
  endfunction

  function automatic int cb_producer(int key);
    int youngest;
    youngest = -1;
    if (lookup_cb[key].size() > 0) youngest = lookup_cb[key][$];
    if (lookup_ld[key].size() > 0 && lookup_ld[key][$] > youngest) youngest = lookup_ld[key][$];
    return youngest;
  endfunction

  // what the lookups of one reader met, from the producers in flight in its issue cycle
  function automatic void cb_account(int reader, instr_t item);
    int issue;
    int producers[NUM_SRC];
    bit counted_positions;
    if (!seq_alloc.exists(reader)) return;
    issue = seq_alloc[reader];
    counted_positions = 1'b0;
    for (int i = 0; i < NUM_SRC; i++) begin
      int key;
      int cbw[$];
      int lds[$];
      int producer;
      int writers;
      int earlier[$];
      bit committed_beside;
      producers[i] = -1;
      key = reader * NUM_SRC + i;
      if (!lookup_cb.exists(key)) continue;
      cbw = lookup_cb[key];
      lds = lookup_ld[key];
      foreach (cbw[k])
        check(seq_cb_index[cbw[k]] == seq_cb_tail[cbw[k]], $sformatf(
              "CB entry of item %0d is %0d, expected %0d from the allocations since reset",
              cbw[k],
              seq_cb_tail[cbw[k]],
              seq_cb_index[cbw[k]]
              ));
      producer = cb_producer(key);
      producers[i] = producer;
      if (producer < 0) continue;
      if (lds.size() > 0 && producer == lds[$]) begin
        if (cbw.size() > 0 && cb_differs(key, cbw[$])) cb_lsq_younger++;
        continue;
      end

      writers = cbw.size() > 4 ? 4 : cbw.size();
      cb_in_flight[writers]++;
      if (lds.size() > 0 && cb_differs(key, lds[$])) cb_lsq_older++;
      for (int k = 0; k < cbw.size() - 1; k++) begin
        int w;
        bit in_cb;
        w = cbw[k];
        in_cb = !seq_commit.exists(w) || seq_commit[w] > issue;
        if (!in_cb) continue;
        if (cb_differs(key, w)) begin
          if (seq_cb_index[w] > seq_cb_index[producer]) cb_high_catch++;
          if (k == 0) cb_oldest_catch++;
        end
        if (cb_report(w) > issue && cb_report(producer) <= issue) cb_young_done++;
        if (cb_report(w) < cb_report(producer) &&
            (cb_report(w) > lookup_head[reader] ? cb_report(w) : lookup_head[reader]) <
            cb_report(producer))
          cb_old_done++;
      end

      // an older writer of the register committed while the reader waited on an unfinished one
      committed_beside = 1'b0;
      earlier = reg_writer_seqs[item.src[i]];
      foreach (earlier[k]) begin
        int w;
        w = earlier[k];
        if (w >= producer || !seq_alloc.exists(w) || !seq_commit.exists(w)) continue;
        if (seq_commit[w] >= seq_disp[reader] && seq_commit[w] < issue &&
            cb_report(producer) > seq_commit[w])
          committed_beside = 1'b1;
      end
      if (committed_beside) cb_old_committed++;
    end

    // one register in several slots, and two registers from different writers
    for (int i = 0; i < NUM_SRC; i++) begin
      int slots;
      int key;
      if (producers[i] < 0 || counted_positions) continue;
      key = reader * NUM_SRC + i;
      if (lookup_ld[key].size() > 0 && producers[i] == lookup_ld[key][$]) continue;
      if (lookup_cb[key].size() < 2) continue;
      slots = 0;
      for (int j = 0; j < NUM_SRC; j++)
        if (lookup_cb.exists(reader * NUM_SRC + j) && item.src[j] == item.src[i]) slots++;
      if (slots >= 2) begin
        cb_positions[slots]++;
        counted_positions = 1'b1;
      end
    end
    for (int i = 0; i < NUM_SRC; i++) begin
      for (int j = i + 1; j < NUM_SRC; j++) begin
        int key_i;
        int key_j;
        key_i = reader * NUM_SRC + i;
        key_j = reader * NUM_SRC + j;
        if (producers[i] < 0 || producers[j] < 0 || producers[i] == producers[j]) continue;
        if (item.src[i] == item.src[j]) continue;
        if (lookup_ld[key_i].size() > 0 && producers[i] == lookup_ld[key_i][$]) continue;
        if (lookup_ld[key_j].size() > 0 && producers[j] == lookup_ld[key_j][$]) continue;
        cb_two_writers++;
      end
    end
  endfunction

  function automatic int cb_slots(int seq);
    int count;
    count = 0;
    for (int i = 0; i < NUM_SRC; i++) if (lookup_cb.exists(seq * NUM_SRC + i)) count++;
    return count;
  endfunction

  // the writers in flight that the lookup of one source of reader met
  function automatic int cb_met(int reader, int r, instr_t item);
    for (int i = 0; i < NUM_SRC; i++) begin
      if (lookup_cb.exists(reader * NUM_SRC + i) && item.src[i] == reg_t'(r))
        return lookup_cb[reader*NUM_SRC+i].size();
    end
    return -1;
  endfunction

  function automatic int cb_producer_of(int reader, int r, instr_t item);
    for (int i = 0; i < NUM_SRC; i++) begin
      if (lookup_cb.exists(reader * NUM_SRC + i) && item.src[i] == reg_t'(r))
        return cb_producer(reader * NUM_SRC + i);
    end
    return -2;
  endfunction

  function automatic void cb_account_all(instr_t readers[$]);
    foreach (readers[i]) cb_account(readers[i].seq, readers[i]);
  endfunction

  // writers of one register with a reader behind each, all held in the CB until the last issues
  task automatic cb_chain_case(int writers, int start);
    instr_t writer[4];
    instr_t reader[4];
    instr_t readers[$];
    int x;
    bit made;
    bit wrapped;

    x = pick(5, 12);
    cb_align(start);
    late_latency[0] = pick(20, 40);
    commit_hold = 1'b1;
    for (int k = 0; k < writers; k++) begin
      writer[k] = cb_writer(x, $urandom_range(99) < 15 ? CB_SLOW : int'($urandom_range(1)));
      writer[k].seq = added(writer[k]);
      reader[k] = cb_reader(x, pick(1, 3));
      reader[k].seq = added(reader[k]);
      readers.push_back(reader[k]);
    end
    `LOOKUP_UNTIL(issued(reader[writers-1].seq), 400, "last reader of the chain issued")
    wait_cycles(pick(0, 3));
    commit_hold = 1'b0;
    lookup_settle();
    late_latency[0] = -1;

    cb_cases++;
    cb_chain_cases[writers]++;
    cb_account_all(readers);
    made = 1'b1;
    wrapped = 1'b0;
    for (int k = 0; k < writers; k++) begin
      made = made && issued(reader[k].seq) && cb_met(reader[k].seq, x, reader[k]) == k + 1;
      made = made && cb_producer_of(reader[k].seq, x, reader[k]) == writer[k].seq;
      if (k > 0 && seq_cb_index[writer[k].seq] < seq_cb_index[writer[0].seq]) wrapped = 1'b1;
    end
    if (!made) return;
    cb_chain_made[writers]++;
    if (wrapped) cb_chain_wrap[writers]++;
  endtask

  // writers of one register and one reader behind them, one writer slow, commits held or not
  task automatic cb_order_case(int writers, int start, int slow, bit hold, int slow_latency);
    instr_t writer[4];
    instr_t readers[$];
    instr_t reader;
    int x;

    x = pick(5, 12);
    cb_align(start);
    late_latency[0] = slow_latency;
    late_latency[1] = slow_latency + pick(0, 6);
    commit_hold = hold;
    for (int k = 0; k < writers; k++) begin
      int speed;
      speed = k == slow ? CB_SLOW : int'($urandom_range(1));
      // a second long writer on the elementary unit, so that two stay unfinished
      if (writers == 4 && k == (slow + 2) % 4 && $urandom_range(1) != 0) speed = CB_LATE;
      writer[k] = cb_writer(x, speed);
      writer[k].seq = added(writer[k]);
    end
    reader = cb_reader(x, pick(1, 3));
    add(reader);
    readers.push_back(reader);
    `LOOKUP_UNTIL(issued(reader.seq), 400, "reader behind the writers issued")
    wait_cycles(pick(0, 3));
    commit_hold = 1'b0;
    lookup_settle();
    late_latency = '{-1, -1};
    cb_cases++;
    cb_account_all(readers);
  endtask

  // Writers of one register with their readers are held in the CB, and a flush removes the
  // younger ones. New readers go in at once, then new writers in the freed entries and their
  // readers.
  task automatic cb_flush_case(int start, int keep, bit slow_kept, int offset, bit reader_first);
    instr_t writer[3];
    instr_t reader[3];
    instr_t fresh_reader;
    instr_t fresh_writer[2];
    instr_t late_reader;
    instr_t readers[$];
    int x;
    int flush_cycle;
    int kept;
    int producer;
    bit reused;

    x = pick(5, 12);
    cb_align(start);
    late_latency[0] = pick(30, 45);
    commit_hold = 1'b1;
    for (int k = 0; k < 3; k++) begin
      writer[k] = cb_writer(x, (k == keep - 1 && slow_kept) ? CB_SLOW : int'($urandom_range(1)));
      writer[k].seq = added(writer[k]);
      // the reader of a slow kept writer would hold the younger writers in the IQ
      reader[k] = cb_reader(x, pick(1, 3));
      if (!(k == keep - 1 && slow_kept)) begin
        reader[k].seq = added(reader[k]);
        readers.push_back(reader[k]);
      end
    end

    // the flush keeps writer keep-1 and its reader, at the last writer's issue or after it
    `LOOKUP_UNTIL(issued(writer[2].seq) && cycle >= seq_alloc[writer[2].seq] + offset &&
                  prog.size() == 0, 300, "last writer issued")
    force_flush_tag = keep == 0 ? tag_t'(seq_tag[writer[0].seq]) - 1'b1 :
        (seq_disp.exists(reader[keep-1].seq) ? tag_t'(seq_tag[reader[keep-1].seq]) :
         tag_t'(seq_tag[writer[keep-1].seq]));
    force_flush = 1'b1;
    tick();
    flush_cycle = cycle;

    // at once: a reader that must take the oldest writer left, then writers in the freed entries
    fresh_reader = cb_reader(x, pick(1, 3));
    fresh_writer[0] = cb_writer(x, int'($urandom_range(1)));
    fresh_writer[1] = cb_writer(x, int'($urandom_range(1)));
    late_reader = cb_reader(x, pick(1, 3));
    if (reader_first) add(fresh_reader);
    for (int n = 0; n < 2; n++) begin
      fresh_writer[n].seq = added(fresh_writer[n]);
    end
    add(late_reader);
    readers.push_back(late_reader);
    if (reader_first) readers.push_front(fresh_reader);
    `LOOKUP_UNTIL(issued(late_reader.seq), 300, "reader of the new writers issued")
    wait_cycles(pick(0, 3));
    commit_hold = 1'b0;
    lookup_settle();
    late_latency[0] = -1;
    cb_cases++;
    cb_account_all(readers);

    kept = keep == 0 ? -1 : writer[keep-1].seq;
    for (int k = keep; k < 3; k++) begin
      if (!seq_alloc.exists(writer[k].seq) || !seq_flush.exists(writer[k].seq)) return;
    end
    if (reader_first && issued(fresh_reader.seq)) begin
      producer = cb_producer_of(fresh_reader.seq, x, fresh_reader);
      if (producer == kept && keep > 0) cb_flush_keep++;
      if (producer == -1 && keep == 0 && cb_met(fresh_reader.seq, x, fresh_reader) == 0)
        cb_flush_rf++;
      if (producer == kept && seq_disp[fresh_reader.seq] == flush_cycle + 1) cb_flush_at_once++;
      if (producer == kept && keep > 0 && cb_report(kept) > lookup_head[fresh_reader.seq])
        cb_flush_pending++;
    end
    reused = 1'b0;
    for (int n = 0; n < 2; n++) begin
      for (int k = keep; k < 3; k++) begin
        if (seq_alloc.exists(fresh_writer[n].seq) &&
            seq_cb_index[fresh_writer[n].seq] == seq_cb_index[writer[k].seq])
          reused = 1'b1;
      end
    end
    if (reused && issued(late_reader.seq) &&
        cb_producer_of(late_reader.seq, x, late_reader) == fresh_writer[1].seq)
      cb_flush_reuse++;
  endtask

  // a load of the register behind the CB writers or ahead of them
  task automatic cb_lsq_case(int start, bit load_younger, int writers, bit slow);
    instr_t readers[$];
    instr_t load;
    instr_t reader;
    int x;

    x = pick(5, 12);
    cb_align(start);
    late_latency[0] = pick(20, 40);
    commit_hold = 1'b1;
    load = held_load(x, 1'($urandom_range(1)));
    if (!load_younger) add(load);
    for (int k = 0; k < writers; k++)
      add_new(cb_writer(x, (slow && k == 0) ? CB_SLOW : int'($urandom_range(1))));
    if (load_younger) add(load);
    reader = cb_reader(x, pick(1, 3));
    add(reader);
    readers.push_back(reader);
    `LOOKUP_UNTIL(dispatched(reader.seq), 100, "reader dispatched")
    send_data(load.seq, cycle + pick(1, 20));
    `LOOKUP_UNTIL(issued(reader.seq), 400, "reader issued")
    wait_cycles(pick(0, 3));
    commit_hold = 1'b0;
    lookup_settle();
    late_latency[0] = -1;
    cb_cases++;
    cb_account_all(readers);
  endtask

  // one register in several slots, or two registers with writers of their own
  task automatic cb_source_case(int start, int variant);
    instr_t readers[$];
    instr_t reader;
    int x;
    int y;

    x = pick(5, 8);
    y = pick(9, 12);
    cb_align(start);
    commit_hold = 1'b1;
    for (int k = 0; k < 3; k++) begin
      add_new(cb_writer(x, int'($urandom_range(1))));
      if (variant == 2 && k < 2) add_new(cb_writer(y, int'($urandom_range(1))));
    end
    if (variant == 2) reader = cb_reader_two(x, y);
    else reader = cb_reader(x, variant + 2);
    add(reader);
    readers.push_back(reader);
    `LOOKUP_UNTIL(issued(reader.seq), 300, "reader issued")
    commit_hold = 1'b0;
    lookup_settle();
    cb_cases++;
    cb_account_all(readers);
  endtask

  // a load and a reader of the register in one cycle, in both lane orders, beside CB writers
  task automatic cb_pair_case(int start, bit reader_first);
    instr_t readers[$];
    instr_t load;
    instr_t reader;
    int x;
    int writers;
    int producer;
    bit made;

    x = pick(5, 12);
    writers = pick(1, 3);
    cb_align(start);
    commit_hold = 1'b1;
    for (int k = 0; k < writers; k++) add_new(cb_writer(x, int'($urandom_range(1))));
    load = held_load(x, 1'($urandom_range(1)));
    reader = cb_reader(x, pick(1, 3));
    if (reader_first) begin
      reader.gap = 2;
      add(reader);
      add(load);
    end else begin
      load.gap = 2;
      add(load);
      add(reader);
    end
    readers.push_back(reader);
    `LOOKUP_UNTIL(dispatched(load.seq) && dispatched(reader.seq), 60, "load and reader dispatched")
    send_data(load.seq, cycle + pick(1, 16));
    `LOOKUP_UNTIL(issued(reader.seq), 400, "reader issued")
    commit_hold = 1'b0;
    lookup_settle();
    cb_cases++;
    cb_account_all(readers);

    made = seq_disp[load.seq] == seq_disp[reader.seq] && issued(reader.seq);
    made = made && cb_met(reader.seq, x, reader) > 0;
    producer = cb_producer_of(reader.seq, x, reader);
    if (reader_first) made = made && seq_tag[load.seq] == int'(tag_t'(seq_tag[reader.seq] + 1));
    else made = made && seq_tag[reader.seq] == int'(tag_t'(seq_tag[load.seq] + 1));
    made = made && (reader_first ? producer != load.seq : producer == load.seq);
    if (made) cb_pair[reader_first]++;
  endtask

  task automatic test_cb_lookup();
    int count;
    preload();
    lookup_record = 1'b1;
    count = 0;

    // chains, started at every entry
    for (int writers = 2; writers <= 4; writers++) begin
      for (int start = 0; start < CB_ENTRIES; start++) begin
        cb_chain_case(writers, start);
        if (hung) return;
      end
    end

    // a slow writer at every position, commits held or free, around the wrap
    for (int writers = 2; writers <= 4; writers++) begin
      for (int slow = 0; slow < writers; slow++) begin
        for (int hold = 0; hold < 2; hold++) begin
          for (int rep = 0; rep < 3; rep++) begin
            cb_order_case(writers, CB_ENTRIES - 1 - count % writers, slow, hold != 0,
                          pick(15, 40));
            count++;
            if (hung) return;
          end
        end
      end
    end

    for (int keep = 0; keep < 3; keep++) begin
      for (int offset = 0; offset < 12; offset += 3) begin
        for (int variant = 0; variant < 4; variant++) begin
          cb_flush_case(count % CB_ENTRIES, keep, variant[0] && keep > 0, offset + pick(0, 2),
                        variant[1] || keep == 0 || $urandom_range(1) != 0);
          count++;
          if (hung) return;
        end
      end
    end

    for (int order = 0; order < 2; order++) begin
      for (int writers = 1; writers <= 3; writers++) begin
        for (int rep = 0; rep < 4; rep++) begin
          cb_lsq_case(count % CB_ENTRIES, order != 0, writers, rep[0]);
          count++;
          if (hung) return;
        end
      end
    end

    for (int variant = 0; variant < 3; variant++) begin
      for (int rep = 0; rep < 6; rep++) begin
        cb_source_case(count % CB_ENTRIES, variant);
        count++;
        if (hung) return;
      end
    end

    for (int order = 0; order < 2; order++) begin
      for (int rep = 0; rep < 8; rep++) begin
        cb_pair_case(count % CB_ENTRIES, order != 0);
        count++;
        if (hung) return;
      end
    end
    lookup_record = 1'b0;

    $display("cb lookup: %0d cases", cb_cases);
    for (int n = 2; n <= 4; n++)
      $display("  chains of %0d writers: %0d of %0d reached, %0d across the wrap", n,
               cb_chain_made[n], cb_chain_cases[n], cb_chain_wrap[n]);
    $display("  readers by CB writers in flight 1, 2, 3, 4+: %0d %0d %0d %0d", cb_in_flight[1],
             cb_in_flight[2], cb_in_flight[3], cb_in_flight[4]);
    $display(
        "  older writer at a higher entry %0d, oldest writer differs %0d; youngest done before an older %0d, the reverse %0d",
        cb_high_catch, cb_oldest_catch, cb_young_done, cb_old_done);
    $display("  older writer committed while the reader waited %0d", cb_old_committed);
    $display(
        "  flush: oldest writer left %0d (still running %0d, dispatched at once %0d), register file %0d, freed entries reused %0d",
        cb_flush_keep, cb_flush_pending, cb_flush_at_once, cb_flush_rf, cb_flush_reuse);
    $display("  load younger than the CB writers %0d, older %0d", cb_lsq_younger, cb_lsq_older);
    $display("  one register in 2 and 3 slots %0d %0d, two registers from two writers %0d",
             cb_positions[2], cb_positions[3], cb_two_writers);
    $display("  load and reader in one cycle, load older %0d, reader older %0d", cb_pair[0],
             cb_pair[1]);

    for (int n = 2; n <= 4; n++) begin
      check(cb_chain_made[n] > 0, $sformatf("no chain of %0d writers with their readers", n));
      check(cb_chain_wrap[n] > 0, $sformatf("no chain of %0d writers across the wrap", n));
      check(cb_in_flight[n] > 0, $sformatf("no reader met %0d CB writers", n));
    end
    check(cb_high_catch > 0, "no reader took a younger writer at a lower entry");
    check(cb_oldest_catch > 0, "no reader passed over an older writer");
    check(cb_young_done > 0, "no youngest writer done while an older one ran");
    check(cb_old_done > 0, "no older writer done while the youngest ran");
    check(cb_old_committed > 0, "no older writer committed while its younger writer ran");
    check(cb_flush_keep > 0, "no reader took the oldest writer left by a flush");
    check(cb_flush_pending > 0, "no reader waited on the writer left by a flush");
    check(cb_flush_at_once > 0, "no reader dispatched in the cycle after the flush");
    check(cb_flush_rf > 0, "no reader took the register file after a flush");
    check(cb_flush_reuse > 0, "no new writer reused a flushed writer's entry");
    check(cb_lsq_younger > 0, "no load younger than the CB writers won");
    check(cb_lsq_older > 0, "no CB writer won over an older load");
    check(cb_positions[2] > 0, "no reader of one register in two slots");
    check(cb_positions[3] > 0, "no reader of one register in three slots");
    check(cb_two_writers > 0, "no reader of two registers from two writers");
    check(cb_pair[0] > 0, "no load and its reader in one cycle");
    check(cb_pair[1] > 0, "no reader and a younger load in one cycle");
    dump_registers();
  endtask

  // a load committed behind a store that waits for the load-store unit, so that its entry stays
  // held, with readers of its register dispatched around the commit

  // registers: 1 to 4 stable sources, 5 to 12 looked up, 13 to 15 blockers, 16 to 19 reader
  // destinations, 20 to 27 fillers, 28 to 31 other destinations
  localparam int BESIDE_WRITER = 0;
  localparam int BESIDE_LOAD = 1;
  localparam int BESIDE_OTHER = 2;
  localparam int BESIDE_NONE = 3;
  localparam int YOUNGER_NONE = 0;
  localparam int YOUNGER_OP = 1;
  localparam int YOUNGER_LOAD = 2;
  localparam int VALUE_LOAD = 0;
  localparam int VALUE_BESIDE = 1;
  localparam int VALUE_YOUNGER = 2;
  localparam int HELD_READERS = 3;
  localparam int HOLD_MAX_CYCLES = 10;
  localparam string BESIDE_NAME[4] = '{
      "a writer of r",
      "a load of r",
      "a writer of another register",
      "nothing"
  };
  localparam string YOUNGER_NAME[3] = '{"none", "a CB writer", "an LSQ load"};
  localparam string VALUE_NAME[3] = '{
      "the committed load",
      "the lane 1 writer",
      "a younger producer"
  };
  localparam string OFFSET_NAME[3] = '{"in the commit cycle", "one cycle after", "later"};

  int held_cases;
  int held_made;
  int held_beside[4];
  int held_younger[3];
  int held_blocked[2];
  int held_hold[HOLD_MAX_CYCLES + 1];
  int held_position[LSQ_DEPTH];
  int held_writer_entry[CB_ENTRIES];
  int held_writer_next;
  int held_offset[3];
  int held_after_store;
  int held_value[3];
  int held_lookup[2];
  int held_finding;
  int held_wait_free;
  int held_wait_new;
  int held_new_reader;

  function automatic bit held_ready(int store_seq, int partner_seq);
    return prog.size() == 0 && committed(store_seq) && (partner_seq < 0 || reported(partner_seq));
  endfunction

  // the partner committed in lane 1 beside the load
  function automatic bit held_beside_commit(int seq, int commit_cycle);
    return committed(seq) && seq_commit[seq] == commit_cycle && seq_commit_lane[seq] == 1;
  endfunction

  task automatic held_case(int position, int beside, int younger, bit blocked, int hold, int later);
    instr_t store;
    instr_t load;
    instr_t partner;
    instr_t blocker_load;
    instr_t blocker;
    instr_t second;
    instr_t fresh[2];
    instr_t reader[HELD_READERS];
    instr_t late_reader;
    int slot[HELD_READERS];
    data_t expect_value[HELD_READERS];
    int producer[HELD_READERS];
    int late_slot;
    int late_producer;
    data_t avoid[$];
    data_t load_data;
    int x;
    int y;
    int fillers;
    int idx;
    int commit_cycle;
    int release_cycle;
    int taken;
    int start;
    bit released;
    bit placed;
    bit made;

    x = pick(5, 12);
    y = pick(13, 15);
    late_reader = blank();
    foreach (fresh[n]) fresh[n] = blank();
    if (beside == BESIDE_WRITER) begin
      cb_align(held_writer_next % CB_ENTRIES);
      held_writer_next++;
    end
    lookup_align(position - 1);
    st_ready_pct = 0;

    // the store, the load of x and its lane 1 partner
    store = mk_store(stable_reg(), 1'($urandom_range(1)));
    add(store);
    load = held_load(x, 1'($urandom_range(1)));
    add(load);
    load_data = load_value(load);
    case (beside)
      BESIDE_WRITER: partner = cb_writer(x, int'($urandom_range(1)));
      BESIDE_LOAD: partner = quick_load(x);
      BESIDE_OTHER:
      partner = mk_op(OP_COPY, FMT_D64_DPD, RM_TIES_EVEN, stable_reg(), 0, 0, pick(28, 31));
      default: partner = blank();
    endcase
    if (beside != BESIDE_NONE) add(partner);

    // a held load of y stops commit behind the pair, and an add of y keeps the readers in the IQ
    blocker_load = held_load(y, 1'($urandom_range(1)));
    add(blocker_load);
    second = blank();
    if (younger == YOUNGER_OP) begin
      second = cb_writer(x, int'($urandom_range(1)));
      add(second);
    end else if (younger == YOUNGER_LOAD) begin
      second = mk_load(x, 1'($urandom_range(1)));
      second.ld_delay = pick(1, 30);
      add(second);
    end

    // the LSQ is full, so the new loads take the entries of the store and the load
    fillers = LSQ_DEPTH - 3 - int'(beside == BESIDE_LOAD) - int'(younger == YOUNGER_LOAD);
    for (int k = 0; k < fillers; k++) add_new(quick_load(pick(20, 27)));
    if (blocked) begin
      blocker = mk_op(OP_ADD, FMT_D64_DPD, RM_TIES_EVEN, y, stable_reg(), 0, pick(28, 31));
      add(blocker);
    end
    `LOOKUP_UNTIL(held_ready(store.seq, partner.seq), 200, "store committed and partner done")

    // the load commits, and the readers follow in that cycle, in the next and later
    send_data(load.seq, cycle + 1);
    `LOOKUP_UNTIL(reported(load.seq), 20, "load reported")
    idx = lookup_index(load.seq);
    commit_cycle = idx >= 0 ? rob[idx].done_cycle + cmt_delay : cycle + 1;
    while (cycle < commit_cycle - 1) tick();
    for (int k = 0; k < HELD_READERS; k++) begin
      reader[k] = lookup_reader(x, slot[k]);
      reader[k].gap = k == 0 ? 0 : (k == 1 ? 1 : later - 1);
      reader[k].seq = added(reader[k]);
    end

    // the store leaves hold cycles after the commit, and new loads of x wait for the freed entries
    release_cycle = commit_cycle + hold;
    released = 1'b0;
    placed = 1'b0;
    start = cycle;
    while (!(released && placed) && !hung && cycle - start < 100) begin
      if (!released && cycle >= release_cycle - 1) begin
        st_ready_pct = 100;
        released = 1'b1;
      end
      if (!placed && dispatched(reader[HELD_READERS-1].seq)) begin
        for (int k = 0; k < HELD_READERS; k++) begin
          idx = lookup_index(reader[k].seq);
          expect_value[k] = expected_operand(reader[k].seq, slot[k]);
          producer[k] = idx >= 0 ? rob[idx].producer[slot[k]] : -2;
          avoid.push_back(expect_value[k]);
        end
        avoid.push_back(load_data);
        for (int n = 0; n < 2; n++) begin
          fresh[n] = mk_load(x, 1'($urandom_range(1)));
          fresh[n].ld_delay = pick(1, 8);
          fresh[n].ld_data = distinct_data(avoid);
          avoid.push_back(fresh[n].ld_data);
          fresh[n].seq = added(fresh[n]);
        end
        late_reader = lookup_reader(x, late_slot);
        late_reader.seq = added(late_reader);
        placed = 1'b1;
      end
      if (!(released && placed)) tick();
    end
    check(released && placed,
          "testbench: store release and new loads not placed within 100 cycles");
    `LOOKUP_UNTIL(dispatched(late_reader.seq), 100, "new loads and their reader dispatched")
    idx = lookup_index(late_reader.seq);
    late_producer = idx >= 0 ? rob[idx].producer[late_slot] : -2;
    send_data(blocker_load.seq, cycle + pick(1, 4));
    lookup_settle();
    st_ready_pct = 100;

    // count what the case reached
    held_cases++;
    taken = store_taken_tag == tag_t'(seq_tag[store.seq]) ? store_taken_cycle : -1;
    made  = committed(load.seq) && committed(store.seq) && committed(blocker_load.seq);
    if (!made) return;
    commit_cycle = seq_commit[load.seq];
    made = seq_commit_lane[load.seq] == 0 && seq_commit[store.seq] < commit_cycle;
    made = made && taken >= commit_cycle && taken - commit_cycle == hold;
    made = made && seq_lsq_index[load.seq] % LSQ_DEPTH == position;
    if (beside == BESIDE_NONE) made = made && seq_commit[blocker_load.seq] > commit_cycle;
    else made = made && held_beside_commit(partner.seq, commit_cycle);
    for (int k = 0; k < HELD_READERS; k++)
      made = made && issued(reader[k].seq) &&
          seq_disp[reader[k].seq] == commit_cycle + (k < 2 ? k : later);
    made = made && dispatched(fresh[1].seq) && issued(late_reader.seq);
    made = made && seq_lsq_index[fresh[0].seq] == seq_lsq_index[store.seq] + LSQ_DEPTH;
    made = made && seq_lsq_index[fresh[1].seq] == seq_lsq_index[load.seq] + LSQ_DEPTH;
    if (!made) return;

    held_made++;
    held_beside[beside]++;
    held_younger[younger]++;
    held_blocked[blocked]++;
    held_hold[hold]++;
    held_position[position]++;
    if (beside == BESIDE_WRITER) begin
      check(seq_cb_index[partner.seq] == seq_cb_tail[partner.seq], $sformatf(
            "CB entry of item %0d is %0d, expected %0d from the allocations since reset",
            partner.seq,
            seq_cb_tail[partner.seq],
            seq_cb_index[partner.seq]
            ));
      held_writer_entry[seq_cb_index[partner.seq]]++;
    end

    for (int k = 0; k < HELD_READERS; k++) begin
      int seq;
      int offset;
      int value;
      bit differs;
      seq = reader[k].seq;
      offset = seq_disp[seq] - commit_cycle;
      differs = expect_value[k][INT_W-1:0] != load_data[INT_W-1:0];
      if (seq_disp[seq] > taken) held_after_store++;
      else if (offset < 2) held_offset[offset]++;
      else held_offset[2]++;
      if (seq_issue[seq] <= taken) held_lookup[0]++;
      else held_lookup[1]++;
      if (seq_disp[seq] <= taken && seq_issue[seq] > taken) held_wait_free++;
      if (seq_issue[seq] > seq_disp[fresh[1].seq]) held_wait_new++;

      // the model's producer, or with none the register file after the commits
      value = -1;
      if (younger != YOUNGER_NONE && producer[k] == seq_tag[second.seq]) value = VALUE_YOUNGER;
      else if ((beside == BESIDE_WRITER || beside == BESIDE_LOAD) &&
               (producer[k] == -1 || producer[k] == seq_tag[partner.seq]))
        value = VALUE_BESIDE;
      else if (producer[k] == -1 || producer[k] == seq_tag[load.seq]) value = VALUE_LOAD;
      if (value == VALUE_LOAD || (value >= 0 && differs)) held_value[value]++;
      if (k == 0 && value == VALUE_BESIDE && beside == BESIDE_WRITER && differs &&
          seq_issue[seq] <= taken)
        held_finding++;
    end
    if (late_producer == seq_tag[fresh[1].seq]) held_new_reader++;
  endtask

  task automatic test_lsq_held();
    int count;
    int hold;
    int later;
    preload();
    count = 0;

    // every entry, partner and younger producer, with and without a blocker
    for (int position = 0; position < LSQ_DEPTH; position++) begin
      for (int variant = 0; variant < 12; variant++) begin
        hold  = count % (HOLD_MAX_CYCLES + 1);
        later = hold >= 3 ? pick(2, hold - 1) : pick(2, 6);
        held_case(position, variant / 3, variant % 3, position % 2 != 0, hold, later);
        count++;
        if (hung) return;
      end
    end

    $display("held store: %0d of %0d cases reached", held_made, held_cases);
    for (int i = 0; i < 4; i++)
      $display("  beside the load in lane 1 %s: %0d", BESIDE_NAME[i], held_beside[i]);
    $display("  younger producer none, CB writer, LSQ load: %0d %0d %0d", held_younger[0],
             held_younger[1], held_younger[2]);
    $display("  readers free, behind a blocker: %0d %0d", held_blocked[0], held_blocked[1]);
    $write("  store held 0 to %0d cycles after the commit:", HOLD_MAX_CYCLES);
    for (int i = 0; i <= HOLD_MAX_CYCLES; i++) $write(" %0d", held_hold[i]);
    $display("");
    $display(
        "  readers dispatched while the store is held in the commit cycle, one after, later: %0d %0d %0d; after it left %0d",
        held_offset[0], held_offset[1], held_offset[2], held_after_store);
    $display(
        "  readers taking the committed load, the lane 1 writer, a younger producer: %0d %0d %0d",
        held_value[0], held_value[1], held_value[2]);
    $display("  readers issued with the entry held, after the free: %0d %0d", held_lookup[0],
             held_lookup[1]);
    $display(
        "  reader in the commit cycle taking the lane 1 writer with the entry held %0d; waited across the free %0d, across the new loads %0d; new load taken %0d",
        held_finding, held_wait_free, held_wait_new, held_new_reader);

    check(held_made * 10 >= held_cases * 9, $sformatf(
          "only %0d of %0d held store cases reached", held_made, held_cases));
    for (int i = 0; i < 4; i++)
      check(held_beside[i] > 0, $sformatf("no load committed beside %s", BESIDE_NAME[i]));
    for (int i = 0; i < 3; i++)
      check(held_younger[i] > 0, $sformatf("no case with younger producer %s", YOUNGER_NAME[i]));
    for (int i = 0; i < 2; i++)
      check(held_blocked[i] > 0, $sformatf("no case with blocker %0d", i));
    for (int i = 0; i <= HOLD_MAX_CYCLES; i++)
      check(held_hold[i] > 0, $sformatf("no store held %0d cycles after the commit", i));
    for (int i = 0; i < LSQ_DEPTH; i++)
      check(held_position[i] > 0, $sformatf("no held load in entry %0d", i));
    for (int i = 0; i < CB_ENTRIES; i++)
      check(held_writer_entry[i] > 0, $sformatf("no lane 1 writer in CB entry %0d", i));
    for (int i = 0; i < 3; i++)
      check(held_offset[i] > 0, $sformatf(
            "no reader dispatched %s with the store held", OFFSET_NAME[i]));
    check(held_after_store > 0, "no reader dispatched after the store left");
    for (int i = 0; i < 3; i++)
      check(held_value[i] > 0, $sformatf("no reader taking %s", VALUE_NAME[i]));
    check(held_lookup[0] > 0, "no reader issued while the load's entry was held");
    check(held_lookup[1] > 0, "no reader issued after the load's entry was freed");
    check(held_finding > 0,
          "no reader in the commit cycle took the lane 1 writer while the load's entry was held");
    check(held_wait_free > 0, "no reader waited while the entries were freed");
    check(held_wait_new > 0, "no reader waited while the freed entries took new loads");
    check(held_new_reader > 0, "no reader took a new load in a freed entry");
    dump_registers();
  endtask

  // Bookings of an operation issued in cycle t, from the booking rules of the interface manual:
  // array inputs, multiplier exits, round entry and round exit (-1 for none).
  typedef struct {
    int in_at[3];
    int ins;
    int out_at[3];
    int outs;
    int entry;
    int exit_at;
  } booking_t;

  function automatic booking_t booked(logic [OPC_W-1:0] opcode, logic [FMT_W-1:0] fmt, int t);
    booking_t slots;
    logic [2:0] mask;
    slots.ins = 0;
    slots.outs = 0;
    slots.entry = -1;
    slots.exit_at = -1;
    case (opcode)
      OP_MUL, OP_FMA: begin
        slots.in_at[slots.ins++] = t + 3;
        if (fmt[1]) slots.in_at[slots.ins++] = t + 4;
        slots.entry = t + (fmt[1] ? 13 : 11);
        slots.out_at[slots.outs++] = slots.entry;
        slots.exit_at = slots.entry + (fmt[1] ? 3 : 2);
      end
      OP_CVT_FROM_B64, OP_CVT_TO_B64: begin
        for (int i = 0; i < 3; i++) begin
          slots.in_at[slots.ins++] = t + 5 + i;
          slots.out_at[slots.outs++] = t + 13 + i;
        end
        slots.entry = t + 18;
        slots.exit_at = t + (opcode == OP_CVT_TO_B64 ? 22 : 20);
      end
      default: begin
        // pass slots of exp, 10^x, ln and log10 in the pass-slot table
        case (opcode)
          OP_EXP: mask = fmt[1] ? 3'b110 : 3'b010;
          OP_EXP10, OP_LN: mask = fmt[1] ? 3'b111 : 3'b011;
          default: mask = 3'b001;
        endcase
        for (int i = 0; i < 3; i++) begin
          if (mask[i]) begin
            slots.in_at[slots.ins++] = t + 6 + i;
            slots.out_at[slots.outs++] = t + 14 + i;
          end
        end
      end
    endcase
    return slots;
  endfunction

  function automatic bit bookings_meet(booking_t first, booking_t second);
    for (int i = 0; i < first.ins; i++) begin
      for (int j = 0; j < second.ins; j++) if (first.in_at[i] == second.in_at[j]) return 1'b1;
    end
    for (int i = 0; i < first.outs; i++) begin
      for (int j = 0; j < second.outs; j++) if (first.out_at[i] == second.out_at[j]) return 1'b1;
    end
    return (first.entry >= 0 && first.entry == second.entry) ||
        (first.exit_at >= 0 && first.exit_at == second.exit_at);
  endfunction

  function automatic string op_label(logic [OPC_W-1:0] opcode, logic [FMT_W-1:0] fmt);
    return $sformatf("opcode %h d%0d", opcode, fmt[1] ? 128 : 64);
  endfunction

  // two operations on the array, the second issued in the first cycle that its bookings allow
  task automatic bin_pair_case(logic [OPC_W-1:0] first_op, logic [FMT_W-1:0] first_fmt,
                               logic [OPC_W-1:0] second_op, logic [FMT_W-1:0] second_fmt,
                               int gap, ref int held);
    instr_t first;
    instr_t second;
    int earliest;
    int expect_issue;
    string label;
    label = $sformatf("%s then %s, %0d apart", op_label(first_op, first_fmt),
                      op_label(second_op, second_fmt), gap);
    first  = mk_op(first_op, first_fmt, RM_TIES_EVEN, 1, 2, 3, 10, {$urandom, $urandom});
    second = mk_op(second_op, second_fmt, RM_TIES_EVEN, 4, 5, 6, 11, {$urandom, $urandom}, gap);
    void'(plan_dispatch(first, 4));
    add(first);
    add(second);
    wait_drain();
    if (!seq_issue.exists(first.seq) || !seq_issue.exists(second.seq)) begin
      check(1'b0, $sformatf("%s: not issued", label));
      return;
    end
    check(seq_issue[first.seq] == seq_disp[first.seq] + 1, $sformatf(
          "%s: first issued %0d cycles after its dispatch", label,
          seq_issue[first.seq] - seq_disp[first.seq]));
    earliest = seq_disp[second.seq] + 1;
    if (earliest <= seq_issue[first.seq]) earliest = seq_issue[first.seq] + 1;
    expect_issue = earliest;
    while (bookings_meet(booked(first_op, first_fmt, seq_issue[first.seq]),
                         booked(second_op, second_fmt, expect_issue))) begin
      expect_issue++;
    end
    check(seq_issue[second.seq] == expect_issue, $sformatf(
          "%s: second issued in cycle %0d, expected %0d", label, seq_issue[second.seq],
          expect_issue));
    if (expect_issue > earliest) held++;
  endtask

  // conversions placed before and after multiplies, elementary operations and conversions
  task automatic test_bin_booking();
    logic [OPC_W-1:0] others[$];
    logic [FMT_W-1:0] other_fmts[$];
    int held;
    int spacing_bad;
    int first_seq;
    preload();
    elem_pass_pct = 100;
    late_latency[1] = 60;

    // alone, and with a decimal128 format
    foreach (BIN_OPS[i]) begin
      for (int fmt = 0; fmt < 3; fmt++) begin
        instr_t in;
        in = mk_op(BIN_OPS[i], 3'(fmt), RM_TIES_EVEN, 1, 0, 0, 10, {$urandom, $urandom});
        add(in);
        wait_drain();
        expect_latency(in.seq, fmt[1] ? 10 : (BIN_OPS[i] == OP_CVT_TO_B64 ? 23 : 21),
                       op_label(BIN_OPS[i], 3'(fmt)));
      end
    end

    // one conversion beside one other operation
    others = '{OP_MUL, OP_FMA, OP_CVT_FROM_B64, OP_CVT_TO_B64};
    other_fmts = '{FMT_D64_DPD, FMT_D128_DPD, FMT_D64_DPD, FMT_D64_BID};
    foreach (ELEM_OPS[f]) begin
      others.push_back(ELEM_OPS[f]);
      other_fmts.push_back(FMT_D64_DPD);
      others.push_back(ELEM_OPS[f]);
      other_fmts.push_back(FMT_D128_DPD);
    end
    held = 0;
    foreach (BIN_OPS[i]) begin
      foreach (others[k]) begin
        for (int gap = 0; gap < 10; gap++) begin
          logic [FMT_W-1:0] fmt;
          fmt = gap % 2 != 0 ? FMT_D64_BID : FMT_D64_DPD;
          bin_pair_case(BIN_OPS[i], fmt, others[k], other_fmts[k], gap, held);
          bin_pair_case(others[k], other_fmts[k], BIN_OPS[i], fmt, gap, held);
        end
      end
    end
    check(held > 0, "an operation waited for the bookings of the one before it");

    // a stream of conversions issues one every three cycles
    first_seq = seq_next;
    for (int k = 0; k < 24; k++) begin
      add_new(mk_op(BIN_OPS[k%3==0], k % 2 != 0 ? FMT_D64_BID : FMT_D64_DPD, RM_TIES_EVEN, k % 8,
                    0, 0, 12 + k % 8, {$urandom, $urandom}));
    end
    wait_drain();
    spacing_bad = 0;
    for (int k = 1; k < 24; k++) begin
      if (seq_issue[first_seq+k] - seq_issue[first_seq+k-1] != 3) spacing_bad++;
    end
    check(spacing_bad == 0, $sformatf(
          "%0d of 23 conversions in a stream not issued three cycles after the one before",
          spacing_bad));
    check(elem_pass_refused == 0 && elem_announce_late == 0,
          "every pass and announced result granted at once");
    late_latency = '{-1, -1};
    elem_pass_pct = 70;
    $display("conversion booking: %0d conversions, %0d second operations held", bin_issued, held);
    dump_registers();
  endtask

  // late divide and elementary results that finish around the round slots of a conversion
  task automatic test_bin_late();
    int moved;
    preload();
    moved = 0;
    for (int unit = 0; unit < 2; unit++) begin
      foreach (BIN_OPS[i]) begin
        for (int wide = 0; wide < 2; wide++) begin
          for (int offset = -4; offset <= 6; offset++) begin
            instr_t late;
            instr_t conversion;
            int entry;
            int exit_at;
            int rl;
            int expect_grant;
            string label;
            late = mk_op(unit == 0 ? OP_DIV : OP_LOG10, wide != 0 ? FMT_D128_DPD : FMT_D64_DPD,
                         RM_TIES_EVEN, 1, 2, 0, 10);
            conversion = mk_op(BIN_OPS[i], FMT_D64_DPD, RM_TIES_EVEN, 3, 0, 0, 11,
                               {$urandom, $urandom});
            void'(plan_dispatch(late, 4));
            add(late);
            add(conversion);
            // the result is ready around the conversion's round entry, too early to be announced
            late_latency[unit] = 18 + offset;
            wait_drain();
            label = $sformatf("%s d%0d ready %0d cycles from the round entry of %s",
                              unit == 0 ? "divide" : "log10", wide != 0 ? 128 : 64, offset,
                              op_label(BIN_OPS[i], FMT_D64_DPD));
            if (!seq_issue.exists(conversion.seq)) begin
              check(1'b0, $sformatf("%s: conversion not issued", label));
              continue;
            end
            entry = seq_issue[conversion.seq] + 18;
            exit_at = seq_issue[conversion.seq] + (BIN_OPS[i] == OP_CVT_TO_B64 ? 22 : 20);
            rl = wide != 0 ? 3 : 2;
            expect_grant = late_ready_at[unit];
            while (expect_grant + 1 == entry || expect_grant + 1 + rl == exit_at) expect_grant++;
            check(late_grant_at[unit] == expect_grant, $sformatf(
                  "%s: granted in cycle %0d, expected %0d", label, late_grant_at[unit],
                  expect_grant));
            if (expect_grant > late_ready_at[unit]) moved++;
          end
        end
      end
    end
    late_latency = '{-1, -1};
    check(moved > 0, "a late result was moved off the round slots of a conversion");

    // a conversion flushed at every cycle from its dispatch to its report
    for (int keep = 0; keep < 2; keep++) begin
      for (int offset = 0; offset <= 23; offset++) begin
        instr_t conversion;
        int planned;
        tag_t conversion_tag;
        conversion = mk_op(BIN_OPS[offset%2], FMT_D64_DPD, RM_TIES_EVEN, 1, 0, 0, 10,
                           {$urandom, $urandom});
        planned = plan_dispatch(conversion, 4);
        conversion_tag = next_tag;
        add(conversion);
        for (int k = 0; k < 12; k++) begin
          add_new(mk_op(k % 3 == 0 ? BIN_OPS[k%2] : OP_FMA, k % 4 == 1 ? FMT_D128_DPD : FMT_D64_DPD,
                        RM_TIES_EVEN, k % 8, (k + 1) % 8, (k + 2) % 8, 16 + k % 8,
                        {$urandom, $urandom}));
        end
        while (cycle < planned + offset) tick();
        force_flush_tag = keep != 0 ? conversion_tag : conversion_tag - 1'b1;
        force_flush = 1'b1;
        wait_drain();
      end
    end
    check(bin_flushed > 0, "a flush removed a conversion between issue and report");
    $display("conversions beside late results: %0d grants moved, %0d conversions flushed", moved,
             bin_flushed);
    dump_registers();
  endtask

  // conversions among decimal64 and decimal128 multiplies, elementary operations, divides and
  // flushes
  task automatic test_bin_mix();
    preload();
    mix.src_lo = 0;
    mix.src_hi = 11;
    mix.dst_lo = 0;
    mix.dst_hi = 11;
    mix.w_add = 3;
    mix.w_mul = 6;
    mix.w_div = 1;
    mix.w_elem = 2;
    mix.w_bin = 5;
    mix.d128_pct = 40;
    mix.mem_pct = 20;
    flush_pct = 2;
    late_min = 10;
    late_max = 60;
    elem_pass_pct = 100;
    for (int round = 0; round < 3; round++) begin
      cmt_delay = 1 + round;
      run_random(2500);
    end
    flush_pct = 0;
    dump_registers();
    check(bin_issued > 300 && bin_beside_mul > 100 && bin_beside_elem > 50, $sformatf(
          "%0d conversions, %0d beside array traffic, %0d beside an elementary operation",
          bin_issued, bin_beside_mul, bin_beside_elem));
    check(bin_flushed > 0, "a flush removed a conversion between issue and report");
    check(elem_passes > 0 && elem_announced > 0 && late_grants > 0,
          "passes, announced results and late grants among the conversions");
    check(elem_pass_refused == 0 && elem_announce_late == 0,
          "every pass and announced result granted at once");
    $display("conversions %0d, beside array traffic %0d, beside an elementary operation %0d",
             bin_issued, bin_beside_mul, bin_beside_elem);
    $display("flushed conversions %0d, borrowed passes %0d, announced results %0d", bin_flushed,
             elem_passes, elem_announced);
    for (int wide = 0; wide < 2; wide++) begin
      check(late_wait_worst[wide] <= LATE_WAIT_MAX[wide], $sformatf(
            "a late decimal%0d result waited %0d cycles for its round slots, at most %0d expected",
            wide != 0 ? 128 : 64, late_wait_worst[wide], LATE_WAIT_MAX[wide]));
    end
    $display("longest wait of a late result for its round slots: %0d (decimal64), %0d (decimal128)",
             late_wait_worst[0], late_wait_worst[1]);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("commit_delay=%d", commit_delay_default)) commit_delay_default = 1;
    trace_on = $test$plusargs("trace");
    void'($urandom(seed));
    foreach (cb_owner[i]) cb_owner[i] = -1;
    seq_next = 0;
    last_disp_cycle = 0;
    next_tag = tag_t'($urandom);
    default_knobs();
    reset_left = 5;
    wait_cycles(8);

    case (test_name)
      "chains": test_chains();
      "waw": test_waw();
      "full": test_full();
      "flush_sweep": test_flush_sweep();
      "reset": test_reset();
      "random": test_random();
      "late_flush": test_late_flush();
      "late_pair": test_late_pair();
      "elem_booking": test_elem_booking();
      "review_round_exit": test_review_round_exit();
      "review_fma_exit": test_review_fma_exit();
      "review_add_arrival": test_review_add_arrival();
      "review_borrow": test_review_borrow();
      "review_store_pairs": test_review_store_pairs();
      "review_status_flush": test_review_status_flush();
      "review_lsq_full": test_review_lsq_full();
      "tput_fma": run_stream("tput_fma", 0, 600, 13, 1'b0);
      "tput_add": run_stream("tput_add", 1, 600, 13, 1'b0);
      "tput_ffffa": run_stream("tput_ffffa", 2, 600, 13, 1'b0);
      "tput_mix": run_stream("tput_mix", 3, 600, 13, 1'b0);
      "tput_fma_load15": run_stream("tput_fma_load15", 0, 600, 15, 1'b1);
      "bid128": test_bid128();
      "status_serial": test_status_serial();
      "dyn_round": test_dyn_round();
      "illegal": test_illegal();
      "lsq_realloc": test_lsq_realloc();
      "lsq_pair": test_lsq_pair();
      "lsq_wrap": test_lsq_wrap();
      "lsq_flush": test_lsq_flush();
      "lsq_reset": test_lsq_reset();
      "lsq_held": test_lsq_held();
      "cb_lookup": test_cb_lookup();
      "bin_booking": test_bin_booking();
      "bin_late": test_bin_late();
      "bin_mix": test_bin_mix();
      default: check(1'b0, $sformatf("unknown test %s", test_name));
    endcase

    finish_test();
  end

  function automatic void finish_test();
    if (hung) $display("%s: stopped by the watchdog", test_name);
    $display("%s: %0d issued, %0d reports, %0d commits, %0d register writes, %0d stores",
             test_name, count_issued, count_reports, count_commits, count_writes, count_stores);
    $display("%s: %0d passed, %0d failed", test_name, passed, failed);
    ctrl_exit((failed > 0 || passed == 0) ? 1 : 0);
  endfunction

  // cycle limit for a test that never ends
  initial begin
    int limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = 600000;
    wait (cycle >= limit);
    check(1'b0, $sformatf("test still running after %0d cycles", limit));
    finish_test();
  end
