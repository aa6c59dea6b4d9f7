  // source lookup among the loads of the LSQ, against the reference model

  // registers: 1 to 3 stable, 4 zero, 5 to 12 looked up, 13 to 15 blockers, 16 to 19 and 28 to 31
  // destinations, 20 to 27 fillers
  localparam int LOOKUP_HOLD = 4000;
  localparam reg_t LOOKUP_ZERO = 5'd4;
  localparam int LOOKUP_BEFORE = 0;
  localparam int LOOKUP_IN = 1;
  localparam int LOOKUP_AFTER = 2;
  localparam string LOOKUP_WHEN[3] = '{"before", "in", "after"};

  `define LSQ_STEP_UNTIL(cond, limit, what) \
    begin \
      int lookup_spent; \
      lookup_spent = 0; \
      while (!(cond) && !core.hung && lookup_spent < (limit)) begin \
        core.step(); \
        lookup_spent++; \
      end \
      if (!(cond)) core.fail($sformatf("testbench: %s not reached within %0d cycles", what, limit)); \
    end

  int lookup_realloc_cases;
  int lookup_realloc_made;
  int lookup_realloc_delay[3];
  int lookup_realloc_wait[3];
  int lookup_realloc_data[3];
  int lookup_realloc_lane[2];
  int lookup_realloc_position[LSQ_DEPTH];
  int lookup_realloc_store_held;
  int lookup_pair_cases;
  int lookup_pair_made;
  int lookup_pair_bins[2][3];
  int lookup_wrap_older;
  int lookup_wrap_younger;
  int lookup_flush_waiting;
  int lookup_flush_done;
  int lookup_flush_dispatch;
  int lookup_flush_beside;
  int lookup_reset_full;
  int lookup_reset_pairs;
  int lookup_formats[4];
  int lookup_widths[2];

  function reg_t stable_reg();
    return reg_t'(1 + $urandom_range(2));
  endfunction

  // what a reader of format fmt sees of a register value
  function bit same_for(logic [FMT_W-1:0] fmt, data_t a, data_t b);
    return fmt[1] ? a == b : a[63:0] == b[63:0];
  endfunction

  // A full-length canonical image that no value in avoid matches for a reader of fmt. A decimal128
  // reader of a 64-bit load sees its low half as a BID coefficient, which is canonical, and a
  // decimal128 DPD reader is given 128-bit loads only.
  function vdf_instr lookup_load(reg_t r, logic [FMT_W-1:0] fmt, bit wide, data_t avoid[$]);
    logic [FMT_W-1:0] image_fmt = wide ? fmt : {1'b0, fmt[1] | fmt[0]};
    int digits = vdf_stimulus::precision(image_fmt);
    vdf_instr ins;
    bit clash;
    do begin
      bit sign = 1'($urandom_range(1));
      coef_t coefficient = vdf_stimulus::random_digits(digits);
      data_t image = stim.encode_finite(
          image_fmt, sign, coefficient, stim.random_exponent(image_fmt)
      );
      if (!image_fmt[1]) image[127:64] = {$urandom, $urandom};
      ins   = load(r, image, wide);
      clash = 1'b0;
      foreach (avoid[i]) clash = clash || same_for(fmt, ins.load_value(), avoid[i]);
    end while (clash);
    ins.latency = LOOKUP_HOLD;
    return ins;
  endfunction

  function vdf_instr quick_load();
    logic [FMT_W-1:0] fmt = any_format();
    vdf_instr ins = load_operand(reg_t'(20 + $urandom_range(7)), fmt, stim.operand(fmt));
    ins.latency = 1 + $urandom_range(2);
    return ins;
  endfunction

  function vdf_instr lookup_filler(bit loads_only);
    if (!loads_only && vdf_stimulus::chance(30))
      return store(stable_reg(), vdf_stimulus::chance(50));
    return quick_load();
  endfunction

  // a copy, a negation or an add of zero, which keep distinct values apart
  function vdf_instr lookup_reader(reg_t r, logic [FMT_W-1:0] fmt, output int slot,
                                   input bit one_source = 1'b0);
    reg_t dst = reg_t'(16 + $urandom_range(3));
    int   kind = $urandom_range(one_source ? 1 : 3);
    slot = 0;
    case (kind)
      0: return op(OP_COPY, fmt, RM_TIES_EVEN, r, r, dst);
      1: return op(OP_NEG, fmt, RM_TIES_EVEN, r, r, dst);
      2: return op(OP_ADD, fmt, stim.rounding(0), r, LOOKUP_ZERO, dst);
      default: begin
        slot = 1;
        return op(OP_ADD, fmt, stim.rounding(0), LOOKUP_ZERO, r, dst);
      end
    endcase
  endfunction

  function vdf_instr blocker_op(reg_t r);
    return op(OP_ADD, FMT_D64_DPD, RM_TIES_EVEN, r, stable_reg(), reg_t'(28 + $urandom_range(3)));
  endfunction

  // reader format and load width, decimal128 DPD only on 128-bit loads
  function void lookup_shape(int count, output logic [FMT_W-1:0] fmt, output bit wide);
    fmt  = FMT_W'(count % 4);
    wide = fmt == FMT_D128_DPD || count / 4 % 2 == 1;
    lookup_formats[fmt]++;
    lookup_widths[wide]++;
  endfunction

  // the cycle in which the operation left the IQ, from its entry to vdf_add
  function longint issue_cycle(vdf_instr ins);
    longint entry = core.add_in_cycle[ins.tag];
    return ins.accepted && entry > ins.accept_cycle ? entry - PIPE_BASE : -1;
  endfunction

  function int relation(longint data_cycle, longint reference);
    if (data_cycle < reference) return LOOKUP_BEFORE;
    if (data_cycle == reference) return LOOKUP_IN;
    return LOOKUP_AFTER;
  endfunction

  function bit store_gone(vdf_instr ins);
    foreach (core.store_out[i]) if (core.store_out[i] == ins) return 1'b0;
    return ins.committed;
  endfunction

  // the next loads or stores take LSQ entry index, counting from reset
  task lookup_align(int index);
    int count;
    core.drain();
    count = ((index - int'(core.mem_accepts)) % LSQ_DEPTH + LSQ_DEPTH) % LSQ_DEPTH;
    for (int k = 0; k < count; k++) core.push(store(stable_reg(), vdf_stimulus::chance(50)));
    if (count > 0) core.drain();
  endtask

  // load L1 frees its entry, which a younger load L2 of the same register takes while an older
  // reader of the register waits in the IQ
  task lookup_realloc(int count, int position, int lane, int delay, int reader_wait, int data,
                      bit store_held);
    logic [FMT_W-1:0] fmt;
    bit wide;
    int slot;
    int fill_a = $urandom_range(4);
    int fill_b = $urandom_range(5);
    int fill_c = 14 - fill_a - fill_b;
    reg_t x = reg_t'(5 + $urandom_range(7));
    reg_t y = reg_t'(13 + $urandom_range(2));
    vdf_instr ahead;
    vdf_instr prior;
    vdf_instr first;
    vdf_instr blocker_load;
    vdf_instr blocker;
    vdf_instr reader;
    vdf_instr second;
    vdf_instr last_filler;
    data_t avoid[$];
    longint free_cycle;
    longint push_cycle;
    longint issue_guess;
    longint reader_issue;
    bit made;
    int bin;

    lookup_shape(count, fmt, wide);
    lookup_align(position - int'(store_held));
    core.st_block = store_held;
    if (store_held) begin
      ahead = store(stable_reg(), vdf_stimulus::chance(50));
      core.push(ahead);
    end
    prior = op(OP_COPY, FMT_D64_DPD, RM_TIES_EVEN, stable_reg(), stable_reg(), 5'd16);
    core.push(prior);
    first = lookup_load(x, fmt, wide, avoid);
    core.push(first);
    for (int k = 0; k < fill_a; k++) core.push(lookup_filler(store_held));
    blocker_load = lookup_load(y, FMT_D64_DPD, 1'b1, avoid);
    core.push(blocker_load);
    for (int k = 0; k < fill_b; k++) core.push(lookup_filler(store_held));
    blocker = blocker_op(y);
    core.push(blocker);
    reader = lookup_reader(x, fmt, slot);
    core.push(reader);
    for (int k = 0; k < fill_c; k++) begin
      last_filler = lookup_filler(store_held);
      core.push(last_filler);
    end

    // L1 commits beside the older copy in lane 1, or after it in lane 0
    if (lane == 1) begin
      `LSQ_STEP_UNTIL(prior.accepted && (!store_held || ahead.committed), 100,
                      "store ahead committed")
      core.commit_hold = 1'b1;
    end else begin
      `LSQ_STEP_UNTIL(prior.committed, 100, "older copy committed")
    end
    `LSQ_STEP_UNTIL(reader.accepted && (last_filler.accepted || !vif.mem_ready), 200,
                    "reader and fillers dispatched")
    first.data_due = core.cycle;
    if (lane == 1) begin
      `LSQ_STEP_UNTIL(first.reported, 100, "L1 reported")
      core.commit_hold = 1'b0;
    end
    `LSQ_STEP_UNTIL(first.committed, 100, "L1 committed")
    free_cycle = first.commit_cycle;
    if (store_held) begin
      core.run($urandom_range(2));
      core.st_block = 1'b0;
      `LSQ_STEP_UNTIL(store_gone(ahead), 100, "held store taken")
      free_cycle = core.cycle - 1;
    end

    // L2, and the reader released reader_wait cycles after L2's dispatch
    `LSQ_STEP_UNTIL(last_filler.accepted && core.cycle >= free_cycle + delay, 100,
                    "fillers dispatched")
    push_cycle = core.cycle;
    avoid.push_back(reader.operand[slot]);
    second = lookup_load(x, fmt, wide, avoid);
    core.push(second);
    blocker_load.data_due = push_cycle + reader_wait - 1;
    `LSQ_STEP_UNTIL(second.accepted, 50, "L2 dispatched")
    issue_guess = push_cycle + reader_wait;
    case (data)
      LOOKUP_BEFORE: second.data_due = issue_guess - 2 - $urandom_range(1);
      LOOKUP_IN: second.data_due = issue_guess;
      default: second.data_due = issue_guess + 1 + $urandom_range(3);
    endcase
    if (second.data_due < core.cycle) second.data_due = core.cycle;
    core.drain();
    core.st_block = 1'b0;

    lookup_realloc_cases++;
    reader_issue = issue_cycle(reader);
    made = second.accepted && first.committed && reader_issue > 0 && second.data_sent;
    made = made && second.mem_index == first.mem_index + LSQ_DEPTH;
    made = made && reader.accept_cycle < first.commit_cycle;
    made = made && second.accept_cycle > free_cycle;
    made = made && reader_issue > second.accept_cycle;
    if (!made) return;
    lookup_realloc_made++;
    bin = int'(second.accept_cycle - free_cycle) - 1;
    if (bin > 2) bin = 2;
    lookup_realloc_delay[bin]++;
    bin = int'(reader_issue - second.accept_cycle) - 1;
    if (bin > 2) bin = 2;
    lookup_realloc_wait[bin]++;
    bin = relation(second.data_cycle, reader_issue);
    lookup_realloc_data[bin]++;
    bin = prior.commit_cycle == first.commit_cycle ? 1 : 0;
    lookup_realloc_lane[bin]++;
    bin = int'(first.mem_index % LSQ_DEPTH);
    lookup_realloc_position[bin]++;
    if (store_held && free_cycle > first.commit_cycle) lookup_realloc_store_held++;
  endtask

  // a load and its reader in one cycle, in both lane orders
  task lookup_pair(int count, bit reader_first, int unblock, int data);
    logic [FMT_W-1:0] fmt;
    bit wide;
    int slot;
    reg_t x = reg_t'(5 + $urandom_range(7));
    reg_t y = reg_t'(13 + $urandom_range(2));
    vdf_instr blocker_load;
    vdf_instr blocker;
    vdf_instr load;
    vdf_instr reader;
    data_t avoid[$];
    longint pair_cycle;
    longint unblock_at;
    longint reference;
    bit made;
    int bin;

    lookup_shape(count, fmt, wide);
    lookup_align(count % LSQ_DEPTH - int'(unblock >= 2));
    if (unblock >= 2) begin
      blocker_load = lookup_load(y, FMT_D64_DPD, 1'b1, avoid);
      core.push(blocker_load);
      blocker = blocker_op(y);
      core.push(blocker);
      `LSQ_STEP_UNTIL(blocker.accepted, 20, "blocker dispatched")
    end
    avoid.push_back(core.spec.regs[x]);
    load   = lookup_load(x, fmt, wide, avoid);
    reader = lookup_reader(x, fmt, slot);
    if (reader_first) begin
      core.push(reader);
      core.push(load);
    end else begin
      core.push(load);
      core.push(reader);
    end
    `LSQ_STEP_UNTIL(load.accepted && reader.accepted, 20, "load and reader dispatched")
    pair_cycle = load.accept_cycle;
    unblock_at = pair_cycle + unblock;
    if (unblock >= 2) blocker_load.data_due = unblock_at - 1;
    case (data)
      LOOKUP_BEFORE: load.data_due = pair_cycle + 1 + $urandom_range(unblock - 3);
      LOOKUP_IN: load.data_due = unblock_at;
      default: load.data_due = unblock_at + 1 + $urandom_range(2);
    endcase
    core.drain();

    lookup_pair_cases++;
    made = reader.accept_cycle == pair_cycle && issue_cycle(reader) > 0 && load.data_sent;
    if (reader_first) made = made && load.tag == tag_t'(reader.tag + 1);
    else made = made && reader.tag == tag_t'(load.tag + 1);
    if (!made) return;
    lookup_pair_made++;
    if (reader_first) reference = issue_cycle(reader);
    else if (unblock >= 2) reference = issue_cycle(blocker) + 1;
    else reference = pair_cycle + 1;
    bin = relation(load.data_cycle, reference);
    lookup_pair_bins[reader_first][bin]++;
  endtask

  // loads and readers whose tags straddle 127 and 0, item split taking tag 0
  task lookup_wrap(int count, int split, int order);
    logic [FMT_W-1:0] fmt;
    bit wide;
    int slot;
    reg_t reg_a = reg_t'(5 + $urandom_range(2));
    reg_t reg_b = reg_t'(8 + $urandom_range(2));
    int load_reg[10] = '{-1, -1, -1, -1, -1, -1, -1, -1, -1, -1};
    reg_t source[10];
    vdf_instr items[10];
    int loads[$];
    data_t avoid[$];
    longint at;
    int burn;

    lookup_shape(count, fmt, wide);
    core.drain();
    load_reg[0] = reg_a;
    load_reg[2] = reg_b;
    load_reg[4] = reg_a;
    load_reg[6] = reg_b;
    load_reg[8] = reg_a;
    source[1]   = reg_a;
    source[3]   = reg_b;
    source[5]   = reg_a;
    source[7]   = reg_b;
    source[9]   = reg_a;
    avoid.push_back(core.spec.regs[reg_a]);
    avoid.push_back(core.spec.regs[reg_b]);
    burn = int'(tag_t'(tag_t'(-split) - core.next_tag));
    for (int k = 0; k < burn; k++) begin
      if (k % 2 == 0) core.push(op(OP_COPY, FMT_D64_DPD, RM_TIES_EVEN, stable_reg(), 5'd0, 5'd28));
      else core.push(store(stable_reg(), 1'b0));
    end
    for (int i = 0; i < 10; i++) begin
      if (load_reg[i] >= 0) begin
        items[i] = lookup_load(reg_t'(load_reg[i]), fmt, wide, avoid);
        avoid.push_back(items[i].load_value());
        loads.push_back(i);
      end else begin
        items[i] = lookup_reader(source[i], fmt, slot);
      end
      core.push(items[i]);
    end
    `LSQ_STEP_UNTIL(items[9].accepted, 200, "wrap group dispatched")
    if (items[split].tag != 0)
      core.fail($sformatf(
                "testbench: item %0d of the wrap group has tag %0d", split, items[split].tag));

    if (order == 1) loads.reverse();
    if (order == 2) loads.shuffle();
    at = core.cycle;
    foreach (loads[k]) begin
      items[loads[k]].data_due = at;
      at += 1 + $urandom_range(2);
    end
    core.drain();

    // older loads above the reader's tag, younger ones below it
    for (int r = 1; r < 10; r += 2) begin
      longint reader_issue = issue_cycle(items[r]);
      if (reader_issue < 0) continue;
      for (int i = 0; i < 10; i++) begin
        if (load_reg[i] != int'(source[r])) continue;
        if (i < r && items[i].tag > items[r].tag) lookup_wrap_older++;
        if (i > r && items[i].tag < items[r].tag && items[i].accept_cycle < reader_issue)
          lookup_wrap_younger++;
      end
    end
  endtask

  // The first replay after a flush that matches ins, which the core dispatches again under a new
  // tag. A replayed load keeps its image and is held like the original.
  function bit same_program(vdf_instr again, vdf_instr ins);
    return again.lane == ins.lane && again.mem_reg === ins.mem_reg && again.image === ins.image &&
        again.opcode === ins.opcode && again.dst === ins.dst && again.src === ins.src;
  endfunction

  function vdf_instr replay_of(vdf_instr ins);
    foreach (core.pending[i]) if (same_program(core.pending[i], ins)) return core.pending[i];
    foreach (core.upcoming[i]) if (same_program(core.upcoming[i], ins)) return core.upcoming[i];
    return null;
  endfunction

  // A flush removes a load, with or without its data, and its waiting reader, while an older reader
  // of the register waits. The replays take the freed entry, and the older reader waits beside them.
  task lookup_flush(int count, bit with_data, int offset, int reader_wait);
    logic [FMT_W-1:0] fmt;
    bit wide;
    int slot;
    reg_t x = reg_t'(5 + $urandom_range(7));
    reg_t y = reg_t'(13 + $urandom_range(2));
    vdf_instr blocker_load;
    vdf_instr blocker;
    vdf_instr survivor;
    vdf_instr load;
    vdf_instr reader;
    vdf_instr load_again;
    vdf_instr reader_again;
    data_t avoid[$];
    tag_t flush_tag;
    int flushes;
    longint flush_cycle;
    longint survivor_issue;

    lookup_shape(count, fmt, wide);
    lookup_align(count % LSQ_DEPTH - 1);
    blocker_load = lookup_load(y, FMT_D64_DPD, 1'b1, avoid);
    core.push(blocker_load);
    blocker = blocker_op(y);
    core.push(blocker);
    survivor = lookup_reader(x, fmt, slot);
    core.push(survivor);
    avoid.push_back(core.spec.regs[x]);
    load = lookup_load(x, fmt, wide, avoid);
    if (with_data) load.latency = 1 + $urandom_range(1);
    core.push(load);
    reader = lookup_reader(x, fmt, slot);
    core.push(reader);

    // the flush keeps the older reader and removes the load and its reader, at the reader's
    // dispatch or offset cycles after it
    if (offset == 0) begin
      `LSQ_STEP_UNTIL(reader_next(load, reader), 20, "reader next")
    end else begin
      `LSQ_STEP_UNTIL(reader.accepted && core.cycle >= reader.accept_cycle + offset, 40,
                      "reader dispatched")
    end
    flush_tag = load.tag - 1;
    flushes   = core.flushes;
    core.request_flush(flush_tag);
    flush_cycle = core.cycle;
    core.step();
    if (core.flushes != flushes + 1) begin
      core.fail($sformatf("testbench: flush at tag %0d not applied", flush_tag));
      return;
    end

    // the replays take the freed entries, and the older reader waits beside them
    load_again   = replay_of(load);
    reader_again = replay_of(reader);
    if (load_again == null || reader_again == null) begin
      core.fail("testbench: the flushed load or reader was not replayed");
      return;
    end
    `LSQ_STEP_UNTIL(load_again.accepted, 20, "replayed load dispatched")
    blocker_load.data_due = load_again.accept_cycle + reader_wait;
    if (!load_again.data_sent)
      load_again.data_due = load_again.accept_cycle + 1 + $urandom_range(reader_wait + 2);
    core.drain();

    survivor_issue = issue_cycle(survivor);
    if (survivor_issue > load_again.accept_cycle && load_again.mem_index == load.mem_index) begin
      if (load.data_sent && load.data_cycle < flush_cycle) lookup_flush_done++;
      else lookup_flush_waiting++;
      if (reader.accepted && reader.accept_cycle == flush_cycle) lookup_flush_dispatch++;
    end
    if (reader.accepted && !reader.committed && reader_again.committed) lookup_flush_beside++;
  endtask

  // the reader is offered in the next cycle, alone or beside its load, whose tag is known
  function bit reader_next(vdf_instr load, vdf_instr reader);
    bit load_tagged = load.accepted || (core.pending.size() > 0 && core.pending[0] == load);
    if (reader.accepted || !load_tagged) return 1'b0;
    foreach (core.pending[i]) if (core.pending[i] == reader) return 1'b1;
    return core.pending.size() < 2 && core.upcoming.size() > 0 && core.upcoming[0] == reader;
  endfunction

  // reset with the IQ full of readers waiting on loads, then a load and its reader at once
  task lookup_reset(int count, int length);
    logic [FMT_W-1:0] fmt;
    bit wide;
    int slot;
    reg_t x = reg_t'(5 + $urandom_range(3));
    vdf_instr readers[$];
    vdf_instr load;
    vdf_instr reader;
    data_t avoid[$];
    int waiting;

    lookup_shape(count, fmt, wide);
    lookup_align(count * 5 % LSQ_DEPTH);
    for (int k = 0; k < 3; k++) core.push(lookup_load(reg_t'(9 + k), fmt, wide, avoid));
    for (int k = 0; k < 12; k++) begin
      vdf_instr waiter = lookup_reader(reg_t'(9 + k % 3), fmt, slot);
      readers.push_back(waiter);
      core.push(waiter);
    end
    `LSQ_STEP_UNTIL(!vif.op_ready && readers[IQ_DEPTH-1].accepted, 100, "IQ full of readers")
    core.run($urandom_range(3));
    waiting = 0;
    foreach (readers[i]) if (readers[i].accepted) waiting++;
    if (!vif.op_ready && waiting == IQ_DEPTH) lookup_reset_full++;

    // the zero register is loaded again after the reset, so this reader has one source
    load = lookup_load(x, fmt, wide, avoid);
    load.latency = 1 + $urandom_range(3);
    reader = lookup_reader(x, fmt, slot, 1'b1);
    core.after_reset.push_back(load);
    core.after_reset.push_back(reader);
    core.request_reset(length);
    core.run(length + 1);
    if (load.accepted && reader.accepted && load.accept_cycle == core.reset_end_cycle &&
        reader.accept_cycle == core.reset_end_cycle)
      lookup_reset_pairs++;
    else
      core.fail($sformatf(
                "load and reader not taken in the first cycle after reset (%0d cycles)", length));
    core.drain();
    core.push(load_operand(LOOKUP_ZERO, FMT_D128_DPD, '0));
    core.drain();
  endtask

  task test_lsq_lookup();
    int count = 0;
    int delays[3] = '{1, 2, 4};
    int waits[4] = '{1, 2, 4, 9};
    calm();
    settle();
    core.push(load_operand(LOOKUP_ZERO, FMT_D128_DPD, '0));

    foreach (delays[d]) begin
      foreach (waits[w]) begin
        for (int data = 0; data < 3; data++) begin
          if (waits[w] < 3 && data == LOOKUP_BEFORE) continue;
          lookup_realloc(count, count % LSQ_DEPTH, count / 2 % 2, delays[d], waits[w], data,
                         count % 5 == 4);
          count++;
          if (core.hung) return;
        end
      end
    end
    for (int position = 0; position < LSQ_DEPTH; position++) begin
      for (int lane = 0; lane < 2; lane++) begin
        int reader_wait = waits[$urandom_range(3)];
        int data = $urandom_range(2);
        if (reader_wait < 3 && data == LOOKUP_BEFORE) data = LOOKUP_IN;
        lookup_realloc(count, position, lane, delays[$urandom_range(2)], reader_wait, data,
                       vdf_stimulus::chance(25));
        count++;
        if (core.hung) return;
      end
    end
    for (int order = 0; order < 2; order++) begin
      for (int unblock = 1; unblock <= 5; unblock++) begin
        for (int data = 0; data < 3; data++) begin
          for (int rep = 0; rep < 2; rep++) begin
            if (data == LOOKUP_BEFORE && unblock < 3) continue;
            lookup_pair(count, order != 0, unblock, data);
            count++;
            if (core.hung) return;
          end
        end
      end
    end
    for (int split = 1; split <= 9; split++) begin
      for (int order = 0; order < 3; order++) begin
        lookup_wrap(count, split, order);
        count++;
        if (core.hung) return;
      end
    end
    for (int offset = 0; offset <= 4; offset++) begin
      for (int with_data = 0; with_data < 2; with_data++) begin
        for (int rep = 0; rep < 4; rep++) begin
          lookup_flush(count, with_data != 0, offset, 1 + $urandom_range(4));
          count++;
          if (core.hung) return;
        end
      end
    end
    for (int length = 1; length <= 3; length++) begin
      for (int rep = 0; rep < 3; rep++) begin
        lookup_reset(count, length);
        count++;
        if (core.hung) return;
      end
    end

    $display(
        "measure: reallocation %0d of %0d cases, delay 1/2/3+ %0d %0d %0d, wait 1/2/3+ %0d %0d %0d",
        lookup_realloc_made, lookup_realloc_cases, lookup_realloc_delay[0],
        lookup_realloc_delay[1], lookup_realloc_delay[2], lookup_realloc_wait[0],
        lookup_realloc_wait[1], lookup_realloc_wait[2]);
    $display(
        "measure: reallocation, L2 data before/in/after the reader %0d %0d %0d, lanes %0d %0d, held store %0d",
        lookup_realloc_data[0], lookup_realloc_data[1], lookup_realloc_data[2],
        lookup_realloc_lane[0], lookup_realloc_lane[1], lookup_realloc_store_held);
    $display("measure: pairs %0d of %0d, load older %0d %0d %0d, reader older %0d %0d %0d",
             lookup_pair_made, lookup_pair_cases, lookup_pair_bins[0][0], lookup_pair_bins[0][1],
             lookup_pair_bins[0][2], lookup_pair_bins[1][0], lookup_pair_bins[1][1],
             lookup_pair_bins[1][2]);
    $display("measure: wrap, older loads above the reader's tag %0d, younger ones below it %0d",
             lookup_wrap_older, lookup_wrap_younger);
    $display(
        "measure: flushed loads beside an older reader, waiting %0d, with data %0d, in the reader's dispatch cycle %0d; replayed readers %0d",
        lookup_flush_waiting, lookup_flush_done, lookup_flush_dispatch, lookup_flush_beside);
    $display(
        "measure: resets with the IQ full %0d, first-cycle pairs %0d; formats %0d %0d %0d %0d, 64-bit %0d, 128-bit %0d",
        lookup_reset_full, lookup_reset_pairs, lookup_formats[0], lookup_formats[1],
        lookup_formats[2], lookup_formats[3], lookup_widths[0], lookup_widths[1]);

    for (int i = 0; i < 3; i++) begin
      if (lookup_realloc_delay[i] == 0) core.fail($sformatf("no reallocation in delay bin %0d", i));
      if (lookup_realloc_wait[i] == 0) core.fail($sformatf("no reader wait in bin %0d", i));
      if (lookup_realloc_data[i] == 0)
        core.fail($sformatf("no L2 data %s the reader's issue", LOOKUP_WHEN[i]));
      for (int order = 0; order < 2; order++)
      if (lookup_pair_bins[order][i] == 0)
        core.fail($sformatf(
                  "no pair, %s older, with data %s the reader's issue",
                  order != 0 ? "reader" : "load",
                  LOOKUP_WHEN[i]
                  ));
    end
    for (int i = 0; i < LSQ_DEPTH; i++)
      if (lookup_realloc_position[i] == 0) core.fail($sformatf("no reallocation of entry %0d", i));
    for (int i = 0; i < 2; i++)
      if (lookup_realloc_lane[i] == 0) core.fail($sformatf("no L1 commit in lane %0d", i));
    if (lookup_realloc_store_held == 0) core.fail("no free held behind a store");
    if (lookup_wrap_older == 0 || lookup_wrap_younger == 0)
      core.fail("the wrap groups missed a reader on one side of the wrap");
    if (lookup_flush_waiting == 0 || lookup_flush_done == 0 || lookup_flush_dispatch == 0 ||
        lookup_flush_beside == 0)
      core.fail("a flush situation was not reached");
    if (lookup_reset_full == 0 || lookup_reset_pairs == 0)
      core.fail("a reset situation was not reached");
    for (int i = 0; i < 4; i++)
      if (lookup_formats[i] == 0) core.fail($sformatf("no case in format %0d", i));
    if (lookup_widths[0] == 0 || lookup_widths[1] == 0) core.fail("a load width was not used");
    if (core.failed == 0) core.pass();
  endtask
