package vdf_pkg;

  // field widths
  localparam int TAG_W = 7;
  localparam int REG_W = 5;
  localparam int NUM_REGS = 32;
  localparam int DATA_W = 128;
  localparam int INT_W = 64;
  localparam int OPC_W = 6;
  localparam int FMT_W = 3;
  localparam int RND_W = 3;
  localparam int CAUSE_W = 4;
  localparam int FLAG_W = 5;
  localparam int EXP_W = 16;

  // queue depths
  localparam int IQ_DEPTH = 8;
  localparam int CB_DEPTH = 16;
  localparam int CB_IDX_W = 4;
  localparam int LSQ_DEPTH = 16;
  localparam int LSQ_IDX_W = 4;
  localparam int NUM_SRC = 3;
  localparam int NUM_CMT = 2;

  // precision and exponent range
  localparam int DIGITS = 34;
  localparam int DIGITS_D64 = 16;
  localparam int COEF_W = DIGITS * 4;
  localparam int RND_DIGITS = DIGITS + 2;
  localparam int RCOEF_W = RND_DIGITS * 4;
  localparam int BID_COEF_W_D128 = 113;
  localparam int BIAS_D64 = 398;
  localparam int QMAX_D64 = 369;
  localparam int QMIN_D64 = -398;
  localparam int BIAS_D128 = 6176;
  localparam int QMAX_D128 = 6111;
  localparam int QMIN_D128 = -6176;

  // leading zeros and significant digits of a coefficient, and the widest BCD field of the pipes
  localparam int LZ_W = 6;
  localparam int DIGIT_COUNT_W = 6;
  localparam int BCD_WIDE_DIGITS = 2 * DIGITS + 2;

  // packed decimal register pair
  localparam int PACKED_LOW_DIGITS = 31;
  localparam int PACKED_HIGH_DIGITS = DIGITS - PACKED_LOW_DIGITS;
  localparam int PACKED_SIGN_W = 4;

  // interchange encodings, from the low end: coefficient continuation, exponent continuation,
  // combination field and sign
  localparam int COMBINATION_W = 5;
  localparam int EXP_CONTINUATION_W_D64 = 8;
  localparam int EXP_CONTINUATION_W_D128 = 12;
  localparam int COEF_CONTINUATION_W_D64 = 50;
  localparam int COEF_CONTINUATION_W_D128 = 110;
  localparam int COMBINATION_LSB_D64 = COEF_CONTINUATION_W_D64 + EXP_CONTINUATION_W_D64;
  localparam int COMBINATION_LSB_D128 = COEF_CONTINUATION_W_D128 + EXP_CONTINUATION_W_D128;
  localparam int SIGN_BIT_D64 = COMBINATION_LSB_D64 + COMBINATION_W;
  localparam int SIGN_BIT_D128 = COMBINATION_LSB_D128 + COMBINATION_W;
  localparam int ENCODING_W_D64 = SIGN_BIT_D64 + 1;

  // the top bit of the exponent continuation marks a signaling NaN
  localparam int SIGNALING_BIT_D64 = COMBINATION_LSB_D64 - 1;
  localparam int SIGNALING_BIT_D128 = COMBINATION_LSB_D128 - 1;

  // The BID biased exponent sits right below the sign in the small form and below two ones in the
  // large form, above a coefficient field of the width given.
  localparam int BIASED_EXP_W_D64 = EXP_CONTINUATION_W_D64 + 2;
  localparam int BIASED_EXP_W_D128 = EXP_CONTINUATION_W_D128 + 2;
  localparam int BID_SMALL_W_D64 = COEF_CONTINUATION_W_D64 + 3;
  localparam int BID_SMALL_W_D128 = COEF_CONTINUATION_W_D128 + 3;
  localparam int BID_LARGE_W_D64 = COEF_CONTINUATION_W_D64 + 1;
  localparam int BID_LARGE_W_D128 = COEF_CONTINUATION_W_D128 + 1;
  localparam int BID_COEF_W_D64 = BID_SMALL_W_D64 + 1;

  // DPD declets
  localparam int DECLET_W = 10;
  localparam int DECLET_DIGITS = 3;
  localparam int DECLETS_D64 = (DIGITS_D64 - 1) / DECLET_DIGITS;
  localparam int DECLETS_D128 = (DIGITS - 1) / DECLET_DIGITS;

  // latencies in cycles
  localparam int ISSUE_LAT = 1;
  localparam int UNPACK_LAT = 2;
  localparam int ADD_LAT_D64 = 4;
  localparam int ADD_LAT_D128 = 5;
  localparam int MUL_LAT_D64 = 8;
  localparam int MUL_LAT_D128 = 10;
  // the divider bounds and the decimal128 pass count follow the interface, and no module reads them
  /* verilator lint_off UNUSEDPARAM */
  localparam int MUL_PASSES_D128 = 2;
  localparam int CVT_LAT = 3;
  localparam int RND_LAT_D64 = 2;
  localparam int RND_LAT_D128 = 3;
  localparam int HOLD_MAX = 4;
  localparam int DIV_LAT_D64 = 24;
  localparam int DIV_LAT_D128 = 44;
  localparam int ELEM_LAT_D64 = 48;
  localparam int ELEM_LAT_D128 = 100;
  /* verilator lint_on UNUSEDPARAM */

  // binary64 conversion pipe, its borrowed passes and the round class of a binary64 result
  localparam int BIN_LAT = 15;
  localparam int BIN_PASS_FIRST = 2;
  localparam int BIN_PASSES = 3;
  localparam int RND_LAT_B64 = 4;

  // binary64 interchange fields
  localparam int B64_W = 64;
  localparam int B64_FRAC_W = 52;
  localparam int B64_EXP_W = 11;
  localparam int B64_PREC = B64_FRAC_W + 1;
  localparam int B64_QUIET_BIT = B64_FRAC_W - 1;
  localparam int B64_BIAS = 1023;
  localparam int B64_EMIN = 1 - B64_BIAS;
  localparam int B64_EMAX = B64_BIAS;
  localparam int B64_ETINY = B64_EMIN - B64_FRAC_W;

  // BID converter source select
  localparam int BID_SEL_W = 2;

  // exit distance of the holding line
  localparam int HOLD_W = $clog2(HOLD_MAX + 1);

  // multiplier array and borrowed passes
  localparam int MUL_B_DIGITS = 17;
  localparam int PROD_DIGITS = DIGITS + MUL_B_DIGITS;

  // round entry offset
  localparam int PIPE_BASE = ISSUE_LAT + UNPACK_LAT;

  // ELEM_LEAD places the round pair of an elementary result past every entry and exit that issue
  // or a late booking of the divider can hold
  localparam int ELEM_PASS_FIRST = 2;
  localparam int ELEM_PASS_SLOTS = 3;
  localparam int MUL_REACH = PIPE_BASE + MUL_LAT_D128 + RND_LAT_D128;
  localparam int BIN_REACH = PIPE_BASE + BIN_LAT + RND_LAT_B64;
  localparam int RSV_ISSUE_REACH = MUL_REACH > BIN_REACH ? MUL_REACH : BIN_REACH;
  localparam int ELEM_LEAD = RSV_ISSUE_REACH - RND_LAT_D64;
  localparam int RSV_HORIZON = ELEM_LEAD + RND_LAT_D128 + 2;

  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [REG_W-1:0] reg_t;
  typedef logic [DATA_W-1:0] data_t;
  typedef logic [INT_W-1:0] int_t;
  typedef logic [CB_IDX_W-1:0] cb_idx_t;
  typedef logic signed [EXP_W-1:0] exp_t;
  typedef logic [COEF_W-1:0] coef_t;
  typedef logic [RCOEF_W-1:0] rcoef_t;
  typedef logic [FLAG_W-1:0] flags_t;
  typedef logic [MUL_B_DIGITS*4-1:0] mul_b_t;
  typedef logic [PROD_DIGITS*4-1:0] prod_t;
  typedef logic [LZ_W-1:0] lz_t;
  typedef logic [BCD_WIDE_DIGITS*4-1:0] bcd_wide_t;
  typedef logic [3:0] digit_t;

  // coefficient residue modulo 9, 0 to 8
  localparam int RESIDUE_W = 4;
  typedef logic [RESIDUE_W-1:0] residue_t;

  localparam lz_t LZ_ZERO = LZ_W'(DIGITS);

  // combination field codes, and the top two bits of the large form
  localparam logic [COMBINATION_W-1:0] COMBINATION_NAN = 5'b11111;
  localparam logic [COMBINATION_W-1:0] COMBINATION_INF = 5'b11110;
  localparam logic [1:0] COMBINATION_LARGE = 2'b11;

  typedef enum logic [OPC_W-1:0] {
    OP_ADD = 6'h00,
    OP_SUB = 6'h01,
    OP_MUL = 6'h02,
    OP_FMA = 6'h03,
    OP_DIV = 6'h04,
    OP_SQRT = 6'h05,
    OP_REM = 6'h06,
    OP_CMPQ = 6'h08,
    OP_CMPS = 6'h09,
    OP_MIN = 6'h0a,
    OP_MAX = 6'h0b,
    OP_QUANT = 6'h0c,
    OP_RESCALE = 6'h0d,
    OP_RINT = 6'h0e,
    OP_RINTX = 6'h0f,
    OP_COPY = 6'h10,
    OP_NEG = 6'h11,
    OP_ABS = 6'h12,
    OP_EXP = 6'h18,
    OP_LN = 6'h19,
    OP_LOG10 = 6'h1a,
    OP_EXP10 = 6'h1b,
    OP_CVT_D64DPD = 6'h20,
    OP_CVT_D64BID = 6'h21,
    OP_CVT_D128DPD = 6'h22,
    OP_CVT_D128BID = 6'h23,
    OP_CVT_FROM_S64 = 6'h24,
    OP_CVT_FROM_U64 = 6'h25,
    OP_CVT_TO_S64 = 6'h26,
    OP_CVT_TO_U64 = 6'h27,
    OP_CVT_FROM_PACKED = 6'h28,
    OP_CVT_TO_PACKED_LO = 6'h29,
    OP_CVT_TO_PACKED_HI = 6'h2a,
    OP_CVT_FROM_B64 = 6'h2c,
    OP_CVT_TO_B64 = 6'h2d,
    OP_SR_READ = 6'h30,
    OP_SR_WRITE = 6'h31
  } opcode_e;

  // format bits
  localparam int FMT_D128_BIT = 1;
  localparam int FMT_BID_BIT = 0;

  // only the testbenches use the whole codes, because the RTL reads the two bits
  /* verilator lint_off UNUSEDPARAM */
  localparam logic [FMT_W-1:0] FMT_D64_DPD = 3'd0;
  localparam logic [FMT_W-1:0] FMT_D64_BID = 3'd1;
  localparam logic [FMT_W-1:0] FMT_D128_DPD = 3'd2;
  localparam logic [FMT_W-1:0] FMT_D128_BID = 3'd3;
  /* verilator lint_on UNUSEDPARAM */

  typedef enum logic [RND_W-1:0] {
    RM_TIES_EVEN = 3'd0,
    RM_TIES_AWAY = 3'd1,
    RM_UP = 3'd2,
    RM_DOWN = 3'd3,
    RM_ZERO = 3'd4,
    RM_DYNAMIC = 3'd7
  } rmode_e;

  typedef enum logic [2:0] {
    CLS_ZERO = 3'd0,
    CLS_FINITE = 3'd1,
    CLS_INF = 3'd2,
    CLS_QNAN = 3'd3,
    CLS_SNAN = 3'd4
  } cls_e;

  typedef enum logic [2:0] {
    KIND_NONE = 3'd0,
    KIND_DEC = 3'd1,
    KIND_INT = 3'd2,
    KIND_PACKED = 3'd3,
    KIND_STATUS = 3'd4,
    KIND_BIN = 3'd5
  } kind_e;

  typedef enum logic [2:0] {
    PIPE_ADD  = 3'd0,
    PIPE_MUL  = 3'd1,
    PIPE_DIV  = 3'd2,
    PIPE_ELEM = 3'd3,
    PIPE_CVT  = 3'd4,
    PIPE_BIN  = 3'd5
  } pipe_e;

  // flags in status register order
  localparam int FLAG_INVALID = 0;
  localparam int FLAG_DIVZERO = 1;
  localparam int FLAG_OVERFLOW = 2;
  localparam int FLAG_UNDERFLOW = 3;
  localparam int FLAG_INEXACT = 4;

  localparam logic [CAUSE_W-1:0] CAUSE_NONE = 4'd0;
  localparam logic [CAUSE_W-1:0] CAUSE_INVALID = 4'd1;
  localparam logic [CAUSE_W-1:0] CAUSE_DIVZERO = 4'd2;
  localparam logic [CAUSE_W-1:0] CAUSE_OVERFLOW = 4'd3;
  localparam logic [CAUSE_W-1:0] CAUSE_UNDERFLOW = 4'd4;
  localparam logic [CAUSE_W-1:0] CAUSE_INEXACT = 4'd5;
  localparam logic [CAUSE_W-1:0] CAUSE_DATA = 4'd6;
  localparam logic [CAUSE_W-1:0] CAUSE_ILLEGAL = 4'd7;
  localparam logic [CAUSE_W-1:0] CAUSE_DATAPATH = 4'd8;

  // status register fields
  localparam int SR_FLAGS_LSB = 0;
  localparam int SR_ENABLES_LSB = 8;
  localparam int SR_RMODE_LSB = 16;
  localparam int SR_CAUSE_LSB = 24;
  localparam int SR_TAG_LSB = 32;
  localparam logic [INT_W-1:0] SR_MASK = 64'h0000_007f_0f07_1f1f;
  localparam logic [INT_W-1:0] SR_RESET = 64'h0;

  // compare result bits
  localparam int CMP_W = 4;
  localparam int CMP_LT = 0;
  localparam int CMP_EQ = 1;
  localparam int CMP_GT = 2;
  localparam int CMP_UN = 3;

  // control from issue to round
  typedef struct packed {
    tag_t tag;
    cb_idx_t cb_idx;
    opcode_e op;
    logic d128;
    logic bid;
    logic src_d128;
    logic src_bid;
    rmode_e rmode;
    logic dst_en;
    reg_t dst;
    int_t imm;
    logic [HOLD_W-1:0] hold;
    logic illegal;
  } ctl_t;

  // one bit or index per LSQ entry
  typedef logic [LSQ_DEPTH-1:0] lsq_mask_t;
  typedef logic [LSQ_IDX_W-1:0] lsq_idx_t;

  // issue queue entry
  typedef struct packed {
    tag_t tag;
    opcode_e op;
    logic [RND_W-1:0] round;
    reg_t [NUM_SRC-1:0] src;
    reg_t dst;
    int_t imm;
    logic [NUM_SRC-1:0] used;
    logic illegal;
    logic d128;
    logic bid;
    logic src_d128;
    logic src_bid;
    logic status;
    logic dst_en;
    kind_e kind;
    pipe_e pipe;
    logic bid_en;
    logic [BID_SEL_W-1:0] bid_last;
    lsq_mask_t older_loads;
  } iq_entry_t;

  // decoded operand
  typedef struct packed {
    logic  sign;
    cls_e  cls;
    exp_t  exp;
    coef_t coef;
    logic  noncanon;
  } dec_t;

  // vdf_unpack output
  typedef struct packed {
    ctl_t  ctl;
    dec_t  a;
    dec_t  b;
    dec_t  c;
    data_t raw_a;
    data_t raw_b;
  } upk_t;

  // rounding record into vdf_round
  typedef struct packed {
    tag_t tag;
    cb_idx_t cb_idx;
    logic dst_en;
    reg_t dst;
    kind_e kind;
    logic d128;
    logic bid;
    rmode_e rmode;
    logic sign;
    cls_e cls;
    rcoef_t coef;
    logic sticky;
    exp_t exp;
    exp_t pref_exp;
    logic fixed_exp;
    logic quiet_inexact;
    logic pass_through;
    flags_t flags;
    logic data_exc;
    logic illegal;
    int_t int_val;
    logic int_unsigned;
    logic packed_high;
    logic check;
    residue_t residue;
    logic check_error;
  } rnd_t;

  // borrowed pass product
  typedef struct packed {
    tag_t   tag;
    coef_t  a;
    mul_b_t b;
  } pass_t;

  // vdf_round output
  typedef struct packed {
    tag_t tag;
    cb_idx_t cb_idx;
    kind_e kind;
    logic dst_en;
    reg_t dst;
    data_t data;
    flags_t flags;
    logic trap;
    logic [CAUSE_W-1:0] cause;
  } res_t;

  // scoreboard answer for one source
  typedef struct packed {
    logic  hit;
    logic  done;
    tag_t  tag;
    logic  wide;
    data_t data;
  } sb_t;

  // LSQ head entry
  typedef struct packed {
    logic  valid;
    tag_t  tag;
    logic  store;
    logic  wide;
    logic  done;
    reg_t  register_index;
    data_t data;
  } lsq_head_t;

  // wrapping tag age compare
  function automatic logic tag_older(tag_t a, tag_t b);
    tag_t diff;
    diff = a - b;
    return diff[TAG_W-1];
  endfunction

  // a stage is dropped when the flush tag is older than its operation
  function automatic logic flushed(logic flush_valid, tag_t flush_tag, tag_t tag);
    return flush_valid && tag_older(flush_tag, tag);
  endfunction

  // Rounding record with the routing fields of an operation and every other field zero. The
  // opcode, source format, immediate, hold and illegal fields of the control are not copied.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic rnd_t rounding_record(ctl_t ctl, kind_e kind);
    /* verilator lint_on UNUSEDSIGNAL */
    rnd_t record;
    record = '0;
    record.tag = ctl.tag;
    record.cb_idx = ctl.cb_idx;
    record.dst_en = ctl.dst_en;
    record.dst = ctl.dst;
    record.kind = kind;
    record.d128 = ctl.d128;
    record.bid = ctl.bid;
    record.rmode = ctl.rmode;
    return record;
  endfunction

  function automatic lz_t lead_zeros(coef_t coef);
    lz_t count;
    count = LZ_ZERO;
    for (int i = 0; i < DIGITS; i++) begin
      if (coef[4*i+:4] != 4'd0) count = LZ_W'(DIGITS - 1 - i);
    end
    return count;
  endfunction

  // every one of the low count digits below ten
  function automatic logic bcd_valid(bcd_wide_t value, int count);
    for (int i = 0; i < count; i++) begin
      if (value[4*i+:4] > 4'd9) return 1'b0;
    end
    return 1'b1;
  endfunction

  // callers take the low digits of their own width
  function automatic bcd_wide_t nines_complement(bcd_wide_t value);
    bcd_wide_t result;
    for (int i = 0; i < BCD_WIDE_DIGITS; i++) result[4*i+:4] = 4'd9 - value[4*i+:4];
    return result;
  endfunction

  function automatic logic fmt_legal(logic [FMT_W-1:0] fmt);
    return fmt[FMT_W-1] == 1'b0;
  endfunction

  function automatic logic rmode_legal(logic [RND_W-1:0] rnd);
    return rnd <= 3'd4 || rnd == 3'd7;
  endfunction

  function automatic logic op_legal(logic [OPC_W-1:0] opc);
    case (opc)
      OP_ADD, OP_SUB, OP_MUL, OP_FMA, OP_DIV, OP_SQRT, OP_REM, OP_CMPQ, OP_CMPS, OP_MIN, OP_MAX,
      OP_QUANT, OP_RESCALE, OP_RINT, OP_RINTX, OP_COPY, OP_NEG, OP_ABS, OP_EXP, OP_LN, OP_LOG10,
      OP_EXP10, OP_CVT_D64DPD, OP_CVT_D64BID, OP_CVT_D128DPD, OP_CVT_D128BID, OP_CVT_FROM_S64,
      OP_CVT_FROM_U64, OP_CVT_TO_S64, OP_CVT_TO_U64, OP_CVT_FROM_PACKED, OP_CVT_TO_PACKED_LO,
      OP_CVT_TO_PACKED_HI, OP_CVT_FROM_B64, OP_CVT_TO_B64, OP_SR_READ, OP_SR_WRITE:
      op_legal = 1'b1;
      default: op_legal = 1'b0;
    endcase
  endfunction

  function automatic logic op_binary(opcode_e op);
    return op == OP_CVT_FROM_B64 || op == OP_CVT_TO_B64;
  endfunction

  // the binary64 conversions have no decimal128 side
  function automatic logic op_fmt_legal(opcode_e op, logic [FMT_W-1:0] fmt);
    return fmt_legal(fmt) && !(op_binary(op) && fmt[FMT_D128_BIT]);
  endfunction

  function automatic pipe_e op_pipe(opcode_e op);
    case (op)
      OP_CVT_FROM_B64, OP_CVT_TO_B64: op_pipe = PIPE_BIN;
      OP_MUL, OP_FMA: op_pipe = PIPE_MUL;
      OP_DIV, OP_SQRT, OP_REM: op_pipe = PIPE_DIV;
      OP_EXP, OP_LN, OP_LOG10, OP_EXP10: op_pipe = PIPE_ELEM;
      OP_CVT_D64DPD, OP_CVT_D64BID, OP_CVT_D128DPD, OP_CVT_D128BID, OP_CVT_FROM_S64,
      OP_CVT_FROM_U64, OP_CVT_TO_S64, OP_CVT_TO_U64, OP_CVT_FROM_PACKED, OP_CVT_TO_PACKED_LO,
      OP_CVT_TO_PACKED_HI:
      op_pipe = PIPE_CVT;
      default: op_pipe = PIPE_ADD;
    endcase
  endfunction

  // register sources per operation
  function automatic logic [NUM_SRC-1:0] op_sources(opcode_e op);
    case (op)
      OP_ADD, OP_SUB, OP_MUL, OP_DIV, OP_REM, OP_CMPQ, OP_CMPS, OP_MIN, OP_MAX, OP_QUANT,
      OP_CVT_FROM_PACKED:
      op_sources = 3'b011;
      OP_FMA: op_sources = 3'b111;
      OP_SR_READ, OP_SR_WRITE, OP_CVT_FROM_S64, OP_CVT_FROM_U64, OP_CVT_FROM_B64:
      op_sources = 3'b000;
      default: op_sources = 3'b001;
    endcase
  endfunction

  function automatic kind_e op_kind(opcode_e op);
    case (op)
      OP_CMPQ, OP_CMPS, OP_CVT_TO_S64, OP_CVT_TO_U64, OP_CVT_TO_B64, OP_SR_READ: op_kind = KIND_INT;
      OP_CVT_TO_PACKED_LO, OP_CVT_TO_PACKED_HI: op_kind = KIND_PACKED;
      OP_SR_WRITE: op_kind = KIND_STATUS;
      default: op_kind = KIND_DEC;
    endcase
  endfunction

  function automatic logic op_writes_dst(opcode_e op);
    kind_e kind;
    kind = op_kind(op);
    return kind == KIND_DEC || kind == KIND_PACKED;
  endfunction

  // The result format is the format field, or the side named by a conversion opcode. Only the
  // decimal128 bit of the format field is read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic op_d128(opcode_e op, logic [FMT_W-1:0] fmt);
    /* verilator lint_on UNUSEDSIGNAL */
    case (op)
      OP_CVT_D64DPD, OP_CVT_D64BID: op_d128 = 1'b0;
      // to-integer takes the integer from the last stage of the decimal128 BID encoder
      OP_CVT_D128DPD, OP_CVT_D128BID, OP_CVT_TO_S64, OP_CVT_TO_U64: op_d128 = 1'b1;
      default: op_d128 = fmt[FMT_D128_BIT];
    endcase
  endfunction

  // grant cycles of borrowable passes
  function automatic logic [ELEM_PASS_SLOTS-1:0] elem_pass_mask(opcode_e op, logic d128);
    case (op)
      OP_EXP: elem_pass_mask = d128 ? 3'b110 : 3'b010;
      OP_EXP10, OP_LN: elem_pass_mask = d128 ? 3'b111 : 3'b011;
      OP_LOG10: elem_pass_mask = 3'b001;
      default: elem_pass_mask = 3'b000;
    endcase
  endfunction

  // only the BID bit of the format field is read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic op_bid(opcode_e op, logic [FMT_W-1:0] fmt);
    /* verilator lint_on UNUSEDSIGNAL */
    case (op)
      OP_CVT_D64DPD, OP_CVT_D128DPD: op_bid = 1'b0;
      OP_CVT_D64BID, OP_CVT_D128BID: op_bid = 1'b1;
      default: op_bid = fmt[FMT_BID_BIT];
    endcase
  endfunction

endpackage
