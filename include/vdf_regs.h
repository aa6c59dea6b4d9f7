#ifndef VDF_REGS_H
#define VDF_REGS_H

#include <stdint.h>

/* status register fields */
#define VDF_SR_FLAGS_SHIFT 0u
#define VDF_SR_FLAGS_MASK (UINT64_C(0x1f) << VDF_SR_FLAGS_SHIFT)
#define VDF_SR_ENABLES_SHIFT 8u
#define VDF_SR_ENABLES_MASK (UINT64_C(0x1f) << VDF_SR_ENABLES_SHIFT)
#define VDF_SR_RMODE_SHIFT 16u
#define VDF_SR_RMODE_MASK (UINT64_C(0x7) << VDF_SR_RMODE_SHIFT)
#define VDF_SR_CAUSE_SHIFT 24u
#define VDF_SR_CAUSE_MASK (UINT64_C(0xf) << VDF_SR_CAUSE_SHIFT)
#define VDF_SR_TAG_SHIFT 32u
#define VDF_SR_TAG_MASK (UINT64_C(0x7f) << VDF_SR_TAG_SHIFT)
#define VDF_SR_WRITABLE_MASK UINT64_C(0x0000007f0f071f1f)

/* flag bits, in the flags and trap-enable fields */
#define VDF_FLAG_INVALID 0x01u
#define VDF_FLAG_DIVZERO 0x02u
#define VDF_FLAG_OVERFLOW 0x04u
#define VDF_FLAG_UNDERFLOW 0x08u
#define VDF_FLAG_INEXACT 0x10u

/* rounding directions, also the operation rounding field */
#define VDF_RM_TIES_EVEN 0u
#define VDF_RM_TIES_AWAY 1u
#define VDF_RM_UP 2u
#define VDF_RM_DOWN 3u
#define VDF_RM_ZERO 4u
#define VDF_RM_DYNAMIC 7u

/* trap causes */
#define VDF_CAUSE_NONE 0u
#define VDF_CAUSE_INVALID 1u
#define VDF_CAUSE_DIVZERO 2u
#define VDF_CAUSE_OVERFLOW 3u
#define VDF_CAUSE_UNDERFLOW 4u
#define VDF_CAUSE_INEXACT 5u
#define VDF_CAUSE_DATA 6u
#define VDF_CAUSE_ILLEGAL 7u
#define VDF_CAUSE_DATAPATH 8u

/* compare result bits */
#define VDF_CMP_LESS 0x1u
#define VDF_CMP_EQUAL 0x2u
#define VDF_CMP_GREATER 0x4u
#define VDF_CMP_UNORDERED 0x8u

static inline unsigned vdf_sr_flags(uint64_t sr) {
  return (unsigned)((sr & VDF_SR_FLAGS_MASK) >> VDF_SR_FLAGS_SHIFT);
}

static inline unsigned vdf_sr_cause(uint64_t sr) {
  return (unsigned)((sr & VDF_SR_CAUSE_MASK) >> VDF_SR_CAUSE_SHIFT);
}

static inline unsigned vdf_sr_trap_tag(uint64_t sr) {
  return (unsigned)((sr & VDF_SR_TAG_MASK) >> VDF_SR_TAG_SHIFT);
}

static inline uint64_t vdf_sr_with_rmode(uint64_t sr, unsigned rmode) {
  return (sr & ~VDF_SR_RMODE_MASK) | ((uint64_t)(rmode & 7u) << VDF_SR_RMODE_SHIFT);
}

#endif
