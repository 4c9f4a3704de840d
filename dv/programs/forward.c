/* Stores followed at once by loads of overlapping bytes */
#include "program.h"

static uint8_t area[192] __attribute__((aligned(64)));

static int check(uint64_t value, const volatile uint8_t *address, unsigned size, int is_signed) {
  uint64_t bytes = gather_bytes(address, size);
  uint64_t expected = is_signed ? (uint64_t)sign_extend(bytes, size) : bytes;
  return value != expected;
}

int main(void) {
  volatile uint8_t *base = area;
  uint64_t state = 3;
  int errors = 0;

  // Seed the area so that loads wider than a store see older bytes
  for (unsigned i = 0; i < sizeof(area); i += 8) {
    store_d(base + i, next_random(&state) | next_random(&state) << 32);
  }

  // Same address and size
  store_d(base + 0, 0x0123456789abcdefull);
  errors += check(load_d(base + 0), base + 0, 8, 0);

  // Load inside the store
  store_d(base + 8, 0xfedcba9876543210ull);
  errors += check(load_w(base + 12), base + 12, 4, 1);
  store_d(base + 8, 0x8877665544332211ull);
  errors += check(load_hu(base + 10), base + 10, 2, 0);
  errors += check(load_b(base + 15), base + 15, 1, 1);

  // Load wider than the store
  store_w(base + 16, 0xcafef00d);
  errors += check(load_d(base + 16), base + 16, 8, 0);

  // Load assembled from two and three stores
  store_d(base + 24, 0x1111111111111111ull);
  store_w(base + 28, 0x92222222);
  errors += check(load_d(base + 24), base + 24, 8, 0);
  store_b(base + 33, 0xb3);
  store_h(base + 34, 0xc4c4);
  store_w(base + 36, 0xd5d5d5d5);
  errors += check(load_d(base + 32), base + 32, 8, 0);

  // Partial overlap at a misaligned load
  store_w(base + 44, 0x8badbeef);
  errors += check(load_w(base + 42), base + 42, 4, 1);

  // Store across an 8-byte boundary, loads on either side
  store_d(base + 53, 0xa1b2c3d4e5f60718ull);
  errors += check(load_w(base + 54), base + 54, 4, 1);
  errors += check(load_wu(base + 56), base + 56, 4, 0);
  errors += check(load_d(base + 53), base + 53, 8, 0);
  errors += check(load_b(base + 60), base + 60, 1, 1);

  // Store across a 64-byte line, loads on either side
  store_w(base + 62, 0x7e7f8081);
  errors += check(load_hu(base + 62), base + 62, 2, 0);
  errors += check(load_hu(base + 64), base + 64, 2, 0);
  errors += check(load_w(base + 62), base + 62, 4, 1);
  errors += check(load_d(base + 60), base + 60, 8, 0);
  store_d(base + 124, 0x0f1e2d3c4b5a6978ull);
  errors += check(load_d(base + 124), base + 124, 8, 0);
  errors += check(load_w(base + 128), base + 128, 4, 1);
  errors += check(load_h(base + 127), base + 127, 2, 1);

  // Halfword across an 8-byte boundary
  store_h(base + 71, 0x80ff);
  errors += check(load_h(base + 71), base + 71, 2, 1);
  errors += check(load_bu(base + 72), base + 72, 1, 0);

  // Adjacent bytes that do not overlap
  store_w(base + 80, 0x13579bdf);
  errors += check(load_w(base + 84), base + 84, 4, 1);

  // Two stores to one word, the younger wins
  store_w(base + 88, 0x11223344);
  store_w(base + 88, 0xf5e6d7c8);
  errors += check(load_w(base + 88), base + 88, 4, 1);

  // Load that covers a byte store
  store_b(base + 99, 0xee);
  errors += check(load_d(base + 96), base + 96, 8, 0);

  // Misaligned words inside and across a doubleword
  store_d(base + 104, 0x0102030405060708ull);
  errors += check(load_wu(base + 106), base + 106, 4, 0);
  errors += check(load_wu(base + 101), base + 101, 4, 0);

  // Load, store and load of one doubleword
  {
    uint64_t before = load_d(base + 112);
    store_d(base + 112, ~before);
    errors += check(load_d(base + 112), base + 112, 8, 0);
  }

  // Store data that depends on a load
  store_d(base + 144, load_d(base + 136) + 1);
  errors += check(load_d(base + 144), base + 144, 8, 0);

  // Word store and halfword load walking across the boundary at 160
  for (unsigned i = 0; i < 12; i++) {
    store_w(base + 152 + i, 0x9abc0000u + i);
    errors += check(load_h(base + 153 + i), base + 153 + i, 2, 1);
  }
  return errors;
}
