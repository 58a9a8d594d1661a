#include <stdint.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Operation codes of the atomic table */
enum { SWAP, ADD, AND, OR, XOR, MIN, MAX, MINU, MAXU };

static uint32_t op32(int amo, uint32_t old, uint32_t operand) {
  int32_t old_signed = (int32_t)old;
  int32_t operand_signed = (int32_t)operand;

  switch (amo) {
    case SWAP: return operand;
    case ADD: return old + operand;
    case AND: return old & operand;
    case OR: return old | operand;
    case XOR: return old ^ operand;
    case MIN: return (uint32_t)(old_signed < operand_signed ? old_signed : operand_signed);
    case MAX: return (uint32_t)(old_signed > operand_signed ? old_signed : operand_signed);
    case MINU: return old < operand ? old : operand;
    case MAXU: return old > operand ? old : operand;
    default: return 0xdeadbeefu;
  }
}

static uint64_t op64(int amo, uint64_t old, uint64_t operand) {
  int64_t old_signed = (int64_t)old;
  int64_t operand_signed = (int64_t)operand;

  switch (amo) {
    case SWAP: return operand;
    case ADD: return old + operand;
    case AND: return old & operand;
    case OR: return old | operand;
    case XOR: return old ^ operand;
    case MIN: return (uint64_t)(old_signed < operand_signed ? old_signed : operand_signed);
    case MAX: return (uint64_t)(old_signed > operand_signed ? old_signed : operand_signed);
    case MINU: return old < operand ? old : operand;
    case MAXU: return old > operand ? old : operand;
    default: return 0xdeadbeefdeadbeefull;
  }
}

/* New value of an operand of 2^size bytes. A 32-bit result is returned in the
   low half with the upper half zero. */
long long amo_ref_value(int amo, int size, long long old, long long operand) {
  if (size == 2) {
    return (long long)(uint64_t)op32(amo, (uint32_t)old, (uint32_t)operand);
  }
  return (long long)op64(amo, (uint64_t)old, (uint64_t)operand);
}

#ifdef __cplusplus
}
#endif
