/* LR and SC: retry loops, failures and compare-and-swap */
#include "program.h"

static volatile uint64_t cells[8] __attribute__((aligned(64)));
static volatile uint64_t other_line[8] __attribute__((aligned(64)));

static inline int64_t load_reserved_d(volatile void *address) {
  int64_t value;
  __asm__ volatile("lr.d %0, (%1)" : "=r"(value) : "r"(address) : "memory");
  return value;
}

static inline uint64_t store_conditional_d(volatile void *address, uint64_t value) {
  uint64_t failed;
  __asm__ volatile("sc.d %0, %2, (%1)" : "=r"(failed) : "r"(address), "r"(value) : "memory");
  return failed;
}

static inline int64_t load_reserved_w_aq(volatile void *address) {
  int64_t value;
  __asm__ volatile("lr.w.aq %0, (%1)" : "=r"(value) : "r"(address) : "memory");
  return value;
}

static inline uint64_t store_conditional_w_rl(volatile void *address, uint64_t value) {
  uint64_t failed;
  __asm__ volatile("sc.w.rl %0, %2, (%1)" : "=r"(failed) : "r"(address), "r"(value) : "memory");
  return failed;
}

int main(void) {
  volatile uint64_t *counter = &cells[0];
  volatile uint8_t *word = (volatile uint8_t *)&cells[1];
  int32_t expected;
  int errors = 0;

  // Increment a counter with LR/SC retry loops
  *counter = 100;
  for (unsigned i = 0; i < 12; i++) {
    uint64_t value;
    do {
      value = load_reserved_d(counter);
    } while (store_conditional_d(counter, value + i));
  }
  errors += *counter != 166;

  // Word LR/SC with acquire and release, negative value
  store_w(word, 0x80000000u);
  {
    int64_t value = load_reserved_w_aq(word);
    errors += value != (int32_t)0x80000000;
    errors += store_conditional_w_rl(word, value - 1) != 0;
  }
  errors += load_w(word) != 0x7fffffff;

  // SC fails without a reservation and leaves memory unchanged
  errors += store_conditional_d(counter, 1) == 0;
  errors += *counter != 166;

  // SC fails outside the reservation set. The set may be the whole line,
  // so the SC goes to another line.
  load_reserved_d(&cells[2]);
  errors += store_conditional_d(&other_line[0], 5) == 0;
  errors += other_line[0] != 0;

  // Compare-and-swap that succeeds and one that fails
  expected = 0x7fffffff;
  errors += !__atomic_compare_exchange_n((int32_t *)word, &expected, -2, 0, __ATOMIC_SEQ_CST,
                                         __ATOMIC_SEQ_CST);
  expected = 0;
  errors += __atomic_compare_exchange_n((int32_t *)word, &expected, 9, 0, __ATOMIC_ACQUIRE,
                                        __ATOMIC_ACQUIRE);
  errors += expected != -2;
  return errors;
}
