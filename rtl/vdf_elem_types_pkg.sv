package vdf_elem_types_pkg;

  import vdf_elem_pkg::*;

  // accumulator B and the carry-save frame shared by W and B
  localparam int ELEM_B_DIGITS = ELEM_R_A_FRAC + 5;
  localparam int ELEM_CS_DIGITS = ELEM_B_DIGITS;

  typedef logic [4*ELEM_B_DIGITS-1:0] elem_acc_t;

  typedef struct packed {
    logic [ELEM_CS_DIGITS-1:0]   carries;
    logic [4*ELEM_CS_DIGITS-1:0] digits;
  } elem_cs_t;

  // logarithm digit selection
  localparam int ELEM_EST_DIGITS = 5;
  localparam int ELEM_HALF_STEPS = 18;

  typedef logic [4*ELEM_EST_DIGITS-1:0] elem_est_t;
  typedef elem_est_t [ELEM_HALF_STEPS-1:0] elem_thresholds_t;

  // two BCD digits of |e| times 0 to 10, indexed by the raw bits of e
  typedef logic [31:0][15:0][7:0] elem_product_table_t;

  // sequencer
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

  // One carry-save step. The operand is added as its nine's complement when complement is set, and
  // carry_in fills the free carry slot of the lowest digit. The carry out of the top digit is
  // dropped, so a narrower register takes the low digits of the result.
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

endpackage
