#include "vdf_num.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

static void big_fail(const char *what) {
  fprintf(stderr, "vdf_model: bignum capacity exceeded in %s\n", what);
  abort();
}

static void big_trim(big_t *r) {
  while (r->len > 0 && r->limb[r->len - 1] == 0) r->len--;
}

void big_zero(big_t *r) { r->len = 0; }

int big_is_zero(const big_t *a) { return a->len == 0; }

void big_from_u64(big_t *r, uint64_t v) {
  r->len = 0;
  while (v != 0) {
    r->limb[r->len++] = (uint32_t)(v % BIG_BASE);
    v /= BIG_BASE;
  }
}

void big_from_u128(big_t *r, u128_t v) {
  r->len = 0;
  while (v != 0) {
    r->limb[r->len++] = (uint32_t)(v % BIG_BASE);
    v /= BIG_BASE;
  }
}

int big_to_u128(const big_t *a, u128_t *v) {
  u128_t acc = 0;
  u128_t limit = ~(u128_t)0;
  for (int i = a->len - 1; i >= 0; i--) {
    if (acc > (limit - a->limb[i]) / BIG_BASE) return 0;
    acc = acc * BIG_BASE + a->limb[i];
  }
  *v = acc;
  return 1;
}

int big_cmp(const big_t *a, const big_t *b) {
  if (a->len != b->len) return a->len < b->len ? -1 : 1;
  for (int i = a->len - 1; i >= 0; i--) {
    if (a->limb[i] != b->limb[i]) return a->limb[i] < b->limb[i] ? -1 : 1;
  }
  return 0;
}

void big_add(big_t *r, const big_t *a, const big_t *b) {
  int n = a->len > b->len ? a->len : b->len;
  uint32_t carry = 0;
  if (n + 1 > BIG_LIMBS) big_fail("add");
  for (int i = 0; i < n; i++) {
    uint32_t s = carry;
    if (i < a->len) s += a->limb[i];
    if (i < b->len) s += b->limb[i];
    carry = s >= BIG_BASE;
    r->limb[i] = carry ? s - BIG_BASE : s;
  }
  r->limb[n] = carry;
  r->len = n + 1;
  big_trim(r);
}

// a must not be below b
void big_sub(big_t *r, const big_t *a, const big_t *b) {
  int64_t borrow = 0;
  int n = a->len;
  for (int i = 0; i < n; i++) {
    int64_t d = (int64_t)a->limb[i] - borrow - (i < b->len ? (int64_t)b->limb[i] : 0);
    borrow = d < 0;
    r->limb[i] = (uint32_t)(borrow ? d + BIG_BASE : d);
  }
  if (borrow) {
    fprintf(stderr, "vdf_model: negative bignum difference\n");
    abort();
  }
  r->len = n;
  big_trim(r);
}

void big_mul(big_t *r, const big_t *a, const big_t *b) {
  big_t t;
  if (a->len == 0 || b->len == 0) {
    r->len = 0;
    return;
  }
  if (a->len + b->len > BIG_LIMBS) big_fail("mul");
  t.len = a->len + b->len;
  memset(t.limb, 0, sizeof(uint32_t) * (size_t)t.len);
  for (int i = 0; i < a->len; i++) {
    uint64_t carry = 0;
    for (int j = 0; j < b->len; j++) {
      uint64_t cur = t.limb[i + j] + (uint64_t)a->limb[i] * b->limb[j] + carry;
      t.limb[i + j] = (uint32_t)(cur % BIG_BASE);
      carry = cur / BIG_BASE;
    }
    int k = i + b->len;
    while (carry != 0) {
      uint64_t cur = t.limb[k] + carry;
      t.limb[k] = (uint32_t)(cur % BIG_BASE);
      carry = cur / BIG_BASE;
      k++;
    }
  }
  big_trim(&t);
  *r = t;
}

