  // producer lookup over the completion buffer, against the reference model

  // registers: 1 to 3 stable, 4 zero, 5 to 12 looked up, 16 to 19 reader destinations, 20 to 27
  // writer sources, 28 to 31 fillers
  localparam int CB_FAST = 0;
  localparam int CB_MID = 1;
  localparam int CB_SLOW = 2;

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
  int cb_flush_pending;
  int cb_flush_at_once;
  int cb_flush_rf;
  int cb_flush_reuse;
  int cb_pair[2];
  int cb_formats[4];

  // items of the current case in program order, and the readers among them
  vdf_instr cb_items[$];
  vdf_instr cb_readers[$];

  function void cb_push(vdf_instr ins, bit reader = 1'b0);
    core.push(ins);
    cb_items.push_back(ins);
    if (reader) cb_readers.push_back(ins);
  endfunction

  // the cycle in which the operation left the IQ, from its entry to a pipe
  function longint cb_issue(vdf_instr ins);
    longint entry = core.pipe_in_cycle[ins.tag];
    return ins.accepted && entry > ins.accept_cycle ? entry - PIPE_BASE : -1;
  endfunction

  function longint cb_report(vdf_instr ins);
    return ins.reported ? ins.report_cycle : longint'(1) << 40;
  endfunction

  // fresh writer sources, then the next operation to issue takes CB entry index
  task cb_start(int index, logic [FMT_W-1:0] fmt);
    int count;
    cb_items.delete();
    cb_readers.delete();
    cb_formats[fmt[1:0]]++;
    for (int r = 20; r < 28; r++) core.push(load_operand(reg_t'(r), fmt, stim.finite(fmt)));
    core.drain();
    count = ((index - int'(core.op_slots)) % CB_DEPTH + CB_DEPTH) % CB_DEPTH;
    for (int k = 0; k < count; k++)
      core.push(op(OP_COPY, FMT_D64_DPD, RM_TIES_EVEN, stable_reg(), 5'd0,
                   reg_t'(28 + $urandom_range(3))));
    if (count > 0) core.drain();
  endtask

  function vdf_instr cb_writer(reg_t x, int speed, logic [FMT_W-1:0] fmt);
    reg_t a = reg_t'(20 + $urandom_range(7));
    reg_t b = reg_t'(20 + $urandom_range(7));
    case (speed)
      CB_FAST: begin
        case ($urandom_range(2))
          0: return op(OP_COPY, fmt, RM_TIES_EVEN, a, a, x);
          1: return op(OP_NEG, fmt, RM_TIES_EVEN, a, a, x);
          default: return op(OP_ADD, fmt, stim.rounding(0), a, b, x);
        endcase
      end
      CB_MID: return op(OP_MUL, fmt, stim.rounding(0), a, b, x);
      default: return op(OP_DIV, fmt, stim.rounding(0), a, b, x);
    endcase
  endfunction

  // A reader of x in positions slots. A decimal128 BID operation with two or three sources spends
  // one issue cycle on each, so those read x in one slot only.
  function vdf_instr cb_reader(reg_t x, logic [FMT_W-1:0] fmt, int positions);
    reg_t dst = reg_t'(16 + $urandom_range(3));
    if (fmt == FMT_D128_BID) positions = 1;
    case (positions)
      1: begin
        case (fmt == FMT_D128_BID ? $urandom_range(1) : $urandom_range(3))
          0: return op(OP_COPY, fmt, RM_TIES_EVEN, x, x, dst);
          1: return op(OP_NEG, fmt, RM_TIES_EVEN, x, x, dst);
          2: return op(OP_ADD, fmt, stim.rounding(0), x, LOOKUP_ZERO, dst);
          default: return op(OP_ADD, fmt, stim.rounding(0), LOOKUP_ZERO, x, dst);
        endcase
      end
      2: begin
        if ($urandom_range(1) != 0) return op(OP_ADD, fmt, stim.rounding(0), x, x, dst);
        return op(OP_FMA, fmt, stim.rounding(0), x, stable_reg(), dst, '0, x);
      end
      default: return op(OP_FMA, fmt, stim.rounding(0), x, x, dst, '0, x);
    endcase
  endfunction

  function logic [FMT_W-1:0] cb_reader_format(logic [FMT_W-1:0] fmt);
    return fmt == FMT_D128_BID ? FMT_D128_DPD : fmt;
  endfunction

  function bit cb_writes(vdf_instr ins, reg_t r);
    if (ins.lane == LANE_LOAD) return ins.mem_reg == r;
    return ins.lane == LANE_OP && ins.writes_reg && !ins.trap && ins.dst == r;
  endfunction

  function data_t cb_value(vdf_instr ins);
    return ins.lane == LANE_LOAD ? ins.load_value() : ins.result;
  endfunction

  // the op-lane item before ins in program order, if it belongs to the case
  function vdf_instr cb_before(vdf_instr ins);
    vdf_instr last = null;
    foreach (cb_items[i]) begin
      if (cb_items[i] == ins) return last;
      if (cb_items[i].on_op_lane() && cb_items[i].accepted) last = cb_items[i];
    end
    return null;
  endfunction

  // the CB writers and older loads of r in flight in the issue cycle of reader, oldest first
  function void cb_met(vdf_instr reader, reg_t r, output vdf_instr writers[$],
                       output vdf_instr loads[$]);
    longint issue = cb_issue(reader);
    writers.delete();
    loads.delete();
    foreach (cb_items[i]) begin
      vdf_instr ins = cb_items[i];
      if (!ins.accepted || !ins.committed || ins.seq >= reader.seq || !cb_writes(ins, r)) continue;
      if (ins.commit_cycle < issue) continue;
      if (ins.lane == LANE_LOAD) loads.push_back(ins);
      else writers.push_back(ins);
    end
  endfunction

  function vdf_instr cb_producer(vdf_instr writers[$], vdf_instr loads[$]);
    vdf_instr youngest = writers.size() > 0 ? writers[writers.size()-1] : null;
    if (loads.size() > 0 && (youngest == null || loads[loads.size()-1].seq > youngest.seq))
      youngest = loads[loads.size()-1];
    return youngest;
  endfunction

  function vdf_instr cb_producer_of(vdf_instr reader, reg_t r);
    vdf_instr writers[$];
    vdf_instr loads[$];
    cb_met(reader, r, writers, loads);
    return cb_producer(writers, loads);
  endfunction

  // what the lookups of one reader met, from the producers in flight in its issue cycle
  function void cb_account(vdf_instr reader);
    logic [NUM_SRC-1:0] used = op_sources(opcode_e'(reader.opcode));
    longint issue = cb_issue(reader);
    vdf_instr previous = cb_before(reader);
    longint head = reader.accept_cycle + 1;
    vdf_instr producers[NUM_SRC];
    bit counted_positions = 1'b0;
    if (issue < 0 || !reader.committed) return;
    if (previous != null && cb_issue(previous) + 1 > head) head = cb_issue(previous) + 1;
    for (int s = 0; s < NUM_SRC; s++) begin
      vdf_instr writers[$];
      vdf_instr loads[$];
      vdf_instr producer;
      data_t expect_value = reader.operand[s];
      bit committed_beside = 1'b0;
      int count;
      producers[s] = null;
      if (!used[s]) continue;
      cb_met(reader, reader.src[s], writers, loads);
      producer = cb_producer(writers, loads);
      producers[s] = producer;
      if (producer == null) continue;
      if (producer.lane == LANE_LOAD) begin
        if (writers.size() > 0 &&
            !same_for(reader.format, cb_value(writers[writers.size()-1]), expect_value))
          cb_lsq_younger++;
        continue;
      end

      count = writers.size() > 4 ? 4 : writers.size();
      cb_in_flight[count]++;
      if (loads.size() > 0 && !same_for(reader.format, cb_value(loads[loads.size()-1]), expect_value))
        cb_lsq_older++;
      for (int k = 0; k < writers.size() - 1; k++) begin
        vdf_instr w = writers[k];
        if (w.commit_cycle <= issue) continue;
        if (!same_for(reader.format, cb_value(w), expect_value)) begin
          if (w.cb_index % CB_DEPTH > producer.cb_index % CB_DEPTH) cb_high_catch++;
          if (k == 0) cb_oldest_catch++;
        end
        if (cb_report(w) > issue && cb_report(producer) <= issue) cb_young_done++;
        if (cb_report(w) < cb_report(producer) &&
            (cb_report(w) > head ? cb_report(w) : head) < cb_report(producer))
          cb_old_done++;
      end

      // an older writer of the register committed while the reader waited on an unfinished one
      foreach (cb_items[i]) begin
        vdf_instr w = cb_items[i];
        if (w.lane != LANE_OP || !w.committed || w.seq >= producer.seq) continue;
        if (!cb_writes(w, reader.src[s])) continue;
        if (w.commit_cycle >= reader.accept_cycle && w.commit_cycle < issue &&
            cb_report(producer) > w.commit_cycle)
          committed_beside = 1'b1;
      end
      if (committed_beside) cb_old_committed++;
    end

    // one register in several slots, and two registers from different writers
    for (int s = 0; s < NUM_SRC; s++) begin
      vdf_instr writers[$];
      vdf_instr loads[$];
      int slots = 0;
      if (producers[s] == null || producers[s].lane != LANE_OP || counted_positions) continue;
      cb_met(reader, reader.src[s], writers, loads);
      if (writers.size() < 2) continue;
      for (int t = 0; t < NUM_SRC; t++) if (used[t] && reader.src[t] == reader.src[s]) slots++;
      if (slots >= 2) begin
        cb_positions[slots]++;
        counted_positions = 1'b1;
      end
    end
    for (int s = 0; s < NUM_SRC; s++) begin
      for (int t = s + 1; t < NUM_SRC; t++) begin
        if (producers[s] == null || producers[t] == null || producers[s] == producers[t]) continue;
        if (producers[s].lane != LANE_OP || producers[t].lane != LANE_OP) continue;
        if (reader.src[s] != reader.src[t]) cb_two_writers++;
      end
    end
  endfunction

  function void cb_account_all();
    foreach (cb_readers[i]) cb_account(cb_readers[i]);
  endfunction

  `define CB_STEP_UNTIL(cond, limit, what) `LSQ_STEP_UNTIL(cond, limit, what)

  // writers of one register with a reader behind each, all held in the CB until the last issues
  task cb_chain_case(int writers, int start, logic [FMT_W-1:0] fmt);
    reg_t x = reg_t'(5 + $urandom_range(7));
    vdf_instr writer[4];
    vdf_instr reader[4];
    bit made = 1'b1;
    bit wrapped = 1'b0;

    cb_start(start, fmt);
    core.commit_hold = 1'b1;
    for (int k = 0; k < writers; k++) begin
      writer[k] = cb_writer(x, vdf_stimulus::chance(15) ? CB_SLOW : $urandom_range(1), fmt);
      cb_push(writer[k]);
      reader[k] = cb_reader(x, cb_reader_format(fmt), 1 + $urandom_range(2));
      cb_push(reader[k], 1'b1);
    end
    `CB_STEP_UNTIL(cb_issue(reader[writers-1]) > 0, 400, "last reader of the chain issued")
    core.run($urandom_range(3));
    core.commit_hold = 1'b0;
    core.drain();
    cb_cases++;
    cb_chain_cases[writers]++;
    cb_account_all();

    for (int k = 0; k < writers; k++) begin
      vdf_instr met[$];
      vdf_instr loads[$];
      cb_met(reader[k], x, met, loads);
      made = made && reader[k].committed && met.size() == k + 1 && met[k] == writer[k];
      if (k > 0 && writer[k].cb_index % CB_DEPTH < writer[0].cb_index % CB_DEPTH)
        wrapped = 1'b1;
    end
    if (!made) return;
    cb_chain_made[writers]++;
    if (wrapped) cb_chain_wrap[writers]++;
  endtask

  // writers of one register and one reader behind them, one writer slow, commits held or not
  task cb_order_case(int writers, int start, int slow, bit hold, logic [FMT_W-1:0] fmt);
    reg_t x = reg_t'(5 + $urandom_range(7));
    vdf_instr reader;

    cb_start(start, fmt);
    core.commit_hold = hold;
    for (int k = 0; k < writers; k++)
      cb_push(cb_writer(x, k == slow ? CB_SLOW : $urandom_range(1), fmt));
    reader = cb_reader(x, cb_reader_format(fmt), 1 + $urandom_range(2));
    cb_push(reader, 1'b1);
    `CB_STEP_UNTIL(cb_issue(reader) > 0, 400, "reader behind the writers issued")
    core.run($urandom_range(3));
    core.commit_hold = 1'b0;
    core.drain();
    cb_cases++;
    cb_account_all();
  endtask

  // Writers of one register with their readers are held in the CB, and a flush removes the
  // younger ones. The core gives up the replays, and a new reader goes in at once, then new
  // writers in the freed entries and their reader.
  task cb_flush_case(int start, int keep, bit slow_kept, int offset, logic [FMT_W-1:0] fmt);
    reg_t x = reg_t'(5 + $urandom_range(7));
    vdf_instr writer[3];
    vdf_instr reader[3];
    vdf_instr fresh_reader;
    vdf_instr fresh_writer[2];
    vdf_instr late_reader;
    vdf_instr kept;
    vdf_instr producer;
    tag_t flush_tag;
    int flushes;
    longint flush_cycle;
    bit reused = 1'b0;

    cb_start(start, fmt);
    core.commit_hold = 1'b1;
    for (int k = 0; k < 3; k++) begin
      bit slow = k == keep - 1 && slow_kept;
      writer[k] = cb_writer(x, slow ? CB_SLOW : $urandom_range(1), fmt);
      cb_push(writer[k]);
      // the reader of a slow kept writer would hold the younger writers in the IQ
      reader[k] = null;
      if (!slow) begin
        reader[k] = cb_reader(x, cb_reader_format(fmt), 1 + $urandom_range(2));
        cb_push(reader[k], 1'b1);
      end
    end
    `CB_STEP_UNTIL(cb_issue(writer[2]) > 0 && core.cycle >= cb_issue(writer[2]) + offset &&
                   core.upcoming.size() == 0 && core.pending.size() == 0, 300,
                   "last writer issued")

    if (keep == 0) flush_tag = writer[0].tag - 1;
    else flush_tag = reader[keep-1] != null ? reader[keep-1].tag : writer[keep-1].tag;
    flushes = core.flushes;
    core.request_flush(flush_tag);
    flush_cycle = core.cycle;
    core.step();
    if (core.flushes != flushes + 1) begin
      core.fail($sformatf("testbench: flush at tag %0d not applied", flush_tag));
      return;
    end
    core.upcoming.delete();

    kept = keep == 0 ? null : writer[keep-1];
    fresh_reader = cb_reader(x, cb_reader_format(fmt), 1 + $urandom_range(2));
    cb_push(fresh_reader, 1'b1);
    for (int n = 0; n < 2; n++) begin
      fresh_writer[n] = cb_writer(x, $urandom_range(1), fmt);
      cb_push(fresh_writer[n]);
    end
    late_reader = cb_reader(x, cb_reader_format(fmt), 1 + $urandom_range(2));
    cb_push(late_reader, 1'b1);
    `CB_STEP_UNTIL(cb_issue(late_reader) > 0, 300, "reader of the new writers issued")
    core.run($urandom_range(3));
    core.commit_hold = 1'b0;
    core.drain();
    cb_cases++;
    cb_account_all();

    for (int k = keep; k < 3; k++) if (writer[k].committed || cb_issue(writer[k]) < 0) return;
    if (!fresh_reader.committed || !late_reader.committed) return;
    producer = cb_producer_of(fresh_reader, x);
    if (kept != null && producer == kept) begin
      longint head = fresh_reader.accept_cycle + 1;
      cb_flush_keep++;
      if (cb_report(kept) > head) cb_flush_pending++;
    end
    if (kept == null && producer == null) cb_flush_rf++;
    if (producer == kept && fresh_reader.accept_cycle == flush_cycle + 1) cb_flush_at_once++;
    for (int n = 0; n < 2; n++)
    for (int k = keep; k < 3; k++)
    if (fresh_writer[n].cb_index % CB_DEPTH == writer[k].cb_index % CB_DEPTH) reused = 1'b1;
    if (reused && cb_producer_of(late_reader, x) == fresh_writer[1]) cb_flush_reuse++;
  endtask

  // a load of the register behind the CB writers or ahead of them
  task cb_lsq_case(int start, bit load_younger, int writers, bit slow, logic [FMT_W-1:0] fmt);
    reg_t x = reg_t'(5 + $urandom_range(7));
    vdf_instr load;
    vdf_instr reader;
    data_t avoid[$];

    cb_start(start, fmt);
    core.commit_hold = 1'b1;
    avoid.push_back(core.spec.regs[x]);
    load = lookup_load(x, cb_reader_format(fmt), fmt[1], avoid);
    if (!load_younger) cb_push(load);
    for (int k = 0; k < writers; k++)
      cb_push(cb_writer(x, slow && k == 0 ? CB_SLOW : $urandom_range(1), fmt));
    if (load_younger) cb_push(load);
    reader = cb_reader(x, cb_reader_format(fmt), 1 + $urandom_range(2));
    cb_push(reader, 1'b1);
    `CB_STEP_UNTIL(reader.accepted, 100, "reader dispatched")
    load.data_due = core.cycle + 1 + $urandom_range(20);
    `CB_STEP_UNTIL(cb_issue(reader) > 0, 400, "reader issued")
    core.commit_hold = 1'b0;
    core.drain();
    cb_cases++;
    cb_account_all();
  endtask

  // one register in several slots, or two registers with writers of their own
  task cb_source_case(int start, int variant, logic [FMT_W-1:0] fmt);
    reg_t x = reg_t'(5 + $urandom_range(3));
    reg_t y = reg_t'(9 + $urandom_range(3));
    logic [FMT_W-1:0] reader_fmt = fmt == FMT_D128_BID ? FMT_D128_DPD : fmt;
    vdf_instr reader;

    cb_start(start, fmt);
    core.commit_hold = 1'b1;
    for (int k = 0; k < 3; k++) begin
      cb_push(cb_writer(x, $urandom_range(1), fmt));
      if (variant == 2 && k < 2) cb_push(cb_writer(y, $urandom_range(1), fmt));
    end
    if (variant == 2)
      reader = vdf_stimulus::chance(50) ? op(OP_ADD, reader_fmt, stim.rounding(0), x, y, 5'd16) :
          op(OP_ADD, reader_fmt, stim.rounding(0), y, x, 5'd17);
    else reader = cb_reader(x, reader_fmt, variant + 2);
    cb_push(reader, 1'b1);
    `CB_STEP_UNTIL(cb_issue(reader) > 0, 300, "reader issued")
    core.commit_hold = 1'b0;
    core.drain();
    cb_cases++;
    cb_account_all();
  endtask

  // a load and a reader of the register in one cycle, in both lane orders, beside CB writers
  task cb_pair_case(int start, bit reader_first, logic [FMT_W-1:0] fmt);
    reg_t x = reg_t'(5 + $urandom_range(7));
    int writers = 1 + $urandom_range(2);
    vdf_instr load;
    vdf_instr reader;
    vdf_instr producer;
    vdf_instr met[$];
    vdf_instr loads[$];
    data_t avoid[$];
    bit made;

    cb_start(start, fmt);
    core.commit_hold = 1'b1;
    for (int k = 0; k < writers; k++) cb_push(cb_writer(x, $urandom_range(1), fmt));
    // the pair is offered alone, so the load does not go beside the last writer
    `CB_STEP_UNTIL(core.upcoming.size() == 0 && core.pending.size() == 0, 40, "writers dispatched")
    avoid.push_back(core.spec.regs[x]);
    load = lookup_load(x, cb_reader_format(fmt), fmt[1], avoid);
    reader = cb_reader(x, cb_reader_format(fmt), 1 + $urandom_range(2));
    if (reader_first) begin
      cb_push(reader, 1'b1);
      cb_push(load);
    end else begin
      cb_push(load);
      cb_push(reader, 1'b1);
    end
    `CB_STEP_UNTIL(load.accepted && reader.accepted, 60, "load and reader dispatched")
    load.data_due = core.cycle + 1 + $urandom_range(15);
    `CB_STEP_UNTIL(cb_issue(reader) > 0, 400, "reader issued")
    core.commit_hold = 1'b0;
    core.drain();
    cb_cases++;
    cb_account_all();

    cb_met(reader, x, met, loads);
    producer = cb_producer(met, loads);
    made = load.accept_cycle == reader.accept_cycle && reader.committed && met.size() > 0;
    if (reader_first) made = made && load.tag == tag_t'(reader.tag + 1) && producer != load;
    else made = made && reader.tag == tag_t'(load.tag + 1) && producer == load;
    if (made) cb_pair[reader_first]++;
  endtask

  task test_cb_lookup();
    int count = 0;
    calm();
    settle();
    core.push(load_operand(LOOKUP_ZERO, FMT_D128_DPD, '0));

    for (int writers = 2; writers <= 4; writers++) begin
      for (int start = 0; start < CB_DEPTH; start++) begin
        cb_chain_case(writers, start, FMT_W'(count % 4));
        count++;
        if (core.hung) return;
      end
    end
    for (int writers = 2; writers <= 4; writers++) begin
      for (int slow = 0; slow < writers; slow++) begin
        for (int hold = 0; hold < 2; hold++) begin
          for (int rep = 0; rep < 2; rep++) begin
            cb_order_case(writers, CB_DEPTH - 1 - count % writers, slow, hold != 0,
                          FMT_W'(count % 4));
            count++;
            if (core.hung) return;
          end
        end
      end
    end
    for (int keep = 0; keep < 3; keep++) begin
      for (int offset = 0; offset < 12; offset += 4) begin
        for (int variant = 0; variant < 4; variant++) begin
          cb_flush_case(count % CB_DEPTH, keep, variant[0] && keep > 0, offset + $urandom_range(3),
                        FMT_W'(count % 4));
          count++;
          if (core.hung) return;
        end
      end
    end
    for (int order = 0; order < 2; order++) begin
      for (int writers = 1; writers <= 3; writers++) begin
        for (int rep = 0; rep < 4; rep++) begin
          cb_lsq_case(count % CB_DEPTH, order != 0, writers, rep[0], FMT_W'(count % 4));
          count++;
          if (core.hung) return;
        end
      end
    end
    for (int variant = 0; variant < 3; variant++) begin
      for (int rep = 0; rep < 6; rep++) begin
        cb_source_case(count % CB_DEPTH, variant, FMT_W'(count % 4));
        count++;
        if (core.hung) return;
      end
    end
    for (int order = 0; order < 2; order++) begin
      for (int rep = 0; rep < 8; rep++) begin
        cb_pair_case(count % CB_DEPTH, order != 0, FMT_W'(count % 4));
        count++;
        if (core.hung) return;
      end
    end

    $display("measure: cb lookup, %0d cases, formats %0d %0d %0d %0d", cb_cases, cb_formats[0],
             cb_formats[1], cb_formats[2], cb_formats[3]);
    for (int n = 2; n <= 4; n++)
      $display("measure: chains of %0d writers, %0d of %0d reached, %0d across the wrap", n,
               cb_chain_made[n], cb_chain_cases[n], cb_chain_wrap[n]);
    $display("measure: readers by CB writers in flight 1, 2, 3, 4+: %0d %0d %0d %0d",
             cb_in_flight[1], cb_in_flight[2], cb_in_flight[3], cb_in_flight[4]);
    $display(
        "measure: older writer at a higher entry %0d, oldest writer differs %0d; youngest done before an older %0d, the reverse %0d",
        cb_high_catch, cb_oldest_catch, cb_young_done, cb_old_done);
    $display("measure: older writer committed while the reader waited %0d", cb_old_committed);
    $display(
        "measure: flush, oldest writer left %0d (still running %0d), dispatched at once %0d, register file %0d, freed entries reused %0d",
        cb_flush_keep, cb_flush_pending, cb_flush_at_once, cb_flush_rf, cb_flush_reuse);
    $display("measure: load younger than the CB writers %0d, older %0d", cb_lsq_younger,
             cb_lsq_older);
    $display("measure: one register in 2 and 3 slots %0d %0d, two registers from two writers %0d",
             cb_positions[2], cb_positions[3], cb_two_writers);
    $display("measure: load and reader in one cycle, load older %0d, reader older %0d", cb_pair[0],
             cb_pair[1]);

    for (int n = 2; n <= 4; n++) begin
      if (cb_chain_made[n] == 0) core.fail($sformatf("no chain of %0d writers", n));
      if (cb_chain_wrap[n] == 0) core.fail($sformatf("no chain of %0d writers across the wrap", n));
      if (cb_in_flight[n] == 0) core.fail($sformatf("no reader met %0d CB writers", n));
    end
    if (cb_high_catch == 0) core.fail("no reader took a younger writer at a lower entry");
    if (cb_oldest_catch == 0) core.fail("no reader passed over an older writer");
    if (cb_young_done == 0) core.fail("no youngest writer done while an older one ran");
    if (cb_old_done == 0) core.fail("no older writer done while the youngest ran");
    if (cb_old_committed == 0) core.fail("no older writer committed while its younger writer ran");
    if (cb_flush_keep == 0) core.fail("no reader took the oldest writer left by a flush");
    if (cb_flush_pending == 0) core.fail("no reader waited on the writer left by a flush");
    if (cb_flush_at_once == 0) core.fail("no reader dispatched in the cycle after the flush");
    if (cb_flush_rf == 0) core.fail("no reader took the register file after a flush");
    if (cb_flush_reuse == 0) core.fail("no new writer reused a flushed writer's entry");
    if (cb_lsq_younger == 0) core.fail("no load younger than the CB writers won");
    if (cb_lsq_older == 0) core.fail("no CB writer won over an older load");
    if (cb_positions[2] == 0 || cb_positions[3] == 0)
      core.fail("no reader of one register in two or in three slots");
    if (cb_two_writers == 0) core.fail("no reader of two registers from two writers");
    if (cb_pair[0] == 0 || cb_pair[1] == 0) core.fail("a load and reader pair order was not reached");
    for (int i = 0; i < 4; i++) if (cb_formats[i] == 0) core.fail($sformatf("no case in format %0d", i));
    if (core.failed == 0) core.pass();
  endtask
