#include <stdio.h>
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
  OP_CMPQ = 0x08,
  OP_RINTX = 0x0f,
  OP_NEG = 0x11,
  OP_LOG10 = 0x1a,
  OP_EXP10 = 0x1b,
  OP_CVT_D64DPD = 0x20,
  OP_CVT_D128DPD = 0x22,
  OP_CVT_D128BID = 0x23,
  OP_CVT_FROM_S64 = 0x24,
  OP_CVT_TO_S64 = 0x26,
  OP_SR_READ = 0x30
};

typedef struct {
  int sign;
  uint64_t coef;
  int exp;
} number_t;

typedef struct {
  uint32_t opcode;
  uint32_t format;
  uint32_t rounding;
  number_t a;
  number_t b;
  number_t c;
  uint64_t int_operand;
} case_t;

// elementary cases are exact, so the three faithful results coincide
static const case_t CASES[] = {
    {OP_ADD, 0, 0, {0, 125, -2}, {0, 3, 0}, {0, 0, 0}, 0},
    {OP_SUB, 1, 0, {0, 1, 0}, {0, 3, -20}, {0, 0, 0}, 0},
    {OP_MUL, 2, 0, {0, 123456789012345678ull, 0}, {1, 987654321, -4}, {0, 0, 0}, 0},
    {OP_FMA, 3, 2, {0, 7, -1}, {0, 11, -1}, {1, 9999999999999999ull, -30}, 0},
    {OP_DIV, 0, 0, {0, 1, 0}, {0, 3, 0}, {0, 0, 0}, 0},
    {OP_DIV, 3, 3, {1, 2, 0}, {0, 7, 0}, {0, 0, 0}, 0},
    {OP_SQRT, 1, 0, {0, 2, 0}, {0, 0, 0}, {0, 0, 0}, 0},
    {OP_CMPQ, 0, 0, {0, 1, 0}, {0, 2, 0}, {0, 0, 0}, 0},
    {OP_RINTX, 1, 1, {0, 25, -1}, {0, 0, 0}, {0, 0, 0}, 0},
    {OP_NEG, 2, 0, {0, 5, 6000}, {0, 0, 0}, {0, 0, 0}, 0},
    {OP_LOG10, 0, 0, {0, 1000, 0}, {0, 0, 0}, {0, 0, 0}, 0},
    {OP_EXP10, 3, 0, {0, 2, 0}, {0, 0, 0}, {0, 0, 0}, 0},
    {OP_CVT_D128DPD, 0, 0, {1, 1234567890123456ull, -7}, {0, 0, 0}, {0, 0, 0}, 0},
    {OP_CVT_D64DPD, 3, 4, {0, 12345678901234567ull, 3}, {0, 0, 0}, {0, 0, 0}, 0},
    {OP_CVT_D128BID, 2, 0, {0, 42, -5}, {0, 0, 0}, {0, 0, 0}, 0},
    {OP_CVT_FROM_S64, 1, 0, {0, 0, 0}, {0, 0, 0}, {0, 0, 0}, (uint64_t)-1234567},
    {OP_CVT_TO_S64, 2, 3, {1, 987654, -2}, {0, 0, 0}, {0, 0, 0}, 0},
};

static void encode(uint32_t format, const number_t *number, uint64_t *image) {
  dval_t value;
  memset(&value, 0, sizeof(value));
  value.sign = number->sign;
  value.kind = VAL_FINITE;
  big_from_u64(&value.coef, number->coef);
  value.exp = number->exp;
  image[0] = 0;
  image[1] = 0;
  encode_image(fmt_get((int)format), &value, image);
}

static int result_wide(const case_t *test) {
  if (test->opcode >= OP_CVT_D64DPD && test->opcode <= OP_CVT_D128BID) return (test->opcode - OP_CVT_D64DPD) >= 2;
  return (test->format & 2) != 0;
}

// one line per operation, then the status register after the last commit
int main(void) {
  uint64_t status = 0;
  size_t count = sizeof(CASES) / sizeof(CASES[0]);
  for (size_t i = 0; i < count; i++) {
    const case_t *test = &CASES[i];
    uint64_t a[2], b[2], c[2];
    encode(test->format, &test->a, a);
    encode(test->format, &test->b, b);
    encode(test->format, &test->c, c);

    vdf_model_out_t out;
    vdf_model_exec_u64(test->opcode, test->format, test->rounding, a, b, c, test->int_operand, status, &out);
    if (out.trap) {
      fprintf(stderr, "case %zu traps, which the testbench does not expect\n", i);
      return 1;
    }
    status |= out.flags;

    printf("%02x %x %x %d %016llx%016llx %016llx%016llx %016llx%016llx %016llx %016llx%016llx %016llx %d %d\n",
           test->opcode, test->format, test->rounding, (test->format & 2) != 0, (unsigned long long)a[1],
           (unsigned long long)a[0], (unsigned long long)b[1], (unsigned long long)b[0], (unsigned long long)c[1],
           (unsigned long long)c[0], (unsigned long long)test->int_operand, (unsigned long long)out.result[1],
           (unsigned long long)out.result[0], (unsigned long long)out.int_result, out.writes_reg, result_wide(test));
  }

  uint64_t none[2] = {0, 0};
  vdf_model_out_t out;
  vdf_model_exec_u64(OP_SR_READ, 0, 0, none, none, none, 0, status, &out);
  printf("%02x 0 0 0 %032x %032x %032x %016x %032x %016llx 0 0\n", OP_SR_READ, 0, 0, 0, 0, 0,
         (unsigned long long)out.int_result);
  return 0;
}
