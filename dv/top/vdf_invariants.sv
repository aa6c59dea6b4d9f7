module vdf_invariants
  import vdf_pkg::*;
  import vdf_model_pkg::*;
#(
    parameter int HANG_CYCLES = 30000
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_op_valid,
    input logic                o_op_ready,
    input logic  [  OPC_W-1:0] i_op_opcode,
    input logic  [  FMT_W-1:0] i_op_format,
    input tag_t                i_op_tag,
    input reg_t                i_op_dst,
    input logic                i_mem_valid,
    input logic                o_mem_ready,
    input logic                i_mem_store,
    input reg_t                i_mem_reg,
    input tag_t                i_mem_tag,
    input logic                i_ld_valid,
    input tag_t                i_ld_tag,
    input logic                o_st_valid,
    input logic                i_st_ready,
    input tag_t                o_st_tag,
    input data_t               o_st_data,
    input logic                o_opc_valid,
    input tag_t                o_opc_tag,
    input logic                o_opc_trap,
    input logic                o_ldc_valid,
    input tag_t                o_ldc_tag,
    input logic  [NUM_CMT-1:0] i_cmt_valid,
    input tag_t  [NUM_CMT-1:0] i_cmt_tag,
    input logic                i_flush_valid,
    input tag_t                i_flush_tag,
    input logic                o_trap_valid,
    input tag_t                o_trap_tag,
    input logic  [CAUSE_W-1:0] o_trap_cause,
    input logic  [NUM_CMT-1:0] rf_wr_en,
    input reg_t  [NUM_CMT-1:0] rf_wr_addr,
    input data_t [NUM_CMT-1:0] rf_wr_data,
    input int_t                status
);

  localparam int NUM_TAGS = 1 << TAG_W;

  int unsigned                failures;

  // per-tag record of what the core has handed over
  logic        [NUM_TAGS-1:0] op_live;
  logic        [NUM_TAGS-1:0] op_done;
  logic        [NUM_TAGS-1:0] op_trap;
  logic        [NUM_TAGS-1:0] op_writes;
  logic        [NUM_TAGS-1:0] op_decimal;
  logic        [NUM_TAGS-1:0] ld_live;
  logic        [NUM_TAGS-1:0] ld_arrived;
  logic        [NUM_TAGS-1:0] ld_done;
  logic        [NUM_TAGS-1:0] st_live;
  reg_t                       dst_reg          [NUM_TAGS];
  logic        [   FMT_W-1:0] dst_format       [NUM_TAGS];
  logic        [        15:0] wait_cycles      [NUM_TAGS];

  // the cycle before
  logic                       prev_rst_n;
  int_t                       prev_status;
  logic                       prev_commit;
  logic                       prev_trap_commit;
  tag_t                       prev_trap_tag;
  logic                       prev_st_wait;
  tag_t                       prev_st_tag;
  data_t                      prev_st_data;
  logic                       prev_ld_data;
  tag_t                       prev_ld_tag;

  function automatic logic flushed(tag_t tag);
    return i_flush_valid && tag_older(i_flush_tag, tag);
  endfunction

  function automatic logic [FMT_W-1:0] result_format(logic [OPC_W-1:0] opcode,
                                                     logic [FMT_W-1:0] fmt);
    if (opcode >= OP_CVT_D64DPD && opcode <= OP_CVT_D128BID) return FMT_W'(opcode[1:0]);
    return fmt;
  endfunction

  logic                op_accept;
  logic                mem_accept;
  logic                ld_data_taken;
  logic [ NUM_CMT-1:0] commit_complete;
  logic [ NUM_CMT-1:0] commit_writes;
  logic [ NUM_CMT-1:0] commit_trap;
  logic [NUM_TAGS-1:0] overdue;

  assign op_accept = i_op_valid && o_op_ready;
  assign mem_accept = i_mem_valid && o_mem_ready;
  assign ld_data_taken = i_ld_valid && ld_live[i_ld_tag] && !ld_arrived[i_ld_tag] && !flushed(
      i_ld_tag
  );

  always_comb begin
    for (int k = 0; k < NUM_CMT; k++) begin
      automatic tag_t tag = i_cmt_tag[k];
      commit_complete[k] = (op_live[tag] && op_done[tag]) || (ld_live[tag] && ld_done[tag]) || st_live[tag];
      commit_writes[k] = (op_live[tag] && op_writes[tag] && !op_trap[tag]) || ld_live[tag];
      commit_trap[k] = i_cmt_valid[k] && op_live[tag] && op_trap[tag];
    end
    for (int t = 0; t < NUM_TAGS; t++)
    overdue[t] = op_live[t] && !op_done[t] && wait_cycles[t] >= 16'(HANG_CYCLES);
  end

  // tag bookkeeping
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_live <= '0;
      op_done <= '0;
      op_trap <= '0;
      ld_live <= '0;
      ld_arrived <= '0;
      ld_done <= '0;
      st_live <= '0;
    end else begin
      automatic logic [NUM_TAGS-1:0] next_op_live = op_live;
      automatic logic [NUM_TAGS-1:0] next_ld_live = ld_live;
      automatic logic [NUM_TAGS-1:0] next_st_live = st_live;

      if (op_accept) begin
        next_op_live[i_op_tag] = 1'b1;
        op_done[i_op_tag] <= 1'b0;
        op_trap[i_op_tag] <= 1'b0;
        op_writes[i_op_tag] <= op_writes_dst(opcode_e'(i_op_opcode));
        op_decimal[i_op_tag] <= op_kind(opcode_e'(i_op_opcode)) == KIND_DEC;
        dst_reg[i_op_tag] <= i_op_dst;
        dst_format[i_op_tag] <= result_format(i_op_opcode, i_op_format);
      end
      if (mem_accept && i_mem_store) next_st_live[i_mem_tag] = 1'b1;
      if (mem_accept && !i_mem_store) begin
        next_ld_live[i_mem_tag] = 1'b1;
        ld_arrived[i_mem_tag] <= 1'b0;
        ld_done[i_mem_tag] <= 1'b0;
        dst_reg[i_mem_tag] <= i_mem_reg;
      end
      if (o_opc_valid && !flushed(o_opc_tag)) begin
        op_done[o_opc_tag] <= 1'b1;
        op_trap[o_opc_tag] <= o_opc_trap;
      end
      if (ld_data_taken) ld_arrived[i_ld_tag] <= 1'b1;
      if (o_ldc_valid && !flushed(o_ldc_tag)) ld_done[o_ldc_tag] <= 1'b1;
      for (int k = 0; k < NUM_CMT; k++) begin
        if (i_cmt_valid[k]) begin
          next_op_live[i_cmt_tag[k]] = 1'b0;
          next_ld_live[i_cmt_tag[k]] = 1'b0;
          next_st_live[i_cmt_tag[k]] = 1'b0;
        end
      end
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (flushed(tag_t'(t))) begin
          next_op_live[t] = 1'b0;
          next_ld_live[t] = 1'b0;
          next_st_live[t] = 1'b0;
        end
      end
      op_live <= next_op_live;
      ld_live <= next_ld_live;
      st_live <= next_st_live;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_TAGS; t++)
    wait_cycles[t] <= (i_rst_n && op_live[t] && !op_done[t] && !overdue[t]) ? wait_cycles[t] + 16'd1 : 16'd0;
  end

  always_ff @(posedge i_clk) begin
    prev_rst_n <= i_rst_n;
    prev_status <= status;
    prev_commit <= |i_cmt_valid;
    prev_trap_commit <= i_rst_n && |commit_trap;
    prev_trap_tag <= commit_trap[1] ? i_cmt_tag[1] : i_cmt_tag[0];
    prev_st_wait <= i_rst_n && o_st_valid && !i_st_ready;
    prev_st_tag <= o_st_tag;
    prev_st_data <= o_st_data;
    prev_ld_data <= i_rst_n && ld_data_taken;
    prev_ld_tag <= i_ld_tag;
  end

  function automatic void count_failure(string what);
    failures++;
    if (failures <= 20) $display("INVARIANT %0s at %0t", what, $time);
  endfunction

  logic               op_report;
  logic               ld_report;
  logic               ld_report_due;
  logic [NUM_CMT-1:0] op_write;
  logic [NUM_CMT-1:0] canonical;
  logic               lanes_ordered;
  logic               older_ready;
  tag_t               commit_tag    [NUM_CMT];
  logic [  FMT_W-1:0] write_format  [NUM_CMT];

  assign op_report = o_opc_valid && !flushed(o_opc_tag);
  assign ld_report = o_ldc_valid && !flushed(o_ldc_tag);
  assign ld_report_due = prev_ld_data && !flushed(prev_ld_tag);
  assign lanes_ordered = tag_older(i_cmt_tag[0], i_cmt_tag[1]);
  assign older_ready = tag_older(i_mem_tag, i_op_tag) ? o_mem_ready : o_op_ready;

  always_comb begin
    for (int k = 0; k < NUM_CMT; k++) begin
      commit_tag[k] = i_cmt_tag[k];
      op_write[k] = rf_wr_en[k] && op_live[commit_tag[k]] && op_decimal[commit_tag[k]];
      write_format[k] = dst_format[commit_tag[k]];
      canonical[k] = !op_write[k] || vdf_model_canonical(32'(write_format[k]), rf_wr_data[k]) != 0;
    end
  end

  // every accepted tag completes exactly once or is flushed
  report_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    op_report |-> op_live[o_opc_tag] && !op_done[o_opc_tag])
  else count_failure($sformatf("unexpected report for tag %0d", o_opc_tag));

  load_report_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ld_report |-> ld_live[o_ldc_tag] && ld_arrived[o_ldc_tag] && !ld_done[o_ldc_tag])
  else count_failure($sformatf("unexpected load report for tag %0d", o_ldc_tag));

  load_report_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ld_report_due |-> o_ldc_valid && o_ldc_tag == prev_ld_tag)
  else count_failure($sformatf("load tag %0d not reported after its data", prev_ld_tag));

  no_hang :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) overdue == '0)
  else count_failure("an accepted operation waits too long for its report");

  // commits update the register file in tag order
  commit_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmt_valid[1] |-> i_cmt_valid[0] && lanes_ordered)
  else count_failure("commit lane 1 without an older lane 0");

  for (genvar k = 0; k < NUM_CMT; k++) begin : g_lane
    commit_complete_tag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmt_valid[k] |-> commit_complete[k])
    else count_failure($sformatf("tag %0d committed before it completed", commit_tag[k]));

    write_only_at_commit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rf_wr_en[k] |-> i_cmt_valid[k])
    else count_failure($sformatf("register write on port %0d without a commit", k));

    write_by_writer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmt_valid[k] |-> rf_wr_en[k] == commit_writes[k])
    else count_failure($sformatf("commit of tag %0d: wrong write enable", commit_tag[k]));

    write_destination :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rf_wr_en[k] |-> rf_wr_addr[k] == dst_reg[commit_tag[k]])
    else count_failure($sformatf("commit of tag %0d writes r%0d", commit_tag[k], rf_wr_addr[k]));

    // loads move images unchanged, so only operation results are checked
    write_canonical :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) canonical[k])
    else count_failure($sformatf("tag %0d writes %032h", commit_tag[k], rf_wr_data[k]));
  end

  // flags and registers change only at commit, and a trap record lands with its commit
  status_at_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    prev_rst_n && status != prev_status |-> prev_commit)
  else count_failure($sformatf("status register changed to %016h without a commit", status));

  trap_recorded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_trap_valid |-> status[SR_CAUSE_LSB+:CAUSE_W] == o_trap_cause
      && status[SR_TAG_LSB+:TAG_W] == o_trap_tag)
  else
    count_failure($sformatf(
                  "status register %016h beside the trap of tag %0d cause %0d",
                  status,
                  o_trap_tag,
                  o_trap_cause
                  ));

  trap_after_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_trap_valid |-> prev_trap_commit && o_trap_tag == prev_trap_tag)
  else count_failure($sformatf("trap for tag %0d without a trapping commit", o_trap_tag));

  trap_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prev_trap_commit |-> o_trap_valid)
  else count_failure($sformatf("no trap after committing tag %0d", prev_trap_tag));

  // ports
  quiet_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !o_op_ready && !o_mem_ready && !o_opc_valid && !o_ldc_valid && !o_st_valid
      && !o_trap_valid)
  else count_failure("ready or valid output high during reset");

  store_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    prev_st_wait |-> o_st_valid && o_st_tag == prev_st_tag && o_st_data == prev_st_data)
  else count_failure("store data changed before the load-store unit took it");

  // the testbench core offers the younger lane only while the older one is ready
  dispatch_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_op_valid && i_mem_valid |-> older_ready)
  else count_failure("younger lane offered while the older one was not ready");

