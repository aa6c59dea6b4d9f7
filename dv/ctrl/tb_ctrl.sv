module tb_ctrl;
  import vdf_pkg::*;
  import ctrl_tb_pkg::*;

  import "DPI-C" function void ctrl_exit(input int code);

  localparam int CB_ENTRIES = 16;
  localparam int WATCHDOG = 3000;
  localparam int OP_CAPACITY = IQ_DEPTH + CB_ENTRIES;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // core ports
  logic                    op_valid;
  logic      [  OPC_W-1:0] op_opcode;
  logic      [  FMT_W-1:0] op_format;
  logic      [  RND_W-1:0] op_round;
  reg_t                    op_src_a;
  reg_t                    op_src_b;
  reg_t                    op_src_c;
  reg_t                    op_dst;
  tag_t                    op_tag;
  int_t                    op_int;
  logic                    mem_valid;
  logic                    mem_store;
  logic                    mem_wide;
  reg_t                    mem_reg;
  tag_t                    mem_tag;
  logic                    ld_valid;
  tag_t                    ld_tag;
  data_t                   ld_data;
  logic                    st_ready;
  logic      [NUM_CMT-1:0] cmt_valid;
  tag_t      [NUM_CMT-1:0] cmt_tag;
  logic                    flush_valid;
  tag_t                    flush_tag;

  // unit outputs
  logic                    op_ready_raw;
  logic                    mem_ready_raw;
  logic                    st_valid_raw;
  logic                    ldc_valid_raw;
  logic                    trap_valid_raw;
  logic                    op_ready;
  logic                    mem_ready;
  logic                    st_valid;
  logic                    ldc_valid;
  logic                    trap_valid;
  tag_t                    st_tag;
  logic                    st_wide;
  data_t                   st_data;
  tag_t                    ldc_tag;
  tag_t                    trap_tag;
  logic      [CAUSE_W-1:0] trap_cause_out;

  // between the units
  logic                    alloc_valid;
  tag_t                    alloc_tag;
  logic                    alloc_dst_en;
  reg_t                    alloc_dst;
  kind_e                   alloc_kind;
  logic                    cb_room;
  cb_idx_t                 cb_tail;
  logic                    cb_empty;
  logic                    cb_status_busy;
  int_t                    status;
  flags_t                  trap_enables;
  reg_t      [NUM_SRC-1:0] src_reg;
  lsq_mask_t               src_older;
  data_t     [NUM_SRC-1:0] rf_data;
  sb_t       [NUM_SRC-1:0] cb_sb;
  sb_t       [NUM_SRC-1:0] lsq_sb;
  logic                    iss_valid;
  ctl_t                    iss_ctl;
  data_t     [NUM_SRC-1:0] iss_opnd;
  logic                    iss_bid_en;
  logic      [        1:0] iss_bid_sel;
  logic                    res_valid;
  res_t                    res;
  lsq_idx_t                lsq_tail;
  lsq_mask_t               lsq_loads;
  lsq_head_t [NUM_CMT-1:0] lsq_head;
  logic      [NUM_CMT-1:0] lsq_commit;
  data_t     [NUM_CMT-1:0] lsq_store_data;
  logic                    div_req;
  logic                    div_d128;
  logic                    div_grant;
  logic                    elem_announce;
  logic                    elem_req;
  logic                    elem_d128;
  logic                    elem_grant;
  logic                    borrow_req;
  logic                    borrow_grant;

  vdf_issue u_issue (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_op_valid      (op_valid),
      .o_op_ready      (op_ready_raw),
      .i_op_opcode     (op_opcode),
      .i_op_format     (op_format),
      .i_op_round      (op_round),
      .i_op_src_a      (op_src_a),
      .i_op_src_b      (op_src_b),
      .i_op_src_c      (op_src_c),
      .i_op_dst        (op_dst),
      .i_op_tag        (op_tag),
      .i_op_int        (op_int),
      .i_flush_valid   (flush_valid),
      .i_flush_tag     (flush_tag),
      .i_mem_valid     (mem_valid),
      .i_mem_store     (mem_store),
      .i_mem_tag       (mem_tag),
      .i_lsq_ready     (mem_ready_raw),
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
      .i_ld_valid      (ld_valid),
      .i_ld_tag        (ld_tag),
      .i_ld_data       (ld_data),
      .o_iss_valid     (iss_valid),
      .o_iss_ctl       (iss_ctl),
      .o_iss_opnd      (iss_opnd),
      .o_iss_bid_en    (iss_bid_en),
      .o_iss_bid_sel   (iss_bid_sel),
      .i_div_req       (div_req),
      .i_div_d128      (div_d128),
      .o_div_grant     (div_grant),
      .i_elem_announce (elem_announce),
      .i_elem_req      (elem_req),
      .i_elem_d128     (elem_d128),
      .o_elem_grant    (elem_grant),
      .i_borrow_req    (borrow_req),
      .o_borrow_grant  (borrow_grant)
  );

  vdf_retire #(
      .CB_ENTRIES(CB_ENTRIES)
  ) u_retire (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_flush_valid   (flush_valid),
      .i_flush_tag     (flush_tag),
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
      .i_cmt_valid     (cmt_valid),
      .i_cmt_tag       (cmt_tag),
      .i_lsq_head      (lsq_head),
      .o_lsq_commit    (lsq_commit),
      .o_lsq_store_data(lsq_store_data),
      .o_status        (status),
      .o_trap_enables  (trap_enables),
      .o_trap_valid    (trap_valid_raw),
      .o_trap_tag      (trap_tag),
      .o_trap_cause    (trap_cause_out)
  );

  vdf_lsq u_lsq (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_flush_valid(flush_valid),
      .i_flush_tag  (flush_tag),
      .i_mem_valid  (mem_valid),
      .o_mem_ready  (mem_ready_raw),
      .i_mem_store  (mem_store),
      .i_mem_wide   (mem_wide),
      .i_mem_reg    (mem_reg),
      .i_mem_tag    (mem_tag),
      .i_ld_valid   (ld_valid),
      .i_ld_tag     (ld_tag),
      .i_ld_data    (ld_data),
      .o_ldc_valid  (ldc_valid_raw),
      .o_ldc_tag    (ldc_tag),
      .i_src_reg    (src_reg),
      .i_src_older  (src_older),
      .o_lsq_sb     (lsq_sb),
      .o_tail       (lsq_tail),
      .o_loads      (lsq_loads),
      .o_head       (lsq_head),
      .i_commit     (lsq_commit),
      .i_store_data (lsq_store_data),
      .o_st_valid   (st_valid_raw),
      .i_st_ready   (st_ready),
      .o_st_tag     (st_tag),
      .o_st_wide    (st_wide),
      .o_st_data    (st_data)
  );

  ctrl_pipes u_pipes (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_flush_valid (flush_valid),
      .i_flush_tag   (flush_tag),
      .i_iss_valid   (iss_valid),
      .i_iss_ctl     (iss_ctl),
      .i_iss_opnd    (iss_opnd),
      .i_iss_bid_en  (iss_bid_en),
      .i_iss_bid_sel (iss_bid_sel),
      .i_trap_enables(trap_enables),
      .o_res_valid   (res_valid),
      .o_res         (res),
      .o_div_req     (div_req),
      .o_div_d128    (div_d128),
      .i_div_grant   (div_grant),
      .o_elem_announce(elem_announce),
      .o_elem_req    (elem_req),
      .o_elem_d128   (elem_d128),
      .i_elem_grant  (elem_grant),
      .o_borrow_req  (borrow_req),
      .i_borrow_grant(borrow_grant)
  );

  // port gating as in vdf_top
  assign op_ready   = op_ready_raw && rst_n;
  assign mem_ready  = mem_ready_raw && rst_n;
  assign st_valid   = st_valid_raw && rst_n;
  assign ldc_valid  = ldc_valid_raw && rst_n;
  assign trap_valid = trap_valid_raw && rst_n;

  // register-file write ports
  logic  [NUM_CMT-1:0] wr_en;
  reg_t                wr_addr[NUM_CMT];
  data_t               wr_data[NUM_CMT];

`ifdef CTRL_NO_REGFILE_PROBE
  assign wr_en = '0;
  always_comb begin
    for (int i = 0; i < NUM_CMT; i++) begin
      wr_addr[i] = '0;
      wr_data[i] = '0;
    end
  end
`else
  assign wr_en = u_retire.u_regfile.i_wr_en;
  always_comb begin
    for (int i = 0; i < NUM_CMT; i++) begin
      wr_addr[i] = u_retire.u_regfile.i_wr_addr[i];
      wr_data[i] = u_retire.u_regfile.i_wr_data[i];
    end
  end
`endif

  `include "ctrl_core.svh"
  `include "ctrl_tests.svh"

endmodule
