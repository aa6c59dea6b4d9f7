#include <string.h>

#include "vdf_model.h"
#include "vdf_num.h"

enum {
  OP_ADD = 0x00,
  OP_SUB = 0x01,
  OP_MUL = 0x02,
  OP_FMA = 0x03,
  OP_DIV = 0x04,
  OP_SQRT = 0x05,
  OP_REM = 0x06,
  OP_CMPQ = 0x08,
  OP_CMPS = 0x09,
  OP_MIN = 0x0a,
  OP_MAX = 0x0b,
  OP_QUANT = 0x0c,
  OP_RESCALE = 0x0d,
  OP_RINT = 0x0e,
  OP_RINTX = 0x0f,
  OP_COPY = 0x10,
  OP_NEG = 0x11,
  OP_ABS = 0x12,
  OP_EXP = 0x18,
  OP_LN = 0x19,
  OP_LOG10 = 0x1a,
  OP_EXP10 = 0x1b,
  OP_CVT_D64DPD = 0x20,
  OP_CVT_D128BID = 0x23,
  OP_CVT_FROM_S64 = 0x24,
  OP_CVT_FROM_U64 = 0x25,
  OP_CVT_TO_S64 = 0x26,
  OP_CVT_TO_U64 = 0x27,
  OP_CVT_FROM_PACKED = 0x28,
  OP_CVT_TO_PACKED_LO = 0x29,
  OP_CVT_TO_PACKED_HI = 0x2a,
  OP_CVT_FROM_B64 = 0x2c,
  OP_CVT_TO_B64 = 0x2d,
  OP_SR_READ = 0x30,
  OP_SR_WRITE = 0x31
};

#define SR_MASK UINT64_C(0x0000007f0f071f1f)
#define SR_RMODE_LSB 16
#define SR_ENABLES_LSB 8

enum {
  CAUSE_NONE = 0,
  CAUSE_INVALID = 1,
  CAUSE_DIVZERO = 2,
  CAUSE_OVERFLOW = 3,
  CAUSE_UNDERFLOW = 4,
  CAUSE_INEXACT = 5,
  CAUSE_DATA = 6,
  CAUSE_ILLEGAL = 7
};

// per-operation state
typedef struct {
  const fmt_t *f;
  int rmode;
  uint32_t flags;
  int tiny;
  dval_t result;
  const fmt_t *result_fmt;
  int writes_dec;
  int writes_raw;
  uint64_t raw[2];
  uint64_t int_result;
  int data_exc;
} op_t;

static int is_nan(const dval_t *v) { return v->kind == VAL_QNAN || v->kind == VAL_SNAN; }

static int is_zero(const dval_t *v) { return v->kind == VAL_FINITE && v->coef.len == 0; }

static void set_invalid(op_t *op) {
  val_set_qnan(&op->result);
  op->flags |= FL_INVALID;
}

// first signaling NaN, else first quiet NaN, in source order
static int nan_propagate(op_t *op, const dval_t *const *srcs, int count) {
  const dval_t *pick = NULL;
  for (int i = 0; i < count; i++) {
    if (srcs[i]->kind == VAL_SNAN) {
      op->flags |= FL_INVALID;
      if (!pick) pick = srcs[i];
    }
  }
  for (int i = 0; i < count && !pick; i++) {
    if (srcs[i]->kind == VAL_QNAN) pick = srcs[i];
  }
  if (!pick) return 0;
  op->result = *pick;
  op->result.kind = VAL_QNAN;
  return 1;
}

static int64_t min64(int64_t a, int64_t b) { return a < b ? a : b; }

