module vdf_cover
  import vdf_pkg::*;
#(
    parameter int CB_ENTRIES = CB_DEPTH
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_flush_valid,
    input logic [   TAG_W-1:0] i_flush_tag,
    input logic                add_out_valid,
    input logic [   TAG_W-1:0] add_out_tag,
    input logic                hold_out_valid,
    input logic [   TAG_W-1:0] hold_out_tag,
    input logic                mul_out_valid,
    input logic [   TAG_W-1:0] mul_out_tag,
    input logic                div_out_valid,
    input logic [   TAG_W-1:0] div_out_tag,
    input logic                elem_out_valid,
    input logic [   TAG_W-1:0] elem_out_tag,
    input logic                cvt_out_valid,
    input logic [   TAG_W-1:0] cvt_out_tag,
    input logic                res_valid,
    input logic [   TAG_W-1:0] res_tag,
    input logic [IQ_DEPTH-1:0] iq_valid,
    input logic [         7:0] cb_count,
    input logic [         7:0] lsq_count,
    input logic [ NUM_CMT-1:0] cb_hit,
    input logic [ NUM_CMT-1:0] lsq_hit,
    input logic                div_req,
    input logic                elem_req,
    input logic                round_valid,
    input logic                round_kind_dec,
    input logic                round_d128,
    input logic                round_bid,
    input logic [   RND_W-1:0] round_mode,
    input logic                round_inexact,
    input logic                o_trap_valid,
    input logic [ CAUSE_W-1:0] o_trap_cause
);

  function automatic logic flushed(logic [TAG_W-1:0] tag);
    return i_flush_valid && tag_older(i_flush_tag, tag);
  endfunction

  // pipe results killed by a flush in their exit cycle
  c_flush_add : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    add_out_valid && flushed(add_out_tag));
  c_flush_hold : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    hold_out_valid && flushed(hold_out_tag));
  c_flush_mul : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    mul_out_valid && flushed(mul_out_tag));
  c_flush_div : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    div_out_valid && flushed(div_out_tag));
  c_flush_elem : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    elem_out_valid && flushed(elem_out_tag));
  c_flush_cvt : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    cvt_out_valid && flushed(cvt_out_tag));
  c_flush_round : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    res_valid && flushed(res_tag));

  // queues full
  c_iq_full : cover property (@(posedge i_clk) disable iff (!i_rst_n) iq_valid == '1);
  c_cb_full : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    cb_count == 8'(CB_ENTRIES));
  c_lsq_full : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    lsq_count == 8'(LSQ_DEPTH));

  // commit lanes
  c_commit_two_lanes : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (cb_hit[0] || lsq_hit[0]) && (cb_hit[1] || lsq_hit[1]));
  c_commit_two_cb : cover property (@(posedge i_clk) disable iff (!i_rst_n) cb_hit == '1);
  c_commit_two_lsq : cover property (@(posedge i_clk) disable iff (!i_rst_n) lsq_hit == '1);
  c_commit_cb_lsq : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    cb_hit[0] && lsq_hit[1]);
  c_commit_lsq_cb : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    lsq_hit[0] && cb_hit[1]);

  // late-result requests raised together or one cycle apart
  logic div_req_r;
  logic elem_req_r;
  logic div_rose_r;
  logic elem_rose_r;
  logic div_rose;
  logic elem_rose;

  assign div_rose = div_req && !div_req_r;
  assign elem_rose = elem_req && !elem_req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      div_req_r <= 1'b0;
      elem_req_r <= 1'b0;
      div_rose_r <= 1'b0;
      elem_rose_r <= 1'b0;
    end else begin
      div_req_r <= div_req;
      elem_req_r <= elem_req;
      div_rose_r <= div_rose;
      elem_rose_r <= elem_rose;
    end
  end

  c_div_elem_same_cycle : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    div_rose && elem_rose);
  c_div_then_elem : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    div_rose_r && elem_rose);
  c_elem_then_div : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    elem_rose_r && div_rose);
  c_div_elem_waiting : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    div_req && elem_req);

  // inexact decimal results in every direction and format
  logic round_hit;

  assign round_hit = round_valid && round_kind_dec && round_inexact;

  c_round_d64_dpd_even : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    round_hit && !round_d128 && !round_bid && round_mode == RM_TIES_EVEN);
  c_round_d64_dpd_away : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    round_hit && !round_d128 && !round_bid && round_mode == RM_TIES_AWAY);
  c_round_d64_dpd_up : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    round_hit && !round_d128 && !round_bid && round_mode == RM_UP);
  c_round_d64_dpd_down : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    round_hit && !round_d128 && !round_bid && round_mode == RM_DOWN);
  c_round_d64_dpd_zero : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    round_hit && !round_d128 && !round_bid && round_mode == RM_ZERO);

  c_round_d64_bid_even : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    round_hit && !round_d128 && round_bid && round_mode == RM_TIES_EVEN);
  c_round_d64_bid_away : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    round_hit && !round_d128 && round_bid && round_mode == RM_TIES_AWAY);
  c_round_d64_bid_up : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    round_hit && !round_d128 && round_bid && round_mode == RM_UP);
  c_round_d64_bid_down : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    round_hit && !round_d128 && round_bid && round_mode == RM_DOWN);
  c_round_d64_bid_zero : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    round_hit && !round_d128 && round_bid && round_mode == RM_ZERO);

  c_round_d128_dpd_even : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    round_hit && round_d128 && !round_bid && round_mode == RM_TIES_EVEN);
  c_round_d128_dpd_away : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    round_hit && round_d128 && !round_bid && round_mode == RM_TIES_AWAY);
  c_round_d128_dpd_up : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    round_hit && round_d128 && !round_bid && round_mode == RM_UP);
  c_round_d128_dpd_down : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    round_hit && round_d128 && !round_bid && round_mode == RM_DOWN);
  c_round_d128_dpd_zero : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    round_hit && round_d128 && !round_bid && round_mode == RM_ZERO);

  c_round_d128_bid_even : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    round_hit && round_d128 && round_bid && round_mode == RM_TIES_EVEN);
  c_round_d128_bid_away : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    round_hit && round_d128 && round_bid && round_mode == RM_TIES_AWAY);
  c_round_d128_bid_up : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    round_hit && round_d128 && round_bid && round_mode == RM_UP);
  c_round_d128_bid_down : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    round_hit && round_d128 && round_bid && round_mode == RM_DOWN);
  c_round_d128_bid_zero : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    round_hit && round_d128 && round_bid && round_mode == RM_ZERO);

  // traps taken at commit
  c_trap_invalid : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_trap_valid && o_trap_cause == CAUSE_INVALID);
  c_trap_divzero : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_trap_valid && o_trap_cause == CAUSE_DIVZERO);
  c_trap_overflow : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_trap_valid && o_trap_cause == CAUSE_OVERFLOW);
  c_trap_underflow : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_trap_valid && o_trap_cause == CAUSE_UNDERFLOW);
  c_trap_inexact : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_trap_valid && o_trap_cause == CAUSE_INEXACT);
  c_trap_data : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_trap_valid && o_trap_cause == CAUSE_DATA);
  c_trap_illegal : cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_trap_valid && o_trap_cause == CAUSE_ILLEGAL);

