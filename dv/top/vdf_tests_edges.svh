  // load data the unit must drop, and the report cycle of illegal operations

  // dispatch to report of an illegal operation, the decimal64 figure of the add pipe
  localparam int EDGE_ILLEGAL_REPORT = 10;
  localparam logic [OPC_W-1:0] EDGE_UNDEFINED_OPS[6] = '{6'h07, 6'h13, 6'h1f, 6'h2b, 6'h32, 6'h3f};
  localparam int EDGE_ILLEGAL_KINDS = 7;
  localparam string EDGE_ILLEGAL_NAME[EDGE_ILLEGAL_KINDS] = '{
      "undefined opcode",
      "add",
      "FMA",
      "status write",
      "divide",
      "exp",
      "conversion to signed integer"
  };

  // loads, stores and add-pipe operations, none of which traps
  function vdf_instr edges_filler();
    return random_instr(30, 10, 0, 0, 0);
  endfunction

  // Each round flushes a load that waits for its data, and the core sends that data in the flush
  // cycle. The flush is placed at the load itself, or at an older add with one or two waiting loads
  // behind it. The traffic goes ahead of the add, so that no other load waits behind the flush tag.
  // The tag comes back with the replayed load, which must then take its own data.
  task edges_flush_data();
    for (int n = 0; n < 36; n++) begin
      logic [FMT_W-1:0] fmt = FMT_W'(n % 4);
      int variant = (n / 4) % 3;
      reg_t r = reg_t'(16 + $urandom_range(15));
      int offers = core.flush_drop_offers;
      int reuses = core.reused.size();
      vdf_instr older;
      vdf_instr target;
      calm();
      core.flush_data_percent = 100;
      core.dispatch_data_percent = 0;
      for (int k = 0; k < 10; k++) core.push(edges_filler());
      older = op(OP_ADD, fmt, stim.rounding(20), 5'd1, 5'd2, 5'd3);
      target = load_operand(r, fmt, stim.operand(fmt));
      target.latency = 14 + $urandom_range(8);
      core.push(older);
      if (variant == 2) core.push(op(OP_SUB, fmt, stim.rounding(20), 5'd3, 5'd1, 5'd4));
      core.push(target);
      core.push(op(OP_ADD, fmt, stim.rounding(20), r, 5'd2, 5'd5));
      core.push(store(r, fmt[1]));
      if (variant == 2) begin
        vdf_instr second = load_operand(reg_t'(8 + $urandom_range(7)), fmt, stim.operand(fmt));
        second.latency = 14 + $urandom_range(8);
        core.push(second);
      end
      if (variant == 0) core.set_trigger(target, 1 + $urandom_range(10), 1'b0);
      else core.set_trigger(older, 3 + $urandom_range(8), 1'b1);
      core.drain();
      if (core.hung) return;

      if (core.flush_drop_offers == offers + 1) core.pass();
      else
        core.fail($sformatf(
                  "flush round %0d: %0d load data offers in the flush cycle, expected 1",
                  n,
                  core.flush_drop_offers - offers
                  ));
      if (core.reused.size() != reuses + 1)
        core.fail($sformatf(
                  "flush round %0d: %0d tags given out again after the dropped data, expected 1",
                  n,
                  core.reused.size() - reuses
                  ));
      else begin
        vdf_instr again = core.reused[reuses];
        bit same = variant == 2 || (again.tag == target.tag && again.image == target.image);
        if (same && again.lane == LANE_LOAD && again.data_sent && again.reported && again.committed)
          core.pass();
        else
          core.fail($sformatf(
                    "flush round %0d: the load given the tag again did not complete (data %0d, report %0d, commit %0d): %0s",
                    n,
                    again.data_sent,
                    again.reported,
                    again.committed,
                    again.describe()
                    ));
      end
    end
  endtask

  // Every load gets data in its dispatch cycle, which the unit must drop. The load that each round
  // checks takes its real data 1 to 5 cycles later, and an add and a store read its register.
  task edges_dispatch_data();
    for (int n = 0; n < 40; n++) begin
      logic [FMT_W-1:0] fmt = FMT_W'(n % 4);
      reg_t r = reg_t'(16 + $urandom_range(15));
      vdf_instr target;
      calm();
      core.flush_data_percent = 0;
      core.dispatch_data_percent = 100;
      for (int k = 0; k < 4; k++) core.push(edges_filler());
      target = load_operand(r, fmt, stim.operand(fmt));
      target.latency = 1 + (n / 4) % 5;
      core.push(target);
      core.push(op(OP_ADD, fmt, stim.rounding(20), r, 5'd2, 5'd5));
      core.push(store(r, fmt[1] || vdf_stimulus::chance(50)));
      core.push(store(5'd5, fmt[1]));
      for (int k = 0; k < 4; k++) core.push(edges_filler());
      core.drain();
      if (core.hung) return;

      if (target.early_data_sent && target.early_data_cycle == target.accept_cycle) core.pass();
      else
        core.fail($sformatf(
                  "dispatch round %0d: no load data in the dispatch cycle %0d: %0s",
                  n,
                  target.accept_cycle,
                  target.describe()
                  ));
      if (target.data_sent && target.data_cycle > target.accept_cycle && target.reported &&
          target.report_cycle == target.data_cycle + 1 && target.committed)
        core.pass();
      else
        core.fail($sformatf(
                  "dispatch round %0d: dispatch %0d, data %0d at %0d, report %0d at %0d, commit %0d: %0s",
                  n,
                  target.accept_cycle,
                  target.data_sent,
                  target.data_cycle,
                  target.reported,
                  target.report_cycle,
                  target.committed,
                  target.describe()
                  ));
    end
  endtask

  function vdf_instr edges_illegal_op(int kind, logic [FMT_W-1:0] fmt);
    // an undefined format makes any operation illegal, so its rounding stays legal
    logic [RND_W-1:0] rnd = fmt > 3 ? stim.rounding(20) : RND_W'(5 + $urandom_range(1));
    logic [2:0] rmode = fmt > 3 ? 3'($urandom_range(4)) : 3'(5 + $urandom_range(2));
    logic [OPC_W-1:0] undefined = EDGE_UNDEFINED_OPS[$urandom_range(5)];
    int_t value = {$urandom, $urandom};
    case (kind)
      0: return op(undefined, fmt, RM_TIES_EVEN, any_reg(), any_reg(), any_reg(), value, any_reg());
      1: return op(OP_ADD, fmt, rnd, 5'd1, 5'd2, 5'd6);
      2: return op(OP_FMA, fmt, rnd, 5'd1, 5'd2, 5'd6, '0, 5'd3);
      3: return op(OP_SR_WRITE, fmt, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0, status_word(rmode, '0));
      4: return op(OP_DIV, fmt, rnd, 5'd1, 5'd2, 5'd6);
      5: return op(OP_EXP, fmt, rnd, 5'd1, 5'd1, 5'd6);
      default: return op(OP_CVT_TO_S64, fmt, rnd, 5'd1, 5'd1, 5'd6);
    endcase
  endfunction

  int illegal_fastest = 1000;
  int illegal_slowest = 0;

  // One illegal operation dispatched into empty queues. The younger traffic starts with a load that
  // is dispatched beside it.
  task edges_illegal_one(vdf_instr target, bit traffic, string what);
    int report_cycles;
    core.drain();
    core.push(target);
    if (traffic) begin
      logic [FMT_W-1:0] fmt = any_format();
      core.push(load_operand(reg_t'(8 + $urandom_range(7)), fmt, stim.operand(fmt)));
      for (int k = 0; k < 8; k++) core.push(edges_filler());
    end
    core.drain();
    if (core.hung) return;
    report_cycles = int'(target.report_cycle - target.accept_cycle);
    if (target.reported) begin
      illegal_fastest = report_cycles < illegal_fastest ? report_cycles : illegal_fastest;
      illegal_slowest = report_cycles > illegal_slowest ? report_cycles : illegal_slowest;
    end
    if (!target.illegal)
      core.fail($sformatf("testbench: the reference model does not take %0s as illegal", what));
    else if (!target.reported) core.fail($sformatf("%0s: no report", what));
    else if (report_cycles == EDGE_ILLEGAL_REPORT) core.pass();
    else
      core.fail($sformatf(
                "%0s: dispatch to report %0d cycles, the interface manual gives %0d: %0s",
                what,
                report_cycles,
                EDGE_ILLEGAL_REPORT,
                target.describe()
                ));
  endtask

  task edges_illegal_latency();
    calm();
    core.flush_data_percent = 100;
    core.dispatch_data_percent = 50;
    for (int round = 0; round < 3; round++) begin
      for (int f = 0; f < 8; f++) begin
        for (int kind = 0; kind < EDGE_ILLEGAL_KINDS; kind++) begin
          logic [FMT_W-1:0] fmt = FMT_W'(f);
          vdf_instr target = edges_illegal_op(kind, fmt);
          string what = $sformatf(
              "illegal %0s, %0s", EDGE_ILLEGAL_NAME[kind], vdf_instr::format_name(fmt)
          );
          edges_illegal_one(target, (round + kind) % 2 == 1, what);
          if (core.hung) return;
        end
      end
    end
    $display("measure: illegal operations, dispatch to report %0d to %0d cycles (table %0d)",
             illegal_fastest, illegal_slowest, EDGE_ILLEGAL_REPORT);
  endtask

  // both offers among random traffic with flushes, traps and store backpressure
  task edges_mixed();
    int flush_offers = core.flush_drop_offers;
    int dispatch_offers = core.dispatch_drop_offers;
    lively();
    core.flush_permille = 20;
    core.flush_data_percent = 60;
    core.dispatch_data_percent = 30;
    for (int n = 0; n < (size > 0 ? size : 2000); n++) begin
      core.push(random_instr());
      if (n % 200 == 199) core.run(40);
      if (core.hung) return;
    end
    core.drain();
    if (core.flush_drop_offers > flush_offers && core.dispatch_drop_offers > dispatch_offers)
      core.pass();
    else
      core.fail($sformatf(
                "mixed traffic: %0d offers in flush cycles and %0d in dispatch cycles",
                core.flush_drop_offers - flush_offers,
                core.dispatch_drop_offers - dispatch_offers
                ));
  endtask

  task test_edges();
    calm();
    settle();
    edges_flush_data();
    if (!core.hung) edges_dispatch_data();
    if (!core.hung) edges_illegal_latency();
    if (!core.hung) edges_mixed();
    core.flush_data_percent = 0;
    core.dispatch_data_percent = 0;
    $display(
        "measure: %0d load data offers in flush cycles, %0d in dispatch cycles, %0d tags given out again",
        core.flush_drop_offers, core.dispatch_drop_offers, core.reused.size());
  endtask
