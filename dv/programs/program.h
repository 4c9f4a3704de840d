/* Trace program helpers */
#ifndef PROGRAM_H
#define PROGRAM_H

#include <stddef.h>
#include <stdint.h>

#define NOINLINE __attribute__((noinline))

/* Single memory instructions, so that the compiler neither merges nor widens them */
static inline int64_t load_b(const volatile void *address) {
  int64_t value;
  __asm__ volatile("lb %0, 0(%1)" : "=r"(value) : "r"(address) : "memory");
  return value;
}

static inline uint64_t load_bu(const volatile void *address) {
  uint64_t value;
  __asm__ volatile("lbu %0, 0(%1)" : "=r"(value) : "r"(address) : "memory");
  return value;
}

static inline int64_t load_h(const volatile void *address) {
  int64_t value;
  __asm__ volatile("lh %0, 0(%1)" : "=r"(value) : "r"(address) : "memory");
  return value;
}

static inline uint64_t load_hu(const volatile void *address) {
  uint64_t value;
  __asm__ volatile("lhu %0, 0(%1)" : "=r"(value) : "r"(address) : "memory");
  return value;
}

static inline int64_t load_w(const volatile void *address) {
  int64_t value;
  __asm__ volatile("lw %0, 0(%1)" : "=r"(value) : "r"(address) : "memory");
  return value;
}

static inline uint64_t load_wu(const volatile void *address) {
  uint64_t value;
  __asm__ volatile("lwu %0, 0(%1)" : "=r"(value) : "r"(address) : "memory");
  return value;
}

static inline uint64_t load_d(const volatile void *address) {
  uint64_t value;
  __asm__ volatile("ld %0, 0(%1)" : "=r"(value) : "r"(address) : "memory");
  return value;
}

static inline void store_b(volatile void *address, uint64_t value) {
  __asm__ volatile("sb %0, 0(%1)" : : "r"(value), "r"(address) : "memory");
}

static inline void store_h(volatile void *address, uint64_t value) {
  __asm__ volatile("sh %0, 0(%1)" : : "r"(value), "r"(address) : "memory");
}

static inline void store_w(volatile void *address, uint64_t value) {
  __asm__ volatile("sw %0, 0(%1)" : : "r"(value), "r"(address) : "memory");
}

static inline void store_d(volatile void *address, uint64_t value) {
  __asm__ volatile("sd %0, 0(%1)" : : "r"(value), "r"(address) : "memory");
}

/* Little-endian value of size bytes assembled from byte loads */
static inline uint64_t gather_bytes(const volatile uint8_t *address, unsigned size) {
  uint64_t value = 0;
  for (unsigned i = 0; i < size; i++) {
    value |= load_bu(address + i) << (8 * i);
  }
  return value;
}

static inline int64_t sign_extend(uint64_t value, unsigned size) {
  unsigned shift = 64 - 8 * size;
  return (int64_t)(value << shift) >> shift;
}

/* Fixed pseudo-random sequence */
static inline uint64_t next_random(uint64_t *state) {
  *state = *state * 6364136223846793005ull + 1442695040888963407ull;
  return *state >> 33;
}

#endif
