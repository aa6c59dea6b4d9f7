module vdf_top
  import vdf_pkg::*;
#(
    parameter int CB_ENTRIES = CB_DEPTH
) (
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

    // memory lane
    input  logic i_mem_valid,
    output logic o_mem_ready,
    input  logic i_mem_store,
    input  logic i_mem_wide,
    input  reg_t i_mem_reg,
    input  tag_t i_mem_tag,

    // load data
    input logic  i_ld_valid,
    input tag_t  i_ld_tag,
    input data_t i_ld_data,

    // store data
    output logic  o_st_valid,
    input  logic  i_st_ready,
    output tag_t  o_st_tag,
    output logic  o_st_wide,
    output data_t o_st_data,

    // operation completion
    output logic               o_opc_valid,
    output tag_t               o_opc_tag,
    output logic               o_opc_trap,
    output logic [CAUSE_W-1:0] o_opc_cause,
    output int_t               o_opc_int,

    // load completion
    output logic o_ldc_valid,
    output tag_t o_ldc_tag,

    // commit, lane 0 older
    input logic [NUM_CMT-1:0] i_cmt_valid,
    input tag_t [NUM_CMT-1:0] i_cmt_tag,

    // flush of younger tags
    input logic i_flush_valid,
    input tag_t i_flush_tag,

    // trap at commit
    output logic               o_trap_valid,
    output tag_t               o_trap_tag,
    output logic [CAUSE_W-1:0] o_trap_cause
);

  // issue and allocation
  logic                      op_ready;
  logic                      alloc_valid;
  tag_t                      alloc_tag;
  logic                      alloc_dst_en;
  reg_t                      alloc_dst;
  kind_e                     alloc_kind;
  logic                      cb_room;
  cb_idx_t                   cb_tail;
  logic                      cb_empty;
  logic                      cb_status_busy;
  int_t                      status;
  flags_t                    trap_enables;

  // operand select
  reg_t      [  NUM_SRC-1:0] src_reg;
  lsq_mask_t                 src_older;
  data_t     [  NUM_SRC-1:0] rf_data;
  sb_t       [  NUM_SRC-1:0] cb_sb;
  sb_t       [  NUM_SRC-1:0] lsq_sb;

  // issue to unpack
  logic                      iss_valid;
  ctl_t                      iss_ctl;
  data_t     [  NUM_SRC-1:0] iss_opnd;
  logic                      iss_bid_en;
  logic      [BID_SEL_W-1:0] iss_bid_sel;

  // unpack to pipes
  logic                      upk_valid;
  upk_t                      upk;
  logic                      add_valid;

  // pipes, holding line and round
  logic                      mul_valid;
  logic                      div_valid;
  logic                      elem_valid;
  logic                      cvt_valid;
  logic                      bin_valid;
  logic                      add_out_valid;
  rnd_t                      add_out;
  logic      [   HOLD_W-1:0] add_out_hold;
  logic                      hold_out_valid;
  rnd_t                      hold_out;
  logic                      mul_out_valid;
  rnd_t                      mul_out;
  logic                      cvt_out_valid;
  rnd_t                      cvt_out;
  logic                      div_out_valid;
  rnd_t                      div_out;
  logic                      elem_out_valid;
  rnd_t                      elem_out;
  logic                      bin_out_valid;
  rnd_t                      bin_out;
  logic                      rnd_valid;
  rnd_t                      rnd_in;
  logic                      res_valid;
  res_t                      res;

  // memory side
  logic                      mem_ready;
  logic                      st_valid;
  logic                      ldc_valid;
  lsq_idx_t                  lsq_tail;
  lsq_mask_t                 lsq_loads;
  lsq_head_t [  NUM_CMT-1:0] lsq_head;
  logic      [  NUM_CMT-1:0] lsq_commit;
  data_t     [  NUM_CMT-1:0] lsq_store_data;

  // commit side
  logic                      trap_valid;

  // late results and borrowed passes
  logic                      div_req;
  logic                      div_req_d128;
  logic                      div_grant;
  logic                      elem_announce;
  logic                      elem_req;
  logic                      elem_req_d128;
  logic                      elem_grant;
  logic                      borrow_req;
  logic                      borrow_grant;
  logic                      pass_in_valid;
  pass_t                     pass_in;
  logic                      pass_out_valid;
  logic                      bin_pass_in_valid;
  pass_t                     bin_pass_in;
  logic                      bin_pass_out_valid;
  prod_t                     pass_out;
  logic                      pass_out_error;

  vdf_issue u_issue (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_op_valid      (i_op_valid),
      .o_op_ready      (op_ready),
      .i_op_opcode     (i_op_opcode),
      .i_op_format     (i_op_format),
      .i_op_round      (i_op_round),
      .i_op_src_a      (i_op_src_a),
      .i_op_src_b      (i_op_src_b),
      .i_op_src_c      (i_op_src_c),
      .i_op_dst        (i_op_dst),
      .i_op_tag        (i_op_tag),
      .i_op_int        (i_op_int),
      .i_flush_valid   (i_flush_valid),
      .i_flush_tag     (i_flush_tag),
      .i_mem_valid     (i_mem_valid),
      .i_mem_store     (i_mem_store),
      .i_mem_tag       (i_mem_tag),
      .i_lsq_ready     (mem_ready),
      .i_lsq_tail      (lsq_tail),
      .i_lsq_loads     (lsq_loads),
      .i_cb_room       (cb_room),
      .i_cb_tail       (cb_tail),
      .i_cb_empty      (cb_empty),
      .i_cb_status_busy(cb_status_busy),
      .o_alloc_valid   (alloc_valid),
      .o_alloc_tag     (alloc_tag),
      .o_alloc_dst_en  (alloc_dst_en),
      .o_alloc_dst     (alloc_dst),
      .o_alloc_kind    (alloc_kind),
      .i_status        (status),
      .o_src_reg       (src_reg),
      .o_src_older     (src_older),
      .i_rf_data       (rf_data),
      .i_cb_sb         (cb_sb),
      .i_lsq_sb        (lsq_sb),
      .i_res_valid     (res_valid),
      .i_res           (res),
      .i_ld_valid      (i_ld_valid),
      .i_ld_tag        (i_ld_tag),
      .i_ld_data       (i_ld_data),
      .o_iss_valid     (iss_valid),
      .o_iss_ctl       (iss_ctl),
      .o_iss_opnd      (iss_opnd),
      .o_iss_bid_en    (iss_bid_en),
      .o_iss_bid_sel   (iss_bid_sel),
      .i_div_req       (div_req),
      .i_div_d128      (div_req_d128),
      .o_div_grant     (div_grant),
      .i_elem_announce (elem_announce),
      .i_elem_req      (elem_req),
      .i_elem_d128     (elem_req_d128),
      .o_elem_grant    (elem_grant),
      .i_borrow_req    (borrow_req),
      .o_borrow_grant  (borrow_grant)
  );

  vdf_unpack u_unpack (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush_valid(i_flush_valid),
      .i_flush_tag  (i_flush_tag),
      .i_valid      (iss_valid),
      .i_ctl        (iss_ctl),
      .i_opnd       (iss_opnd),
      .i_bid_en     (iss_bid_en),
      .i_bid_sel    (iss_bid_sel),
      .o_valid      (upk_valid),
      .o_upk        (upk)
  );

  // illegal operations pass through vdf_add
  assign add_valid  = upk_valid && (upk.ctl.illegal || op_pipe(upk.ctl.op) == PIPE_ADD);
  assign mul_valid  = upk_valid && !upk.ctl.illegal && op_pipe(upk.ctl.op) == PIPE_MUL;
  assign div_valid  = upk_valid && !upk.ctl.illegal && op_pipe(upk.ctl.op) == PIPE_DIV;
  assign elem_valid = upk_valid && !upk.ctl.illegal && op_pipe(upk.ctl.op) == PIPE_ELEM;
  assign cvt_valid  = upk_valid && !upk.ctl.illegal && op_pipe(upk.ctl.op) == PIPE_CVT;
  assign bin_valid  = upk_valid && !upk.ctl.illegal && op_pipe(upk.ctl.op) == PIPE_BIN;

  vdf_add u_add (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush_valid(i_flush_valid),
      .i_flush_tag  (i_flush_tag),
      .i_valid      (add_valid),
      .i_upk        (upk),
      .o_valid      (add_out_valid),
      .o_rnd        (add_out),
      .o_hold       (add_out_hold)
  );

  vdf_hold u_hold (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush_valid(i_flush_valid),
      .i_flush_tag  (i_flush_tag),
      .i_valid      (add_out_valid),
      .i_rnd        (add_out),
      .i_hold       (add_out_hold),
      .o_valid      (hold_out_valid),
      .o_rnd        (hold_out)
  );

  vdf_mul u_mul (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush_valid   (i_flush_valid),
      .i_flush_tag     (i_flush_tag),
      .i_valid         (mul_valid),
      .i_upk           (upk),
      .i_pass_valid    (pass_in_valid),
      .i_pass          (pass_in),
      .i_bin_pass_valid(bin_pass_in_valid),
      .i_bin_pass      (bin_pass_in),
      .o_pass_valid    (pass_out_valid),
      .o_bin_pass_valid(bin_pass_out_valid),
      .o_pass_prod     (pass_out),
      .o_pass_error    (pass_out_error),
      .o_valid         (mul_out_valid),
      .o_rnd           (mul_out)
  );

  vdf_div u_div (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush_valid(i_flush_valid),
      .i_flush_tag  (i_flush_tag),
      .i_valid      (div_valid),
      .i_upk        (upk),
      .o_req        (div_req),
      .o_req_d128   (div_req_d128),
      .i_grant      (div_grant),
      .o_valid      (div_out_valid),
      .o_rnd        (div_out)
  );

  vdf_elem u_elem (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush_valid (i_flush_valid),
      .i_flush_tag   (i_flush_tag),
      .i_valid       (elem_valid),
      .i_upk         (upk),
      .o_announce    (elem_announce),
      .o_req         (elem_req),
      .o_req_d128    (elem_req_d128),
      .i_grant       (elem_grant),
      .o_valid       (elem_out_valid),
      .o_rnd         (elem_out),
      .o_borrow_req  (borrow_req),
      .i_borrow_grant(borrow_grant),
      .o_pass_valid  (pass_in_valid),
      .o_pass        (pass_in),
      .i_pass_valid  (pass_out_valid),
      .i_pass_prod   (pass_out),
      .i_pass_error  (pass_out_error)
  );

  vdf_cvt u_cvt (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush_valid(i_flush_valid),
      .i_flush_tag  (i_flush_tag),
      .i_valid      (cvt_valid),
      .i_upk        (upk),
      .o_valid      (cvt_out_valid),
      .o_rnd        (cvt_out)
  );

  vdf_bin u_bin (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush_valid(i_flush_valid),
      .i_flush_tag  (i_flush_tag),
      .i_valid      (bin_valid),
      .i_upk        (upk),
      .o_pass_valid (bin_pass_in_valid),
      .o_pass       (bin_pass_in),
      .i_pass_valid (bin_pass_out_valid),
      .i_pass_prod  (pass_out),
      .i_pass_error (pass_out_error),
      .o_valid      (bin_out_valid),
      .o_rnd        (bin_out)
  );

  // round record merge, where vdf_hold zeroes its own record while it is not valid
  assign rnd_valid = hold_out_valid || mul_out_valid || div_out_valid || elem_out_valid ||
                     cvt_out_valid || bin_out_valid;
  assign rnd_in = hold_out | ({$bits(
      rnd_t
  ) {mul_out_valid}} & mul_out) | ({$bits(
      rnd_t
  ) {div_out_valid}} & div_out) | ({$bits(
      rnd_t
  ) {elem_out_valid}} & elem_out) | ({$bits(
      rnd_t
  ) {cvt_out_valid}} & cvt_out) | ({$bits(
      rnd_t
  ) {bin_out_valid}} & bin_out);

  vdf_round u_round (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush_valid (i_flush_valid),
      .i_flush_tag   (i_flush_tag),
      .i_valid       (rnd_valid),
      .i_rnd         (rnd_in),
      .i_trap_enables(trap_enables),
      .o_valid       (res_valid),
      .o_res         (res)
  );

  vdf_retire #(
      .CB_ENTRIES(CB_ENTRIES)
  ) u_retire (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush_valid   (i_flush_valid),
      .i_flush_tag     (i_flush_tag),
      .i_alloc_valid   (alloc_valid),
      .i_alloc_tag     (alloc_tag),
      .i_alloc_dst_en  (alloc_dst_en),
      .i_alloc_dst     (alloc_dst),
      .i_alloc_kind    (alloc_kind),
      .o_cb_room       (cb_room),
      .o_cb_tail       (cb_tail),
      .o_cb_empty      (cb_empty),
      .o_cb_status_busy(cb_status_busy),
      .i_res_valid     (res_valid),
      .i_res           (res),
      .i_src_reg       (src_reg),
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
      .o_trap_tag      (o_trap_tag),
      .o_trap_cause    (o_trap_cause)
  );

  vdf_lsq u_lsq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush_valid(i_flush_valid),
      .i_flush_tag  (i_flush_tag),
      .i_mem_valid  (i_mem_valid),
      .o_mem_ready  (mem_ready),
      .i_mem_store  (i_mem_store),
      .i_mem_wide   (i_mem_wide),
      .i_mem_reg    (i_mem_reg),
      .i_mem_tag    (i_mem_tag),
      .i_ld_valid   (i_ld_valid),
      .i_ld_tag     (i_ld_tag),
      .i_ld_data    (i_ld_data),
      .o_ldc_valid  (ldc_valid),
      .o_ldc_tag    (o_ldc_tag),
      .i_src_reg    (src_reg),
      .i_src_older  (src_older),
      .o_lsq_sb     (lsq_sb),
      .o_tail       (lsq_tail),
      .o_loads      (lsq_loads),
      .o_head       (lsq_head),
      .i_commit     (lsq_commit),
      .i_store_data (lsq_store_data),
      .o_st_valid   (st_valid),
      .i_st_ready   (i_st_ready),
      .o_st_tag     (o_st_tag),
      .o_st_wide    (o_st_wide),
      .o_st_data    (o_st_data)
  );

  // handshakes low in reset
  assign o_op_ready = op_ready && i_rst_n;
  assign o_mem_ready = mem_ready && i_rst_n;
  assign o_st_valid = st_valid && i_rst_n;
  assign o_ldc_valid = ldc_valid && i_rst_n;
  assign o_trap_valid = trap_valid && i_rst_n;
  assign o_opc_valid = res_valid && i_rst_n;

  // completion report
  assign o_opc_tag = res.tag;
  assign o_opc_trap = res.trap;
  assign o_opc_cause = res.cause;
  assign o_opc_int = (res.kind == KIND_INT) ? res.data[INT_W-1:0] : '0;

