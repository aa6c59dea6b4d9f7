module vdf_issue_formal_tb;

  import vdf_pkg::*;

  localparam int CYCLES = 20000;
  localparam int ENV_WAIT = 2;
  localparam int UNIT_WAIT = ELEM_LEAD + 6;
  localparam int PASS_MAX = 3;

  logic                    clk;
  logic                    rst_n = 1'b0;
  logic                    op_valid = 1'b0;
  logic      [  OPC_W-1:0] op_opcode = '0;
  logic      [  FMT_W-1:0] op_format = '0;
  logic      [  RND_W-1:0] op_round = '0;
  logic      [  RND_W-1:0] op_sr_round = '0;
  tag_t                    op_tag = '0;
  logic                    flush_valid = 1'b0;
  tag_t                    flush_tag = '0;
  logic                    mem_valid = 1'b0;
  logic                    mem_store = 1'b0;
  tag_t                    mem_tag = '0;
  lsq_mask_t               lsq_free = '0;
  logic                    cb_room = 1'b1;
  logic                    cb_empty = 1'b1;
  logic                    cb_status_busy = 1'b0;
  logic      [NUM_SRC-1:0] cb_hit = '0;
  logic      [NUM_SRC-1:0] cb_done = '0;
  tag_t                    cb_tag = '0;
  logic      [NUM_SRC-1:0] lsq_hit = '0;
  logic      [NUM_SRC-1:0] lsq_done = '0;
  tag_t                    lsq_tag = '0;
  logic                    res_valid = 1'b0;
  tag_t                    res_tag = '0;
  logic                    ld_valid = 1'b0;
  tag_t                    ld_tag = '0;
  logic                    div_req = 1'b0;
  logic                    div_d128 = 1'b0;
  logic                    elem_announce = 1'b0;
  logic                    elem_req = 1'b0;
  logic                    elem_d128 = 1'b0;
  logic                    borrow_req = 1'b0;
  tag_t                    tag_base = '0;

  // dispatch and flush counts, and the longest waits seen
  tag_t                    next_tag = '0;
  int                      accepted = 0;
  int                      issued = 0;
  int                      flushes = 0;
  int                      late_grants = 0;
  int                      borrows = 0;
  int                      announcements = 0;
  int                      conversions = 0;
  int                      conversions_beside_elem = 0;
  int                      mem_accepted = 0;
  int                      same_cycle_loads = 0;
  int                      older_load_issues = 0;
  int                      max_age = 0;
  int                      max_head_wait = 0;
  logic                    lazy = 1'b0;

  vdf_issue_formal #(
      .ENV_WAIT (ENV_WAIT),
      .UNIT_WAIT(UNIT_WAIT),
      .PASS_MAX (PASS_MAX)
  ) u_formal (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_op_valid      (op_valid),
      .i_op_opcode     (op_opcode),
      .i_op_format     (op_format),
      .i_op_round      (op_round),
      .i_op_sr_round   (op_sr_round),
      .i_op_tag        (op_tag),
      .i_flush_valid   (flush_valid),
      .i_flush_tag     (flush_tag),
      .i_mem_valid     (mem_valid),
      .i_mem_store     (mem_store),
      .i_mem_tag       (mem_tag),
      .i_lsq_free      (lsq_free),
      .i_cb_room       (cb_room),
      .i_cb_empty      (cb_empty),
      .i_cb_status_busy(cb_status_busy),
      .i_cb_hit        (cb_hit),
      .i_cb_done       (cb_done),
      .i_cb_tag        (cb_tag),
      .i_lsq_hit       (lsq_hit),
      .i_lsq_done      (lsq_done),
      .i_lsq_tag       (lsq_tag),
      .i_res_valid     (res_valid),
      .i_res_tag       (res_tag),
      .i_ld_valid      (ld_valid),
      .i_ld_tag        (ld_tag),
      .i_div_req       (div_req),
      .i_div_d128      (div_d128),
      .i_elem_announce (elem_announce),
      .i_elem_req      (elem_req),
      .i_elem_d128     (elem_d128),
      .i_borrow_req    (borrow_req),
      .i_tag_base      (tag_base)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic logic [OPC_W-1:0] random_opcode();
    logic [OPC_W-1:0] pick;
    pick = OPC_W'($urandom_range(0, 63));
    if ($urandom_range(0, 15) != 0) begin
      while (!op_legal(pick)) begin pick = OPC_W'($urandom_range(0, 63));
          end
    end
    return pick;
  endfunction

  // distance of the oldest tag in flight behind the next tag
  function automatic int span();
    int oldest;
    oldest = 0;
    for (int p = 0; p < IQ_DEPTH; p++) begin
      if (u_formal.shadow_valid_r[p]) begin
        oldest = oldest > int'(tag_t'(next_tag - u_formal.shadow_tag_r[p])) ? oldest :
            int'(tag_t'(next_tag - u_formal.shadow_tag_r[p]));
      end
    end
    if (u_formal.div_busy) begin
      oldest = oldest > int'(tag_t'(next_tag - u_formal.dut.u_reserve.div_tag_r)) ? oldest :
          int'(tag_t'(next_tag - u_formal.dut.u_reserve.div_tag_r));
    end
    if (u_formal.elem_busy) begin
      oldest = oldest > int'(tag_t'(next_tag - u_formal.dut.u_reserve.elem_tag_r)) ? oldest :
          int'(tag_t'(next_tag - u_formal.dut.u_reserve.elem_tag_r));
    end
    for (int i = 0; i < LSQ_DEPTH; i++) begin
      if (u_formal.lsq_busy_r[i]) begin
        oldest = oldest > int'(tag_t'(next_tag - u_formal.lsq_tag_r[i])) ? oldest :
            int'(tag_t'(next_tag - u_formal.lsq_tag_r[i]));
      end
    end
    return oldest;
  endfunction

  // operation and memory lanes in program order, flush and tag window
  task automatic drive_dispatch();
    int   distance;
    logic mem_first;
    distance = span();
    tag_base = next_tag - tag_t'(distance > 0 ? distance : 1);
    flush_valid = distance > 1 && $urandom_range(0, 39) == 0;
    flush_tag = next_tag - tag_t'($urandom_range(1, distance > 1 ? distance : 1));
    op_valid = distance < 56 && $urandom_range(0, 3) != 0;
    mem_valid = distance < 56 && $urandom_range(0, 2) == 0;
    mem_store = $urandom_range(0, 3) == 0;
    mem_first = $urandom_range(0, 1) != 0;
    op_tag = next_tag;
    mem_tag = next_tag;
    // the younger lane only beside an older lane that is ready
    if (op_valid && mem_valid && mem_first) begin
      op_tag   = next_tag + 1'b1;
      op_valid = u_formal.lsq_ready;
    end else if (op_valid && mem_valid) begin
      mem_tag   = next_tag + 1'b1;
      mem_valid = u_formal.op_ready;
    end

    // loads and stores leave at random, and before they age out of the tag window
    for (int i = 0; i < LSQ_DEPTH; i++) begin
      lsq_free[i] = u_formal.lsq_busy_r[i] &&
          (int'(tag_t'(next_tag - u_formal.lsq_tag_r[i])) >= 40 || $urandom_range(0, 7) == 0);
    end
    op_opcode = random_opcode();
    op_format = $urandom_range(0, 15) == 0 ? FMT_W'($urandom_range(4, 7)) :
        FMT_W'($urandom_range(0, 3));
    op_round = RND_W'($urandom_range(0, 7));
    op_sr_round = RND_W'($urandom_range(0, 7));
  endtask

  // The CB conditions and sources of a waiting head, once met, stay met until it issues.
  task automatic drive_head();
    logic hold_back;
    hold_back = !u_formal.env_ok_r && int'(u_formal.env_wait_r) < ENV_WAIT &&
        (lazy || $urandom_range(0, 2) == 0);
    cb_tag = tag_t'($urandom);
    lsq_tag = cb_tag + tag_t'($urandom_range(1, 127));
    res_tag = $urandom_range(0, 1) != 0 ? cb_tag : tag_t'($urandom);
    ld_tag = $urandom_range(0, 1) != 0 ? lsq_tag : tag_t'($urandom);
    res_valid = $urandom_range(0, 1) != 0;
    ld_valid = $urandom_range(0, 1) != 0;
    cb_hit = NUM_SRC'($urandom);
    lsq_hit = NUM_SRC'($urandom);
    cb_done = NUM_SRC'($urandom);
    lsq_done = NUM_SRC'($urandom);
    cb_room = 1'b1;
    cb_status_busy = 1'b0;
    cb_empty = $urandom_range(0, 1) != 0;
    #1;
    if (hold_back) begin
      case ($urandom_range(
          0, 2
      ))
        0: cb_room = 1'b0;
        1: cb_status_busy = 1'b1;
        default: cb_empty = 1'b0;
      endcase
      #1;
    end
    if (!hold_back || !u_formal.head_valid || u_formal.env_ok) begin
      cb_room = 1'b1;
      cb_status_busy = 1'b0;
      cb_empty = 1'b1;
      cb_hit = '0;
      lsq_hit = '0;
    end
  endtask

  // divide and elementary units, with their borrowed passes
  task automatic drive_units();
    logic div_live;
    logic elem_live;
    div_live = u_formal.div_busy && !u_formal.div_flushed;
    elem_live = u_formal.elem_busy && !u_formal.elem_flushed;
    div_d128 = $urandom_range(0, 1) != 0;
    elem_d128 = $urandom_range(0, 1) != 0;
    div_req = div_live && (u_formal.div_hold_r || int'(u_formal.div_wait_r) >= UNIT_WAIT - 1 ||
                           (!lazy && $urandom_range(0, 3) == 0));
    borrow_req = 1'b0;
    elem_req = 1'b0;
    elem_announce = 1'b0;
    if (elem_live) begin
      if (u_formal.announce_live) begin
        elem_req = u_formal.announce_left_r == 5'd1;
      end else if (u_formal.borrow_hold_r) begin
        borrow_req = 1'b1;
      end else if (u_formal.elem_hold_r || int'(u_formal.elem_wait_r) >= UNIT_WAIT - 1) begin
        elem_req = 1'b1;
      end else if (!u_formal.announced_r && u_formal.pass_count_r < 2'(PASS_MAX) &&
                   (lazy || $urandom_range(
              0, 2
          ) == 0)) begin
        borrow_req = 1'b1;
      end else if (!u_formal.announced_r && !u_formal.asked_r &&
                   int'(u_formal.elem_wait_r) + ELEM_LEAD + 1 < UNIT_WAIT &&
                   $urandom_range(
              0, 1
          ) == 0) begin
        elem_announce = 1'b1;
      end else begin
        elem_req = !lazy && $urandom_range(0, 3) == 0;
      end
    end
  endtask

  initial begin
    repeat (3) @(posedge clk);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n = !(cycle % 5000 == 4000 || cycle % 5000 == 4001);
      if (!rst_n) begin
        op_valid = 1'b0;
        mem_valid = 1'b0;
        flush_valid = 1'b0;
        div_req = 1'b0;
        elem_announce = 1'b0;
        elem_req = 1'b0;
        borrow_req = 1'b0;
        continue;
      end
      // every fourth stretch of 500 cycles answers as late as the windows allow
      lazy = cycle % 2000 >= 1500;
      drive_dispatch();
      #1;
      drive_units();
      #1;
      drive_head();
      #1;
      if (u_formal.accepted) begin
        accepted++;
        next_tag = next_tag + 1'b1;
        same_cycle_loads += int'(u_formal.dut.in_same_load);
      end
      if (u_formal.mem_accepted) begin
        mem_accepted++;
        next_tag = next_tag + 1'b1;
      end
      if (u_formal.alloc_valid && (u_formal.dut.head_entry_r.older_loads & u_formal.lsq_loads) != '0)
      begin
        older_load_issues++;
      end
      issued += int'(u_formal.alloc_valid);
      if (u_formal.alloc_valid && u_formal.dut.head_entry_r.pipe == PIPE_BIN) begin
        conversions++;
        conversions_beside_elem += int'(u_formal.elem_busy);
      end
      flushes += int'(flush_valid);
      late_grants += int'(u_formal.div_grant || u_formal.elem_grant);
      borrows += int'(u_formal.borrow_grant);
      announcements += int'(elem_announce);
      if (u_formal.alloc_valid && int'(u_formal.age_r[0]) > max_age) begin
        max_age = int'(u_formal.age_r[0]);
      end
      if (u_formal.alloc_valid && int'(u_formal.head_wait_r) > max_head_wait) begin
        max_head_wait = int'(u_formal.head_wait_r);
      end
    end
    $display(
        "vdf_issue_formal_tb: %0d accepted, %0d issued, %0d flushes, %0d late grants, %0d borrows",
        accepted, issued, flushes, late_grants, borrows);
    $display("vdf_issue_formal_tb: %0d announced elementary results", announcements);
    $display("vdf_issue_formal_tb: %0d binary64 conversions, %0d beside an elementary operation",
             conversions, conversions_beside_elem);
    $display("vdf_issue_formal_tb: %0d loads and stores, %0d operations beside an older load",
             mem_accepted, same_cycle_loads);
    $display("vdf_issue_formal_tb: %0d issues with older loads held", older_load_issues);
    $display("vdf_issue_formal_tb: longest head wait %0d, oldest issue %0d cycles after dispatch",
             max_head_wait, max_age);
    if (issued < CYCLES / 4 || flushes == 0 || late_grants == 0 || borrows == 0 ||
        announcements == 0 || same_cycle_loads == 0 || older_load_issues < CYCLES / 20 ||
        conversions < CYCLES / 200 || conversions_beside_elem == 0) begin
      $fatal(1, "vdf_issue_formal_tb: stimulus too thin");
    end
    $display("vdf_issue_formal_tb: PASS");
    $finish;
  end

endmodule
