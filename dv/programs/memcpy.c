#include "common.h"

#define BUFFER_BYTES 192

static uint8_t source[BUFFER_BYTES] __attribute__((aligned(64)));
static uint8_t destination[BUFFER_BYTES] __attribute__((aligned(64)));

static const uint8_t dst_offsets[] = {0, 1, 3, 4, 6, 7};
static const uint32_t lengths[] = {1, 7, 20, 67};

static void copy_bytes(uint8_t *dst, const uint8_t *src, uint32_t n)
{
  for (uint32_t i = 0; i < n; i++)
    dst[i] = src[i];
}

// Co-aligned pointers move doublewords, words or halves after a byte head.
static void copy_memory(uint8_t *dst, const uint8_t *src, uint32_t n)
{
  uintptr_t skew = (uintptr_t)dst ^ (uintptr_t)src;

  if ((skew & 7) == 0) {
    while (n && ((uintptr_t)dst & 7)) {
      *dst++ = *src++;
      n--;
    }
    for (; n >= 8; n -= 8, dst += 8, src += 8)
      *(uint64_t *)dst = *(const uint64_t *)src;
  } else if ((skew & 3) == 0) {
    while (n && ((uintptr_t)dst & 3)) {
      *dst++ = *src++;
      n--;
    }
    for (; n >= 4; n -= 4, dst += 4, src += 4)
      *(uint32_t *)dst = *(const uint32_t *)src;
  } else if ((skew & 1) == 0) {
    if (n && ((uintptr_t)dst & 1)) {
      *dst++ = *src++;
      n--;
    }
    for (; n >= 2; n -= 2, dst += 2, src += 2)
      *(uint16_t *)dst = *(const uint16_t *)src;
  }
  copy_bytes(dst, src, n);
}

static void set_memory(uint8_t *dst, uint8_t value, uint32_t n)
{
  uint64_t pattern = value * 0x0101010101010101ull;

  while (n && ((uintptr_t)dst & 7)) {
    *dst++ = value;
    n--;
  }
  for (; n >= 8; n -= 8, dst += 8)
    *(uint64_t *)dst = pattern;
  if (n >= 4) {
    *(uint32_t *)dst = (uint32_t)pattern;
    dst += 4;
    n -= 4;
  }
  while (n--)
    *dst++ = value;
}

// Sum of a region read as doublewords where aligned, so the check adds few loads.
static uint64_t region_sum(const uint8_t *p, uint32_t n)
{
  uint64_t sum = 0;

  while (n && ((uintptr_t)p & 7)) {
    sum = sum * 31 + *p++;
    n--;
  }
  for (; n >= 8; n -= 8, p += 8)
    sum = sum * 31 + *(const uint64_t *)p;
  while (n--)
    sum = sum * 31 + *p++;
  return sum;
}

int main(void)
{
  uint64_t seed = 0x243f6a8885a308d3ull;

  for (uint32_t i = 0; i < BUFFER_BYTES; i += 8)
    *(uint64_t *)&source[i] = next_random(&seed);

  // COPY SWEEP
  for (uint32_t s = 0; s < 8; s++) {
    for (uint32_t d = 0; d < sizeof(dst_offsets); d++) {
      uint32_t n = lengths[(s + d) % 4];
      uint8_t *dst = destination + dst_offsets[d] + 56 * (s & 1);

      copy_memory(dst, source + s, n);
      for (uint32_t i = 0; i < n; i++)
        CHECK(dst[i] == source[s + i]);
    }
  }

  // FILL SWEEP
  for (uint32_t d = 0; d < 16; d++) {
    uint32_t n = 3 + 9 * d;
    uint8_t value = (uint8_t)(0x11 * d + 5);

    set_memory(destination + d, value, n);
    for (uint32_t i = 0; i < n; i += 5)
      CHECK(destination[d + i] == value);
    CHECK(region_sum(destination + d, n) != 0);
  }

  // OVERLAPPING BACKWARD MOVE
  copy_memory(destination, source, 128);
  for (int32_t i = 127; i >= 0; i--)
    destination[i + 5] = destination[i];
  for (uint32_t i = 0; i < 128; i++)
    CHECK(destination[i + 5] == source[i]);

  return 0;
}
