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
    // late result, announced ELEM_LEAD cycles ahead and entering vdf_round after the grant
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
    input  prod_t i_pass_prod
);

  localparam int WD = ELEM_R_W_DIGITS;
  localparam int LZ_W = 6;
  localparam int INDEX_W = 7;
  localparam int B_DIGITS = ELEM_R_A_FRAC + 5;
  localparam int B_BITS = 4 * B_DIGITS;
  localparam int PASS_SLOTS = 3;
  localparam int SLOT_W = 2;
  localparam int SHIFT_W = 8;
  localparam int SHIFT_BIAS = 48;
  localparam int IN_FLIGHT = MUL_LAT_D64 + 1;
  localparam int K_DIGITS = 5;
  localparam int K_COLUMNS = ELEM_R_K_X_DIGITS + 6;
  localparam int HUGE_ADJ = 4;
  localparam int TAIL_CYCLES = 4;
  localparam int ANNOUNCE_STEPS = ELEM_LEAD + 1 - TAIL_CYCLES;

  function automatic logic flushed(tag_t tag);
    return i_flush_valid && tag_older(i_flush_tag, tag);
  endfunction

  function automatic logic [LZ_W-1:0] lead_zeros(coef_t coef);
    logic [LZ_W-1:0] count;
    count = LZ_W'(DIGITS);
    for (int i = 0; i < DIGITS; i++) begin
      if (coef[4*i+:4] != 4'd0) count = LZ_W'(DIGITS - 1 - i);
    end
    return count;
  endfunction

  function automatic int unsigned bcd_value(logic [4*K_DIGITS-1:0] digits);
    int unsigned value;
    value = 0;
    for (int i = K_DIGITS - 1; i >= 0; i--) value = value * 10 + int'(digits[4*i+:4]);
    return value;
  endfunction

  function automatic logic [4*K_DIGITS-1:0] bcd_increment(logic [4*K_DIGITS-1:0] digits);
    logic [4*K_DIGITS-1:0] result;
    logic ripple;
    ripple = 1'b1;
    for (int i = 0; i < K_DIGITS; i++) begin
      if (ripple && digits[4*i+:4] == 4'd9) begin
        result[4*i+:4] = 4'd0;
      end else begin
        result[4*i+:4] = digits[4*i+:4] + 4'(ripple);
        ripple = 1'b0;
      end
    end
    return result;
  endfunction

  function automatic coef_t pass_operand(elem_pass_const_e sel, coef_t norm);
    case (sel)
      CONST_LN10_LO: return ELEM_LN10_LO;
      OPERAND_NORM: return norm;
      default: return ELEM_LN10_HI;
    endcase
  endfunction

  // Operand alignment into the remainder frame. A negated operand takes the nine's complement
  // without the unit, so it lands one unit of the last W digit low.
  function automatic elem_r_w_t place(prod_t source, logic signed [SHIFT_W-1:0] shift,
                                      logic negate);
    elem_r_w_t placed;
    placed = elem_r_w_t'({source, {(4 * SHIFT_BIAS) {1'b0}}} >> (4 * (int'(shift) + SHIFT_BIAS)));
    if (negate) begin
      for (int i = 0; i < WD; i++) placed[4*i+:4] = 4'd9 - placed[4*i+:4];
    end
    return placed;
  endfunction

  function automatic logic [B_BITS-1:0] place_acc(prod_t source, logic signed [SHIFT_W-1:0] shift);
    return B_BITS'({source, {(4 * SHIFT_BIAS) {1'b0}}} >> (4 * (int'(shift) + SHIFT_BIAS)));
  endfunction

  // operation state
  elem_state_e state_r;
  elem_state_e state_nxt;
  // the immediate, hold and source format fields do not apply here
  /* verilator lint_off UNUSEDSIGNAL */
  ctl_t ctl_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic sign_r;
  cls_e cls_r;
  coef_t raw_coef_r;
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
  assign flush_hit = busy && flushed(ctl_r.tag);
  assign d128 = ctl_r.d128;
  assign func_exp = ctl_r.op == OP_EXP;
  assign func_exp10 = ctl_r.op == OP_EXP10;
  assign func_log = ctl_r.op == OP_LN;
  assign func_log10 = ctl_r.op == OP_LOG10;

  // arrival: leading zeros and normalization
  logic accept;
  logic [LZ_W-1:0] arrival_lz;

  assign accept = i_valid && !flushed(i_upk.ctl.tag);
  assign arrival_lz = lead_zeros(i_upk.a.coef);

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
      raw_coef_r <= i_upk.a.coef;
      norm_r <= i_upk.a.coef << (4 * int'(arrival_lz));
      adj_r <= i_upk.a.exp + exp_t'(DIGITS - 1) - exp_t'(arrival_lz);
      is_zero_r <= i_upk.a.cls == CLS_ZERO ||
          (i_upk.a.cls == CLS_FINITE && arrival_lz == LZ_W'(DIGITS));
    end
  end

  // argument classes, special results and the logarithm first factor
  rnd_t special;
  logic special_hit;
  logic exp_near;
  exp_t int_value;
  coef_t frac_digits;
  logic [7:0] log_index;
  logic log_m_above_one;
  exp_t log_k;
  logic [4*K_DIGITS-1:0] log_k_digits;
  mul_b_t log_c1;
  logic log_c1_one;
  logic [INDEX_W-1:0] log_sigma;
  int log_start;

  vdf_elem_arg #(
      .INDEX_W(INDEX_W)
  ) u_arg (
      .i_func_exp       (func_exp),
      .i_func_exp10     (func_exp10),
      .i_func_log10     (func_log10),
      .i_d128           (d128),
      .i_sign           (sign_r),
      .i_cls            (cls_r),
      .i_zero           (is_zero_r),
      .i_coef           (raw_coef_r),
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
  elem_pass_const_e pass_a_r[PASS_SLOTS];
  mul_b_t pass_b_r[PASS_SLOTS];
  logic signed [SHIFT_W-1:0] pass_shift_r[PASS_SLOTS];
  logic pass_neg_r[PASS_SLOTS];
  logic [SLOT_W-1:0] pass_count_r;
  logic [SLOT_W-1:0] issue_ptr_r;
  logic [SLOT_W-1:0] return_ptr_r;
  logic [IN_FLIGHT-1:0] in_flight_r;
  logic borrow_req_r;
  logic pass_valid_r;
  pass_t pass_r;
  logic grant_taken;
  logic product_taken;

  elem_pass_const_e pass_a_nxt[PASS_SLOTS];
  mul_b_t pass_b_nxt[PASS_SLOTS];
  logic signed [SHIFT_W-1:0] pass_shift_nxt[PASS_SLOTS];
  logic pass_neg_nxt[PASS_SLOTS];
  logic [SLOT_W-1:0] pass_count_nxt;
  logic pass_load;

  assign grant_taken   = borrow_req_r && i_borrow_grant && !flush_hit;
  assign product_taken = i_pass_valid && in_flight_r[IN_FLIGHT-1] && !flush_hit;

  // Exponent estimate k = floor(|x| / ln 10), plus one for x > 0, from the six leading digits of
  // x and six digits of 1/ln 10. The decode cycle sums the columns of the partial products and
  // folds them twice into sum digits and carry bits, and the next cycle resolves them.
  logic [4*K_COLUMNS-1:0] k_sum_nxt;
  logic [4*K_COLUMNS-1:0] k_carry_nxt;
  logic [4*K_COLUMNS-1:0] k_sum_r;
  logic [4*K_COLUMNS-1:0] k_carry_r;
  logic [4*K_COLUMNS-1:0] k_product;
  logic [4*K_DIGITS-1:0] k_floor;
  logic [4*K_DIGITS-1:0] k_digits;
  logic [EXP_W-1:0] k_value;
  // the product never carries out of its columns
  /* verilator lint_off UNUSEDSIGNAL */
  logic k_carry_out;
  logic k_all_nine;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [27:0] k_multiple[ELEM_R_K_X_DIGITS];

  for (genvar m = 0; m < ELEM_R_K_X_DIGITS; m++) begin : g_k_rom
    vdf_elem_k_rom u_k_rom (
        .i_digit   (norm_r[4*(DIGITS-ELEM_R_K_X_DIGITS+m)+:4]),
        .o_multiple(k_multiple[m])
    );
  end

  always_comb begin
    logic [5:0] column[K_COLUMNS];
    logic [3:0] folded[K_COLUMNS];
    logic [2:0] column_tens[K_COLUMNS];
    logic [3:0] fold_sum;
    for (int i = 0; i < K_COLUMNS; i++) column[i] = '0;
    for (int m = 0; m < ELEM_R_K_X_DIGITS; m++) begin
      for (int d = 0; d < 7; d++) column[m+d] = column[m+d] + 6'(k_multiple[m][4*d+:4]);
    end
    for (int a = 0; a <= HUGE_ADJ; a++) begin
      if (sign_r && adj_r == exp_t'(a)) column[9-a] = column[9-a] + 6'(ELEM_R_K_BIAS);
    end
    for (int i = 0; i < K_COLUMNS; i++) begin
      column_tens[i] = 3'(column[i] / 6'd10);
      folded[i] = 4'(column[i] - 6'(column_tens[i]) * 6'd10);
    end
    k_sum_nxt   = '0;
    k_carry_nxt = '0;
    for (int i = 0; i < K_COLUMNS; i++) begin
      fold_sum = folded[i] + (i == 0 ? 4'd0 : 4'(column_tens[i-1]));
      if (fold_sum >= 4'd10) begin
        k_sum_nxt[4*i+:4] = fold_sum - 4'd10;
        if (i < K_COLUMNS - 1) k_carry_nxt[4*(i+1)] = 1'b1;
      end else begin
        k_sum_nxt[4*i+:4] = fold_sum;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_DECODE) begin
      k_sum_r   <= k_sum_nxt;
      k_carry_r <= k_carry_nxt;
    end
  end

  vdf_bcd_add #(
      .NUM_DIGITS(K_COLUMNS)
  ) u_k_add (
      .i_x       (k_sum_r),
      .i_y       (k_carry_r),
      .i_carry   (1'b0),
      .o_sum     (k_product),
      .o_carry   (k_carry_out),
      .o_all_nine(k_all_nine)
  );

  always_comb begin
    k_floor = '0;
    for (int a = 0; a <= HUGE_ADJ; a++) begin
      if (adj_r == exp_t'(a)) k_floor = (4 * K_DIGITS)'(k_product >> (4 * (K_COLUMNS - 1 - a)));
    end
    k_digits = sign_r ? k_floor : bcd_increment(k_floor);
    k_value  = EXP_W'(bcd_value(k_digits));
  end

  // remainder loads and pass lists
  logic add_valid;
  elem_r_w_t addend;
  exp_t scale_r;
  exp_t scale_nxt;
  logic [INDEX_W-1:0] index_r;
  logic iter_first;
  logic iter_step;
  logic iter_clear;
  elem_r_e_t e_value;
  rnd_t special_r;
  int last_index;
  logic [INDEX_W-1:0] index_nxt;
  logic [INDEX_W-1:0] sigma_r;
  logic [INDEX_W-1:0] log_last_r;
  logic log_start_r;
  logic c1_one_r;
  logic [4*K_DIGITS-1:0] log_k_digits_r;
  logic log_k_negative_r;
  logic log_init;
  logic log_unit;
  logic log_select;
  logic log_apply;
  logic log_resolve;
  logic log_settle;
  logic acc_add;
  logic acc_product_capture;
  logic acc_product_valid_r;
  logic [B_BITS-1:0] acc_product_r;
  logic acc_product_negate_r;
  logic products_due;
  logic signed [4:0] log_digit;
  logic [19:0] west;
  logic [B_BITS-1:0] log_magnitude;
  logic log_negative;

  assign products_due = return_ptr_r != pass_count_r;

  assign last_index   = d128 ? ELEM_R_ITER_D128 : ELEM_R_ITER_D64;

  always_comb begin
    state_nxt = state_r;
    add_valid = 1'b0;
    addend = '0;
    scale_nxt = scale_r;
    iter_first = 1'b0;
    iter_step = 1'b0;
    iter_clear = accept && state_r == ST_IDLE;
    pass_load = 1'b0;
    pass_count_nxt = '0;
    for (int s = 0; s < PASS_SLOTS; s++) begin
      pass_a_nxt[s] = CONST_LN10_HI;
      pass_b_nxt[s] = '0;
      pass_shift_nxt[s] = '0;
      pass_neg_nxt[s] = 1'b0;
    end
    log_init = 1'b0;
    log_unit = 1'b0;
    log_select = 1'b0;
    log_apply = 1'b0;
    log_resolve = 1'b0;
    log_settle = 1'b0;
    acc_add = 1'b0;
    index_nxt = index_r;

    case (state_r)
      ST_IDLE: if (accept) state_nxt = ST_DECODE;

      ST_DECODE: begin
        if (special_hit) begin
          state_nxt = ST_REQ;
        end else if (exp_near) begin
          log_unit  = 1'b1;
          acc_add   = 1'b1;
          state_nxt = ST_LRESOLVE;
        end else if (func_log || func_log10) begin
          index_nxt = INDEX_W'(log_start);
          pass_load = 1'b1;
          pass_a_nxt[0] = OPERAND_NORM;
          pass_b_nxt[0] = log_c1;
          pass_shift_nxt[0] = log_m_above_one ? SHIFT_W'(3) : SHIFT_W'(4);
          for (int s = 1; s < PASS_SLOTS; s++) begin
            pass_b_nxt[s]   = mul_b_t'(log_k_digits);
            pass_neg_nxt[s] = log_k[EXP_W-1];
          end
          pass_shift_nxt[1] = -SHIFT_W'(ELEM_R_A_FRAC - 33);
          pass_a_nxt[2] = CONST_LN10_LO;
          pass_shift_nxt[2] = SHIFT_W'(67 - ELEM_R_A_FRAC);
          if (log_c1_one) begin
            pass_a_nxt[0] = pass_a_nxt[1];
            pass_b_nxt[0] = pass_b_nxt[1];
            pass_shift_nxt[0] = pass_shift_nxt[1];
            pass_neg_nxt[0] = pass_neg_nxt[1];
            pass_a_nxt[1] = pass_a_nxt[2];
            pass_shift_nxt[1] = pass_shift_nxt[2];
          end
          pass_count_nxt = SLOT_W'(!log_c1_one) +
              (func_log && log_k != '0 ? (d128 ? SLOT_W'(2) : SLOT_W'(1)) : SLOT_W'(0));
          state_nxt = ST_LWAIT;
        end else if (func_exp) begin
          add_valid = 1'b1;
          addend =
              place(prod_t'(norm_r), -SHIFT_W'(adj_r + exp_t'(ELEM_R_FRAC - DIGITS + 2)), sign_r);
          if (!adj_r[EXP_W-1]) begin
            state_nxt = ST_ESTIMATE_K;
          end else begin
            scale_nxt = '0;
            state_nxt = ST_FIRST;
          end
        end else begin
          if (!sign_r) begin
            add_valid = 1'b1;
            addend = ELEM_R_W_NEG_TEN_LN10;
          end
          scale_nxt = sign_r ? -int_value : int_value + 1'b1;
          pass_load = 1'b1;
          pass_count_nxt = d128 ? SLOT_W'(3) : SLOT_W'(2);
          pass_b_nxt[0] = mul_b_t'(frac_digits >> (4 * (DIGITS - MUL_B_DIGITS)));
          pass_shift_nxt[0] = SHIFT_W'(ELEM_R_FRAC - 40) - SHIFT_W'(adj_r);
          pass_b_nxt[1] = mul_b_t'(frac_digits);
          pass_shift_nxt[1] = SHIFT_W'(ELEM_R_FRAC - 23) - SHIFT_W'(adj_r);
          pass_a_nxt[2] = CONST_LN10_LO;
          pass_b_nxt[2] = pass_b_nxt[0];
          pass_shift_nxt[2] = SHIFT_W'(ELEM_R_FRAC - 6) - SHIFT_W'(adj_r);
          for (int s = 0; s < PASS_SLOTS; s++) pass_neg_nxt[s] = sign_r;
          state_nxt = ST_WAIT_M;
        end
      end

      ST_ESTIMATE_K: begin
        scale_nxt = sign_r ? -exp_t'(k_value) : exp_t'(k_value);
        pass_load = 1'b1;
        pass_count_nxt = d128 ? SLOT_W'(2) : SLOT_W'(1);
        pass_b_nxt[0] = mul_b_t'(k_digits);
        pass_shift_nxt[0] = SHIFT_W'(32 - ELEM_R_FRAC);
        pass_neg_nxt[0] = !sign_r;
        pass_a_nxt[1] = CONST_LN10_LO;
        pass_b_nxt[1] = mul_b_t'(k_digits);
        pass_shift_nxt[1] = SHIFT_W'(66 - ELEM_R_FRAC);
        pass_neg_nxt[1] = !sign_r;
        state_nxt = ST_WAIT_M;
      end

      ST_WAIT_M: begin
        if (product_taken) begin
          add_valid = 1'b1;
          addend = place(i_pass_prod, pass_shift_r[return_ptr_r], pass_neg_r[return_ptr_r]);
          if (return_ptr_r + 1'b1 == pass_count_r) state_nxt = ST_FIRST;
        end
      end

      // The first cycle adds the start terms, which come from registers of the decode cycle.
      // Without a first-factor pass the scaled m - 1 is placed into W in that cycle.
      ST_LWAIT: begin
        log_init = log_start_r;
        if (log_start_r && c1_one_r) begin
          add_valid = 1'b1;
          addend = place(prod_t'(norm_r),
                         -SHIFT_W'(int'(sigma_r) + 2 + (log_m_above_one ? 11 : 10)), 1'b0);
          state_nxt = ST_LSELECT;
        end else if (product_taken) begin
          add_valid = 1'b1;
          addend = place(i_pass_prod, pass_shift_r[return_ptr_r], 1'b0);
          state_nxt = ST_LSELECT;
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

  vdf_elem_iter #(
      .ITER_INDEX_W(INDEX_W)
  ) u_iter (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (iter_clear),
      .i_d128     (d128),
      .i_add_valid(add_valid),
      .i_addend   (addend),
      .i_first    (iter_first),
      .i_step     (iter_step),
      .i_settle   (state_r == ST_LAST),
      .i_correct  (state_r == ST_CORRECT),
      .i_log_step (log_apply),
      .i_log_digit(log_digit),
      .i_index    (index_r),
      .o_west     (west),
      .o_e        (e_value)
  );

  // logarithm digit selection and accumulator
  logic [B_BITS-1:0] acc_addend;
  logic acc_negate;

  // The product for B is placed and registered before it is added, without the flush, to keep
  // the late product and flush inputs out of the accumulator. B is cleared at the next accept.
  assign acc_product_capture = i_pass_valid && in_flight_r[IN_FLIGHT-1] &&
      (state_r == ST_LSELECT || state_r == ST_LAPPLY || state_r == ST_LDRAIN);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) acc_product_valid_r <= 1'b0;
    else acc_product_valid_r <= acc_product_capture;
  end

  always_ff @(posedge i_clk) begin
    if (acc_product_capture) begin
      acc_product_r <= place_acc(i_pass_prod, pass_shift_r[return_ptr_r]);
      acc_product_negate_r <= pass_neg_r[return_ptr_r];
    end
  end

  // the decode cycle places x itself, for exp near one
  assign acc_addend = state_r == ST_DECODE ? place_acc(
      prod_t'(norm_r), -SHIFT_W'(adj_r + exp_t'(ELEM_R_A_FRAC - DIGITS + 1))
  ) : acc_product_r;
  assign acc_negate = state_r == ST_DECODE ? sign_r : acc_product_negate_r;

  vdf_elem_log #(
      .INDEX_W(INDEX_W)
  ) u_log (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (iter_clear),
      .i_d128         (d128),
      .i_log10        (func_log10),
      .i_index        (index_r),
      .i_sigma        (sigma_r),
      .i_west         (west),
      .i_select       (log_select),
      .i_apply        (log_apply),
      .o_digit        (log_digit),
      .i_add_valid    (acc_add),
      .i_addend       (acc_addend),
      .i_addend_negate(acc_negate),
      .i_init         (log_init),
      .i_unit         (log_unit),
      .i_first_index  (log_index),
      .i_k_valid      (func_log10),
      .i_k_digits     (log_k_digits_r),
      .i_k_negative   (log_k_negative_r),
      .i_resolve      (log_resolve),
      .i_settle       (log_settle),
      .o_magnitude    (log_magnitude),
      .o_negative     (log_negative)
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
        borrow_req_r <= (issue_ptr_r + SLOT_W'(grant_taken)) != pass_count_r;
      end
      if (state_r == ST_FIRST) index_r <= INDEX_W'(1);
      else if (state_r == ST_ITER) index_r <= index_r + 1'b1;
      else index_r <= index_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    scale_r <= scale_nxt;
    if (pass_load) begin
      for (int s = 0; s < PASS_SLOTS; s++) begin
        pass_a_r[s] <= pass_a_nxt[s];
        pass_b_r[s] <= pass_b_nxt[s];
        pass_shift_r[s] <= pass_shift_nxt[s];
        pass_neg_r[s] <= pass_neg_nxt[s];
      end
    end
    if (grant_taken) begin
      pass_r.tag <= ctl_r.tag;
      pass_r.a   <= pass_operand(pass_a_r[issue_ptr_r], norm_r);
      pass_r.b   <= pass_b_r[issue_ptr_r];
    end
    if (state_r == ST_DECODE) begin
      special_r <= special;
      sigma_r <= INDEX_W'(log_sigma);
      c1_one_r <= log_c1_one;
      log_k_digits_r <= log_k_digits;
      log_k_negative_r <= log_k[EXP_W-1];
      log_last_r <= INDEX_W'(log_start + (d128 ? ELEM_R_ITER_LOG_D128 : ELEM_R_ITER_LOG_D64) - 1);
    end
  end

  // final step and result record
  rnd_t record;

  vdf_elem_final #(
      .INDEX_W (INDEX_W),
      .B_DIGITS(B_DIGITS)
  ) u_final (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_decode   (state_r == ST_DECODE),
      .i_computed (!special_hit),
      .i_from_acc (func_log || func_log10 || exp_near),
      .i_snap     (state_r == ST_SNAP),
      .i_ctl      (ctl_r),
      .i_special  (special_r),
      .i_e        (e_value),
      .i_scale    (scale_r),
      .i_magnitude(log_magnitude),
      .i_negative (log_negative),
      .i_sigma    (sigma_r),
      .o_record   (record)
  );

  // The announcement leaves ELEM_LEAD cycles before the request, from the digit step that lies
  // ANNOUNCE_STEPS before the last. A logarithm whose products are still due may drain after its
  // last step, so it is not announced and takes the late path.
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
  // Cycles from i_valid, without those spent on a refused request. A testbench that withholds
  // grants is answerable for those cycles, and vdf_top checks the full count against the bound.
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

  // one announcement, and the request exactly ELEM_LEAD cycles after it
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_announce |-> !req_r && announce_line_r == '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      announce_line_r[ELEM_LEAD-1] && !flush_hit |-> o_req);

  // While every earlier pass was granted at once, a pass is requested in a cycle that vdf_issue
  // booked for the function and format.
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_borrow_req && !borrow_refused_r |->
      since_valid_r >= ELEM_PASS_FIRST && since_valid_r < ELEM_PASS_FIRST + ELEM_PASS_SLOTS &&
      booked_passes[since_valid_r-ELEM_PASS_FIRST]);

  // one operation at a time
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !busy);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> op_pipe(
      i_upk.ctl.op
  ) == PIPE_ELEM);

  // grants only on requests
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> req_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_borrow_grant |-> borrow_req_r);

  // products return exactly where a pass of this operation is due
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pass_valid |-> in_flight_r[IN_FLIGHT-1]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_flight_r[IN_FLIGHT-1] && !i_flush_valid |-> i_pass_valid);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_valid && o_req));

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_req, o_valid, o_borrow_req, o_pass_valid}
  ));

  // every request and valid output leaves reset low
  assert property (@(posedge i_clk)
      !i_rst_n |=> !o_req && !o_valid && !o_borrow_req && !o_pass_valid);

  // record width: p+2 digits with sticky
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && o_rnd.cls == CLS_FINITE && o_rnd.sticky |->
      (o_rnd.d128 ? o_rnd.coef[4*DIGITS+:4] != '0 || o_rnd.coef[4*(DIGITS+1)+:4] != '0 :
                    o_rnd.coef[4*DIGITS_D64+:8] != '0));
`endif

endmodule
