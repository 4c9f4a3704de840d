/* Fill misaligned buffers */
#include "program.h"

static uint8_t buffer[256] __attribute__((aligned(64)));

/* Fill with doubleword stores at the given misaligned start, then bytes */
NOINLINE static void fill(uint8_t *to, uint8_t value, size_t length) {
  uint64_t pattern = value * 0x0101010101010101ull;

  while (length >= 8) {
    store_d(to, pattern);
    to += 8;
    length -= 8;
  }

  if (length >= 4) {
    store_w(to, pattern);
    to += 4;
    length -= 4;
  }

  if (length >= 2) {
    store_h(to, pattern);
    to += 2;
    length -= 2;
  }

  if (length > 0) {
    store_b(to, pattern);
  }
}

int main(void) {
  static const struct {
    uint8_t offset;
    uint8_t length;
    uint8_t value;
  } cases[] = {{0, 64, 0x5a}, {3, 45, 0xa5}, {6, 70, 0x81}, {61, 11, 0x7f}, {125, 7, 0xff}, {190, 63, 0x3c}};
  int errors = 0;

  for (unsigned c = 0; c < sizeof(cases) / sizeof(cases[0]); c++) {
    uint8_t *to = &buffer[cases[c].offset];
    uint64_t pattern = cases[c].value * 0x0101010101010101ull;
    unsigned i = 0;

    fill(to, cases[c].value, cases[c].length);

    // Read back with halfword and word loads where they fit, bytes elsewhere
    for (; i + 4 <= cases[c].length; i += 4) {
      errors += load_wu(to + i) != (uint32_t)pattern;
    }
    for (; i + 2 <= cases[c].length; i += 2) {
      errors += load_h(to + i) != sign_extend(pattern, 2);
    }
    for (; i < cases[c].length; i++) {
      errors += load_b(to + i) != sign_extend(pattern, 1);
    }
  }
  return errors;
}
