module vdf_issue
  import vdf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // operation lane
    input  logic             i_op_valid,
    output logic             o_op_ready,
    input  logic [OPC_W-1:0] i_op_opcode,
    input  logic [FMT_W-1:0] i_op_format,
    input  logic [RND_W-1:0] i_op_round,
    input  reg_t             i_op_src_a,
    input  reg_t             i_op_src_b,
    input  reg_t             i_op_src_c,
    input  reg_t             i_op_dst,
    input  tag_t             i_op_tag,
    input  int_t             i_op_int,

    input logic i_flush_valid,
    input tag_t i_flush_tag,

    // memory lane and LSQ occupancy
    input logic      i_mem_valid,
    input logic      i_mem_store,
    input tag_t      i_mem_tag,
    input logic      i_lsq_ready,
    input lsq_idx_t  i_lsq_tail,
    input lsq_mask_t i_lsq_loads,

    // CB allocation
    input  logic    i_cb_room,
    input  cb_idx_t i_cb_tail,
    input  logic    i_cb_empty,
    input  logic    i_cb_status_busy,
    output logic    o_alloc_valid,
    output tag_t    o_alloc_tag,
    output logic    o_alloc_dst_en,
    output reg_t    o_alloc_dst,
    output kind_e   o_alloc_kind,
    input  int_t    i_status,

    // operand select
    output reg_t      [NUM_SRC-1:0] o_src_reg,
    output lsq_mask_t               o_src_older,
    input  data_t     [NUM_SRC-1:0] i_rf_data,
    input  sb_t       [NUM_SRC-1:0] i_cb_sb,
    input  sb_t       [NUM_SRC-1:0] i_lsq_sb,
    input  logic                    i_res_valid,
    // only the tag and data of the round output are bypassed
    /* verilator lint_off UNUSEDSIGNAL */
    input  res_t                    i_res,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    i_ld_valid,
    input  tag_t                    i_ld_tag,
    input  data_t                   i_ld_data,

    // to vdf_unpack
    output logic                  o_iss_valid,
    output ctl_t                  o_iss_ctl,
    output data_t [  NUM_SRC-1:0] o_iss_opnd,
    output logic                  o_iss_bid_en,
    output logic  [BID_SEL_W-1:0] o_iss_bid_sel,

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

  localparam int PTR_W = $clog2(IQ_DEPTH);

  // source slots
  localparam int SRC_B = 1;
  localparam int SRC_C = 2;

  // issue queue and head copy
  logic      [ IQ_DEPTH-1:0] iq_valid_r;
  iq_entry_t                 iq_entry_r     [IQ_DEPTH];
  logic      [    PTR_W-1:0] rd_ptr_r;
  logic                      head_valid_r;
  iq_entry_t                 head_entry_r;
  logic                      op_ready_r;

  // dispatch decode
  opcode_e                   in_op;
  logic                      in_illegal;
  logic      [  NUM_SRC-1:0] in_used;
  logic                      in_wide_bid;
  logic                      in_int_bid;
  logic      [BID_SEL_W-1:0] in_bid_last;
  logic                      in_same_load;
  lsq_mask_t                 in_older_loads;
  iq_entry_t                 in_entry;
  logic                      in_flushed;
  logic                      accept;

  // queue update
  logic      [ IQ_DEPTH-1:0] kept;
  logic      [      PTR_W:0] kept_count;
  logic      [    PTR_W-1:0] wr_ptr;
  logic      [    PTR_W-1:0] next_ptr;
  logic      [ IQ_DEPTH-1:0] write_onehot;
  logic      [ IQ_DEPTH-1:0] issue_onehot;
  logic      [ IQ_DEPTH-1:0] valid_nxt;
  logic                      write_head;
  logic                      write_next;
  logic                      next_valid;
  iq_entry_t                 next_entry;
  iq_entry_t                 entry_held     [IQ_DEPTH];

  // operand select
  logic      [  NUM_SRC-1:0] src_ready;
  data_t     [  NUM_SRC-1:0] src_data;
  logic                      sources_ready;

  // issue control
  logic                      head_flushed;
  logic                      head_multi;
  logic                      head_free;
  logic      [   HOLD_W-1:0] head_hold;
  logic                      late_stall;
  logic                      bid_busy_r;
  logic      [BID_SEL_W-1:0] bid_step_r;
  logic                      bid_start;
  logic                      bid_pre;
  logic                      final_cycle;
  logic                      issue_ok;
  logic                      issue_fire;
  ctl_t                      head_ctl;

  // issue register
  logic                      iss_valid_r;
  ctl_t                      iss_ctl_r;
  data_t     [  NUM_SRC-1:0] iss_opnd_r;
  logic                      iss_bid_en_r;
  logic      [BID_SEL_W-1:0] iss_bid_sel_r;

  // decode at dispatch
  assign in_op = opcode_e'(i_op_opcode);

  always_comb begin
    in_illegal = !op_legal(i_op_opcode) || !op_fmt_legal(in_op, i_op_format) || !rmode_legal(
        i_op_round) || (in_op == OP_SR_WRITE && i_op_int[SR_RMODE_LSB+:RND_W] > RND_W'(RM_ZERO));
    in_used = in_illegal ? '0 : op_sources(in_op);
    in_wide_bid = !in_illegal && i_op_format[FMT_D128_BIT] && i_op_format[FMT_BID_BIT] &&
        in_used != '0;
    in_int_bid = !in_illegal &&
        (in_op == OP_CVT_FROM_S64 || in_op == OP_CVT_FROM_U64 || in_op == OP_CVT_FROM_B64);
    if (in_wide_bid && in_used[SRC_C]) begin
      in_bid_last = BID_SEL_W'(SRC_C);
    end else if (in_wide_bid && in_used[SRC_B]) begin
      in_bid_last = BID_SEL_W'(SRC_B);
    end else begin
      in_bid_last = '0;
    end
  end

  // LSQ loads older than the operation
  // A load flushed in this cycle is never older than an operation that the flush keeps, so the
  // memory lane is taken without its flush check.
  always_comb begin
    in_same_load   = i_mem_valid && i_lsq_ready && !i_mem_store && tag_older(i_mem_tag, i_op_tag);
    in_older_loads = i_lsq_loads;
    if (in_same_load) begin
      in_older_loads[i_lsq_tail] = 1'b1;
    end
  end

  always_comb begin
    in_entry.tag = i_op_tag;
    in_entry.op = in_op;
    in_entry.round = i_op_round;
    in_entry.src = {i_op_src_c, i_op_src_b, i_op_src_a};
    in_entry.dst = i_op_dst;
    in_entry.imm = i_op_int;
    in_entry.used = in_used;
    in_entry.illegal = in_illegal;
    in_entry.d128 = !in_illegal && op_d128(in_op, i_op_format);
    in_entry.bid = !in_illegal && op_bid(in_op, i_op_format);
    in_entry.src_d128 = !in_illegal && i_op_format[FMT_D128_BIT];
    in_entry.src_bid = !in_illegal && i_op_format[FMT_BID_BIT];
    in_entry.status = !in_illegal && (in_op == OP_SR_READ || in_op == OP_SR_WRITE);
    in_entry.dst_en = !in_illegal && op_writes_dst(in_op);
    in_entry.kind = in_illegal ? KIND_NONE : op_kind(in_op);
    in_entry.pipe = in_illegal ? PIPE_ADD : op_pipe(in_op);
    in_entry.bid_en = in_wide_bid || in_int_bid;
    in_entry.bid_last = in_bid_last;
    in_entry.older_loads = in_older_loads;
  end

  assign in_flushed = flushed(i_flush_valid, i_flush_tag, i_op_tag);
  assign accept = i_op_valid && op_ready_r && !in_flushed;

  // flush truncates at first younger
  always_comb begin
    kept_count = '0;
    for (int i = 0; i < IQ_DEPTH; i++) begin
      kept[i] = iq_valid_r[i] && !flushed(i_flush_valid, i_flush_tag, iq_entry_r[i].tag);
      kept_count = kept_count + (PTR_W + 1)'(kept[i]);
    end
  end

  assign wr_ptr = rd_ptr_r + PTR_W'(kept_count);
  assign next_ptr = rd_ptr_r + 1'b1;
  assign write_onehot = accept ? IQ_DEPTH'(1) << wr_ptr : '0;
  assign issue_onehot = issue_fire ? IQ_DEPTH'(1) << rd_ptr_r : '0;
  assign valid_nxt = (kept & ~issue_onehot) | write_onehot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iq_valid_r <= '0;
      rd_ptr_r   <= '0;
      op_ready_r <= 1'b1;
    end else begin
      iq_valid_r <= valid_nxt;
      op_ready_r <= valid_nxt != '1;
      if (issue_fire) begin
        rd_ptr_r <= next_ptr;
      end
    end
  end

  assign o_op_ready = op_ready_r && i_rst_n;

  // pointers wrap by overflow
  if (IQ_DEPTH != 2 ** PTR_W) begin : g_depth_check
    $error("IQ_DEPTH must be a power of two");
  end

  // The LSQ load vector is registered, so a freed load leaves the sets one cycle after it is
  // freed. That is no later than the cycle its entry is reused, and the LSQ ignores it meanwhile.
  function automatic iq_entry_t clear_freed(iq_entry_t entry, lsq_mask_t loads);
    clear_freed = entry;
    clear_freed.older_loads = entry.older_loads & loads;
  endfunction

  always_comb begin
    for (int i = 0; i < IQ_DEPTH; i++) begin
      entry_held[i] = clear_freed(iq_entry_r[i], i_lsq_loads);
    end
  end

  for (genvar i = 0; i < IQ_DEPTH; i++) begin : g_entry
    always_ff @(posedge i_clk) begin
      if (write_onehot[i]) begin
        iq_entry_r[i] <= in_entry;
      end else begin
        iq_entry_r[i] <= entry_held[i];
      end
    end
  end

  // The head registers follow the entry at the read pointer. Both candidates
  // are ready early, so the late issue decision only picks between them.
  assign write_head = accept && wr_ptr == rd_ptr_r;
  assign write_next = accept && wr_ptr == next_ptr;
  assign next_valid = kept[next_ptr] || write_next;
  assign next_entry = write_next ? in_entry : entry_held[next_ptr];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
    end else if (issue_fire) begin
      head_valid_r <= next_valid;
    end else begin
      head_valid_r <= (head_valid_r && !head_flushed) || write_head;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_fire) begin
      head_entry_r <= next_entry;
    end else if (write_head) begin
      head_entry_r <= in_entry;
    end else begin
      head_entry_r <= clear_freed(head_entry_r, i_lsq_loads);
    end
  end

  // operand select
  assign o_src_reg   = head_entry_r.src;
  assign o_src_older = head_entry_r.older_loads;

  for (genvar k = 0; k < NUM_SRC; k++) begin : g_src
    vdf_operand_select u_select (
        .i_cb_hit   (i_cb_sb[k].hit),
        .i_cb_done  (i_cb_sb[k].done),
        .i_cb_tag   (i_cb_sb[k].tag),
        .i_cb_data  (i_cb_sb[k].data),
        .i_lsq_hit  (i_lsq_sb[k].hit),
        .i_lsq_done (i_lsq_sb[k].done),
        .i_lsq_tag  (i_lsq_sb[k].tag),
        .i_lsq_wide (i_lsq_sb[k].wide),
        .i_lsq_data (i_lsq_sb[k].data),
        .i_rf_data  (i_rf_data[k]),
        .i_res_valid(i_res_valid),
        .i_res_tag  (i_res.tag),
        .i_res_data (i_res.data),
        .i_ld_valid (i_ld_valid),
        .i_ld_tag   (i_ld_tag),
        .i_ld_data  (i_ld_data),
        .o_ready    (src_ready[k]),
        .o_data     (src_data[k])
    );
  end

  assign sources_ready = &(src_ready | ~head_entry_r.used);

  // reservation bookings
  vdf_reserve u_reserve (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush_valid  (i_flush_valid),
      .i_flush_tag    (i_flush_tag),
      .i_head_pipe    (head_entry_r.pipe),
      .i_head_op      (head_entry_r.op),
      .i_head_d128    (head_entry_r.d128),
      .o_head_free    (head_free),
      .o_head_hold    (head_hold),
      .o_late_stall   (late_stall),
      .i_issue        (issue_fire),
      .i_issue_tag    (head_entry_r.tag),
      .i_div_req      (i_div_req),
      .i_div_d128     (i_div_d128),
      .o_div_grant    (o_div_grant),
      .i_elem_announce(i_elem_announce),
      .i_elem_req     (i_elem_req),
      .i_elem_d128    (i_elem_d128),
      .o_elem_grant   (o_elem_grant),
      .i_borrow_req   (i_borrow_req),
      .o_borrow_grant (o_borrow_grant)
  );

  // issue decision
  assign head_flushed = flushed(i_flush_valid, i_flush_tag, head_entry_r.tag);
  assign head_multi = head_entry_r.bid_last != '0;

  // A decimal128 BID operation with several sources takes its operands in the
  // first cycle and feeds the shared converter one source per cycle, so only
  // the last cycle checks the CB and the bookings.
  assign bid_start = head_valid_r && head_multi && !bid_busy_r && sources_ready && !head_flushed;
  assign bid_pre = bid_busy_r && bid_step_r != head_entry_r.bid_last;
  assign final_cycle = bid_busy_r ? !bid_pre : head_valid_r && !head_multi && sources_ready;

  assign issue_ok = i_cb_room && !i_cb_status_busy && (!head_entry_r.status || i_cb_empty) &&
                    head_free && !late_stall && !head_flushed;
  assign issue_fire = final_cycle && issue_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bid_busy_r <= 1'b0;
      bid_step_r <= '0;
    end else if (head_flushed) begin
      bid_busy_r <= 1'b0;
      bid_step_r <= '0;
    end else if (bid_start) begin
      bid_busy_r <= 1'b1;
      bid_step_r <= BID_SEL_W'(1);
    end else if (bid_pre) begin
      bid_step_r <= bid_step_r + 1'b1;
    end else if (issue_fire) begin
      bid_busy_r <= 1'b0;
      bid_step_r <= '0;
    end
  end

  // control record of the head
  always_comb begin
    head_ctl.tag = head_entry_r.tag;
    head_ctl.cb_idx = i_cb_tail;
    head_ctl.op = head_entry_r.op;
    head_ctl.d128 = head_entry_r.d128;
    head_ctl.bid = head_entry_r.bid;
    head_ctl.src_d128 = head_entry_r.src_d128;
    head_ctl.src_bid = head_entry_r.src_bid;
    head_ctl.rmode = rmode_e'(head_entry_r.round);
    if (head_entry_r.round == RM_DYNAMIC) begin
      head_ctl.rmode = rmode_e'(i_status[SR_RMODE_LSB+:RND_W]);
    end
    head_ctl.dst_en = head_entry_r.dst_en;
    head_ctl.dst = head_entry_r.dst;
    head_ctl.imm = head_entry_r.imm;
    if (head_entry_r.status && head_entry_r.op == OP_SR_READ) begin
      head_ctl.imm = i_status;
    end
    head_ctl.hold = head_hold;
    head_ctl.illegal = head_entry_r.illegal;
  end

  // CB allocation
  assign o_alloc_valid  = issue_fire;
  assign o_alloc_tag    = head_entry_r.tag;
  assign o_alloc_dst_en = head_entry_r.dst_en;
  assign o_alloc_dst    = head_entry_r.dst;
  assign o_alloc_kind   = head_entry_r.kind;

  // issue register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iss_valid_r   <= 1'b0;
      iss_bid_en_r  <= 1'b0;
      iss_bid_sel_r <= '0;
    end else begin
      iss_valid_r <= issue_fire;
      iss_bid_en_r  <= bid_start || (bid_pre && !head_flushed) || (issue_fire && head_entry_r.bid_en);
      iss_bid_sel_r <= bid_busy_r ? bid_step_r : '0;
    end
  end

  // operands held during conversion
  always_ff @(posedge i_clk) begin
    iss_ctl_r <= head_ctl;
    if (!bid_busy_r) begin
      iss_opnd_r <= src_data;
    end
  end

  assign o_iss_valid   = iss_valid_r;
  assign o_iss_ctl     = iss_ctl_r;
  assign o_iss_opnd    = iss_opnd_r;
  assign o_iss_bid_en  = iss_bid_en_r;
  assign o_iss_bid_sel = iss_bid_sel_r;