// exact signed sum, with the smaller operand folded into a sticky bit when it
// lies wholly below the rounding digit
static void add_values(op_t *op, int sa, const big_t *ca, int64_t ea, int sb, const big_t *cb,
                       int64_t eb) {
  int64_t pref = min64(ea, eb);
  const fmt_t *f = op->f;

  if (ca->len == 0 && cb->len == 0) {
    int sign = sa == sb ? sa : op->rmode == RM_DOWN;
    op->tiny = round_value(f, op->rmode, sign, ca, pref, 0, pref, &op->result, &op->flags);
    return;
  }
  if (ca->len == 0) {
    op->tiny = round_value(f, op->rmode, sb, cb, eb, 0, pref, &op->result, &op->flags);
    return;
  }
  if (cb->len == 0) {
    op->tiny = round_value(f, op->rmode, sa, ca, ea, 0, pref, &op->result, &op->flags);
    return;
  }

  // order so that a has the larger exponent
  if (ea < eb) {
    const big_t *tc = ca;
    ca = cb;
    cb = tc;
    int64_t te = ea;
    ea = eb;
    eb = te;
    int ts = sa;
    sa = sb;
    sb = ts;
  }
  int64_t distance = ea - eb;
  int shift_far = f->p + 3;
  big_t sum;

  if (distance >= (int64_t)big_digits(cb) + shift_far) {
    big_t one;
    big_from_u64(&one, 1);
    big_shift_up(&sum, ca, shift_far);
    if (sa != sb) big_sub(&sum, &sum, &one);
    op->tiny =
        round_value(f, op->rmode, sa, &sum, ea - shift_far, 1, pref, &op->result, &op->flags);
    return;
  }

  big_t wide_a;
  big_shift_up(&wide_a, ca, (int)distance);
  int sign;
  if (sa == sb) {
    big_add(&sum, &wide_a, cb);
    sign = sa;
  } else {
    int order = big_cmp(&wide_a, cb);
    if (order == 0) {
      big_zero(&sum);
      sign = op->rmode == RM_DOWN;
    } else if (order > 0) {
      big_sub(&sum, &wide_a, cb);
      sign = sa;
    } else {
      big_sub(&sum, cb, &wide_a);
      sign = sb;
    }
  }
  op->tiny = round_value(f, op->rmode, sign, &sum, eb, 0, pref, &op->result, &op->flags);
}

static void op_add(op_t *op, const dval_t *a, const dval_t *b, int negate_b) {
  const dval_t *srcs[2] = {a, b};
  if (nan_propagate(op, srcs, 2)) return;
  int sb = b->sign ^ negate_b;
  if (a->kind == VAL_INF || b->kind == VAL_INF) {
    if (a->kind == VAL_INF && b->kind == VAL_INF && a->sign != sb) {
      set_invalid(op);
    } else {
      val_set_inf(&op->result, a->kind == VAL_INF ? a->sign : sb);
    }
    return;
  }
  add_values(op, a->sign, &a->coef, a->exp, sb, &b->coef, b->exp);
}

static void op_mul(op_t *op, const dval_t *a, const dval_t *b) {
  const dval_t *srcs[2] = {a, b};
  if (nan_propagate(op, srcs, 2)) return;
  int sign = a->sign ^ b->sign;
  if (a->kind == VAL_INF || b->kind == VAL_INF) {
    if (is_zero(a) || is_zero(b)) {
      set_invalid(op);
    } else {
      val_set_inf(&op->result, sign);
    }
    return;
  }
  big_t product;
  big_mul(&product, &a->coef, &b->coef);
  op->tiny = round_value(op->f, op->rmode, sign, &product, a->exp + b->exp, 0, a->exp + b->exp,
                         &op->result, &op->flags);
}

// a quiet NaN addend takes precedence over the invalid product 0 x inf, so no
// invalid is raised then
static void op_fma(op_t *op, const dval_t *a, const dval_t *b, const dval_t *c) {
  const dval_t *srcs[3] = {a, b, c};
  if (nan_propagate(op, srcs, 3)) return;
  int sign = a->sign ^ b->sign;
  if (a->kind == VAL_INF || b->kind == VAL_INF) {
    if (is_zero(a) || is_zero(b) || (c->kind == VAL_INF && c->sign != sign)) {
      set_invalid(op);
    } else {
      val_set_inf(&op->result, sign);
    }
    return;
  }
  if (c->kind == VAL_INF) {
    val_set_inf(&op->result, c->sign);
    return;
  }
  big_t product;
  big_mul(&product, &a->coef, &b->coef);
  add_values(op, sign, &product, a->exp + b->exp, c->sign, &c->coef, c->exp);
}

