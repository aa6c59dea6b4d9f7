module vdf_lsq
  import vdf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush_valid,
    input tag_t i_flush_tag,

    // memory lane
    input  logic i_mem_valid,
    output logic o_mem_ready,
    input  logic i_mem_store,
    input  logic i_mem_wide,
    input  reg_t i_mem_reg,
    input  tag_t i_mem_tag,

    // load data and load completion
    input  logic  i_ld_valid,
    input  tag_t  i_ld_tag,
    input  data_t i_ld_data,
    output logic  o_ldc_valid,
    output tag_t  o_ldc_tag,

    // operand sources and the loads they may read
    input  reg_t      [NUM_SRC-1:0] i_src_reg,
    input  lsq_mask_t               i_src_older,
    output sb_t       [NUM_SRC-1:0] o_lsq_sb,
    output lsq_idx_t                o_tail,
    output lsq_mask_t               o_loads,

    // head offer and commit
    output lsq_head_t [NUM_CMT-1:0] o_head,
    input logic [NUM_CMT-1:0] i_commit,
    input data_t [NUM_CMT-1:0] i_store_data,

    // store data out
    output logic  o_st_valid,
    input  logic  i_st_ready,
    output tag_t  o_st_tag,
    output logic  o_st_wide,
    output data_t o_st_data
);

  localparam int PTR_W = LSQ_IDX_W;
  localparam int COUNT_W = LSQ_IDX_W + 1;
  localparam int OPTION_W = $clog2(NUM_CMT + 1);

  // entry state
  // committed entries sit between the head and the commit pointer, and only stores stay busy
  // there until the load-store unit takes them
  logic  [LSQ_DEPTH-1:0] busy_r;
  logic  [LSQ_DEPTH-1:0] busy_nxt;
  logic  [LSQ_DEPTH-1:0] committed_r;
  logic  [LSQ_DEPTH-1:0] committed_nxt;
  logic  [LSQ_DEPTH-1:0] done_r;
  logic  [LSQ_DEPTH-1:0] done_nxt;
  logic  [LSQ_DEPTH-1:0] store_r;
  logic  [LSQ_DEPTH-1:0] wide_r;
  tag_t                  tag_r         [LSQ_DEPTH];
  reg_t                  register_r    [LSQ_DEPTH];
  data_t                 data_r        [LSQ_DEPTH];
  data_t                 data_nxt      [LSQ_DEPTH];

  // pointers and occupancy
  logic  [    PTR_W-1:0] head_r;
  logic  [    PTR_W-1:0] head_nxt;
  logic  [    PTR_W-1:0] commit_r;
  logic  [    PTR_W-1:0] commit_nxt;
  logic  [    PTR_W-1:0] tail_r;
  logic  [    PTR_W-1:0] tail_nxt;
  logic  [  COUNT_W-1:0] count_r;
  logic  [  COUNT_W-1:0] count_nxt;
  logic                  ready_r;
  logic                  ready_nxt;

  // dispatch, load data, commit, flush
  logic                  accept;
  logic  [LSQ_DEPTH-1:0] ld_hit;
  logic                  ld_flushed;
  data_t                 ld_value      [LSQ_DEPTH];
  logic  [    PTR_W-1:0] position      [  NUM_CMT];
  logic  [LSQ_DEPTH-1:0] commit_hit    [  NUM_CMT];
  logic  [LSQ_DEPTH-1:0] kill;
  logic  [  COUNT_W-1:0] kill_count;
  logic                  take;

  // head for each commit count
  logic  [LSQ_DEPTH-1:0] busy_kept;
  logic  [LSQ_DEPTH-1:0] freed         [NUM_CMT+1];
  logic  [LSQ_DEPTH-1:0] busy_option   [NUM_CMT+1];
  logic  [    PTR_W-1:0] head_option   [NUM_CMT+1];
  logic  [    PTR_W-1:0] span_option   [NUM_CMT+1];
  logic  [  COUNT_W-1:0] count_option  [NUM_CMT+1];
  logic  [    NUM_CMT:0] ready_option;
  logic  [    PTR_W-1:0] commit_option [NUM_CMT+1];
  logic  [ OPTION_W-1:0] commit_count;

  // scoreboard search
  logic  [LSQ_DEPTH-1:0] live_loads;
  logic  [LSQ_DEPTH-1:0] older;
  logic  [LSQ_DEPTH-1:0] younger       [LSQ_DEPTH];
  logic  [LSQ_DEPTH-1:0] shadow        [LSQ_DEPTH];
  logic  [LSQ_DEPTH-1:0] visible;
  logic  [LSQ_DEPTH-1:0] sb_pick       [  NUM_SRC];

  // output registers
  logic                  ldc_valid_r;
  tag_t                  ldc_tag_r;
  logic  [LSQ_DEPTH-1:0] head_onehot;
  logic  [LSQ_DEPTH-1:0] after_head;
  logic  [LSQ_DEPTH-1:0] st_pick;
  logic                  st_load;
  logic                  st_valid_r;
  logic                  st_valid_nxt;
  tag_t                  st_tag_nxt;
  logic                  st_wide_nxt;
  data_t                 st_data_nxt;
  tag_t                  st_tag_r;
  logic                  st_wide_r;
  data_t                 st_data_r;

  function automatic logic [LSQ_DEPTH-1:0] lowest_set(input logic [LSQ_DEPTH-1:0] vector);
    logic [LSQ_DEPTH-1:0] below;
    below = vector << 1;
    for (int s = 1; s < LSQ_DEPTH; s = s * 2) begin
      below = below | (below << s);
    end
    return vector & ~below;
  endfunction

  // first set bit, wrapping
  function automatic logic [LSQ_DEPTH-1:0] first_from(input logic [LSQ_DEPTH-1:0] vector,
                                                      input logic [PTR_W-1:0] start);
    logic [LSQ_DEPTH-1:0] upper;
    for (int i = 0; i < LSQ_DEPTH; i++) begin
      upper[i] = vector[i] && PTR_W'(i) >= start;
    end
    return |upper ? lowest_set(upper) : lowest_set(vector);
  endfunction

  function automatic logic [PTR_W-1:0] encode(input logic [LSQ_DEPTH-1:0] onehot);
    logic [PTR_W-1:0] index;
    index = '0;
    for (int i = 0; i < LSQ_DEPTH; i++) begin
      if (onehot[i]) begin
        index = index | PTR_W'(i);
      end
    end
    return index;
  endfunction

  // dispatch accept
  assign accept = i_mem_valid && ready_r && !flushed(i_flush_valid, i_flush_tag, i_mem_tag);

  // load data
  assign ld_flushed = flushed(i_flush_valid, i_flush_tag, i_ld_tag);

  always_comb begin
    for (int i = 0; i < LSQ_DEPTH; i++) begin
      ld_hit[i]   = i_ld_valid && busy_r[i] && !store_r[i] && !done_r[i] && tag_r[i] == i_ld_tag;
      ld_value[i] = i_ld_data;
      if (!wide_r[i]) begin
        ld_value[i][DATA_W-1:INT_W] = '0;
      end
    end
  end

  // head positions 0 and 1
  assign position[0]  = commit_r;
  assign position[1]  = commit_r + 1'b1;
  assign commit_count = i_commit[0] + i_commit[1];

  for (genvar p = 0; p < NUM_CMT; p++) begin : g_head
    always_comb begin
      o_head[p].valid = busy_r[position[p]] && !committed_r[position[p]];
      o_head[p].tag = tag_r[position[p]];
      o_head[p].store = store_r[position[p]];
      o_head[p].wide = wide_r[position[p]];
      o_head[p].done = done_r[position[p]];
      o_head[p].register_index = register_r[position[p]];
      o_head[p].data = data_r[position[p]];
    end

    always_comb begin
      for (int i = 0; i < LSQ_DEPTH; i++) begin
        commit_hit[p][i] = i_commit[p] && position[p] == PTR_W'(i);
      end
    end
  end

  // flush of younger uncommitted entries
  always_comb begin
    kill_count = '0;
    for (int i = 0; i < LSQ_DEPTH; i++) begin
      kill[i] = busy_r[i] && !committed_r[i] && flushed(i_flush_valid, i_flush_tag, tag_r[i]);
      kill_count = kill_count + COUNT_W'(kill[i]);
    end
  end

  // store take, always head
  assign take = st_valid_r && i_st_ready;

  // entry control and data
  always_comb begin
    for (int i = 0; i < LSQ_DEPTH; i++) begin
      busy_nxt[i] = busy_r[i] && !kill[i];
      committed_nxt[i] = committed_r[i];
      done_nxt[i] = done_r[i] || ld_hit[i];
      data_nxt[i] = ld_hit[i] ? ld_value[i] : data_r[i];
      for (int p = 0; p < NUM_CMT; p++) begin
        if (commit_hit[p][i]) begin
          committed_nxt[i] = 1'b1;
          if (store_r[i]) begin
            data_nxt[i] = i_store_data[p];
          end else begin
            busy_nxt[i] = 1'b0;
          end
        end
      end
      if (take && head_r == PTR_W'(i)) begin
        busy_nxt[i] = 1'b0;
      end
      if (accept && tail_r == PTR_W'(i)) begin
        busy_nxt[i] = 1'b1;
        committed_nxt[i] = 1'b0;
        done_nxt[i] = i_mem_store;
      end
    end
  end

  // the head skips every entry freed behind it, which reclaims loads committed behind a
  // waiting store as soon as that store leaves
  assign tail_nxt = tail_r + PTR_W'(accept) - PTR_W'(kill_count);

  // head, occupancy and commit pointer are worked out for every commit count ahead of the
  // commit, which only selects among them
  always_comb begin
    for (int i = 0; i < LSQ_DEPTH; i++) begin
      busy_kept[i] = busy_r[i] && !kill[i] && !(take && head_r == PTR_W'(i));
      if (accept && tail_r == PTR_W'(i)) begin
        busy_kept[i] = 1'b1;
      end
    end
    freed[0] = '0;
    for (int c = 1; c <= NUM_CMT; c++) begin
      freed[c] = freed[c-1];
      freed[c][position[c-1]] = !store_r[position[c-1]];
    end
    for (int c = 0; c <= NUM_CMT; c++) begin
      busy_option[c] = busy_kept & ~freed[c];
      head_option[c] = |busy_option[c] ? encode(first_from(busy_option[c], head_r)) : tail_nxt;
      span_option[c] = tail_nxt - head_option[c];
      if (busy_option[c] == '0) begin
        count_option[c] = '0;
      end else if (span_option[c] == '0) begin
        count_option[c] = COUNT_W'(LSQ_DEPTH);
      end else begin
        count_option[c] = COUNT_W'(span_option[c]);
      end
      ready_option[c]  = count_option[c] != COUNT_W'(LSQ_DEPTH);
      commit_option[c] = commit_r + PTR_W'(c);
    end
  end

  assign head_nxt = head_option[commit_count];
  assign count_nxt = count_option[commit_count];
  assign ready_nxt = ready_option[commit_count];
  assign commit_nxt = commit_option[commit_count];

  // store output
  // the register takes only stores committed in an earlier cycle, to keep the commit off its input
  assign head_onehot = LSQ_DEPTH'(1) << head_r;
  assign after_head = busy_r & ~head_onehot;
  assign st_load = !st_valid_r || i_st_ready;
  assign st_pick = take ? first_from(after_head, head_r) : head_onehot;
  assign st_valid_nxt = |(st_pick & busy_r & committed_r);

  always_comb begin
    st_tag_nxt  = '0;
    st_wide_nxt = 1'b0;
    st_data_nxt = '0;
    for (int i = 0; i < LSQ_DEPTH; i++) begin
      if (st_pick[i]) begin
        st_tag_nxt  = st_tag_nxt | tag_r[i];
        st_wide_nxt = st_wide_nxt | wide_r[i];
        st_data_nxt = st_data_nxt | data_r[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      committed_r <= '0;
      done_r <= '0;
      head_r <= '0;
      commit_r <= '0;
      tail_r <= '0;
      count_r <= '0;
      ready_r <= 1'b1;
      ldc_valid_r <= 1'b0;
      ldc_tag_r <= '0;
      st_valid_r <= 1'b0;
      st_tag_r <= '0;
      st_wide_r <= 1'b0;
    end else begin
      busy_r <= busy_nxt;
      committed_r <= committed_nxt;
      done_r <= done_nxt;
      head_r <= head_nxt;
      commit_r <= commit_nxt;
      tail_r <= tail_nxt;
      count_r <= count_nxt;
      ready_r <= ready_nxt;
      ldc_valid_r <= |ld_hit && !ld_flushed;
      ldc_tag_r <= i_ld_tag;
      if (st_load) begin
        st_valid_r <= st_valid_nxt;
        st_tag_r   <= st_valid_nxt ? st_tag_nxt : '0;
        st_wide_r  <= st_valid_nxt && st_wide_nxt;
      end
    end
  end

  // The entry kind, tag and register are reset although busy_r masks them, because the
  // synthesized flush count and head search otherwise carry an X from them out of reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      store_r <= '0;
      wide_r  <= '0;
      for (int i = 0; i < LSQ_DEPTH; i++) begin
        register_r[i] <= '0;
        tag_r[i] <= '0;
      end
    end else if (accept) begin
      store_r[tail_r] <= i_mem_store;
      wide_r[tail_r] <= i_mem_wide;
      register_r[tail_r] <= i_mem_reg;
      tag_r[tail_r] <= i_mem_tag;
    end
  end

  // entry data, not reset
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LSQ_DEPTH; i++) begin
      data_r[i] <= data_nxt[i];
    end
    if (st_load) begin
      st_data_r <= st_data_nxt;
    end
  end

  // youngest older load
  // The older-load set of the head can still name a load freed in the previous cycle, so it is
  // masked with the loads held now.
  assign live_loads = busy_r & ~store_r;
  assign older = i_src_older & live_loads;

  // The order of the entries and the younger loads of the same register that hide each entry depend
  // on registers alone, so the lookup path holds only the mask, one register compare and the multiplexer.
  always_comb begin
    for (int i = 0; i < LSQ_DEPTH; i++) begin
      for (int j = 0; j < LSQ_DEPTH; j++) begin
        younger[i][j] = PTR_W'(PTR_W'(j) - tail_r) > PTR_W'(PTR_W'(i) - tail_r);
        shadow[i][j]  = live_loads[j] && younger[i][j] && register_r[j] == register_r[i];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < LSQ_DEPTH; i++) begin
      visible[i] = older[i] && (shadow[i] & i_src_older) == '0;
    end
  end

  for (genvar k = 0; k < NUM_SRC; k++) begin : g_sb
    always_comb begin
      for (int i = 0; i < LSQ_DEPTH; i++) begin
        sb_pick[k][i] = visible[i] && register_r[i] == i_src_reg[k];
      end
    end

    always_comb begin
      o_lsq_sb[k] = '0;
      o_lsq_sb[k].hit = |sb_pick[k];
      for (int i = 0; i < LSQ_DEPTH; i++) begin
        if (sb_pick[k][i]) begin
          o_lsq_sb[k].done = o_lsq_sb[k].done | done_r[i];
          o_lsq_sb[k].tag  = o_lsq_sb[k].tag | tag_r[i];
          o_lsq_sb[k].wide = o_lsq_sb[k].wide | wide_r[i];
          o_lsq_sb[k].data = o_lsq_sb[k].data | data_r[i];
        end
      end
    end
  end

  // module outputs
  assign o_mem_ready = ready_r;
  assign o_tail = tail_r;
  assign o_loads = live_loads;
  assign o_ldc_valid = ldc_valid_r;
  assign o_ldc_tag = ldc_tag_r;
  assign o_st_valid = st_valid_r;
  assign o_st_tag = st_tag_r;
  assign o_st_wide = st_wide_r;
  assign o_st_data = st_data_r;

`ifndef SYNTHESIS
  logic [LSQ_DEPTH-1:0] older_store;

  always_comb begin
    for (int i = 0; i < LSQ_DEPTH; i++) begin
      older_store[i] = busy_r[i] && committed_r[i] && head_r != PTR_W'(i) &&
          tag_older(tag_r[i], o_st_tag);
    end
  end

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // occupancy bound
  a_count_bound :
  assert property (count_r <= COUNT_W'(LSQ_DEPTH));
  a_ready :
  assert property (ready_r == (count_r != COUNT_W'(LSQ_DEPTH)));
  a_no_overflow :
  assert property (accept |-> !busy_r[tail_r]);
  a_busy_count :
  assert property (COUNT_W'($countones(busy_r)) <= count_r);
  a_no_committed_load :
  assert property ((busy_r & committed_r & ~store_r) == '0);
  a_head_busy :
  assert property (busy_r != '0 |-> busy_r[head_r]);

  // one load data match
  a_ld_unique :
  assert property ($onehot0(ld_hit));

  // one producer per source
  for (genvar k = 0; k < NUM_SRC; k++) begin : g_sb_assert
    a_sb_unique :
    assert property ($onehot0(sb_pick[k]));
  end

  // oldest entries commit first
  a_commit_pattern :
  assert property (i_commit[1] |-> i_commit[0]);
  a_commit_valid0 :
  assert property (i_commit[0] |-> o_head[0].valid);
  a_commit_valid1 :
  assert property (i_commit[1] |-> o_head[1].valid);
  a_commit_done0 :
  assert property (i_commit[0] |-> o_head[0].store || o_head[0].done);
  a_commit_done1 :
  assert property (i_commit[1] |-> o_head[1].store || o_head[1].done);
  a_head_order :
  assert property (o_head[1].valid |-> o_head[0].valid && tag_older(o_head[0].tag, o_head[1].tag));

  // store handshake and order
  a_st_hold :
  assert property (o_st_valid && !i_st_ready |=> o_st_valid && $stable(o_st_tag));
  a_st_hold_data :
  assert property (o_st_valid && !i_st_ready |=> $stable(o_st_wide) && $stable(o_st_data));
  a_st_head :
  assert property (o_st_valid |-> busy_r[head_r] && committed_r[head_r] && store_r[head_r]);
  a_st_tag :
  assert property (o_st_valid |-> tag_r[head_r] == o_st_tag);
  a_st_narrow :
  assert property (o_st_valid && !o_st_wide |-> o_st_data[DATA_W-1:INT_W] == '0);
  a_st_order :
  assert property (o_st_valid |-> older_store == '0);
`endif

endmodule