void big_mul_small(big_t *r, const big_t *a, uint32_t m) {
  uint64_t carry = 0;
  int n = a->len;
  for (int i = 0; i < n; i++) {
    uint64_t cur = (uint64_t)a->limb[i] * m + carry;
    r->limb[i] = (uint32_t)(cur % BIG_BASE);
    carry = cur / BIG_BASE;
  }
  r->len = n;
  while (carry != 0) {
    if (r->len >= BIG_LIMBS) big_fail("mul_small");
    r->limb[r->len++] = (uint32_t)(carry % BIG_BASE);
    carry /= BIG_BASE;
  }
  big_trim(r);
}

void big_add_small(big_t *r, const big_t *a, uint32_t v) {
  big_t b;
  big_from_u64(&b, v);
  big_add(r, a, &b);
}

uint32_t big_div_small(big_t *q, const big_t *a, uint32_t d) {
  uint64_t rem = 0;
  int n = a->len;
  for (int i = n - 1; i >= 0; i--) {
    uint64_t cur = rem * BIG_BASE + a->limb[i];
    q->limb[i] = (uint32_t)(cur / d);
    rem = cur % d;
  }
  q->len = n;
  big_trim(q);
  return (uint32_t)rem;
}

int big_digits(const big_t *a) {
  if (a->len == 0) return 0;
  int n = (a->len - 1) * BIG_LIMB_DIGITS;
  uint32_t top = a->limb[a->len - 1];
  while (top != 0) {
    n++;
    top /= 10;
  }
  return n;
}

int big_digit(const big_t *a, int i) {
  if (i < 0) return 0;
  int limb = i / BIG_LIMB_DIGITS;
  if (limb >= a->len) return 0;
  uint32_t v = a->limb[limb];
  for (int k = 0; k < i % BIG_LIMB_DIGITS; k++) v /= 10;
  return (int)(v % 10);
}

int big_trailing_zeros(const big_t *a) {
  int n = 0;
  if (a->len == 0) return 0;
  while (big_digit(a, n) == 0) n++;
  return n;
}

int big_is_pow10(const big_t *a) {
  return a->len != 0 && big_trailing_zeros(a) == big_digits(a) - 1 &&
         big_digit(a, big_digits(a) - 1) == 1;
}

static const uint32_t pow10_small[BIG_LIMB_DIGITS + 1] = {
    1u, 10u, 100u, 1000u, 10000u, 100000u, 1000000u, 10000000u, 100000000u, 1000000000u};

void big_shift_up(big_t *r, const big_t *a, int n) {
  if (a->len == 0) {
    r->len = 0;
    return;
  }
  int whole = n / BIG_LIMB_DIGITS;
  big_t t;
  if (a->len + whole + 1 > BIG_LIMBS) big_fail("shift_up");
  memset(t.limb, 0, sizeof(uint32_t) * (size_t)whole);
  memcpy(t.limb + whole, a->limb, sizeof(uint32_t) * (size_t)a->len);
  t.len = a->len + whole;
  big_mul_small(&t, &t, pow10_small[n % BIG_LIMB_DIGITS]);
  *r = t;
}

void big_pow10(big_t *r, int n) {
  big_t one;
  big_from_u64(&one, 1);
  big_shift_up(r, &one, n);
}

void big_mul_pow(big_t *r, const big_t *a, uint32_t base, int n) {
  uint32_t step = 1;
  int per_step = 0;
  while (step <= UINT32_MAX / base) {
    step *= base;
    per_step++;
  }
  *r = *a;
  for (; n >= per_step; n -= per_step) big_mul_small(r, r, step);
  uint32_t last = 1;
  for (; n > 0; n--) last *= base;
  if (last != 1) big_mul_small(r, r, last);
}