endmodule

bind vdf_top vdf_cover #(
    .CB_ENTRIES(CB_ENTRIES)
) u_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_flush_valid(i_flush_valid),
    .i_flush_tag(i_flush_tag),
    .add_out_valid(add_out_valid),
    .add_out_tag(add_out.tag),
    .hold_out_valid(hold_out_valid),
    .hold_out_tag(hold_out.tag),
    .mul_out_valid(mul_out_valid),
    .mul_out_tag(mul_out.tag),
    .div_out_valid(div_out_valid),
    .div_out_tag(div_out.tag),
    .elem_out_valid(elem_out_valid),
    .elem_out_tag(elem_out.tag),
    .cvt_out_valid(cvt_out_valid),
    .cvt_out_tag(cvt_out.tag),
    .res_valid(res_valid),
    .res_tag(res.tag),
    .iq_valid(u_issue.iq_valid_r),
    .cb_count(8'(u_retire.count_r)),
    .lsq_count(8'(u_lsq.count_r)),
    .cb_hit(u_retire.cb_hit),
    .lsq_hit(u_retire.lsq_hit),
    .div_req(div_req),
    .elem_req(elem_req),
    .round_valid(u_round.align_valid_r),
    .round_kind_dec(u_round.align_r.ctl.kind == KIND_DEC),
    .round_d128(u_round.align_r.ctl.d128),
    .round_bid(u_round.align_r.ctl.bid),
    .round_mode(u_round.align_r.rmode),
    .round_inexact(u_round.inexact),
    .o_trap_valid(o_trap_valid),
    .o_trap_cause(o_trap_cause)
);
