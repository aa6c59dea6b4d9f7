  // worst-case placement of multiplies and adds around one elementary operation
  localparam string WORST_FUNCTION[5] = '{"exp |x| >= 1", "exp |x| < 1", "10^x", "ln", "log10"};
  localparam logic [OPC_W-1:0] WORST_OPCODE[5] = '{OP_EXP, OP_EXP, OP_EXP10, OP_LN, OP_LOG10};
  localparam string WORST_PATTERN[5] = '{
      "decimal64 FMA stream",
      "decimal128 multiply stream",
      "FMA and add mix",
      "placed multiplies then decimal64 FMAs",
      "placed multiplies then decimal128 multiplies"
  };
  localparam int WORST_STREAMS = 3;
  localparam int WORST_STREAM_OFFSETS = 16;
  localparam int WORST_PLACED_OFFSETS = 20;
  localparam int WORST_LEAD = 12;

  // o_req after i_valid when every pass is granted as it is requested
  localparam int WORST_REQUEST_D64[5] = '{38, 27, 38, 42, 42};
  localparam int WORST_REQUEST_D128[5] = '{57, 45, 57, 60, 60};

  // The placement assumes passes that wait four cycles for the array and a first request two
  // cycles after i_valid (three for exp, after its exponent estimate).
  localparam int WORST_PASS_WAIT = 4;

  // Issue cycles of the placed traffic relative to the cycle of o_req. Ten decimal64 FMAs book
  // the round entries and exits of the ten cycles from o_req on. Decimal128 multiplies reach three
  // cycles further, and the add at -6 books the pair of the request cycle itself.
  localparam int WORST_FMA_FILL[10] = '{-10, -9, -8, -7, -6, -5, -4, -3, -2, -1};
  localparam int WORST_MUL_FILL[7] = '{-11, -9, -7, -6, -5, -3, -1};

  typedef enum int {
    WORK_FMA64,
    WORK_MUL128,
    WORK_ADD64,
    WORK_ADD128
  } worst_work_e;

  worst_work_e worst_mix           [64];
  longint      worst_at            [ $];
  vdf_instr    worst_queued        [ $];

  // worst figures per function and width, and the case that gave each
  int          worst_unit          [ 5] [2];
  int          worst_unit_pattern  [ 5] [2];
  int          worst_unit_offset   [ 5] [2];
  int          worst_unit_request  [ 5] [2];
  int          worst_unit_wait     [ 5] [2];
  string       worst_unit_format   [ 5] [2];
  int          worst_report        [ 5] [2];
  int          worst_report_pattern[ 5] [2];
  int          worst_report_offset [ 5] [2];
  int          worst_report_queue  [ 5] [2];
  int          worst_pattern_unit  [ 5] [2] [5];
  int          worst_pattern_wait  [ 5] [2] [5];
  bit          worst_bracketed     [ 5] [2] [5];
  int          worst_over;
  int          worst_cases;

  function vdf_instr worst_work(worst_work_e kind, int n);
    logic [RND_W-1:0] rnd = RND_W'($urandom_range(4));
    case (kind)
      WORK_FMA64:
      return op(
          OP_FMA,
          FMT_D64_DPD,
          rnd,
          reg_t'(n % 4),
          reg_t'((n + 1) % 4),
          reg_t'(12 + n % 8),
          '0,
          reg_t'((n + 2) % 4)
      );
      WORK_MUL128:
      return op(
          OP_MUL, FMT_D128_DPD, rnd, reg_t'(4 + n % 4), reg_t'(4 + (n + 1) % 4), reg_t'(12 + n % 8)
      );
      WORK_ADD64:
      return op(OP_ADD, FMT_D64_DPD, rnd, reg_t'(n % 4), reg_t'((n + 3) % 4), reg_t'(12 + n % 8));
      default:
      return op(
          OP_ADD, FMT_D128_DPD, rnd, reg_t'(4 + n % 4), reg_t'(4 + (n + 3) % 4), reg_t'(12 + n % 8)
      );
    endcase
  endfunction

  function vdf_instr worst_stream(int pattern, int n);
    case (pattern)
      0: return worst_work(WORK_FMA64, n);
      1: return worst_work(WORK_MUL128, n);
      default: return worst_work(worst_mix[n%64], n);
    endcase
  endfunction

  // arguments on the paths with the most passes
  function data_t worst_argument(int func, logic [FMT_W-1:0] fmt);
    bit sign = 1'($urandom_range(1));
    int decade;
    case (func)
      0: return elem_lead(fmt, sign, 1 + $urandom_range(fmt[1] ? 8 : 6), fmt[1] ? 3 : 2);
      1: return elem_lead(fmt, sign, 1 + $urandom_range(8), -1);
      2: return elem_lead(fmt, sign, 1 + $urandom_range(8), $urandom_range(1));
      default: begin
        // m from 2 to 5 keeps the first factor away from one, and k is the decade
        decade = vdf_stimulus::urange(1, fmt[1] ? 6000 : 300);
        return elem_lead(fmt, 1'b0, 2 + $urandom_range(2), sign ? -decade : decade);
      end
    endcase
  endfunction

  // dispatch in the given cycle, kept in cycle order
  function void worst_schedule(longint at, vdf_instr ins);
    int k = worst_at.size();
    while (k > 0 && worst_at[k-1] > at) k--;
    worst_at.insert(k, at);
    worst_queued.insert(k, ins);
  endfunction

  function void worst_release();
    while (worst_at.size() > 0 && worst_at[0] <= core.cycle) begin
      void'(worst_at.pop_front());
      core.push(worst_queued.pop_front());
    end
  endfunction

  function void worst_record(int pattern, int func, bit wide, int offset, vdf_instr target,
                             int unit, int report, int queued, int request, int wait_cycles);
    if (unit > worst_unit[func][wide]) begin
      worst_unit[func][wide] = unit;
      worst_unit_pattern[func][wide] = pattern;
      worst_unit_offset[func][wide] = offset;
      worst_unit_request[func][wide] = request;
      worst_unit_wait[func][wide] = wait_cycles;
      worst_unit_format[func][wide] = vdf_instr::format_name(target.format);
    end
    if (report > worst_report[func][wide]) begin
      worst_report[func][wide] = report;
      worst_report_pattern[func][wide] = pattern;
      worst_report_offset[func][wide] = offset;
      worst_report_queue[func][wide] = queued;
    end
    if (unit > worst_pattern_unit[func][wide][pattern]) begin
      worst_pattern_unit[func][wide][pattern] = unit;
      worst_pattern_wait[func][wide][pattern] = wait_cycles;
    end
  endfunction

  // one elementary operation among the traffic of one pattern, then an empty unit
  task worst_case(int pattern, int func, bit wide, int offset, int index);
    logic [FMT_W-1:0] fmt = {1'b0, wide, 1'(offset % 2)};
    int limit = wide ? ELEM_LAT_D128 : ELEM_LAT_D64;
    int request = wide ? WORST_REQUEST_D128[func] : WORST_REQUEST_D64[func];
    int first_request = func == 0 ? 3 : 2;
    int shift = offset - WORST_PLACED_OFFSETS / 2;
    int ready;
    int spent = 0;
    int stream_n = 0;
    bit placed = 1'b0;
    reg_t source = reg_t'(20 + index % 4);
    vdf_instr target;
    vdf_instr last_fill;
    longint dispatch;
    int unit;
    int report;
    int queued;
    int request_seen;
    int wait_cycles;

    // o_req after dispatch: issue, unpack, the schedule and the longest pass wait
    ready = PIPE_BASE + 1 + request + (func == 1 ? 0 : WORST_PASS_WAIT);
    worst_at.delete();
    worst_queued.delete();
    elem_req_cycle = -1;

    core.push(load_operand(source, fmt, worst_argument(func, fmt)));
    target = op(WORST_OPCODE[func], fmt, RND_W'($urandom_range(4)), source, source,
                reg_t'(28 + index % 4));
    if (pattern < WORST_STREAMS) begin
      for (int n = 0; n < WORST_LEAD + offset; n++) core.push(worst_stream(pattern, stream_n++));
      core.push(target);
    end else begin
      // multiplies in the cycles just before the operation, at the rate the array allows
      longint start = core.cycle + 2;
      for (int n = 0; n < 7; n++) begin
        if (pattern == 3) worst_schedule(start + n, worst_work(WORK_FMA64, n));
        else if (n % 2 == 0) worst_schedule(start + n, worst_work(WORK_MUL128, n));
      end
      worst_schedule(start + 7, target);
    end

    while (!target.reported && !core.hung && spent < 3000) begin
      if (pattern < WORST_STREAMS) begin
        while (core.upcoming.size() < 4) core.push(worst_stream(pattern, stream_n++));
      end else begin
        // Decimal128 multiplies aimed at three cycles and one cycle before the first borrow
        // request take the array cycles its passes want. The rest lands before o_req.
        if (!placed && target.accepted) begin
          placed   = 1'b1;
          dispatch = target.accept_cycle;
          if (func != 1) begin
            worst_schedule(dispatch + first_request, worst_work(WORK_MUL128, 0));
            worst_schedule(dispatch + first_request + 2, worst_work(WORK_MUL128, 1));
          end
          if (pattern == 3) begin
            foreach (WORST_FMA_FILL[k]) begin
              last_fill = worst_work(WORK_FMA64, k);
              worst_schedule(dispatch + ready + WORST_FMA_FILL[k] - 1 + shift, last_fill);
            end
          end else begin
            foreach (WORST_MUL_FILL[k]) begin
              last_fill = worst_work(WORST_MUL_FILL[k] == -6 ? WORK_ADD64 : WORK_MUL128, k);
              worst_schedule(dispatch + ready + WORST_MUL_FILL[k] - 1 + shift, last_fill);
            end
          end
        end
        worst_release();
      end
      elem_step();
      spent++;
    end
    worst_at.delete();
    worst_queued.delete();
    if (!target.reported) begin
      core.fail($sformatf(
                "%0s among the %0s at offset %0d: no report after %0d cycles",
                target.describe(),
                WORST_PATTERN[pattern],
                offset,
                spent
                ));
      core.hung = 1'b1;
      return;
    end
    while (core.busy() && !core.hung && spent < 3000) begin
      elem_step();
      spent++;
    end
    if (!(elem_in_cycle[target.tag] > target.accept_cycle &&
          elem_out_cycle[target.tag] > elem_in_cycle[target.tag] &&
          elem_req_cycle >= elem_in_cycle[target.tag])) begin
      core.fail($sformatf("%0s: no pass through vdf_elem to measure", target.describe()));
      return;
    end

    unit = int'(elem_out_cycle[target.tag] - elem_in_cycle[target.tag]);
    report = int'(target.report_cycle - target.accept_cycle);
    request_seen = int'(elem_req_cycle - elem_in_cycle[target.tag]);
    wait_cycles = int'(elem_out_cycle[target.tag] - elem_req_cycle) - 1;
    worst_cases++;
    queued = int'(elem_in_cycle[target.tag] - target.accept_cycle) - PIPE_BASE - 1;
    worst_record(pattern, func, wide, offset, target, unit, report, queued, request_seen,
                 wait_cycles);

    // the sweep must have put the last placed operation right before the request
    if (last_fill != null && last_fill.accepted && elem_req_cycle - last_fill.accept_cycle >= 1 &&
        elem_req_cycle - last_fill.accept_cycle <= 3)
      worst_bracketed[func][wide][pattern] = 1'b1;

    core.trace($sformatf(
               "worst %0s %0s offset %0d: %0d cycles in vdf_elem, o_req after %0d, %0d waiting",
               WORST_FUNCTION[func],
               WORST_PATTERN[pattern],
               offset,
               unit,
               request_seen,
               wait_cycles
               ));
    if (unit <= limit) core.pass();
    else begin
      worst_over++;
      core.fail($sformatf(
                "%0s among the %0s at offset %0d: %0d cycles in vdf_elem (limit %0d), o_req after %0d (%0d with immediate grants), %0d cycles waiting for a round slot, dispatch to report %0d",
                target.describe(),
                WORST_PATTERN[pattern],
                offset,
                unit,
                limit,
                request_seen,
                request,
                wait_cycles,
                report
                ));
    end
  endtask

  task test_elem_worst();
    int pushed = 0;
    calm();
    core.elem_collect = 1'b1;
    settle();
    foreach (worst_unit[f, w]) begin
      worst_unit[f][w]   = -1;
      worst_report[f][w] = -1;
    end
    foreach (worst_pattern_unit[f, w, p]) begin
      worst_pattern_unit[f][w][p] = -1;
      worst_pattern_wait[f][w][p] = -1;
      worst_bracketed[f][w][p] = 1'b0;
    end
    foreach (worst_mix[n]) begin
      int pick = $urandom_range(99);
      worst_mix[n] = pick < 50 ? WORK_FMA64 : pick < 85 ? WORK_ADD64 : WORK_ADD128;
    end

    // stream sources: decimal64 in registers 0 to 3 and decimal128 in 4 to 7
    for (int r = 0; r < 8; r++) begin
      logic [FMT_W-1:0] fmt = r < 4 ? FMT_D64_DPD : FMT_D128_DPD;
      core.push(load_operand(reg_t'(r), fmt, stim.finite(fmt)));
    end
    elem_drain();

    for (int pattern = 0; pattern < 5; pattern++) begin
      int offsets = pattern < WORST_STREAMS ? WORST_STREAM_OFFSETS : WORST_PLACED_OFFSETS;
      for (int wide = 0; wide < 2; wide++) begin
        for (int func = 0; func < 5; func++) begin
          for (int offset = 0; offset < offsets; offset++) begin
            worst_case(pattern, func, wide[0], offset, pushed);
            pushed++;
            if (core.hung) break;
          end
          if (core.hung) break;
        end
        if (core.hung) break;
      end
      if (core.hung) break;
    end
    elem_expect_committed(pushed, "worst case");

    for (int wide = 0; wide < 2; wide++) begin
      for (int func = 0; func < 5; func++) begin
        string per_pattern = "";
        for (int p = 0; p < 5; p++)
        per_pattern = {
          per_pattern,
          $sformatf(
              "%0s %0d (%0d waiting)",
              p == 0 ? "" : ",",
              worst_pattern_unit[func][wide][p],
              worst_pattern_wait[func][wide][p]
          )
        };
        $display(
            "measure: %0s %0s, worst %0d cycles in vdf_elem (limit %0d) among the %0s at offset %0d (%0s, o_req after %0d, %0d waiting for a round slot), worst dispatch to report %0d among the %0s at offset %0d (%0d cycles more in the issue queue than with an empty queue)",
            WORST_FUNCTION[func], wide ? "decimal128" : "decimal64", worst_unit[func][wide],
            wide ? ELEM_LAT_D128 : ELEM_LAT_D64, WORST_PATTERN[worst_unit_pattern[func][wide]],
            worst_unit_offset[func][wide], worst_unit_format[func][wide],
            worst_unit_request[func][wide], worst_unit_wait[func][wide], worst_report[func][wide],
            WORST_PATTERN[worst_report_pattern[func][wide]], worst_report_offset[func][wide],
            worst_report_queue[func][wide]);
        $display("measure: %0s %0s, worst cycles in vdf_elem per pattern%0s", WORST_FUNCTION[func],
                 wide ? "decimal128" : "decimal64", per_pattern);
        for (int p = WORST_STREAMS; p < 5; p++) begin
          if (core.hung || worst_bracketed[func][wide][p]) continue;
          core.fail($sformatf(
                    "%0s %0s: the %0s never ended within three cycles of o_req over the sweep",
                    WORST_FUNCTION[func],
                    wide ? "decimal128" : "decimal64",
                    WORST_PATTERN[p]
                    ));
        end
      end
    end
    $display("measure: %0d cases, %0d over the limit", worst_cases, worst_over);
    core.elem_summary();
  endtask
