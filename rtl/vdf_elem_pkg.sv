package vdf_elem_pkg;

  import vdf_pkg::*;

  // widths in BCD digits
  localparam int ELEM_R_W_DIGITS = 46;
  localparam int ELEM_R_E_DIGITS = 45;
  localparam int ELEM_R_FRAC = 44;
  localparam int ELEM_R_T_FRAC = 44;
  localparam int ELEM_R_A_FRAC = 47;
  localparam int ELEM_R_SNAP_DIGITS = 4;
  localparam int ELEM_R_FIRST_E_FRAC = 4;
  localparam int ELEM_R_FIRST_E_DIGITS = ELEM_R_FIRST_E_FRAC + 1;
  localparam int ELEM_R_LEAD_DIGITS = 2;
  localparam int ELEM_R_K_MULTIPLE_DIGITS = 7;

  // iteration counts and table extent
  localparam int ELEM_R_ITER_D64 = 21;
  localparam int ELEM_R_ITER_D128 = 39;
  localparam int ELEM_R_DIGIT_MAX = 5;
  localparam int ELEM_R_ITER_LOG_D64 = 24;
  localparam int ELEM_R_ITER_LOG_D128 = 42;
  localparam int ELEM_R_J_TABLE = 14;
  localparam int ELEM_R_J_TABLE_D64 = 8;
  localparam int ELEM_R_SLOW_LAST = 4;
  localparam int ELEM_R_NEAR_ADJ = -21;

  // The row table already holds the shifted series rows, so only the table generator reads
  // the first series step.
  /* verilator lint_off UNUSEDPARAM */
  localparam int ELEM_R_SERIES_FIRST = 14;
  /* verilator lint_on UNUSEDPARAM */

  // index, digit and factor number widths
  localparam int ELEM_R_INDEX_W = 7;
  localparam int ELEM_R_ROW_INDEX_W = 6;
  localparam int ELEM_R_DIGIT_W = 5;
  localparam int ELEM_R_FACTOR_W = 5;

  typedef logic [4*ELEM_R_W_DIGITS-1:0] elem_r_w_t;
  typedef logic [4*ELEM_R_E_DIGITS-1:0] elem_r_e_t;
  typedef logic [4*ELEM_R_FRAC-1:0] elem_r_row_t;
  typedef logic [4*(ELEM_R_T_FRAC+2)-1:0] elem_r_t_t;
  typedef elem_r_row_t [2*ELEM_R_DIGIT_MAX-1:0] elem_r_rows_t;
  typedef logic [4*ELEM_R_FIRST_E_DIGITS-1:0] elem_r_first_e_t;
  typedef logic [4*ELEM_R_LEAD_DIGITS-1:0] elem_r_lead_t;
  typedef logic [4*ELEM_R_K_MULTIPLE_DIGITS-1:0] elem_r_k_multiple_t;
  typedef logic [ELEM_R_INDEX_W-1:0] elem_r_index_t;
  typedef logic [ELEM_R_ROW_INDEX_W-1:0] elem_r_row_index_t;
  typedef logic signed [ELEM_R_DIGIT_W-1:0] elem_r_digit_t;
  typedef logic [ELEM_R_FACTOR_W-1:0] elem_r_factor_t;

  // pass constants, with ln 10 in two halves of 34 digits
  localparam coef_t ELEM_LN10_HI = 136'h2302585092994045684017991454684364;
  localparam coef_t ELEM_LN10_LO = 136'h2076011014886287729760333279009675;
  localparam int ELEM_R_K_X_DIGITS = 6;
  localparam int ELEM_R_K_BIAS = 6;
  localparam elem_r_w_t ELEM_R_W_NEG_TEN_LN10 = 184'h7697414907005954315982008545315635792398898511;

  // j = 2 log digit thresholds on 10 West + 5, in units of 10^-4
  localparam int ELEM_R_THR_LOG2[18] = '{
      -78341,
      -69767,
      -61033,
      -52133,
      -43062,
      -33816,
      -24390,
      -14778,
      -4975,
      5025,
      15228,
      25641,
      36269,
      47120,
      58201,
      69519,
      81081,
      92896
  };

endpackage
