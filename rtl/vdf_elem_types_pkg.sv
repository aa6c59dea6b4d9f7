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

  // operand placement
  localparam int ELEM_SHIFT_W = 8;
  localparam int ELEM_SHIFT_BIAS = 48;

  typedef logic signed [ELEM_SHIFT_W-1:0] elem_shift_t;

  // logarithm digit selection
  localparam int ELEM_EST_DIGITS = 5;
  localparam int ELEM_HALF_STEPS = 18;

  typedef logic [4*ELEM_EST_DIGITS-1:0] elem_est_t;
  typedef elem_est_t [ELEM_HALF_STEPS-1:0] elem_thresholds_t;

  // product table of |e|
  typedef logic [31:0][15:0][7:0] elem_product_table_t;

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