`ifndef SYNTHESIS
  // core dispatch order
  property p_dispatch_order;
    @(posedge i_clk) disable iff (!i_rst_n) (i_op_valid && i_mem_valid) |-> (tag_older(
        i_op_tag, i_mem_tag
    ) ? (o_op_ready || !o_mem_ready) : (o_mem_ready || !o_op_ready));
  endproperty
  a_dispatch_order :
  assert property (p_dispatch_order);

  a_round_entry_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {hold_out_valid, mul_out_valid, div_out_valid, elem_out_valid, cvt_out_valid, bin_out_valid}
  ));

  a_commit_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmt_valid[1] |-> i_cmt_valid[0]);

  // borrow grants and elementary bound
  a_borrow_on_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) borrow_req |-> borrow_grant);

  logic elem_live_r;
  logic elem_live_d128_r;
  tag_t elem_live_tag_r;
  int   elem_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      elem_live_r <= 1'b0;
    end else if (elem_valid && !flushed(i_flush_valid, i_flush_tag, upk.ctl.tag)) begin
      elem_live_r <= 1'b1;
      elem_live_d128_r <= upk.ctl.d128;
      elem_live_tag_r <= upk.ctl.tag;
      elem_cycles_r <= 1;
    end else if (elem_out_valid || flushed(i_flush_valid, i_flush_tag, elem_live_tag_r)) begin
      elem_live_r <= 1'b0;
    end else begin
      elem_cycles_r <= elem_cycles_r + 1;
    end
  end

  a_elem_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    elem_out_valid |-> elem_live_r &&
                       elem_cycles_r <= (elem_live_d128_r ? ELEM_LAT_D128 : ELEM_LAT_D64));
`endif

endmodule
