class vdf_core;

  virtual vdf_tb_if               vif;
  vdf_stimulus                    stim;

  vdf_state                       committed;
  vdf_state                       spec;

  vdf_instr                       upcoming               [  $];
  vdf_instr                       pending                [  $];
  vdf_instr                       inflight               [  $];
  vdf_instr                       store_out              [  $];
  vdf_instr                       live                   [128];
  tag_t                           next_tag;
  tag_t                           base_tag;
  longint                         next_seq;
  longint                         cycle;

  // core behaviour
  int                             commit_delay_min              = 1;
  int                             commit_delay_max              = 1;
  int                             load_latency_min              = 1;
  int                             load_latency_max              = 15;
  int                             st_ready_percent              = 100;
  bit                             st_block;
  bit                             commit_hold;
  int                             idle_percent;
  int                             offer_unready_percent         = 50;
  int                             commit_single_percent;
  int                             commit_skip_percent;
  int                             flush_permille;
  int                             junk_load_percent;
  int                             flush_data_percent;
  int                             dispatch_data_percent;
  int                             upper_junk_percent            = 30;
  int                             trap_flush_wait_max           = 3;
  int                             watchdog_limit                = 3000;

  // a remainder at the largest exponent difference takes up to 12,327 cycles in vdf_div
  localparam int REMAINDER_WATCHDOG = 15000;

  // results
  int                             passed;
  int                             failed;
  int                             print_limit                   = 60;
  bit                             hung;
  bit                             verbose;

  // plan of the current cycle
  vdf_instr                       plan_op;
  vdf_instr                       plan_mem;
  vdf_instr                       plan_load;
  bit                             plan_junk_load;
  tag_t                           plan_junk_tag;
  vdf_instr                       plan_drop_load;
  bit                             plan_drop_flush;
  vdf_instr                       plan_commit            [  $];
  bit                             plan_flush;
  tag_t                           plan_flush_tag;
  bit                             plan_st_ready;

  // requests from a test for the next cycle
  bit                             request_flush_valid;
  tag_t                           request_flush_tag;
  int                             reset_cycles;
  vdf_instr                       after_reset            [  $];
  bit                             reset_stray;
  bit                             reset_stray_store;
  tag_t                           stray_load_tags        [  $];

  // flush trigger relative to one instruction
  vdf_instr                       trigger_ins;
  int                             trigger_offset;
  bit                             trigger_keep;
  bit                             trigger_done;

  // reset, trap and status tracking
  bit                             in_reset;
  bit                             was_in_reset;
  longint                         reset_end_cycle;
  bit                             first_dual_after_reset;
  bit                             trap_pending;
  tag_t                           trap_tag;
  int                             trap_wait;
  bit                             expect_trap;
  tag_t                           expect_trap_tag;
  logic             [CAUSE_W-1:0] expect_trap_cause;
  int_t                           status_seen_wrong;
  int_t                           status_expected_wrong;
  bit                             commit_last_cycle;
  longint                         last_progress;

  // observations for the tests
  int                             op_ready_low_cycles;
  int                             mem_ready_low_cycles;
  int                             dual_dispatch_cycles;
  int                             flushes;
  int                             traps;
  longint                         add_in_cycle           [128];
  longint                         add_out_cycle          [128];
  longint                         op_accepts;
  longint                         load_accepts;
  longint                         mem_accepts;
  longint                         op_slots;
  longint                         pipe_in_cycle          [128];
  longint                         open_reads;
  longint                         queued_checks;

  // load data that the unit must drop
  int                             flush_drop_offers;
  int                             dispatch_drop_offers;
  bit                             flush_drop_check;
  tag_t                           flush_drop_tag;
  bit                             reuse_watch            [128];
  vdf_instr                       reused                 [  $];

  // faithful elementary results: the operation's direction, then toward +inf and -inf
  typedef struct packed {
    data_t              result;
    flags_t             flags;
    logic               trap;
    logic [CAUSE_W-1:0] cause;
    logic               writes;
  } elem_option_t;
  typedef elem_option_t [2:0] elem_options_t;

  elem_options_t       elem_option      [128];
  logic          [2:0] elem_live        [128];
  bit                  elem_collect;
  vdf_instr            elem_done        [  $];
  data_t               elem_done_data   [  $];
  longint              elem_checked;
  longint              elem_not_nearest;

  // injected faults, by register group and outcome
  localparam int FAULT_MASKED = 0;
  localparam int FAULT_DETECTED = 1;
  localparam int FAULT_SILENT = 2;
  localparam int FAULT_FLUSHED = 3;
  localparam int FAULT_SKIPPED = 4;
  localparam int NUM_OUTCOMES = 5;

  longint              fault_count      [NUM_GROUPS][NUM_OUTCOMES];
  vdf_instr            fault_log        [  $];
  vdf_instr            fault_retry_ins;
  vdf_instr            fault_flag_watch [  $];
  longint              fault_retries;

  function new(virtual vdf_tb_if bus, vdf_stimulus source);
    vif = bus;
    stim = source;
    verbose = $test$plusargs("verbose");
    committed = new();
    spec = new();
    next_tag = tag_t'($urandom);
    base_tag = next_tag - 1;
  endfunction

  // checks
  function void pass();
    passed++;
  endfunction

  function void fail(string text);
    failed++;
    if (failed <= print_limit) $display("FAIL cycle %0d: %0s", cycle, text);
    if (failed == print_limit) $display("further failures are counted but not printed");
  endfunction

  function void trace(string text);
    if (verbose) $display("%0d: %0s", cycle, text);
  endfunction

  function void note_progress();
    last_progress = cycle;
  endfunction

  // program order
  function void push(vdf_instr ins);
    upcoming.push_back(ins);
  endfunction

  function void push_front(vdf_instr ins[$]);
    for (int i = ins.size() - 1; i >= 0; i--) upcoming.push_front(ins[i]);
  endfunction

  function bit busy();
    return upcoming.size() > 0 || pending.size() > 0 || inflight.size() > 0 || store_out.size() > 0 ||
        trap_pending || expect_trap;
  endfunction

  function int progress_limit();
    return remainder_in_flight() && watchdog_limit < REMAINDER_WATCHDOG ? REMAINDER_WATCHDOG :
        watchdog_limit;
  endfunction

  function bit remainder_in_flight();
    foreach (inflight[i])
    if (inflight[i].on_op_lane() && inflight[i].opcode == OP_REM && !inflight[i].reported)
      return 1'b1;
    return 1'b0;
  endfunction

  // The register file is undefined after reset, so every register is loaded again. A status read
  // rides on the operation lane beside the first load.
  function void reload_registers();
    vdf_instr reload[$];
    for (int r = 0; r < NUM_REGS; r++) begin
      vdf_instr load = new();
      logic [FMT_W-1:0] fmt = FMT_W'($urandom_range(3));
      load.lane = LANE_LOAD;
      load.mem_reg = reg_t'(r);
      load.image = stim.operand(fmt);
      load.wide = fmt[1] || vdf_stimulus::chance(30);
      load.upper_junk = {$urandom, $urandom};
      reload.push_back(load);
      if (r == 0) begin
        vdf_instr read = new();
        read.lane = LANE_OP;
        read.opcode = OP_SR_READ;
        read.format = FMT_D64_DPD;
        read.rounding = RM_TIES_EVEN;
        read.dst = reg_t'($urandom);
        reload.push_back(read);
      end
    end
    push_front(reload);
  endfunction

  function void request_reset(int cycles);
    reset_cycles = cycles;
  endfunction

  function void request_flush(tag_t flush_tag);
    request_flush_valid = 1'b1;
    request_flush_tag   = flush_tag;
  endfunction

  // flush at an offset from the dispatch of one instruction, keeping it or not
  function void set_trigger(vdf_instr ins, int offset, bit keep);
    trigger_ins = ins;
    trigger_offset = offset;
    trigger_keep = keep;
    trigger_done = 1'b0;
  endfunction

  // one clock cycle
  task step();
    @(posedge vif.clk);
    #1;
    in_reset  = reset_cycles > 0;
    vif.rst_n = !in_reset;
    if (reset_cycles > 0) reset_cycles--;
    #1;
    if (in_reset) drive_reset();
    else drive();
    @(negedge vif.clk);
    observe();
    cycle++;
  endtask

  task run(int cycles);
    repeat (cycles) begin
      if (hung) return;
      step();
    end
  endtask

  task drain(int limit = 200000);
    int spent = 0;
    while (busy() && !hung && spent < limit) begin
      step();
      spent++;
    end
    if (busy() && !hung) begin
      fail($sformatf("work left after %0d cycles of drain", limit));
      hung = 1'b1;
    end
    if (!hung) run(8);
  endtask

  // drive
  function bit lane_ready(vdf_instr ins);
    return ins.on_op_lane() ? vif.op_ready : vif.mem_ready;
  endfunction

  function int window();
    tag_t oldest;
    if (store_out.size() > 0) oldest = store_out[0].tag;
    else if (inflight.size() > 0) oldest = inflight[0].tag;
    else if (pending.size() > 0) oldest = pending[0].tag;
    else return 0;
    return int'(tag_t'(next_tag - oldest));
  endfunction

  function void assign_tags();
    while (pending.size() < 2 && upcoming.size() > 0 && window() < 63) begin
      vdf_instr ins = upcoming.pop_front();
      ins.tag = next_tag;
      ins.seq = next_seq;
      next_tag++;
      next_seq++;
      live[ins.tag] = ins;
      if (reuse_watch[ins.tag]) begin
        reuse_watch[ins.tag] = 1'b0;
        reused.push_back(ins);
      end
      pending.push_back(ins);
    end
  endfunction

  function bit offer(bit ready);
    return ready ? !vdf_stimulus::chance(idle_percent) :
        vdf_stimulus::chance(offer_unready_percent);
  endfunction

  // elementary operations
  static function bit elementary(logic [OPC_W-1:0] opcode);
    return opcode inside {OP_EXP, OP_LN, OP_LOG10, OP_EXP10};
  endfunction

  function void elem_adopt(vdf_instr ins, int k);
    ins.result = elem_option[ins.tag][k].result;
    ins.flags = elem_option[ins.tag][k].flags;
    ins.trap = elem_option[ins.tag][k].trap;
    ins.cause = elem_option[ins.tag][k].cause;
    ins.writes_reg = elem_option[ins.tag][k].writes;
  endfunction

  // the candidates left all give the same outcome
  function bit elem_settled(vdf_instr ins);
    for (int k = 0; k < 3; k++)
    if (elem_live[ins.tag][k] && elem_option[ins.tag][k] != elem_option[ins.tag][0]) return 1'b0;
    return 1'b1;
  endfunction

  function void elem_summary();
    $display("measure: %0d elementary results checked at commit, %0d not correctly rounded",
             elem_checked, elem_not_nearest);
  endfunction

  function void plan_dispatch();
    vdf_instr first;
    vdf_instr second;
    if (pending.size() == 0) return;
    first = pending[0];
    if (!offer(lane_ready(first))) return;
    if (first.on_op_lane()) plan_op = first;
    else plan_mem = first;
    // the younger lane is offered only while the older one transfers
    if (!lane_ready(first) || pending.size() < 2) return;
    second = pending[1];
    if (second.on_op_lane() == first.on_op_lane() || !offer(lane_ready(second))) return;
    if (second.on_op_lane()) plan_op = second;
    else plan_mem = second;
  endfunction

  function void plan_commits();
    if (trap_pending || commit_hold || vdf_stimulus::chance(commit_skip_percent)) return;
    for (int i = 0; i < NUM_CMT && i < inflight.size(); i++) begin
      vdf_instr ins = inflight[i];
      if (!ins.complete() || cycle < ins.complete_cycle() + longint'(ins.commit_delay)) break;
      plan_commit.push_back(ins);
      if (ins.on_op_lane() && ins.seen_trap) break;
      if (vdf_stimulus::chance(commit_single_percent)) break;
    end
  endfunction

  function bit trigger_fires();
    longint at;
    if (trigger_ins == null || trigger_done) return 1'b0;
    if (trigger_offset == 0)
      return (plan_op == trigger_ins && vif.op_ready) || (plan_mem == trigger_ins && vif.mem_ready);
    if (!trigger_ins.accepted) return 1'b0;
    at = trigger_ins.accept_cycle + longint'(trigger_offset);
    return cycle == at;
  endfunction

  function void plan_flush_tag_random();
    tag_t candidates[$];
    tag_t floor_tag = plan_commit.size() > 0 ? plan_commit[plan_commit.size()-1].tag : base_tag;
    candidates.push_back(floor_tag);
    foreach (inflight[i])
    if (tag_older(floor_tag, inflight[i].tag)) candidates.push_back(inflight[i].tag);
    if (plan_op != null) candidates.push_back(plan_op.tag);
    if (plan_mem != null) candidates.push_back(plan_mem.tag);
    plan_flush = 1'b1;
    plan_flush_tag = candidates[$urandom_range(candidates.size()-1)];
  endfunction

  // drop planned commits that the flush would make younger than its tag
  function void trim_commits();
    while (plan_commit.size() > 0 && tag_older(
           plan_flush_tag, plan_commit[plan_commit.size()-1].tag)) void'(plan_commit.pop_back());
  endfunction

  function void plan_flushes();
    vdf_instr last = plan_commit.size() > 0 ? plan_commit[plan_commit.size()-1] : null;
    if (last != null && last.on_op_lane() && last.seen_trap) begin
      trap_wait = $urandom_range(trap_flush_wait_max);
      if (trap_wait == 0) begin
        plan_flush = 1'b1;
        plan_flush_tag = last.tag;
      end
      return;
    end
    if (trap_pending) begin
      if (trap_wait == 0) begin
        plan_flush = 1'b1;
        plan_flush_tag = trap_tag;
      end else trap_wait--;
      return;
    end
    if (request_flush_valid) begin
      request_flush_valid = 1'b0;
      if (flush_tag_allowed(request_flush_tag)) begin
        plan_flush = 1'b1;
        plan_flush_tag = request_flush_tag;
        trim_commits();
      end
      return;
    end
    if (trigger_fires()) begin
      tag_t flush_tag = trigger_keep ? trigger_ins.tag : trigger_ins.tag - 1;
      bit   alive = live[trigger_ins.tag] == trigger_ins;
      trigger_done = 1'b1;
      if (trigger_keep ? !(alive || trigger_ins.committed) : !alive) return;
      if (!flush_tag_allowed(flush_tag)) return;
      plan_flush = 1'b1;
      plan_flush_tag = flush_tag;
      trim_commits();
      return;
    end
    // Random flushes skip a remainder in flight, because one that runs for thousands of cycles
    // would otherwise be flushed and replayed without end. The draw stays, to keep the stream.
    if (flush_permille > 0 && $urandom_range(999) < flush_permille && !remainder_in_flight())
      plan_flush_tag_random();
  endfunction

  // a flush tag must not be older than a committed tag, nor beyond the youngest tag given out
  function bit flush_tag_allowed(tag_t flush_tag);
    return !tag_older(flush_tag, base_tag) && tag_older(flush_tag, next_tag);
  endfunction

  function bit flushed_now(tag_t tag);
    return plan_flush && tag_older(plan_flush_tag, tag);
  endfunction

  // Data that the unit must drop goes first: the data of a waiting load in the cycle of the flush
  // that removes it, or of a load in its dispatch cycle. Each knob is tested before it draws a random
  // number, so that the stimulus of other tests does not change.
  function bit plan_dropped_data();
    vdf_instr removed[$];
    if (flush_data_percent > 0 && plan_flush && vdf_stimulus::chance(flush_data_percent)) begin
      foreach (inflight[i])
      if (inflight[i].lane == LANE_LOAD && !inflight[i].data_sent && flushed_now(inflight[i].tag))
        removed.push_back(inflight[i]);
      if (removed.size() > 0) begin
        plan_drop_load  = removed[$urandom_range(removed.size()-1)];
        plan_drop_flush = 1'b1;
        return 1'b1;
      end
    end
    if (dispatch_data_percent == 0 || plan_mem == null || plan_mem.lane != LANE_LOAD) return 1'b0;
    if (!vif.mem_ready || flushed_now(plan_mem.tag)) return 1'b0;
    if (!vdf_stimulus::chance(dispatch_data_percent)) return 1'b0;
    plan_drop_load  = plan_mem;
    plan_drop_flush = 1'b0;
    return 1'b1;
  endfunction

  function void plan_load_data();
    vdf_instr ready[$];
    if (plan_dropped_data()) return;
    foreach (inflight[i]) begin
      vdf_instr ins = inflight[i];
      if (ins.lane == LANE_LOAD && !ins.data_sent && ins.data_due <= cycle && !flushed_now(ins.tag))
        ready.push_back(ins);
    end
    if (ready.size() > 0) begin
      plan_load = ready[$urandom_range(ready.size()-1)];
      return;
    end
    // data for a load offered only in reset, which must not be reported
    if (stray_load_tags.size() > 0) begin
      tag_t tag = stray_load_tags.pop_front();
      if (live[tag] == null) begin
        plan_junk_load = 1'b1;
        plan_junk_tag  = tag;
      end
      return;
    end
    // data for a tag with no waiting load must be dropped
    if (vdf_stimulus::chance(junk_load_percent)) begin
      tag_t tag = tag_t'($urandom);
      if (live[tag] == null) begin
        plan_junk_load = 1'b1;
        plan_junk_tag  = tag;
      end
    end
  endfunction

  function void drive_reset();
    vif.op_valid = vdf_stimulus::chance(30);
    vif.mem_valid = vdf_stimulus::chance(30);
    vif.op_opcode = OPC_W'($urandom);
    vif.op_format = FMT_W'($urandom);
    vif.op_round = RND_W'($urandom);
    vif.op_src_a = reg_t'($urandom);
    vif.op_src_b = reg_t'($urandom);
    vif.op_src_c = reg_t'($urandom);
    vif.op_dst = reg_t'($urandom);
    vif.op_tag = tag_t'($urandom);
    vif.op_int = {$urandom, $urandom};
    vif.mem_store = 1'($urandom);
    vif.mem_wide = 1'($urandom);
    vif.mem_reg = reg_t'($urandom);
    vif.mem_tag = tag_t'($urandom);
    vif.ld_valid = 1'b0;
    vif.ld_tag = tag_t'($urandom);
    vif.ld_data = stim.junk();
    vif.st_ready = 1'($urandom);
    vif.cmt_valid = '0;
    vif.cmt_tag = {tag_t'($urandom), tag_t'($urandom)};
    vif.flush_valid = 1'b0;
    vif.flush_tag = tag_t'($urandom);

    // Offers that reset must refuse carry tags far beyond the window, so that a transfer taken in
    // reset shows up later as a report or a store for a tag that is not in flight.
    if (reset_stray) begin
      tag_t stray = next_tag + tag_t'(96);
      vif.op_valid = 1'b1;
      vif.op_opcode = OP_ADD;
      vif.op_format = FMT_D64_DPD;
      vif.op_round = RM_TIES_EVEN;
      vif.op_tag = stray;
      vif.mem_valid = 1'b1;
      vif.mem_store = reset_stray_store;
      vif.mem_tag = stray + 1;
      if (!reset_stray_store) stray_load_tags.push_back(stray + 1);
    end
  endfunction

  function void drive();
    plan_op = null;
    plan_mem = null;
    plan_load = null;
    plan_junk_load = 1'b0;
    plan_drop_load = null;
    plan_commit.delete();
    plan_flush = 1'b0;

    assign_tags();
    plan_dispatch();
    plan_commits();
    plan_flushes();
    plan_load_data();
    plan_st_ready = !st_block && vdf_stimulus::chance(st_ready_percent);

    // operation lane
    vif.op_valid  = plan_op != null;
    if (plan_op != null) begin
      vif.op_opcode = plan_op.opcode;
      vif.op_format = plan_op.format;
      vif.op_round = plan_op.rounding;
      vif.op_src_a = plan_op.src[0];
      vif.op_src_b = plan_op.src[1];
      vif.op_src_c = plan_op.src[2];
      vif.op_dst = plan_op.dst;
      vif.op_tag = plan_op.tag;
      vif.op_int = plan_op.int_operand;
    end else begin
      vif.op_opcode = OPC_W'($urandom);
      vif.op_format = FMT_W'($urandom);
      vif.op_round = RND_W'($urandom);
      vif.op_src_a = reg_t'($urandom);
      vif.op_src_b = reg_t'($urandom);
      vif.op_src_c = reg_t'($urandom);
      vif.op_dst = reg_t'($urandom);
      vif.op_tag = tag_t'($urandom);
      vif.op_int = {$urandom, $urandom};
    end

    // memory lane
    vif.mem_valid = plan_mem != null;
    if (plan_mem != null) begin
      vif.mem_store = plan_mem.lane == LANE_STORE;
      vif.mem_wide  = plan_mem.wide;
      vif.mem_reg   = plan_mem.mem_reg;
      vif.mem_tag   = plan_mem.tag;
    end else begin
      vif.mem_store = 1'($urandom);
      vif.mem_wide  = 1'($urandom);
      vif.mem_reg   = reg_t'($urandom);
      vif.mem_tag   = tag_t'($urandom);
    end

    // a 64-bit load may carry junk above bit 63
    vif.ld_valid = plan_load != null || plan_junk_load || plan_drop_load != null;
    if (plan_drop_load != null) begin
      vif.ld_tag  = plan_drop_load.tag;
      vif.ld_data = ~plan_drop_load.image;
    end else if (plan_load != null) begin
      vif.ld_tag  = plan_load.tag;
      vif.ld_data = plan_load.image;
      if (!plan_load.wide)
        vif.ld_data[127:64] = vdf_stimulus::chance(
            upper_junk_percent
        ) ? plan_load.upper_junk : 64'd0;
    end else begin
      vif.ld_tag  = plan_junk_load ? plan_junk_tag : tag_t'($urandom);
      vif.ld_data = stim.junk();
    end

    // commit and flush
    vif.cmt_valid = '0;
    vif.cmt_tag   = {tag_t'($urandom), tag_t'($urandom)};
    foreach (plan_commit[k]) begin
      vif.cmt_valid[k] = 1'b1;
      vif.cmt_tag[k]   = plan_commit[k].tag;
    end
    vif.flush_valid = plan_flush;
    vif.flush_tag = plan_flush ? plan_flush_tag : tag_t'($urandom);
    vif.st_ready = plan_st_ready;
  endfunction

  function void read_store(vdf_instr ins);
    ins.operands_known = spec.known[ins.mem_reg];
    ins.sources_open = spec.open[ins.mem_reg];
    ins.store_data = ins.wide ? spec.regs[ins.mem_reg] : {64'd0, spec.regs[ins.mem_reg][63:0]};
  endfunction

  // expected outcome of an operation from the state left by every older instruction
  function void evaluate(vdf_instr ins);
    logic [NUM_SRC-1:0] used = op_sources(opcode_e'(ins.opcode));
    bit [127:0] result;
    bit [63:0] int_result;
    bit [63:0] new_status;
    int unsigned flags;
    int unsigned trap;
    int unsigned cause;
    int unsigned writes_reg;
    int unsigned new_status_valid;

    ins.operands_known = 1'b1;
    ins.status_in = spec.status;
    ins.sources_open = ins.opcode == OP_SR_READ && spec.status_open;
    ins.result_open = 1'b0;
    for (int s = 0; s < NUM_SRC; s++) begin
      ins.operand[s] = spec.regs[ins.src[s]];
      if (used[s] && !spec.known[ins.src[s]]) ins.operands_known = 1'b0;
      if (used[s] && spec.open[ins.src[s]]) ins.sources_open = 1'b1;
    end
    vdf_model_exec(32'(ins.opcode), 32'(ins.format), 32'(ins.rounding), ins.operand[0],
                   ins.operand[1], ins.operand[2], ins.int_operand, spec.status, result, int_result,
                   flags, trap, cause, writes_reg, new_status_valid, new_status);
    ins.illegal = cause == 32'(CAUSE_ILLEGAL);
    if (ins.illegal) begin
      ins.operands_known = 1'b1;
      ins.sources_open   = 1'b0;
    end
    ins.result = result;
    ins.int_result = int_result;
    ins.flags = flags_t'(flags);
    ins.trap = trap != 0;
    ins.cause = CAUSE_W'(cause);
    ins.writes_reg = writes_reg != 0;
    ins.new_status_valid = new_status_valid != 0;
    ins.new_status = new_status;
    if (elementary(ins.opcode) && !ins.illegal) evaluate_elem(ins);
  endfunction

  function void evaluate_elem(vdf_instr ins);
    elem_live[ins.tag] = 3'b001;
    for (int k = 0; k < 3; k++) begin
      elem_option_t option;
      bit [127:0] result;
      bit [63:0] int_result;
      bit [63:0] new_status;
      int unsigned flags;
      int unsigned trap;
      int unsigned cause;
      int unsigned writes_reg;
      int unsigned new_status_valid;
      if (k == 0) begin
        option = '{ins.result, ins.flags, ins.trap, ins.cause, ins.writes_reg};
      end else begin
        vdf_model_exec(32'(ins.opcode), 32'(ins.format), k == 1 ? 32'(RM_UP) : 32'(RM_DOWN),
                       ins.operand[0], ins.operand[1], ins.operand[2], ins.int_operand,
                       ins.status_in, result, int_result, flags, trap, cause, writes_reg,
                       new_status_valid, new_status);
        option = '{result, flags_t'(flags), trap != 0, CAUSE_W'(cause), writes_reg != 0};
        if (option != elem_option[ins.tag][0]) elem_live[ins.tag][k] = 1'b1;
      end
      elem_option[ins.tag][k] = option;
    end
    ins.result_open = !elem_settled(ins);
  endfunction

  function void accept(vdf_instr ins);
    if (pending.size() == 0 || pending[0] != ins) begin
      fail($sformatf("testbench: dispatch out of upcoming order, %0s", ins.describe()));
      return;
    end
    void'(pending.pop_front());
    ins.accepted = 1'b1;
    ins.accept_cycle = cycle;
    // everything behind an operation that traps is flushed at its commit, so its values are free
    ins.doomed = spec.behind_trap;
    if (ins.commit_delay < 0)
      ins.commit_delay = vdf_stimulus::urange(commit_delay_min, commit_delay_max);
    // loads and stores since reset and not flushed, in LSQ allocation order, and operations in CB
    // allocation order
    if (!ins.on_op_lane()) ins.mem_index = mem_accepts++;
    // operations since reset and not flushed, in CB allocation order
    else ins.cb_index = op_slots++;
    case (ins.lane)
      LANE_OP: begin
        evaluate(ins);
        op_accepts++;
      end
      LANE_LOAD: begin
        int latency = ins.latency >= 0 ? ins.latency : vdf_stimulus::urange(
            load_latency_min, load_latency_max
        );
        ins.data_due = cycle + longint'(latency);
        load_accepts++;
      end
      default: read_store(ins);
    endcase
    if (ins.sources_open) open_reads++;
    spec.apply(ins);
    inflight.push_back(ins);
    trace($sformatf("dispatch %0s", ins.describe()));
    note_progress();
  endfunction

  // observe
  function void observe();
    if (in_reset) begin
      observe_reset();
      return;
    end
    if (was_in_reset) begin
      reset_end_cycle = cycle;
      if (vif.op_ready && vif.mem_ready) pass();
      else
        fail($sformatf(
             "ready low in the first cycle after reset (op %0d, mem %0d)",
             vif.op_ready,
             vif.mem_ready
             ));
    end
    if (!vif.op_ready) op_ready_low_cycles++;
    if (!vif.mem_ready) mem_ready_low_cycles++;
    check_status();
    observe_dispatch();
    observe_reports();
    observe_load_data();
    observe_dropped_data();
    observe_trap();
    observe_commits();
    observe_stores();
    observe_flush();
    observe_probes();
    if (busy() && cycle - last_progress > longint'(progress_limit())) begin
      fail($sformatf(
           "no progress for %0d cycles: %0d pending, %0d in flight, %0d stores, oldest %0s",
           progress_limit(),
           pending.size(),
           inflight.size(),
           store_out.size(),
           inflight.size() > 0 ? inflight[0].describe() : "none"
           ));
      hung = 1'b1;
    end
  endfunction

  function void observe_reset();
    if (!vif.op_ready && !vif.mem_ready && !vif.opc_valid && !vif.ldc_valid && !vif.st_valid && !vif.trap_valid)
      pass();
    else fail("a ready or valid output is high during reset");
    if (!was_in_reset) begin
      foreach (pending[i]) live[pending[i].tag] = null;
      foreach (inflight[i]) begin
        if (inflight[i].fault) fault_outcome(inflight[i], FAULT_FLUSHED);
        live[inflight[i].tag] = null;
      end
      fault_retry_ins = null;
      fault_flag_watch.delete();
      pending.delete();
      inflight.delete();
      store_out.delete();
      committed.reset();
      spec.reset();
      trap_pending = 1'b0;
      expect_trap = 1'b0;
      flush_drop_check = 1'b0;
      request_flush_valid = 1'b0;
      base_tag = next_tag - 1;
      mem_accepts = 0;
      op_slots = 0;
      reload_registers();
      push_front(after_reset);
      after_reset.delete();
    end
    was_in_reset = 1'b1;
    note_progress();
  endfunction

  // the status register as the commits of the cycle before leave it, a trap record included
  function void check_status();
    int_t seen = vif.status;
    if (seen != committed.status) fault_flags(seen);
    fault_flag_watch.delete();
    if (seen == committed.status) begin
      if (commit_last_cycle) pass();
    end else begin
      // a wrong status register stays wrong, so report each distinct pair once
      if (seen != status_seen_wrong || committed.status != status_expected_wrong)
        fail($sformatf("status register %016h, expected %016h", seen, committed.status));
      status_seen_wrong = seen;
      status_expected_wrong = committed.status;
    end
  endfunction

  function void observe_dispatch();
    vdf_instr taken[$];
    if (plan_op != null && vif.op_ready) taken.push_back(plan_op);
    if (plan_mem != null && vif.mem_ready) begin
      if (taken.size() > 0 && plan_mem.seq < taken[0].seq) taken.push_front(plan_mem);
      else taken.push_back(plan_mem);
    end
    if (taken.size() == 2) dual_dispatch_cycles++;
    if (was_in_reset) first_dual_after_reset = taken.size() == 2;
    was_in_reset = 1'b0;
    foreach (taken[i]) accept(taken[i]);
  endfunction

  // keep the candidates that give the report seen, and take the first of them
  function void check_elem_report(vdf_instr ins);
    bit [2:0] fit = '0;
    for (int k = 0; k < 3; k++)
    if (elem_live[ins.tag][k] && ins.seen_trap == elem_option[ins.tag][k].trap &&
        ins.seen_cause == elem_option[ins.tag][k].cause && ins.seen_int == 64'd0)
      fit[k] = 1'b1;
    if (fit == '0) begin
      fail($sformatf(
           "report %0s: expected %0s or a directed rounding, seen trap %0d cause %0d int %016h",
           ins.describe(),
           ins.expected_text(),
           ins.seen_trap,
           ins.seen_cause,
           ins.seen_int
           ));
      return;
    end
    pass();
    if (!fit[0]) elem_adopt(ins, fit[1] ? 1 : 2);
    elem_live[ins.tag] = fit;
    ins.result_open = !elem_settled(ins);
  endfunction

  function void check_report(vdf_instr ins);
    if (ins.operands_known && elementary(ins.opcode) && !ins.illegal) check_elem_report(ins);
    else if (!ins.operands_known)
      fail($sformatf("cannot check, a source register is undefined: %0s", ins.describe()));
    else if (ins.seen_trap != ins.trap || ins.seen_cause != ins.cause || ins.seen_int != ins.int_result)
      fail($sformatf(
           "report %0s: expected %0s, seen trap %0d cause %0d int %016h",
           ins.describe(),
           ins.expected_text(),
           ins.seen_trap,
           ins.seen_cause,
           ins.seen_int
           ));
    else pass();
  endfunction

  // Expected values are derived again in program order from the committed state, for instructions
  // that read a result not yet seen, and the report checks that waited for them are made here.
  function void rebuild(bit refresh = 1'b0);
    spec.copy_from(committed);
    spec.behind_trap = trap_pending || expect_trap;
    foreach (inflight[i]) begin
      vdf_instr ins = inflight[i];
      if (ins.lane == LANE_STORE && (ins.sources_open || refresh)) read_store(ins);
      if (ins.lane == LANE_OP) begin
        if (ins.sources_open || (refresh && !ins.reported)) begin
          evaluate(ins);
          if (ins.fault && !ins.fault_caught) ins.result_open = 1'b1;
        end
        ins.doomed = spec.behind_trap;
        if (ins.check_queued && !ins.doomed && !ins.sources_open) begin
          ins.check_queued = 1'b0;
          check_report(ins);
        end
      end
      spec.apply(ins);
    end
  endfunction

  function void observe_reports();
    if (vif.opc_valid && !flushed_now(vif.opc_tag)) begin
      vdf_instr ins = live[vif.opc_tag];
      if (ins == null || !ins.accepted || ins.lane != LANE_OP) begin
        fail($sformatf("operation report for tag %0d, which is not in flight", vif.opc_tag));
      end else if (ins.reported) begin
        fail($sformatf("second operation report: %0s", ins.describe()));
      end else begin
        ins.reported = 1'b1;
        ins.report_cycle = cycle;
        ins.seen_trap = vif.opc_trap;
        ins.seen_cause = vif.opc_cause;
        ins.seen_int = vif.opc_int;
        trace($sformatf(
              "report tag %0d trap %0d cause %0d int %016h",
              ins.tag,
              vif.opc_trap,
              vif.opc_cause,
              vif.opc_int
              ));
        note_progress();
        if (fault_report(ins)) begin
        end else if (ins.doomed || ins.sources_open) begin
          ins.check_queued = 1'b1;
          if (!ins.doomed) queued_checks++;
        end else begin
          check_report(ins);
          if (elementary(ins.opcode) && !ins.illegal) rebuild();
        end
      end
    end
    if (vif.ldc_valid && !flushed_now(vif.ldc_tag)) begin
      vdf_instr ins = live[vif.ldc_tag];
      if (ins == null || !ins.accepted || ins.lane != LANE_LOAD) begin
        fail($sformatf("load report for tag %0d, which is not a load in flight", vif.ldc_tag));
      end else if (ins.reported) begin
        fail($sformatf("second load report: %0s", ins.describe()));
      end else begin
        ins.reported = 1'b1;
        ins.report_cycle = cycle;
        note_progress();
        trace($sformatf("load report tag %0d", ins.tag));
        if (ins.data_sent && ins.data_cycle == cycle - 1) pass();
        else
          fail($sformatf(
               "load report not in the cycle after its data (data %0s at %0d): %0s",
               ins.data_sent ? "sent" : "not sent",
               ins.data_cycle,
               ins.describe()
               ));
      end
    end
  endfunction

  function void observe_load_data();
    foreach (inflight[i]) begin
      vdf_instr ins = inflight[i];
      if (ins.lane == LANE_LOAD && ins.data_sent && !ins.reported && !ins.missing_reported &&
          cycle > ins.data_cycle && !flushed_now(
              ins.tag
          )) begin
        ins.missing_reported = 1'b1;
        fail($sformatf("load report missing in the cycle after its data: %0s", ins.describe()));
      end
    end
    if (plan_load != null) begin
      trace($sformatf("load data tag %0d", plan_load.tag));
      plan_load.data_sent  = 1'b1;
      plan_load.data_cycle = cycle;
      note_progress();
    end
  endfunction

  function void observe_dropped_data();
    if (flush_drop_check) begin
      flush_drop_check = 1'b0;
      if (vif.ldc_valid && vif.ldc_tag == flush_drop_tag)
        fail($sformatf(
             "load report for tag %0d, whose data came in the flush cycle that removed it",
             flush_drop_tag
             ));
      else pass();
    end
    if (plan_drop_load == null) return;
    trace($sformatf(
          "load data tag %0d to be dropped (%0s)",
          plan_drop_load.tag,
          plan_drop_flush ? "flushed" : "dispatched"
          ));
    note_progress();
    if (plan_drop_flush) begin
      flush_drop_offers++;
      flush_drop_check = 1'b1;
      flush_drop_tag = plan_drop_load.tag;
      reuse_watch[plan_drop_load.tag] = 1'b1;
    end else begin
      dispatch_drop_offers++;
      plan_drop_load.early_data_sent  = 1'b1;
      plan_drop_load.early_data_cycle = cycle;
    end
  endfunction

  function void observe_trap();
    if (expect_trap) begin
      if (!vif.trap_valid)
        fail($sformatf("no trap reported for committed tag %0d", expect_trap_tag));
      else if (vif.trap_tag != expect_trap_tag || vif.trap_cause != expect_trap_cause)
        fail($sformatf(
             "trap tag %0d cause %0d, expected tag %0d cause %0d",
             vif.trap_tag,
             vif.trap_cause,
             expect_trap_tag,
             expect_trap_cause
             ));
      else pass();
      expect_trap = 1'b0;
    end else if (vif.trap_valid) begin
      fail($sformatf("trap reported for tag %0d without a trapping commit", vif.trap_tag));
    end
  endfunction

  // take the candidate that the register write shows, returning 1 when readers must be evaluated again
  function bit resolve_elem(vdf_instr ins, int index, data_t seen_data[$]);
    int chosen = -1;
    bit seen = !ins.trap && ins.writes_reg && index < seen_data.size();
    bit was_open = ins.result_open;
    ins.result_open = 1'b0;
    if (elem_collect) begin
      elem_done.push_back(ins);
      elem_done_data.push_back(seen ? seen_data[index] : '0);
    end
    if (!seen) return was_open;
    for (int k = 0; k < 3; k++)
    if (chosen < 0 && elem_live[ins.tag][k] && elem_option[ins.tag][k].writes &&
        seen_data[index] == elem_option[ins.tag][k].result)
      chosen = k;
    if (chosen < 0) return was_open;
    elem_checked++;
    if (elem_option[ins.tag][chosen].result != elem_option[ins.tag][0].result) elem_not_nearest++;
    if (ins.result == elem_option[ins.tag][chosen].result) return was_open;
    elem_adopt(ins, chosen);
    return 1'b1;
  endfunction

  // a report check still waiting at commit
  function void check_at_commit(vdf_instr ins);
    if (!ins.check_queued) return;
    ins.check_queued = 1'b0;
    if (ins.sources_open)
      fail($sformatf("report not checked, a source is still open at commit: %0s", ins.describe()));
    else check_report(ins);
  endfunction

  function void observe_commits();
    reg_t  want_reg [$];
    data_t want_data[$];
    string want_what[$];
    reg_t  seen_reg [$];
    data_t seen_data[$];
    bit    respec;

    for (int p = 0; p < NUM_CMT; p++) begin
      if (vif.rf_wr_en[p]) begin
        seen_reg.push_back(vif.rf_wr_addr[p]);
        seen_data.push_back(vif.rf_wr_data[p]);
      end
    end

    commit_last_cycle = plan_commit.size() > 0;
    foreach (plan_commit[k]) begin
      vdf_instr ins = plan_commit[k];
      if (inflight.size() == 0 || inflight[0] != ins) begin
        fail($sformatf("testbench: commit out of order, %0s", ins.describe()));
        continue;
      end
      void'(inflight.pop_front());
      live[ins.tag] = null;
      base_tag = ins.tag;
      ins.committed = 1'b1;
      ins.commit_cycle = cycle;
      trace($sformatf("commit lane %0d tag %0d", k, ins.tag));
      note_progress();
      case (ins.lane)
        LANE_LOAD: begin
          want_reg.push_back(ins.mem_reg);
          want_data.push_back(ins.load_value());
          want_what.push_back(ins.describe());
        end
        LANE_STORE: begin
          if (ins.sources_open)
            fail($sformatf("store data still open at commit: %0s", ins.describe()));
          store_out.push_back(ins);
        end
        default: begin
          check_at_commit(ins);
          if (elementary(ins.opcode) && !ins.illegal)
            respec = resolve_elem(ins, want_reg.size(), seen_data);
          if (ins.fault) respec |= classify_fault(ins, want_reg.size(), seen_data);
          if (ins.fault_retry) fault_retries++;
          if (ins.trap && ins.cause == CAUSE_DATAPATH) fault_retry_ins = ins;
          if (ins.trap) begin
            expect_trap = 1'b1;
            expect_trap_tag = ins.tag;
            expect_trap_cause = ins.cause;
            traps++;
          end else if (ins.writes_reg) begin
            want_reg.push_back(ins.dst);
            want_data.push_back(ins.result);
            want_what.push_back(ins.describe());
          end
          if (ins.seen_trap && !(plan_flush && plan_flush_tag == ins.tag)) begin
            trap_pending = 1'b1;
            trap_tag = ins.tag;
          end
        end
      endcase
      committed.apply(ins);

      // a reader committed beside the result needs its value before its own turn
      if (respec) rebuild();
      respec = 1'b0;
    end

    for (int i = 0; i < want_reg.size() || i < seen_reg.size(); i++) begin
      if (i >= seen_reg.size())
        fail($sformatf("register write missing at commit: %0s", want_what[i]));
      else if (i >= want_reg.size())
        fail($sformatf(
             "register write r%0d %032h without a committed writer", seen_reg[i], seen_data[i]));
      else if (seen_reg[i] != want_reg[i] || seen_data[i] != want_data[i])
        fail($sformatf(
             "register write r%0d %032h, expected r%0d %032h for %0s",
             seen_reg[i],
             seen_data[i],
             want_reg[i],
             want_data[i],
             want_what[i]
             ));
      else pass();
    end
  endfunction

  function void observe_stores();
    if (!vif.st_valid) return;
    if (store_out.size() == 0) begin
      fail($sformatf("store data offered for tag %0d with no committed store", vif.st_tag));
      return;
    end
    if (!plan_st_ready) return;
    begin
      vdf_instr ins = store_out.pop_front();
      data_t seen = vif.st_data;
      note_progress();
      if (!ins.operands_known)
        fail($sformatf("cannot check, the stored register is undefined: %0s", ins.describe()));
      else if (vif.st_tag != ins.tag || vif.st_wide != ins.wide || seen != ins.store_data)
        fail($sformatf(
             "store tag %0d wide %0d data %032h, expected %0s data %032h",
             vif.st_tag,
             vif.st_wide,
             seen,
             ins.describe(),
             ins.store_data
             ));
      else pass();
    end
  endfunction

  function void observe_flush();
    vdf_instr kept [$];
    vdf_instr again[$];
    if (!plan_flush) return;
    flushes++;
    trace($sformatf("flush younger than tag %0d", plan_flush_tag));
    foreach (inflight[i]) begin
      if (tag_older(plan_flush_tag, inflight[i].tag)) begin
        if (inflight[i].fault) fault_outcome(inflight[i], FAULT_FLUSHED);
        again.push_back(inflight[i]);
        if (!inflight[i].on_op_lane()) mem_accepts--;
        else op_slots--;
      end else begin
        kept.push_back(inflight[i]);
      end
    end
    inflight = kept;
    if (trap_pending && plan_flush_tag == trap_tag) trap_pending = 1'b0;

    // flushed and waiting instructions are dispatched again with new tags
    foreach (pending[i]) again.push_back(pending[i]);
    pending.delete();

    // an operation that failed the datapath check runs again first
    if (fault_retry_ins != null && plan_flush_tag == fault_retry_ins.tag) begin
      again.push_front(fault_retry_ins);
      fault_retry_ins = null;
    end
    foreach (again[i]) begin
      bit retry = again[i].committed;
      live[again[i].tag] = null;
      again[i] = again[i].replay();
      again[i].fault_retry = retry;
    end
    push_front(again);
    next_tag = plan_flush_tag + 1;

    rebuild();
    note_progress();
  endfunction

  function void observe_probes();
    if (vif.add_in_valid) add_in_cycle[vif.add_in_tag] = cycle;
    if (vif.add_out_valid) add_out_cycle[vif.add_out_tag] = cycle;
    if (vif.add_in_valid) pipe_in_cycle[vif.add_in_tag] = cycle;
    if (vif.mul_in_valid) pipe_in_cycle[vif.mul_in_tag] = cycle;
    if (vif.div_in_valid) pipe_in_cycle[vif.div_in_tag] = cycle;
    if (vif.elem_in_valid) pipe_in_cycle[vif.elem_in_tag] = cycle;
    if (vif.cvt_in_valid) pipe_in_cycle[vif.cvt_in_tag] = cycle;
    if (vif.bin_in_valid) pipe_in_cycle[vif.bin_in_tag] = cycle;
  endfunction

  // injected faults
  function void note_fault(tag_t tag, fault_group_e group, string register, int bit_index);
    vdf_instr ins = live[tag];
    if (ins == null || !ins.accepted || ins.lane != LANE_OP || ins.reported) begin
      fail($sformatf("testbench: fault in %0s noted for tag %0d, which is no operation in flight",
                     register, tag));
      return;
    end
    if (ins.fault) begin
      fail($sformatf("testbench: second fault noted for %0s", ins.describe()));
      return;
    end
    ins.fault = 1'b1;
    ins.fault_group = group;
    ins.fault_register = register;
    ins.fault_bit = bit_index;
    ins.fault_cycle = cycle;
    trace($sformatf("fault tag %0d %0s bit %0d", tag, register, bit_index));

    // readers wait for the value that commits, as for an elementary result
    ins.result_open = 1'b1;
    rebuild(1'b1);
  endfunction

  function string fault_text(vdf_instr ins);
    return $sformatf("%0s bit %0d of %0s", group_name(ins.fault_group), ins.fault_bit,
                     ins.fault_register);
  endfunction

  function void fault_outcome(vdf_instr ins, int outcome);
    ins.fault_outcome = outcome;
    fault_count[ins.fault_group][outcome]++;
    fault_log.push_back(ins);
  endfunction

  // A datapath check takes the place of the expected outcome, so that the commit is checked as a
  // trap. Without a fault noted for the operation it fails the test.
  function bit fault_report(vdf_instr ins);
    if (ins.seen_trap && ins.seen_cause == CAUSE_DATAPATH) begin
      if (!ins.fault)
        fail($sformatf(
             "datapath check without an injected fault: %0s, expected %0s",
             ins.describe(),
             ins.expected_text()
             ));
      ins.fault_caught = ins.fault;
      ins.fault_expected = ins.expected_text();
      ins.trap = 1'b1;
      ins.cause = CAUSE_DATAPATH;
      ins.int_result = ins.seen_int;
      ins.flags = '0;
      ins.writes_reg = 1'b0;
      ins.new_status_valid = 1'b0;
      ins.result_open = 1'b0;
      ins.check_queued = 1'b0;
      rebuild();
      return 1'b1;
    end
    return ins.fault;
  endfunction

  // outcome of a faulty operation at its commit; a wrong outcome is taken over as committed
  function bit classify_fault(vdf_instr ins, int index, data_t seen_data[$]);
    bit writes;
    bit wrote;
    bit same;
    if (ins.fault_caught) begin
      fault_outcome(ins, FAULT_DETECTED);
      return 1'b0;
    end
    writes = ins.trap ? op_writes_dst(opcode_e'(ins.opcode)) : ins.writes_reg;
    wrote = !ins.seen_trap && writes && index < seen_data.size();
    same = ins.seen_trap == ins.trap && ins.seen_cause == ins.cause &&
        ins.seen_int == ins.int_result && wrote == (writes && !ins.trap) &&
        (!wrote || seen_data[index] == ins.result);
    ins.fault_expected = ins.expected_text();
    ins.result_open = 1'b0;
    fault_flag_watch.push_back(ins);
    if (same) begin
      fault_outcome(ins, FAULT_MASKED);
      return 1'b1;
    end
    ins.fault_seen = $sformatf(
        "trap %0d cause %0d int %016h writes %0d result %032h",
        ins.seen_trap,
        ins.seen_cause,
        ins.seen_int,
        wrote,
        wrote ? seen_data[index] : '0
    );
    ins.trap = ins.seen_trap;
    ins.cause = ins.seen_cause;
    ins.int_result = ins.seen_int;
    ins.writes_reg = wrote;
    if (wrote) ins.result = seen_data[index];
    fault_outcome(ins, FAULT_SILENT);
    return 1'b1;
  endfunction

  // flags of a faulty operation, seen in the status register in the cycle after its commit
  function void fault_flags(int_t seen);
    int_t flag_field = '0;
    flag_field[SR_FLAGS_LSB+:FLAG_W] = '1;
    if (fault_flag_watch.size() == 0 || ((seen ^ committed.status) & ~flag_field) != '0) return;
    foreach (fault_flag_watch[i]) begin
      vdf_instr ins = fault_flag_watch[i];
      if (ins.fault_outcome != FAULT_MASKED) continue;
      ins.fault_seen = $sformatf("flags %02h in the status register, expected %02h",
                                 seen[SR_FLAGS_LSB+:FLAG_W],
                                 committed.status[SR_FLAGS_LSB+:FLAG_W]);
      ins.fault_outcome = FAULT_SILENT;
      fault_count[ins.fault_group][FAULT_MASKED]--;
      fault_count[ins.fault_group][FAULT_SILENT]++;
    end
    committed.status = seen;
    rebuild();
  endfunction

  // an operation outside the check that held a register of the group and was left alone
  function void fault_skip(fault_group_e group);
    fault_count[group][FAULT_SKIPPED]++;
  endfunction

  function void fault_summary();
    for (int g = 0; g < NUM_GROUPS; g++) begin
      longint total = 0;
      for (int k = 0; k < FAULT_SKIPPED; k++) total += fault_count[g][k];
      $display("measure: faults in %0s registers: %0d flipped, %0d masked, %0d detected, %0d silent, %0d flushed, %0d skipped",
               group_name(fault_group_e'(g)), total, fault_count[g][FAULT_MASKED],
               fault_count[g][FAULT_DETECTED], fault_count[g][FAULT_SILENT],
               fault_count[g][FAULT_FLUSHED], fault_count[g][FAULT_SKIPPED]);
    end
    $display("measure: %0d operations executed again after a datapath check", fault_retries);
  endfunction

endclass
