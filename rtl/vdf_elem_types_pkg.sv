package vdf_elem_types_pkg;

  import vdf_pkg::*;
  import vdf_elem_pkg::*;

  // accumulator B and carry-save frame
  localparam int ELEM_B_DIGITS = ELEM_R_A_FRAC + 5;
  localparam int ELEM_CS_DIGITS = ELEM_B_DIGITS;

  typedef logic [4*ELEM_B_DIGITS-1:0] elem_acc_t;

  typedef struct packed {
    logic [ELEM_CS_DIGITS-1:0]   carries;
    logic [4*ELEM_CS_DIGITS-1:0] digits;
  } elem_cs_t;

  // operand placement, and the short shift of x near one
  localparam int ELEM_SHIFT_W = 8;
  localparam int ELEM_SHIFT_BIAS = 48;
  localparam int ELEM_X_SHIFT_W = 5;

  typedef logic signed [ELEM_SHIFT_W-1:0] elem_shift_t;
  typedef logic [ELEM_X_SHIFT_W-1:0] elem_x_shift_t;

  // k and the integer digits of x in BCD, and the adjusted exponent at which an exp or 10^x
  // argument becomes huge
  localparam int ELEM_K_DIGITS = 5;
  localparam int ELEM_HUGE_ADJ = 4;

  typedef logic [4*ELEM_K_DIGITS-1:0] elem_k_digits_t;

  // pass list
  localparam int ELEM_SLOT_W = 2;

  typedef logic [ELEM_SLOT_W-1:0] elem_slot_t;

  // logarithm digit selection
  localparam int ELEM_EST_DIGITS = 5;
  localparam int ELEM_HALF_STEPS = 18;

  typedef logic [4*ELEM_EST_DIGITS-1:0] elem_est_t;
  typedef elem_est_t [ELEM_HALF_STEPS-1:0] elem_thresholds_t;

  typedef struct packed {
    logic      carry;
    elem_est_t digits;
  } elem_lead_t;

  // product table of |e|, by the digit and a sum digit with its carry bit, two digits each
  typedef logic [2**ELEM_R_DIGIT_W-1:0][15:0][7:0] elem_product_table_t;

  // sequencer states
  typedef enum logic [3:0] {
    ST_IDLE,
    ST_DECODE,
    ST_ESTIMATE_K,
    ST_WAIT_M,
    ST_FIRST,
    ST_ITER,
    ST_LAST,
    ST_CORRECT,
    ST_LWAIT,
    ST_LSELECT,
    ST_LAPPLY,
    ST_LDRAIN,
    ST_LRESOLVE,
    ST_LSETTLE,
    ST_SNAP,
    ST_REQ
  } elem_state_e;

  typedef enum logic [1:0] {
    CONST_LN10_HI,
    CONST_LN10_LO,
    OPERAND_NORM
  } elem_pass_const_e;

  // carry-save add step
  function automatic elem_cs_t elem_cs_add(elem_cs_t value, elem_acc_t operand, logic complement,
                                           logic carry_in);
    elem_cs_t result;
    result.carries = '0;
    result.carries[0] = carry_in;
    for (int i = 0; i < ELEM_CS_DIGITS; i++) begin
      logic [4:0] total;
      logic [3:0] digit;
      digit = complement ? 4'd9 - operand[4*i+:4] : operand[4*i+:4];
      total = {1'b0, value.digits[4*i+:4]} + {1'b0, digit} + 5'(value.carries[i]);
      if (total >= 5'd10) begin
        result.digits[4*i+:4] = 4'(total - 5'd10);
        if (i < ELEM_CS_DIGITS - 1) result.carries[i+1] = 1'b1;
      end else begin
        result.digits[4*i+:4] = total[3:0];
      end
    end
    return result;
  endfunction

  // leading digits of a carry-save value in plain BCD, rippled up from the lowest of count digits
  function automatic elem_lead_t elem_lead_sum(elem_est_t sum, logic [ELEM_EST_DIGITS-1:0] carry,
                                               int count);
    elem_lead_t result;
    logic [4:0] digit;
    logic ripple;
    result = '0;
    ripple = 1'b0;
    for (int i = 0; i < count; i++) begin
      digit = {1'b0, sum[4*(ELEM_EST_DIGITS-count+i)+:4]} + 5'(carry[ELEM_EST_DIGITS-count+i]) +
          5'(ripple);
      ripple = digit >= 5'd10;
      result.digits[4*i+:4] = ripple ? 4'(digit - 5'd10) : digit[3:0];
    end
    result.carry = ripple;
    return result;
  endfunction

  // BCD digits of k as a number
  function automatic int unsigned elem_k_value(elem_k_digits_t digits);
    int unsigned value;
    value = 0;
    for (int i = ELEM_K_DIGITS - 1; i >= 0; i--) value = value * 10 + int'(digits[4*i+:4]);
    return value;
  endfunction

  // carry-save to plain BCD
  function automatic elem_acc_t elem_cs_resolve(elem_cs_t value);
    elem_acc_t result;
    logic ripple;
    ripple = 1'b0;
    for (int i = 0; i < ELEM_CS_DIGITS; i++) begin
      logic [3:0] digit;
      logic [3:0] plain;
      logic [3:0] raised;
      logic generate_carry;
      logic propagate_carry;
      digit = value.digits[4*i+:4];
      generate_carry = value.carries[i] && digit == 4'd9;
      propagate_carry = value.carries[i] ? digit == 4'd8 : digit == 4'd9;
      plain = generate_carry ? 4'd0 : digit + 4'(value.carries[i]);
      raised = generate_carry ? 4'd1 : (propagate_carry ? 4'd0 : plain + 4'd1);
      result[4*i+:4] = ripple ? raised : plain;
      ripple = generate_carry || (propagate_carry && ripple);
    end
    return result;
  endfunction

  // operand placement shifter
  function automatic elem_acc_t elem_place(prod_t source, elem_shift_t shift);
    logic [4*(PROD_DIGITS+ELEM_SHIFT_BIAS)-1:0] level;
    logic [ELEM_SHIFT_W-2:0] amount;
    amount = (ELEM_SHIFT_W - 1)'(shift + elem_shift_t'(ELEM_SHIFT_BIAS));
    level  = {source, {(4 * ELEM_SHIFT_BIAS) {1'b0}}};
    for (int b = ELEM_SHIFT_W - 2; b >= 0; b--) begin
      if (amount[b]) level = level >> (4 * (1 << b));
    end
    return elem_acc_t'(level);
  endfunction

endpackage
