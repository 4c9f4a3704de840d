/* Stores of every size and sign- or zero-extending loads */
#include "program.h"

static uint8_t area[64] __attribute__((aligned(64)));

static int check(uint64_t value, const volatile uint8_t *address, unsigned size, int is_signed) {
  uint64_t bytes = gather_bytes(address, size);
  uint64_t expected = is_signed ? (uint64_t)sign_extend(bytes, size) : bytes;
  return value != expected;
}

int main(void) {
  static const uint8_t misaligned[][2] = {{1, 2}, {2, 4}, {6, 4}, {3, 8}, {7, 2}, {5, 4}, {13, 8}, {31, 2}};
  volatile uint8_t *base = area;
  int errors = 0;

  // Write values with the sign bit of each size set or clear
  store_d(base + 0, 0x8899aabbccddeeffull);
  store_w(base + 8, 0x80000001);
  store_w(base + 12, 0x7ffffffe);
  store_h(base + 16, 0x8001);
  store_h(base + 18, 0x7fff);
  store_h(base + 20, 0xffff);
  store_b(base + 22, 0x80);
  store_b(base + 23, 0x7f);
  store_d(base + 24, 0x00000000ffffffffull);
  for (unsigned i = 0; i < 8; i++) {
    store_b(base + 32 + i, 0x78 + 3 * i);
  }

  // Read every aligned position with each size and extension
  for (unsigned i = 0; i < 40; i++) {
    errors += check(load_b(base + i), base + i, 1, 1);
    errors += check(load_bu(base + i), base + i, 1, 0);
  }
  for (unsigned i = 0; i < 40; i += 2) {
    errors += check(load_h(base + i), base + i, 2, 1);
    errors += check(load_hu(base + i), base + i, 2, 0);
  }
  for (unsigned i = 0; i < 40; i += 4) {
    errors += check(load_w(base + i), base + i, 4, 1);
    errors += check(load_wu(base + i), base + i, 4, 0);
  }
  for (unsigned i = 0; i < 40; i += 8) {
    errors += check(load_d(base + i), base + i, 8, 0);
  }

  // Read a few misaligned positions, some across an 8-byte boundary
  for (unsigned i = 0; i < sizeof(misaligned) / sizeof(misaligned[0]); i++) {
    volatile uint8_t *address = base + misaligned[i][0];
    switch (misaligned[i][1]) {
      case 2:
        errors += check(load_h(address), address, 2, 1);
        errors += check(load_hu(address), address, 2, 0);
        break;
      case 4:
        errors += check(load_w(address), address, 4, 1);
        errors += check(load_wu(address), address, 4, 0);
        break;
      default:
        errors += check(load_d(address), address, 8, 0);
        break;
    }
  }
  return errors;
}