static void op_div(op_t *op, const dval_t *a, const dval_t *b) {
  const dval_t *srcs[2] = {a, b};
  if (nan_propagate(op, srcs, 2)) return;
  int sign = a->sign ^ b->sign;
  const fmt_t *f = op->f;
  if (a->kind == VAL_INF) {
    if (b->kind == VAL_INF) {
      set_invalid(op);
    } else {
      val_set_inf(&op->result, sign);
    }
    return;
  }
  if (b->kind == VAL_INF) {
    val_set_zero(&op->result, sign, f->qmin);
    return;
  }
  if (is_zero(b)) {
    if (is_zero(a)) {
      set_invalid(op);
    } else {
      val_set_inf(&op->result, sign);
      op->flags |= FL_DIVZERO;
    }
    return;
  }
  int64_t pref = a->exp - b->exp;
  if (is_zero(a)) {
    op->tiny = round_value(f, op->rmode, sign, &a->coef, pref, 0, pref, &op->result, &op->flags);
    return;
  }
  int shift = f->p + 2 + big_digits(&b->coef) - big_digits(&a->coef);
  if (shift < 0) shift = 0;
  big_t num, quo, rem;
  big_shift_up(&num, &a->coef, shift);
  big_divmod(&quo, &rem, &num, &b->coef);
  op->tiny = round_value(f, op->rmode, sign, &quo, pref - shift, rem.len != 0, pref, &op->result,
                         &op->flags);
}

static void big_isqrt(big_t *root, big_t *rem, const big_t *n) {
  big_t x, y, q;
  if (n->len == 0) {
    big_zero(root);
    big_zero(rem);
    return;
  }
  big_pow10(&x, (big_digits(n) + 1) / 2);
  for (;;) {
    big_divmod(&q, NULL, n, &x);
    big_add(&y, &x, &q);
    big_div_small(&y, &y, 2);
    if (big_cmp(&y, &x) >= 0) break;
    x = y;
  }
  big_t square;
  big_mul(&square, &x, &x);
  *root = x;
  big_sub(rem, n, &square);
}

static int64_t floor_half(int64_t e) { return e >= 0 ? e / 2 : -((-e + 1) / 2); }

static void op_sqrt(op_t *op, const dval_t *a) {
  const dval_t *srcs[1] = {a};
  if (nan_propagate(op, srcs, 1)) return;
  const fmt_t *f = op->f;
  if (a->kind == VAL_INF) {
    if (a->sign) {
      set_invalid(op);
    } else {
      val_set_inf(&op->result, 0);
    }
    return;
  }
  int64_t pref = floor_half(a->exp);
  if (is_zero(a)) {
    op->tiny = round_value(f, op->rmode, a->sign, &a->coef, pref, 0, pref, &op->result, &op->flags);
    return;
  }
  if (a->sign) {
    set_invalid(op);
    return;
  }
  int shift = 2 * f->p + 4 - big_digits(&a->coef);
  if (shift < 0) shift = 0;
  if ((a->exp - shift) % 2 != 0) shift++;
  big_t num, root, rem;
  big_shift_up(&num, &a->coef, shift);
  big_isqrt(&root, &rem, &num);
  op->tiny = round_value(f, op->rmode, 0, &root, (a->exp - shift) / 2, rem.len != 0, pref,
                         &op->result, &op->flags);
}

// x mod m for x = c * 10^shift, by steps of nine digits
static void mod_scaled(big_t *r, const big_t *c, int64_t shift, const big_t *m) {
  big_divmod(NULL, r, c, m);
  while (shift > 0) {
    int step = shift > BIG_LIMB_DIGITS ? BIG_LIMB_DIGITS : (int)shift;
    big_shift_up(r, r, step);
    big_divmod(NULL, r, r, m);
    shift -= step;
  }
}

