/* Copy between misaligned buffers */
#include "program.h"

static uint8_t source[256] __attribute__((aligned(64)));
static uint8_t target[256] __attribute__((aligned(64)));

/* Copy bytes until the target is aligned, then doublewords from a misaligned source */
NOINLINE static void copy(uint8_t *to, const uint8_t *from, size_t length) {
  while (length > 0 && ((uintptr_t)to & 7) != 0) {
    store_b(to++, load_bu(from++));
    length--;
  }

  while (length >= 8) {
    store_d(to, load_d(from));
    to += 8;
    from += 8;
    length -= 8;
  }

  while (length > 0) {
    store_b(to++, load_bu(from++));
    length--;
  }
}

int main(void) {
  static const struct {
    uint8_t to_offset;
    uint8_t from_offset;
    uint8_t length;
  } cases[] = {{0, 0, 24}, {1, 3, 29}, {5, 2, 41}, {7, 7, 17}, {3, 0, 70}, {60, 57, 20}};
  uint64_t state = 11;
  int errors = 0;

  // Fill the source with a known pattern
  for (unsigned i = 0; i < sizeof(source); i += 8) {
    store_d(&source[i], next_random(&state) * 0x9e3779b97f4a7c15ull);
  }

  for (unsigned c = 0; c < sizeof(cases) / sizeof(cases[0]); c++) {
    uint8_t *to = &target[cases[c].to_offset];
    const uint8_t *from = &source[cases[c].from_offset + 64];

    // Clear the bytes around the target, copy and compare
    for (unsigned i = 0; i < sizeof(target); i += 8) {
      store_d(&target[i], 0);
    }
    copy(to, from, cases[c].length);
    for (unsigned i = 0; i < cases[c].length; i += 4) {
      errors += load_bu(to + i) != load_bu(from + i);
    }
    errors += load_bu(to + cases[c].length) != 0;
  }
  return errors;
}
