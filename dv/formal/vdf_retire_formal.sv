module vdf_retire_formal
  import vdf_pkg::*;
#(
    parameter int CB_ENTRIES   = 4,
    parameter int RES_WINDOW   = 6,
    parameter int CMT_WINDOW   = 3,
    parameter int RETIRE_BOUND = 14
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_flush_valid,
    input tag_t                i_flush_tag,
    input logic                i_alloc_valid,
    input tag_t                i_alloc_tag,
    input logic                i_alloc_dst_en,
    input reg_t                i_alloc_dst,
    input kind_e               i_alloc_kind,
    input logic                i_res_valid,
    input res_t                i_res,
    input reg_t  [NUM_SRC-1:0] i_src_reg,
    input logic  [NUM_CMT-1:0] i_cmt_valid,
    input tag_t  [NUM_CMT-1:0] i_cmt_tag,
    input tag_t                i_tag_base
);

  localparam int PTR_W = $clog2(CB_ENTRIES);
  localparam int COUNT_W = $clog2(CB_ENTRIES + 1);
  localparam int AGE_W = 6;
  localparam int WAIT_W = 4;
  localparam int TAG_SPAN = 62;

  // design under test
  logic                    cb_room;
  logic                    trap_valid;
  lsq_head_t [NUM_CMT-1:0] lsq_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // outputs that no property reads
  cb_idx_t                 cb_tail;
  logic                    cb_empty;
  logic                    cb_status_busy;
  data_t     [NUM_SRC-1:0] rf_data;
  sb_t       [NUM_SRC-1:0] cb_sb;
  logic      [NUM_CMT-1:0] lsq_commit;
  data_t     [NUM_CMT-1:0] lsq_store_data;
  int_t                    status;
  flags_t                  trap_enables;
  tag_t                    trap_tag;
  logic      [CAUSE_W-1:0] trap_cause;
  /* verilator lint_on UNUSEDSIGNAL */

  // the load and store queue is left out, so its heads never offer an entry
  assign lsq_head = '0;

  vdf_retire #(
      .CB_ENTRIES(CB_ENTRIES)
  ) dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush_valid   (i_flush_valid),
      .i_flush_tag     (i_flush_tag),
      .i_alloc_valid   (i_alloc_valid),
      .i_alloc_tag     (i_alloc_tag),
      .i_alloc_dst_en  (i_alloc_dst_en),
      .i_alloc_dst     (i_alloc_dst),
      .i_alloc_kind    (i_alloc_kind),
      .o_cb_room       (cb_room),
      .o_cb_tail       (cb_tail),
      .o_cb_empty      (cb_empty),
      .o_cb_status_busy(cb_status_busy),
      .i_res_valid     (i_res_valid),
      .i_res           (i_res),
      .i_src_reg       (i_src_reg),
      .o_rf_data       (rf_data),
      .o_cb_sb         (cb_sb),
      .i_cmt_valid     (i_cmt_valid),
      .i_cmt_tag       (i_cmt_tag),
      .i_lsq_head      (lsq_head),
      .o_lsq_commit    (lsq_commit),
      .o_lsq_store_data(lsq_store_data),
      .o_status        (status),
      .o_trap_enables  (trap_enables),
      .o_trap_valid    (trap_valid),
      .o_trap_tag      (trap_tag),
      .o_trap_cause    (trap_cause)
  );

  // shadow of the buffer, indexed by the CB index given at allocation
  logic  [CB_ENTRIES-1:0] shadow_valid_r;
  logic  [CB_ENTRIES-1:0] shadow_done_r;
  logic  [CB_ENTRIES-1:0] shadow_trap_r;
  logic  [CB_ENTRIES-1:0] shadow_dst_en_r;
  tag_t                   shadow_tag_r    [CB_ENTRIES];
  reg_t                   shadow_dst_r    [CB_ENTRIES];
  kind_e                  shadow_kind_r   [CB_ENTRIES];
  logic  [     AGE_W-1:0] age_r           [CB_ENTRIES];
  logic  [    WAIT_W-1:0] head_wait_r;
  logic                   run_r;
  logic                   commit_r;
  logic                   trap_commit_r;
  int_t                   status_r;

  // order of the live entries
  logic  [   COUNT_W-1:0] rank            [CB_ENTRIES];
  logic  [CB_ENTRIES-1:0] oldest;
  logic  [CB_ENTRIES-1:0] second;
  logic  [CB_ENTRIES-1:0] kill;
  logic  [CB_ENTRIES-1:0] commit_slot;
  logic  [CB_ENTRIES-1:0] result_slot;
  logic  [CB_ENTRIES-1:0] late;
  logic  [CB_ENTRIES-1:0] overdue;
  logic  [CB_ENTRIES-1:0] at_bound;
  logic  [CB_ENTRIES-1:0] alloc_window;
  logic  [CB_ENTRIES-1:0] tag_window;
  logic  [   COUNT_W-1:0] shadow_count;
  logic                   head_ready;
  logic                   head_trap;
  logic  [   NUM_CMT-1:0] lane_trap;
  logic  [   NUM_CMT-1:0] lane_ready;
  logic  [   NUM_CMT-1:0] lane_write;
  tag_t  [   NUM_CMT-1:0] lane_tag;
  reg_t  [   NUM_CMT-1:0] lane_dst;
  logic                   alloc_slot_free;
  logic  [     PTR_W-1:0] alloc_idx;
  logic  [     PTR_W-1:0] res_idx;
  logic                   alloc_legal;
  logic                   res_legal;
  logic                   cmt_legal;
  logic                   flush_legal;
  logic                   window_legal;
  logic  [   NUM_CMT-1:0] rf_write;
  reg_t  [   NUM_CMT-1:0] rf_addr;
  logic                   rf_write_legal;
  logic                   status_legal;
  logic                   trap_legal;
  logic                   pop_legal;
  logic                   occupancy_legal;
  logic                   retire_legal;
  logic  [CB_ENTRIES-1:0] entry_legal;
  logic                   pointer_legal;

  // worst-case cycles left to the commit of each entry, by rank
  logic  [CB_ENTRIES-1:0] rank_valid;
  logic  [CB_ENTRIES-1:0] rank_done;
  logic  [     AGE_W-1:0] rank_age        [CB_ENTRIES];
  logic  [     AGE_W-1:0] rank_ready      [CB_ENTRIES];
  logic  [     AGE_W-1:0] remaining       [CB_ENTRIES];
  logic                   age_legal;
  logic                   wait_legal;
  logic                   deadline_legal;

  // position of a tag in the core's window of fewer than 64 tags in flight
  function automatic tag_t offset(tag_t tag);
    return tag - i_tag_base;
  endfunction

  assign alloc_idx = cb_tail[PTR_W-1:0];
  assign res_idx   = i_res.cb_idx[PTR_W-1:0];

  always_comb begin
    shadow_count = '0;
    for (int i = 0; i < CB_ENTRIES; i++) begin
      rank[i] = '0;
      for (int j = 0; j < CB_ENTRIES; j++) begin
        if (j != i && shadow_valid_r[j] && tag_older(shadow_tag_r[j], shadow_tag_r[i])) begin
          rank[i] = rank[i] + 1'b1;
        end
      end
      oldest[i] = shadow_valid_r[i] && rank[i] == '0;
      second[i] = shadow_valid_r[i] && rank[i] == COUNT_W'(1);
      shadow_count = shadow_count + COUNT_W'(shadow_valid_r[i]);
    end
  end

  // the two oldest entries as the commit lanes see them
  always_comb begin
    lane_ready = '0;
    lane_write = '0;
    lane_tag   = '0;
    lane_dst   = '0;
    lane_trap  = '0;
    for (int i = 0; i < CB_ENTRIES; i++) begin
      if (oldest[i]) begin
        lane_ready[0] = shadow_done_r[i];
        lane_write[0] = !shadow_trap_r[i] && shadow_dst_en_r[i] &&
                        (shadow_kind_r[i] == KIND_DEC || shadow_kind_r[i] == KIND_PACKED);
        lane_tag[0] = shadow_tag_r[i];
        lane_dst[0] = shadow_dst_r[i];
        lane_trap[0] = shadow_trap_r[i];
      end
      if (second[i]) begin
        lane_ready[1] = shadow_done_r[i];
        lane_write[1] = !shadow_trap_r[i] && shadow_dst_en_r[i] &&
                        (shadow_kind_r[i] == KIND_DEC || shadow_kind_r[i] == KIND_PACKED);
        lane_tag[1] = shadow_tag_r[i];
        lane_dst[1] = shadow_dst_r[i];
        lane_trap[1] = shadow_trap_r[i];
      end
    end
  end

  assign head_ready = lane_ready[0];
  assign head_trap  = lane_trap[0];

  always_comb begin
    for (int i = 0; i < CB_ENTRIES; i++) begin
      kill[i] = shadow_valid_r[i] && i_flush_valid && tag_older(i_flush_tag, shadow_tag_r[i]);
      commit_slot[i] = (i_cmt_valid[0] && oldest[i]) || (i_cmt_valid[1] && second[i]);
      result_slot[i] = i_res_valid && res_idx == PTR_W'(i) &&
          !(i_flush_valid && tag_older(i_flush_tag, i_res.tag));
      late[i] = shadow_valid_r[i] && !shadow_done_r[i] && age_r[i] >= AGE_W'(RES_WINDOW);
      overdue[i] = age_r[i] > AGE_W'(RETIRE_BOUND);
      at_bound[i] = age_r[i] == AGE_W'(RETIRE_BOUND);
      alloc_window[i] = !shadow_valid_r[i] || offset(i_alloc_tag) > offset(shadow_tag_r[i]);
      tag_window[i] = !shadow_valid_r[i] || offset(shadow_tag_r[i]) <= tag_t'(TAG_SPAN);
    end
  end

  assign alloc_slot_free = !shadow_valid_r[alloc_idx];

  // The entry of rank r commits at the latest when it has its result and the entry ahead of it
  // has left, plus the commit window. Bounding age plus this remainder makes the bound inductive.
  always_comb begin
    for (int r = 0; r < CB_ENTRIES; r++) begin
      rank_valid[r] = 1'b0;
      rank_done[r]  = 1'b0;
      rank_age[r]   = '0;
      for (int i = 0; i < CB_ENTRIES; i++) begin
        if (shadow_valid_r[i] && rank[i] == COUNT_W'(r)) begin
          rank_valid[r] = 1'b1;
          rank_done[r]  = shadow_done_r[i];
          rank_age[r]   = age_r[i];
        end
      end
      rank_ready[r] = rank_done[r] ? '0 : AGE_W'(RES_WINDOW) - rank_age[r];
    end

    remaining[0] = rank_done[0] ? AGE_W'(CMT_WINDOW - 1) - AGE_W'(head_wait_r) :
                                  rank_ready[0] + AGE_W'(CMT_WINDOW - 1);
    for (int r = 1; r < CB_ENTRIES; r++) begin
      if (remaining[r-1] + 1'b1 > rank_ready[r]) begin
        remaining[r] = remaining[r-1] + AGE_W'(CMT_WINDOW);
      end else begin
        remaining[r] = rank_ready[r] + AGE_W'(CMT_WINDOW - 1);
      end
    end
  end

  always_comb begin
    age_legal = 1'b1;
    deadline_legal = 1'b1;
    for (int r = 0; r < CB_ENTRIES; r++) begin
      if (rank_valid[r] && (rank_age[r] > AGE_W'(RETIRE_BOUND) ||
                            rank_age[r] + remaining[r] > AGE_W'(RETIRE_BOUND))) begin
        deadline_legal = 1'b0;
      end
      if (r > 0 && rank_valid[r] && !(rank_valid[r-1] && rank_age[r-1] > rank_age[r])) begin
        age_legal = 1'b0;
      end
    end
  end

  assign wait_legal = head_ready ? head_wait_r < WAIT_W'(CMT_WINDOW) : head_wait_r == '0;

  // environment rules
  assign window_legal = &tag_window;

  assign alloc_legal = !i_alloc_valid || (cb_room && offset(
      i_alloc_tag
  ) <= tag_t'(TAG_SPAN) && &alloc_window && i_alloc_kind <= KIND_STATUS &&
      !(i_flush_valid && tag_older(
      i_flush_tag, i_alloc_tag
  )));

  assign res_legal = !i_res_valid || (i_res.cb_idx < cb_idx_t'(CB_ENTRIES) &&
                     shadow_valid_r[res_idx] && !shadow_done_r[res_idx] &&
                     shadow_tag_r[res_idx] == i_res.tag && shadow_kind_r[res_idx] == i_res.kind &&
                     shadow_dst_en_r[res_idx] == i_res.dst_en &&
                     (!i_res.dst_en || shadow_dst_r[res_idx] == i_res.dst));

  assign cmt_legal = (!i_cmt_valid[0] || (head_ready && i_cmt_tag[0] == lane_tag[0])) &&
                     (!i_cmt_valid[1] || (i_cmt_valid[0] && !head_trap && lane_ready[1] &&
                                          i_cmt_tag[1] == lane_tag[1])) &&
                     !(i_flush_valid && i_cmt_valid[0] && tag_older(
      i_flush_tag, i_cmt_tag[0]
  )) && !(i_flush_valid && i_cmt_valid[1] && tag_older(
      i_flush_tag, i_cmt_tag[1]
  ));

  assign flush_legal = !i_flush_valid || offset(i_flush_tag) <= tag_t'(TAG_SPAN);

  // checked properties
  assign occupancy_legal = dut.count_r <= COUNT_W'(CB_ENTRIES) &&
                           dut.count_r == shadow_count && dut.valid_r == shadow_valid_r;

  assign pop_legal = dut.cb_hit == i_cmt_valid && dut.pop == commit_slot &&
                     (!i_alloc_valid || alloc_slot_free);

  assign rf_write = dut.u_regfile.i_wr_en;
  assign rf_addr = dut.u_regfile.i_wr_addr;

  assign rf_write_legal = rf_write == (i_cmt_valid & lane_write) &&
                          (!rf_write[0] || rf_addr[0] == lane_dst[0]) &&
                          (!rf_write[1] || rf_addr[1] == lane_dst[1]);

  assign status_legal = !run_r || commit_r || dut.status_r == status_r;

  assign trap_legal = !run_r || trap_valid == trap_commit_r;

  assign retire_legal = (dut.valid_r & overdue) == '0;

  // the buffer against its shadow, which makes the order properties inductive
  always_comb begin
    for (int i = 0; i < CB_ENTRIES; i++) begin
      entry_legal[i] = !shadow_valid_r[i] ||
                       (dut.tag_r[i] == shadow_tag_r[i] && dut.done_r[i] == shadow_done_r[i] &&
                        dut.kind_r[i] == shadow_kind_r[i] &&
                        dut.dst_en_r[i] == shadow_dst_en_r[i] && dut.dst_r[i] == shadow_dst_r[i] &&
                        (!shadow_done_r[i] || dut.trap_r[i] == shadow_trap_r[i]) &&
                        PTR_W'(rank[i]) == PTR_W'(i) - dut.head_r &&
                        dut.status_kind_r[i] == (shadow_kind_r[i] == KIND_STATUS));
    end
  end

  assign pointer_legal = dut.tail_r == dut.head_r + PTR_W'(dut.count_r) &&
                         dut.room_r == (dut.count_r != COUNT_W'(CB_ENTRIES)) &&
                         dut.empty_r == (dut.count_r == '0) &&
                         (shadow_count == '0 || shadow_valid_r[dut.head_r]);

  // shadow update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_valid_r <= '0;
      shadow_done_r <= '0;
      head_wait_r <= '0;
    end else begin
      shadow_valid_r <= shadow_valid_r & ~kill & ~commit_slot;
      shadow_done_r  <= shadow_done_r | result_slot;
      for (int i = 0; i < CB_ENTRIES; i++) begin
        if (result_slot[i]) begin
          shadow_trap_r[i] <= i_res.trap;
        end
        if (shadow_valid_r[i] && age_r[i] != '1) begin
          age_r[i] <= age_r[i] + 1'b1;
        end
      end
      if (i_alloc_valid) begin
        shadow_valid_r[alloc_idx] <= 1'b1;
        shadow_done_r[alloc_idx] <= 1'b0;
        shadow_tag_r[alloc_idx] <= i_alloc_tag;
        shadow_dst_en_r[alloc_idx] <= i_alloc_dst_en;
        shadow_dst_r[alloc_idx] <= i_alloc_dst;
        shadow_kind_r[alloc_idx] <= i_alloc_kind;
        age_r[alloc_idx] <= '0;
      end

      if (head_ready && !i_cmt_valid[0] && (kill & oldest) == '0) begin
        head_wait_r <= head_wait_r + 1'b1;
      end else begin
        head_wait_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    run_r <= i_rst_n;
    commit_r <= |i_cmt_valid;
    trap_commit_r <= |(i_cmt_valid & lane_trap);
    status_r <= dut.status_r;
  end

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
      assume (!i_alloc_valid && !i_res_valid && i_cmt_valid == '0 && !i_flush_valid);
    end
    assume (alloc_legal);
    assume (res_legal);
    assume (cmt_legal);
    assume (flush_legal);
    assume (window_legal);
`ifdef RETIRE_BOUND_CHECK
    assume (late == '0);
    assume (!(head_ready && head_wait_r >= WAIT_W'(CMT_WINDOW)));
`endif
  end

  always_ff @(posedge i_clk) begin
    if (!init_r && i_rst_n) begin
      f_entry : assert (&entry_legal);
      f_pointer : assert (pointer_legal);
`ifdef RETIRE_BOUND_CHECK
      f_occupancy : assert (occupancy_legal);
      f_age_order : assert (age_legal);
      f_head_wait : assert (wait_legal);
      f_deadline : assert (deadline_legal);
      f_retire_bound : assert (retire_legal);
`else
      f_occupancy : assert (occupancy_legal);
      f_commit_order : assert (pop_legal);
      f_rf_write : assert (rf_write_legal);
      f_status_hold : assert (status_legal);
      f_trap_report : assert (trap_legal);
`endif
    end
  end

  // reachability
  always_ff @(posedge i_clk) begin
    if (!init_r && i_rst_n) begin
      c_dual_commit : cover (dut.cb_hit == 2'b11);
      c_dual_write :
      cover (dut.u_regfile.i_wr_en == 2'b11 &&
                            dut.u_regfile.i_wr_addr[0] == dut.u_regfile.i_wr_addr[1]);
      c_full_flush : cover (shadow_count == COUNT_W'(CB_ENTRIES) && kill == shadow_valid_r);
      c_trap : cover (trap_valid);
      c_status_change : cover (run_r && dut.status_r != status_r);
      c_wrap : cover (dut.head_r == PTR_W'(CB_ENTRIES - 1) && dut.count_r == COUNT_W'(CB_ENTRIES));
`ifdef RETIRE_BOUND_CHECK
      c_retire_bound : cover ((dut.valid_r & at_bound) != '0);
`endif
    end
  end
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // environment rules
  m_alloc :
  assume property (i_alloc_valid |-> alloc_legal);
  m_res :
  assume property (i_res_valid |-> res_legal);
  m_cmt :
  assume property (|i_cmt_valid |-> cmt_legal);
  m_flush :
  assume property (i_flush_valid |-> flush_legal);
  m_window :
  assume property (window_legal);
  m_result_window :
  assume property (late == '0);
  m_commit_window :
  assume property (head_ready |-> head_wait_r < WAIT_W'(CMT_WINDOW));

  // ordering and occupancy
  a_occupancy :
  assert property (occupancy_legal);
  a_entry :
  assert property (&entry_legal);
  a_pointer :
  assert property (pointer_legal);
  a_commit_order :
  assert property (|i_cmt_valid || |dut.pop || i_alloc_valid |-> pop_legal);

  // registers and status only at commit
  a_rf_write :
  assert property (|dut.u_regfile.i_wr_en || |i_cmt_valid |-> rf_write_legal);
  a_status_hold :
  assert property (run_r && !commit_r |-> status_legal);
  a_trap_report :
  assert property (run_r |-> trap_legal);

  // retirement bound and its strengthening
  a_age_order :
  assert property (age_legal);
  a_head_wait :
  assert property (wait_legal);
  a_deadline :
  assert property (deadline_legal);
  a_retire_bound :
  assert property (|dut.valid_r |-> retire_legal);
  c_retire_bound :
  cover property ((dut.valid_r & at_bound) != '0);
`endif

endmodule
