module ctrl_pipes
  import vdf_pkg::*;
  import ctrl_tb_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_flush_valid,
    input  tag_t                 i_flush_tag,
    input  logic                 i_iss_valid,
    input  ctl_t                 i_iss_ctl,
    input  data_t  [NUM_SRC-1:0] i_iss_opnd,
    input  logic                 i_iss_bid_en,
    input  logic   [        1:0] i_iss_bid_sel,
    input  flags_t               i_trap_enables,
    output logic                 o_res_valid,
    output res_t                 o_res,
    output logic                 o_div_req,
    output logic                 o_div_d128,
    input  logic                 i_div_grant,
    output logic                 o_elem_announce,
    output logic                 o_elem_req,
    output logic                 o_elem_d128,
    input  logic                 i_elem_grant,
    output logic                 o_borrow_req,
    input  logic                 i_borrow_grant
);

  typedef enum int {
    SLOT_ENTRY = 0,
    SLOT_EXIT = 1,
    SLOT_ARRIVAL = 2,
    SLOT_MUL_IN = 3,
    SLOT_MUL_OUT = 4
  } slot_e;

  localparam int BORROW_ID = -1;

  typedef struct {
    ctl_t  ctl;
    data_t opnd[NUM_SRC];
    int    id;
    int    exit_cycle;
  } record_t;

  record_t flight[$];
  int owner[longint];
  int next_id;

  // late units, one operation each
  record_t late_rec[2];
  bit late_busy[2];
  int late_ready[2];
  bit late_req[2];

  int borrow_left;
  int borrow_since;

  // modelled vdf_elem: the cycles of its passes and of its announcement
  int elem_pass_at[$];
  int elem_announce_cycle;
  bit elem_pass_req;

  // decimal128 BID operands, one per converter cycle
  data_t captured[NUM_SRC];
  logic [NUM_SRC-1:0] captured_mask;
  tag_t captured_tag;

  function automatic string slot_name(slot_e slot);
    case (slot)
      SLOT_ENTRY: return "round entry";
      SLOT_EXIT: return "round exit";
      SLOT_ARRIVAL: return "add arrival";
      SLOT_MUL_IN: return "multiplier input";
      default: return "multiplier exit";
    endcase
  endfunction

  function automatic void book(slot_e slot, int at, int id, tag_t tag);
    longint key;
    key = longint'(at) * 8 + longint'(slot);
    check(!owner.exists(key), $sformatf(
          "%s used twice in cycle %0d (tag %0d)", slot_name(slot), at, tag));
    owner[key] = id;
  endfunction

  function automatic void release_id(int id, int after);
    longint key;
    if (owner.first(key) != 0) begin
      do begin if (owner[key] == id && key / 8 > longint'(after)) owner.delete(key);
          end while (owner.next(key) != 0);
    end
  endfunction

  function automatic void forget_before(int oldest);
    longint key;
    longint keys[$];
    if (owner.first(key) != 0) begin
      do begin if (key / 8 < longint'(oldest)) keys.push_back(key);
          end while (owner.next(key) != 0);
    end
    foreach (keys[i]) owner.delete(keys[i]);
  endfunction

  // array input taken by another operation or a pass in the cycles given
  function automatic bit array_busy(int from, int to);
    for (int at = from; at <= to; at++) begin
      if (owner.exists(longint'(at) * 8 + longint'(SLOT_MUL_IN))) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic res_t make_result(record_t rec);
    res_t res;
    value_t value;
    opcode_e op;
    op = rec.ctl.op;
    value = op_value(op, rec.ctl.d128, rec.ctl.illegal, rec.opnd[0], rec.opnd[1], rec.opnd[2],
                     rec.ctl.imm);
    res = '0;
    res.tag = rec.ctl.tag;
    res.cb_idx = rec.ctl.cb_idx;
    res.kind = rec.ctl.illegal ? KIND_NONE : op_kind(op);
    res.dst_en = rec.ctl.dst_en;
    res.dst = rec.ctl.dst;
    res.data = value.data;
    res.flags = value.flags;
    res.cause = trap_cause(rec.ctl.illegal, value.data_exc, value.flags, i_trap_enables);
    res.trap = res.cause != CAUSE_NONE;
    return res;
  endfunction

  // Passes at a subset of the cycles that vdf_issue books for the function and format, and an
  // announcement ELEM_LEAD cycles before a result that is not ready too early for one.
  function automatic void plan_elem(ctl_t ctl, int now);
    int start;
    logic [ELEM_PASS_SLOTS-1:0] mask;
    start = now + UNPACK_LAT;
    mask  = elem_pass_mask(ctl.op, ctl.d128);
    elem_pass_at.delete();
    for (int i = 0; i < ELEM_PASS_SLOTS; i++) begin
      if (mask[i] && $urandom_range(99) < elem_pass_pct) begin
        elem_pass_at.push_back(start + ELEM_PASS_FIRST + i);
      end
    end
    elem_announce_cycle = -1;
    if (late_ready[1] - start >= ELEM_LEAD + ELEM_PASS_FIRST + ELEM_PASS_SLOTS) begin
      elem_announce_cycle = late_ready[1] - ELEM_LEAD;
    end
  endfunction

  function automatic void accept(record_t rec, int now);
    pipe_e pipe;
    int arrival;
    int entry;
    int rl;
    int unit;
    int first_pass;

    pipe = rec.ctl.illegal ? PIPE_ADD : op_pipe(rec.ctl.op);
    rl = round_lat(rec.ctl.d128);
    if (pipe == PIPE_BIN && rec.ctl.op == OP_CVT_TO_B64) rl = RND_LAT_B64;
    rec.id = next_id++;

    case (pipe)
      PIPE_ADD: begin
        arrival = now + UNPACK_LAT + (rec.ctl.d128 ? ADD_LAT_D128 : ADD_LAT_D64);
        check(int'(rec.ctl.hold) <= HOLD_MAX, $sformatf(
              "hold %0d above %0d (tag %0d)", rec.ctl.hold, HOLD_MAX, rec.ctl.tag));
        book(SLOT_ARRIVAL, arrival, rec.id, rec.ctl.tag);
        entry = arrival + int'(rec.ctl.hold);
      end
      PIPE_MUL: begin
        if (late_busy[1]) mul_beside_elem++;
        book(SLOT_MUL_IN, now + UNPACK_LAT, rec.id, rec.ctl.tag);
        if (rec.ctl.d128) book(SLOT_MUL_IN, now + UNPACK_LAT + 1, rec.id, rec.ctl.tag);
        entry = now + UNPACK_LAT + (rec.ctl.d128 ? MUL_LAT_D128 : MUL_LAT_D64);
        book(SLOT_MUL_OUT, entry, rec.id, rec.ctl.tag);
      end
      PIPE_CVT: entry = now + UNPACK_LAT + CVT_LAT;
      PIPE_BIN: begin
        first_pass = now + UNPACK_LAT + BIN_PASS_FIRST;
        bin_issued++;
        if (late_busy[1]) bin_beside_elem++;
        if (array_busy(first_pass - 3, first_pass + BIN_PASSES + 2)) bin_beside_mul++;
        for (int i = 0; i < BIN_PASSES; i++) begin
          book(SLOT_MUL_IN, first_pass + i, rec.id, rec.ctl.tag);
          book(SLOT_MUL_OUT, first_pass + MUL_LAT_D64 + i, rec.id, rec.ctl.tag);
        end
        entry = now + UNPACK_LAT + BIN_LAT;
      end
      default: begin
        unit = pipe == PIPE_DIV ? 0 : 1;
        check(!late_busy[unit], $sformatf(
              "second %s issued while one is in flight (tag %0d)",
              unit == 0 ? "divide" : "elementary operation",
              rec.ctl.tag
              ));
        late_rec[unit]  = rec;
        late_busy[unit] = 1'b1;
        late_req[unit]  = 1'b0;
        if (late_latency[unit] >= 0) late_ready[unit] = now + UNPACK_LAT + late_latency[unit];
        else late_ready[unit] = now + UNPACK_LAT + int'($urandom_range(late_max, late_min));
        late_ready_at[unit] = late_ready[unit];
        late_grant_at[unit] = -1;
        late_rl[unit] = round_lat(rec.ctl.d128);
        if (unit == 1) plan_elem(rec.ctl, now);
        return;
      end
    endcase

    book(SLOT_ENTRY, entry, rec.id, rec.ctl.tag);
    book(SLOT_EXIT, entry + rl, rec.id, rec.ctl.tag);
    rec.exit_cycle = entry + rl;
    flight.push_back(rec);
  endfunction

  function automatic void grant_late(int unit, int now);
    record_t rec;
    int rl;
    rec = late_rec[unit];
    rl  = round_lat(rec.ctl.d128);
    check(now - late_ready[unit] <= RSV_HORIZON, $sformatf(
          "late result of tag %0d waited %0d cycles for its grant", rec.ctl.tag,
          now - late_ready[unit]));
    late_grants++;
    late_grant_at[unit] = now;
    if (now - late_ready[unit] > late_wait_worst[rec.ctl.d128]) begin
      late_wait_worst[rec.ctl.d128] = now - late_ready[unit];
    end
    if (unit == 1 && elem_announce_cycle >= 0) begin
      check(now == late_ready[unit], $sformatf(
            "announced result of tag %0d granted %0d cycles after its request", rec.ctl.tag,
            now - late_ready[unit]));
      if (now > late_ready[unit]) elem_announce_late++;
      if (now - late_ready[unit] > elem_announce_worst) begin
        elem_announce_worst = now - late_ready[unit];
      end
    end
    book(SLOT_ENTRY, now + 1, rec.id, rec.ctl.tag);
    book(SLOT_EXIT, now + 1 + rl, rec.id, rec.ctl.tag);
    rec.exit_cycle = now + 1 + rl;
    flight.push_back(rec);
    late_busy[unit] = 1'b0;
    late_req[unit]  = 1'b0;
  endfunction

  function automatic void clear_all();
    flight.delete();
    owner.delete();
    late_busy = '{default: 1'b0};
    late_req = '{default: 1'b0};
    borrow_left = 0;
    elem_pass_at.delete();
    elem_announce_cycle = -1;
    captured_mask = '0;
  endfunction

  function automatic void drive(int now);
    o_res_valid = 1'b0;
    o_res = '0;
    if (!i_rst_n) begin
      o_div_req = 1'b0;
      o_elem_announce = 1'b0;
      o_elem_req = 1'b0;
      o_borrow_req = 1'b0;
      elem_pass_req = 1'b0;
      return;
    end

    foreach (flight[i]) begin
      if (flight[i].exit_cycle == now) begin
        o_res_valid = 1'b1;
        o_res = make_result(flight[i]);
        break;
      end
    end

    for (int unit = 0; unit < 2; unit++) begin
      late_req[unit] = late_busy[unit] && now >= late_ready[unit];
    end
    o_div_req   = late_req[0];
    o_div_d128  = late_rec[0].ctl.d128;
    o_elem_req  = late_req[1];
    o_elem_d128 = late_rec[1].ctl.d128;

    o_elem_announce = late_busy[1] && now == elem_announce_cycle;
    elem_pass_req = late_busy[1] && elem_pass_at.size() > 0 && elem_pass_at[0] <= now;

    // passes of no operation, which may wait, only while no elementary operation is in flight
    if (borrow_left == 0 && !late_busy[1]) begin
      if (now == borrow_force_cycle) borrow_left = borrow_force_passes;
      else if (borrow_pct > 0 && $urandom_range(99) < borrow_pct)
        borrow_left = int'($urandom_range(3, 1));
      borrow_since = now;
    end
    check(!(elem_pass_req && borrow_left > 0), "a stray borrow request beside an elementary pass");
    o_borrow_req = borrow_left > 0 || elem_pass_req;
  endfunction

  function automatic void sample (int now);
    record_t rec;
    record_t kept[$];

    if (!i_rst_n) begin
      clear_all();
      return;
    end

    // grants
    check(!(i_div_grant && !o_div_req), "divide grant without a request");
    check(!(i_elem_grant && !o_elem_req), "elementary grant without a request");
    check(!(i_borrow_grant && !o_borrow_req), "borrow grant without a request");
    check(!(i_div_grant && i_elem_grant), "divide and elementary granted in one cycle");
    if (o_div_req && i_div_grant) grant_late(0, now);
    if (o_elem_req && i_elem_grant) grant_late(1, now);
    if (o_borrow_req && i_borrow_grant) begin
      book(SLOT_MUL_IN, now + 1, BORROW_ID, '0);
      book(SLOT_MUL_OUT, now + 1 + MUL_LAT_D64, BORROW_ID, '0);
      borrow_grants++;
      if (elem_pass_req) begin
        elem_passes++;
        void'(elem_pass_at.pop_front());
      end else begin
        if (now - borrow_since > borrow_max_wait) borrow_max_wait = now - borrow_since;
        borrow_left--;
        borrow_since = now + 1;
      end
    end
    if (elem_pass_req && !i_borrow_grant) begin
      elem_pass_refused++;
      check(1'b0, $sformatf("pass of tag %0d requested in cycle %0d and refused",
                            late_rec[1].ctl.tag, elem_pass_at[0]));
    end
    if (o_elem_announce && !(i_flush_valid && tag_older(i_flush_tag, late_rec[1].ctl.tag))) begin
      elem_announced++;
      elem_announce_at = now;
    end

    // issue register
    if (i_iss_bid_en) begin
      if (i_iss_ctl.tag != captured_tag) captured_mask = '0;
      captured_tag = i_iss_ctl.tag;
      captured[i_iss_bid_sel] = i_iss_opnd[i_iss_bid_sel];
      captured_mask[i_iss_bid_sel] = 1'b1;
    end
    if (i_iss_valid) begin
      rec.ctl = i_iss_ctl;
      for (int i = 0; i < NUM_SRC; i++) begin
        rec.opnd[i] = (i_iss_ctl.d128 && i_iss_ctl.bid && captured_mask[i] &&
                       captured_tag == i_iss_ctl.tag) ? captured[i] : i_iss_opnd[i];
      end
      rec.id = 0;
      rec.exit_cycle = 0;
      captured_mask = '0;
      if (!(i_flush_valid && tag_older(i_flush_tag, i_iss_ctl.tag))) accept(rec, now);
    end

    // flush of younger records, except the one leaving round now
    if (i_flush_valid) begin
      foreach (flight[i]) begin
        if (tag_older(i_flush_tag, flight[i].ctl.tag) && flight[i].exit_cycle > now) begin
          if (!flight[i].ctl.illegal && op_pipe(flight[i].ctl.op) == PIPE_BIN) bin_flushed++;
          release_id(flight[i].id, now);
        end else begin
          kept.push_back(flight[i]);
        end
      end
      flight = kept;
      for (int unit = 0; unit < 2; unit++) begin
        if (late_busy[unit] && tag_older(i_flush_tag, late_rec[unit].ctl.tag)) begin
          if (late_req[unit]) late_flushed_requesting++;
          late_busy[unit] = 1'b0;
          late_req[unit]  = 1'b0;
          if (unit == 1) begin
            elem_pass_at.delete();
            elem_announce_cycle = -1;
          end
        end
      end
    end

    // retire records that left round
    kept.delete();
    foreach (flight[i]) begin
      if (flight[i].exit_cycle > now) kept.push_back(flight[i]);
    end
    flight = kept;
    forget_before(now - 2);
  endfunction

  initial begin
    clear_all();
    next_id = 1;
    o_res_valid = 1'b0;
    o_res = '0;
    o_div_req = 1'b0;
    o_div_d128 = 1'b0;
    o_elem_announce = 1'b0;
    o_elem_req = 1'b0;
    o_elem_d128 = 1'b0;
    o_borrow_req = 1'b0;
    elem_pass_req = 1'b0;
    forever begin
      @(posedge i_clk);
      #1;
      drive(cycle);
      #7;
      sample (cycle);
    end
  end

endmodule
