  // status register, trap cause and trap tag at the cycle of each trap

  localparam int TRAP_ALONE = 0;
  localparam int TRAP_PAIR_BEFORE = 1;
  localparam int TRAP_IN_LANE1 = 2;
  localparam int TRAP_STORES_AFTER = 3;
  localparam int TRAP_CHAIN = 4;
  localparam int TRAP_PLACEMENTS = 5;
  localparam int TRAP_CHAIN_LENGTH = 3;
  localparam int TRAP_NEAR_CYCLES = 3;
  localparam int TRAP_WAIT_LIMIT = 3000;

  localparam int TRAP_SEEN_ALONE = 0;
  localparam int TRAP_SEEN_PAIR_BEFORE = 1;
  localparam int TRAP_SEEN_PAIR_AFTER = 2;
  localparam int TRAP_SEEN_IN_LANE1 = 3;
  localparam int TRAP_SEEN_BEHIND_TRAP = 4;
  localparam int TRAP_SEEN_READ = 5;
  localparam int TRAP_SITUATIONS = 6;
  localparam string TRAP_SITUATION_NAME[TRAP_SITUATIONS] = '{
      "in lane 0 with no lane 1 commit within 3 cycles",
      "in lane 0 in the cycle after a lane 1 commit",
      "in lane 0 with a lane 1 commit within 3 cycles after it",
      "in lane 1 beside a lane 0 commit",
      "right after the flush of another trap",
      "followed by a status read as the next operation"
  };

  typedef struct packed {
    longint             cycle;
    bit                 lane;
    tag_t               tag;
    logic [CAUSE_W-1:0] cause;
    bit                 behind_trap;
    bit                 record_changes;
    bit                 exact;
  } trap_seen_t;

  trap_seen_t               trap_seen             [$];
  bit                       trap_pair_at[longint];
  longint                   trap_watched               = -1;
  int_t                     trap_expected;
  bit                       trap_due;
  trap_seen_t               trap_due_record;
  int_t                     trap_due_status;
  bit                       trap_last_trapped;
  bit                       trap_read_open;
  tag_t                     trap_read_tag;
  logic       [CAUSE_W-1:0] trap_read_cause;
  int                       trap_reads            [8];

  function int_t trap_record(int_t status);
    return {status[SR_TAG_LSB+:TAG_W], status[SR_CAUSE_LSB+:CAUSE_W]};
  endfunction

  // the port outputs in the cycle after a trapping commit
  function void trap_check_due(longint at);
    trap_due = 1'b0;
    trap_due_record.exact = vif.trap_valid && vif.trap_tag == trap_due_record.tag &&
        vif.trap_cause == trap_due_record.cause && vif.status == trap_due_status;
    trap_seen.push_back(trap_due_record);
    if (trap_due_record.exact) core.pass();
    else
      core.fail($sformatf(
                "trap of tag %0d cause %0d committed at %0d: at %0d trap valid %0d tag %0d cause %0d status %016h, expected status %016h",
                trap_due_record.tag,
                trap_due_record.cause,
                trap_due_record.cycle,
                at,
                vif.trap_valid,
                vif.trap_tag,
                vif.trap_cause,
                vif.status,
                trap_due_status
                ));
  endfunction

  // the first operation after a trap that is a status read must return that trap's record
  function void trap_check_read(vdf_instr ins);
    int_t want = ins.int_result;
    if (want[SR_CAUSE_LSB+:CAUSE_W] != trap_read_cause || want[SR_TAG_LSB+:TAG_W] != trap_read_tag)
      core.fail($sformatf(
                "testbench: the model's status read %016h after the trap of tag %0d cause %0d",
                want,
                trap_read_tag,
                trap_read_cause
                ));
    else if (ins.seen_int != want)
      core.fail($sformatf(
                "status read right after the trap of tag %0d: int %016h, expected %016h",
                trap_read_tag,
                ins.seen_int,
                want
                ));
    else begin
      core.pass();
      trap_reads[trap_read_cause]++;
    end
  endfunction

  // Runs after the core has observed the cycle, when the commits of the cycle are in the committed
  // state and the status register shows the commits of the cycle before.
  function void trap_watch_cycle();
    longint at = core.cycle - 1;
    if (at == trap_watched) return;
    trap_watched = at;
    if (core.in_reset) begin
      trap_due = 1'b0;
      trap_last_trapped = 1'b0;
      trap_read_open = 1'b0;
      trap_expected = core.committed.status;
      return;
    end
    if (trap_due) trap_check_due(at);
    if (vif.cmt_valid[1]) trap_pair_at[at] = 1'b1;

    foreach (core.plan_commit[k]) begin
      vdf_instr ins = core.plan_commit[k];
      if (ins.lane == LANE_OP && ins.trap) begin
        if (vif.status != trap_expected)
          core.fail($sformatf(
                    "status register %016h in the commit cycle of the trap of %0s, expected %016h",
                    vif.status,
                    ins.describe(),
                    trap_expected
                    ));
        trap_due = 1'b1;
        trap_due_status = core.committed.status;
        trap_due_record = '{
            cycle: at,
            lane: k[0],
            tag: ins.tag,
            cause: ins.cause,
            behind_trap: trap_last_trapped,
            record_changes: trap_record(trap_due_status) != trap_record(trap_expected),
            exact: 1'b0
        };
        trap_read_open = 1'b1;
        trap_read_tag = ins.tag;
        trap_read_cause = ins.cause;
      end else if (ins.lane == LANE_OP) begin
        if (trap_read_open && ins.opcode == OP_SR_READ) trap_check_read(ins);
        trap_read_open = 1'b0;
      end
      trap_last_trapped = ins.lane == LANE_OP && ins.trap;
    end
    trap_expected = core.committed.status;
  endfunction

  task trap_watch();
    forever begin
      @(negedge vif.clk);
      #1;
      trap_watch_cycle();
    end
  endtask

  function bit trap_pair_within(longint first, longint last);
    for (longint c = first; c <= last; c++) if (trap_pair_at.exists(c)) return 1'b1;
    return 1'b0;
  endfunction

  // operands

  function data_t trap_number(logic [FMT_W-1:0] fmt, bit sign, coef_t digits, int exponent);
    return vdf_stimulus::encode_finite(fmt, sign, digits, vdf_stimulus::bias(fmt) + exponent);
  endfunction

  function data_t trap_largest(logic [FMT_W-1:0] fmt, bit sign);
    int p = vdf_stimulus::precision(fmt);
    int top = vdf_stimulus::max_biased_exp(fmt);
    return vdf_stimulus::encode_finite(fmt, sign, vdf_stimulus::nines(p), top);
  endfunction

  // an operation that takes the given trap, its operands loaded into registers of its own
  function vdf_instr trap_op(logic [CAUSE_W-1:0] cause, logic [FMT_W-1:0] fmt, int slot,
                             bit paired);
    reg_t a = reg_t'(8 + 4 * slot);
    reg_t b = reg_t'(9 + 4 * slot);
    reg_t dst = reg_t'(20 + slot);
    int p = vdf_stimulus::precision(fmt);
    logic [RND_W-1:0] rnd = stim.rounding(20);
    coef_t digits = vdf_stimulus::random_digits(vdf_stimulus::urange(1, p));
    int exponent = vdf_stimulus::urange(-20, 20);
    int variant = $urandom_range(3);
    data_t first;
    data_t second;
    logic [OPC_W-1:0] opcode;
    case (cause)
      CAUSE_INVALID: begin
        case (variant)
          0: begin
            opcode = OP_ADD;
            first  = stim.nan(fmt, 1'b1);
            second = stim.finite(fmt);
          end
          1: begin
            opcode = OP_MUL;
            first  = vdf_stimulus::encode_special(fmt, vdf_stimulus::SPECIAL_INF, coin_flip(), '0);
            second = stim.zero(fmt);
          end
          2: begin
            opcode = OP_SQRT;
            first  = trap_number(fmt, 1'b1, digits, 0);
            second = first;
          end
          default: begin
            opcode = OP_CVT_TO_S64;
            first  = stim.nan(fmt, 1'b0);
            second = first;
          end
        endcase
      end
      CAUSE_DIVZERO: begin
        opcode = OP_DIV;
        first  = trap_number(fmt, coin_flip(), digits, exponent);
        second = stim.zero(fmt);
      end
      CAUSE_OVERFLOW: begin
        bit sign = coin_flip();
        opcode = coin_flip() ? OP_ADD : OP_MUL;
        first = trap_largest(fmt, sign);
        second = opcode == OP_ADD ? trap_largest(fmt, sign) :
            trap_number(fmt, coin_flip(), vdf_stimulus::random_digits(p), 2);
      end
      CAUSE_UNDERFLOW: begin
        // an exact tiny sum takes the trap as well as an inexact tiny product
        opcode = coin_flip() ? OP_ADD : OP_MUL;
        first = vdf_stimulus::encode_finite(fmt, 1'b0, coef_t'(1 + $urandom_range(8)), 0);
        second = opcode == OP_ADD ?
            vdf_stimulus::encode_finite(fmt, 1'b0, coef_t'(1 + $urandom_range(8)), 0) :
            vdf_stimulus::encode_finite(fmt, 1'b0, vdf_stimulus::random_digits(p), 2);
      end
      CAUSE_INEXACT: begin
        opcode = coin_flip() ? OP_ADD : OP_DIV;
        first = trap_number(fmt, 1'b0, coef_t'(1), 0);
        second = opcode == OP_ADD ? trap_number(fmt, 1'b0, coef_t'(1), -p - 3) :
            trap_number(fmt, 1'b0, coef_t'(3), 0);
      end
      CAUSE_DATA: begin
        opcode = OP_CVT_FROM_PACKED;
        cvt_flawed(vdf_stimulus::urange(CVT_FLAW_LOW_DIGIT, CVT_FLAW_HIGH_BITS),
                   vdf_stimulus::urange(0, DIGITS), first, second);
      end
      default: begin
        // a status write waits for older commits to issue, so it cannot sit behind held commits
        int kind = $urandom_range(EDGE_ILLEGAL_KINDS - 1);
        if (paired && kind == 3) kind = 0;
        return edges_illegal_op(kind, FMT_W'($urandom_range(7)));
      end
    endcase
    core.push(load(a, first, 1'b1));
    core.push(load(b, second, 1'b1));
    return op(opcode, fmt, rnd, a, b, dst);
  endfunction

  // an older operation that cannot trap, and raises inexact while that trap is disabled
  function vdf_instr trap_quiet_op(logic [FMT_W-1:0] fmt, logic [FLAG_W-1:0] enables, int slot);
    reg_t a = reg_t'(24 + 2 * slot);
    reg_t b = reg_t'(25 + 2 * slot);
    reg_t dst = reg_t'(28 + slot);
    int   p = vdf_stimulus::precision(fmt);
    core.push(load(a, trap_number(fmt, coin_flip(), vdf_stimulus::random_digits(p), 0), 1'b1));
    core.push(load(b, trap_number(fmt, 1'b0, coef_t'(1), -p - 3), 1'b1));
    if (enables[FLAG_INEXACT]) return op(OP_COPY, fmt, RM_TIES_EVEN, a, a, dst);
    return op(OP_ADD, fmt, stim.rounding(20), a, b, dst);
  endfunction

  // the flags whose traps the given causes need, and random others
  function logic [FLAG_W-1:0] trap_enables(logic [CAUSE_W-1:0] causes[$]);
    logic [FLAG_W-1:0] enables = coin_flip() ? FLAG_W'($urandom) : '0;
    foreach (causes[i])
    if (causes[i] >= CAUSE_INVALID && causes[i] <= CAUSE_INEXACT)
      enables[int'(causes[i])-int'(CAUSE_INVALID)] = 1'b1;
    return enables;
  endfunction

  // hold commits until the group has reported, so that it commits in consecutive cycles
  task trap_hold(vdf_instr group[$]);
    int spent = 0;
    bit all_done;
    core.commit_hold = 1'b1;
    foreach (group[i]) core.push(group[i]);
    do begin
      core.step();
      spent++;
      all_done = 1'b1;
      foreach (group[i]) if (!group[i].complete()) all_done = 1'b0;
    end while (!all_done && spent < TRAP_WAIT_LIMIT && !core.hung);
    core.commit_hold = 1'b0;
    if (!all_done) core.fail("testbench: the held group never reported");
  endtask

  task trap_wait_commits(int traps);
    int spent = 0;
    while (core.traps < traps && spent < TRAP_WAIT_LIMIT && !core.hung) begin
      core.step();
      spent++;
    end
    if (core.traps < traps) core.fail("testbench: the trapping operations were not committed");
  endtask

  task trap_round(int n);
    int placement = (n / 7) % TRAP_PLACEMENTS;
    logic [FMT_W-1:0] fmt = FMT_W'((n / (7 * TRAP_PLACEMENTS)) % 4);
    logic [CAUSE_W-1:0] causes[$];
    logic [FLAG_W-1:0] enables;
    int_t status = {$urandom, $urandom};
    vdf_instr traps[$];
    vdf_instr quiet[$];
    int seen_before = trap_seen.size();
    int committed_before = core.traps;
    bit paired = placement == TRAP_PAIR_BEFORE || placement == TRAP_IN_LANE1;
    string problem = "";

    // a chain puts every cause in every position over seven rounds
    for (int k = 0; k < (placement == TRAP_CHAIN ? TRAP_CHAIN_LENGTH : 1); k++)
      causes.push_back(CAUSE_W'(1 + (n + k) % 7));
    enables = trap_enables(causes);

    // status register with the enables, and the operands
    calm();
    status[SR_ENABLES_LSB+:FLAG_W] = enables;
    status[SR_RMODE_LSB+:3] = 3'($urandom_range(4));
    core.push(op(OP_SR_WRITE, FMT_D64_DPD, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0, status));
    foreach (causes[k]) traps.push_back(trap_op(causes[k], fmt, k, paired));
    if (placement == TRAP_PAIR_BEFORE)
      for (int k = 0; k < 2; k++) quiet.push_back(trap_quiet_op(fmt, enables, k));
    if (placement == TRAP_IN_LANE1) quiet.push_back(trap_quiet_op(fmt, enables, 0));
    core.drain();
    if (core.hung) return;

    // the traps, each followed by a flush 0 to 3 cycles later
    core.trap_flush_wait_max = placement == TRAP_STORES_AFTER ? 0 : $urandom_range(3);
    if (paired) begin
      foreach (traps[k]) quiet.push_back(traps[k]);
      trap_hold(quiet);
    end else foreach (traps[k]) core.push(traps[k]);
    trap_wait_commits(committed_before + traps.size());
    if (core.hung) return;

    // The first store is held one cycle longer, so that both commit together two cycles after the
    // trap report. The status read is the first operation after the trap.
    if (placement == TRAP_STORES_AFTER) begin
      vdf_instr held = store(reg_t'(8), 1'b1);
      held.commit_delay = 2;
      core.push(held);
      core.push(store(reg_t'(9), 1'b1));
    end
    core.push(op(OP_SR_READ, any_format(), RM_TIES_EVEN, 5'd0, 5'd0, 5'd0));
    core.drain();
    if (core.hung) return;

    // the traps that the reference model gave, in program order
    if (trap_seen.size() != seen_before + causes.size())
      problem = $sformatf("%0d traps", trap_seen.size() - seen_before);
    else
      foreach (causes[k])
        if (trap_seen[seen_before+k].cause != causes[k])
          problem = $sformatf("trap %0d has cause %0d", k, trap_seen[seen_before+k].cause);
    if (problem == "") core.pass();
    else
      core.fail($sformatf(
                "testbench: round %0d, placement %0d, %0d causes from %0d: %0s",
                n,
                placement,
                causes.size(),
                causes[0],
                problem
                ));
  endtask

  task test_trap_timing();
    int rounds = size > 0 ? size : 7 * TRAP_PLACEMENTS * 4;
    int count[8][TRAP_SITUATIONS];
    fork
      trap_watch();
    join_none
    calm();
    settle();
    for (int n = 0; n < rounds; n++) begin
      trap_round(n);
      if (core.hung) return;
    end

    // a trap counts only where a late record would have left a different status register
    foreach (count[c, k]) count[c][k] = 0;
    foreach (trap_seen[i]) begin
      trap_seen_t seen = trap_seen[i];
      if (!seen.exact || !seen.record_changes) continue;
      if (seen.lane) count[seen.cause][TRAP_SEEN_IN_LANE1]++;
      else begin
        bit earlier = trap_pair_at.exists(seen.cycle - 1);
        bit later = trap_pair_within(seen.cycle + 1, seen.cycle + TRAP_NEAR_CYCLES);
        if (!later && !trap_pair_within(seen.cycle - TRAP_NEAR_CYCLES, seen.cycle - 1))
          count[seen.cause][TRAP_SEEN_ALONE]++;
        if (earlier) count[seen.cause][TRAP_SEEN_PAIR_BEFORE]++;
        if (later) count[seen.cause][TRAP_SEEN_PAIR_AFTER]++;
      end
      if (seen.behind_trap) count[seen.cause][TRAP_SEEN_BEHIND_TRAP]++;
    end
    for (int c = 1; c < 8; c++) count[c][TRAP_SEEN_READ] = trap_reads[c];

    for (int c = 1; c < 8; c++) begin
      $display(
          "measure: cause %0d, %0d alone, %0d right after a lane 1 commit, %0d shortly before one, %0d in lane 1, %0d behind a trap, %0d status reads after it",
          c, count[c][TRAP_SEEN_ALONE], count[c][TRAP_SEEN_PAIR_BEFORE],
          count[c][TRAP_SEEN_PAIR_AFTER], count[c][TRAP_SEEN_IN_LANE1],
          count[c][TRAP_SEEN_BEHIND_TRAP], count[c][TRAP_SEEN_READ]);
      for (int k = 0; k < TRAP_SITUATIONS; k++)
      if (count[c][k] == 0)
        core.fail($sformatf("no trap of cause %0d checked %0s", c, TRAP_SITUATION_NAME[k]));
    end
  endtask
