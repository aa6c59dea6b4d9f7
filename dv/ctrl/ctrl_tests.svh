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
          weights.w_status + weights.w_illegal;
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