int big_shift_down(big_t *q, const big_t *a, int n, int sticky) {
  if (n <= 0) {
    big_shift_up(q, a, -n);
    return sticky ? REM_BELOW : REM_ZERO;
  }
  int digits = big_digits(a);
  if (n > digits) {
    q->len = 0;
    return (a->len != 0 || sticky) ? REM_BELOW : REM_ZERO;
  }

  // split a at digit n
  int whole = n / BIG_LIMB_DIGITS;
  int part = n % BIG_LIMB_DIGITS;
  int first = big_digit(a, n - 1);
  int below = sticky;
  int full = part == 0 ? whole - 1 : whole;
  for (int i = 0; i < full && !below; i++) below = a->limb[i] != 0;
  if (!below && part > 1) below = (a->limb[whole] % pow10_small[part - 1]) != 0;
  if (!below && part == 0 && whole > 0) below = (a->limb[whole - 1] % pow10_small[8]) != 0;

  big_t t;
  t.len = a->len - whole;
  memcpy(t.limb, a->limb + whole, sizeof(uint32_t) * (size_t)(t.len > 0 ? t.len : 0));
  big_trim(&t);
  if (part != 0) big_div_small(&t, &t, pow10_small[part]);
  *q = t;

  if (first > 5 || (first == 5 && below)) return REM_ABOVE;
  if (first == 5) return REM_HALF;
  if (first > 0 || below) return REM_BELOW;
  return REM_ZERO;
}

// schoolbook division one decimal digit at a time
void big_divmod(big_t *q, big_t *r, const big_t *a, const big_t *b) {
  if (b->len == 0) {
    fprintf(stderr, "vdf_model: bignum division by zero\n");
    abort();
  }
  if (b->len == 1) {
    big_t qt;
    uint32_t rem = big_div_small(&qt, a, b->limb[0]);
    if (r) big_from_u64(r, rem);
    if (q) *q = qt;
    return;
  }
  big_t quo, rem, div = *b;
  big_zero(&quo);
  big_zero(&rem);
  for (int i = big_digits(a) - 1; i >= 0; i--) {
    big_mul_small(&rem, &rem, 10);
    big_add_small(&rem, &rem, (uint32_t)big_digit(a, i));
    uint32_t d = 0;
    while (big_cmp(&rem, &div) >= 0) {
      big_sub(&rem, &rem, &div);
      d++;
    }
    big_mul_small(&quo, &quo, 10);
    if (d) big_add_small(&quo, &quo, d);
  }
  if (q) *q = quo;
  if (r) *r = rem;
}

// formats in the order of the format field
static const fmt_t formats[4] = {
    {16, 384, -383, -398, 369, 398, 0, 0},
    {16, 384, -383, -398, 369, 398, 0, 1},
    {34, 6144, -6143, -6176, 6111, 6176, 1, 0},
    {34, 6144, -6143, -6176, 6111, 6176, 1, 1},
};

const fmt_t *fmt_get(int index) { return &formats[index & 3]; }

void fmt_unbounded(fmt_t *f, int precision) {
  f->p = precision;
  f->emax = INT64_C(1000000000000);
  f->emin = -f->emax + 1;
  f->qmin = f->emin - precision + 1;
  f->qmax = f->emax - precision + 1;
  f->bias = 0;
  f->wide = 1;
  f->bid = 0;
}

int round_up_needed(int rmode, int sign, int odd, int rem_class) {
  switch (rmode) {
    case RM_TIES_EVEN:
      return rem_class == REM_ABOVE || (rem_class == REM_HALF && odd);
    case RM_TIES_AWAY:
      return rem_class >= REM_HALF;
    case RM_UP:
      return rem_class != REM_ZERO && !sign;
    case RM_DOWN:
      return rem_class != REM_ZERO && sign;
    default:
      return 0;
  }
}

void val_set_qnan(dval_t *v) {
  v->sign = 0;
  v->kind = VAL_QNAN;
  big_zero(&v->coef);
  v->exp = 0;
}

void val_set_inf(dval_t *v, int sign) {
  v->sign = sign;
  v->kind = VAL_INF;
  big_zero(&v->coef);
  v->exp = 0;
}

