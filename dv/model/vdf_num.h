#ifndef VDF_NUM_H
#define VDF_NUM_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

__extension__ typedef unsigned __int128 u128_t;

// base 10^9 limbs, least significant first, no leading zero limbs
#define BIG_BASE 1000000000u
#define BIG_LIMB_DIGITS 9
#define BIG_LIMBS 200

typedef struct {
  int len;
  uint32_t limb[BIG_LIMBS];
} big_t;

void big_zero(big_t *r);
int big_is_zero(const big_t *a);
void big_from_u64(big_t *r, uint64_t v);
void big_from_u128(big_t *r, u128_t v);
int big_to_u128(const big_t *a, u128_t *v);
int big_cmp(const big_t *a, const big_t *b);
void big_add(big_t *r, const big_t *a, const big_t *b);
void big_sub(big_t *r, const big_t *a, const big_t *b);
void big_mul(big_t *r, const big_t *a, const big_t *b);
void big_mul_small(big_t *r, const big_t *a, uint32_t m);
void big_add_small(big_t *r, const big_t *a, uint32_t v);
uint32_t big_div_small(big_t *q, const big_t *a, uint32_t d);
void big_divmod(big_t *q, big_t *r, const big_t *a, const big_t *b);
void big_pow10(big_t *r, int n);
void big_shift_up(big_t *r, const big_t *a, int n);
int big_digits(const big_t *a);
int big_digit(const big_t *a, int i);
int big_is_pow10(const big_t *a);
int big_trailing_zeros(const big_t *a);

// multiply by base^n, for a base below 2^16
void big_mul_pow(big_t *r, const big_t *a, uint32_t base, int n);

// binary integers, 32-bit limbs, least significant first, no leading zero limbs
#define BIN_LIMBS 80

typedef struct {
  int len;
  uint32_t limb[BIN_LIMBS];
} bin_t;

void bin_from_big(bin_t *r, const big_t *a);
void bin_mul_pow10(bin_t *r, const bin_t *a, int n);
void bin_shift_up(bin_t *r, const bin_t *a, int n);
int bin_cmp(const bin_t *a, const bin_t *b);
void bin_sub(bin_t *r, const bin_t *a, const bin_t *b);
int bin_bits(const bin_t *a);

// floor(a / b) for a quotient below 2^bits, at most 63 bits
uint64_t bin_div_short(bin_t *rem, const bin_t *a, const bin_t *b, int bits);

// remainder class of a division by a power of ten
enum { REM_ZERO = 0, REM_BELOW = 1, REM_HALF = 2, REM_ABOVE = 3 };

// truncating shift that returns the class of the dropped digits
int big_shift_down(big_t *q, const big_t *a, int n, int sticky);

// decimal values
enum { VAL_FINITE = 0, VAL_INF = 1, VAL_QNAN = 2, VAL_SNAN = 3 };

typedef struct {
  int sign;
  int kind;
  big_t coef;
  int64_t exp;
} dval_t;

typedef struct {
  int p;
  int64_t emax;
  int64_t emin;
  int64_t qmin;
  int64_t qmax;
  int bias;
  int wide;
  int bid;
} fmt_t;

enum { RM_TIES_EVEN = 0, RM_TIES_AWAY = 1, RM_UP = 2, RM_DOWN = 3, RM_ZERO = 4 };

enum {
  FL_INVALID = 1u << 0,
  FL_DIVZERO = 1u << 1,
  FL_OVERFLOW = 1u << 2,
  FL_UNDERFLOW = 1u << 3,
  FL_INEXACT = 1u << 4
};

const fmt_t *fmt_get(int index);
void fmt_unbounded(fmt_t *f, int precision);

int round_up_needed(int rmode, int sign, int odd, int rem_class);

// sticky stands for nonzero digits below coef, and the return value is the
// tininess before rounding
int round_value(const fmt_t *f, int rmode, int sign, const big_t *coef, int64_t exp, int sticky,
                int64_t pref, dval_t *out, uint32_t *flags);

// coef * 10^exp to a binary64 image, returning the tininess before rounding
int round_binary64(int rmode, int sign, const big_t *coef, int64_t exp, uint64_t *image,
                   uint32_t *flags);

// zero when the result needs more than p digits
int round_to_exp(const fmt_t *f, int rmode, int sign, const big_t *coef, int64_t exp, int64_t q,
                 big_t *out, int *inexact);

void val_set_qnan(dval_t *v);
void val_set_inf(dval_t *v, int sign);
void val_set_zero(dval_t *v, int sign, int64_t exp);

// codec
void decode_image(const fmt_t *f, const uint64_t *image, dval_t *v);
void encode_image(const fmt_t *f, const dval_t *v, uint64_t *image);

// elementary functions on a decoded finite or special argument
int elem_compute(int func, const fmt_t *f, int rmode, const dval_t *x, dval_t *out,
                 uint32_t *flags);

#ifdef __cplusplus
}
#endif

#endif
