package ctrl_tb_pkg;
  import vdf_pkg::*;

  // check counters
  int unsigned passed;
  int unsigned failed;
  int unsigned shown;
  int cycle;

  // pipe model controls
  int borrow_pct;
  int borrow_force_cycle = -1;
  int borrow_force_passes = 1;
  int late_min = 10;
  int late_max = 44;
  int late_latency[2] = '{-1, -1};
  int elem_pass_pct = 70;

  // elementary operations seen by the model: passes and announced results
  int elem_passes;
  int elem_pass_refused;
  int elem_announced;
  int elem_announce_at;
  int elem_announce_late;
  int elem_announce_worst;
  int mul_beside_elem;

  // cycles of the last late result of each unit
  int late_ready_at[2];
  int late_grant_at[2];
  int late_rl[2];

  // binary64 conversions seen by the model
  int bin_issued;
  int bin_beside_mul;
  int bin_beside_elem;
  int bin_flushed;

  // longest wait of a late result for its grant, by result format
  int late_wait_worst[2];

  // borrowed passes seen by the model
  int borrow_grants;
  int borrow_max_wait;

  // late results granted, and those flushed while requesting
  int late_grants;
  int late_flushed_requesting;

  localparam int SHOW_LIMIT = 40;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (shown < SHOW_LIMIT) $display("[%0d] FAIL %s", cycle, what);
      shown++;
    end
  endfunction

  // modelled result of one operation
  typedef struct packed {
    data_t  data;
    int_t   int_val;
    flags_t flags;
    logic   data_exc;
  } value_t;

  function automatic data_t rotl(data_t x, int n);
    return (x << n) | (x >> (DATA_W - n));
  endfunction

  // decimal sources of every pipe except conversions are masked to the format width
  function automatic value_t op_value(opcode_e op, logic d128, logic illegal, data_t a, data_t b,
                                      data_t c, int_t imm);
    value_t value;
    logic [NUM_SRC-1:0] used;
    data_t mixed;
    data_t op_spread;

    value = '0;
    if (illegal) return value;

    used = op_sources(op);
    if (!used[0]) a = '0;
    if (!used[1]) b = '0;
    if (!used[2]) c = '0;
    if (op_pipe(op) != PIPE_CVT && !d128) begin
      a[DATA_W-1:INT_W] = '0;
      b[DATA_W-1:INT_W] = '0;
      c[DATA_W-1:INT_W] = '0;
    end

    op_spread = {8{8'(op) + 8'h35, 8'h5a}};
    mixed = a + rotl(b, 7) + (rotl(c, 19) ^ 128'h0f1e_2d3c_4b5a_6978_8796_a5b4_c3d2_e1f0) +
        {imm ^ 64'h9e37_79b9_7f4a_7c15, imm} + op_spread;
    mixed = mixed ^ (mixed >> 41);

    case (op_kind(
        op
    ))
      KIND_DEC: begin
        value.data = mixed;
        if (!d128 || op == OP_CVT_D64DPD || op == OP_CVT_D64BID) value.data[DATA_W-1:INT_W] = '0;
      end
      KIND_INT: begin
        if (op == OP_SR_READ) value.int_val = imm;
        else if (op == OP_CMPQ || op == OP_CMPS) value.int_val = int_t'(1) << mixed[1:0];
        else value.int_val = mixed[INT_W-1:0];
        value.data = {{(DATA_W - INT_W) {1'b0}}, value.int_val};
      end
      KIND_PACKED: begin
        value.data = mixed;
        if (op == OP_CVT_TO_PACKED_HI) value.data[DATA_W-1:12] = '0;
      end
      KIND_STATUS: value.data = {{(DATA_W - INT_W) {1'b0}}, imm};
      default: value.data = '0;
    endcase

    if (op != OP_SR_READ && op != OP_SR_WRITE) begin
      value.flags = mixed[100:96] & mixed[105:101];
      value.data_exc = op == OP_CVT_FROM_PACKED && mixed[110:108] == 3'd0;
    end
    return value;
  endfunction

  // cause priority 7, 6, then the enabled flags in bit order
  function automatic logic [CAUSE_W-1:0] trap_cause(logic illegal, logic data_exc, flags_t flags,
                                                    flags_t enables);
    flags_t hit;
    if (illegal) return CAUSE_ILLEGAL;
    if (data_exc) return CAUSE_DATA;
    hit = flags & enables;
    for (int i = 0; i < FLAG_W; i++) begin
      if (hit[i]) return CAUSE_W'(i + 1);
    end
    return CAUSE_NONE;
  endfunction

  function automatic int round_lat(logic d128);
    return d128 ? RND_LAT_D128 : RND_LAT_D64;
  endfunction

  function automatic int tag_distance(tag_t younger, tag_t older);
    tag_t diff;
    diff = younger - older;
    return int'(diff);
  endfunction

endpackage
