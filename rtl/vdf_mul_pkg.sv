package vdf_mul_pkg;

  import vdf_pkg::*;

  // array widths
  localparam int MULTIPLE_DIGITS = DIGITS + 1;
  localparam int MULTIPLE_W = MULTIPLE_DIGITS * 4;
  localparam int WIDE_DIGITS = 2 * DIGITS;
  localparam int WIDE_W = WIDE_DIGITS * 4;
  localparam int ARRAY_LAT = 4;

  // sub-trees, one layout partition each
  localparam int SUBTREE_DIGITS = 6;
  localparam int NUM_SUBTREES = (MUL_B_DIGITS + SUBTREE_DIGITS - 1) / SUBTREE_DIGITS;
  localparam int SUBTREE_WIDE_DIGITS = DIGITS + SUBTREE_DIGITS;
  localparam int SUBTREE_WIDE_W = SUBTREE_WIDE_DIGITS * 4;
  localparam int MERGE_DIGITS = WIDE_DIGITS - MUL_B_DIGITS;

  // addition window behind the array
  localparam int WINDOW_DIGITS = WIDE_DIGITS + 2;
  localparam int WINDOW_W = WINDOW_DIGITS * 4;
  localparam int HALF_DIGITS = WINDOW_DIGITS / 2;
  localparam int HALF_W = HALF_DIGITS * 4;
  localparam int ALIGN_SHIFT_W = 8;
  localparam int LEAD_W = 7;

  typedef logic [MULTIPLE_W-1:0] multiple_t;
  typedef logic [WIDE_W-1:0] wide_t;
  typedef logic [SUBTREE_DIGITS*4-1:0] subtree_b_t;
  typedef logic [SUBTREE_WIDE_W-1:0] subtree_wide_t;
  typedef logic [MULTIPLE_DIGITS-1:0] multiple_parity_t;
  typedef logic [SUBTREE_DIGITS-1:0] subtree_b_parity_t;
  typedef logic [WINDOW_W-1:0] window_t;
  typedef logic [ALIGN_SHIFT_W-1:0] align_shift_t;

  // significant digits
  function automatic logic [LEAD_W-1:0] digit_count(window_t value);
    logic [LEAD_W-1:0] count;
    count = '0;
    for (int i = 0; i < WINDOW_DIGITS; i++) if (value[4*i+:4] != 4'd0) count = LEAD_W'(i + 1);
    return count;
  endfunction

  // pass kinds
  typedef enum logic [1:0] {
    PASS_BORROWED = 2'd0,
    PASS_SINGLE = 2'd1,
    PASS_HIGH = 2'd2,
    PASS_LOW = 2'd3
  } pass_kind_e;

  // owner of a borrowed pass
  typedef enum logic {
    OWNER_ELEM = 1'b0,
    OWNER_BIN  = 1'b1
  } pass_owner_e;

  // fields beside the array
  typedef struct packed {
    tag_t tag;
    cb_idx_t cb_idx;
    logic dst_en;
    reg_t dst;
    kind_e kind;
    logic d128;
    logic bid;
    rmode_e rmode;
    logic known;
    cls_e cls;
    logic sign;
    flags_t flags;
    coef_t side_coef;
    logic prod_is_hi;
    logic eff_sub;
    logic hi_sign;
    logic lo_sign;
    align_shift_t shift_hi;
    align_shift_t shift_lo;
    exp_t exp;
    exp_t pref_exp;
    pass_owner_e owner;
    logic check;
    residue_t prod_residue;
    residue_t side_residue;
    align_shift_t check_distance;
    logic check_error;
    logic check_prod_is_hi;
  } mul_op_t;

endpackage