static void op_rem(op_t *op, const dval_t *a, const dval_t *b) {
  const dval_t *srcs[2] = {a, b};
  if (nan_propagate(op, srcs, 2)) return;
  const fmt_t *f = op->f;
  if (a->kind == VAL_INF || is_zero(b)) {
    set_invalid(op);
    return;
  }
  if (b->kind == VAL_INF) {
    op->tiny =
        round_value(f, op->rmode, a->sign, &a->coef, a->exp, 0, a->exp, &op->result, &op->flags);
    return;
  }
  int64_t e = min64(a->exp, b->exp);
  if (a->exp < b->exp && b->exp - a->exp > f->p + 2) {
    op->tiny =
        round_value(f, op->rmode, a->sign, &a->coef, a->exp, 0, e, &op->result, &op->flags);
    return;
  }

  // |x| mod 2|y| gives the remainder and the parity of the truncated quotient
  big_t y, y2, r;
  int64_t shift_x = 0;
  if (a->exp >= b->exp) {
    shift_x = a->exp - b->exp;
    y = b->coef;
  } else {
    big_shift_up(&y, &b->coef, (int)(b->exp - a->exp));
  }
  big_add(&y2, &y, &y);
  mod_scaled(&r, &a->coef, shift_x, &y2);
  int odd = big_cmp(&r, &y) >= 0;
  if (odd) big_sub(&r, &r, &y);

  big_t twice;
  big_add(&twice, &r, &r);
  int order = big_cmp(&twice, &y);
  int sign = a->sign;
  if (order > 0 || (order == 0 && odd)) {
    big_sub(&r, &y, &r);
    sign ^= 1;
  }
  op->tiny = round_value(f, op->rmode, sign, &r, e, 0, e, &op->result, &op->flags);
}

// magnitude order of two finite values
static int mag_cmp(const dval_t *a, const dval_t *b) {
  int za = a->coef.len == 0, zb = b->coef.len == 0;
  if (za || zb) return za && zb ? 0 : (za ? -1 : 1);
  int64_t adj_a = a->exp + big_digits(&a->coef);
  int64_t adj_b = b->exp + big_digits(&b->coef);
  if (adj_a != adj_b) return adj_a < adj_b ? -1 : 1;
  big_t x = a->coef, y = b->coef;
  if (a->exp > b->exp) big_shift_up(&x, &x, (int)(a->exp - b->exp));
  if (b->exp > a->exp) big_shift_up(&y, &y, (int)(b->exp - a->exp));
  return big_cmp(&x, &y);
}

// numeric order of two non-NaN values
static int value_cmp(const dval_t *a, const dval_t *b) {
  int za = is_zero(a), zb = is_zero(b);
  if (za && zb) return 0;
  int sa = za ? 0 : (a->sign ? -1 : 1);
  int sb = zb ? 0 : (b->sign ? -1 : 1);
  if (sa != sb) return sa < sb ? -1 : 1;
  int mag;
  if (a->kind == VAL_INF || b->kind == VAL_INF) {
    mag = (a->kind == VAL_INF) - (b->kind == VAL_INF);
  } else {
    mag = mag_cmp(a, b);
  }
  return sa < 0 ? -mag : mag;
}

static void op_compare(op_t *op, const dval_t *a, const dval_t *b, int signaling) {
  if (is_nan(a) || is_nan(b)) {
    if (signaling || a->kind == VAL_SNAN || b->kind == VAL_SNAN) op->flags |= FL_INVALID;
    op->int_result = 1u << 3;
    return;
  }
  int order = value_cmp(a, b);
  op->int_result = order < 0 ? 1u : (order == 0 ? 2u : 4u);
}

// totalOrder(a, b) for numerically equal non-NaN values
static int total_first(const dval_t *a, const dval_t *b) {
  if (a->sign != b->sign) return a->sign;
  if (a->kind == VAL_INF) return 1;
  return a->sign ? a->exp >= b->exp : a->exp <= b->exp;
}

static void op_minmax(op_t *op, const dval_t *a, const dval_t *b, int want_max) {
  if (a->kind == VAL_QNAN && !is_nan(b)) {
    op->result = *b;
    return;
  }
  if (b->kind == VAL_QNAN && !is_nan(a)) {
    op->result = *a;
    return;
  }
  const dval_t *srcs[2] = {a, b};
  if (nan_propagate(op, srcs, 2)) return;
  int order = value_cmp(a, b);
  int a_lower = order < 0 || (order == 0 && total_first(a, b));
  op->result = (a_lower != want_max) ? *a : *b;
}

