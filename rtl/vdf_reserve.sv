module vdf_reserve
  import vdf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush_valid,
    input tag_t i_flush_tag,

    // operation at the IQ head
    input  pipe_e                i_head_pipe,
    input  opcode_e              i_head_op,
    input  logic                 i_head_d128,
    output logic                 o_head_free,
    output logic    [HOLD_W-1:0] o_head_hold,
    output logic                 o_late_stall,
    input  logic                 i_issue,
    input  tag_t                 i_issue_tag,

    // late results and borrowed passes
    input  logic i_div_req,
    input  logic i_div_d128,
    output logic o_div_grant,
    input  logic i_elem_announce,
    input  logic i_elem_req,
    input  logic i_elem_d128,
    output logic o_elem_grant,
    input  logic i_borrow_req,
    output logic o_borrow_grant
);

  localparam int HORIZON = RSV_HORIZON;
  localparam int ARRIVE_D64 = PIPE_BASE + ADD_LAT_D64;
  localparam int ARRIVE_D128 = PIPE_BASE + ADD_LAT_D128;
  localparam int MUL_IN = PIPE_BASE;
  localparam int MUL_OUT_D64 = PIPE_BASE + MUL_LAT_D64;
  localparam int MUL_OUT_D128 = PIPE_BASE + MUL_LAT_D128;
  localparam int CVT_OUT = PIPE_BASE + CVT_LAT;
  localparam int BORROW_IN = 1;
  localparam int BORROW_OUT = BORROW_IN + MUL_LAT_D64;
  localparam int PASS_IN = PIPE_BASE + ELEM_PASS_FIRST + BORROW_IN;
  localparam int PASS_OUT = PIPE_BASE + ELEM_PASS_FIRST + BORROW_OUT;
  localparam int BIN_IN = PIPE_BASE + BIN_PASS_FIRST;
  localparam int BIN_OUT = BIN_IN + MUL_LAT_D64;
  localparam int BIN_ENTRY = PIPE_BASE + BIN_LAT;
  localparam int ENTRY_REACH = BIN_ENTRY > MUL_OUT_D128 ? BIN_ENTRY : MUL_OUT_D128;
  localparam int LEAD_ENTRY = ELEM_LEAD + 1;
  localparam int COUNT_W = $clog2(HORIZON);

  // tables indexed by cycles ahead
  logic        [HORIZON-1:0] entry_r;
  logic        [HORIZON-1:0] exit_r;
  logic        [HORIZON-1:0] arrive_r;
  logic        [HORIZON-1:0] mul_in_r;
  logic        [HORIZON-1:0] mul_out_r;
  logic        [HORIZON-1:0] pass_in_r;
  logic        [HORIZON-1:0] pass_out_r;

  logic        [HORIZON-1:0] issue_entry;
  logic        [HORIZON-1:0] issue_exit;
  logic        [HORIZON-1:0] issue_arrive;
  logic        [HORIZON-1:0] issue_mul_in;
  logic        [HORIZON-1:0] issue_mul_out;
  logic        [HORIZON-1:0] late_entry;
  logic        [HORIZON-1:0] late_exit;
  logic        [HORIZON-1:0] borrow_mul_in;
  logic        [HORIZON-1:0] borrow_mul_out;
  logic        [HORIZON-1:0] issue_pass_in;
  logic        [HORIZON-1:0] issue_pass_out;
  logic        [HORIZON-1:0] bin_mul_in;
  logic        [HORIZON-1:0] bin_mul_out;
  logic        [HORIZON-1:0] lead_entry;
  logic        [HORIZON-1:0] lead_exit;
  logic        [HORIZON-1:0] release_entry;
  logic        [HORIZON-1:0] release_exit;

  logic                      add_found;
  logic        [ HOLD_W-1:0] add_hold;
  logic                      add_free;
  logic                      mul_free;
  logic                      cvt_free;
  logic                      bin_free;
  logic                      elem_free;
  logic                      elem_issue;
  int unsigned               arrive_at;
  int unsigned               mul_out_at;
  int unsigned               head_rl;
  int unsigned               bin_rl;

  logic                      div_busy_r;
  tag_t                      div_tag_r;
  logic                      elem_busy_r;
  tag_t                      elem_tag_r;
  logic                      div_flushed;
  logic                      elem_flushed;

  logic                      div_wait_r;
  logic        [COUNT_W-1:0] div_count_r;
  logic                      div_wait_d128_r;
  logic                      elem_wait_r;
  logic        [COUNT_W-1:0] elem_count_r;
  logic                      elem_wait_d128_r;
  logic                      div_new;
  logic                      elem_new;
  logic                      late_new;
  logic                      late_d128;
  logic        [HORIZON-1:0] pair_free_d64;
  logic        [HORIZON-1:0] pair_free_d128;
  logic        [HORIZON-1:0] pair_free;
  logic                      late_now;
  logic                      late_found;
  int unsigned               late_slot;
  logic                      div_due;
  logic                      elem_due;
  logic                      borrow_wait;

  if (LEAD_ENTRY <= ENTRY_REACH || LEAD_ENTRY + RND_LAT_D64 <= RSV_ISSUE_REACH) begin : g_lead_check
    $error("ELEM_LEAD must reach past every round slot that issue books");
  end

  if (BIN_ENTRY + RND_LAT_B64 > RSV_ISSUE_REACH) begin : g_bin_reach_check
    $error("RSV_ISSUE_REACH must cover the round slot of a binary64 conversion");
  end

  // first free add hold
  always_comb begin
    add_found = 1'b0;
    add_hold  = '0;
    for (int h = HOLD_MAX; h >= 0; h--) begin
      if (i_head_d128 ? !entry_r[ARRIVE_D128+h] && !exit_r[ARRIVE_D128+h+RND_LAT_D128] :
                        !entry_r[ARRIVE_D64+h] && !exit_r[ARRIVE_D64+h+RND_LAT_D64]) begin
        add_found = 1'b1;
        add_hold  = HOLD_W'(h);
      end
    end
  end

  assign arrive_at = i_head_d128 ? ARRIVE_D128 : ARRIVE_D64;
  assign mul_out_at = i_head_d128 ? MUL_OUT_D128 : MUL_OUT_D64;
  assign head_rl = i_head_d128 ? RND_LAT_D128 : RND_LAT_D64;
  assign bin_rl = i_head_op == OP_CVT_TO_B64 ? RND_LAT_B64 : head_rl;

  assign add_free = !arrive_r[arrive_at] && add_found;
  assign mul_free = !mul_in_r[MUL_IN] && !(i_head_d128 && mul_in_r[MUL_IN+1]) &&
                    !mul_out_r[mul_out_at] && !entry_r[mul_out_at] &&
                    !exit_r[mul_out_at+head_rl] && !borrow_wait &&
                    !pass_in_r[MUL_IN] && !(i_head_d128 && pass_in_r[MUL_IN+1]) &&
                    !pass_out_r[mul_out_at];
  assign cvt_free = !entry_r[CVT_OUT] && !exit_r[CVT_OUT+head_rl];

  // array cycles of the binary64 conversion passes
  always_comb begin
    bin_mul_in  = '0;
    bin_mul_out = '0;
    for (int i = 0; i < BIN_PASSES; i++) begin
      bin_mul_in[BIN_IN+i]   = 1'b1;
      bin_mul_out[BIN_OUT+i] = 1'b1;
    end
  end

  assign bin_free = ((mul_in_r | pass_in_r) & bin_mul_in) == '0 &&
                    ((mul_out_r | pass_out_r) & bin_mul_out) == '0 &&
                    !entry_r[BIN_ENTRY] && !exit_r[BIN_ENTRY+bin_rl] && !borrow_wait;

  // A conversion issued just before an elementary operation can hold the array in its pass
  // cycles, so they are checked as a multiply checks its own.
  assign elem_free = !elem_busy_r && (issue_pass_in & mul_in_r) == '0 &&
                     (issue_pass_out & mul_out_r) == '0;

  always_comb begin
    case (i_head_pipe)
      PIPE_ADD:  o_head_free = add_free;
      PIPE_MUL:  o_head_free = mul_free;
      PIPE_CVT:  o_head_free = cvt_free;
      PIPE_BIN:  o_head_free = bin_free;
      PIPE_DIV:  o_head_free = !div_busy_r;
      PIPE_ELEM: o_head_free = elem_free;
      default:   o_head_free = 1'b0;
    endcase
  end

  assign o_head_hold = (i_head_pipe == PIPE_ADD) ? add_hold : '0;
  assign elem_issue  = i_issue && i_head_pipe == PIPE_ELEM;

  // bookings of the issuing operation
  always_comb begin
    issue_entry   = '0;
    issue_exit    = '0;
    issue_arrive  = '0;
    issue_mul_in  = '0;
    issue_mul_out = '0;
    if (i_issue) begin
      case (i_head_pipe)
        PIPE_ADD: begin
          issue_arrive[arrive_at] = 1'b1;
          issue_entry[arrive_at+int'(add_hold)] = 1'b1;
          issue_exit[arrive_at+int'(add_hold)+head_rl] = 1'b1;
        end
        PIPE_MUL: begin
          issue_mul_in[MUL_IN] = 1'b1;
          issue_mul_in[MUL_IN+1] = i_head_d128;
          issue_mul_out[mul_out_at] = 1'b1;
          issue_entry[mul_out_at] = 1'b1;
          issue_exit[mul_out_at+head_rl] = 1'b1;
        end
        PIPE_CVT: begin
          issue_entry[CVT_OUT] = 1'b1;
          issue_exit[CVT_OUT+head_rl] = 1'b1;
        end
        PIPE_BIN: begin
          issue_mul_in = bin_mul_in;
          issue_mul_out = bin_mul_out;
          issue_entry[BIN_ENTRY] = 1'b1;
          issue_exit[BIN_ENTRY+bin_rl] = 1'b1;
        end
        default: ;
      endcase
    end
  end

  // borrowable passes booked at issue
  logic [ELEM_PASS_SLOTS-1:0] pass_mask;

  assign pass_mask = elem_pass_mask(i_head_op, i_head_d128);

  always_comb begin
    issue_pass_in  = '0;
    issue_pass_out = '0;
    for (int i = 0; i < ELEM_PASS_SLOTS; i++) begin
      issue_pass_in[PASS_IN+i]   = pass_mask[i];
      issue_pass_out[PASS_OUT+i] = pass_mask[i];
    end
  end

  // divide and elementary occupancy
  assign div_flushed  = div_busy_r && flushed(i_flush_valid, i_flush_tag, div_tag_r);
  assign elem_flushed = elem_busy_r && flushed(i_flush_valid, i_flush_tag, elem_tag_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      div_busy_r  <= 1'b0;
      elem_busy_r <= 1'b0;
    end else begin
      if (i_issue && i_head_pipe == PIPE_DIV) begin
        div_busy_r <= 1'b1;
      end else if (o_div_grant || div_flushed) begin
        div_busy_r <= 1'b0;
      end
      if (i_issue && i_head_pipe == PIPE_ELEM) begin
        elem_busy_r <= 1'b1;
      end else if (o_elem_grant || elem_flushed) begin
        elem_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_issue && i_head_pipe == PIPE_DIV) begin
      div_tag_r <= i_issue_tag;
    end
    if (i_issue && i_head_pipe == PIPE_ELEM) begin
      elem_tag_r <= i_issue_tag;
    end
  end

  // free late-result pairs
  always_comb begin
    pair_free_d64  = '0;
    pair_free_d128 = '0;
    for (int j = 1; j < HORIZON - RND_LAT_D64; j++) begin
      pair_free_d64[j] = !entry_r[j] && !exit_r[j+RND_LAT_D64];
    end
    for (int j = 1; j < HORIZON - RND_LAT_D128; j++) begin
      pair_free_d128[j] = !entry_r[j] && !exit_r[j+RND_LAT_D128];
    end
  end

  // late requests, divider first
  assign div_new   = i_div_req && !div_wait_r;
  assign elem_new  = i_elem_req && !elem_wait_r && !div_new;
  assign late_new  = div_new || elem_new;
  assign late_d128 = div_new ? i_div_d128 : i_elem_d128;
  assign pair_free = late_d128 ? pair_free_d128 : pair_free_d64;
  assign late_now  = pair_free[1];

  always_comb begin
    late_found = 1'b0;
    late_slot  = 0;
    for (int j = HORIZON - 1; j >= 2; j--) begin
      if (pair_free[j]) begin
        late_found = 1'b1;
        late_slot  = j;
      end
    end
  end

  // A late result that cannot enter next cycle takes the first free pair
  // further out, and issue stalls for the cycle so the two cannot meet.
  assign o_late_stall = late_new && !late_now;

  always_comb begin
    late_entry = '0;
    late_exit  = '0;
    if (late_new && late_now) begin
      late_entry[1] = 1'b1;
      late_exit[1+(late_d128?RND_LAT_D128 : RND_LAT_D64)] = 1'b1;
    end else if (late_new && late_found) begin
      late_entry[late_slot] = 1'b1;
      late_exit[late_slot+(late_d128?RND_LAT_D128 : RND_LAT_D64)] = 1'b1;
    end
  end

  // An announced elementary result books the pair ELEM_LEAD cycles ahead. Issue cannot reach it,
  // and a divider booking made in this cycle or earlier ends one cycle short of it.
  logic announce;
  logic lead_free;

  assign announce = i_elem_announce && !elem_flushed;
  assign lead_free = !(entry_r[LEAD_ENTRY] || late_entry[LEAD_ENTRY]) &&
      !(i_elem_d128 ? exit_r[LEAD_ENTRY+RND_LAT_D128] || late_exit[LEAD_ENTRY+RND_LAT_D128] :
                      exit_r[LEAD_ENTRY+RND_LAT_D64] || late_exit[LEAD_ENTRY+RND_LAT_D64]);

  always_comb begin
    lead_entry = '0;
    lead_exit  = '0;
    if (announce) begin
      lead_entry[LEAD_ENTRY] = 1'b1;
      lead_exit[LEAD_ENTRY+(i_elem_d128?RND_LAT_D128 : RND_LAT_D64)] = 1'b1;
    end
  end

  // flushed result releases its pair
  always_comb begin
    release_entry = '0;
    release_exit  = '0;
    if (div_wait_r && div_flushed) begin
      release_entry[div_count_r] = 1'b1;
      release_exit[int'(div_count_r)+(div_wait_d128_r?RND_LAT_D128 : RND_LAT_D64)] = 1'b1;
    end
    if (elem_wait_r && elem_flushed) begin
      release_entry[elem_count_r] = 1'b1;
      release_exit[int'(elem_count_r)+(elem_wait_d128_r?RND_LAT_D128 : RND_LAT_D64)] = 1'b1;
    end
  end

  assign div_due      = div_wait_r && div_count_r == COUNT_W'(1);
  assign elem_due     = elem_wait_r && elem_count_r == COUNT_W'(1);
  assign o_div_grant  = i_rst_n && ((div_due && i_div_req) || (div_new && late_now));
  assign o_elem_grant = i_rst_n && ((elem_due && i_elem_req) || (elem_new && late_now));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      div_wait_r   <= 1'b0;
      div_count_r  <= '0;
      elem_wait_r  <= 1'b0;
      elem_count_r <= '0;
    end else begin
      if (div_wait_r) begin
        div_wait_r  <= !div_due && !div_flushed;
        div_count_r <= div_count_r - 1'b1;
      end else if (div_new && !late_now && late_found) begin
        div_wait_r  <= !div_flushed;
        div_count_r <= COUNT_W'(late_slot - 1);
      end
      if (elem_wait_r) begin
        elem_wait_r  <= !elem_due && !elem_flushed;
        elem_count_r <= elem_count_r - 1'b1;
      end else if (announce) begin
        elem_wait_r  <= 1'b1;
        elem_count_r <= COUNT_W'(ELEM_LEAD);
      end else if (elem_new && !late_now && late_found) begin
        elem_wait_r  <= !elem_flushed;
        elem_count_r <= COUNT_W'(late_slot - 1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!div_wait_r) begin
      div_wait_d128_r <= i_div_d128;
    end
    if (!elem_wait_r) begin
      elem_wait_d128_r <= i_elem_d128;
    end
  end

  // borrowed pass before head multiply
  assign o_borrow_grant = i_rst_n && i_borrow_req && !mul_in_r[BORROW_IN] && !mul_out_r[BORROW_OUT];
  assign borrow_wait = i_borrow_req && !o_borrow_grant;

  always_comb begin
    borrow_mul_in = '0;
    borrow_mul_out = '0;
    borrow_mul_in[BORROW_IN] = o_borrow_grant;
    borrow_mul_out[BORROW_OUT] = o_borrow_grant;
  end

  // book and advance one cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_r   <= '0;
      exit_r    <= '0;
      arrive_r  <= '0;
      mul_in_r  <= '0;
      mul_out_r <= '0;
    end else begin
      entry_r   <= ((entry_r & ~release_entry) | issue_entry | late_entry | lead_entry) >> 1;
      exit_r    <= ((exit_r & ~release_exit) | issue_exit | late_exit | lead_exit) >> 1;
      arrive_r  <= (arrive_r | issue_arrive) >> 1;
      mul_in_r  <= (mul_in_r | issue_mul_in | borrow_mul_in) >> 1;
      mul_out_r <= (mul_out_r | issue_mul_out | borrow_mul_out) >> 1;
    end
  end

  // pass bookings of elementary operation
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_in_r  <= '0;
      pass_out_r <= '0;
    end else if (elem_issue) begin
      pass_in_r  <= issue_pass_in >> 1;
      pass_out_r <= issue_pass_out >> 1;
    end else if (elem_flushed) begin
      pass_in_r  <= '0;
      pass_out_r <= '0;
    end else begin
      pass_in_r  <= pass_in_r >> 1;
      pass_out_r <= pass_out_r >> 1;
    end
  end

`ifndef SYNTHESIS
  // no booking of taken slots
  a_entry_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((issue_entry | late_entry | lead_entry) & entry_r) == '0 &&
    (issue_entry & late_entry) == '0 && ((issue_entry | late_entry) & lead_entry) == '0);
  a_exit_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((issue_exit | late_exit | lead_exit) & exit_r) == '0 &&
    (issue_exit & late_exit) == '0 && ((issue_exit | late_exit) & lead_exit) == '0);
  a_arrive_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (issue_arrive & arrive_r) == '0);
  a_mul_in_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((issue_mul_in | borrow_mul_in) & mul_in_r) == '0 && (issue_mul_in & borrow_mul_in) == '0);
  a_mul_out_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((issue_mul_out | borrow_mul_out) & mul_out_r) == '0 &&
    (issue_mul_out & borrow_mul_out) == '0);

  // multiplies and conversions stay off pass bookings
  a_pass_in_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (issue_mul_in & pass_in_r) == '0 &&
    (!elem_issue || (issue_pass_in & (mul_in_r | borrow_mul_in)) == '0));
  a_pass_out_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (issue_mul_out & pass_out_r) == '0 &&
    (!elem_issue || (issue_pass_out & (mul_out_r | borrow_mul_out)) == '0));

  // conversion passes and round slots free when booked
  a_bin_array :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_issue && i_head_pipe == PIPE_BIN) |->
    (bin_mul_in & (mul_in_r | pass_in_r | borrow_mul_in)) == '0 &&
    (bin_mul_out & (mul_out_r | pass_out_r | borrow_mul_out)) == '0);
  a_bin_round :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_issue && i_head_pipe == PIPE_BIN) |->
    !(entry_r[BIN_ENTRY] || late_entry[BIN_ENTRY] || lead_entry[BIN_ENTRY]) &&
    !(exit_r[BIN_ENTRY+bin_rl] || late_exit[BIN_ENTRY+bin_rl] || lead_exit[BIN_ENTRY+bin_rl]));

  // a conversion's products leave the array one multiply latency after its passes enter
  a_bin_exits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_issue && i_head_pipe == PIPE_BIN) |-> issue_mul_out == (issue_mul_in << MUL_LAT_D64));

  // announcement before request, pair free
  a_announce_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_elem_announce |-> elem_busy_r && !elem_wait_r && !i_elem_req);
  a_announce_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) announce |-> lead_free);

  // issue only into free slots
  a_issue_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue |-> o_head_free && !o_late_stall);

  // grants on request, one late
  a_div_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_div_grant |-> i_div_req);
  a_elem_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_elem_grant |-> i_elem_req);
  a_borrow_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_borrow_grant |-> i_borrow_req);
  a_one_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_div_grant && o_elem_grant));

  // late results enter booked cycles
  a_div_booked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_div_grant |-> entry_r[1] || late_entry[1]);
  a_elem_booked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_elem_grant |-> entry_r[1] || late_entry[1]);

  // one divide, one elementary
  a_div_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_issue && i_head_pipe == PIPE_DIV) |-> !div_busy_r);
  a_elem_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_issue && i_head_pipe == PIPE_ELEM) |-> !elem_busy_r);
`endif

endmodule