void val_set_zero(dval_t *v, int sign, int64_t exp) {
  v->sign = sign;
  v->kind = VAL_FINITE;
  big_zero(&v->coef);
  v->exp = exp;
}

static int64_t clamp64(int64_t v, int64_t lo, int64_t hi) {
  if (v < lo) return lo;
  if (v > hi) return hi;
  return v;
}

int round_value(const fmt_t *f, int rmode, int sign, const big_t *coef, int64_t exp, int sticky,
                int64_t pref, dval_t *out, uint32_t *flags) {
  big_t c = *coef;
  int p = f->p;

  out->sign = sign;
  out->kind = VAL_FINITE;

  if (c.len == 0 && !sticky) {
    big_zero(&out->coef);
    out->exp = clamp64(pref, f->qmin, f->qmax);
    return 0;
  }

  // keep the rounding digit inside the coefficient
  int digits = big_digits(&c);
  if (sticky && digits < p + 2) {
    big_shift_up(&c, &c, p + 2 - digits);
    exp -= p + 2 - digits;
    digits = p + 2;
  }
  int64_t adj = exp + digits - 1;
  int tiny = adj < f->emin;

  // exact results
  if (!sticky) {
    int zeros = big_trailing_zeros(&c);
    int64_t em = exp + zeros;
    int dm = digits - zeros;
    if (dm <= p && em >= f->qmin && em - (p - dm) <= f->qmax) {
      int64_t lowest = em - (p - dm);
      int64_t target = clamp64(pref, lowest, em);
      target = clamp64(target, f->qmin, f->qmax);
      if (target < lowest) target = lowest;
      big_t m;
      big_shift_down(&m, &c, zeros, 0);
      big_shift_up(&out->coef, &m, (int)(em - target));
      out->exp = target;
      return tiny;
    }
  }

  // rounding to p digits or to the subnormal quantum
  int64_t er = adj - p + 1;
  if (er < f->qmin) er = f->qmin;
  int64_t shift = er - exp;
  big_t q;
  int rem;
  if (shift > (int64_t)digits + 2) {
    big_zero(&q);
    rem = REM_BELOW;
  } else {
    rem = big_shift_down(&q, &c, (int)shift, sticky);
  }
  if (round_up_needed(rmode, sign, big_digit(&q, 0) & 1, rem)) {
    big_add_small(&q, &q, 1);
    if (big_digits(&q) > p) {
      big_shift_down(&q, &q, 1, 0);
      er++;
    }
  }
  int inexact = rem != REM_ZERO;

  if (er > f->qmax) {
    *flags |= FL_OVERFLOW | FL_INEXACT;
    int to_inf = rmode == RM_TIES_EVEN || rmode == RM_TIES_AWAY || (rmode == RM_UP && !sign) ||
                 (rmode == RM_DOWN && sign);
    if (to_inf) {
      val_set_inf(out, sign);
    } else {
      big_pow10(&out->coef, p);
      big_t one;
      big_from_u64(&one, 1);
      big_sub(&out->coef, &out->coef, &one);
      out->exp = f->qmax;
    }
    return tiny;
  }

  out->coef = q;
  out->exp = er;
  if (inexact) {
    *flags |= FL_INEXACT;
    if (tiny) *flags |= FL_UNDERFLOW;
  }
  return tiny;
}

int round_to_exp(const fmt_t *f, int rmode, int sign, const big_t *coef, int64_t exp, int64_t q,
                 big_t *out, int *inexact) {
  *inexact = 0;
  if (coef->len == 0) {
    big_zero(out);
    return 1;
  }
  int digits = big_digits(coef);
  if (q <= exp) {
    if (exp - q + digits > f->p) return 0;
    big_shift_up(out, coef, (int)(exp - q));
    return 1;
  }
  int rem;
  if (q - exp > (int64_t)digits + 2) {
    big_zero(out);
    rem = REM_BELOW;
  } else {
    rem = big_shift_down(out, coef, (int)(q - exp), 0);
  }
  if (round_up_needed(rmode, sign, big_digit(out, 0) & 1, rem)) big_add_small(out, out, 1);
  *inexact = rem != REM_ZERO;
  return big_digits(out) <= f->p;
}