static void fixed_exp_result(op_t *op, const dval_t *a, int64_t target, int report_inexact) {
  const fmt_t *f = op->f;
  int inexact;
  if (target < f->qmin || target > f->qmax) {
    set_invalid(op);
    return;
  }
  big_t coef;
  if (!round_to_exp(f, op->rmode, a->sign, &a->coef, a->exp, target, &coef, &inexact)) {
    set_invalid(op);
    return;
  }
  op->result.kind = VAL_FINITE;
  op->result.sign = a->sign;
  op->result.coef = coef;
  op->result.exp = target;
  if (inexact && report_inexact) op->flags |= FL_INEXACT;
}

static void op_quantize(op_t *op, const dval_t *a, const dval_t *b) {
  const dval_t *srcs[2] = {a, b};
  if (nan_propagate(op, srcs, 2)) return;
  if (a->kind == VAL_INF || b->kind == VAL_INF) {
    if (a->kind == VAL_INF && b->kind == VAL_INF) {
      val_set_inf(&op->result, a->sign);
    } else {
      set_invalid(op);
    }
    return;
  }
  fixed_exp_result(op, a, b->exp, 1);
}

static void op_rescale(op_t *op, const dval_t *a, int64_t target) {
  const dval_t *srcs[1] = {a};
  if (nan_propagate(op, srcs, 1)) return;
  if (a->kind == VAL_INF) {
    set_invalid(op);
    return;
  }
  fixed_exp_result(op, a, target, 1);
}

static void op_rint(op_t *op, const dval_t *a, int exact) {
  const dval_t *srcs[1] = {a};
  if (nan_propagate(op, srcs, 1)) return;
  if (a->kind == VAL_INF || a->exp >= 0) {
    op->result = *a;
    return;
  }
  fixed_exp_result(op, a, 0, exact);
}

static void op_convert(op_t *op, const dval_t *a, const fmt_t *dst) {
  op->result_fmt = dst;
  const dval_t *srcs[1] = {a};
  if (nan_propagate(op, srcs, 1)) return;
  if (a->kind == VAL_INF) {
    op->result = *a;
    return;
  }
  op->tiny =
      round_value(dst, op->rmode, a->sign, &a->coef, a->exp, 0, a->exp, &op->result, &op->flags);
}

static void op_from_int(op_t *op, uint64_t value, int is_signed) {
  int sign = is_signed && (int64_t)value < 0;
  uint64_t magnitude = sign ? (uint64_t)0 - value : value;
  big_t coef;
  big_from_u64(&coef, magnitude);
  op->tiny = round_value(op->f, op->rmode, sign, &coef, 0, 0, 0, &op->result, &op->flags);
}

static void op_to_int(op_t *op, const dval_t *a, int is_signed) {
  uint64_t invalid_value = is_signed ? UINT64_C(0x8000000000000000) : 0;
  op->writes_dec = 0;
  if (a->kind != VAL_FINITE) {
    op->flags |= FL_INVALID;
    op->int_result = invalid_value;
    return;
  }
  big_t q;
  int rem = REM_ZERO;
  if (a->exp >= 0) {
    if (a->coef.len != 0 && big_digits(&a->coef) + a->exp > 21) {
      op->flags |= FL_INVALID;
      op->int_result = invalid_value;
      return;
    }
    big_shift_up(&q, &a->coef, (int)a->exp);
  } else if (-a->exp > big_digits(&a->coef) + 2) {
    big_zero(&q);
    rem = a->coef.len ? REM_BELOW : REM_ZERO;
  } else {
    rem = big_shift_down(&q, &a->coef, (int)-a->exp, 0);
  }
  if (round_up_needed(op->rmode, a->sign, big_digit(&q, 0) & 1, rem)) big_add_small(&q, &q, 1);

  u128_t v = 0;
  int fits = big_to_u128(&q, &v);
  if (is_signed) {
    u128_t limit = a->sign ? ((u128_t)1 << 63) : (((u128_t)1 << 63) - 1);
    fits = fits && v <= limit;
  } else {
    fits = fits && v <= UINT64_MAX && !(a->sign && v != 0);
  }
  if (!fits) {
    op->flags |= FL_INVALID;
    op->int_result = invalid_value;
    return;
  }
  uint64_t magnitude = (uint64_t)v;
  op->int_result = (a->sign && is_signed) ? (uint64_t)0 - magnitude : magnitude;
  if (rem != REM_ZERO) op->flags |= FL_INEXACT;
}