endmodule

bind vdf_top vdf_invariants u_invariants (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_op_valid(i_op_valid),
    .o_op_ready(o_op_ready),
    .i_op_opcode(i_op_opcode),
    .i_op_format(i_op_format),
    .i_op_tag(i_op_tag),
    .i_op_dst(i_op_dst),
    .i_mem_valid(i_mem_valid),
    .o_mem_ready(o_mem_ready),
    .i_mem_store(i_mem_store),
    .i_mem_reg(i_mem_reg),
    .i_mem_tag(i_mem_tag),
    .i_ld_valid(i_ld_valid),
    .i_ld_tag(i_ld_tag),
    .o_st_valid(o_st_valid),
    .i_st_ready(i_st_ready),
    .o_st_tag(o_st_tag),
    .o_st_data(o_st_data),
    .o_opc_valid(o_opc_valid),
    .o_opc_tag(o_opc_tag),
    .o_opc_trap(o_opc_trap),
    .o_ldc_valid(o_ldc_valid),
    .o_ldc_tag(o_ldc_tag),
    .i_cmt_valid(i_cmt_valid),
    .i_cmt_tag(i_cmt_tag),
    .i_flush_valid(i_flush_valid),
    .i_flush_tag(i_flush_tag),
    .o_trap_valid(o_trap_valid),
    .o_trap_tag(o_trap_tag),
    .o_trap_cause(o_trap_cause),
    .rf_wr_en(u_retire.u_regfile.i_wr_en),
    .rf_wr_addr(u_retire.u_regfile.i_wr_addr),
    .rf_wr_data(u_retire.u_regfile.i_wr_data),
    .status(u_retire.status_r)
);