static void bin_trim(bin_t *r) {
  while (r->len > 0 && r->limb[r->len - 1] == 0) r->len--;
}

static void bin_mul_add_small(bin_t *r, const bin_t *a, uint32_t m, uint32_t add) {
  uint64_t carry = add;
  int n = a->len;
  for (int i = 0; i < n; i++) {
    uint64_t cur = (uint64_t)a->limb[i] * m + carry;
    r->limb[i] = (uint32_t)cur;
    carry = cur >> 32;
  }
  r->len = n;
  if (carry != 0) {
    if (r->len >= BIN_LIMBS) big_fail("bin_mul");
    r->limb[r->len++] = (uint32_t)carry;
  }
  bin_trim(r);
}

void bin_from_big(bin_t *r, const big_t *a) {
  r->len = 0;
  for (int i = a->len - 1; i >= 0; i--) bin_mul_add_small(r, r, BIG_BASE, a->limb[i]);
}

void bin_mul_pow10(bin_t *r, const bin_t *a, int n) {
  *r = *a;
  for (; n >= BIG_LIMB_DIGITS; n -= BIG_LIMB_DIGITS) bin_mul_add_small(r, r, BIG_BASE, 0);
  if (n > 0) bin_mul_add_small(r, r, pow10_small[n], 0);
}

void bin_shift_up(bin_t *r, const bin_t *a, int n) {
  if (a->len == 0) {
    r->len = 0;
    return;
  }
  int whole = n / 32, part = n % 32;
  bin_t t;
  if (a->len + whole + 1 > BIN_LIMBS) big_fail("bin_shift_up");
  memset(t.limb, 0, sizeof(uint32_t) * (size_t)whole);
  t.len = a->len + whole + 1;
  t.limb[t.len - 1] = 0;
  for (int i = 0; i < a->len; i++) {
    uint32_t carry_in = i > 0 && part ? a->limb[i - 1] >> (32 - part) : 0;
    t.limb[i + whole] = a->limb[i] << part | carry_in;
  }
  if (part) t.limb[a->len + whole] = a->limb[a->len - 1] >> (32 - part);
  bin_trim(&t);
  *r = t;
}

int bin_cmp(const bin_t *a, const bin_t *b) {
  if (a->len != b->len) return a->len < b->len ? -1 : 1;
  for (int i = a->len - 1; i >= 0; i--) {
    if (a->limb[i] != b->limb[i]) return a->limb[i] < b->limb[i] ? -1 : 1;
  }
  return 0;
}

// a must not be below b
void bin_sub(bin_t *r, const bin_t *a, const bin_t *b) {
  uint64_t borrow = 0;
  for (int i = 0; i < a->len; i++) {
    uint64_t d = (uint64_t)a->limb[i] - (i < b->len ? b->limb[i] : 0) - borrow;
    r->limb[i] = (uint32_t)d;
    borrow = (d >> 32) & 1;
  }
  if (borrow) {
    fprintf(stderr, "vdf_model: negative binary difference\n");
    abort();
  }
  r->len = a->len;
  bin_trim(r);
}

int bin_bits(const bin_t *a) {
  if (a->len == 0) return 0;
  int n = (a->len - 1) * 32;
  for (uint32_t top = a->limb[a->len - 1]; top != 0; top >>= 1) n++;
  return n;
}

