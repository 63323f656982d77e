#include "common.h"

#define BUFFER_BYTES 192

static uint8_t buffer[BUFFER_BYTES] __attribute__((aligned(64)));

// The compiler never emits a misaligned access, so these pin the instruction.
#define LOAD_AS(name, insn, type)                                              \
  static inline type name(const void *p)                                       \
  {                                                                            \
    type v;                                                                    \
    __asm__ volatile(insn " %0, 0(%1)" : "=r"(v) : "r"(p) : "memory");         \
    return v;                                                                  \
  }

#define STORE_AS(name, insn)                                                   \
  static inline void name(void *p, uint64_t v)                                 \
  {                                                                            \
    __asm__ volatile(insn " %1, 0(%0)" : : "r"(p), "r"(v) : "memory");         \
  }

LOAD_AS(load_h, "lh", int64_t)
LOAD_AS(load_hu, "lhu", uint64_t)
LOAD_AS(load_w, "lw", int64_t)
LOAD_AS(load_wu, "lwu", uint64_t)
LOAD_AS(load_d, "ld", uint64_t)
STORE_AS(store_h, "sh")
STORE_AS(store_w, "sw")
STORE_AS(store_d, "sd")

static const uint8_t offsets[] = {1,  2,  3,  5,  6,  7,  9,  11, 13, 14, 15,
                                  27, 30, 31, 57, 58, 59, 60, 61, 62, 63, 65,
                                  70, 71, 121, 122, 123, 125, 126, 127};

// Little-endian value of n bytes read one at a time.
static uint64_t bytes_value(const volatile uint8_t *p, uint32_t n)
{
  uint64_t v = 0;

  for (uint32_t i = 0; i < n; i++)
    v |= (uint64_t)p[i] << (8 * i);
  return v;
}

static int64_t sign_extend(uint64_t v, uint32_t bits)
{
  return (int64_t)(v << (64 - bits)) >> (64 - bits);
}

// Loads and stores across word and line boundaries
static int sweep(uint64_t *seed)
{
  for (uint32_t i = 0; i < sizeof(offsets); i++) {
    uint8_t *p = buffer + offsets[i];
    uint64_t half = bytes_value(p, 2);
    uint64_t word = bytes_value(p, 4);

    CHECK(load_hu(p) == half);
    CHECK(load_h(p) == sign_extend(half, 16));
    CHECK(load_wu(p) == word);
    CHECK(load_w(p) == sign_extend(word, 32));
    CHECK(load_d(p) == bytes_value(p, 8));
  }

  for (uint32_t i = 0; i < sizeof(offsets); i++) {
    uint8_t *p = buffer + offsets[i];
    uint64_t v = next_random(seed);
    uint64_t before = bytes_value(p - 1, 1);
    uint64_t after = bytes_value(p + 8, 1);

    switch (i % 3) {
    case 0:
      store_h(p, v);
      CHECK(bytes_value(p, 2) == (uint16_t)v);
      CHECK(load_hu(p) == (uint16_t)v);
      break;
    case 1:
      store_w(p, v);
      CHECK(bytes_value(p, 4) == (uint32_t)v);
      CHECK(load_w(p) == (int32_t)v);
      break;
    default:
      store_d(p, v);
      CHECK(bytes_value(p, 8) == v);
      CHECK(load_d(p) == v);
      break;
    }
    CHECK(bytes_value(p - 1, 1) == before);
    CHECK(bytes_value(p + 8, 1) == after || i % 3 == 2);
  }
  return 0;
}

int main(void)
{
  uint64_t seed = 0x082efa98ec4e6c89ull;

  for (uint32_t round = 0; round < 3; round++) {
    for (uint32_t i = 0; i < BUFFER_BYTES; i += 8)
      *(volatile uint64_t *)&buffer[i] = next_random(&seed);
    CHECK(sweep(&seed) == 0);
  }

  // MISALIGNED STORE, ALIGNED RELOAD OF BOTH DOUBLEWORDS
  for (uint32_t i = 0; i < 64; i++) {
    uint32_t offset = 56 + (i % 16);
    uint64_t v = next_random(&seed);
    uint64_t low = *(volatile uint64_t *)&buffer[offset & ~7u];
    uint64_t high = *(volatile uint64_t *)&buffer[(offset & ~7u) + 8];
    uint32_t shift = 8 * (offset & 7);

    store_d(buffer + offset, v);
    if (shift) {
      low = (low & ((1ull << shift) - 1)) | (v << shift);
      high = (high & ~((1ull << shift) - 1)) | (v >> (64 - shift));
    } else {
      low = v;
    }
    CHECK(*(volatile uint64_t *)&buffer[offset & ~7u] == low);
    CHECK(*(volatile uint64_t *)&buffer[(offset & ~7u) + 8] == high);
    CHECK(load_wu(buffer + offset + 2) == (uint32_t)(v >> 16));
  }

  return 0;
}
