#include <fenv.h>
#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

int amo_fadd_ref(int old_word, int operand_word);
int amo_fadd_class(int old_word, int operand_word);
int amo_ref_env_ok(void);

enum {
  CLASS_INEXACT = 1,
  CLASS_TIE = 2,
  CLASS_OVERFLOW = 4,
  CLASS_FLUSHED = 8,
  CLASS_CANCEL_ZERO = 16,
  CLASS_CARRY = 32,
  CLASS_CANCEL_DEEP = 64,
  CLASS_SUBNORMAL_INPUT = 128
};

static float word_to_float(uint32_t word) {
  float value;
  memcpy(&value, &word, sizeof value);
  return value;
}

static uint32_t float_to_word(float value) {
  uint32_t word;
  memcpy(&word, &value, sizeof word);
  return word;
}

/* a subnormal becomes a zero of the same sign */
static uint32_t flush(uint32_t word) {
  if ((word & 0x7f800000u) == 0) {
    return word & 0x80000000u;
  }
  return word;
}

int amo_fadd_ref(int old_word, int operand_word) {
  float sum = word_to_float(flush((uint32_t)old_word)) + word_to_float(flush((uint32_t)operand_word));
  uint32_t word = flush(float_to_word(sum));

  if ((word & 0x7f800000u) == 0x7f800000u && (word & 0x007fffffu) != 0) {
    word = 0x7fc00000u;
  }
  return (int)word;
}

static int exponent_of(uint32_t word) {
  return (int)((word >> 23) & 0xffu);
}

/* what kind of case a pair of finite operands is, for coverage only. The
   double sum is exact whenever a tie is possible */
int amo_fadd_class(int old_word, int operand_word) {
  uint32_t old_flushed = flush((uint32_t)old_word);
  uint32_t operand_flushed = flush((uint32_t)operand_word);
  volatile float old_value = word_to_float(old_flushed);
  volatile float operand_value = word_to_float(operand_flushed);
  int old_exp = exponent_of(old_flushed);
  int operand_exp = exponent_of(operand_flushed);
  int big_exp = old_exp > operand_exp ? old_exp : operand_exp;
  int flags = 0;
  double exact;
  float sum;
  uint32_t sum_word;
  uint32_t neighbour;
  int raised;

  if (exponent_of((uint32_t)old_word) == 0 && ((uint32_t)old_word & 0x007fffffu) != 0) {
    flags |= CLASS_SUBNORMAL_INPUT;
  }
  if (exponent_of((uint32_t)operand_word) == 0 && ((uint32_t)operand_word & 0x007fffffu) != 0) {
    flags |= CLASS_SUBNORMAL_INPUT;
  }
  if (old_exp == 0xff || operand_exp == 0xff) {
    return flags;
  }

  feclearexcept(FE_ALL_EXCEPT);
  sum = old_value + operand_value;
  raised = fetestexcept(FE_INEXACT | FE_OVERFLOW);
  sum_word = float_to_word(sum);
  exact = (double)old_value + (double)operand_value;

  if (raised & FE_INEXACT) {
    flags |= CLASS_INEXACT;
  }
  if (raised & FE_OVERFLOW) {
    flags |= CLASS_OVERFLOW;
  }
  if (exact != 0.0 && exponent_of(sum_word) == 0) {
    flags |= CLASS_FLUSHED;
  }
  if (exact == 0.0 && (old_value != 0.0f || operand_value != 0.0f)) {
    flags |= CLASS_CANCEL_ZERO;
  }
  if (exponent_of(sum_word) > big_exp && exponent_of(sum_word) != 0xff) {
    flags |= CLASS_CARRY;
  }
  if (exact != 0.0 && exponent_of(sum_word) != 0 && exponent_of(sum_word) + 1 < big_exp) {
    flags |= CLASS_CANCEL_DEEP;
  }
  if ((flags & CLASS_INEXACT) && !(flags & CLASS_OVERFLOW) && abs(old_exp - operand_exp) < 29) {
    neighbour = (fabs(exact) > fabs((double)sum)) ? sum_word + 1u : sum_word - 1u;
    if (2.0 * exact == (double)sum + (double)word_to_float(neighbour)) {
      flags |= CLASS_TIE;
    }
  }
  return flags;
}

/* the reference is only valid with nearest-even rounding and without
   flush-to-zero or denormals-are-zero modes in the host FPU */
int amo_ref_env_ok(void) {
  volatile float smallest_normal = word_to_float(0x00800000u);
  volatile float half = 0.5f;
  volatile float one = 1.0f;
  volatile float tie = word_to_float(0x33800000u);
  float subnormal = smallest_normal * half;
  float rounded = one + tie;

  if (fegetround() != FE_TONEAREST) {
    return 0;
  }
  if (float_to_word(subnormal) != 0x00400000u) {
    return 0;
  }
  if (float_to_word(rounded) != 0x3f800000u) {
    return 0;
  }
  return 1;
}

#ifdef __cplusplus
}
#endif