uint64_t bin_div_short(bin_t *rem, const bin_t *a, const bin_t *b, int bits) {
  bin_t r = *a, step;
  uint64_t q = 0;
  for (int i = bits - 1; i >= 0; i--) {
    bin_shift_up(&step, b, i);
    if (bin_cmp(&r, &step) >= 0) {
      bin_sub(&r, &r, &step);
      q |= UINT64_C(1) << i;
    }
  }
  if (bin_cmp(&r, b) >= 0) big_fail("bin_div_short");
  *rem = r;
  return q;
}

#define B64_FRAC_BITS 52
#define B64_HIDDEN (UINT64_C(1) << B64_FRAC_BITS)
#define B64_EXP_ALL_ONES 0x7ff
#define B64_BIAS_LOW 1075
#define B64_QUANTUM_MIN (-1074)
#define B64_EMIN (-1022)

int round_binary64(int rmode, int sign, const big_t *coef, int64_t exp, uint64_t *image,
                   uint32_t *flags) {
  uint64_t sign_bit = (uint64_t)(sign & 1) << 63;
  if (coef->len == 0) {
    *image = sign_bit;
    return 0;
  }

  // value as num / den
  bin_t num, den;
  bin_from_big(&num, coef);
  den.len = 1;
  den.limb[0] = 1;
  if (exp >= 0) {
    bin_mul_pow10(&num, &num, (int)exp);
  } else {
    bin_mul_pow10(&den, &den, (int)-exp);
  }

  int tiny = 0;
  if (exp < 0) {
    bin_t scaled;
    bin_shift_up(&scaled, &num, -B64_EMIN);
    tiny = bin_cmp(&scaled, &den) < 0;
  }

  // quotient of 53 or 54 bits, or fewer at the subnormal quantum
  int64_t e = (int64_t)bin_bits(&num) - bin_bits(&den) - B64_FRAC_BITS - 1;
  if (e < B64_QUANTUM_MIN) e = B64_QUANTUM_MIN;
  if (e < 0) bin_shift_up(&num, &num, (int)-e);
  if (e > 0) bin_shift_up(&den, &den, (int)e);
  bin_t rest;
  uint64_t n = bin_div_short(&rest, &num, &den, B64_FRAC_BITS + 3);

  int rem;
  if (n >= 2 * B64_HIDDEN) {
    int low = (int)(n & 1);
    int below = rest.len != 0;
    n >>= 1;
    e++;
    rem = low ? (below ? REM_ABOVE : REM_HALF) : (below ? REM_BELOW : REM_ZERO);
  } else if (rest.len == 0) {
    rem = REM_ZERO;
  } else {
    bin_t twice;
    bin_shift_up(&twice, &rest, 1);
    int order = bin_cmp(&twice, &den);
    rem = order < 0 ? REM_BELOW : (order == 0 ? REM_HALF : REM_ABOVE);
  }

  if (round_up_needed(rmode, sign, (int)(n & 1), rem)) {
    n++;
    if (n == 2 * B64_HIDDEN) {
      n >>= 1;
      e++;
    }
  }

  if (n >= B64_HIDDEN && e + B64_BIAS_LOW >= B64_EXP_ALL_ONES) {
    *flags |= FL_OVERFLOW | FL_INEXACT;
    int to_inf = rmode == RM_TIES_EVEN || rmode == RM_TIES_AWAY || (rmode == RM_UP && !sign) ||
                 (rmode == RM_DOWN && sign);
    *image = sign_bit | (to_inf ? (uint64_t)B64_EXP_ALL_ONES << B64_FRAC_BITS
                                : ((uint64_t)B64_EXP_ALL_ONES << B64_FRAC_BITS) - 1);
    return tiny;
  }

  if (n >= B64_HIDDEN) {
    *image = sign_bit | (uint64_t)(e + B64_BIAS_LOW) << B64_FRAC_BITS | (n - B64_HIDDEN);
  } else {
    *image = sign_bit | n;
  }
  if (rem != REM_ZERO) {
    *flags |= FL_INEXACT;
    if (tiny) *flags |= FL_UNDERFLOW;
  }
  return tiny;
}
