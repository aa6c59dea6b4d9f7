module vdf_issue_formal
  import vdf_pkg::*;
#(
    parameter int         ENV_WAIT   = 2,
    // issue to the last request of an elementary operation, above the decimal128 worst case in vdf_elem
    parameter int         UNIT_WAIT  = PIPE_BASE + 63,
    parameter int         PASS_MAX   = 3,
    // the last request, the passes refused before it and the farthest late pair
    parameter int         HEAD_BOUND = UNIT_WAIT + RSV_HORIZON + 3
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_op_valid,
    input logic      [  OPC_W-1:0] i_op_opcode,
    input logic      [  FMT_W-1:0] i_op_format,
    input logic      [  RND_W-1:0] i_op_round,
    input logic      [  RND_W-1:0] i_op_sr_round,
    input tag_t                    i_op_tag,
    input logic                    i_flush_valid,
    input tag_t                    i_flush_tag,
    input logic                    i_mem_valid,
    input logic                    i_mem_store,
    input tag_t                    i_mem_tag,
    input lsq_mask_t               i_lsq_free,
    input logic                    i_cb_room,
    input logic                    i_cb_empty,
    input logic                    i_cb_status_busy,
    input logic      [NUM_SRC-1:0] i_cb_hit,
    input logic      [NUM_SRC-1:0] i_cb_done,
    input tag_t                    i_cb_tag,
    input logic      [NUM_SRC-1:0] i_lsq_hit,
    input logic      [NUM_SRC-1:0] i_lsq_done,
    input tag_t                    i_lsq_tag,
    input logic                    i_res_valid,
    input tag_t                    i_res_tag,
    input logic                    i_ld_valid,
    input tag_t                    i_ld_tag,
    input logic                    i_div_req,
    input logic                    i_div_d128,
    input logic                    i_elem_announce,
    input logic                    i_elem_req,
    input logic                    i_elem_d128,
    input logic                    i_borrow_req,
    input tag_t                    i_tag_base
);

  localparam int COUNT_W = $clog2(IQ_DEPTH + 1);
  localparam int PTR_W = $clog2(IQ_DEPTH);
  localparam int AGE_W = 12;
  localparam int ISSUE_BOUND = IQ_DEPTH * (HEAD_BOUND + 1) - 1;
  localparam int TAG_SPAN = 62;

  // operands carry no data here, only readiness
  int_t                         op_int;
  sb_t             [NUM_SRC-1:0] cb_sb;
  sb_t             [NUM_SRC-1:0] lsq_sb;
  res_t                         res;

  always_comb begin
    op_int = '0;
    op_int[SR_RMODE_LSB+:RND_W] = i_op_sr_round;
    res = '0;
    res.tag = i_res_tag;
    for (int k = 0; k < NUM_SRC; k++) begin
      cb_sb[k] = '0;
      cb_sb[k].hit = i_cb_hit[k];
      cb_sb[k].done = i_cb_done[k];
      cb_sb[k].tag = i_cb_tag;
      lsq_sb[k] = '0;
      lsq_sb[k].hit = i_lsq_hit[k];
      lsq_sb[k].done = i_lsq_done[k];
      lsq_sb[k].tag = i_lsq_tag;
    end
  end

  // LSQ occupancy: entries are taken at the tail and given back when the environment frees them
  // or a flush removes them
  lsq_mask_t lsq_busy_r;
  lsq_mask_t lsq_load_r;
  lsq_idx_t  lsq_tail_r;
  tag_t      lsq_tag_r  [LSQ_DEPTH];
  lsq_mask_t lsq_loads;
  logic      lsq_ready;
  logic      mem_accepted;
  lsq_mask_t lsq_flushed;

  assign lsq_loads = lsq_busy_r & lsq_load_r;
  assign lsq_ready = !lsq_busy_r[lsq_tail_r];
  assign mem_accepted = i_rst_n && i_mem_valid && lsq_ready &&
                        !flushed(i_flush_valid, i_flush_tag, i_mem_tag);

  always_comb begin
    for (int i = 0; i < LSQ_DEPTH; i++) begin
      lsq_flushed[i] = flushed(i_flush_valid, i_flush_tag, lsq_tag_r[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lsq_busy_r <= '0;
      lsq_load_r <= '0;
      lsq_tail_r <= '0;
    end else begin
      lsq_busy_r <= lsq_busy_r & ~i_lsq_free & ~lsq_flushed;
      if (mem_accepted) begin
        lsq_busy_r[lsq_tail_r] <= 1'b1;
        lsq_load_r[lsq_tail_r] <= !i_mem_store;
        lsq_tail_r <= lsq_tail_r + 1'b1;
      end
    end
    if (mem_accepted) begin
      lsq_tag_r[lsq_tail_r] <= i_mem_tag;
    end
  end

  // design under test
  logic op_ready;
  logic alloc_valid;
  tag_t alloc_tag;
  logic div_grant;
  logic elem_grant;
  logic borrow_grant;
  /* verilator lint_off UNUSEDSIGNAL */
  // outputs that no property reads
  logic                       alloc_dst_en;
  reg_t                       alloc_dst;
  kind_e                      alloc_kind;
  reg_t         [NUM_SRC-1:0] src_reg;
  lsq_mask_t                  src_older;
  logic                       iss_valid;
  ctl_t                       iss_ctl;
  data_t        [NUM_SRC-1:0] iss_opnd;
  logic                       iss_bid_en;
  logic         [        1:0] iss_bid_sel;
  /* verilator lint_on UNUSEDSIGNAL */

  vdf_issue dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_op_valid      (i_op_valid),
      .o_op_ready      (op_ready),
      .i_op_opcode     (i_op_opcode),
      .i_op_format     (i_op_format),
      .i_op_round      (i_op_round),
      .i_op_src_a      (REG_W'(1)),
      .i_op_src_b      (REG_W'(2)),
      .i_op_src_c      (REG_W'(3)),
      .i_op_dst        (REG_W'(4)),
      .i_op_tag        (i_op_tag),
      .i_op_int        (op_int),
      .i_flush_valid   (i_flush_valid),
      .i_flush_tag     (i_flush_tag),
      .i_mem_valid     (i_mem_valid),
      .i_mem_store     (i_mem_store),
      .i_mem_tag       (i_mem_tag),
      .i_lsq_ready     (lsq_ready),
      .i_lsq_tail      (lsq_tail_r),
      .i_lsq_loads     (lsq_loads),
      .i_cb_room       (i_cb_room),
      .i_cb_tail       ('0),
      .i_cb_empty      (i_cb_empty),
      .i_cb_status_busy(i_cb_status_busy),
      .o_alloc_valid   (alloc_valid),
      .o_alloc_tag     (alloc_tag),
      .o_alloc_dst_en  (alloc_dst_en),
      .o_alloc_dst     (alloc_dst),
      .o_alloc_kind    (alloc_kind),
      .i_status        ('0),
      .o_src_reg       (src_reg),
      .o_src_older     (src_older),
      .i_rf_data       ('0),
      .i_cb_sb         (cb_sb),
      .i_lsq_sb        (lsq_sb),
      .i_res_valid     (i_res_valid),
      .i_res           (res),
      .i_ld_valid      (i_ld_valid),
      .i_ld_tag        (i_ld_tag),
      .i_ld_data       ('0),
      .o_iss_valid     (iss_valid),
      .o_iss_ctl       (iss_ctl),
      .o_iss_opnd      (iss_opnd),
      .o_iss_bid_en    (iss_bid_en),
      .o_iss_bid_sel   (iss_bid_sel),
      .i_div_req       (i_div_req),
      .i_div_d128      (i_div_d128),
      .o_div_grant     (div_grant),
      .i_elem_announce (i_elem_announce),
      .i_elem_req      (i_elem_req),
      .i_elem_d128     (i_elem_d128),
      .o_elem_grant    (elem_grant),
      .i_borrow_req    (i_borrow_req),
      .o_borrow_grant  (borrow_grant)
  );

  // shadow queue in dispatch order, position 0 the oldest
  logic [IQ_DEPTH-1:0] shadow_valid_r;
  tag_t                shadow_tag_r        [IQ_DEPTH];
  logic [   AGE_W-1:0] age_r               [IQ_DEPTH];
  logic [IQ_DEPTH-1:0] shadow_valid_nxt;
  tag_t                shadow_tag_nxt      [IQ_DEPTH];
  logic [   AGE_W-1:0] age_nxt             [IQ_DEPTH];
  logic [IQ_DEPTH-1:0] keep;
  logic [ COUNT_W-1:0] keep_count;
  logic [ COUNT_W-1:0] shadow_count;
  logic [ COUNT_W-1:0] tail;
  logic                accepted;
  logic                pop;

  // environment state
  logic [   AGE_W-1:0] head_wait_r;
  logic [   AGE_W-1:0] env_wait_r;
  logic                env_ok_r;
  logic [   AGE_W-1:0] div_wait_r;
  logic [   AGE_W-1:0] elem_wait_r;
  logic [         1:0] pass_count_r;
  logic                div_hold_r;
  logic                elem_hold_r;
  logic                borrow_hold_r;
  logic                asked_r;
  logic                announced_r;
  logic [         4:0] announce_left_r;
  logic                announce_live;
  logic                env_ok;
  logic                head_valid;
  logic                head_status;
  logic                div_busy;
  logic                elem_busy;
  logic                div_flushed;
  logic                elem_flushed;
  logic                borrow_refused;
  logic                env_legal;
  logic                unit_legal;
  logic                fair_legal;

  // checked conditions
  logic                issue_legal;
  logic                ready_legal;
  logic                queue_legal;
  logic                head_legal;
  logic                shadow_legal;
  logic                wait_legal;
  logic                deadline_legal;
  logic                bound_legal;
  logic [   AGE_W-1:0] remaining           [IQ_DEPTH];
  logic                tag_legal;
  logic                load_legal;
  logic                alloc_window;

  function automatic tag_t offset(tag_t tag);
    return tag - i_tag_base;
  endfunction

  // queue entries seen from the read pointer
  logic [IQ_DEPTH-1:0] entry_valid;
  tag_t                entry_tag           [IQ_DEPTH];

  always_comb begin
    for (int p = 0; p < IQ_DEPTH; p++) begin
      entry_valid[p] = dut.iq_valid_r[PTR_W'(dut.rd_ptr_r+PTR_W'(p))];
      entry_tag[p] = dut.iq_entry_r[PTR_W'(dut.rd_ptr_r+PTR_W'(p))].tag;
    end
  end

  assign accepted = i_rst_n && i_op_valid && op_ready &&
                    !(i_flush_valid && tag_older(i_flush_tag, i_op_tag));
  assign pop = alloc_valid;

  // flush, then issue from the front, then dispatch at the back
  always_comb begin
    keep_count = '0;
    shadow_count = '0;
    for (int p = 0; p < IQ_DEPTH; p++) begin
      keep[p] = shadow_valid_r[p] && !(i_flush_valid && tag_older(i_flush_tag, shadow_tag_r[p]));
      keep_count = keep_count + COUNT_W'(keep[p]);
      shadow_count = shadow_count + COUNT_W'(shadow_valid_r[p]);
    end
    tail = keep_count - COUNT_W'(pop);
    for (int p = 0; p < IQ_DEPTH; p++) begin
      if (pop) begin
        shadow_valid_nxt[p] = p < IQ_DEPTH - 1 ? keep[(p+1)%IQ_DEPTH] : 1'b0;
        shadow_tag_nxt[p] = shadow_tag_r[(p+1)%IQ_DEPTH];
        age_nxt[p] = age_r[(p+1)%IQ_DEPTH] + 1'b1;
      end else begin
        shadow_valid_nxt[p] = keep[p];
        shadow_tag_nxt[p] = shadow_tag_r[p];
        age_nxt[p] = age_r[p] + 1'b1;
      end
      if (accepted && tail == COUNT_W'(p)) begin
        shadow_valid_nxt[p] = 1'b1;
        shadow_tag_nxt[p] = i_op_tag;
        age_nxt[p] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_valid_r <= '0;
    end else begin
      shadow_valid_r <= shadow_valid_nxt;
    end
    for (int p = 0; p < IQ_DEPTH; p++) begin
      shadow_tag_r[p] <= shadow_tag_nxt[p];
      age_r[p] <= age_nxt[p];
    end
  end

  // head readiness as the CB and the operand sources present it
  assign head_valid = dut.head_valid_r;
  assign head_status = dut.head_entry_r.status;
  assign env_ok = dut.sources_ready && i_cb_room && !i_cb_status_busy &&
                  (!head_status || i_cb_empty);

  // divide and elementary units in flight
  assign div_busy = dut.u_reserve.div_busy_r;
  assign elem_busy = dut.u_reserve.elem_busy_r;
  assign div_flushed = dut.u_reserve.div_flushed;
  assign elem_flushed = dut.u_reserve.elem_flushed;
  assign borrow_refused = i_borrow_req && !borrow_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_wait_r <= '0;
      env_wait_r <= '0;
      env_ok_r <= 1'b0;
      div_wait_r <= '0;
      elem_wait_r <= '0;
      pass_count_r <= '0;
      div_hold_r <= 1'b0;
      elem_hold_r <= 1'b0;
      borrow_hold_r <= 1'b0;
      asked_r <= 1'b0;
      announced_r <= 1'b0;
      announce_left_r <= '0;
    end else begin
      if (head_valid && !alloc_valid && !dut.head_flushed) begin
        head_wait_r <= head_wait_r + 1'b1;
      end else begin
        head_wait_r <= '0;
      end
      if (head_valid && !env_ok && !alloc_valid && !dut.head_flushed) begin
        env_wait_r <= env_wait_r + 1'b1;
      end else begin
        env_wait_r <= '0;
      end
      env_ok_r <= head_valid && env_ok && !alloc_valid && !dut.head_flushed;
      if (div_busy && !i_div_req && !div_flushed) begin
        div_wait_r <= div_wait_r + 1'b1;
      end else begin
        div_wait_r <= '0;
      end
      if (elem_busy && !i_elem_req && !borrow_refused && !elem_flushed) begin
        elem_wait_r <= elem_wait_r + 1'b1;
      end else if (!elem_busy || elem_flushed) begin
        elem_wait_r <= '0;
      end
      if (alloc_valid && dut.head_entry_r.pipe == PIPE_ELEM) begin
        pass_count_r <= '0;
      end else if (borrow_grant) begin
        pass_count_r <= pass_count_r + 1'b1;
      end
      div_hold_r <= i_div_req && !div_grant && !div_flushed;
      elem_hold_r <= i_elem_req && !elem_grant && !elem_flushed;
      borrow_hold_r <= i_borrow_req && !borrow_grant && !elem_flushed;
      if (alloc_valid && dut.head_entry_r.pipe == PIPE_ELEM) begin
        asked_r <= 1'b0;
        announced_r <= 1'b0;
      end else begin
        asked_r <= asked_r || i_elem_req;
        announced_r <= announced_r || i_elem_announce;
      end
      if (i_elem_announce && !elem_flushed) begin
        announce_left_r <= 5'(ELEM_LEAD);
      end else if (elem_flushed || i_elem_req) begin
        announce_left_r <= '0;
      end else if (announce_left_r != '0) begin
        announce_left_r <= announce_left_r - 1'b1;
      end
    end
  end

  assign announce_live = announce_left_r != '0;

  // environment rules
  always_comb begin
    tag_legal = 1'b1;
    alloc_window = 1'b1;
    for (int p = 0; p < IQ_DEPTH; p++) begin
      if (shadow_valid_r[p] && offset(shadow_tag_r[p]) > tag_t'(TAG_SPAN)) begin
        tag_legal = 1'b0;
      end
      if (shadow_valid_r[p] && offset(i_op_tag) <= offset(shadow_tag_r[p])) begin
        alloc_window = 1'b0;
      end
    end
    if (div_busy && offset(dut.u_reserve.div_tag_r) > tag_t'(TAG_SPAN)) begin
      tag_legal = 1'b0;
    end
    if (elem_busy && offset(dut.u_reserve.elem_tag_r) > tag_t'(TAG_SPAN)) begin
      tag_legal = 1'b0;
    end
    if (i_flush_valid && offset(i_flush_tag) > tag_t'(TAG_SPAN)) begin
      tag_legal = 1'b0;
    end
    if (i_op_valid && (offset(i_op_tag) > tag_t'(TAG_SPAN) || !alloc_window)) begin
      tag_legal = 1'b0;
    end
  end

  // a source or CB condition once met stays met while the head waits, because only issue
  // allocates the CB
  assign env_legal = (!env_ok_r || !head_valid || env_ok) && !(head_valid && !env_ok &&
                                                              env_wait_r >= AGE_W'(ENV_WAIT));

  // Requests only for an operation in flight, held until granted, passes only before the result.
  // An announcement comes once, after the passes and before any request, and the request rises
  // exactly ELEM_LEAD cycles after it.
  assign unit_legal = (!i_div_req || (div_busy && !div_flushed)) &&
                      (!i_elem_req || (elem_busy && !elem_flushed)) &&
                      (!i_borrow_req || (elem_busy && !elem_flushed && !i_elem_req &&
                                         pass_count_r < 2'(PASS_MAX) && !announced_r)) &&
                      (!i_elem_announce || (elem_busy && !elem_flushed && !announced_r &&
                                            !asked_r && !i_elem_req && !announce_live &&
                                            !i_borrow_req && !borrow_hold_r)) &&
                      (!(announce_left_r > 5'd1) || !i_elem_req) &&
                      (!(announce_left_r == 5'd1) || i_elem_req || elem_flushed) &&
                      (!div_hold_r || i_div_req || div_flushed) &&
                      (!elem_hold_r || i_elem_req || elem_flushed) &&
                      (!borrow_hold_r || i_borrow_req || elem_flushed);

  assign fair_legal = !(div_busy && !i_div_req && div_wait_r >= AGE_W'(UNIT_WAIT)) &&
                      !(elem_busy && !i_elem_req && elem_wait_r >= AGE_W'(UNIT_WAIT));

  // checked properties
  assign issue_legal = !alloc_valid || (shadow_valid_r[0] && alloc_tag == shadow_tag_r[0]);
  assign ready_legal = op_ready == (shadow_count != COUNT_W'(IQ_DEPTH));

  always_comb begin
    queue_legal  = 1'b1;
    shadow_legal = 1'b1;
    for (int p = 0; p < IQ_DEPTH; p++) begin
      if (entry_valid[p] != shadow_valid_r[p] ||
          (shadow_valid_r[p] && entry_tag[p] != shadow_tag_r[p])) begin
        queue_legal = 1'b0;
      end
      if (p > 0 && shadow_valid_r[p] &&
          !(shadow_valid_r[p-1] && offset(shadow_tag_r[p-1]) < offset(shadow_tag_r[p]))) begin
        shadow_legal = 1'b0;
      end
    end
  end

  assign head_legal = dut.head_valid_r == shadow_valid_r[0] &&
                      (!shadow_valid_r[0] ||
                       dut.head_entry_r == dut.iq_entry_r[dut.rd_ptr_r]) &&
                      (!dut.bid_busy_r || (dut.head_valid_r && dut.head_multi &&
                                           dut.bid_step_r <= dut.head_entry_r.bid_last));

  // the entry at position p issues at the latest when every entry ahead of it has, one cycle
  // later for the head registers to load, plus one head bound
  always_comb begin
    remaining[0] = AGE_W'(HEAD_BOUND) - head_wait_r;
    for (int p = 1; p < IQ_DEPTH; p++) begin
      remaining[p] = remaining[p-1] + AGE_W'(HEAD_BOUND + 1);
    end
    deadline_legal = 1'b1;
    for (int p = 0; p < IQ_DEPTH; p++) begin
      if (shadow_valid_r[p] && (age_r[p] > AGE_W'(ISSUE_BOUND) ||
                                age_r[p] + remaining[p] > AGE_W'(ISSUE_BOUND))) begin
        deadline_legal = 1'b0;
      end
    end
  end

  // a dispatch loads the head registers only when they are free
  assign load_legal = !dut.write_head || !dut.head_valid_r || dut.head_flushed;

  assign wait_legal = head_wait_r <= AGE_W'(HEAD_BOUND) && (head_valid || head_wait_r == '0);

  // The tables empty within the horizon after the last issue, apart from late results and
  // borrowed passes. These strengthen the head bound for induction.
  localparam int HORIZON = RSV_HORIZON;
  localparam int SINCE_MAX = HORIZON + HEAD_BOUND;
  localparam int SINCE_W = $clog2(SINCE_MAX + 1);
  localparam int ARRIVE_TOP = PIPE_BASE + ADD_LAT_D128 + 1;
  localparam int BORROW_OUT = 1 + MUL_LAT_D64;
  localparam int BIN_IN_TOP = PIPE_BASE + BIN_PASS_FIRST + BIN_PASSES;
  localparam int BIN_OUT_TOP = BIN_IN_TOP + MUL_LAT_D64;
  localparam int MUL_IN_TOP = BIN_IN_TOP > PIPE_BASE + 2 ? BIN_IN_TOP : PIPE_BASE + 2;
  localparam int MUL_OUT_TOP = BIN_OUT_TOP > PIPE_BASE + MUL_LAT_D128 + 1 ? BIN_OUT_TOP :
      PIPE_BASE + MUL_LAT_D128 + 1;
  localparam int REFUSE_MAX = MUL_OUT_TOP - BORROW_OUT - 1;
  localparam int PASS_IN_TOP = PIPE_BASE + ELEM_PASS_FIRST + 1 + ELEM_PASS_SLOTS;
  localparam int PASS_OUT_TOP = PIPE_BASE + ELEM_PASS_FIRST + BORROW_OUT + ELEM_PASS_SLOTS;
  localparam int COUNT_MAX = HORIZON - RND_LAT_D64 - 1;
  localparam int LATE_REACH = HORIZON - RND_LAT_D64;

  logic [SINCE_W-1:0] since_issue_r;
  logic [HORIZON-1:0] drained;
  logic               pipe_legal;
  logic               step_legal;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_issue_r <= SINCE_W'(SINCE_MAX);
    end else if (alloc_valid) begin
      since_issue_r <= SINCE_W'(1);
    end else if (since_issue_r != SINCE_W'(SINCE_MAX)) begin
      since_issue_r <= since_issue_r + 1'b1;
    end
  end

  // slots that the last issue could still reach
  always_comb begin
    for (int j = 0; j < HORIZON; j++) begin
      drained[j] = j + int'(since_issue_r) >= HORIZON;
    end
  end

  // every queued operation names a pipe, as an illegal one goes down the add pipe
  function automatic logic pipe_known(pipe_e pipe);
    return pipe inside {PIPE_ADD, PIPE_MUL, PIPE_DIV, PIPE_ELEM, PIPE_CVT, PIPE_BIN};
  endfunction

  always_comb begin
    pipe_legal = !head_valid || pipe_known(dut.head_entry_r.pipe);
    for (int i = 0; i < IQ_DEPTH; i++) begin
      if (dut.iq_valid_r[i] && !pipe_known(dut.iq_entry_r[i].pipe)) begin
        pipe_legal = 1'b0;
      end
    end
  end

  // Each of the at most two late operations in flight books once, so the slots that the last
  // issue cannot reach hold only the bookings counted here, and each unit has asked within its
  // window.
  logic [        1:0] late_since_r;
  logic [        2:0] refused_since_r;
  logic               div_open;
  logic               elem_open;
  logic               flight_legal;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || alloc_valid) begin
      late_since_r <= '0;
      refused_since_r <= '0;
    end else begin
      late_since_r <= late_since_r + 2'(|dut.u_reserve.late_entry) +
          2'(|dut.u_reserve.lead_entry);
      if (borrow_refused && refused_since_r != '1) begin
        refused_since_r <= refused_since_r + 1'b1;
      end
    end
  end

  assign div_open = div_busy && !dut.u_reserve.div_wait_r;
  assign elem_open = elem_busy && !dut.u_reserve.elem_wait_r;

  always_comb begin
    flight_legal = since_issue_r != '0 && since_issue_r <= SINCE_W'(SINCE_MAX) &&
        (!head_valid || head_wait_r == '0 || since_issue_r > SINCE_W'(head_wait_r) ||
         since_issue_r == SINCE_W'(SINCE_MAX)) &&
        int'(late_since_r) + int'(div_open) + int'(elem_open) <= 2 &&
        $countones(dut.u_reserve.entry_r & drained) <= int'(late_since_r) &&
        $countones(dut.u_reserve.exit_r & drained) <= int'(late_since_r) &&
        int'(refused_since_r) <= REFUSE_MAX && SINCE_W'(refused_since_r) < since_issue_r &&
        (!dut.u_reserve.div_wait_r || (div_busy && div_hold_r &&
                                       dut.u_reserve.div_count_r != '0 &&
                                       int'(dut.u_reserve.div_count_r) <= COUNT_MAX)) &&
        (!div_open || div_hold_r || int'(div_wait_r) + 1 >= int'(since_issue_r)) &&
        (!borrow_hold_r || int'(since_issue_r) <= REFUSE_MAX + 1) &&
        (!elem_open || elem_hold_r ||
         int'(elem_wait_r) + int'(refused_since_r) + 1 >= int'(since_issue_r));
    for (int j = 0; j < HORIZON; j++) begin
      if (dut.u_reserve.arrive_r[j] && j + int'(since_issue_r) >= ARRIVE_TOP) begin
        flight_legal = 1'b0;
      end
      if (dut.u_reserve.mul_in_r[j] && j >= 1 && j + int'(since_issue_r) >= MUL_IN_TOP) begin
        flight_legal = 1'b0;
      end
      if (dut.u_reserve.mul_out_r[j] && j >= BORROW_OUT &&
          j + int'(since_issue_r) >= MUL_OUT_TOP) begin
        flight_legal = 1'b0;
      end
      if (dut.u_reserve.pass_in_r[j] && j + int'(since_issue_r) >= PASS_IN_TOP) begin
        flight_legal = 1'b0;
      end
      if (dut.u_reserve.pass_out_r[j] && j + int'(since_issue_r) >= PASS_OUT_TOP) begin
        flight_legal = 1'b0;
      end
    end

    // A waiting elementary result holds its request or has it announced, and an announced pair
    // lies on the cycle of the request.
    if (dut.u_reserve.elem_wait_r && !(elem_busy && (elem_hold_r || announce_live) &&
                                       dut.u_reserve.elem_count_r != '0 &&
                                       int'(dut.u_reserve.elem_count_r) <= COUNT_MAX)) begin
      flight_legal = 1'b0;
    end
    if (dut.u_reserve.elem_wait_r && announce_live &&
        int'(dut.u_reserve.elem_count_r) != int'(announce_left_r)) begin
      flight_legal = 1'b0;
    end

    // counts of cycles without a request stop at the fairness bound
    if (int'(div_wait_r) > UNIT_WAIT || int'(elem_wait_r) > UNIT_WAIT) begin
      flight_legal = 1'b0;
    end

    // An announced result is requested at most ELEM_LEAD cycles later and asks for no pass
    // meanwhile, so its count of cycles without a request still covers the last issue.
    if (announce_left_r > 5'(ELEM_LEAD) || (elem_busy && announce_live &&
        int'(elem_wait_r) + int'(refused_since_r) + 1 < int'(since_issue_r))) begin
      flight_legal = 1'b0;
    end

    // A result that waits for a pair booked further out asked within UNIT_WAIT of the last issue,
    // and the pair lay within LATE_REACH of its request.
    if (dut.u_reserve.div_wait_r && div_hold_r &&
        int'(since_issue_r) + int'(dut.u_reserve.div_count_r) > UNIT_WAIT + LATE_REACH) begin
      flight_legal = 1'b0;
    end
    if (dut.u_reserve.elem_wait_r && elem_hold_r &&
        int'(since_issue_r) + int'(dut.u_reserve.elem_count_r) >
        int'(elem_wait_r) + int'(refused_since_r) + LATE_REACH) begin
      flight_legal = 1'b0;
    end
  end

  assign step_legal = (env_ok_r || env_wait_r == head_wait_r) &&
                      (!head_valid || !dut.head_multi || !env_ok_r || dut.bid_busy_r);
  assign bound_legal = !shadow_valid_r[0] || age_r[0] <= AGE_W'(ISSUE_BOUND);

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    if (!i_rst_n) begin
      assume (!i_op_valid && !i_flush_valid && !i_div_req && !i_elem_req && !i_borrow_req);
    end
    assume (tag_legal);
    assume (unit_legal);
    // The head task takes the queue invariants of the order task as given, and the bound task
    // takes the head bound, so that each induction stays short.
`ifdef ISSUE_HEAD_CHECK
    assume (env_legal);
    assume (fair_legal);
    if (!init_r && i_rst_n) begin
      assume (issue_legal && ready_legal && queue_legal && shadow_legal && head_legal);
    end
`endif
`ifdef ISSUE_BOUND_CHECK
    assume (env_legal);
    assume (fair_legal);
    if (!init_r && i_rst_n) begin
      assume (wait_legal);
    end
`endif
  end

  // Checked in the current cycle rather than at the clock edge, so that an induction of depth
  // one assumes them in the step it starts from.
  always_comb begin
    if (!init_r && i_rst_n) begin
`ifndef ISSUE_HEAD_CHECK
      f_issue_order : assert (issue_legal);
      f_ready : assert (ready_legal);
      f_queue : assert (queue_legal);
      f_shadow : assert (shadow_legal);
      f_head : assert (head_legal);
      f_load : assert (load_legal);
`endif
`ifdef ISSUE_HEAD_CHECK
      f_pipe : assert (pipe_legal);
      f_flight : assert (flight_legal);
      f_step : assert (step_legal);
      f_head_wait : assert (wait_legal);
`endif
`ifdef ISSUE_BOUND_CHECK
      f_deadline : assert (deadline_legal);
      f_issue_bound : assert (bound_legal);
`endif
    end
  end

  // reachability
  always_ff @(posedge i_clk) begin
    if (!init_r && i_rst_n) begin
      c_full : cover (shadow_count == COUNT_W'(IQ_DEPTH));
      c_flush_issue : cover (alloc_valid && i_flush_valid && keep_count == COUNT_W'(1));
      c_bid_issue : cover (alloc_valid && dut.bid_busy_r && dut.head_entry_r.bid_last == 2'd2);
      c_div_grant : cover (div_grant && elem_busy);
      c_late_stall : cover (dut.late_stall && head_valid && env_ok);
      c_bin_beside_elem : cover (alloc_valid && dut.head_entry_r.pipe == PIPE_BIN && elem_busy);
`ifdef ISSUE_HEAD_CHECK
      c_head_wait : cover (alloc_valid && head_wait_r > AGE_W'(ENV_WAIT + 2));
`endif
    end
  end
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // environment rules
  m_tag :
  assume property (tag_legal);
  m_unit :
  assume property (unit_legal);
  m_env :
  assume property (env_legal);
  m_fair :
  assume property (fair_legal);

  // dispatch order, exactly once or flushed
  a_issue_order :
  assert property (alloc_valid |-> issue_legal);
  a_ready :
  assert property (ready_legal);
  a_queue :
  assert property (queue_legal);
  a_shadow :
  assert property (shadow_legal);
  a_head :
  assert property (head_legal);
  a_load :
  assert property (load_legal);

  // issue bound
  a_pipe :
  assert property (pipe_legal);
  a_flight :
  assert property (flight_legal);
  a_step :
  assert property (step_legal);
  a_head_wait :
  assert property (wait_legal);
  a_deadline :
  assert property (deadline_legal);
  a_issue_bound :
  assert property (shadow_valid_r[0] |-> bound_legal);
`endif

endmodule
