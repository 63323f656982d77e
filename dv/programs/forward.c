#include "common.h"

static uint8_t window[128] __attribute__((aligned(64)));

// Pinned instructions, because the compiler widens or merges volatile accesses
#define LOAD_AS(name, insn, type)                                              \
  static inline uint64_t name(const volatile void *p)                          \
  {                                                                            \
    type v;                                                                    \
    __asm__ volatile(insn " %0, 0(%1)" : "=r"(v) : "r"(p) : "memory");         \
    return (uint64_t)v;                                                        \
  }

#define STORE_AS(name, insn)                                                   \
  static inline void name(volatile void *p, uint64_t v)                        \
  {                                                                            \
    __asm__ volatile(insn " %1, 0(%0)" : : "r"(p), "r"(v) : "memory");         \
  }

LOAD_AS(load_b, "lb", int64_t)
LOAD_AS(load_bu, "lbu", uint64_t)
LOAD_AS(load_h, "lh", int64_t)
LOAD_AS(load_hu, "lhu", uint64_t)
LOAD_AS(load_w, "lw", int64_t)
LOAD_AS(load_wu, "lwu", uint64_t)
LOAD_AS(load_d, "ld", uint64_t)
STORE_AS(store_b, "sb")
STORE_AS(store_h, "sh")
STORE_AS(store_w, "sw")
STORE_AS(store_d, "sd")

static uint64_t size_mask(uint32_t bytes)
{
  return bytes == 8 ? ~0ull : (1ull << (8 * bytes)) - 1;
}

// Bytes [offset, offset + bytes) of the 16-byte image held in two registers
static uint64_t image_value(uint64_t low, uint64_t high, uint32_t offset, uint32_t bytes)
{
  uint64_t v;

  if (offset >= 8)
    v = high >> (8 * (offset - 8));
  else if (offset == 0)
    v = low;
  else
    v = (low >> (8 * offset)) | (high << (64 - 8 * offset));
  return v & size_mask(bytes);
}

// Word after writing bytes [offset & 7, + bytes) of it
static uint64_t word_write(uint64_t word, uint32_t offset, uint32_t bytes, uint64_t v)
{
  uint32_t shift = 8 * (offset & 7);
  uint64_t mask = size_mask(bytes) << shift;

  return (word & ~mask) | ((v << shift) & mask);
}

static int64_t sign_extend(uint64_t v, uint32_t bytes)
{
  uint32_t bits = 64 - 8 * bytes;

  return (int64_t)(v << bits) >> bits;
}

static void store_sized(volatile uint8_t *p, uint32_t bytes, uint64_t v)
{
  switch (bytes) {
  case 1: store_b(p, v); break;
  case 2: store_h(p, v); break;
  case 4: store_w(p, v); break;
  default: store_d(p, v); break;
  }
}

static uint64_t load_sized(const volatile uint8_t *p, uint32_t bytes, int is_signed)
{
  switch (bytes * 2 + is_signed) {
  case 2: return load_bu(p);
  case 3: return load_b(p);
  case 4: return load_hu(p);
  case 5: return load_h(p);
  case 8: return load_wu(p);
  case 9: return load_w(p);
  default: return load_d(p);
  }
}

int main(void)
{
  uint64_t seed = 0xbe5466cf34e90c6cull;
  volatile uint8_t *base = window + 56;
  uint64_t low = 0;
  uint64_t high = 0;

  *(volatile uint64_t *)(window + 56) = 0;
  *(volatile uint64_t *)(window + 64) = 0;

  // STORE THEN OVERLAPPING LOADS
  for (uint32_t i = 0; i < 900; i++) {
    uint64_t r = next_random(&seed);
    uint32_t store_bytes = 1u << (r & 3);
    uint32_t store_offset = ((r >> 2) & 15) & ~(store_bytes - 1);
    uint64_t data = next_random(&seed);
    uint32_t loads = 1 + ((r >> 6) % 3);

    store_sized(base + store_offset, store_bytes, data);
    if (store_offset >= 8)
      high = word_write(high, store_offset, store_bytes, data);
    else
      low = word_write(low, store_offset, store_bytes, data);

    for (uint32_t k = 0; k < loads; k++) {
      uint32_t bits = (uint32_t)(r >> (8 + 8 * k));
      uint32_t load_bytes = 1u << (bits & 3);
      int is_signed = (bits >> 2) & 1 && load_bytes < 8;
      uint32_t load_offset;

      // Mostly overlap the store, sometimes the other doubleword
      if (bits & 0x80)
        load_offset = ((bits >> 3) & 15) & ~(load_bytes - 1);
      else
        load_offset = (store_offset & ~7u) + (((bits >> 3) & 7) & ~(load_bytes - 1) & 7);

      uint64_t expected = image_value(low, high, load_offset, load_bytes);
      if (is_signed)
        expected = (uint64_t)sign_extend(expected, load_bytes);
      CHECK(load_sized(base + load_offset, load_bytes, is_signed) == expected);
    }

    // Loads that straddle the two doublewords
    if ((r >> 40) % 5 == 0) {
      uint32_t offset = 1 + ((r >> 44) % 7);

      CHECK(load_d(base + offset) == image_value(low, high, offset, 8));
      CHECK(load_w(base + 6) == (uint64_t)sign_extend(image_value(low, high, 6, 4), 4));
    }
    if ((i & 31) == 31)
      fence_rw_rw();
  }

  return 0;
}
