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

  localparam int_t CVT_INT_EDGES[18] = '{
      64'd0,
      64'd1,
      64'hffff_ffff_ffff_ffff,
      64'hffff_ffff_ffff_fffe,
      64'h8000_0000_0000_0000,
      64'h8000_0000_0000_0001,
      64'h7fff_ffff_ffff_ffff,
      64'h7fff_ffff_ffff_fffe,
      64'd9999999999999999,
      64'd10000000000000000,
      64'd10000000000000001,
      64'd10000000000000005,
      64'd10000000000000015,
      64'd99999999999999995,
      64'd99999999999999994,
      64'd10000000000000000000,
      64'd18446744073709551610,
      -64'sd10000000000000005
  };

  localparam int CVT_UNIT_CYCLES = 3;

  localparam int CVT_FLAW_NONE = 0;
  localparam int CVT_FLAW_LOW_DIGIT = 1;
  localparam int CVT_FLAW_HIGH_DIGIT = 2;
  localparam int CVT_FLAW_SIGN = 3;
  localparam int CVT_FLAW_HIGH_BITS = 4;
  localparam int CVT_FLAW_JUNK = 5;

  // conversion observation points and the ports seen by the checks of these tests
  longint               cvt_entry_cycle [128];
  longint               cvt_exit_cycle  [128];
  int                   cvt_entries;
  data_t                cvt_store_data  [128];
  longint               cvt_store_cycle [128];
  int_t                 cvt_report_int  [128];
  logic   [CAUSE_W-1:0] cvt_report_cause[128];
  longint               cvt_report_cycle[128];
  longint               cvt_trap_cycle  [128];
  logic   [CAUSE_W-1:0] cvt_trap_cause  [128];
  longint               cvt_flush_cycle [128];

  task run_cvt_test(output bit found);
    found = 1'b1;
    case (name)
      "cvt_random": test_cvt_random();
      "cvt_data_exc": test_cvt_data_exc();
      "cvt_latency": test_cvt_latency();
      default: found = 1'b0;
    endcase
  endtask

  function void sample_cvt(longint at);
    if (!vif.rst_n) return;
    if (vif.cvt_in_valid) begin
      cvt_entry_cycle[vif.cvt_in_tag] = at;
      cvt_entries++;
    end
    if (vif.cvt_out_valid) cvt_exit_cycle[vif.cvt_out_tag] = at;
    if (vif.st_valid && vif.st_ready) begin
      cvt_store_data[vif.st_tag]  = vif.st_data;
      cvt_store_cycle[vif.st_tag] = at;
    end
    if (vif.opc_valid) begin
      cvt_report_int[vif.opc_tag]   = vif.opc_int;
      cvt_report_cause[vif.opc_tag] = vif.opc_trap ? vif.opc_cause : CAUSE_NONE;
      cvt_report_cycle[vif.opc_tag] = at;
    end
    if (vif.trap_valid) begin
      cvt_trap_cycle[vif.trap_tag] = at;
      cvt_trap_cause[vif.trap_tag] = vif.trap_cause;
    end
    if (vif.flush_valid) cvt_flush_cycle[vif.flush_tag] = at;
  endfunction

  task watch_cvt();
    forever begin
      @(negedge vif.clk);
      #1;
      sample_cvt(core.cycle - 1);
    end
  endtask

  function logic [FMT_W-1:0] cvt_result_format(logic [OPC_W-1:0] opcode, logic [FMT_W-1:0] fmt);
    if (opcode >= OP_CVT_D64DPD && opcode <= OP_CVT_D128BID) return FMT_W'(opcode[1:0]);
    return fmt;
  endfunction

  // store width that keeps every bit of a result
  function bit cvt_wide_result(logic [OPC_W-1:0] opcode, logic [FMT_W-1:0] fmt);
    if (opcode inside {OP_CVT_TO_PACKED_LO, OP_CVT_TO_PACKED_HI}) return 1'b1;
    return cvt_result_format(opcode, fmt) >= FMT_D128_DPD;
  endfunction

  // packed records

  function void cvt_packed(int digits, logic [3:0] sign, output data_t low, output data_t high);
    coef_t bcd = vdf_stimulus::random_digits(digits);
    low  = {bcd[123:0], sign};
    high = {116'd0, bcd[135:124]};
  endfunction

  function logic [3:0] cvt_plus_or_minus();
    return 4'(10 + $urandom_range(5));
  endfunction

  function void cvt_flawed(int flaw, int digits, output data_t low, output data_t high);
    cvt_packed(digits, cvt_plus_or_minus(), low, high);
    case (flaw)
      CVT_FLAW_LOW_DIGIT: begin
        int position = $urandom_range(30);
        low[4*(position+1)+:4] = 4'(10 + $urandom_range(5));
      end
      CVT_FLAW_HIGH_DIGIT: high[4*$urandom_range(2)+:4] = 4'(10 + $urandom_range(5));
      CVT_FLAW_SIGN: low[3:0] = 4'($urandom_range(9));
      CVT_FLAW_HIGH_BITS: begin
        if (coin_flip()) high[12+$urandom_range(115)] = 1'b1;
        else high[127:12] = 116'({$urandom, $urandom, $urandom, $urandom}) | 116'd1;
      end
      CVT_FLAW_JUNK: begin
        low  = stim.junk();
        high = stim.junk();
      end
      default: ;
    endcase
  endfunction

  function void cvt_any_packed(int max_digits, output data_t low, output data_t high);
    int pick = $urandom_range(99);
    int digits = vdf_stimulus::chance(20) ? max_digits : vdf_stimulus::urange(0, max_digits);
    if (pick < 55) cvt_flawed(CVT_FLAW_NONE, digits, low, high);
    else if (pick < 65) cvt_flawed(CVT_FLAW_LOW_DIGIT, digits, low, high);
    else if (pick < 72) cvt_flawed(CVT_FLAW_HIGH_DIGIT, digits, low, high);
    else if (pick < 82) cvt_flawed(CVT_FLAW_SIGN, digits, low, high);
    else if (pick < 90) cvt_flawed(CVT_FLAW_HIGH_BITS, digits, low, high);
    else cvt_flawed(CVT_FLAW_JUNK, digits, low, high);
  endfunction

  // integer sources

  function int_t cvt_integer();
    case ($urandom_range(
        6
    ))
      0, 1: return CVT_INT_EDGES[$urandom_range(17)];
      2: return {$urandom, $urandom};
      3: return int_t'(drawn_coefficient(vdf_stimulus::urange(17, 19)));

      // ties and near ties once rounded to 16 digits
      4:
      return int_t'(drawn_coefficient(
          vdf_stimulus::urange(16, 18)
      ) * 128'd10 + 128'($urandom_range(
          4, 6
      )));
      5: return -int_t'(vdf_stimulus::urange(1, 1000000));
      default:
      return int_t'(tens_power(vdf_stimulus::urange(15, 19))) + int_t'(vdf_stimulus::urange(-9, 9));
    endcase
  endfunction

  // decimals at and across the integer limits: the value itself, a half either side and a little
  // more or less, and for decimal64 the two 16-digit neighbours
  function data_t cvt_integer_edge(logic [FMT_W-1:0] fmt);
    logic [127:0] limits[4] = '{
        (128'd1 << 63) - 128'd1,
        128'd1 << 63,
        (128'd1 << 64) - 128'd1,
        128'd1 << 64
    };
    logic [127:0] limit = limits[$urandom_range(3)];
    bit sign = coin_flip();
    int p = vdf_stimulus::precision(fmt);
    case ($urandom_range(
        6
    ))
      0: begin
        if (p > 20) return finite_image(fmt, sign, limit, 0);
        begin
          int drop = 0;
          logic [127:0] value = limit;
          while (value >= tens_power(
              p
          )) begin
            value = value / 128'd10;
            drop++;
          end
          return finite_image(fmt, sign, value + 128'($urandom_range(1)), drop);
        end
      end
      1: begin
        logic [127:0] tenths = limit * 128'd10 + 128'(4 + $urandom_range(2));
        if (coin_flip()) tenths = limit * 128'd10 - 128'(4 + $urandom_range(2));
        if (p > 21) return finite_image(fmt, sign, tenths, -1);
        return finite_image(fmt, sign, tenths / tens_power(5), 4);
      end
      2: return finite_image(fmt, sign, 128'($urandom_range(0, 30)), -1);
      3: return finite_image(fmt, sign, 128'($urandom_range(1, 99)), -vdf_stimulus::urange(1, 3));
      4: return finite_image(fmt, sign, 128'd1, vdf_stimulus::urange(18, 21));
      5:
      return finite_image(
          fmt, sign, coin_flip() ? 128'd1 : nines_run(p), coin_flip() ? format_min_exponent(fmt) : 0
      );
      default:
      return finite_image(
          fmt,
          sign,
          drawn_coefficient(
              vdf_stimulus::urange(1, p)
          ),
          vdf_stimulus::urange(
              -p - 3, 20 - p)
      );
    endcase
  endfunction

  // decimal sources, with extra cases for narrowing decimal128 to decimal64
  function data_t cvt_source(logic [OPC_W-1:0] opcode, logic [FMT_W-1:0] fmt);
    int pick = $urandom_range(99);
    bit narrowing = fmt[1] && opcode inside {OP_CVT_D64DPD, OP_CVT_D64BID};
    if (narrowing && pick < 40) begin
      case ($urandom_range(
          4
      ))
        0:
        return finite_image(
            fmt,
            coin_flip(),
            drawn_coefficient(
                vdf_stimulus::urange(17, DIGITS)
            ),
            vdf_stimulus::urange(
                QMIN_D64 - 20, QMAX_D64)
        );
        1:
        return finite_image(
            fmt,
            coin_flip(),
            drawn_coefficient(
                vdf_stimulus::urange(1, DIGITS)
            ),
            vdf_stimulus::urange(
                QMAX_D64 - 20, 6000)
        );
        2:
        return finite_image(
            fmt,
            coin_flip(),
            drawn_coefficient(
                vdf_stimulus::urange(1, DIGITS)
            ),
            vdf_stimulus::urange(
                -450, QMIN_D64 + 10)
        );
        3:
        return finite_image(
            fmt,
            coin_flip(),
            drawn_coefficient(
                vdf_stimulus::urange(1, 17)
            ) * tens_power(
                17
            ) + 128'd5 * tens_power(
                16
            ),
            vdf_stimulus::urange(
                -40, 40)
        );
        default: return stim.nan(fmt, coin_flip());
      endcase
    end
    if (pick < 45) return stim.operand(fmt);
    if (pick < 60) return stim.junk();
    if (pick < 75) return stim.noncanonical(fmt);
    if (pick < 85) return stim.extreme(fmt);
    return stim.finite(fmt);
  endfunction

  function void cvt_push(logic [OPC_W-1:0] opcode, logic [FMT_W-1:0] fmt, logic [RND_W-1:0] rnd);
    reg_t ra = any_reg();
    reg_t rb = reg_t'(int'(ra) + 1 + int'($urandom_range(NUM_REGS - 2)));
    reg_t rd = vdf_stimulus::chance(25) ? ra : any_reg();
    int_t value = {$urandom, $urandom};
    case (opcode)
      OP_CVT_FROM_S64, OP_CVT_FROM_U64: value = cvt_integer();
      OP_CVT_FROM_PACKED: begin
        data_t low;
        data_t high;
        cvt_any_packed(vdf_stimulus::chance(30) ? DIGITS : vdf_stimulus::precision(fmt), low, high);
        if (vdf_stimulus::chance(5)) low = stim.junk();
        core.push(load(ra, low, 1'b1));
        core.push(load(rb, high, 1'b1));
      end
      OP_CVT_TO_S64, OP_CVT_TO_U64:
      core.push(load_operand(
                ra, fmt, vdf_stimulus::chance(60) ? cvt_integer_edge(fmt) : cvt_source(opcode, fmt)
                ));
      default: begin
        // an earlier result in the register is used as it is
        if (!(recent.size() > 0 && vdf_stimulus::chance(15)))
          core.push(load_operand(ra, fmt, cvt_source(opcode, fmt)));
        else ra = recent[$urandom_range(recent.size()-1)];
      end
    endcase
    core.push(op(opcode, fmt, rnd, ra, rb, rd, value));
    if (op_writes_dst(opcode_e'(opcode))) begin
      reg_format[rd] = cvt_result_format(opcode, fmt);
      recent.push_back(rd);
      if (recent.size() > 4) void'(recent.pop_front());
      if (vdf_stimulus::chance(50)) core.push(store(rd, cvt_wide_result(opcode, fmt)));
    end
  endfunction

  // round trips, checked against the source directly as well as by the scoreboard

  typedef struct {
    string    what;
    vdf_instr last;
    vdf_instr stored;
    data_t    want_data;
    int_t     want_int;
    bit       by_int;
  } cvt_trip_t;

  cvt_trip_t cvt_trips[$];

  function data_t cvt_canonical(logic [FMT_W-1:0] fmt, bit fits_d64);
    int pick = $urandom_range(99);
    if (pick < 8)
      return vdf_stimulus::encode_special(fmt, vdf_stimulus::SPECIAL_INF, coin_flip(), '0);
    if (pick < 16) begin
      int p = fits_d64 ? DIGITS_D64 : vdf_stimulus::precision(fmt);
      return vdf_stimulus::encode_special(
          fmt,
          coin_flip() ? vdf_stimulus::SPECIAL_QNAN : vdf_stimulus::SPECIAL_SNAN,
          coin_flip(),
          vdf_stimulus::random_digits(
              vdf_stimulus::urange(0, p - 1))
      );
    end
    if (fits_d64) begin
      int low = pick < 30 ? QMIN_D64 : pick < 40 ? QMAX_D64 - 20 : -30;
      int high = pick < 30 ? QMIN_D64 + 20 : pick < 40 ? QMAX_D64 : 30;
      return finite_image(
          fmt,
          coin_flip(),
          drawn_coefficient(
              vdf_stimulus::urange(0, DIGITS_D64)
          ),
          vdf_stimulus::urange(
              low, high)
      );
    end
    if (pick < 24) return stim.zero(fmt);
    if (pick < 40) return stim.extreme(fmt);
    return stim.finite(fmt);
  endfunction

  function void cvt_trip_store(string what, vdf_instr last, reg_t r, bit wide, data_t want);
    cvt_trip_t trip;
    trip.what = what;
    trip.last = last;
    trip.stored = store(r, wide);
    trip.want_data = wide ? want : {64'd0, want[63:0]};
    trip.by_int = 1'b0;
    core.push(trip.stored);
    cvt_trips.push_back(trip);
  endfunction

  // a signaling NaN comes back quiet
  function data_t cvt_quieted(logic [FMT_W-1:0] fmt, data_t image);
    if (fmt[1] && image[126:122] == 5'b11111) image[121] = 1'b0;
    if (!fmt[1] && image[62:58] == 5'b11111) image[57] = 1'b0;
    return image;
  endfunction

  // decimal64 through decimal128, or decimal128 that fits through decimal64
  function void cvt_trip_width(logic [FMT_W-1:0] fmt, logic [RND_W-1:0] rnd);
    logic [FMT_W-1:0] other = {1'b0, !fmt[1], coin_flip()};
    data_t source = cvt_canonical(fmt, 1'b1);
    vdf_instr there = op(OP_CVT_D64DPD + OPC_W'(other), fmt, rnd, 5'd1, 5'd1, 5'd2);
    vdf_instr back = op(OP_CVT_D64DPD + OPC_W'(fmt), other, rnd, 5'd2, 5'd2, 5'd3);
    core.push(load_operand(5'd1, fmt, source));
    core.push(there);
    core.push(back);
    cvt_trip_store($sformatf("%0s to %0s and back", format_words(fmt), format_words(other)), back,
                   5'd3, fmt[1], cvt_quieted(fmt, source));
  endfunction

  function void cvt_trip_encoding(logic [FMT_W-1:0] fmt, logic [RND_W-1:0] rnd);
    logic [FMT_W-1:0] other = {1'b0, fmt[1], !fmt[0]};
    data_t source = cvt_canonical(fmt, 1'b0);
    vdf_instr there = op(OP_CVT_D64DPD + OPC_W'(other), fmt, rnd, 5'd4, 5'd4, 5'd5);
    vdf_instr back = op(OP_CVT_D64DPD + OPC_W'(fmt), other, rnd, 5'd5, 5'd5, 5'd6);
    core.push(load_operand(5'd4, fmt, source));
    core.push(there);
    core.push(back);
    cvt_trip_store($sformatf("%0s to %0s and back", format_words(fmt), format_words(other)), back,
                   5'd6, fmt[1], cvt_quieted(fmt, source));
  endfunction

  // exact whenever the integer has at most p digits
  function void cvt_trip_integer(logic [FMT_W-1:0] fmt, logic [RND_W-1:0] rnd, bit unsigned_kind);
    int_t value = cvt_integer();
    logic [127:0] magnitude = unsigned_kind || !value[63] ? 128'(value) : 128'(-value);
    vdf_instr there = op(
        unsigned_kind ? OP_CVT_FROM_U64 : OP_CVT_FROM_S64, fmt, rnd, 5'd0, 5'd0, 5'd7, value
    );
    vdf_instr back = op(
        unsigned_kind ? OP_CVT_TO_U64 : OP_CVT_TO_S64,
        fmt,
        RND_W'($urandom_range(
            4
        )),
        5'd7,
        5'd7,
        5'd0
    );
    core.push(there);
    core.push(back);
    if (magnitude < tens_power(vdf_stimulus::precision(fmt))) begin
      cvt_trip_t trip;
      trip.what = $sformatf(
          "%0s integer %016h through %0s",
          unsigned_kind ? "unsigned" : "signed",
          value,
          format_words(
              fmt
          )
      );
      trip.last = back;
      trip.stored = null;
      trip.want_int = value;
      trip.by_int = 1'b1;
      cvt_trips.push_back(trip);
    end
  endfunction

  // the unit writes sign nibble C or D, and the high register holds three digits only
  function void cvt_trip_packed(logic [FMT_W-1:0] fmt, logic [RND_W-1:0] rnd);
    data_t low;
    data_t high;
    data_t want_low;
    int digits = vdf_stimulus::urange(0, vdf_stimulus::precision(fmt));
    cvt_packed(digits, cvt_plus_or_minus(), low, high);
    want_low = {low[127:4], low[3:0] inside {4'hb, 4'hd} ? 4'hd : 4'hc};
    core.push(load(5'd8, low, 1'b1));
    core.push(load(5'd9, high, 1'b1));
    core.push(op(OP_CVT_FROM_PACKED, fmt, rnd, 5'd8, 5'd9, 5'd10));
    core.push(op(OP_CVT_TO_PACKED_LO, fmt, rnd, 5'd10, 5'd10, 5'd11));
    core.push(op(OP_CVT_TO_PACKED_HI, fmt, rnd, 5'd10, 5'd10, 5'd12));
    cvt_trip_store($sformatf(
                   "packed low %032h high %03h through %0s", low, high[11:0], format_words(fmt)),
                   null, 5'd11, 1'b1, want_low);
    cvt_trip_store($sformatf(
                   "packed low %032h high %03h through %0s", low, high[11:0], format_words(fmt)),
                   null, 5'd12, 1'b1, high);
  endfunction

  function void cvt_check_trips();
    foreach (cvt_trips[i]) begin
      cvt_trip_t trip = cvt_trips[i];
      if (trip.by_int) begin
        vdf_instr back = trip.last;
        if (!back.committed || cvt_report_cycle[back.tag] < back.accept_cycle)
          core.fail($sformatf("round trip %0s: no report seen", trip.what));
        else if (cvt_report_int[back.tag] != trip.want_int)
          core.fail($sformatf(
                    "round trip %0s: came back as %016h", trip.what, cvt_report_int[back.tag]));
        else core.pass();
      end else begin
        vdf_instr stored = trip.stored;
        if (!stored.committed || cvt_store_cycle[stored.tag] < stored.accept_cycle)
          core.fail($sformatf("round trip %0s: no store data seen", trip.what));
        else if (cvt_store_data[stored.tag] != trip.want_data)
          core.fail($sformatf(
                    "round trip %0s: stored %032h, expected %032h",
                    trip.what,
                    cvt_store_data[stored.tag],
                    trip.want_data
                    ));
        else core.pass();
      end
    end
    cvt_trips.delete();
  endfunction

  task cvt_round_trips(int rounds);
    core.push(op(
              OP_SR_WRITE,
              FMT_D64_DPD,
              RM_TIES_EVEN,
              5'd0,
              5'd0,
              5'd0,
              status_word(
                  3'($urandom_range(4)), '0)
              ));
    core.drain();
    for (int n = 0; n < rounds; n++) begin
      logic [FMT_W-1:0] fmt = any_format();
      logic [RND_W-1:0] rnd = stim.rounding(20);
      case (n % 5)
        0: cvt_trip_width(fmt, rnd);
        1: cvt_trip_encoding(fmt, rnd);
        2: cvt_trip_integer(fmt, rnd, 1'b0);
        3: cvt_trip_integer(fmt, rnd, 1'b1);
        default: cvt_trip_packed(fmt, rnd);
      endcase
      if (n % 5 == 4) begin
        core.drain();
        cvt_check_trips();
      end
      if (core.hung) return;
    end
    core.drain();
    cvt_check_trips();
  endtask

  task test_cvt_random();
    int reps = size > 0 ? size : 6;
    int entries_before;
    fork
      watch_cvt();
    join_none
    lively();
    core.flush_permille = 3;
    settle();
    entries_before = cvt_entries;

    // every conversion, format pair and direction, with background traffic
    for (int rep = 0; rep < reps; rep++) begin
      stim.recenter();
      foreach (CVT_OPS[i]) begin
        for (int f = 0; f < 4; f++) begin
          for (int r = 0; r < 6; r++) begin
            logic [RND_W-1:0] rnd = r == 5 ? RM_DYNAMIC : RND_W'(r);
            cvt_push(CVT_OPS[i], FMT_W'(f), rnd);
            if (vdf_stimulus::chance(30)) core.push(random_instr(30, 10, 3, 0, 0));
          end
        end
        core.run(20);
        if (core.hung) return;
      end
    end
    core.drain();

    // integer extremes in every direction
    core.flush_permille = 0;
    for (int f = 0; f < 4; f++) begin
      for (int n = 0; n < 12; n++) begin
        int_t  value = n < 6 ? CVT_INT_EDGES[n*3+$urandom_range(2)] : cvt_integer();
        data_t edge_value = cvt_integer_edge(FMT_W'(f));
        for (int r = 0; r < 5; r++) begin
          core.push(op(OP_CVT_FROM_S64, FMT_W'(f), RND_W'(r), 5'd0, 5'd0, 5'd13, value));
          core.push(op(OP_CVT_FROM_U64, FMT_W'(f), RND_W'(r), 5'd0, 5'd0, 5'd14, value));
          core.push(store(5'd13, f >= 2));
          core.push(store(5'd14, f >= 2));
          core.push(load_operand(5'd15, FMT_W'(f), edge_value));
          core.push(op(OP_CVT_TO_S64, FMT_W'(f), RND_W'(r), 5'd15, 5'd15, 5'd0));
          core.push(op(OP_CVT_TO_U64, FMT_W'(f), RND_W'(r), 5'd15, 5'd15, 5'd0));
        end
      end
      core.drain();
    end

    // round trips without flushes or traps, so every instruction keeps its tag
    cvt_round_trips(size > 0 ? 10 * size : 500);

    if (cvt_entries - entries_before > 500) core.pass();
    else core.fail($sformatf("only %0d operations entered vdf_cvt", cvt_entries - entries_before));
  endtask

  // data exceptions: nothing written, flags kept, cause 6 and the tag recorded, younger work flushed

  task cvt_data_exc_case(logic [FMT_W-1:0] fmt, int flaw, logic [RND_W-1:0] rnd);
    data_t low;
    data_t high;
    data_t original = stim.operand(any_format());
    logic [FLAG_W-1:0] flags = FLAG_W'($urandom);
    logic [FLAG_W-1:0] enables = vdf_stimulus::chance(50) ? '0 : FLAG_W'($urandom);
    logic [2:0] rmode = 3'($urandom_range(4));
    int_t status = status_word(rmode, enables);
    logic [CAUSE_W-1:0] want_cause = rnd <= RM_ZERO || rnd == RM_DYNAMIC ? CAUSE_DATA : CAUSE_ILLEGAL;
    vdf_instr trap;
    vdf_instr younger[$];
    vdf_instr kept;
    vdf_instr read;
    int_t seen;
    string problem = "";

    status[SR_FLAGS_LSB+:FLAG_W] = flags;
    cvt_flawed(flaw, vdf_stimulus::urange(0, DIGITS), low, high);
    core.push(op(OP_SR_WRITE, FMT_D64_DPD, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0, status));
    core.push(load(5'd20, original, 1'b1));
    core.push(load(5'd21, low, 1'b1));
    core.push(load(5'd22, high, 1'b1));
    core.drain();

    // younger work that writes registers but raises no flag
    trap = op(OP_CVT_FROM_PACKED, fmt, rnd, 5'd21, 5'd22, 5'd20);
    core.push(trap);
    younger.push_back(op(OP_COPY, fmt, RM_TIES_EVEN, 5'd21, 5'd21, 5'd23));
    younger.push_back(load(5'd24, stim.operand(fmt), 1'b1));
    younger.push_back(store(5'd23, 1'b1));
    younger.push_back(op(OP_NEG, fmt, RM_TIES_EVEN, 5'd22, 5'd22, 5'd25));
    younger.push_back(op(OP_SR_READ, fmt, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0));
    foreach (younger[i]) core.push(younger[i]);
    core.drain();

    kept = store(5'd20, 1'b1);
    read = op(OP_SR_READ, FMT_D64_DPD, RM_TIES_EVEN, 5'd0, 5'd0, 5'd0);
    core.push(kept);
    core.push(read);
    core.drain();
    seen = cvt_report_int[read.tag];

    if (!trap.committed || !trap.trap || trap.cause != want_cause)
      problem = $sformatf("the model gives trap %0d cause %0d", trap.trap, trap.cause);
    else if (cvt_report_cause[trap.tag] != want_cause || cvt_report_cycle[trap.tag] < trap.accept_cycle)
      problem = $sformatf("reported cause %0d", cvt_report_cause[trap.tag]);
    else if (cvt_trap_cycle[trap.tag] != trap.commit_cycle + 1 || cvt_trap_cause[trap.tag] != want_cause)
      problem = $sformatf(
          "o_trap at %0d cause %0d after the commit at %0d",
          cvt_trap_cycle[trap.tag],
          cvt_trap_cause[trap.tag],
          trap.commit_cycle
      );
    else if (cvt_flush_cycle[trap.tag] < trap.commit_cycle) problem = "no flush behind the trap";
    else if (cvt_store_cycle[kept.tag] < kept.accept_cycle || cvt_store_data[kept.tag] != original)
      problem = $sformatf(
          "destination stored as %032h, loaded %032h", cvt_store_data[kept.tag], original
      );
    else if (cvt_report_cycle[read.tag] < read.accept_cycle) problem = "no status read report";
    else if (seen[SR_FLAGS_LSB+:FLAG_W] != flags || seen[SR_ENABLES_LSB+:FLAG_W] != enables ||
             seen[SR_CAUSE_LSB+:CAUSE_W] != want_cause || seen[SR_TAG_LSB+:TAG_W] != trap.tag)
      problem = $sformatf("status read %016h", seen);
    else if (vif.status[SR_CAUSE_LSB+:CAUSE_W] != want_cause || vif.status[SR_TAG_LSB+:TAG_W] != trap.tag ||
             vif.status[SR_FLAGS_LSB+:FLAG_W] != flags)
      problem = $sformatf("status register %016h", vif.status);
    foreach (younger[i]) begin
      if (!younger[i].accepted)
        problem = {"younger work was not in flight at the trap: ", younger[i].describe()};
      if (younger[i].committed)
        problem = {"a younger instruction was not flushed: ", younger[i].describe()};
    end

    if (problem == "") core.pass();
    else
      core.fail($sformatf(
                "data exception %0s, flaw %0d, flags %02h enables %02h: %0s",
                trap.describe(),
                flaw,
                flags,
                enables,
                problem
                ));
  endtask

  task test_cvt_data_exc();
    int count = size > 0 ? size : 6;
    fork
      watch_cvt();
    join_none
    lively();
    core.flush_permille = 0;
    settle();
    for (int n = 0; n < count; n++) begin
      for (int f = 0; f < 4; f++) begin
        for (int flaw = CVT_FLAW_LOW_DIGIT; flaw <= CVT_FLAW_JUNK; flaw++)
        cvt_data_exc_case(FMT_W'(f), flaw, stim.rounding(20));
        cvt_data_exc_case(FMT_W'(f), CVT_FLAW_SIGN, RND_W'(5 + $urandom_range(1)));
        if (core.hung) return;
      end
    end
  endtask

  // latency, with a decimal128 BID operation paying a cycle per register source beyond the first

  // the decimal128 figure for a decimal128 result and for every conversion to an integer
  function bit cvt_wide_column(logic [OPC_W-1:0] opcode, logic [FMT_W-1:0] fmt);
    if (opcode inside {OP_CVT_TO_S64, OP_CVT_TO_U64}) return 1'b1;
    return cvt_result_format(opcode, fmt) >= FMT_D128_DPD;
  endfunction

  function int cvt_report_target(logic [OPC_W-1:0] opcode, logic [FMT_W-1:0] fmt);
    int target = cvt_wide_column(opcode, fmt) ? 10 : 9;
    if (fmt == FMT_D128_BID && opcode == OP_CVT_FROM_PACKED) target++;
    return target;
  endfunction

  task test_cvt_latency();
    fork
      watch_cvt();
    join_none
    calm();
    core.load_latency_max = 1;
    settle();
    foreach (CVT_OPS[i]) begin
      logic [OPC_W-1:0] opcode = CVT_OPS[i];
      int unit_low = 1000;
      int unit_high = -1;
      int report_seen[2][$];
      int report_want[2][$];
      string report_text = "";
      for (int f = 0; f < 4; f++) begin
        logic [FMT_W-1:0] fmt = FMT_W'(f);
        for (int draw = 0; draw < 3; draw++) begin
          vdf_instr target;
          data_t low;
          data_t high;
          int unit_cycles;
          int report_cycles;
          int want = cvt_report_target(opcode, fmt);
          bit wide = cvt_wide_column(opcode, fmt);
          if (opcode == OP_CVT_FROM_PACKED) begin
            cvt_packed(vdf_stimulus::urange(1, DIGITS), cvt_plus_or_minus(), low, high);
          end else begin
            low = opcode inside {OP_CVT_TO_S64, OP_CVT_TO_U64} ? cvt_integer_edge(fmt) :
                stim.finite(fmt);
            high = stim.finite(fmt);
          end
          core.push(load(5'd1, low, 1'b1));
          core.push(load(5'd2, high, 1'b1));
          core.drain();
          target = op(opcode, fmt, RND_W'($urandom_range(4)), 5'd1, 5'd2, 5'd3, cvt_integer());
          core.push(target);
          core.drain();
          if (core.hung) return;
          unit_cycles = cvt_entry_cycle[target.tag] >= target.accept_cycle &&
              cvt_exit_cycle[target.tag] > cvt_entry_cycle[target.tag] ?
              int'(cvt_exit_cycle[target.tag] - cvt_entry_cycle[target.tag]) : -1;
          report_cycles = target.reported ? int'(target.report_cycle - target.accept_cycle) : -1;
          if (unit_cycles < unit_low) unit_low = unit_cycles;
          if (unit_cycles > unit_high) unit_high = unit_cycles;
          if (!(report_cycles inside {report_seen[wide]}))
            report_seen[wide].push_back(report_cycles);
          if (!(want inside {report_want[wide]})) report_want[wide].push_back(want);
          if (unit_cycles == CVT_UNIT_CYCLES && report_cycles == want) core.pass();
          else
            core.fail($sformatf(
                      "%0s from %0s: %0d cycles in vdf_cvt (target %0d), dispatch to report %0d cycles (table %0d)",
                      vdf_instr::op_name(
                          opcode
                      ),
                      format_words(
                          fmt
                      ),
                      unit_cycles,
                      CVT_UNIT_CYCLES,
                      report_cycles,
                      want
                      ));
        end
      end
      for (int wide = 0; wide < 2; wide++) begin
        if (report_seen[wide].size() == 0) continue;
        report_seen[wide].sort();
        report_want[wide].sort();
        report_text = {
          report_text,
          $sformatf(
              ", %0s dispatch to report %0s cycles (table %0s)",
              wide != 0 ? "decimal128" : "decimal64",
              cvt_join(
                  report_seen[wide]
              ),
              cvt_join(
                  report_want[wide]
              )
          )
        };
      end
      $display("measure: %0s, %0s cycles in vdf_cvt (target %0d)%0s", vdf_instr::op_name(opcode),
               unit_low == unit_high ? $sformatf("%0d", unit_low) : $sformatf
               ("%0d to %0d", unit_low, unit_high), CVT_UNIT_CYCLES, report_text);
    end
  endtask

  function string cvt_join(int values[$]);
    string text = "";
    foreach (values[i]) text = {text, i > 0 ? " or " : "", $sformatf("%0d", values[i])};
    return text;
  endfunction
