  task run_bin_traffic_test(output bit found);
    found = 1'b1;
    case (name)
      "bin_reset": test_bin_reset();
      "bin_forward": test_bin_forward();
      "bin_store": test_bin_store();
      "bin_flush": test_bin_flush();
      "bin_dynamic": test_bin_dynamic();
      "bin_sources": test_bin_sources();
      "bin_slots": test_bin_slots();
      "bin_traffic": test_bin_traffic();
      default: found = 1'b0;
    endcase
  endtask

  // an illegal operation takes the decimal64 figure of the add pipe
  localparam int TRAFFIC_ILLEGAL_REPORT = 10;

  // waits for a round slot, from the Latency section
  localparam int TRAFFIC_DIVIDE_WAIT_D64 = 21;
  localparam int TRAFFIC_DIVIDE_WAIT_D128 = 20;
  localparam int TRAFFIC_HOLD_WAIT = 4;

  localparam int TRAFFIC_RESET_LAST = 26;
  localparam int TRAFFIC_PRODUCERS = 11;
  localparam int TRAFFIC_PAIRS = 12;

  // operands whose conversion is inexact
  function int_t traffic_image();
    logic [51:0] fraction = 52'({$urandom, $urandom}) | 52'd1;
    return bin_scaled(coin_flip(), {1'b1, fraction}, vdf_stimulus::urange(-90, -53));
  endfunction

  function data_t traffic_decimal(logic [FMT_W-1:0] fmt);
    logic [127:0] coefficient = drawn_coefficient(DIGITS_D64);
    coefficient = coefficient - coefficient % 128'd10 + 128'd3;
    return bin_decimal(fmt, coin_flip(), coefficient, vdf_stimulus::urange(-40, -1));
  endfunction

  // values halfway between two results, so that the two ties directions differ
  function int_t traffic_tie_image();
    logic [127:0] whole = tens_power(DIGITS_D64 - 1) + 128'({$urandom, $urandom}) % 128'd3500000000000000;
    return bin_scaled(coin_flip(), 53'(whole * 128'd2 + 128'd1), -1);
  endfunction

  function data_t traffic_tie_decimal(logic [FMT_W-1:0] fmt);
    return bin_decimal(fmt, coin_flip(), 128'd9007199254740993 + 128'd2 * 128'($urandom_range(1000000)), 0);
  endfunction

  function vdf_instr traffic_from(int_t image, logic [FMT_W-1:0] fmt, logic [RND_W-1:0] rnd, reg_t dst);
    return op(OP_CVT_FROM_B64, fmt, rnd, any_reg(), any_reg(), dst, image, any_reg());
  endfunction

  function vdf_instr traffic_to(reg_t source, logic [FMT_W-1:0] fmt, logic [RND_W-1:0] rnd, reg_t dst);
    return op(OP_CVT_TO_B64, fmt, rnd, source, any_reg(), dst, {$urandom, $urandom}, any_reg());
  endfunction

  function vdf_instr traffic_status(logic [2:0] rmode, logic [FLAG_W-1:0] enables);
    return op(OP_SR_WRITE, FMT_D64_DPD, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0, status_word(rmode, enables));
  endfunction

  function flags_t traffic_enable(int flag);
    flags_t value = '0;
    value[flag] = 1'b1;
    return value;
  endfunction

  // outcome of a conversion under roundTiesToEven with traps disabled
  function void traffic_nearest(vdf_instr ins, output data_t result, output int_t int_result);
    bit [127:0] wide;
    bit [63:0] integer_result;
    bit [63:0] new_status;
    int unsigned flags;
    int unsigned trap;
    int unsigned cause;
    int unsigned writes_reg;
    int unsigned new_status_valid;
    vdf_model_exec(32'(ins.opcode), 32'(ins.format), 32'(RM_TIES_EVEN), ins.operand[0], ins.operand[1],
                   ins.operand[2], ins.int_operand, SR_RESET, wide, integer_result, flags, trap, cause,
                   writes_reg, new_status_valid, new_status);
    result = wide;
    int_result = integer_result;
  endfunction

  // latency of a conversion sent into empty queues
  function void traffic_latency(vdf_instr ins, int want, string what);
    int seen = int'(ins.report_cycle - ins.accept_cycle);
    if (!ins.reported) core.fail($sformatf("%0s: no report for %0s", what, ins.describe()));
    else if (seen == want) core.pass();
    else
      core.fail($sformatf("%0s: dispatch to report %0d cycles, the interface manual gives %0d: %0s", what,
                          seen, want, ins.describe()));
  endfunction

  // reset

  // the work in the first cycle after reset, and the conversion whose latency is then checked
  function void traffic_reset_first(int variant, logic [FMT_W-1:0] fmt, ref vdf_instr first[$],
                                  output vdf_instr timed);
    vdf_instr value = load_operand(5'd5, fmt, traffic_decimal(fmt));
    vdf_instr from = traffic_from(traffic_image(), fmt, RM_DYNAMIC, reg_t'(16 + $urandom_range(15)));
    vdf_instr to = traffic_to(5'd5, fmt, RM_DYNAMIC, any_reg());
    value.latency = 1 + $urandom_range(2);
    first.delete();
    timed = null;
    case (variant)
      0: begin
        first.push_back(from);
        first.push_back(value);
        first.push_back(to);
        first.push_back(op(OP_MUL, fmt, RM_DYNAMIC, 5'd5, 5'd5, 5'd6));
        first.push_back(store(from.dst, 1'b0));
        timed = from;
      end
      1: begin
        first.push_back(value);
        first.push_back(to);
        first.push_back(from);
        first.push_back(op(OP_FMA, fmt, RM_DYNAMIC, 5'd5, 5'd5, 5'd6, '0, 5'd5));
        first.push_back(store(from.dst, 1'b0));
      end
      default: begin
        first.push_back(from);
        first.push_back(traffic_from(traffic_image(), FMT_W'(!fmt[0]), RM_DYNAMIC, 5'd7));
        first.push_back(value);
        first.push_back(to);
        timed = from;
      end
    endcase
  endfunction

  // Commits, a flush and load data driven into the reset cycle, which the unit must ignore. They go
  // on the ports after the core has driven the cycle, because the core keeps them low in reset.
  int traffic_noise_cycles;

  task traffic_reset_noise(bit with_flush);
    vdf_instr waiting[$];
    @(posedge vif.clk);
    #3;
    if (!core.in_reset) return;
    for (int i = 0; i < NUM_CMT && i < core.inflight.size(); i++) begin
      vif.cmt_valid[i] = 1'b1;
      vif.cmt_tag[i] = core.inflight[i].tag;
    end
    if (with_flush && core.inflight.size() > 0) begin
      vif.flush_valid = 1'b1;
      vif.flush_tag = core.inflight[0].tag;
    end
    foreach (core.inflight[i])
      if (core.inflight[i].lane == LANE_LOAD && !core.inflight[i].data_sent) waiting.push_back(core.inflight[i]);
    if (waiting.size() > 0) begin
      vif.ld_valid = 1'b1;
      vif.ld_tag = waiting[0].tag;
      vif.ld_data = waiting[0].image;
    end
    if (vif.cmt_valid != '0) traffic_noise_cycles++;
    @(negedge vif.clk);
    if (vif.rf_wr_en == '0) core.pass();
    else core.fail($sformatf("register write r%0d in a reset cycle with commits on the port", vif.rf_wr_addr[0]));
  endtask

  task traffic_reset_round(int direction, int offset, int variant);
    logic [FMT_W-1:0] fmt = FMT_W'($urandom_range(1));
    vdf_instr target;
    vdf_instr timed;
    vdf_instr first[$];
    core.push(load_operand(5'd1, fmt, traffic_decimal(fmt)));
    core.push(load_operand(5'd2, fmt, traffic_decimal(fmt)));
    core.push(load_operand(5'd3, FMT_D64_DPD, stim.finite(FMT_D64_DPD)));
    core.push(load_operand(5'd4, FMT_D64_BID, elem_lead(FMT_D64_BID, coin_flip(), 2, 1)));
    core.push(traffic_status(3'(1 + $urandom_range(3)), offset % 2 == 1 ? traffic_enable(FLAG_INEXACT) : '0));
    core.drain();

    // conversions, multiplier passes and a status write in flight
    target = direction == 0 ? traffic_from(traffic_image(), fmt, RM_DYNAMIC, reg_t'(16 + $urandom_range(15))) :
        traffic_to(5'd1, fmt, RM_DYNAMIC, any_reg());
    core.push(target);
    core.push(op(OP_FMA, FMT_D64_DPD, RM_DYNAMIC, 5'd3, 5'd3, 5'd10, '0, 5'd3));
    core.push(direction == 0 ? traffic_to(5'd2, fmt, RM_DYNAMIC, any_reg()) :
              traffic_from(traffic_image(), fmt, RM_DYNAMIC, 5'd13));
    core.push(op(OP_EXP, FMT_D64_BID, RM_DYNAMIC, 5'd4, 5'd4, 5'd11));
    core.push(op(OP_MUL, FMT_D64_DPD, RM_DYNAMIC, 5'd3, 5'd10, 5'd12));
    core.push(traffic_from(traffic_image(), fmt, RM_DYNAMIC, 5'd14));
    core.push(traffic_to(5'd1, fmt, RM_DYNAMIC, any_reg()));
    core.push(store(5'd10, 1'b0));
    core.push(traffic_status(3'(1 + $urandom_range(3)), '1));
    while (!target.accepted && !core.hung) core.step();
    if (core.hung) return;
    core.run(offset - 1);

    traffic_reset_first(variant, fmt, first, timed);
    foreach (first[i]) core.after_reset.push_back(first[i]);
    core.request_reset(1);
    fork
      traffic_reset_noise(offset % 4 < 2);
    join_none
    core.step();
    if (!core.in_reset) core.fail("testbench: the reset cycle was not driven");
    core.step();

    if (first[0].accepted && first[0].accept_cycle == core.reset_end_cycle &&
        (variant == 2 || first[1].accepted && first[1].accept_cycle == core.reset_end_cycle))
      core.pass();
    else
      core.fail($sformatf("reset %0d cycles after the dispatch of %0s: %0s not taken in the first cycle after it",
                          offset, target.describe(), variant == 2 ? first[0].describe() :
                          $sformatf("%0s and %0s", first[0].describe(), first[1].describe())));
    core.drain();
    if (timed != null)
      traffic_latency(timed, BIN_FROM_REPORT, $sformatf("first cycle after a reset %0d cycles into a conversion",
                                                      offset));
  endtask

  task test_bin_reset();
    bin_start();
    calm();
    settle();
    for (int pass = 0; pass < 3; pass++)
      for (int direction = 0; direction < 2; direction++)
        for (int offset = 1; offset <= TRAFFIC_RESET_LAST; offset++) begin
          traffic_reset_round(direction, offset, (offset + pass) % 3);
          if (core.hung) return;
        end
    $display("measure: %0d reset cycles with commits, loads and flushes on the ports", traffic_noise_cycles);
    if (traffic_noise_cycles > 100) core.pass();
    else core.fail("too few reset cycles with commits on the ports");
    bin_unit_summary();
  endtask

  // results still in flight

  function string traffic_producer_name(int kind);
    case (kind)
      0: return "conversion from binary64";
      1: return "add";
      2: return "multiply";
      3: return "FMA";
      4: return "divide";
      5: return "conversion from decimal128";
      6: return "conversion from an integer";
      7: return "load";
      8: return "exp";
      9: return "decimal128 add";
      default: return "load followed by a conversion to binary64 with the same destination";
    endcase
  endfunction

  function vdf_instr traffic_producer(int kind, logic [FMT_W-1:0] fmt, logic [RND_W-1:0] rnd);
    logic [FMT_W-1:0] wide = fmt[0] ? FMT_D128_BID : FMT_D128_DPD;
    case (kind)
      0: return traffic_from(traffic_image(), fmt, rnd, 5'd8);
      1: return op(OP_ADD, fmt, rnd, 5'd1, 5'd2, 5'd8);
      2: return op(OP_MUL, fmt, rnd, 5'd1, 5'd2, 5'd8);
      3: return op(OP_FMA, fmt, rnd, 5'd1, 5'd2, 5'd8, '0, 5'd3);
      4: return op(OP_DIV, fmt, rnd, 5'd1, 5'd2, 5'd8);
      5: return op(fmt[0] ? OP_CVT_D64BID : OP_CVT_D64DPD, wide, rnd, 5'd4, 5'd4, 5'd8);
      6: return op(OP_CVT_FROM_S64, fmt, rnd, any_reg(), any_reg(), 5'd8, {$urandom, $urandom});
      8: return op(OP_EXP, fmt, rnd, 5'd7, 5'd7, 5'd8);
      9: return op(OP_ADD, wide, rnd, 5'd4, 5'd4, 5'd8);
      default: begin
        vdf_instr value = load_operand(5'd8, fmt, traffic_decimal(fmt));
        value.latency = vdf_stimulus::urange(1, 20);
        return value;
      end
    endcase
  endfunction

  task test_bin_forward();
    int early[TRAFFIC_PRODUCERS];
    int rounds = 0;
    bin_start();
    calm();
    core.load_latency_max = 3;
    settle();
    foreach (early[k]) early[k] = 0;
    for (int pass = 0; pass < 2; pass++)
      for (int held = 0; held < 2; held++)
        for (int spacers = 0; spacers < 5; spacers++)
          for (int kind = 0; kind < TRAFFIC_PRODUCERS; kind++) begin
            logic [FMT_W-1:0] fmt = FMT_W'($urandom_range(1));
            logic [FMT_W-1:0] wide = fmt[0] ? FMT_D128_BID : FMT_D128_DPD;
            logic [FMT_W-1:0] reader = coin_flip() ? fmt : FMT_W'($urandom_range(1));
            logic [RND_W-1:0] rnd = RND_W'($urandom_range(4));
            vdf_instr producer;
            vdf_instr consumer;
            longint entry;
            core.push(load_operand(5'd1, fmt, traffic_decimal(fmt)));
            core.push(load_operand(5'd2, fmt, traffic_decimal(fmt)));
            core.push(load_operand(5'd3, fmt, stim.finite(fmt)));
            core.push(load_operand(5'd4, wide, stim.finite(wide)));
            core.push(load_operand(5'd7, fmt, elem_lead(fmt, coin_flip(), 1 + $urandom_range(2), 0)));
            core.drain();

            producer = traffic_producer(kind, fmt, rnd);
            if (held == 1) producer.commit_delay = 25;
            core.push(producer);
            if (kind == TRAFFIC_PRODUCERS - 1) core.push(traffic_to(5'd1, fmt, rnd, 5'd8));
            for (int s = 0; s < spacers; s++) core.push(op(OP_COPY, FMT_D64_DPD, RM_TIES_EVEN, 5'd2, 5'd2, 5'd15));
            consumer = traffic_to(5'd8, reader, RND_W'($urandom_range(4)), coin_flip() ? 5'd8 : 5'd9);
            core.push(consumer);
            core.push(op(OP_ADD, fmt, rnd, 5'd8, 5'd2, 5'd9));
            core.push(traffic_to(5'd9, fmt, rnd, 5'd8));
            core.push(store(5'd8, 1'b0));
            core.push(op(OP_FMA, fmt, rnd, 5'd1, 5'd2, 5'd10, '0, 5'd8));
            core.push(traffic_to(5'd10, fmt, rnd, 5'd10));
            core.drain();
            if (core.hung) return;
            rounds++;

            entry = bin_entry_cycle[consumer.tag];
            if (!consumer.committed || entry < consumer.accept_cycle)
              core.fail($sformatf("no entry into vdf_bin seen for %0s", consumer.describe()));
            else if (entry <= producer.commit_cycle) early[kind]++;
          end

    for (int kind = 0; kind < TRAFFIC_PRODUCERS; kind++)
      $display("measure: %0s to a conversion to binary64, %0d of %0d conversions entered vdf_bin by the producer's commit",
               traffic_producer_name(kind), early[kind], rounds / TRAFFIC_PRODUCERS);
    if (early[0] > 0 && early[1] > 0 && early[7] > 0) core.pass();
    else core.fail("no conversion to binary64 read a conversion, add or load result before its commit");
    bin_unit_summary();
  endtask

  // stores and other commits beside a conversion

  function void traffic_pair(int kind, logic [FMT_W-1:0] fmt, logic [RND_W-1:0] rnd, reg_t r,
                           ref vdf_instr group[$]);
    group.delete();
    case (kind)
      0: begin
        group.push_back(traffic_from(traffic_image(), fmt, rnd, r));
        group.push_back(store(r, 1'b0));
      end
      1: begin
        group.push_back(store(r, 1'b0));
        group.push_back(traffic_from(traffic_image(), fmt, rnd, r));
      end
      2: begin
        group.push_back(traffic_to(5'd1, fmt, rnd, r));
        group.push_back(store(r, 1'b0));
      end
      3: begin
        group.push_back(store(r, 1'b1));
        group.push_back(traffic_to(r, fmt, rnd, r));
      end
      4: begin
        group.push_back(traffic_from(traffic_image(), fmt, rnd, r));
        group.push_back(traffic_to(r, fmt, rnd, r));
      end
      5: begin
        group.push_back(traffic_from(traffic_image(), fmt, rnd, r));
        group.push_back(traffic_from(traffic_image(), FMT_W'(!fmt[0]), rnd, r));
      end
      6: begin
        group.push_back(load_operand(r, fmt, traffic_decimal(fmt)));
        group.push_back(traffic_from(traffic_image(), fmt, rnd, r));
      end
      7: begin
        group.push_back(traffic_from(traffic_image(), fmt, rnd, r));
        group.push_back(load_operand(r, fmt, traffic_decimal(fmt)));
      end
      8: begin
        group.push_back(traffic_from(traffic_image(), fmt, rnd, r));
        group.push_back(store(r, 1'b0));
        group.push_back(traffic_from(traffic_image(), fmt, rnd, r));
        group.push_back(store(r, 1'b1));
      end
      9: begin
        group.push_back(store(r, 1'b0));
        group.push_back(traffic_from(traffic_image(), fmt, rnd, r));
      end
      10: begin
        group.push_back(store(r, 1'b0));
        group.push_back(traffic_to(5'd1, fmt, rnd, r));
      end
      default: begin
        group.push_back(traffic_from(stim.binary64_nan(coin_flip(), 1'b1, stim.binary64_payload(1'b1)), fmt, rnd, r));
        group.push_back(store(r, 1'b0));
      end
    endcase
  endfunction

  task test_bin_store();
    vdf_instr group[$];
    calm();
    core.load_latency_max = 3;
    settle();
    for (int round = 0; round < 24; round++) begin
      core.st_ready_percent = round % 2 == 0 ? 100 : 40;
      for (int kind = 0; kind < TRAFFIC_PAIRS; kind++) begin
        logic [FMT_W-1:0] fmt = FMT_W'($urandom_range(1));
        logic [RND_W-1:0] rnd = RND_W'($urandom_range(4));
        reg_t r = reg_t'(8 + $urandom_range(7));
        flags_t enables = kind == 9 ? traffic_enable(FLAG_INEXACT) : kind == 10 ? traffic_enable(FLAG_INVALID) : '0;
        data_t source = kind == 10 ? stim.longest_snan(fmt) : traffic_decimal(fmt);

        // kinds 9 and 10 trap in lane 1 beside the store in lane 0
        core.push(load_operand(r, fmt, traffic_decimal(fmt)));
        core.push(load_operand(5'd1, fmt, source));
        core.push(traffic_status(3'd0, enables));
        core.drain();
        traffic_pair(kind, fmt, rnd, r, group);
        commit_together(group);
        if (enables != '0) core.push(traffic_status(3'd0, '0));
        core.push(store(r, 1'b0));
        core.push(traffic_to(r, fmt, rnd, any_reg()));
        core.drain();
        if (core.hung) return;
      end
    end
    core.st_ready_percent = 100;
  endtask

  // flush at each cycle, with another operation taking the flushed tag

  // the replay of a flushed conversion turned into other work
  function void traffic_swap(vdf_instr again, int swap);
    bit from = again.opcode == OP_CVT_FROM_B64;
    case (swap)
      0: begin
        again.int_operand = traffic_image();
        again.src[0] = 5'd2;
      end
      1: begin
        again.opcode = from ? OP_CVT_TO_B64 : OP_CVT_FROM_B64;
        again.int_operand = traffic_image();
        again.src[0] = 5'd2;
      end
      2: begin
        again.opcode = OP_MUL;
        again.format = FMT_D64_DPD;
        again.src[0] = 5'd3;
        again.src[1] = 5'd4;
      end
      default: begin
        again.opcode = OP_ADD;
        again.src[0] = 5'd1;
        again.src[1] = 5'd2;
      end
    endcase
  endfunction

  task test_bin_flush();
    int replaced[2][2][4];
    bin_start();
    calm();
    core.load_latency_max = 2;
    settle();
    foreach (replaced[k, d, w]) replaced[k][d][w] = 0;
    for (int keep = 0; keep < 2; keep++)
      for (int direction = 0; direction < 2; direction++) begin
        int report = direction == 0 ? BIN_FROM_REPORT : BIN_TO_REPORT;
        for (int offset = 0; offset <= report + 2; offset++)
          for (int swap = 0; swap < 4; swap++) begin
            logic [FMT_W-1:0] fmt = FMT_W'($urandom_range(1));
            logic [RND_W-1:0] rnd = RND_W'($urandom_range(4));
            int flushes = core.flushes;
            int spent = 0;
            vdf_instr target;
            vdf_instr partner;
            vdf_instr subject;
            core.push(load_operand(5'd1, fmt, traffic_decimal(fmt)));
            core.push(load_operand(5'd2, fmt, traffic_decimal(fmt)));
            core.push(load_operand(5'd3, FMT_D64_DPD, stim.finite(FMT_D64_DPD)));
            core.drain();

            target = direction == 0 ? traffic_from(traffic_image(), fmt, rnd, reg_t'(16 + $urandom_range(15))) :
                traffic_to(5'd1, fmt, rnd, any_reg());
            partner = direction == 0 ? traffic_to(5'd1, fmt, rnd, any_reg()) :
                traffic_from(traffic_image(), fmt, rnd, reg_t'(16 + $urandom_range(15)));
            subject = keep == 0 ? target : partner;
            core.push(target);
            core.push(op(OP_FMA, FMT_D64_DPD, rnd, 5'd3, 5'd3, 5'd4, '0, 5'd3));
            core.push(partner);
            core.push(store(direction == 0 ? target.dst : partner.dst, 1'b0));
            core.set_trigger(target, offset, 1'(keep));
            while (!core.trigger_done && !core.hung && spent < 200) begin
              core.step();
              spent++;
            end

            // the replay takes the flushed tag, so it is turned into other work
            if (core.flushes > flushes)
              foreach (core.upcoming[i]) begin
                vdf_instr again = core.upcoming[i];
                if (again.on_op_lane() && again.opcode == subject.opcode && again.dst == subject.dst) begin
                  traffic_swap(again, swap);
                  replaced[keep][subject.opcode == OP_CVT_TO_B64][swap]++;
                  break;
                end
              end
            core.drain();
            if (core.hung) return;
          end
      end
    for (int keep = 0; keep < 2; keep++)
      for (int direction = 0; direction < 2; direction++)
        $display("measure: flushed conversions %0s binary64%0s whose tag went to a new conversion, a conversion the other way, a multiply, an add: %0d %0d %0d %0d",
                 direction == 0 ? "from" : "to", keep == 0 ? "" : " behind a kept one", replaced[keep][direction][0],
                 replaced[keep][direction][1], replaced[keep][direction][2], replaced[keep][direction][3]);
    if (replaced[0][0][0] > 15 && replaced[0][1][0] > 15 && replaced[1][0][2] > 15 && replaced[1][1][2] > 15) core.pass();
    else core.fail("too few flushed conversions had their tag taken by other work");
    bin_unit_summary();
  endtask

  // dynamic rounding changed between conversions

  task test_bin_dynamic();
    vdf_instr dynamic[$];
    int moved[5];
    int count = size > 0 ? size : 500;
    bin_start();
    lively();
    core.load_latency_max = 8;
    settle();
    for (int r = 1; r <= 8; r++) begin
      logic [FMT_W-1:0] fmt = FMT_W'(r > 4);
      core.push(load_operand(reg_t'(r), fmt, r % 4 < 2 ? traffic_decimal(fmt) : traffic_tie_decimal(fmt)));
    end
    core.drain();

    for (int n = 0; n < count; n++) begin
      logic [2:0] rmode = 3'($urandom_range(4));
      flags_t enables = '0;
      int group = 1 + $urandom_range(2);
      if (vdf_stimulus::chance(8)) enables = '1;
      else if (vdf_stimulus::chance(10)) enables = traffic_enable(FLAG_INEXACT);

      // an undefined direction makes the write illegal and leaves the field as it was
      if (vdf_stimulus::chance(5)) rmode = 3'(5 + $urandom_range(2));
      core.push(traffic_status(rmode, enables));
      for (int k = 0; k < group; k++) begin
        reg_t source = reg_t'(1 + $urandom_range(7));
        logic [FMT_W-1:0] fmt = FMT_W'(source > 4);
        vdf_instr ins = coin_flip() ? traffic_from(coin_flip() ? traffic_image() : traffic_tie_image(),
                                                 FMT_W'($urandom_range(1)), RM_DYNAMIC, reg_t'(16 + $urandom_range(15))) :
            traffic_to(source, fmt, RM_DYNAMIC, any_reg());
        core.push(ins);
        dynamic.push_back(ins);
        if (vdf_stimulus::chance(20))
          core.push(traffic_to(source, fmt, RND_W'($urandom_range(4)), any_reg()));
      end
      if (vdf_stimulus::chance(20)) core.push(op(OP_SR_READ, FMT_D64_DPD, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0));
      if (vdf_stimulus::chance(10)) begin
        reg_t r = reg_t'(1 + $urandom_range(7));
        core.push(load_operand(r, FMT_W'(r > 4), r % 4 < 2 ? traffic_decimal(FMT_W'(r > 4)) :
                               traffic_tie_decimal(FMT_W'(r > 4))));
      end
      bin_keep_short();
      if (core.hung) return;
    end
    core.push(traffic_status(3'd0, '0));
    core.drain();

    // the replays of flushed conversions are other objects, so only those that reported count
    foreach (moved[r]) moved[r] = 0;
    foreach (dynamic[i]) begin
      vdf_instr ins = dynamic[i];
      data_t result;
      int_t int_result;
      if (!ins.reported || ins.trap) continue;
      traffic_nearest(ins, result, int_result);
      if (ins.opcode == OP_CVT_TO_B64 ? int_result != ins.int_result : result != ins.result)
        moved[ins.status_in[SR_RMODE_LSB+:3]]++;
    end
    $display("measure: dynamic conversions whose result differs from roundTiesToEven, %0d %0d %0d %0d by direction",
             moved[1], moved[2], moved[3], moved[4]);
    if (moved[1] > 0 && moved[2] > 0 && moved[3] > 0 && moved[4] > 0) core.pass();
    else core.fail("dynamic rounding: a direction gave no result of its own");
    bin_unit_summary();
  endtask

  // unusual sources, NaN payloads at their limits and decimal128 formats

  // each conversion alone, so that its latency is the manual's figure
  task traffic_alone_to(logic [FMT_W-1:0] fmt, data_t image, logic [RND_W-1:0] rnd, string what);
    vdf_instr ins;
    core.push(load_operand(5'd1, fmt, image));
    core.drain();
    ins = traffic_to(5'd1, fmt, rnd, any_reg());
    core.push(ins);
    core.drain();
    traffic_latency(ins, BIN_TO_REPORT, what);
  endtask

  task traffic_alone_from(logic [FMT_W-1:0] fmt, int_t image, logic [RND_W-1:0] rnd, string what);
    vdf_instr ins = traffic_from(image, fmt, rnd, reg_t'(16 + $urandom_range(15)));
    core.push(ins);
    core.push(store(ins.dst, 1'b0));
    core.drain();
    traffic_latency(ins, BIN_FROM_REPORT, what);
  endtask

  // a decimal64 NaN or infinity with chosen bits after the marker
  function data_t traffic_special(logic [FMT_W-1:0] fmt, int kind, bit sign, logic [6:0] filler,
                                logic [49:0] trailing);
    data_t image = vdf_stimulus::encode_special(fmt, kind, sign, '0);
    image[56:50] = filler;
    image[49:0] = trailing;
    return image;
  endfunction

  function logic [49:0] traffic_declets(logic [127:0] value);
    logic [109:0] field = vdf_stimulus::dpd_trailing(coefficient_digits(value), 5);
    return field[49:0];
  endfunction

  task traffic_special_sources(flags_t enables);
    logic [49:0] payloads[$];
    logic [6:0] fillers[3] = '{7'h00, 7'h7f, 7'($urandom)};
    core.push(traffic_status(3'd0, enables));
    core.drain();
    for (int f = 0; f < 2; f++) begin
      logic [FMT_W-1:0] fmt = FMT_W'(f);
      payloads.delete();
      if (fmt[0]) begin
        payloads.push_back(50'd0);
        payloads.push_back(50'd1);
        payloads.push_back(50'd999999999999999);
        payloads.push_back(50'd1000000000000000);
        payloads.push_back({50{1'b1}});
      end else begin
        payloads.push_back(traffic_declets(128'd0));
        payloads.push_back(traffic_declets(128'd1));
        payloads.push_back(traffic_declets(128'd999999999999999));
        payloads.push_back({5{vdf_stimulus::noncanonical_declet()}});
        payloads.push_back({50{1'b1}});
      end
      for (int sign = 0; sign < 2; sign++) begin
        foreach (fillers[i]) begin
          traffic_alone_to(fmt, traffic_special(fmt, vdf_stimulus::SPECIAL_INF, 1'(sign), fillers[i],
                                            50'({$urandom, $urandom})), RND_W'($urandom_range(4)),
                         "infinity with filler bits");
          foreach (payloads[j])
            for (int kind = vdf_stimulus::SPECIAL_QNAN; kind <= vdf_stimulus::SPECIAL_SNAN; kind++) begin
              data_t image = traffic_special(fmt, kind, 1'(sign), fillers[i], payloads[j]);
              if (coin_flip()) image[127:64] = {$urandom, $urandom};
              traffic_alone_to(fmt, image, coin_flip() ? RM_DYNAMIC : RND_W'($urandom_range(4)),
                             "NaN at a payload limit");
            end
          if (core.hung) return;
        end

        // binary64 NaN payloads either side of 10^15 and at the field's ends
        for (int signaling = 0; signaling < 2; signaling++) begin
          logic [50:0] limits[7] = '{51'd0, 51'd1, 51'd999999999999999, 51'd1000000000000000,
                                     51'h3ffffffffffff, 51'h4000000000000, 51'h7ffffffffffff};
          foreach (limits[j]) begin
            if (signaling == 1 && limits[j] == '0) continue;
            traffic_alone_from(fmt, stim.binary64_nan(1'(sign), 1'(signaling), limits[j]),
                             coin_flip() ? RM_DYNAMIC : RND_W'($urandom_range(4)), "binary64 NaN at a payload limit");
          end
        end
      end
    end
  endtask

  task traffic_noncanonical_sources();
    // each non-canonical declet in each declet position
    for (int position = 0; position < 5; position++)
      for (int code = 0; code < 24; code++) begin
        logic [9:0] declet = {2'(1 + code / 8), 1'(code >> 2), 2'b11, 1'(code >> 1), 3'b111, 1'(code)};
        data_t image = traffic_decimal(FMT_D64_DPD);
        vdf_instr ins;
        if (coin_flip()) image = stim.finite(FMT_D64_DPD);
        image[10*position+:10] = declet;
        if (vdf_stimulus::chance(30)) image[127:64] = {$urandom, $urandom};
        core.push(load_operand(5'd1, FMT_D64_DPD, image));
        ins = traffic_to(5'd1, FMT_D64_DPD, stim.rounding(20), any_reg());
        core.push(ins);
        bin_keep_short();
      end

    // the large BID form either side of 10^16 and at its top
    for (int sign = 0; sign < 2; sign++)
      for (int e = 0; e < 5; e++) begin
        int exponents[5] = '{QMIN_D64, -320, 0, 290, QMAX_D64};
        logic [127:0] coefficients[7] = '{
            128'd1 << 53,
            tens_power(DIGITS_D64) - 128'd1,
            tens_power(DIGITS_D64),
            tens_power(DIGITS_D64) + 128'd1,
            tens_power(DIGITS_D64) + 128'({$urandom, $urandom}) % ((128'd1 << 54) - tens_power(DIGITS_D64)),
            (128'd1 << 54) - 128'd2,
            (128'd1 << 54) - 128'd1
        };
        foreach (coefficients[c]) begin
          logic [9:0] biased = 10'(exponents[e] - QMIN_D64);
          data_t image = '0;
          image[63] = 1'(sign);
          image[62:61] = 2'b11;
          image[60:51] = biased;
          image[50:0] = coefficients[c][50:0];
          if (vdf_stimulus::chance(30)) image[127:64] = {$urandom, $urandom};
          core.push(load_operand(5'd2, FMT_D64_BID, image));
          for (int r = 0; r < 5; r++) core.push(traffic_to(5'd2, FMT_D64_BID, RND_W'(r), any_reg()));
          bin_keep_short();
        end
      end
    core.drain();
  endtask

  // decimal128 and undefined formats, in every direction, with and without enabled traps
  task traffic_illegal_formats();
    for (int enabled = 0; enabled < 2; enabled++) begin
      core.push(traffic_status(3'($urandom_range(4)), enabled == 1 ? '1 : '0));
      core.drain();
      for (int f = 2; f < 8; f++)
        for (int r = 0; r < 6; r++) begin
          logic [RND_W-1:0] rnd = r < 5 ? RND_W'(r) : RM_DYNAMIC;
          vdf_instr ins;
          core.push(load_operand(5'd1, FMT_W'(f & 3), stim.operand(FMT_W'(f & 3))));
          core.drain();
          ins = r % 2 == 0 ? traffic_from(traffic_image(), FMT_W'(f), rnd, reg_t'(16 + $urandom_range(15))) :
              traffic_to(5'd1, FMT_W'(f), rnd, any_reg());
          core.push(ins);
          core.drain();
          traffic_latency(ins, TRAFFIC_ILLEGAL_REPORT, "illegal binary64 conversion");
          ins = r % 2 == 0 ? traffic_to(5'd1, FMT_W'(f), rnd, any_reg()) :
              traffic_from(traffic_image(), FMT_W'(f), rnd, reg_t'(16 + $urandom_range(15)));
          core.push(ins);
          core.drain();
          traffic_latency(ins, TRAFFIC_ILLEGAL_REPORT, "illegal binary64 conversion");
          if (core.hung) return;
        end
    end
    core.push(traffic_status(3'd0, '0));
    core.drain();
  endtask

  task test_bin_sources();
    bin_start();
    calm();
    core.load_latency_max = 2;
    settle();
    traffic_special_sources('0);
    traffic_special_sources('1);
    core.push(traffic_status(3'd0, '0));
    core.drain();
    traffic_noncanonical_sources();
    traffic_illegal_formats();
    bin_unit_summary();
  endtask

  // round slots taken by conversions while a divide result or an add waits

  function vdf_instr traffic_slot_op();
    int pick = $urandom_range(99);
    logic [RND_W-1:0] rnd = RND_W'($urandom_range(4));
    reg_t dst = reg_t'(16 + $urandom_range(15));
    if (pick < 25) return op(OP_FMA, FMT_D64_DPD, rnd, 5'd3, 5'd4, dst, '0, 5'd3);
    if (pick < 42) return traffic_from(traffic_image(), FMT_W'($urandom_range(1)), rnd, dst);
    if (pick < 59) return traffic_to(5'd6, FMT_D64_BID, rnd, dst);
    if (pick < 76) return op(OP_ADD, FMT_D64_DPD, rnd, 5'd3, 5'd4, dst);
    if (pick < 88) return op(OP_ADD, FMT_D128_DPD, rnd, 5'd7, 5'd8, dst);
    if (pick < 95) return op(OP_MUL, FMT_D128_DPD, rnd, 5'd7, 5'd8, dst);
    return op(OP_EXP, FMT_D64_DPD, rnd, 5'd5, 5'd5, dst);
  endfunction

  task traffic_slot_operands(logic [FMT_W-1:0] fmt);
    data_t a;
    data_t b;
    divider_operands(OP_DIV, fmt, $urandom_range(divider_shapes(OP_DIV) - 1), a, b);
    core.push(load_operand(5'd1, fmt, a));
    core.push(load_operand(5'd2, fmt, b));
    core.push(load_operand(5'd3, FMT_D64_DPD, stim.finite(FMT_D64_DPD)));
    core.push(load_operand(5'd4, FMT_D64_DPD, stim.finite(FMT_D64_DPD)));
    core.push(load_operand(5'd5, FMT_D64_DPD, elem_lead(FMT_D64_DPD, coin_flip(), 1 + $urandom_range(2), 0)));
    core.push(load_operand(5'd6, FMT_D64_BID, traffic_decimal(FMT_D64_BID)));
    core.push(load_operand(5'd7, FMT_D128_DPD, stim.finite(FMT_D128_DPD)));
    core.push(load_operand(5'd8, FMT_D128_DPD, stim.finite(FMT_D128_DPD)));
    core.drain();
  endtask

  task test_bin_slots();
    longint divide_base[2];
    longint add_base[2];
    longint convert_base[2];
    int divide_worst[2] = '{-1, -1};
    int hold_worst = -1;
    int measured = 0;
    fork
      watch_div();
    join_none
    bin_start();
    calm();
    core.load_latency_max = 1;
    settle();

    // cycles from the divide request and from the vdf_add exit to the report, alone
    for (int wide = 0; wide < 2; wide++) begin
      logic [FMT_W-1:0] fmt = wide == 1 ? FMT_D128_DPD : FMT_D64_DPD;
      vdf_instr divide;
      vdf_instr add;
      traffic_slot_operands(fmt);
      divide = op(OP_DIV, fmt, RM_TIES_EVEN, 5'd1, 5'd2, 5'd9);
      core.push(divide);
      core.drain();
      add = op(OP_ADD, fmt, RM_TIES_EVEN, wide == 1 ? 5'd7 : 5'd3, wide == 1 ? 5'd8 : 5'd4, 5'd10);
      core.push(add);
      core.drain();
      divide_base[wide] = div_exit_cycle[divide.tag] - div_rise_cycle[divide.tag];
      add_base[wide] = add.report_cycle - core.add_out_cycle[add.tag];
      $display("measure: %0s alone, divide result leaves vdf_div %0d cycles after its request, add reports %0d cycles after leaving vdf_add",
               format_words(fmt), divide_base[wide], add_base[wide]);
    end
    for (int direction = 0; direction < 2; direction++) begin
      vdf_instr lone = direction == 0 ? traffic_from(traffic_image(), FMT_D64_DPD, RM_TIES_EVEN, 5'd10) :
          traffic_to(5'd6, FMT_D64_BID, RM_TIES_EVEN, 5'd10);
      core.push(lone);
      core.drain();
      convert_base[direction] = lone.report_cycle - bin_exit_cycle[lone.tag];
    end

    for (int round = 0; round < 150; round++) begin
      logic [FMT_W-1:0] fmt = round % 3 == 2 ? FMT_D128_DPD : FMT_W'($urandom_range(1));
      int wide = fmt[1];
      int delay = round % 30;
      vdf_instr divide;
      vdf_instr stream[$];
      traffic_slot_operands(fmt);
      divide = op(OP_DIV, fmt, RND_W'($urandom_range(4)), 5'd1, 5'd2, 5'd9);
      core.push(divide);
      while (!divide.accepted && !core.hung) core.step();
      core.run(delay);

      // the completion buffer holds the divide and 15 younger operations
      for (int n = 0; n < 15; n++) begin
        stream.push_back(traffic_slot_op());
        core.push(stream[n]);
      end
      core.drain();
      if (core.hung) return;

      if (!divide.committed || div_rise_cycle[divide.tag] < divide.accept_cycle ||
          div_exit_cycle[divide.tag] <= div_rise_cycle[divide.tag])
        core.fail($sformatf("no request and exit seen for %0s", divide.describe()));
      else begin
        int waited = int'(div_exit_cycle[divide.tag] - div_rise_cycle[divide.tag] - divide_base[wide]);
        int limit = wide == 1 ? TRAFFIC_DIVIDE_WAIT_D128 : TRAFFIC_DIVIDE_WAIT_D64;
        if (waited > divide_worst[wide]) divide_worst[wide] = waited;
        if (waited <= limit) core.pass();
        else
          core.fail($sformatf("divide result waited %0d cycles for a round slot, the interface manual gives at most %0d: %0s",
                              waited, limit, divide.describe()));
      end
      foreach (stream[n]) begin
        vdf_instr ins = stream[n];
        int hold;
        if (ins.opcode inside {OP_CVT_FROM_B64, OP_CVT_TO_B64}) begin
          longint after = ins.report_cycle - bin_exit_cycle[ins.tag];
          if (ins.reported && after == convert_base[ins.opcode == OP_CVT_TO_B64]) core.pass();
          else
            core.fail($sformatf("conversion reported %0d cycles after leaving vdf_bin, %0d when alone: %0s", after,
                                convert_base[ins.opcode == OP_CVT_TO_B64], ins.describe()));
        end
        if (ins.opcode != OP_ADD) continue;
        if (!ins.reported || core.add_out_cycle[ins.tag] < ins.accept_cycle) begin
          core.fail($sformatf("no exit from vdf_add seen for %0s", ins.describe()));
          continue;
        end
        hold = int'(ins.report_cycle - core.add_out_cycle[ins.tag] - add_base[ins.format[1]]);
        measured++;
        if (hold > hold_worst) hold_worst = hold;
        if (hold <= TRAFFIC_HOLD_WAIT) core.pass();
        else
          core.fail($sformatf("add waited %0d cycles in the holding line, the interface manual gives at most %0d: %0s",
                              hold, TRAFFIC_HOLD_WAIT, ins.describe()));
      end
    end
    $display("measure: divide results behind conversion traffic waited at most %0d (decimal64) and %0d (decimal128) cycles for a round slot",
             divide_worst[0], divide_worst[1]);
    $display("measure: %0d adds behind conversion traffic waited at most %0d cycles in the holding line", measured,
             hold_worst);
    bin_unit_summary();
  endtask

  // conversions among other work, with frequent status writes, illegal conversions and resets

  function vdf_instr traffic_mix_instr();
    int pick = $urandom_range(99);
    reg_t target = reg_t'($urandom_range(NUM_REGS - 1));
    reg_t a = recent.size() > 0 && vdf_stimulus::chance(60) ? recent[$urandom_range(recent.size()-1)] :
        reg_t'($urandom_range(NUM_REGS - 1));
    logic [FMT_W-1:0] fmt = reg_format[a][1] ? FMT_W'($urandom_range(1)) : reg_format[a];
    logic [RND_W-1:0] rnd = stim.rounding(30);
    vdf_instr ins;
    if (pick < 14) begin
      logic [FMT_W-1:0] load_fmt = vdf_stimulus::chance(85) ? FMT_W'($urandom_range(1)) : any_format();
      data_t image = vdf_stimulus::chance(20) ? stim.noncanonical(load_fmt) :
          vdf_stimulus::chance(30) && !load_fmt[1] ? traffic_decimal(load_fmt) : stim.operand(load_fmt);
      ins = load_operand(target, load_fmt, image);
    end else if (pick < 24) return store(a, reg_format[a][1] || vdf_stimulus::chance(20));
    else if (pick < 50) begin
      int_t image = vdf_stimulus::chance(40) ? traffic_image() : vdf_stimulus::chance(20) ? traffic_tie_image() :
          stim.binary64();
      ins = traffic_from(image, vdf_stimulus::chance(4) ? FMT_W'(2 + $urandom_range(5)) : FMT_W'($urandom_range(1)),
                       rnd, target);
    end else if (pick < 76)
      ins = traffic_to(a, vdf_stimulus::chance(4) ? FMT_W'(2 + $urandom_range(5)) : fmt, rnd, target);
    else if (pick < 84) ins = op(vdf_stimulus::chance(50) ? OP_FMA : OP_MUL, fmt, rnd, a, target, target, '0, a);
    else if (pick < 90) ins = op(vdf_stimulus::chance(50) ? OP_ADD : OP_SUB, fmt, rnd, a, target, target);
    else if (pick < 93) ins = op(ELEM_OPS[$urandom_range(3)], fmt, rnd, a, a, target);
    else if (pick < 95) ins = op(OP_DIV, fmt, rnd, a, target, target);
    else if (pick < 97) ins = op(OP_SR_READ, FMT_D64_DPD, RM_TIES_EVEN, 5'd0, 5'd0, target);
    else ins = op(fmt[0] ? OP_CVT_D128BID : OP_CVT_D128DPD, fmt, rnd, a, a, target);
    if (ins.lane == LANE_LOAD || op_writes_dst(opcode_e'(ins.opcode))) begin
      recent.push_back(target);
      if (recent.size() > 6) void'(recent.pop_front());
    end
    return ins;
  endfunction

  task test_bin_traffic();
    int count = size > 0 ? size : 3000;
    int traps_before;
    int flushes_before;
    bin_start();
    lively();
    settle();
    traps_before = core.traps;
    flushes_before = core.flushes;
    core.flush_permille = 15;
    core.flush_data_percent = 30;
    core.dispatch_data_percent = 5;
    for (int n = 0; n < count; n++) begin
      if (n % 40 == 0) begin
        flags_t enables = '0;
        core.commit_delay_max = vdf_stimulus::chance(25) ? 30 : 4;
        core.load_latency_max = vdf_stimulus::chance(25) ? 30 : 10;
        core.st_ready_percent = vdf_stimulus::chance(25) ? 25 : 90;
        if (vdf_stimulus::chance(25)) enables = FLAG_W'($urandom);
        if (vdf_stimulus::chance(8)) enables = '1;
        core.push(traffic_status(3'($urandom_range(4)), enables));
      end
      core.push(traffic_mix_instr());
      if (n % 1000 == 999) core.request_reset(1 + $urandom_range(1));
      bin_keep_short(120);
      if (core.hung) return;
    end
    core.drain();
    $display("measure: %0d traps and %0d flushes in the stream", core.traps - traps_before,
             core.flushes - flushes_before);
    if (core.traps - traps_before > 20 && core.flushes - flushes_before > 20) core.pass();
    else core.fail($sformatf("only %0d traps and %0d flushes", core.traps - traps_before,
                             core.flushes - flushes_before));
    bin_unit_summary();
  endtask
