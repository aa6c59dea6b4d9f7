module vdf_retire_formal_tb;

  import vdf_pkg::*;

  localparam int CYCLES = 20000;
  localparam int CB_ENTRIES = 4;
  localparam int RES_WINDOW = 6;
  localparam int CMT_WINDOW = 3;
  localparam int RETIRE_BOUND = 14;

  logic                clk;
  logic                rst_n;
  logic                flush_valid;
  tag_t                flush_tag;
  logic                alloc_valid;
  tag_t                alloc_tag;
  logic                alloc_dst_en;
  reg_t                alloc_dst;
  kind_e               alloc_kind;
  logic                res_valid;
  res_t                res;
  reg_t  [NUM_SRC-1:0] src_reg;
  logic  [NUM_CMT-1:0] cmt_valid;
  tag_t  [NUM_CMT-1:0] cmt_tag;
  tag_t                tag_base;

  // allocation and commit counts, and the longest life seen
  tag_t                next_tag;
  int                  allocated = 0;
  int                  committed = 0;
  int                  dual = 0;
  int                  flushes = 0;
  int                  traps = 0;
  int                  max_age = 0;
  logic                lazy;

  vdf_retire_formal #(
      .CB_ENTRIES  (CB_ENTRIES),
      .RES_WINDOW  (RES_WINDOW),
      .CMT_WINDOW  (CMT_WINDOW),
      .RETIRE_BOUND(RETIRE_BOUND)
  ) u_formal (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_flush_valid (flush_valid),
      .i_flush_tag   (flush_tag),
      .i_alloc_valid (alloc_valid),
      .i_alloc_tag   (alloc_tag),
      .i_alloc_dst_en(alloc_dst_en),
      .i_alloc_dst   (alloc_dst),
      .i_alloc_kind  (alloc_kind),
      .i_res_valid   (res_valid),
      .i_res         (res),
      .i_src_reg     (src_reg),
      .i_cmt_valid   (cmt_valid),
      .i_cmt_tag     (cmt_tag),
      .i_tag_base    (tag_base)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // oldest live tag, which anchors the tag window
  function automatic tag_t oldest_tag();
    tag_t oldest;
    oldest = next_tag;
    for (int i = 0; i < CB_ENTRIES; i++) begin
      if (u_formal.shadow_valid_r[i] && tag_older(u_formal.shadow_tag_r[i], oldest)) begin
        oldest = u_formal.shadow_tag_r[i];
      end
    end
    return oldest;
  endfunction

  // one result, forced for an entry at the end of its window
  task automatic drive_result();
    int pick;
    pick = -1;
    for (int i = 0; i < CB_ENTRIES; i++) begin
      if (u_formal.shadow_valid_r[i] && !u_formal.shadow_done_r[i]) begin
        if (int'(u_formal.age_r[i]) >= RES_WINDOW - 1) begin
          pick = i;
        end else if (pick < 0 && !lazy && $urandom_range(0, 2) == 0) begin
          pick = i;
        end
      end
    end
    res = '0;
    res_valid = pick >= 0;
    if (pick >= 0) begin
      res.tag = u_formal.shadow_tag_r[pick];
      res.cb_idx = cb_idx_t'(pick);
      res.kind = u_formal.shadow_kind_r[pick];
      res.dst_en = u_formal.shadow_dst_en_r[pick];
      res.dst = u_formal.shadow_dst_r[pick];
      res.data = {$urandom, $urandom, $urandom, $urandom};
      res.flags = FLAG_W'($urandom);
      res.trap = $urandom_range(0, 9) == 0;
      res.cause = res.trap ? CAUSE_W'($urandom_range(1, 7)) : CAUSE_NONE;
    end
  endtask

  // commits of the ready oldest entries, forced at the end of the commit window
  task automatic drive_commit();
    logic force_head;
    force_head = u_formal.head_ready && int'(u_formal.head_wait_r) >= CMT_WINDOW - 1;
    cmt_valid = '0;
    cmt_tag = '0;
    if (u_formal.head_ready && (force_head || (!lazy && $urandom_range(0, 1) == 0))) begin
      cmt_valid[0] = 1'b1;
      cmt_tag[0]   = u_formal.lane_tag[0];
      if (!u_formal.head_trap && u_formal.lane_ready[1] && !lazy && $urandom_range(0, 1) == 0) begin
        cmt_valid[1] = 1'b1;
        cmt_tag[1]   = u_formal.lane_tag[1];
      end
    end
  endtask

  // flush behind the youngest committed tag, and no allocation beside it
  task automatic drive_flush();
    tag_t floor_tag;
    int   distance;
    floor_tag = cmt_valid[1] ? cmt_tag[1] : cmt_valid[0] ? cmt_tag[0] : oldest_tag();
    distance = int'(tag_t'(next_tag - floor_tag));
    flush_valid = distance > 1 && !lazy && $urandom_range(0, 29) == 0;
    flush_tag = floor_tag + tag_t'($urandom_range(0, distance - 1));
  endtask

  task automatic drive_alloc();
    alloc_valid = !flush_valid && u_formal.cb_room && int'(tag_t'(next_tag - oldest_tag())) < 56 &&
        (lazy || $urandom_range(0, 2) != 0);
    alloc_tag = next_tag;
    alloc_dst_en = $urandom_range(0, 3) != 0;
    alloc_dst = reg_t'($urandom);
    alloc_kind = kind_e'($urandom_range(0, 4));
    src_reg = {reg_t'($urandom), reg_t'($urandom), reg_t'($urandom)};
  endtask

  initial begin
    rst_n = 1'b0;
    lazy = 1'b0;
    next_tag = tag_t'($urandom);
    flush_valid = 1'b0;
    flush_tag = '0;
    alloc_valid = 1'b0;
    alloc_tag = '0;
    alloc_dst_en = 1'b0;
    alloc_dst = '0;
    alloc_kind = KIND_NONE;
    res_valid = 1'b0;
    res = '0;
    src_reg = '0;
    cmt_valid = '0;
    cmt_tag = '0;
    tag_base = '0;
    repeat (3) @(posedge clk);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n = !(cycle % 5000 == 4000 || cycle % 5000 == 4001);
      if (!rst_n) begin
        alloc_valid = 1'b0;
        res_valid   = 1'b0;
        cmt_valid   = '0;
        flush_valid = 1'b0;
        continue;
      end
      // every fourth stretch of 500 cycles answers as late as the windows allow
      lazy = cycle % 2000 >= 1500;
      tag_base = oldest_tag() - 1'b1;
      drive_result();
      drive_commit();
      drive_flush();
      drive_alloc();
      #1;
      if (alloc_valid) begin
        allocated++;
        next_tag = next_tag + 1'b1;
      end
      committed += int'(cmt_valid[0]) + int'(cmt_valid[1]);
      dual += int'(cmt_valid[1]);
      flushes += int'(flush_valid);
      traps += int'(u_formal.trap_valid);
      for (int i = 0; i < CB_ENTRIES; i++) begin
        if (u_formal.shadow_valid_r[i] && int'(u_formal.age_r[i]) > max_age) begin
          max_age = int'(u_formal.age_r[i]);
        end
      end
    end
    $display("vdf_retire_formal_tb: %0d allocated, %0d committed (%0d in lane 1)", allocated,
             committed, dual);
    $display("vdf_retire_formal_tb: %0d flushes, %0d traps", flushes, traps);
    $display("vdf_retire_formal_tb: oldest entry %0d cycles after allocation", max_age);
    if (committed < CYCLES / 4 || dual == 0 || flushes == 0 || traps == 0 ||
        max_age < RETIRE_BOUND) begin
      $fatal(1, "vdf_retire_formal_tb: stimulus too thin");
    end
    $display("vdf_retire_formal_tb: PASS");
    $finish;
  end

endmodule