static void op_from_packed(op_t *op, const uint64_t *low, const uint64_t *high) {
  u128_t lo = (u128_t)low[1] << 64 | low[0];
  u128_t hi = (u128_t)high[1] << 64 | high[0];
  unsigned sign_nibble = (unsigned)(lo & 0xf);
  int bad = sign_nibble < 0xa || (hi >> 12) != 0;
  big_t coef;
  big_zero(&coef);
  for (int i = 2; i >= 0; i--) {
    unsigned digit = (unsigned)(hi >> (4 * i)) & 0xf;
    bad |= digit > 9;
    big_mul_small(&coef, &coef, 10);
    big_add_small(&coef, &coef, digit);
  }
  for (int i = 31; i >= 1; i--) {
    unsigned digit = (unsigned)(lo >> (4 * i)) & 0xf;
    bad |= digit > 9;
    big_mul_small(&coef, &coef, 10);
    big_add_small(&coef, &coef, digit);
  }
  if (bad) {
    op->data_exc = 1;
    op->writes_dec = 0;
    return;
  }
  int sign = sign_nibble == 0xb || sign_nibble == 0xd;
  op->tiny = round_value(op->f, op->rmode, sign, &coef, 0, 0, 0, &op->result, &op->flags);
}

// a NaN or infinity converts to a positive zero packed value with invalid
static void op_to_packed(op_t *op, const dval_t *a, int high_part) {
  u128_t image = 0;
  op->writes_dec = 0;
  op->writes_raw = 1;
  if (a->kind != VAL_FINITE) {
    op->flags |= FL_INVALID;
    if (!high_part) image = 0xc;
  } else if (high_part) {
    for (int i = 0; i < 3; i++) image |= (u128_t)big_digit(&a->coef, 31 + i) << (4 * i);
  } else {
    for (int i = 0; i < 31; i++) {
      image |= (u128_t)big_digit(&a->coef, i) << (4 * (i + 1));
    }
    image |= a->sign ? 0xd : 0xc;
  }
  op->raw[0] = (uint64_t)image;
  op->raw[1] = (uint64_t)(image >> 64);
}

#define B64_QUIET_BIT (UINT64_C(1) << 51)
#define B64_FRAC_MASK UINT64_C(0x000fffffffffffff)
#define B64_HIDDEN (B64_FRAC_MASK + 1)
#define B64_PAYLOAD_MASK (B64_QUIET_BIT - 1)
#define B64_INF UINT64_C(0x7ff0000000000000)
#define D64_PAYLOAD_LIMIT UINT64_C(1000000000000000)

static void op_from_b64(op_t *op, uint64_t image) {
  int sign = (int)(image >> 63);
  int biased = (int)(image >> 52) & 0x7ff;
  uint64_t fraction = image & B64_FRAC_MASK;

  if (biased == 0x7ff && fraction == 0) {
    val_set_inf(&op->result, sign);
    return;
  }
  if (biased == 0x7ff) {
    uint64_t payload = fraction & B64_PAYLOAD_MASK;
    if (!(fraction & B64_QUIET_BIT)) op->flags |= FL_INVALID;
    val_set_qnan(&op->result);
    op->result.sign = sign;
    big_from_u64(&op->result.coef, payload < D64_PAYLOAD_LIMIT ? payload : 0);
    return;
  }

  // exact value m * 2^k as a decimal coefficient and exponent
  uint64_t m = biased ? fraction | B64_HIDDEN : fraction;
  int k = biased ? biased - 1075 : -1074;
  while (m != 0 && !(m & 1) && k < 0) {
    m >>= 1;
    k++;
  }
  big_t coef;
  big_from_u64(&coef, m);
  int64_t exp = 0;
  if (k >= 0) {
    big_mul_pow(&coef, &coef, 2, k);
  } else {
    big_mul_pow(&coef, &coef, 5, -k);
    exp = k;
  }
  op->tiny = round_value(op->f, op->rmode, sign, &coef, exp, 0, 0, &op->result, &op->flags);
}

