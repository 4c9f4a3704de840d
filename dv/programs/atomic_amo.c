/* AMOs of every operation, both sizes and all ordering bits */
#include "program.h"

static volatile uint64_t cells[8] __attribute__((aligned(64)));

#define AMO(instruction, address, operand)                                      \
  ({                                                                            \
    int64_t old_value;                                                          \
    __asm__ volatile(instruction " %0, %2, (%1)"                                \
                     : "=r"(old_value)                                          \
                     : "r"(address), "r"((uint64_t)(operand))                   \
                     : "memory");                                               \
    old_value;                                                                  \
  })

int main(void) {
  volatile uint8_t *word = (volatile uint8_t *)&cells[0];
  volatile uint8_t *upper = word + 4;
  volatile uint8_t *doubleword = (volatile uint8_t *)&cells[1];
  int errors = 0;

  // Word operations, with the old value sign-extended in the register
  store_d(word, 0x5555555500000000ull | 0x7ffffff0u);
  errors += AMO("amoadd.w", word, 0x20) != 0x7ffffff0;
  errors += AMO("amoswap.w.aq", word, -5) != (int32_t)0x80000010;
  errors += AMO("amomin.w", word, 3) != -5;
  errors += AMO("amomax.w.rl", word, 3) != -5;
  errors += AMO("amominu.w", word, 0xfffffff0u) != 3;
  errors += AMO("amomaxu.w.aqrl", word, 0x80000000u) != 3;
  errors += AMO("amoxor.w", word, 0xffffffffu) != (int32_t)0x80000000;
  errors += AMO("amoand.w.aq", word, 0x0f0f0f0f) != 0x7fffffff;
  errors += AMO("amoor.w.rl", word, 0x80000000u) != 0x0f0f0f0f;
  errors += load_w(word) != (int32_t)0x8f0f0f0f;
  errors += load_wu(upper) != 0x55555555;

  // Word AMO on the upper half of a doubleword
  errors += AMO("amoadd.w.aqrl", upper, 1) != 0x55555555;
  errors += load_d(word) != 0x555555568f0f0f0full;

  // Doubleword operations
  store_d(doubleword, 0x7ffffffffffffff0ull);
  errors += AMO("amoadd.d", doubleword, 0x20) != 0x7ffffffffffffff0ll;
  errors += AMO("amoswap.d.aq", doubleword, -7) != (int64_t)0x8000000000000010ull;
  errors += AMO("amomin.d.rl", doubleword, 2) != -7;
  errors += AMO("amomax.d.aqrl", doubleword, 2) != -7;
  errors += AMO("amominu.d", doubleword, 1) != 2;
  errors += AMO("amomaxu.d.aq", doubleword, 0x8000000000000000ull) != 1;
  errors += AMO("amoxor.d.rl", doubleword, 0xffffffffffffffffull) != (int64_t)0x8000000000000000ull;
  errors += AMO("amoand.d.aqrl", doubleword, 0x00ff00ff00ff00ffull) != 0x7fffffffffffffffll;
  errors += AMO("amoor.d", doubleword, 0xf000000000000000ull) != 0x00ff00ff00ff00ffll;
  errors += load_d(doubleword) != 0xf0ff00ff00ff00ffull;

  // A load and a store right after an AMO to the same bytes
  errors += AMO("amoadd.d", doubleword, 1) != (int64_t)0xf0ff00ff00ff00ffull;
  errors += load_hu(doubleword) != 0x0100;
  store_b(doubleword, 0x42);
  errors += AMO("amoswap.d", doubleword, 0) != (int64_t)0xf0ff00ff00ff0142ull;

  // Counter updated by a loop of AMOs
  for (unsigned i = 0; i < 16; i++) {
    AMO("amoadd.d", &cells[2], i);
  }
  errors += load_d(&cells[2]) != 120;
  return errors;
}
