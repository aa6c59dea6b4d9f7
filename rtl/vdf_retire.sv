module vdf_retire
  import vdf_pkg::*;
#(
    parameter int CB_ENTRIES = CB_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush_valid,
    input tag_t i_flush_tag,

    // allocation at issue
    input  logic    i_alloc_valid,
    input  tag_t    i_alloc_tag,
    input  logic    i_alloc_dst_en,
    input  reg_t    i_alloc_dst,
    input  kind_e   i_alloc_kind,
    output logic    o_cb_room,
    output cb_idx_t o_cb_tail,
    output logic    o_cb_empty,
    output logic    o_cb_status_busy,

    // result write from vdf_round
    input logic i_res_valid,
    input res_t i_res,

    // operand sources
    input  reg_t  [NUM_SRC-1:0] i_src_reg,
    output data_t [NUM_SRC-1:0] o_rf_data,
    output sb_t   [NUM_SRC-1:0] o_cb_sb,

    // commit requests
    input logic [NUM_CMT-1:0] i_cmt_valid,
    input tag_t [NUM_CMT-1:0] i_cmt_tag,
    input lsq_head_t [NUM_CMT-1:0] i_lsq_head,
    output logic [NUM_CMT-1:0] o_lsq_commit,
    output data_t [NUM_CMT-1:0] o_lsq_store_data,

    // status register and traps
    output int_t                 o_status,
    output flags_t               o_trap_enables,
    output logic                 o_trap_valid,
    output tag_t                 o_trap_tag,
    output logic   [CAUSE_W-1:0] o_trap_cause
);

  localparam int PTR_W = $clog2(CB_ENTRIES);
  localparam int COUNT_W = $clog2(CB_ENTRIES + 1);

  // entry state
  logic      [CB_ENTRIES-1:0] valid_r;
  logic      [CB_ENTRIES-1:0] valid_nxt;
  logic      [CB_ENTRIES-1:0] done_r;
  logic      [CB_ENTRIES-1:0] done_nxt;
  logic      [CB_ENTRIES-1:0] status_kind_r;
  logic      [CB_ENTRIES-1:0] dst_en_r;
  logic      [CB_ENTRIES-1:0] trap_r;
  tag_t                       tag_r                [CB_ENTRIES];
  reg_t                       dst_r                [CB_ENTRIES];
  kind_e                      kind_r               [CB_ENTRIES];
  data_t                      data_r               [CB_ENTRIES];
  flags_t                     flags_r              [CB_ENTRIES];
  logic      [   CAUSE_W-1:0] cause_r              [CB_ENTRIES];

  // pointers and occupancy
  logic      [     PTR_W-1:0] head_r;
  logic      [     PTR_W-1:0] head_nxt;
  logic      [     PTR_W-1:0] tail_r;
  logic      [     PTR_W-1:0] tail_nxt;
  logic      [   COUNT_W-1:0] count_r;
  logic      [   COUNT_W-1:0] count_nxt;
  logic                       room_r;
  logic                       empty_r;
  logic                       status_busy_r;
  logic                       status_busy_nxt;

  // allocation, result write and flush
  logic                       flush_alloc;
  logic                       alloc_ok;
  logic                       res_ok;
  logic      [     PTR_W-1:0] res_idx;
  logic      [CB_ENTRIES-1:0] kill;
  logic      [CB_ENTRIES-1:0] pop;
  logic      [   COUNT_W-1:0] kill_count;

  // scoreboard search
  logic      [CB_ENTRIES-1:0] writes;
  logic      [CB_ENTRIES-1:0] younger              [CB_ENTRIES];
  logic      [CB_ENTRIES-1:0] latest;
  logic      [CB_ENTRIES-1:0] sb_pick              [   NUM_SRC];

  // the two oldest CB entries
  logic      [     PTR_W-1:0] slot_idx             [   NUM_CMT];
  logic      [   NUM_CMT-1:0] slot_ready;
  tag_t      [   NUM_CMT-1:0] slot_tag;
  logic      [   NUM_CMT-1:0] slot_trap;
  logic      [   NUM_CMT-1:0] slot_write;
  reg_t      [   NUM_CMT-1:0] slot_dst;
  kind_e                      slot_kind            [   NUM_CMT];
  data_t     [   NUM_CMT-1:0] slot_data;
  flags_t    [   NUM_CMT-1:0] slot_flags;
  logic      [   CAUSE_W-1:0] slot_cause           [   NUM_CMT];

  // commit lanes
  logic      [   NUM_CMT-1:0] cmt_valid;
  logic      [   NUM_CMT-1:0] lsq_ready;
  logic                       cb_match0;
  logic                       lsq_match0;
  logic                       cb_match1_after_cb;
  logic                       cb_match1_after_lsq;
  logic                       lsq_match1_after_cb;
  logic                       lsq_match1_after_lsq;
  logic      [   NUM_CMT-1:0] lane_slot;
  logic      [   NUM_CMT-1:0] cb_hit;
  logic      [   NUM_CMT-1:0] lsq_hit;
  logic      [   NUM_CMT-1:0] lane_trap;
  logic                       lane1_open;
  lsq_head_t                  lane_lsq             [   NUM_CMT];
  logic      [   NUM_CMT-1:0] cb_write;
  logic      [   NUM_CMT-1:0] lsq_write;
  logic      [   NUM_CMT-1:0] wr_en;
  reg_t      [   NUM_CMT-1:0] wr_addr;
  data_t     [   NUM_CMT-1:0] wr_data;
  data_t     [   NUM_CMT-1:0] st_rd_data;
  reg_t      [   NUM_CMT-1:0] st_addr;
  logic      [   NUM_CMT-1:0] st_cb_same;
  logic      [   NUM_CMT-1:0] st_from_cb;
  logic      [   NUM_CMT-1:0] st_from_lsq;
  logic                       pop_head;
  logic                       pop_next;

  // status register and trap report
  int_t                       status_r;
  int_t                       status_nxt;
  logic                       trap_valid_r;
  tag_t                       trap_tag_r;
  logic      [   CAUSE_W-1:0] trap_cause_r;

  // allocation, result write and flush
  assign flush_alloc = flushed(i_flush_valid, i_flush_tag, i_alloc_tag);
  assign alloc_ok = i_alloc_valid && room_r && !flush_alloc;
  assign res_ok = i_res_valid && !flushed(i_flush_valid, i_flush_tag, i_res.tag);
  assign res_idx = i_res.cb_idx[PTR_W-1:0];

  always_comb begin
    kill_count = '0;
    for (int i = 0; i < CB_ENTRIES; i++) begin
      kill[i] = valid_r[i] && flushed(i_flush_valid, i_flush_tag, tag_r[i]);
      kill_count = kill_count + COUNT_W'(kill[i]);
    end
  end

  // commits are ignored in reset because the register file is not reset
  assign cmt_valid   = i_cmt_valid & {NUM_CMT{i_rst_n}};

  // head entries read early
  assign slot_idx[0] = head_r;
  assign slot_idx[1] = head_r + 1'b1;

  for (genvar s = 0; s < NUM_CMT; s++) begin : g_slot
    assign slot_ready[s] = valid_r[slot_idx[s]] && done_r[slot_idx[s]];
    assign slot_tag[s] = tag_r[slot_idx[s]];
    assign slot_trap[s] = trap_r[slot_idx[s]];
    assign slot_dst[s] = dst_r[slot_idx[s]];
    assign slot_kind[s] = kind_r[slot_idx[s]];
    assign slot_data[s] = data_r[slot_idx[s]];
    assign slot_flags[s] = flags_r[slot_idx[s]];
    assign slot_cause[s] = cause_r[slot_idx[s]];
    assign slot_write[s] = !slot_trap[s] && dst_en_r[slot_idx[s]] &&
                           (slot_kind[s] == KIND_DEC || slot_kind[s] == KIND_PACKED);
    assign lsq_ready[s] = i_lsq_head[s].valid && (i_lsq_head[s].store || i_lsq_head[s].done);
  end

  // tag compares
  // every pairing of lane and head is compared in parallel, and lane 0 only picks the result,
  // to keep the commit tags off the entry multiplexers
  assign cb_match0 = slot_ready[0] && slot_tag[0] == i_cmt_tag[0];
  assign lsq_match0 = lsq_ready[0] && i_lsq_head[0].tag == i_cmt_tag[0];
  assign cb_match1_after_cb = slot_ready[1] && slot_tag[1] == i_cmt_tag[1];
  assign cb_match1_after_lsq = slot_ready[0] && slot_tag[0] == i_cmt_tag[1];
  assign lsq_match1_after_cb = lsq_ready[0] && i_lsq_head[0].tag == i_cmt_tag[1];
  assign lsq_match1_after_lsq = lsq_ready[1] && i_lsq_head[1].tag == i_cmt_tag[1];

  // lane 0 head choice
  assign cb_hit[0] = cmt_valid[0] && cb_match0;
  assign lsq_hit[0] = cmt_valid[0] && !cb_match0 && lsq_match0;
  assign lane_slot[0] = 1'b0;
  assign lane_lsq[0] = i_lsq_head[0];

  // lane 1 takes the rest
  assign lane_slot[1] = cb_hit[0];
  assign lane_lsq[1] = lsq_hit[0] ? i_lsq_head[1] : i_lsq_head[0];
  assign lane1_open = cmt_valid[1] && (cb_hit[0] || lsq_hit[0]) && !lane_trap[0];

  assign cb_hit[1] = lane1_open && (cb_hit[0] ? cb_match1_after_cb : cb_match1_after_lsq);
  assign lsq_hit[1] = lane1_open && !cb_hit[1] &&
                      (cb_hit[0] ? lsq_match1_after_cb : lsq_match1_after_lsq);

  // register writes
  for (genvar k = 0; k < NUM_CMT; k++) begin : g_lane
    assign lane_trap[k] = cb_hit[k] && slot_trap[lane_slot[k]];
    assign cb_write[k] = cb_hit[k] && slot_write[lane_slot[k]];
    assign lsq_write[k] = lsq_hit[k] && !lane_lsq[k].store;
    assign wr_en[k] = cb_write[k] || lsq_write[k];
    assign wr_addr[k] = cb_hit[k] ? slot_dst[lane_slot[k]] : lane_lsq[k].register_index;
    assign wr_data[k] = cb_hit[k] ? slot_data[lane_slot[k]] : lane_lsq[k].data;
  end

  // LSQ commit pattern
  assign o_lsq_commit[0] = lsq_hit[0] || lsq_hit[1];
  assign o_lsq_commit[1] = lsq_hit[0] && lsq_hit[1];

  // store data
  // only a store in lane 1 takes the lane 0 write, because a lane 1 write is younger than a
  // store in lane 0. A load in lane 0 can only be followed by LSQ head 1.
  for (genvar p = 0; p < NUM_CMT; p++) begin : g_store
    assign st_addr[p] = i_lsq_head[p].register_index;
    assign st_cb_same[p] = slot_dst[0] == st_addr[p];
    assign st_from_cb[p] = cb_write[0] && st_cb_same[p];
  end

  assign st_from_lsq[0] = 1'b0;
  assign st_from_lsq[1] = lsq_write[0] && i_lsq_head[0].register_index == st_addr[1];

  for (genvar p = 0; p < NUM_CMT; p++) begin : g_store_data
    always_comb begin
      if (st_from_cb[p]) begin
        o_lsq_store_data[p] = slot_data[0];
      end else if (st_from_lsq[p]) begin
        o_lsq_store_data[p] = i_lsq_head[0].data;
      end else begin
        o_lsq_store_data[p] = st_rd_data[p];
      end
      if (!i_lsq_head[p].wide) begin
        o_lsq_store_data[p][DATA_W-1:INT_W] = '0;
      end
    end
  end

  vdf_regfile u_regfile (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_rd_addr(i_src_reg),
      .o_rd_data(o_rf_data),
      .i_st_addr(st_addr),
      .o_st_data(st_rd_data)
  );

  // status register, younger lane last
  always_comb begin
    status_nxt = status_r;
    for (int k = 0; k < NUM_CMT; k++) begin
      if (cb_hit[k]) begin
        if (slot_trap[lane_slot[k]]) begin
          status_nxt[SR_CAUSE_LSB+:CAUSE_W] = slot_cause[lane_slot[k]];
          status_nxt[SR_TAG_LSB+:TAG_W] = slot_tag[lane_slot[k]];
        end else if (slot_kind[lane_slot[k]] == KIND_STATUS) begin
          status_nxt = slot_data[lane_slot[k]][INT_W-1:0] & SR_MASK;
        end else begin
          status_nxt[SR_FLAGS_LSB+:FLAG_W] = status_nxt[SR_FLAGS_LSB+:FLAG_W] |
                                             slot_flags[lane_slot[k]];
        end
      end
    end
  end

  // CB head pops
  assign pop_head = cb_hit[0] || cb_hit[1];
  assign pop_next = cb_hit[0] && cb_hit[1];

  always_comb begin
    for (int i = 0; i < CB_ENTRIES; i++) begin
      pop[i] = (pop_head && slot_idx[0] == PTR_W'(i)) || (pop_next && slot_idx[1] == PTR_W'(i));
      valid_nxt[i] = valid_r[i] && !kill[i] && !pop[i];
      done_nxt[i] = done_r[i] || (res_ok && res_idx == PTR_W'(i));
      if (alloc_ok && tail_r == PTR_W'(i)) begin
        valid_nxt[i] = 1'b1;
        done_nxt[i]  = 1'b0;
      end
    end
  end

  // tail steps back on flush
  assign head_nxt = head_r + PTR_W'(cb_hit[0]) + PTR_W'(cb_hit[1]);
  assign tail_nxt = tail_r + PTR_W'(alloc_ok) - PTR_W'(kill_count);
  assign count_nxt = count_r + COUNT_W'(alloc_ok) - kill_count - COUNT_W'(cb_hit[0]) -
                     COUNT_W'(cb_hit[1]);
  assign status_busy_nxt = |(valid_r & ~kill & ~pop & status_kind_r) ||
                           (alloc_ok && i_alloc_kind == KIND_STATUS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      done_r <= '0;
      head_r <= '0;
      tail_r <= '0;
      count_r <= '0;
      room_r <= 1'b1;
      empty_r <= 1'b1;
      status_busy_r <= 1'b0;
      status_r <= SR_RESET;
      trap_valid_r <= 1'b0;
      trap_tag_r <= '0;
      trap_cause_r <= '0;
    end else begin
      valid_r <= valid_nxt;
      done_r <= done_nxt;
      head_r <= head_nxt;
      tail_r <= tail_nxt;
      count_r <= count_nxt;
      room_r <= count_nxt != COUNT_W'(CB_ENTRIES);
      empty_r <= count_nxt == '0;
      status_busy_r <= status_busy_nxt;
      status_r <= status_nxt;
      trap_valid_r <= lane_trap[0] || lane_trap[1];
      if (lane_trap[0]) begin
        trap_tag_r   <= slot_tag[0];
        trap_cause_r <= slot_cause[0];
      end else if (lane_trap[1]) begin
        trap_tag_r   <= slot_tag[lane_slot[1]];
        trap_cause_r <= slot_cause[lane_slot[1]];
      end
    end
  end

  // entry payload, not reset
  always_ff @(posedge i_clk) begin
    if (alloc_ok) begin
      tag_r[tail_r] <= i_alloc_tag;
      dst_en_r[tail_r] <= i_alloc_dst_en;
      dst_r[tail_r] <= i_alloc_dst;
      kind_r[tail_r] <= i_alloc_kind;
      status_kind_r[tail_r] <= i_alloc_kind == KIND_STATUS;
    end
    if (res_ok) begin
      data_r[res_idx]  <= i_res.data;
      flags_r[res_idx] <= i_res.flags;
      trap_r[res_idx]  <= i_res.trap;
      cause_r[res_idx] <= i_res.cause;
    end
  end

  // youngest writer of each source
  // The order of the entries follows from the tail register, and the youngest writer of each register
  // depends on registers alone, so the lookup path holds only one register compare and the multiplexer.
  always_comb begin
    for (int i = 0; i < CB_ENTRIES; i++) begin
      writes[i] = valid_r[i] && dst_en_r[i];
    end
    for (int i = 0; i < CB_ENTRIES; i++) begin
      latest[i] = writes[i];
      for (int j = 0; j < CB_ENTRIES; j++) begin
        younger[i][j] = PTR_W'(PTR_W'(j) - tail_r) > PTR_W'(PTR_W'(i) - tail_r);
        if (writes[j] && younger[i][j] && dst_r[j] == dst_r[i]) begin
          latest[i] = 1'b0;
        end
      end
    end
  end

  for (genvar k = 0; k < NUM_SRC; k++) begin : g_sb
    always_comb begin
      for (int i = 0; i < CB_ENTRIES; i++) begin
        sb_pick[k][i] = latest[i] && dst_r[i] == i_src_reg[k];
      end
    end

    always_comb begin
      o_cb_sb[k] = '0;
      o_cb_sb[k].hit = |sb_pick[k];
      o_cb_sb[k].wide = 1'b1;
      for (int i = 0; i < CB_ENTRIES; i++) begin
        if (sb_pick[k][i]) begin
          o_cb_sb[k].done = o_cb_sb[k].done | done_r[i];
          o_cb_sb[k].tag  = o_cb_sb[k].tag | tag_r[i];
          o_cb_sb[k].data = o_cb_sb[k].data | data_r[i];
        end
      end
    end
  end

  // module outputs
  assign o_cb_room = room_r;
  assign o_cb_tail = cb_idx_t'(tail_r);
  assign o_cb_empty = empty_r;
  assign o_cb_status_busy = status_busy_r;
  assign o_status = status_r;
  assign o_trap_enables = status_r[SR_ENABLES_LSB+:FLAG_W];
  assign o_trap_valid = trap_valid_r;
  assign o_trap_tag = trap_tag_r;
  assign o_trap_cause = trap_cause_r;

`ifndef SYNTHESIS
  initial begin
    if (CB_ENTRIES < 2 || (CB_ENTRIES & (CB_ENTRIES - 1)) != 0 || PTR_W > CB_IDX_W) begin
      $error("CB_ENTRIES must be a power of two from 2 to %0d", CB_DEPTH);
    end
  end

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // occupancy bound
  a_count_bound :
  assert property (count_r <= COUNT_W'(CB_ENTRIES));
  a_room :
  assert property (room_r == (count_r != COUNT_W'(CB_ENTRIES)));
  a_empty :
  assert property (empty_r == (count_r == '0));
  a_count_valid :
  assert property (count_r == COUNT_W'($countones(valid_r)));
  a_alloc_room :
  assert property (i_alloc_valid |-> room_r);
  a_alloc_free :
  assert property (alloc_ok |-> !valid_r[tail_r]);
  a_alloc_flush :
  assert property (i_alloc_valid && i_flush_valid |-> !flush_alloc);

  // one result per live entry
  a_res_live :
  assert property (res_ok |-> valid_r[res_idx] && !done_r[res_idx]);
  a_res_tag :
  assert property (res_ok |-> tag_r[res_idx] == i_res.tag);
  a_res_kind :
  assert property (res_ok |-> kind_r[res_idx] == i_res.kind);
  a_res_dst_en :
  assert property (res_ok |-> dst_en_r[res_idx] == i_res.dst_en);
  a_res_dst :
  assert property (res_ok && i_res.dst_en |-> dst_r[res_idx] == i_res.dst);

  // one producer per source
  for (genvar k = 0; k < NUM_SRC; k++) begin : g_sb_assert
    a_sb_unique :
    assert property ($onehot0(sb_pick[k]));
  end

  // in-order commits on matching lanes
  a_cmt_lanes :
  assert property (i_cmt_valid[1] |-> i_cmt_valid[0]);
  a_cmt_order :
  assert property (&i_cmt_valid |-> tag_older(i_cmt_tag[0], i_cmt_tag[1]));
  a_cmt_lane0 :
  assert property (i_cmt_valid[0] |-> cb_hit[0] || lsq_hit[0]);
  a_cmt_after_trap :
  assert property (i_cmt_valid[1] |-> !lane_trap[0]);
  a_cmt_lane1 :
  assert property (lane1_open |-> cb_hit[1] || lsq_hit[1]);
  a_cmt_flush0 :
  assert property (i_flush_valid && i_cmt_valid[0] |-> !tag_older(i_flush_tag, i_cmt_tag[0]));
  a_cmt_flush1 :
  assert property (i_flush_valid && i_cmt_valid[1] |-> !tag_older(i_flush_tag, i_cmt_tag[1]));
  a_pop_kill :
  assert property ((pop & kill) == '0);

  // state changes only at commit
  a_wr_commit0 :
  assert property (wr_en[0] |-> i_cmt_valid[0]);
  a_wr_commit1 :
  assert property (wr_en[1] |-> i_cmt_valid[1]);
  a_status_commit :
  assert property (status_nxt != status_r |-> |cb_hit);
  a_status_masked :
  assert property ((status_r & ~SR_MASK) == '0);
  a_trap_pulse :
  assert property (o_trap_valid |-> $past(|cb_hit));
`endif

endmodule
