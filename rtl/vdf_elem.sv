module vdf_elem
  import vdf_pkg::*;
  import vdf_elem_pkg::*;
  import vdf_elem_types_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush_valid,
    input tag_t i_flush_tag,

    input  logic i_valid,
    // only source a and the control record are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  upk_t i_upk,
    /* verilator lint_on UNUSEDSIGNAL */
    // late result
    output logic o_announce,
    output logic o_req,
    output logic o_req_d128,
    input  logic i_grant,

    output logic o_valid,
    output rnd_t o_rnd,

    // borrowed multiplier passes
    output logic  o_borrow_req,
    input  logic  i_borrow_grant,
    output logic  o_pass_valid,
    output pass_t o_pass,
    input  logic  i_pass_valid,
    input  prod_t i_pass_prod,
    input  logic  i_pass_error
);

  localparam int WD = ELEM_R_W_DIGITS;
  localparam int IN_FLIGHT = MUL_LAT_D64 + 1;
  localparam int TAIL_CYCLES = 4;
  localparam int ANNOUNCE_STEPS = ELEM_LEAD + 1 - TAIL_CYCLES;

  // operation state
  elem_state_e state_r;
  elem_state_e state_nxt;
  // the immediate, hold and source format fields do not apply here
  /* verilator lint_off UNUSEDSIGNAL */
  ctl_t ctl_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic sign_r;
  cls_e cls_r;
  coef_t norm_r;
  exp_t adj_r;
  logic is_zero_r;
  logic flush_hit;
  logic busy;

  logic func_exp;
  logic func_exp10;
  logic func_log;
  logic func_log10;
  logic d128;

  assign busy = state_r != ST_IDLE;
  assign flush_hit = busy && flushed(i_flush_valid, i_flush_tag, ctl_r.tag);
  assign d128 = ctl_r.d128;
  assign func_exp = ctl_r.op == OP_EXP;
  assign func_exp10 = ctl_r.op == OP_EXP10;
  assign func_log = ctl_r.op == OP_LN;
  assign func_log10 = ctl_r.op == OP_LOG10;

  // arrival normalization leaves a NaN payload in place
  logic accept;
  lz_t  arrival_lz;
  lz_t  arrival_shift;
  exp_t arrival_adj;

  assign accept = i_valid && !flushed(i_flush_valid, i_flush_tag, i_upk.ctl.tag);
  assign arrival_lz = lead_zeros(i_upk.a.coef);
  assign arrival_shift = i_upk.a.cls == CLS_QNAN || i_upk.a.cls == CLS_SNAN ? '0 : arrival_lz;
  assign arrival_adj = i_upk.a.exp + exp_t'(DIGITS - 1) - exp_t'(arrival_lz);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_r <= '0;
    end else if (accept) begin
      ctl_r <= i_upk.ctl;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      sign_r <= i_upk.a.sign;
      cls_r <= i_upk.a.cls;
      norm_r <= i_upk.a.coef << (4 * int'(arrival_shift));
      adj_r <= arrival_adj;
      is_zero_r <= i_upk.a.cls == CLS_ZERO || (i_upk.a.cls == CLS_FINITE && arrival_lz == LZ_ZERO);
    end
  end

  // special results and first factor
  rnd_t special;
  logic special_hit;
  logic exp_near;
  exp_t int_value;
  coef_t frac_digits;
  elem_r_lead_t log_index;
  logic log_m_above_one;
  exp_t log_k;
  elem_k_digits_t log_k_digits;
  mul_b_t log_c1;
  logic log_c1_one;
  elem_r_index_t log_sigma;
  int log_start;

  vdf_elem_arg u_arg (
      .i_func_exp       (func_exp),
      .i_func_exp10     (func_exp10),
      .i_func_log10     (func_log10),
      .i_d128           (d128),
      .i_sign           (sign_r),
      .i_cls            (cls_r),
      .i_zero           (is_zero_r),
      .i_norm           (norm_r),
      .i_adj            (adj_r),
      .o_special_hit    (special_hit),
      .o_near_one       (exp_near),
      .o_special        (special),
      .o_int_value      (int_value),
      .o_frac_digits    (frac_digits),
      .o_log_index      (log_index),
      .o_log_m_above_one(log_m_above_one),
      .o_log_k          (log_k),
      .o_log_k_digits   (log_k_digits),
      .o_log_c1         (log_c1),
      .o_log_c1_one     (log_c1_one),
      .o_log_sigma      (log_sigma)
  );

  assign log_start = int'(log_sigma) + 2;

  // borrowed passes
  elem_slot_t pass_count_r;
  elem_slot_t issue_ptr_r;
  elem_slot_t return_ptr_r;
  logic [IN_FLIGHT-1:0] in_flight_r;
  logic borrow_req_r;
  logic pass_valid_r;
  pass_t pass_r;
  logic grant_taken;
  logic product_due;
  logic product_taken;
  elem_slot_t pass_count_nxt;
  logic pass_load;

  assign grant_taken   = borrow_req_r && i_borrow_grant && !flush_hit;
  assign product_due   = i_pass_valid && in_flight_r[IN_FLIGHT-1];
  assign product_taken = product_due && !flush_hit;

  // failed pass verdicts of the operation
  logic pass_error_r;
  logic pass_failed;

  assign pass_failed = product_taken && i_pass_error;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush_hit || accept) pass_error_r <= 1'b0;
    else if (pass_failed) pass_error_r <= 1'b1;
  end

  // remainder loads and pass lists
  exp_t scale_r;
  exp_t scale_nxt;
  logic [EXP_W-1:0] k_value;
  elem_r_index_t index_r;
  logic iter_place;
  logic iter_ten_ln10;
  logic iter_first;
  logic iter_step;
  logic iter_clear;
  int last_index;
  elem_r_index_t index_nxt;
  elem_r_index_t sigma_r;
  elem_r_index_t log_last_r;
  logic log_start_r;
  logic c1_one_r;
  elem_k_digits_t log_k_digits_r;
  logic log_k_negative_r;
  logic log_init;
  logic log_unit;
  logic log_select;
  logic log_apply;
  logic log_resolve;
  logic log_settle;
  logic acc_add;
  logic acc_x;
  logic acc_capture;
  logic acc_product_valid_r;
  logic products_due;
  elem_r_digit_t log_digit;
  elem_acc_t log_magnitude;
  logic log_negative;

  // next W placement
  elem_shift_t w_shift_r;
  logic w_negate_r;
  logic w_norm_r;
  elem_shift_t w_shift_nxt;
  logic w_negate_nxt;
  logic w_norm_nxt;
  logic w_place_load;

  // x near one is placed into B at the accept, and k ln10 by its high or low pass
  elem_x_shift_t x_shift_r;
  logic product_low_r;
  logic b_negate_r;

  assign products_due = return_ptr_r != pass_count_r;

  assign last_index   = d128 ? ELEM_R_ITER_D128 : ELEM_R_ITER_D64;

  always_comb begin
    state_nxt = state_r;
    iter_place = 1'b0;
    iter_ten_ln10 = 1'b0;
    scale_nxt = scale_r;
    iter_first = 1'b0;
    iter_step = 1'b0;
    iter_clear = accept && state_r == ST_IDLE;
    pass_load = 1'b0;
    pass_count_nxt = '0;
    w_place_load = 1'b0;
    w_shift_nxt = w_shift_r;
    w_negate_nxt = w_negate_r;
    w_norm_nxt = 1'b0;
    log_init = 1'b0;
    log_unit = 1'b0;
    log_select = 1'b0;
    log_apply = 1'b0;
    log_resolve = 1'b0;
    log_settle = 1'b0;
    acc_add = 1'b0;
    acc_x = 1'b0;
    index_nxt = index_r;

    case (state_r)
      ST_IDLE: if (accept) state_nxt = ST_DECODE;

      ST_DECODE: begin
        if (special_hit) begin
          state_nxt = ST_REQ;
        end else if (exp_near) begin
          log_unit = 1'b1;
          acc_x = 1'b1;
          state_nxt = ST_LRESOLVE;
        end else if (func_log || func_log10) begin
          index_nxt = ELEM_R_INDEX_W'(log_start);
          pass_load = 1'b1;
          pass_count_nxt = ELEM_SLOT_W'(!log_c1_one) +
              (func_log && log_k != '0 ? (d128 ? ELEM_SLOT_W'(2) : ELEM_SLOT_W'(1)) :
               ELEM_SLOT_W'(0));
          w_place_load = 1'b1;
          w_negate_nxt = 1'b0;
          w_norm_nxt = log_c1_one;
          if (log_c1_one) begin
            w_shift_nxt = -elem_shift_t'(log_start + (log_m_above_one ? 11 : 10));
          end else begin
            w_shift_nxt = log_m_above_one ? elem_shift_t'(3) : elem_shift_t'(4);
          end
          state_nxt = ST_LWAIT;
        end else if (func_exp) begin
          iter_place = 1'b1;
          if (!adj_r[EXP_W-1]) begin
            state_nxt = ST_ESTIMATE_K;
          end else begin
            scale_nxt = '0;
            state_nxt = ST_FIRST;
          end
        end else begin
          iter_ten_ln10 = !sign_r;
          scale_nxt = sign_r ? -int_value : int_value + 1'b1;
          pass_load = 1'b1;
          pass_count_nxt = d128 ? ELEM_SLOT_W'(3) : ELEM_SLOT_W'(2);
          w_place_load = 1'b1;
          w_shift_nxt = elem_shift_t'(ELEM_R_FRAC - 40) - elem_shift_t'(adj_r);
          w_negate_nxt = sign_r;
          state_nxt = ST_WAIT_M;
        end
      end

      ST_ESTIMATE_K: begin
        scale_nxt = sign_r ? -exp_t'(k_value) : exp_t'(k_value);
        pass_load = 1'b1;
        pass_count_nxt = d128 ? ELEM_SLOT_W'(2) : ELEM_SLOT_W'(1);
        w_place_load = 1'b1;
        w_shift_nxt = elem_shift_t'(32 - ELEM_R_FRAC);
        w_negate_nxt = !sign_r;
        state_nxt = ST_WAIT_M;
      end

      // Products are placed as they arrive, without the flush, which sends the sequencer to idle.
      ST_WAIT_M: begin
        iter_place   = product_due;
        w_place_load = product_taken;
        if (func_exp) begin
          w_shift_nxt = elem_shift_t'(66 - ELEM_R_FRAC);
        end else begin
          w_shift_nxt = (return_ptr_r == '0 ? elem_shift_t'(ELEM_R_FRAC - 23) :
                         elem_shift_t'(ELEM_R_FRAC - 6)) - elem_shift_t'(adj_r);
        end
        if (product_taken && return_ptr_r + 1'b1 == pass_count_r) state_nxt = ST_FIRST;
      end

      // logarithm start
      ST_LWAIT: begin
        log_init = log_start_r;
        if (log_start_r && c1_one_r) begin
          iter_place = 1'b1;
          state_nxt  = ST_LSELECT;
        end else begin
          iter_place = product_due;
          if (product_taken) state_nxt = ST_LSELECT;
        end
      end

      ST_LSELECT: begin
        log_select = 1'b1;
        acc_add = acc_product_valid_r;
        state_nxt = ST_LAPPLY;
      end

      // A product taken in the last digit step reaches B a cycle later, from the drain state.
      ST_LAPPLY: begin
        log_apply = 1'b1;
        acc_add   = acc_product_valid_r;
        index_nxt = index_r + 1'b1;
        if (index_r == log_last_r) state_nxt = products_due ? ST_LDRAIN : ST_LRESOLVE;
        else if (int'(index_r) + 1 <= ELEM_R_SLOW_LAST) state_nxt = ST_LSELECT;
      end

      ST_LDRAIN: begin
        acc_add = acc_product_valid_r;
        if (!products_due) state_nxt = ST_LRESOLVE;
      end

      ST_LRESOLVE: begin
        log_resolve = 1'b1;
        state_nxt   = ST_LSETTLE;
      end

      ST_LSETTLE: begin
        log_settle = 1'b1;
        state_nxt  = ST_SNAP;
      end

      ST_SNAP: state_nxt = ST_REQ;

      ST_FIRST: begin
        iter_first = 1'b1;
        state_nxt  = ST_ITER;
      end

      ST_ITER: begin
        iter_step = 1'b1;
        if (int'(index_r) == last_index) state_nxt = ST_LAST;
      end

      ST_LAST: state_nxt = ST_CORRECT;

      ST_CORRECT: state_nxt = ST_SNAP;

      ST_REQ: if (i_grant) state_nxt = ST_IDLE;

      default: state_nxt = ST_IDLE;
    endcase

    if (flush_hit) state_nxt = ST_IDLE;
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      w_shift_r  <= -elem_shift_t'(arrival_adj + exp_t'(ELEM_R_FRAC - DIGITS + 2));
      w_negate_r <= i_upk.a.sign;
      w_norm_r   <= 1'b1;
      x_shift_r  <= ELEM_X_SHIFT_W'(-(arrival_adj + exp_t'(ELEM_R_A_FRAC - DIGITS + 1)));
      b_negate_r <= i_upk.a.sign;
    end else begin
      if (w_place_load) begin
        w_shift_r  <= w_shift_nxt;
        w_negate_r <= w_negate_nxt;
        w_norm_r   <= w_norm_nxt;
      end
      if (state_r == ST_DECODE) begin
        product_low_r <= 1'b0;
        b_negate_r <= log_k[EXP_W-1];
      end else if (acc_capture) begin
        product_low_r <= 1'b1;
      end
    end
  end

  // remainder, digits and rows
  elem_r_w_t w_sum;
  logic [WD-1:0] w_carry;
  elem_r_digit_t iter_digit;
  elem_r_first_e_t first_e;

  vdf_elem_iter u_iter (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (iter_clear),
      .i_pass_prod   (i_pass_prod),
      .i_norm        (norm_r),
      .i_place       (iter_place),
      .i_place_norm  (w_norm_r),
      .i_place_shift (w_shift_r),
      .i_place_negate(w_negate_r),
      .i_add_ten_ln10(iter_ten_ln10),
      .i_first       (iter_first),
      .i_step        (iter_step),
      .i_index       (index_r),
      .i_log_step    (log_apply),
      .i_log_digit   (log_digit),
      .o_w_sum       (w_sum),
      .o_w_carry     (w_carry),
      .o_digit       (iter_digit),
      .o_first_e     (first_e)
  );

  // product E and correction
  elem_r_e_t e_value;

  vdf_elem_prod u_prod (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_d128   (d128),
      .i_first  (iter_first),
      .i_first_e(first_e),
      .i_step   (iter_step),
      .i_index  (index_r),
      .i_digit  (iter_digit),
      .i_settle (state_r == ST_LAST),
      .i_correct(state_r == ST_CORRECT),
      .i_w_sum  (w_sum),
      .i_w_carry(w_carry),
      .o_e      (e_value)
  );

  // logarithm digit selection and accumulator
  assign acc_capture = product_due &&
      (state_r == ST_LSELECT || state_r == ST_LAPPLY || state_r == ST_LDRAIN);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) acc_product_valid_r <= 1'b0;
    else acc_product_valid_r <= acc_capture;
  end

  vdf_elem_log u_log (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (iter_clear),
      .i_d128        (d128),
      .i_log10       (func_log10),
      .i_start       (state_r == ST_DECODE),
      .i_start_index (ELEM_R_INDEX_W'(log_start)),
      .i_w_lead      (w_sum[4*WD-1-:4*ELEM_EST_DIGITS]),
      .i_w_lead_carry(w_carry[WD-1-:ELEM_EST_DIGITS]),
      .i_select      (log_select),
      .i_apply       (log_apply),
      .o_digit       (log_digit),
      .i_pass_prod   (i_pass_prod),
      .i_norm        (norm_r),
      .i_x_shift     (x_shift_r),
      .i_product_low (product_low_r),
      .i_place_negate(b_negate_r),
      .i_capture     (acc_capture),
      .i_add_valid   (acc_add),
      .i_add_x       (acc_x),
      .i_init        (log_init),
      .i_unit        (log_unit),
      .i_first_index (log_index),
      .i_k_digits    (log_k_digits_r),
      .i_k_negative  (log_k_negative_r),
      .i_resolve     (log_resolve),
      .i_settle      (log_settle),
      .o_magnitude   (log_magnitude),
      .o_negative    (log_negative)
  );

  // exponent estimate and pass operands
  coef_t  pass_a;
  mul_b_t pass_b;

  vdf_elem_reduce u_reduce (
      .i_clk         (i_clk),
      .i_decode      (state_r == ST_DECODE),
      .i_sign        (sign_r),
      .i_adj         (adj_r),
      .i_norm        (norm_r),
      .o_k_value     (k_value),
      .i_func_exp    (func_exp),
      .i_func_exp10  (func_exp10),
      .i_c1_one      (c1_one_r),
      .i_issue_ptr   (issue_ptr_r),
      .i_frac_digits (frac_digits),
      .i_log_c1      (log_c1),
      .i_log_k_digits(log_k_digits_r),
      .o_pass_a      (pass_a),
      .o_pass_b      (pass_b)
  );

  // control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      pass_count_r <= '0;
      issue_ptr_r <= '0;
      return_ptr_r <= '0;
      in_flight_r <= '0;
      borrow_req_r <= 1'b0;
      pass_valid_r <= 1'b0;
      index_r <= '0;
      log_start_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      log_start_r <= state_r == ST_DECODE && state_nxt == ST_LWAIT && !flush_hit;
      pass_valid_r <= grant_taken;
      in_flight_r <= flush_hit ? '0 : {in_flight_r[IN_FLIGHT-2:0], grant_taken};
      if (flush_hit) begin
        pass_count_r <= '0;
        issue_ptr_r  <= '0;
        return_ptr_r <= '0;
        borrow_req_r <= 1'b0;
      end else if (pass_load) begin
        pass_count_r <= pass_count_nxt;
        issue_ptr_r  <= '0;
        return_ptr_r <= '0;
        borrow_req_r <= pass_count_nxt != '0;
      end else begin
        if (grant_taken) issue_ptr_r <= issue_ptr_r + 1'b1;
        if (product_taken) return_ptr_r <= return_ptr_r + 1'b1;
        borrow_req_r <= (issue_ptr_r + ELEM_SLOT_W'(grant_taken)) != pass_count_r;
      end
      if (state_r == ST_FIRST) index_r <= ELEM_R_INDEX_W'(1);
      else if (state_r == ST_ITER) index_r <= index_r + 1'b1;
      else index_r <= index_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    scale_r <= scale_nxt;
    if (grant_taken) begin
      pass_r.tag <= ctl_r.tag;
      pass_r.a   <= pass_a;
      pass_r.b   <= pass_b;
    end
    if (state_r == ST_DECODE) begin
      sigma_r <= ELEM_R_INDEX_W'(log_sigma);
      c1_one_r <= log_c1_one;
      log_k_digits_r <= log_k_digits;
      log_k_negative_r <= log_k[EXP_W-1];
      log_last_r <= ELEM_R_INDEX_W'(log_start +
          (d128 ? ELEM_R_ITER_LOG_D128 : ELEM_R_ITER_LOG_D64) - 1);
    end
  end

  // final step and result record
  rnd_t computed;
  rnd_t record;

  vdf_elem_final u_final (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_decode   (state_r == ST_DECODE),
      .i_from_acc (func_log || func_log10 || exp_near),
      .i_snap     (state_r == ST_SNAP),
      .i_ctl      (ctl_r),
      .i_e        (e_value),
      .i_scale    (scale_r),
      .i_magnitude(log_magnitude),
      .i_negative (log_negative),
      .i_sigma    (sigma_r),
      .o_record   (computed)
  );

  always_comb begin
    record = special_hit ? special : computed;
    record.tag = ctl_r.tag;
    record.cb_idx = ctl_r.cb_idx;
    record.dst_en = ctl_r.dst_en;
    record.dst = ctl_r.dst;
    record.d128 = ctl_r.d128;
    record.bid = ctl_r.bid;
    record.rmode = ctl_r.rmode;
    record.kind = KIND_DEC;
    record.check = 1'b0;
    record.residue = '0;
    record.check_error = pass_error_r || pass_failed;
  end

  // a logarithm whose products are still due may drain after its last step, so it is not
  // announced and takes the late path
  logic announce_r;
  logic announce_nxt;

  assign announce_nxt = !flush_hit &&
      ((state_r == ST_ITER && int'(index_r) + ANNOUNCE_STEPS == last_index) ||
       (state_r == ST_LAPPLY && int'(index_r) + ANNOUNCE_STEPS == int'(log_last_r) &&
        !products_due));

  // request and output
  logic req_r;
  logic out_valid_r;
  rnd_t out_rnd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      announce_r <= 1'b0;
      req_r <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      announce_r <= announce_nxt;
      req_r <= !flush_hit && (state_nxt == ST_REQ);
      out_valid_r <= req_r && i_grant && !flush_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_r && i_grant) out_rnd_r <= record;
  end

  assign o_announce = announce_r && !flush_hit;
  assign o_req = req_r && !flush_hit;
  assign o_req_d128 = ctl_r.d128;
  assign o_valid = out_valid_r;
  assign o_rnd = out_rnd_r;
  assign o_borrow_req = borrow_req_r;
  assign o_pass_valid = pass_valid_r;
  assign o_pass = pass_r;

`ifndef SYNTHESIS
  // cycles spent on a refused request are not counted, and vdf_top checks the full count
  // against the bound
  int unsigned own_cycles_r;
  int unsigned since_valid_r;
  logic withheld;
  logic borrow_refused_r;
  logic [ELEM_PASS_SLOTS-1:0] booked_passes;
  logic [ELEM_LEAD-1:0] announce_line_r;

  assign withheld = (o_borrow_req && !i_borrow_grant) || (o_req && !i_grant);
  assign booked_passes = elem_pass_mask(ctl_r.op, ctl_r.d128);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || accept) begin
      own_cycles_r <= 1;
      since_valid_r <= 1;
      borrow_refused_r <= 1'b0;
    end else begin
      if (!withheld) own_cycles_r <= own_cycles_r + 1;
      since_valid_r <= since_valid_r + 1;
      borrow_refused_r <= borrow_refused_r || (o_borrow_req && !i_borrow_grant);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush_hit) announce_line_r <= '0;
    else announce_line_r <= {announce_line_r[ELEM_LEAD-2:0], o_announce};
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> own_cycles_r <= (ctl_r.d128 ? ELEM_LAT_D128 : ELEM_LAT_D64));

  // announcement ahead of the request
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_announce |-> !req_r && announce_line_r == '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      announce_line_r[ELEM_LEAD-1] && !flush_hit |-> o_req);

  // passes requested in booked cycles
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_borrow_req && !borrow_refused_r |->
      since_valid_r >= ELEM_PASS_FIRST && since_valid_r < ELEM_PASS_FIRST + ELEM_PASS_SLOTS &&
      booked_passes[since_valid_r-ELEM_PASS_FIRST]);

  // x shift fits its field
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      acc_x |-> int'(x_shift_r) == -(int'(adj_r) + ELEM_R_A_FRAC - DIGITS + 1));

  // one operation at a time
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !busy);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> op_pipe(
      i_upk.ctl.op
  ) == PIPE_ELEM);

  // grants only on requests
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> req_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_borrow_grant |-> borrow_req_r);

  // products return when due
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pass_valid |-> in_flight_r[IN_FLIGHT-1]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_flight_r[IN_FLIGHT-1] && !i_flush_valid |-> i_pass_valid);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_valid && o_req));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_req, o_valid, o_borrow_req, o_pass_valid}
  ));

  // outputs low out of reset
  assert property (@(posedge i_clk)
      !i_rst_n |=> !o_req && !o_valid && !o_borrow_req && !o_pass_valid);

  // a record with sticky set holds p+2 digits
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && o_rnd.cls == CLS_FINITE && o_rnd.sticky |->
      (o_rnd.d128 ? o_rnd.coef[4*DIGITS+:4] != '0 || o_rnd.coef[4*(DIGITS+1)+:4] != '0 :
                    o_rnd.coef[4*DIGITS_D64+:8] != '0));
`endif

endmodule
