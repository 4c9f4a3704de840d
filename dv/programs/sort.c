/* Quicksort of signed words */
#include "program.h"

#define COUNT 64

static volatile int32_t values[COUNT];

NOINLINE static void quicksort(volatile int32_t *first, int count) {
  while (count > 1) {
    int32_t pivot = first[count / 2];
    int low = 0;
    int high = count - 1;

    // Partition around the middle element
    while (low <= high) {
      while (first[low] < pivot) {
        low++;
      }
      while (first[high] > pivot) {
        high--;
      }
      if (low <= high) {
        int32_t swap = first[low];
        first[low] = first[high];
        first[high] = swap;
        low++;
        high--;
      }
    }

    // Recurse into the smaller part, loop on the larger
    if (high + 1 < count - low) {
      quicksort(first, high + 1);
      first += low;
      count -= low;
    } else {
      quicksort(first + low, count - low);
      count = high + 1;
    }
  }
}

int main(void) {
  uint64_t state = 5;
  int64_t sum = 0;
  int errors = 0;

  for (unsigned i = 0; i < COUNT; i++) {
    values[i] = (int32_t)(next_random(&state) << 1);
    sum += values[i];
  }

  quicksort(values, COUNT);

  for (unsigned i = 0; i < COUNT; i++) {
    errors += i > 0 && values[i - 1] > values[i];
    sum -= values[i];
  }
  return errors + (sum != 0);
}
