#ifndef PROGRAMS_COMMON_H
#define PROGRAMS_COMMON_H

#include <stdint.h>

#define CHECK(cond)        \
  do {                     \
    if (!(cond))           \
      return __LINE__;     \
  } while (0)

static inline uint64_t next_random(uint64_t *state)
{
  uint64_t x = *state;
  x ^= x << 13;
  x ^= x >> 7;
  x ^= x << 17;
  *state = x;
  return x;
}

static inline void fence_rw_rw(void)
{
  __asm__ volatile("fence rw, rw" ::: "memory");
}

static inline void fence_w_w(void)
{
  __asm__ volatile("fence w, w" ::: "memory");
}

static inline void fence_r_r(void)
{
  __asm__ volatile("fence r, r" ::: "memory");
}

#endif