static void op_to_b64(op_t *op, const dval_t *a) {
  uint64_t sign_bit = (uint64_t)a->sign << 63;
  op->writes_dec = 0;
  if (a->kind == VAL_INF) {
    op->int_result = sign_bit | B64_INF;
    return;
  }
  if (is_nan(a)) {
    u128_t payload = 0;
    big_to_u128(&a->coef, &payload);
    if (a->kind == VAL_SNAN) op->flags |= FL_INVALID;
    op->int_result = sign_bit | B64_INF | B64_QUIET_BIT | ((uint64_t)payload & B64_PAYLOAD_MASK);
    return;
  }
  op->tiny = round_binary64(op->rmode, a->sign, &a->coef, a->exp, &op->int_result, &op->flags);
}

static int opcode_known(uint32_t opcode) {
  switch (opcode) {
    case OP_ADD: case OP_SUB: case OP_MUL: case OP_FMA: case OP_DIV: case OP_SQRT: case OP_REM:
    case OP_CMPQ: case OP_CMPS: case OP_MIN: case OP_MAX: case OP_QUANT: case OP_RESCALE:
    case OP_RINT: case OP_RINTX: case OP_COPY: case OP_NEG: case OP_ABS: case OP_EXP: case OP_LN:
    case OP_LOG10: case OP_EXP10: case OP_CVT_FROM_S64: case OP_CVT_FROM_U64:
    case OP_CVT_TO_S64: case OP_CVT_TO_U64: case OP_CVT_FROM_PACKED: case OP_CVT_TO_PACKED_LO:
    case OP_CVT_TO_PACKED_HI: case OP_CVT_FROM_B64: case OP_CVT_TO_B64: case OP_SR_READ:
    case OP_SR_WRITE:
      return 1;
    default:
      return opcode >= OP_CVT_D64DPD && opcode <= OP_CVT_D128BID;
  }
}

static void trap_out(vdf_model_out_t *out, uint32_t cause) {
  memset(out, 0, sizeof(*out));
  out->trap = 1;
  out->cause = cause;
}

