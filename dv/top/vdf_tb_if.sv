interface vdf_tb_if
  import vdf_pkg::*;
(
    input logic clk
);

  logic                rst_n;

  // operation lane
  logic                op_valid;
  logic                op_ready;
  logic  [  OPC_W-1:0] op_opcode;
  logic  [  FMT_W-1:0] op_format;
  logic  [  RND_W-1:0] op_round;
  reg_t                op_src_a;
  reg_t                op_src_b;
  reg_t                op_src_c;
  reg_t                op_dst;
  tag_t                op_tag;
  int_t                op_int;

  // memory lane
  logic                mem_valid;
  logic                mem_ready;
  logic                mem_store;
  logic                mem_wide;
  reg_t                mem_reg;
  tag_t                mem_tag;

  // load and store data
  logic                ld_valid;
  tag_t                ld_tag;
  data_t               ld_data;
  logic                st_valid;
  logic                st_ready;
  tag_t                st_tag;
  logic                st_wide;
  data_t               st_data;

  // completion, commit, flush and trap
  logic                opc_valid;
  tag_t                opc_tag;
  logic                opc_trap;
  logic  [CAUSE_W-1:0] opc_cause;
  int_t                opc_int;
  logic                ldc_valid;
  tag_t                ldc_tag;
  logic  [NUM_CMT-1:0] cmt_valid;
  tag_t  [NUM_CMT-1:0] cmt_tag;
  logic                flush_valid;
  tag_t                flush_tag;
  logic                trap_valid;
  tag_t                trap_tag;
  logic  [CAUSE_W-1:0] trap_cause;

  // observation points
  logic  [NUM_CMT-1:0] rf_wr_en;
  reg_t  [NUM_CMT-1:0] rf_wr_addr;
  data_t [NUM_CMT-1:0] rf_wr_data;
  int_t                status;
  logic                add_in_valid;
  tag_t                add_in_tag;
  logic                add_out_valid;
  tag_t                add_out_tag;
  logic                mul_in_valid;
  tag_t                mul_in_tag;
  logic                mul_out_valid;
  tag_t                mul_out_tag;
  logic                div_in_valid;
  tag_t                div_in_tag;
  logic                div_out_valid;
  tag_t                div_out_tag;
  logic                div_req;
  logic                elem_in_valid;
  tag_t                elem_in_tag;
  logic                elem_out_valid;
  tag_t                elem_out_tag;
  logic                elem_req;
  logic                cvt_in_valid;
  tag_t                cvt_in_tag;
  logic                cvt_out_valid;
  tag_t                cvt_out_tag;
  logic                bin_in_valid;
  tag_t                bin_in_tag;
  logic                bin_out_valid;
  tag_t                bin_out_tag;
  int                  invariant_failures;

endinterface
