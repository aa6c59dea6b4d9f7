module vdf_operand_select
  import vdf_pkg::*;
(
    input  logic  i_cb_hit,
    input  logic  i_cb_done,
    input  tag_t  i_cb_tag,
    input  data_t i_cb_data,
    input  logic  i_lsq_hit,
    input  logic  i_lsq_done,
    input  tag_t  i_lsq_tag,
    input  logic  i_lsq_wide,
    input  data_t i_lsq_data,
    input  data_t i_rf_data,
    input  logic  i_res_valid,
    input  tag_t  i_res_tag,
    input  data_t i_res_data,
    input  logic  i_ld_valid,
    input  tag_t  i_ld_tag,
    input  data_t i_ld_data,
    output logic  o_ready,
    output data_t o_data
);

  logic  from_cb;
  logic  from_lsq;
  logic  res_hit;
  logic  ld_hit;
  data_t ld_data;

  // youngest producer
  assign from_cb  = i_cb_hit && !(i_lsq_hit && tag_older(i_cb_tag, i_lsq_tag));
  assign from_lsq = i_lsq_hit && !from_cb;

  // same-cycle bypass
  assign res_hit  = i_res_valid && i_res_tag == i_cb_tag;
  assign ld_hit   = i_ld_valid && i_ld_tag == i_lsq_tag;
  assign ld_data  = i_lsq_wide ? i_ld_data : {{(DATA_W - INT_W) {1'b0}}, i_ld_data[INT_W-1:0]};

  always_comb begin
    o_ready = 1'b1;
    o_data  = i_rf_data;
    if (from_cb) begin
      o_ready = i_cb_done || res_hit;
      o_data  = i_cb_done ? i_cb_data : i_res_data;
    end else if (from_lsq) begin
      o_ready = i_lsq_done || ld_hit;
      o_data  = i_lsq_done ? i_lsq_data : ld_data;
    end
  end

`ifndef SYNTHESIS
  // load and operation tags differ
  always_comb begin
    if (i_cb_hit && i_lsq_hit) begin
      a_distinct_producers : assert (i_cb_tag != i_lsq_tag);
    end
  end
`endif

endmodule
