  typedef struct {
    bit               mem;
    bit               store;
    bit               wide;
    reg_t             mem_reg;
    data_t            ld_data;
    int               ld_delay;
    int               ld_due;
    logic [OPC_W-1:0] opcode;
    logic [FMT_W-1:0] fmt;
    logic [RND_W-1:0] rnd;
    reg_t             src[NUM_SRC];
    reg_t             dst;
    int_t             imm;
    int               gap;
    int               seq;
    bit               mark;

    tag_t               tag;
    int                 disp_cycle;
    bit                 illegal;
    bit                 d128;
    bit                 bid;
    kind_e              kind;
    bit                 dst_en;
    logic [RND_W-1:0]   rmode;
    int_t               exp_imm;
    logic [NUM_SRC-1:0] used;
    data_t              opnd[NUM_SRC];
    bit                 opnd_known[NUM_SRC];
    int                 producer[NUM_SRC];
    value_t             value;
    bit                 value_known;
    logic [CAUSE_W-1:0] cause;
    bit                 doomed;

    bit                 allocated;
    int                 alloc_cycle;
    cb_idx_t            cb_idx;
    bit                 issued;
    int                 iss_cycle;
    bit                 data_in;
    int                 data_cycle;
    bit                 done;
    int                 done_cycle;
    bit                 rep_trap;
    logic [CAUSE_W-1:0] rep_cause;
  } instr_t;

  typedef struct {
    int    at;
    reg_t  addr;
    data_t data;
    bit    known;
  } write_t;

  typedef struct {
    tag_t  tag;
    bit    wide;
    data_t data;
    bit    known;
  } store_t;

  // program, in flight, and reference state
  instr_t prog[$];
  instr_t rob[$];
  data_t arch_rf[NUM_REGS];
  bit arch_known[NUM_REGS];
  int_t arch_sr;
  data_t spec_rf[NUM_REGS];
  bit spec_known[NUM_REGS];
  int_t spec_sr;
  tag_t next_tag;
  write_t wr_q[$];
  store_t st_q[$];
  int cb_owner[CB_ENTRIES];
  bit ld_slot[int];

  // trap at commit
  bit trap_expect;
  int trap_expect_at;
  tag_t trap_expect_tag;
  logic [CAUSE_W-1:0] trap_expect_cause;
  bit trap_flush_pending;
  tag_t trap_flush_tag;

  // core controls
  int cmt_delay = 1;
  int cmt_idle_pct;
  bit commit_hold;
  int flush_pct;
  int flush_all_pct = 25;
  int st_ready_pct = 100;
  int disp_idle_pct;
  int ld_min = 1;
  int ld_max = 8;
  int ld_stray_pct;
  bit force_flush;
  tag_t force_flush_tag;
  int reset_left;

  // decisions of the current cycle
  bit offer_valid[2];
  instr_t offer[2];
  bit offer_ready[2];
  bit flushing;
  tag_t flushing_tag;
  int cmt_count;

  // progress and events
  int last_disp_cycle;
  int last_progress;
  bit hung;
  bit in_reset;
  int reset_cycles;
  int reset_exit_cycle;
  tag_t mark_tag;
  bit mark_seen;
  int seq_disp[int];
  int seq_report[int];
  int seq_data[int];
  int seq_issue[int];
  int seq_commit[int];
  int seq_commit_lane[int];
  int seq_tag[int];
  int seq_lsq_index[int];
  int max_ops_live;
  int max_mem_live;

  // decimal128 BID issue cycles
  tag_t bid_tag;
  int bid_count;
  int bid_first;
  logic [NUM_SRC-1:0] bid_mask;
  data_t bid_opnd[NUM_SRC];
  int bid_at[NUM_SRC];

  // coverage counters
  int cov_src_rf;
  int cov_src_cb;
  int cov_src_round;
  int cov_src_lsq;
  int cov_src_ldport;
  int cov_flush;
  int cov_flush_result;
  int cov_flush_dispatch;
  int cov_flush_commit;
  int cov_both_full;
  int cov_store_after_writer;
  int cov_store_before_writer;
  int cov_trap;
  int cov_cause[16];
  int cov_stores;
  int cov_bid_extra;
  int cov_waw_pair;
  bit trace_on;
  int cov_bid_gap;
  int count_issued;
  int count_reports;
  int count_writes;
  int count_stores;
  int count_commits;

  // loads and stores accepted since reset and not flushed, in allocation order
  int lsq_allocations;

  // CB entries allocated since reset and not given back by a flush, in allocation order
  int cb_allocations;
  int seq_cb_index[int];
  int seq_cb_tail[int];
  int seq_alloc[int];
  int seq_flush[int];
  int last_alloc_cycle;

  // producers in flight at each lookup, by reader item and source slot, while a test asks for them
  bit lookup_record;
  int lookup_cb[int][$];
  int lookup_ld[int][$];
  int lookup_head[int];
  data_t lookup_expect[int];
  bit lookup_wide[int];
  data_t seq_value[int];
  int reg_writer_seqs[NUM_REGS][$];
  tag_t store_taken_tag;
  int store_taken_cycle;

  function automatic bit lane_ready(int lane);
    return lane == 0 ? op_ready : mem_ready;
  endfunction

  function automatic int find_rob(tag_t tag);
    foreach (rob[i]) begin
      if (rob[i].tag == tag) return i;
    end
    return -1;
  endfunction

  function automatic data_t load_value(instr_t in);
    return in.wide ? in.ld_data : {{(DATA_W - INT_W) {1'b0}}, in.ld_data[INT_W-1:0]};
  endfunction

  function automatic data_t narrow(data_t value, bit wide);
    return wide ? value : {{(DATA_W - INT_W) {1'b0}}, value[INT_W-1:0]};
  endfunction

  function automatic bit complete(instr_t in);
    return in.mem ? (in.store || in.done) : in.done;
  endfunction

  function automatic int complete_cycle(instr_t in);
    return (in.mem && in.store) ? in.disp_cycle : in.done_cycle;
  endfunction

  function automatic bit is_status_op(instr_t in);
    return !in.illegal && (in.opcode == OP_SR_READ || in.opcode == OP_SR_WRITE);
  endfunction

  // effect of one instruction on the reference state
  function automatic void apply_effect(instr_t in, bit to_arch);
    data_t rf[NUM_REGS];
    bit known[NUM_REGS];
    int_t sr;
    rf = to_arch ? arch_rf : spec_rf;
    known = to_arch ? arch_known : spec_known;
    sr = to_arch ? arch_sr : spec_sr;

    if (in.mem) begin
      if (!in.store) begin
        rf[in.mem_reg] = load_value(in);
        known[in.mem_reg] = 1'b1;
      end
    end else if (in.cause != CAUSE_NONE) begin
      sr[SR_CAUSE_LSB+:CAUSE_W] = in.cause;
      sr[SR_TAG_LSB+:TAG_W] = in.tag;
    end else if (in.kind == KIND_STATUS) begin
      sr = in.imm & SR_MASK;
    end else begin
      sr[SR_FLAGS_LSB+:FLAG_W] = sr[SR_FLAGS_LSB+:FLAG_W] | in.value.flags;
      if (in.dst_en) begin
        rf[in.dst] = in.value.data;
        known[in.dst] = in.value_known;
      end
    end

    if (to_arch) begin
      arch_rf = rf;
      arch_known = known;
      arch_sr = sr;
    end else begin
      spec_rf = rf;
      spec_known = known;
      spec_sr = sr;
    end
  endfunction

  function automatic void rebuild_spec();
    spec_rf = arch_rf;
    spec_known = arch_known;
    spec_sr = arch_sr;
    foreach (rob[i]) apply_effect(rob[i], 1'b0);
  endfunction

  // expectations fixed at dispatch, in program order
  function automatic instr_t predict(instr_t in);
    opcode_e op;
    bit known;
    op = opcode_e'(in.opcode);
    // the binary64 conversions have no decimal128 format
    in.illegal = !op_legal(in.opcode) || !fmt_legal(in.fmt) || !rmode_legal(in.rnd) ||
        (in.opcode == OP_SR_WRITE && in.imm[SR_RMODE_LSB+:3] > 3'd4) ||
        ((op == OP_CVT_FROM_B64 || op == OP_CVT_TO_B64) && in.fmt[1]);
    in.d128 = !in.illegal && op_d128(op, in.fmt);
    in.bid = !in.illegal && op_bid(op, in.fmt);
    in.kind = in.illegal ? KIND_NONE : op_kind(op);
    in.dst_en = !in.illegal && op_writes_dst(op);
    in.rmode = (in.rnd == RM_DYNAMIC) ? spec_sr[SR_RMODE_LSB+:RND_W] : in.rnd;
    in.exp_imm = (!in.illegal && op == OP_SR_READ) ? spec_sr : in.imm;
    in.used = in.illegal ? '0 : op_sources(op);

    known = 1'b1;
    for (int i = 0; i < NUM_SRC; i++) begin
      in.opnd[i] = spec_rf[in.src[i]];
      in.opnd_known[i] = !in.used[i] || spec_known[in.src[i]];
      known = known && in.opnd_known[i];
      in.producer[i] = -1;
      if (in.used[i]) begin
        for (int j = rob.size() - 1; j >= 0; j--) begin
          if ((rob[j].mem && !rob[j].store && rob[j].mem_reg == in.src[i]) ||
                (!rob[j].mem && rob[j].dst_en && rob[j].cause == CAUSE_NONE &&
                 rob[j].dst == in.src[i])) begin
            in.producer[i] = int'(rob[j].tag);
            break;
          end
        end
      end
    end
    in.value = op_value(op, in.d128, in.illegal, in.opnd[0], in.opnd[1], in.opnd[2], in.exp_imm);
    in.value_known = known;
    in.cause =
        trap_cause(in.illegal, in.value.data_exc, in.value.flags, spec_sr[SR_ENABLES_LSB+:FLAG_W]);
    in.doomed = 1'b0;
    foreach (rob[j]) begin
      if (!rob[j].mem && rob[j].cause != CAUSE_NONE) in.doomed = 1'b1;
    end
    return in;
  endfunction

  function automatic void pick_load_slot(ref instr_t in, input int now);
    int lo;
    int hi;
    int start;
    int at;
    lo = now + ld_min;
    hi = now + ld_max;
    start = lo + int'($urandom_range(hi - lo));
    at = -1;
    for (int k = 0; k <= hi - lo; k++) begin
      int probe;
      probe = lo + (start - lo + k) % (hi - lo + 1);
      if (!ld_slot.exists(probe)) begin
        at = probe;
        break;
      end
    end
    if (at < 0) begin
      at = hi + 1;
      while (ld_slot.exists(at)) at++;
    end
    if (in.ld_delay > 0) at = now + in.ld_delay;
    ld_slot[at] = 1'b1;
    in.ld_due   = at;
  endfunction

  function automatic void dispatch(instr_t in, int now);
    in.disp_cycle = now;
    if (!in.mem) in = predict(in);
    else if (!in.store) pick_load_slot(in, now);
    if (in.mem && in.store) cov_stores++;
    rob.push_back(in);
    apply_effect(in, 1'b0);
    last_disp_cycle = now;
    last_progress   = now;
    if (in.seq >= 0) begin
      seq_disp[in.seq] = now;
      seq_tag[in.seq]  = int'(in.tag);
      if (in.mem) seq_lsq_index[in.seq] = lsq_allocations;
    end
    if (in.mem) lsq_allocations++;
    if (lookup_record && in.seq >= 0) begin
      if (in.mem && !in.store) reg_writer_seqs[in.mem_reg].push_back(in.seq);
      else if (!in.mem && in.dst_en && in.cause == CAUSE_NONE)
        reg_writer_seqs[in.dst].push_back(in.seq);
    end
    if (in.mark) begin
      mark_seen = 1'b1;
      mark_tag  = in.tag;
    end
  endfunction

  function automatic void clear_state();
    rob.delete();
    wr_q.delete();
    st_q.delete();
    ld_slot.delete();
    foreach (cb_owner[i]) cb_owner[i] = -1;
    foreach (arch_known[i]) arch_known[i] = 1'b0;
    arch_sr = SR_RESET;
    rebuild_spec();
    trap_expect = 1'b0;
    trap_flush_pending = 1'b0;
    force_flush = 1'b0;
    bid_count = 0;
    bid_mask = '0;
    lsq_allocations = 0;
    cb_allocations = 0;
  endfunction

  function automatic int oldest_live_distance(tag_t tag);
    int distance;
    distance = 0;
    if (rob.size() > 0) distance = tag_distance(tag, rob[0].tag);
    if (st_q.size() > 0 && tag_distance(tag, st_q[0].tag) > distance)
      distance = tag_distance(tag, st_q[0].tag);
    return distance;
  endfunction

  // drive phase
  function automatic void drive_flush(int now);
    flushing = 1'b0;
    if (!rst_n) return;
    if (trap_flush_pending) begin
      flushing = 1'b1;
      flushing_tag = trap_flush_tag;
      trap_flush_pending = 1'b0;
    end else if (force_flush) begin
      flushing = 1'b1;
      flushing_tag = force_flush_tag;
      force_flush = 1'b0;
    end else if (flush_pct > 0 && rob.size() > 0 && int'($urandom_range(99)) < flush_pct) begin
      flushing = 1'b1;
      if (int'($urandom_range(99)) < flush_all_pct) flushing_tag = rob[0].tag - 1'b1;
      else flushing_tag = rob[$urandom_range(rob.size()-1)].tag;
    end
  endfunction

  function automatic void drive_commit(int now);
    cmt_count = 0;
    if (!rst_n || commit_hold || trap_expect || trap_flush_pending) return;
    if (cmt_idle_pct > 0 && int'($urandom_range(99)) < cmt_idle_pct) return;
    for (int k = 0; k < NUM_CMT && k < rob.size(); k++) begin
      if (!complete(rob[k]) || now - complete_cycle(rob[k]) < cmt_delay) break;
      if (flushing && tag_older(flushing_tag, rob[k].tag)) break;
      if (!rob[k].mem && rob[k].rep_trap && k > 0) begin
        cmt_tag[k] = rob[k].tag;
        cmt_count++;
        break;
      end
      cmt_tag[k] = rob[k].tag;
      cmt_count++;
      if (!rob[k].mem && rob[k].rep_trap) break;
    end
    for (int k = 0; k < NUM_CMT; k++) cmt_valid[k] = k < cmt_count;
  endfunction

  function automatic void drive_dispatch(int now);
    int lane;
    offer_valid = '{default: 1'b0};
    if (prog.size() == 0) return;
    if (disp_idle_pct > 0 && int'($urandom_range(99)) < disp_idle_pct) return;
    if (now - last_disp_cycle < prog[0].gap) return;
    if (oldest_live_distance(next_tag) > 61) return;

    lane = prog[0].mem ? 1 : 0;
    offer_valid[lane] = 1'b1;
    offer[lane] = prog[0];
    offer[lane].tag = next_tag;

    // the younger lane only beside a ready older lane
    if (prog.size() > 1 && prog[1].mem != prog[0].mem && prog[1].gap == 0 && lane_ready(lane)) begin
      offer_valid[1-lane] = 1'b1;
      offer[1-lane] = prog[1];
      offer[1-lane].tag = next_tag + 1'b1;
    end
  endfunction

  function automatic void drive_lanes();
    op_valid = offer_valid[0];
    op_opcode = offer[0].opcode;
    op_format = offer[0].fmt;
    op_round = offer[0].rnd;
    op_src_a = offer[0].src[0];
    op_src_b = offer[0].src[1];
    op_src_c = offer[0].src[2];
    op_dst = offer[0].dst;
    op_tag = offer[0].tag;
    op_int = offer[0].imm;
    mem_valid = offer_valid[1];
    mem_store = offer[1].store;
    mem_wide = offer[1].wide;
    mem_reg = offer[1].mem_reg;
    mem_tag = offer[1].tag;
    offer_ready[0] = lane_ready(0);
    offer_ready[1] = lane_ready(1);
  endfunction

  function automatic void drive_ports(int now);
    int pick;
    int best;

    flush_valid = flushing;
    flush_tag = flushing_tag;

    // load data, earliest due first, never for a tag flushed in this cycle
    ld_valid = 1'b0;
    pick = -1;
    best = 0;
    if (rst_n) begin
      foreach (rob[i]) begin
        if (rob[i].mem && !rob[i].store && !rob[i].data_in && rob[i].ld_due <= now &&
              !(flushing && tag_older(
                flushing_tag, rob[i].tag
            )) && (pick < 0 || rob[i].ld_due < best)) begin
          pick = i;
          best = rob[i].ld_due;
        end
      end
    end
    if (pick >= 0) begin
      ld_valid = 1'b1;
      ld_tag   = rob[pick].tag;
      ld_data  = rob[pick].ld_data;
    end else if (rst_n && ld_stray_pct > 0 && rob.size() > 0 && int'($urandom_range(
            99
        )) < ld_stray_pct) begin
      // data for a tag with no waiting load must be dropped
      pick = int'($urandom_range(rob.size() - 1));
      if (!(rob[pick].mem && !rob[pick].store) && !(flushing && tag_older(
              flushing_tag, rob[pick].tag
          ))) begin
        ld_valid = 1'b1;
        ld_tag   = rob[pick].tag;
        ld_data  = {$urandom, $urandom, $urandom, $urandom};
      end
    end

    st_ready = int'($urandom_range(99)) < st_ready_pct;
  endfunction

  function automatic void drive_phase(int now);
    if (reset_left > 0) begin
      rst_n = 1'b0;
      reset_left--;
    end else begin
      rst_n = 1'b1;
    end
    cmt_valid = '0;
    cmt_tag   = '0;
    drive_flush(now);
    drive_commit(now);
    drive_ports(now);
  endfunction

  // sample phase
  function automatic void sample_reset(int now);
    if (!in_reset) begin
      clear_state();
      in_reset = 1'b1;
      reset_cycles = 0;
    end
    reset_cycles++;
    if (reset_cycles > 1) begin
      check(!iss_valid, "issue register valid in reset");
      check(!alloc_valid, "allocation in reset");
    end
  endfunction

  function automatic void sample_dispatch(int now);
    int first;
    first = offer_valid[0] && offer_valid[1] ? (offer[0].tag == next_tag ? 0 : 1) :
          (offer_valid[0] ? 0 : 1);
    for (int k = 0; k < 2; k++) begin
      int lane;
      bit taken;
      lane = k == 0 ? first : 1 - first;
      if (!offer_valid[lane]) continue;
      check(lane_ready(lane) == offer_ready[lane], $sformatf(
            "%s ready changed within the cycle", lane == 0 ? "operation" : "memory"));
      taken = lane_ready(lane);
      if (!taken) break;
      void'(prog.pop_front());
      dispatch(offer[lane], now);
      next_tag = offer[lane].tag + 1'b1;
      if (flushing) begin
        if (tag_older(flushing_tag, offer[lane].tag)) cov_flush_dispatch++;
      end
    end
  endfunction

  function automatic void sample_alloc(int now);
    int idx;
    int live;
    if (!alloc_valid) return;
    idx = -1;
    foreach (rob[i]) begin
      if (!rob[i].mem && !rob[i].allocated) begin
        idx = i;
        break;
      end
    end
    if (idx < 0) begin
      check(1'b0, $sformatf("allocation of tag %0d with no operation waiting", alloc_tag));
      return;
    end
    check(alloc_tag == rob[idx].tag, $sformatf(
          "allocation out of order: tag %0d, expected %0d", alloc_tag, rob[idx].tag));
    check(!(flushing && tag_older(flushing_tag, alloc_tag)), $sformatf(
          "tag %0d issued in the cycle that flushes it", alloc_tag));
    check(
        alloc_dst_en == rob[idx].dst_en, $sformatf(
        "allocation dst_en %0d for tag %0d, expected %0d", alloc_dst_en, alloc_tag, rob[idx].dst_en
        ));
    if (rob[idx].dst_en) check(alloc_dst == rob[idx].dst, "allocation destination");
    check(alloc_kind == rob[idx].kind, $sformatf(
          "allocation kind %0d for tag %0d, expected %0d", alloc_kind, alloc_tag, rob[idx].kind));
    check(cb_owner[cb_tail] < 0, $sformatf(
          "CB entry %0d allocated to tag %0d while held by tag %0d",
          cb_tail,
          alloc_tag,
          cb_owner[cb_tail]
          ));

    // status operations wait for an empty CB, and a status write holds issue
    for (int j = 0; j < idx; j++) begin
      if (!rob[j].mem) begin
        if (is_status_op(rob[idx]))
          check(1'b0, $sformatf(
                "status operation tag %0d issued behind uncommitted tag %0d", alloc_tag, rob[j].tag
                ));
        else if (is_status_op(rob[j]) && rob[j].opcode == OP_SR_WRITE)
          check(1'b0, $sformatf(
                "tag %0d issued while status write tag %0d is in the CB", alloc_tag, rob[j].tag));
        else check(1'b1, "");
      end
    end

    cb_owner[cb_tail] = int'(alloc_tag);
    rob[idx].allocated = 1'b1;
    rob[idx].alloc_cycle = now;
    rob[idx].cb_idx = cb_tail;
    if (rob[idx].seq >= 0) begin
      seq_cb_index[rob[idx].seq] = cb_allocations % CB_ENTRIES;
      seq_cb_tail[rob[idx].seq] = int'(cb_tail);
      seq_alloc[rob[idx].seq] = now;
      if (lookup_record) note_lookup(idx);
    end
    cb_allocations++;
    last_alloc_cycle = now;

    live = 0;
    foreach (cb_owner[i]) if (cb_owner[i] >= 0) live++;
    check(live <= CB_ENTRIES, "CB over-allocated");
  endfunction

  // the CB writers and older loads of each source in the issue cycle, oldest first
  function automatic void note_lookup(int idx);
    instr_t in;
    in = rob[idx];
    lookup_head[in.seq] = (last_alloc_cycle > in.disp_cycle ? last_alloc_cycle : in.disp_cycle) + 1;
    for (int i = 0; i < NUM_SRC; i++) begin
      int key;
      if (!in.used[i]) continue;
      key = in.seq * NUM_SRC + i;
      lookup_cb[key] = {};
      lookup_ld[key] = {};
      lookup_expect[key] = in.opnd[i];
      lookup_wide[key] = in.d128 || op_pipe(opcode_e'(in.opcode)) == PIPE_CVT;
      for (int j = 0; j < idx; j++) begin
        if (rob[j].seq < 0) continue;
        if (rob[j].mem && !rob[j].store && rob[j].mem_reg == in.src[i]) begin
          lookup_ld[key].push_back(rob[j].seq);
          seq_value[rob[j].seq] = load_value(rob[j]);
        end else if (!rob[j].mem && rob[j].dst_en && rob[j].cause == CAUSE_NONE &&
                     rob[j].dst == in.src[i]) begin
          lookup_cb[key].push_back(rob[j].seq);
          seq_value[rob[j].seq] = rob[j].value.data;
        end
      end
    end
  endfunction

  function automatic void classify_source(instr_t in, int i, int at);
    int p;
    if (in.producer[i] < 0) begin
      cov_src_rf++;
      return;
    end
    p = find_rob(tag_t'(in.producer[i]));
    if (p < 0) begin
      cov_src_rf++;
    end else if (rob[p].mem) begin
      check(rob[p].data_in && rob[p].data_cycle <= at, $sformatf(
            "tag %0d issued before its load producer tag %0d had data", in.tag, rob[p].tag));
      if (rob[p].data_in && rob[p].data_cycle == at) cov_src_ldport++;
      else cov_src_lsq++;
    end else begin
      check(rob[p].done && rob[p].done_cycle <= at, $sformatf(
            "tag %0d issued before its producer tag %0d completed", in.tag, rob[p].tag));
      if (rob[p].done && rob[p].done_cycle == at) cov_src_round++;
      else cov_src_cb++;
    end
  endfunction

  function automatic void sample_issue(int now);
    int idx;
    instr_t in;
    bit bid_path;
    pipe_e pipe;
    int needed;

    if (trace_on && (iss_bid_en || iss_valid))
      $display(
          "[%0d] issue register: valid %0d bid_en %0d sel %0d tag %0d op %h",
          now,
          iss_valid,
          iss_bid_en,
          iss_bid_sel,
          iss_ctl.tag,
          iss_ctl.op
      );
    if (iss_bid_en) begin
      if (iss_ctl.tag != bid_tag || bid_count == 0) begin
        bid_tag   = iss_ctl.tag;
        bid_count = 0;
        bid_first = now;
        bid_mask  = '0;
      end
      bid_count++;
      if (now != bid_first + bid_count - 1) cov_bid_gap++;
      bid_mask[iss_bid_sel] = 1'b1;
      bid_opnd[iss_bid_sel] = iss_opnd[iss_bid_sel];
      bid_at[iss_bid_sel]   = now;
    end
    if (!iss_valid) return;

    idx = -1;
    foreach (rob[i]) begin
      if (!rob[i].mem && !rob[i].issued) begin
        idx = i;
        break;
      end
    end
    if (idx < 0 || rob[idx].tag != iss_ctl.tag) begin
      check(1'b0, $sformatf("issue of tag %0d out of order or not in flight", iss_ctl.tag));
      idx = find_rob(iss_ctl.tag);
      if (idx < 0 || rob[idx].mem || rob[idx].issued) return;
    end
    in = rob[idx];

    check(in.allocated && in.alloc_cycle < now, $sformatf(
          "tag %0d reached the issue register without a CB entry", in.tag));
    check(iss_ctl.op == opcode_e'(in.opcode), $sformatf("ctl.op of tag %0d", in.tag));
    check(iss_ctl.illegal == in.illegal, $sformatf(
          "ctl.illegal %0d for tag %0d, expected %0d", iss_ctl.illegal, in.tag, in.illegal));
    check(iss_ctl.d128 == in.d128, $sformatf(
          "ctl.d128 %0d for tag %0d, expected %0d", iss_ctl.d128, in.tag, in.d128));
    check(!in.allocated || iss_ctl.cb_idx == in.cb_idx, $sformatf(
          "ctl.cb_idx %0d for tag %0d, expected %0d", iss_ctl.cb_idx, in.tag, in.cb_idx));
    check(iss_ctl.dst_en == in.dst_en, $sformatf("ctl.dst_en of tag %0d", in.tag));
    if (in.dst_en) check(iss_ctl.dst == in.dst, $sformatf("ctl.dst of tag %0d", in.tag));
    if (!in.illegal) begin
      check(iss_ctl.bid == in.bid, $sformatf("ctl.bid of tag %0d", in.tag));
      check(iss_ctl.rmode == rmode_e'(in.rmode), $sformatf(
            "ctl.rmode %0d for tag %0d, expected %0d", iss_ctl.rmode, in.tag, in.rmode));
      check(iss_ctl.imm == in.exp_imm, $sformatf(
            "ctl.imm %h for tag %0d, expected %h", iss_ctl.imm, in.tag, in.exp_imm));
    end

    // operands
    pipe = in.illegal ? PIPE_ADD : op_pipe(opcode_e'(in.opcode));
    bid_path = in.d128 && in.bid && bid_count > 0 && bid_tag == in.tag;
    if (!in.doomed) begin
      for (int i = 0; i < NUM_SRC; i++) begin
        data_t seen;
        data_t expect_value;
        int at;
        if (!in.used[i]) continue;
        seen = (bid_path && bid_mask[i]) ? bid_opnd[i] : iss_opnd[i];
        at = (bid_path && bid_mask[i]) ? bid_at[i] - 1 : now - 1;
        expect_value = in.opnd[i];
        if (pipe != PIPE_CVT && !in.d128) begin
          seen = narrow(seen, 1'b0);
          expect_value = narrow(expect_value, 1'b0);
        end
        if (in.opnd_known[i])
          check(seen == expect_value, $sformatf(
                "operand %0d (r%0d) of tag %0d is %h, expected %h",
                i,
                in.src[i],
                in.tag,
                seen,
                expect_value
                ));
        classify_source(in, i, at);
      end
    end

    // one extra issue cycle per decimal128 BID source after the first
    needed = $countones(in.used);
    if (!in.illegal && in.d128 && in.bid && pipe != PIPE_CVT && needed >= 2) begin
      check(bid_path && bid_count == needed && bid_mask == in.used, $sformatf(
            "tag %0d (opcode %h, r%0d r%0d r%0d) spent %0d converter cycles (sources %b), expected %0d",
            in.tag,
            in.opcode,
            in.src[0],
            in.src[1],
            in.src[2],
            bid_path ? bid_count : 0,
            bid_path ? bid_mask : 3'b000,
            needed
            ));
      cov_bid_extra++;
    end else if (!in.illegal && opcode_e'(in.opcode) == OP_CVT_FROM_B64) begin
      // the image goes through the shared converter as a from-integer operand does
      check(bid_count == 1 && bid_tag == in.tag && bid_mask == 3'b001 && bid_at[0] == now,
            $sformatf("tag %0d (binary64 to decimal64) spent %0d converter cycles (sources %b)",
                      in.tag, bid_count, bid_mask));
    end else if (!in.illegal && !(in.d128 && in.bid) && pipe != PIPE_CVT) begin
      check(!(bid_count > 0 && bid_tag == in.tag), $sformatf(
            "tag %0d used the shared BID converter", in.tag));
    end
    bid_count = 0;
    bid_mask = '0;

    rob[idx].issued = 1'b1;
    rob[idx].iss_cycle = now;
    if (in.seq >= 0) seq_issue[in.seq] = now - 1;
    count_issued++;
  endfunction

  function automatic void sample_result(int now);
    int   idx;
    int_t int_seen;
    int_t int_expect;
    if (!res_valid) return;
    idx = find_rob(res.tag);
    if (idx < 0 || rob[idx].mem) begin
      check(1'b0, $sformatf("report for tag %0d not in flight", res.tag));
      return;
    end
    check(rob[idx].issued && !rob[idx].done, $sformatf(
          "second report or report before issue for tag %0d", res.tag));
    check(cb_owner[res.cb_idx] == int'(res.tag), $sformatf(
          "result of tag %0d written to CB entry %0d held by %0d",
          res.tag,
          res.cb_idx,
          cb_owner[res.cb_idx]
          ));
    if (flushing && tag_older(flushing_tag, res.tag)) cov_flush_result++;

    if (!rob[idx].doomed) begin
      int_seen   = (res.kind == KIND_INT) ? res.data[INT_W-1:0] : '0;
      int_expect = (rob[idx].kind == KIND_INT) ? rob[idx].value.int_val : '0;
      check(res.trap == (rob[idx].cause != CAUSE_NONE) && res.cause == rob[idx].cause, $sformatf(
            "tag %0d reports trap %0d cause %0d, expected cause %0d",
            res.tag,
            res.trap,
            res.cause,
            rob[idx].cause
            ));
      if (rob[idx].value_known)
        check(int_seen == int_expect, $sformatf(
              "integer result of tag %0d is %h, expected %h", res.tag, int_seen, int_expect));
    end
    count_reports++;
    rob[idx].done = 1'b1;
    rob[idx].done_cycle = now;
    rob[idx].rep_trap = res.trap;
    rob[idx].rep_cause = res.cause;
    if (rob[idx].seq >= 0) seq_report[rob[idx].seq] = now;
  endfunction

  function automatic void sample_loads(int now);
    int idx;
    if (ld_valid) begin
      idx = find_rob(ld_tag);
      if (idx >= 0 && rob[idx].mem && !rob[idx].store && !rob[idx].data_in) begin
        rob[idx].data_in = 1'b1;
        rob[idx].data_cycle = now;
        if (rob[idx].seq >= 0) seq_data[rob[idx].seq] = now;
        ld_slot.delete(rob[idx].ld_due);
      end
    end
    if (ldc_valid) begin
      idx = find_rob(ldc_tag);
      if (!(flushing && tag_older(flushing_tag, ldc_tag))) begin
        if (idx < 0 || !rob[idx].mem || rob[idx].store) begin
          check(1'b0, $sformatf("load completion for tag %0d with no load", ldc_tag));
        end else begin
          check(rob[idx].data_in && rob[idx].data_cycle == now - 1 && !rob[idx].done, $sformatf(
                "load completion for tag %0d not one cycle after its data", ldc_tag));
          rob[idx].done = 1'b1;
          rob[idx].done_cycle = now;
        end
      end
    end
    foreach (rob[i]) begin
      if (rob[i].mem && !rob[i].store && rob[i].data_in && !rob[i].done &&
            rob[i].data_cycle < now && !(flushing && tag_older(
              flushing_tag, rob[i].tag
          ))) begin
        check(
            1'b0, $sformatf(
            "load tag %0d got data in cycle %0d and did not complete", rob[i].tag, rob[i].data_cycle
            ));
        rob[i].done = 1'b1;
        rob[i].done_cycle = now;
      end
    end
  endfunction

  function automatic void sample_stores(int now);
    store_t expect_store;
    if (!(st_valid && st_ready)) return;
    last_progress = now;
    if (st_q.size() == 0) begin
      check(1'b0, $sformatf("store data for tag %0d with no committed store", st_tag));
      return;
    end
    expect_store = st_q.pop_front();
    count_stores++;
    store_taken_tag   = st_tag;
    store_taken_cycle = now;
    check(st_tag == expect_store.tag && st_wide == expect_store.wide, $sformatf(
          "store tag %0d wide %0d, expected tag %0d wide %0d",
          st_tag,
          st_wide,
          expect_store.tag,
          expect_store.wide
          ));
    if (expect_store.known)
      check(st_data == expect_store.data, $sformatf(
            "store tag %0d data %h, expected %h", st_tag, st_data, expect_store.data));
  endfunction

  function automatic void sample_commit(int now);
    instr_t in;
    reg_t lane0_write;
    bit lane0_writes;
    bit lane0_store;
    reg_t lane0_store_reg;

    lane0_writes = 1'b0;
    lane0_store  = 1'b0;
    if (flushing && cmt_valid != '0) cov_flush_commit++;
    for (int lane = 0; lane < NUM_CMT; lane++) begin
      if (!cmt_valid[lane]) continue;
      in = rob.pop_front();
      last_progress = now;
      count_commits++;
      if (in.seq >= 0) begin
        seq_commit[in.seq] = now;
        seq_commit_lane[in.seq] = lane;
      end
      if (in.mem) begin
        if (in.store) begin
          st_q.push_back('{in.tag, in.wide, narrow(arch_rf[in.mem_reg], in.wide),
                         arch_known[in.mem_reg]});
          if (lane == 1 && lane0_writes && lane0_write == in.mem_reg) cov_store_after_writer++;
          if (lane == 0) begin
            lane0_store = 1'b1;
            lane0_store_reg = in.mem_reg;
          end
        end else begin
          wr_q.push_back('{now, in.mem_reg, load_value(in), 1'b1});
          if (lane == 1 && lane0_writes && lane0_write == in.mem_reg) cov_waw_pair++;
          if (lane == 0) begin
            lane0_writes = 1'b1;
            lane0_write  = in.mem_reg;
          end else if (lane0_store && lane0_store_reg == in.mem_reg) begin
            cov_store_before_writer++;
          end
        end
        apply_effect(in, 1'b1);
      end else begin
        if (in.allocated) cb_owner[in.cb_idx] = -1;
        if (in.rep_trap) begin
          trap_expect = 1'b1;
          trap_expect_at = now;
          trap_expect_tag = in.tag;
          trap_expect_cause = in.rep_cause;
          trap_flush_pending = 1'b1;
          trap_flush_tag = in.tag;
          cov_trap++;
          cov_cause[in.rep_cause]++;
        end else if (in.dst_en && in.cause == CAUSE_NONE) begin
          wr_q.push_back('{now, in.dst, in.value.data, in.value_known});
          if (lane == 1 && lane0_writes && lane0_write == in.dst) cov_waw_pair++;
          if (lane == 0) begin
            lane0_writes = 1'b1;
            lane0_write  = in.dst;
          end else if (lane0_store && lane0_store_reg == in.dst) begin
            cov_store_before_writer++;
          end
        end
        apply_effect(in, 1'b1);
      end
    end
  endfunction

  function automatic void sample_writes(int now);
    write_t expect_write;
    for (int port = 0; port < NUM_CMT; port++) begin
      if (!wr_en[port]) continue;
      // two commits to one register may leave only the younger write
      if (port == 1 && !wr_en[0] && wr_q.size() >= 2 && wr_q[0].at == wr_q[1].at &&
            wr_q[0].addr == wr_q[1].addr && wr_addr[1] == wr_q[1].addr) begin
        void'(wr_q.pop_front());
      end
      if (wr_q.size() == 0) begin
        check(1'b0, $sformatf(
              "register write r%0d = %h on port %0d with no commit",
              wr_addr[port],
              wr_data[port],
              port
              ));
        continue;
      end
      expect_write = wr_q.pop_front();
      count_writes++;
      check(wr_addr[port] == expect_write.addr, $sformatf(
            "register write to r%0d on port %0d, expected r%0d",
            wr_addr[port],
            port,
            expect_write.addr
            ));
      if (expect_write.known)
        check(
            wr_data[port] == expect_write.data, $sformatf(
            "register write r%0d = %h, expected %h", wr_addr[port], wr_data[port], expect_write.data
            ));
    end
    while (wr_q.size() > 0 && wr_q[0].at <= now) begin
      check(1'b0, $sformatf(
            "no register write for r%0d committed in cycle %0d", wr_q[0].addr, wr_q[0].at));
      void'(wr_q.pop_front());
    end
  endfunction

  function automatic void sample_trap(int now);
    if (trap_valid) begin
      check(trap_expect && trap_expect_at == now - 1, $sformatf(
            "trap signalled for tag %0d without a trapping commit", trap_tag));
      if (trap_expect)
        check(trap_tag == trap_expect_tag && trap_cause_out == trap_expect_cause, $sformatf(
              "trap tag %0d cause %0d, expected tag %0d cause %0d",
              trap_tag,
              trap_cause_out,
              trap_expect_tag,
              trap_expect_cause
              ));
      trap_expect = 1'b0;
    end else if (trap_expect && trap_expect_at < now) begin
      check(1'b0, $sformatf("trap of tag %0d not signalled", trap_expect_tag));
      trap_expect = 1'b0;
    end
  endfunction

  function automatic void sample_flush(int now);
    instr_t kept[$];
    if (!flushing) return;
    cov_flush++;
    foreach (rob[i]) begin
      if (tag_older(flushing_tag, rob[i].tag)) begin
        if (!rob[i].mem && rob[i].allocated) cb_owner[rob[i].cb_idx] = -1;
        if (rob[i].mem && !rob[i].store && !rob[i].data_in) ld_slot.delete(rob[i].ld_due);
        if (rob[i].mem) lsq_allocations--;
        if (!rob[i].mem && rob[i].allocated) cb_allocations--;
        if (rob[i].seq >= 0) seq_flush[rob[i].seq] = now;
      end else begin
        kept.push_back(rob[i]);
      end
    end
    rob = kept;
    rebuild_spec();
    next_tag = flushing_tag + 1'b1;
    if (bid_tag != '0 && tag_older(flushing_tag, bid_tag)) begin
      bid_count = 0;
      bid_mask  = '0;
    end
  endfunction

  function automatic void sample_occupancy();
    int ops;
    int mems;
    ops  = 0;
    mems = 0;
    foreach (rob[i]) begin
      if (rob[i].mem) mems++;
      else ops++;
    end
    mems += st_q.size();
    if (ops > max_ops_live) max_ops_live = ops;
    if (rob.size() > 0 && !op_ready && !mem_ready) cov_both_full++;
    if (mems > max_mem_live) max_mem_live = mems;
    check(ops <= OP_CAPACITY, $sformatf("%0d operations accepted beyond the IQ and CB", ops));
  endfunction

  function automatic void sample_phase(int now);
    if (!rst_n) begin
      sample_reset(now);
      return;
    end
    if (in_reset) begin
      in_reset = 1'b0;
      reset_exit_cycle = now;
      check(op_ready && mem_ready,
            "operation or memory lane not ready in the first cycle after reset");
    end

    check(status == arch_sr, $sformatf("status register %h, expected %h", status, arch_sr));
    check(trap_enables == arch_sr[SR_ENABLES_LSB+:FLAG_W], "trap enables");

    if (trace_on)
      $display(
          "[%0d] lanes: op %0d/%0d tag %0d, mem %0d/%0d tag %0d, to dispatch %0d, in flight %0d",
          now,
          op_valid,
          op_ready,
          op_tag,
          mem_valid,
          mem_ready,
          mem_tag,
          prog.size(),
          rob.size()
      );
    sample_dispatch(now);
    sample_alloc(now);
    sample_issue(now);
    sample_result(now);
    sample_loads(now);
    sample_stores(now);
    sample_commit(now);
    sample_writes(now);
    sample_trap(now);
    sample_flush(now);
    sample_occupancy();

    if ((rob.size() > 0 || prog.size() > 0 || st_q.size() > 0) && !commit_hold && !hung &&
          now - last_progress > WATCHDOG) begin
      check(1'b0, $sformatf(
            "no dispatch, commit or store for %0d cycles (%0d in flight)", WATCHDOG, rob.size()));
      hung = 1'b1;
    end
    if (commit_hold) last_progress = now;
  endfunction

  initial begin
    rst_n = 1'b0;
    op_valid = 1'b0;
    mem_valid = 1'b0;
    ld_valid = 1'b0;
    cmt_valid = '0;
    cmt_tag = '0;
    flush_valid = 1'b0;
    flush_tag = '0;
    st_ready = 1'b0;
    offer_valid = '{default: 1'b0};
    clear_state();
    forever begin
      @(posedge clk);
      cycle++;
      #1;
      drive_phase(cycle);

      // dispatch once reset and the registered readies have settled
      #1;
      drive_dispatch(cycle);
      drive_lanes();
      #5;
      sample_phase(cycle);
    end
  end
