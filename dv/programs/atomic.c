#include "common.h"

#define CELLS 24

static volatile uint64_t cells[CELLS] __attribute__((aligned(64)));
static volatile uint64_t counter __attribute__((aligned(64)));
static volatile uint64_t other_line __attribute__((aligned(64)));

#define AMO_AS(name, insn)                                                     \
  static inline int64_t name(volatile void *p, int64_t v)                      \
  {                                                                            \
    int64_t old;                                                               \
    __asm__ volatile(insn " %0, %2, (%1)"                                      \
                     : "=r"(old)                                               \
                     : "r"(p), "r"(v)                                          \
                     : "memory");                                              \
    return old;                                                                \
  }

AMO_AS(amo_swap_d, "amoswap.d")
AMO_AS(amo_add_d, "amoadd.d")
AMO_AS(amo_xor_d, "amoxor.d")
AMO_AS(amo_and_d, "amoand.d")
AMO_AS(amo_or_d, "amoor.d")
AMO_AS(amo_min_d, "amomin.d")
AMO_AS(amo_max_d, "amomax.d")
AMO_AS(amo_minu_d, "amominu.d")
AMO_AS(amo_maxu_d, "amomaxu.d")
AMO_AS(amo_swap_w, "amoswap.w.aqrl")
AMO_AS(amo_add_w, "amoadd.w")
AMO_AS(amo_xor_w, "amoxor.w")
AMO_AS(amo_and_w, "amoand.w.aq")
AMO_AS(amo_or_w, "amoor.w")
AMO_AS(amo_min_w, "amomin.w")
AMO_AS(amo_max_w, "amomax.w.rl")
AMO_AS(amo_minu_w, "amominu.w")
AMO_AS(amo_maxu_w, "amomaxu.w")

typedef int64_t (*amo_function)(volatile void *, int64_t);

static const amo_function amo_table[18] = {
    amo_swap_d, amo_add_d, amo_xor_d, amo_and_d, amo_or_d, amo_min_d,
    amo_max_d,  amo_minu_d, amo_maxu_d, amo_swap_w, amo_add_w, amo_xor_w,
    amo_and_w,  amo_or_w,  amo_min_w, amo_max_w,  amo_minu_w, amo_maxu_w};

// Independent result of function f on 64 bits
static uint64_t amo_result(uint32_t f, uint64_t a, uint64_t b)
{
  switch (f) {
  case 0: return b;
  case 1: return a + b;
  case 2: return a ^ b;
  case 3: return a & b;
  case 4: return a | b;
  case 5: return (int64_t)a < (int64_t)b ? a : b;
  case 6: return (int64_t)a > (int64_t)b ? a : b;
  case 7: return a < b ? a : b;
  default: return a > b ? a : b;
  }
}

// Word AMOs compare the low 32 bits, signed for min and max.
static uint32_t amo_result_word(uint32_t f, uint32_t a, uint32_t b)
{
  switch (f) {
  case 5: return (int32_t)a < (int32_t)b ? a : b;
  case 6: return (int32_t)a > (int32_t)b ? a : b;
  default: return (uint32_t)amo_result(f, a, b);
  }
}

static inline uint64_t add_reserved(volatile uint64_t *p, uint64_t v)
{
  uint64_t old, sum, fail;

  __asm__ volatile("1:\n"
                   "  lr.d %0, (%3)\n"
                   "  add %1, %0, %4\n"
                   "  sc.d %2, %1, (%3)\n"
                   "  bnez %2, 1b\n"
                   : "=&r"(old), "=&r"(sum), "=&r"(fail)
                   : "r"(p), "r"(v)
                   : "memory");
  return old;
}

static inline int compare_swap_word(volatile void *p, int32_t expected, int32_t desired)
{
  int64_t old;
  uint64_t fail;

  __asm__ volatile("1:\n"
                   "  lr.w.aqrl %0, (%2)\n"
                   "  bne %0, %3, 2f\n"
                   "  sc.w.rl %1, %4, (%2)\n"
                   "  bnez %1, 1b\n"
                   "2:\n"
                   : "=&r"(old), "=&r"(fail)
                   : "r"(p), "r"((int64_t)expected), "r"((int64_t)desired)
                   : "memory");
  return old == expected;
}

static inline uint64_t store_conditional_d(volatile uint64_t *p, uint64_t v)
{
  uint64_t fail;

  __asm__ volatile("sc.d %0, %2, (%1)" : "=r"(fail) : "r"(p), "r"(v) : "memory");
  return fail;
}

static inline int64_t load_reserved_d(volatile uint64_t *p)
{
  int64_t v;

  __asm__ volatile("lr.d %0, (%1)" : "=r"(v) : "r"(p) : "memory");
  return v;
}

int main(void)
{
  uint64_t seed = 0x452821e638d01377ull;

  for (uint32_t i = 0; i < CELLS; i++)
    cells[i] = next_random(&seed);

  // EVERY FUNCTION, BOTH SIZES
  for (uint32_t round = 0; round < 24; round++) {
    for (uint32_t f = 0; f < 18; f++) {
      uint32_t index = (round * 7 + f) % CELLS;
      volatile uint64_t *cell = &cells[index];
      uint64_t operand = next_random(&seed);
      uint64_t before = *cell;

      if (round & 1)
        operand = (uint64_t)(int64_t)(int8_t)operand;
      if (f < 9) {
        CHECK((uint64_t)amo_table[f](cell, (int64_t)operand) == before);
        CHECK(*cell == amo_result(f, before, operand));
      } else {
        volatile uint32_t *word = (volatile uint32_t *)cell + (round & 1);
        uint32_t word_before = *word;

        CHECK(amo_table[f](word, (int64_t)operand) == (int32_t)word_before);
        CHECK(*word == amo_result_word(f - 9, word_before, (uint32_t)operand));
      }
    }
    fence_rw_rw();
  }

  // STORE THEN AMO ON THE SAME WORD
  for (uint32_t i = 0; i < 32; i++) {
    volatile uint64_t *cell = &cells[i % CELLS];

    *cell = i * 0x101;
    CHECK(amo_add_d(cell, 3) == (int64_t)(i * 0x101));
    CHECK(*cell == i * 0x101 + 3);
  }

  // RESERVED ADD LOOP
  counter = 0;
  for (uint32_t i = 0; i < 240; i++)
    CHECK(add_reserved(&counter, i) == (uint64_t)i * (i - 1) / 2);
  CHECK(counter == 240ull * 239 / 2);

  // COMPARE AND SWAP, HALF OF THEM FAIL
  volatile uint32_t *slot = (volatile uint32_t *)&cells[3];
  int32_t current = -5;
  *slot = (uint32_t)current;
  for (int32_t i = 0; i < 96; i++) {
    if (i & 1) {
      CHECK(compare_swap_word(slot, current, i));
      current = i;
    } else {
      CHECK(!compare_swap_word(slot, current + 1, i + 1000));
    }
    fence_w_w();
  }

  // CONDITIONAL STORES WITHOUT A RESERVATION
  for (uint32_t i = 0; i < 16; i++) {
    uint64_t before = other_line;

    CHECK(store_conditional_d(&other_line, i) == 1);
    CHECK(other_line == before);
    load_reserved_d(&cells[i]);
    CHECK(store_conditional_d(&other_line, i) == 1);
    CHECK(store_conditional_d(&cells[i], i) == 1);
    fence_r_r();
  }

  return 0;
}