`ifndef SYNTHESIS
  // occupancy from the read pointer
  logic [IQ_DEPTH-1:0] valid_rotated;
  assign valid_rotated = (iq_valid_r >> rd_ptr_r) | (iq_valid_r << (IQ_DEPTH - int'(rd_ptr_r)));

  a_iq_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (valid_rotated & (valid_rotated + 1'b1)) == '0);
  a_iq_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid_r == iq_valid_r[rd_ptr_r] &&
    (!head_valid_r || head_entry_r == iq_entry_r[rd_ptr_r]));
  a_iq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) op_ready_r |-> iq_valid_r != '1);
  a_iq_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !kept[wr_ptr]);

  // allocation rules
  a_alloc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_valid |-> i_cb_room);
  a_alloc_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_valid |-> head_valid_r);
  a_alloc_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_valid |-> !head_flushed);
  a_alloc_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_valid |-> !i_cb_status_busy && (!head_entry_r.status || i_cb_empty));
  a_alloc_illegal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_alloc_valid && head_entry_r.illegal) |-> o_alloc_kind == KIND_NONE && !o_alloc_dst_en);

  // issue register follows allocation
  a_issue_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_valid |=> o_iss_valid);
  a_issue_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_iss_valid |-> $past(o_alloc_valid));

  // converter steps in order
  a_bid_sources :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid_r |-> (head_entry_r.used & (head_entry_r.used + 1'b1)) == '0);
  a_bid_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bid_busy_r |-> head_valid_r && head_multi && bid_step_r <= head_entry_r.bid_last);
  a_bid_started_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (issue_fire && !bid_busy_r) |-> sources_ready && !head_multi);

  // older-load sets against the LSQ tags that the memory lane wrote
  tag_t      lsq_tag_r      [LSQ_DEPTH];
  lsq_mask_t loads_before_r;

  always_ff @(posedge i_clk) begin
    loads_before_r <= i_lsq_loads;
    if (i_mem_valid && i_lsq_ready && !flushed(i_flush_valid, i_flush_tag, i_mem_tag)) begin
      lsq_tag_r[i_lsq_tail] <= i_mem_tag;
    end
  end

  for (genvar e = 0; e < IQ_DEPTH; e++) begin : g_older_check
    lsq_mask_t tag_ahead;

    always_comb begin
      for (int i = 0; i < LSQ_DEPTH; i++) begin
        tag_ahead[i] = tag_older(lsq_tag_r[i], iq_entry_r[e].tag);
      end
    end

    // every held load older than the entry, and no younger one
    a_older_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      iq_valid_r[e] |-> ((iq_entry_r[e].older_loads ^ tag_ahead) & i_lsq_loads) == '0);

    // a bit outlives its load by one cycle at most
    a_older_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      iq_valid_r[e] |-> (iq_entry_r[e].older_loads & ~(i_lsq_loads | loads_before_r)) == '0);
  end
`endif

endmodule
