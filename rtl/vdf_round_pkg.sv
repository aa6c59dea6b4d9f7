package vdf_round_pkg;

  import vdf_pkg::*;
  import vdf_residue_pkg::*;

  // alignment widths
  localparam int EXP_SHIFT_W = 8;
  localparam int EXP_SHIFT_SAT = 63;
  localparam int ALIGN_PAD = DIGITS + 1;
  localparam int ALIGN_DIGITS = RND_DIGITS + ALIGN_PAD;
  localparam int ALIGN_SEL_W = 7;
  localparam int BEXP_W = EXP_W + 2;

  // binary coefficient of the BID encoder, whose low digits give the decimal64 coefficient
  localparam int BIN_LOW_DIGITS = DIGITS_D64;
  localparam int BIN_LOW_W = BID_COEF_W_D64;
  localparam int BIN_HIGH_W = 60;
  localparam int BIN_W = BID_COEF_W_D128;

  // N of a binary64 result is below 10^33, and its leading one is searched over 128 bits
  localparam int BIN_N_W = 110;
  localparam int LEAD_W = 7;
  localparam int LEAD_SPAN = 1 << LEAD_W;
  localparam int TINY_LIMIT_W = LEAD_W + 1;

  typedef logic signed [EXP_SHIFT_W-1:0] exp_shift_t;
  typedef logic signed [BEXP_W-1:0] bexp_t;
  typedef logic [DIGITS*4-1:0] bcd_t;
  typedef logic [BIN_N_W-1:0] bin_num_t;
  typedef logic [LEAD_W-1:0] lead_t;
  typedef logic [TINY_LIMIT_W-1:0] tiny_limit_t;

  function automatic logic [BIN_W-1:0] ten_power(int exponent);
    logic [BIN_W-1:0] value;
    value = 1;
    for (int i = 0; i < exponent; i++) value = value * 10;
    return value;
  endfunction

  function automatic bcd_t digit_mask(int count);
    bcd_t mask;
    mask = '0;
    for (int i = 0; i < count; i++) mask[4*i+:4] = 4'hf;
    return mask;
  endfunction

  // The underflow trap is taken for a tiny result even when the underflow flag stays clear.
  function automatic logic [CAUSE_W-1:0] trap_cause(logic datapath, logic illegal, logic data_exc,
                                                    flags_t flags, flags_t enables, logic tiny);
    flags_t hits;
    hits = flags & enables;
    if (datapath) return CAUSE_DATAPATH;
    if (illegal) return CAUSE_ILLEGAL;
    if (data_exc) return CAUSE_DATA;
    if (hits[FLAG_INVALID]) return CAUSE_INVALID;
    if (hits[FLAG_DIVZERO]) return CAUSE_DIVZERO;
    if (hits[FLAG_OVERFLOW]) return CAUSE_OVERFLOW;
    if (enables[FLAG_UNDERFLOW] && (flags[FLAG_UNDERFLOW] || tiny)) return CAUSE_UNDERFLOW;
    if (hits[FLAG_INEXACT]) return CAUSE_INEXACT;
    return CAUSE_NONE;
  endfunction

  // datapath check of a record, with the residues of the low and high halves of the coefficient
  localparam int CHECK_HALF_DIGITS = RND_DIGITS / 2;

  typedef struct packed {
    logic flagged;
    logic compare;
    residue_t predicted;
    residue_t low;
    residue_t high;
  } rnd_check_t;

  function automatic logic check_fails(rnd_check_t check);
    return check.flagged || (check.compare && mod9_add(check.low, check.high) != check.predicted);
  endfunction

  typedef enum logic [1:0] {
    COEF_RESULT = 2'd0,
    COEF_TEN_POWER = 2'd1,
    COEF_LARGEST = 2'd2,
    COEF_ZERO = 2'd3
  } coef_sel_e;

  // unchanged control fields
  typedef struct packed {
    tag_t tag;
    cb_idx_t cb_idx;
    kind_e kind;
    logic dst_en;
    reg_t dst;
    logic d128;
    logic bid;
    flags_t flags;
    flags_t trap_enables;
    logic data_exc;
    logic illegal;
    rnd_check_t check;
  } rnd_ctl_t;

  // first stage record
  typedef struct packed {
    rnd_ctl_t ctl;
    int_t int_val;
    rmode_e rmode;
    logic sign;
    logic nan;
    logic snan;
    logic infinite;
    logic fixed_exp;
    logic quiet_inexact;
    logic silent;
    logic tiny;
    logic invalid;
    bcd_t kept;
    digit_t round_digit;
    logic sticky;
    bexp_t bexp;
    logic int_unsigned;
    logic packed_high;
  } rnd_align_t;

  // encoded record awaiting coefficient
  typedef struct packed {
    tag_t tag;
    cb_idx_t cb_idx;
    kind_e kind;
    logic dst_en;
    reg_t dst;
    data_t data;
    coef_sel_e coef_sel;
    logic int_from_bin;
    flags_t flags;
    logic trap;
    logic [CAUSE_W-1:0] cause;
  } rnd_enc_t;

  // binary64 record after the first stage, with the subnormal shift and tininess bound worked out
  // from the exponent ahead of the binary coefficient
  typedef struct packed {
    tag_t tag;
    cb_idx_t cb_idx;
    logic dst_en;
    reg_t dst;
    flags_t flags;
    flags_t trap_enables;
    logic data_exc;
    logic illegal;
    logic datapath;
    rmode_e rmode;
    logic sign;
    logic nan;
    logic infinite;
    logic zero;
    logic sticky;
    bexp_t bexp;
    tiny_limit_t tiny_limit;
    lead_t sub_shift;
  } rnd_bin_t;

endpackage
