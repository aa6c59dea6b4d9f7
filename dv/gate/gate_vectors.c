#include <stdio.h>
#include <string.h>

#include "vdf_model.h"
#include "vdf_num.h"
#include "vdf_regs.h"

enum {
  OP_ADD = 0x00,
  OP_SUB = 0x01,
  OP_MUL = 0x02,
  OP_FMA = 0x03,
  OP_DIV = 0x04,
  OP_SQRT = 0x05,
  OP_CMPQ = 0x08,
  OP_RINTX = 0x0f,
  OP_NEG = 0x11,
  OP_EXP = 0x18,
  OP_LN = 0x19,
  OP_LOG10 = 0x1a,
  OP_EXP10 = 0x1b,
  OP_CVT_D64DPD = 0x20,
  OP_CVT_D128DPD = 0x22,
  OP_CVT_D128BID = 0x23,
  OP_CVT_FROM_S64 = 0x24,
  OP_CVT_TO_S64 = 0x26,
  OP_CVT_FROM_PACKED = 0x28,
  OP_CVT_FROM_B64 = 0x2c,
  OP_CVT_TO_B64 = 0x2d,
  OP_SR_READ = 0x30,
  OP_SR_WRITE = 0x31
};

// how tb_gate_reset sends a case
enum {
  SEND_PAIR = 1,   // the operation and the store of its result in one cycle
  SEND_STALL = 2,  // the store committed under store backpressure
  SEND_FLUSH = 4   // held stores, then a younger divide and load flushed while the operation runs
};

// tags of a case, from its first load
enum { LOADS = 3, FLUSH_STORES = 2, FLUSH_TAGS = 8 };

typedef struct {
  int sign;
  uint64_t coef;
  int exp;
} number_t;

typedef struct {
  uint32_t mode;
  uint32_t opcode;
  uint32_t format;
  uint32_t rounding;
  number_t a;
  number_t b;
  number_t c;
  uint64_t int_operand;
  int raw;
} case_t;