void vdf_model_exec_u64(uint32_t opcode, uint32_t format, uint32_t rounding,
                        const uint64_t *src_a, const uint64_t *src_b, const uint64_t *src_c,
                        uint64_t int_operand, uint64_t status, vdf_model_out_t *out) {
  memset(out, 0, sizeof(*out));

  // illegal encodings
  uint32_t rmode = rounding == 7 ? (uint32_t)(status >> SR_RMODE_LSB) & 7 : rounding;
  int binary = opcode == OP_CVT_FROM_B64 || opcode == OP_CVT_TO_B64;
  if (!opcode_known(opcode) || format > 3 || rmode > 4 || (binary && format > 1)) {
    trap_out(out, CAUSE_ILLEGAL);
    return;
  }

  // status register
  if (opcode == OP_SR_READ) {
    out->int_result = status & SR_MASK;
    return;
  }
  if (opcode == OP_SR_WRITE) {
    if (((int_operand >> SR_RMODE_LSB) & 7) > 4) {
      trap_out(out, CAUSE_ILLEGAL);
      return;
    }
    out->new_status_valid = 1;
    out->new_status = int_operand & SR_MASK;
    return;
  }

  op_t op;
  memset(&op, 0, sizeof(op));
  op.f = fmt_get((int)format);
  op.rmode = (int)rmode;
  op.result_fmt = op.f;
  op.writes_dec = 1;

  dval_t a, b, c;
  decode_image(op.f, src_a, &a);
  decode_image(op.f, src_b, &b);
  decode_image(op.f, src_c, &c);

  switch (opcode) {
    case OP_ADD: op_add(&op, &a, &b, 0); break;
    case OP_SUB: op_add(&op, &a, &b, 1); break;
    case OP_MUL: op_mul(&op, &a, &b); break;
    case OP_FMA: op_fma(&op, &a, &b, &c); break;
    case OP_DIV: op_div(&op, &a, &b); break;
    case OP_SQRT: op_sqrt(&op, &a); break;
    case OP_REM: op_rem(&op, &a, &b); break;
    case OP_CMPQ: op.writes_dec = 0; op_compare(&op, &a, &b, 0); break;
    case OP_CMPS: op.writes_dec = 0; op_compare(&op, &a, &b, 1); break;
    case OP_MIN: op_minmax(&op, &a, &b, 0); break;
    case OP_MAX: op_minmax(&op, &a, &b, 1); break;
    case OP_QUANT: op_quantize(&op, &a, &b); break;
    case OP_RESCALE: op_rescale(&op, &a, (int64_t)int_operand); break;
    case OP_RINT: op_rint(&op, &a, 0); break;
    case OP_RINTX: op_rint(&op, &a, 1); break;
    case OP_COPY: op.result = a; break;
    case OP_NEG: op.result = a; op.result.sign ^= 1; break;
    case OP_ABS: op.result = a; op.result.sign = 0; break;
    case OP_EXP: case OP_LN: case OP_LOG10: case OP_EXP10:
      op.tiny = elem_compute((int)(opcode - OP_EXP), op.f, op.rmode, &a, &op.result, &op.flags);
      break;
    case OP_CVT_FROM_S64: op_from_int(&op, int_operand, 1); break;
    case OP_CVT_FROM_U64: op_from_int(&op, int_operand, 0); break;
    case OP_CVT_TO_S64: op_to_int(&op, &a, 1); break;
    case OP_CVT_TO_U64: op_to_int(&op, &a, 0); break;
    case OP_CVT_FROM_PACKED: op_from_packed(&op, src_a, src_b); break;
    case OP_CVT_TO_PACKED_LO: op_to_packed(&op, &a, 0); break;
    case OP_CVT_TO_PACKED_HI: op_to_packed(&op, &a, 1); break;
    case OP_CVT_FROM_B64: op_from_b64(&op, int_operand); break;
    case OP_CVT_TO_B64: op_to_b64(&op, &a); break;
    default: op_convert(&op, &a, fmt_get((int)(opcode - OP_CVT_D64DPD))); break;
  }

  if (op.data_exc) {
    trap_out(out, CAUSE_DATA);
    return;
  }

  // traps from the raised flags, and from tininess alone for underflow
  uint32_t enables = (uint32_t)(status >> SR_ENABLES_LSB) & 0x1f;
  uint32_t trapping = op.flags & enables;
  if (op.tiny && (enables & FL_UNDERFLOW)) trapping |= FL_UNDERFLOW;

  if (op.writes_dec) encode_image(op.result_fmt, &op.result, out->result);
  if (op.writes_raw) {
    out->result[0] = op.raw[0];
    out->result[1] = op.raw[1];
  }
  out->int_result = op.int_result;

  if (trapping) {
    uint32_t cause = CAUSE_INVALID;
    while (!(trapping & 1)) {
      trapping >>= 1;
      cause++;
    }
    out->result[0] = 0;
    out->result[1] = 0;
    out->trap = 1;
    out->cause = cause;
    return;
  }
  out->flags = op.flags;
  out->writes_reg = (uint32_t)(op.writes_dec | op.writes_raw);
}

int vdf_model_canonical_u64(uint32_t format, const uint64_t *image) {
  if (format > 3) return 0;
  const fmt_t *f = fmt_get((int)format);
  if (!f->wide && image[1] != 0) return 0;
  dval_t v;
  uint64_t again[2];
  decode_image(f, image, &v);
  encode_image(f, &v, again);
  return again[0] == image[0] && again[1] == image[1];
}
