/* Stores and loads separated by fences */
#include "program.h"

static volatile uint64_t data[8] __attribute__((aligned(64)));
static volatile uint64_t flag __attribute__((aligned(64)));
static volatile uint32_t result[8] __attribute__((aligned(64)));

#define FENCE(sets) __asm__ volatile("fence " sets ::: "memory")

int main(void) {
  int errors = 0;

  // Message passing within one hart: data, fence, flag
  for (unsigned i = 0; i < 8; i++) {
    data[i] = 0x1000 + i;
  }
  FENCE("w,w");
  flag = 1;
  FENCE("r,r");
  if (flag == 1) {
    FENCE("r,rw");
    for (unsigned i = 0; i < 8; i++) {
      errors += data[i] != 0x1000 + i;
    }
  }

  // Each fence kind between a store and a load of the same location
  data[0] = 0xa0;
  FENCE("rw,rw");
  errors += data[0] != 0xa0;
  data[1] = 0xa1;
  __asm__ volatile("fence.tso" ::: "memory");
  errors += data[1] != 0xa1;
  data[2] = 0xa2;
  FENCE("iorw,iorw");
  errors += data[2] != 0xa2;
  data[3] = 0xa3;
  FENCE("w,r");
  errors += data[3] != 0xa3;
  data[4] = 0xa4;
  FENCE("rw,w");
  errors += data[4] != 0xa4;
  data[5] = 0xa5;
  FENCE("o,i");
  errors += data[5] != 0xa5;

  // Fences inside a copy loop
  for (unsigned i = 0; i < 8; i++) {
    result[i] = (uint32_t)data[i];
    FENCE("w,w");
  }
  FENCE("rw,rw");
  for (unsigned i = 0; i < 8; i++) {
    errors += result[i] != (uint32_t)data[i];
  }
  flag = 0;
  return errors;
}