// With raw set, the coefficients of a and b are the low register words as loaded (packed decimal or a NaN).
static const case_t CASES[] = {
    {0, OP_ADD, 0, 0, {0, 125, -2}, {0, 3, 0}, {0, 0, 0}, 0, 0},
    {SEND_PAIR, OP_SUB, 1, 0, {0, 1, 0}, {0, 3, -20}, {0, 0, 0}, 0, 0},
    {0, OP_MUL, 2, 0, {0, 123456789012345678ull, 0}, {1, 987654321, -4}, {0, 0, 0}, 0, 0},
    {SEND_PAIR | SEND_STALL, OP_FMA, 3, 2, {0, 7, -1}, {0, 11, -1}, {1, 9999999999999999ull, -30}, 0, 0},
    {0, OP_DIV, 0, 0, {0, 1, 0}, {0, 3, 0}, {0, 0, 0}, 0, 0},
    {SEND_PAIR, OP_DIV, 3, 3, {1, 2, 0}, {0, 7, 0}, {0, 0, 0}, 0, 0},
    {0, OP_SQRT, 1, 0, {0, 2, 0}, {0, 0, 0}, {0, 0, 0}, 0, 0},
    {0, OP_CMPQ, 0, 0, {0, 1, 0}, {0, 2, 0}, {0, 0, 0}, 0, 0},
    {SEND_PAIR, OP_RINTX, 1, 1, {0, 25, -1}, {0, 0, 0}, {0, 0, 0}, 0, 0},
    {0, OP_NEG, 2, 0, {0, 5, 6000}, {0, 0, 0}, {0, 0, 0}, 0, 0},
    {0, OP_LOG10, 0, 0, {0, 1000, 0}, {0, 0, 0}, {0, 0, 0}, 0, 0},
    {0, OP_EXP10, 3, 0, {0, 2, 0}, {0, 0, 0}, {0, 0, 0}, 0, 0},
    {SEND_PAIR, OP_CVT_D128DPD, 0, 0, {1, 1234567890123456ull, -7}, {0, 0, 0}, {0, 0, 0}, 0, 0},
    {0, OP_CVT_D64DPD, 3, 4, {0, 12345678901234567ull, 3}, {0, 0, 0}, {0, 0, 0}, 0, 0},
    {0, OP_CVT_D128BID, 2, 0, {0, 42, -5}, {0, 0, 0}, {0, 0, 0}, 0, 0},
    {0, OP_CVT_FROM_S64, 1, 0, {0, 0, 0}, {0, 0, 0}, {0, 0, 0}, (uint64_t)-1234567, 0},
    {0, OP_CVT_TO_S64, 2, 3, {1, 987654, -2}, {0, 0, 0}, {0, 0, 0}, 0, 0},

    // binary64 conversions: 2^70, 1E+20, signaling NaN, -1.5, signaling NaN
    {SEND_PAIR, OP_CVT_FROM_B64, 0, 0, {0, 0, 0}, {0, 0, 0}, {0, 0, 0}, 0x4450000000000000ull, 0},
    {0, OP_CVT_FROM_B64, 1, 3, {0, 0, 0}, {0, 0, 0}, {0, 0, 0}, 0x4415af1d78b58c40ull, 0},
    {SEND_STALL, OP_CVT_FROM_B64, 1, 0, {0, 0, 0}, {0, 0, 0}, {0, 0, 0}, 0xfff000000000000cull, 0},
    {0, OP_CVT_TO_B64, 0, 0, {1, 15, -1}, {0, 0, 0}, {0, 0, 0}, 0, 0},
    {0, OP_CVT_TO_B64, 0, 0, {0, 0x7e00000000000012ull, 0}, {0, 0, 0}, {0, 0, 0}, 0, 1},

    {SEND_PAIR, OP_EXP, 0, 0, {0, 1, 0}, {0, 0, 0}, {0, 0, 0}, 0, 0},
    {0, OP_SR_READ, 0, 0, {0, 0, 0}, {0, 0, 0}, {0, 0, 0}, 0, 0},

    // divide-by-zero trap enabled, dynamic rounding toward positive
    {0, OP_SR_WRITE, 0, 0, {0, 0, 0}, {0, 0, 0}, {0, 0, 0},
     ((uint64_t)VDF_FLAG_DIVZERO << VDF_SR_ENABLES_SHIFT) | ((uint64_t)VDF_RM_UP << VDF_SR_RMODE_SHIFT), 0},
    {SEND_STALL, OP_ADD, 1, VDF_RM_DYNAMIC, {0, 1, 0}, {0, 3, -20}, {0, 0, 0}, 0, 0},
    // rounds up to 2^-1022 and still underflows, because tininess is detected before rounding
    {0, OP_CVT_TO_B64, 1, VDF_RM_DYNAMIC, {0, 2225073858507201ull, -323}, {0, 0, 0}, {0, 0, 0}, 0, 0},
    {SEND_PAIR, OP_DIV, 1, 0, {0, 1, 0}, {0, 0, 0}, {0, 0, 0}, 0, 0},
    {0, OP_CVT_FROM_PACKED, 0, 0, {0, 0x1a3c, 0}, {0, 0, 0}, {0, 0, 0}, 0, 1},
    {SEND_FLUSH, OP_LN, 3, 4, {0, 2, 0}, {0, 3, 0}, {0, 0, 0}, 0, 0},
    {0, OP_SR_READ, 0, 0, {0, 0, 0}, {0, 0, 0}, {0, 0, 0}, 0, 0},
};

static void encode(uint32_t format, const number_t *number, int raw, uint64_t *image) {
  dval_t value;
  image[0] = 0;
  image[1] = 0;
  if (raw) {
    image[0] = number->coef;
    return;
  }
  memset(&value, 0, sizeof(value));
  value.sign = number->sign;
  value.kind = VAL_FINITE;
  big_from_u64(&value.coef, number->coef);
  value.exp = number->exp;
  encode_image(fmt_get((int)format), &value, image);
}

static int result_wide(const case_t *test) {
  if (test->opcode >= OP_CVT_D64DPD && test->opcode <= OP_CVT_D128BID) return (test->opcode - OP_CVT_D64DPD) >= 2;
  return (test->format & 2) != 0;
}

static int same_outcome(const vdf_model_out_t *x, const vdf_model_out_t *y) {
  return x->flags == y->flags && x->trap == y->trap && x->cause == y->cause && x->writes_reg == y->writes_reg;
}

static int same_result(const vdf_model_out_t *x, const vdf_model_out_t *y) {
  return x->result[0] == y->result[0] && x->result[1] == y->result[1];
}

static void print_image(const uint64_t *image) {
  printf(" %016llx%016llx", (unsigned long long)image[1], (unsigned long long)image[0]);
}

// one line per operation, with the tag the testbench gives it, and the status register kept as the
// commits change it
int main(void) {
  uint64_t status = 0;
  uint32_t first_tag = 100;
  size_t count = sizeof(CASES) / sizeof(CASES[0]);

  for (size_t i = 0; i < count; i++) {
    const case_t *test = &CASES[i];
    uint64_t a[2], b[2], c[2];
    encode(test->format, &test->a, test->raw, a);
    encode(test->format, &test->b, test->raw, b);
    encode(test->format, &test->c, 0, c);
    uint32_t tag = (first_tag + LOADS + ((test->mode & SEND_FLUSH) ? FLUSH_STORES : 0)) & 0x7f;
    int source_wide = (test->format & 2) != 0;

    vdf_model_out_t out;
    vdf_model_exec_u64(test->opcode, test->format, test->rounding, a, b, c, test->int_operand, status, &out);

    // A faithful elementary result may be rounded either way, so the other direction is accepted too.
    vdf_model_out_t other = out;
    if (test->opcode >= OP_EXP && test->opcode <= OP_EXP10) {
      vdf_model_out_t up, down;
      vdf_model_exec_u64(test->opcode, test->format, VDF_RM_UP, a, b, c, 0, status, &up);
      vdf_model_exec_u64(test->opcode, test->format, VDF_RM_DOWN, a, b, c, 0, status, &down);
      if (!same_outcome(&out, &up) || !same_outcome(&out, &down)) {
        fprintf(stderr, "case %zu has faithful results with different flags or traps\n", i);
        return 1;
      }
      if (same_result(&out, &up)) other = down;
      else if (same_result(&out, &down)) other = up;
      else {
        fprintf(stderr, "case %zu is rounded neither up nor down\n", i);
        return 1;
      }
    }

    // a trapping operation leaves its destination, the first source, as loaded
    int store = out.writes_reg || out.trap;
    int wide = result_wide(test);
    if (out.trap) {
      memcpy(out.result, a, sizeof(a));
      memcpy(other.result, a, sizeof(a));
      wide = source_wide;
    }
    if ((test->mode & SEND_FLUSH) && (out.trap || !out.writes_reg)) {
      fprintf(stderr, "case %zu is flushed around, so it must write a result and not trap\n", i);
      return 1;
    }
    if ((test->mode & (SEND_PAIR | SEND_STALL)) && !store) {
      fprintf(stderr, "case %zu has no store to pair or hold\n", i);
      return 1;
    }

    if (out.trap) {
      status &= ~(VDF_SR_CAUSE_MASK | VDF_SR_TAG_MASK);
      status |= (uint64_t)out.cause << VDF_SR_CAUSE_SHIFT | (uint64_t)tag << VDF_SR_TAG_SHIFT;
    } else if (out.new_status_valid) {
      status = out.new_status;
    } else {
      status |= out.flags;
    }

    printf("%x %02x %02x %x %x %d", test->mode, tag, test->opcode, test->format, test->rounding, source_wide);
    print_image(a);
    print_image(b);
    print_image(c);
    printf(" %016llx", (unsigned long long)test->int_operand);
    print_image(out.result);
    print_image(other.result);
    printf(" %016llx %d %d %d %x\n", (unsigned long long)out.int_result, store, wide, out.trap, out.cause);

    if (test->mode & SEND_FLUSH) first_tag += FLUSH_TAGS;
    else first_tag += LOADS + 1 + (uint32_t)store;
  }
  return 0;
}
