#include "common.h"

#define SLOTS 128
#define KEYS 80

struct slot {
  uint64_t key;
  int32_t total;
  uint32_t hits;
  int16_t last;
  uint16_t tag;
  int8_t delta;
  uint8_t used;
  uint16_t spare;
};

static struct slot table[SLOTS];
static uint64_t keys[KEYS];

static uint32_t hash_key(uint64_t key)
{
  key ^= key >> 29;
  key *= 0xbf58476d1ce4e5b9ull;
  key ^= key >> 32;
  return (uint32_t)key;
}

static struct slot *find_slot(uint64_t key, int insert)
{
  uint32_t index = hash_key(key) & (SLOTS - 1);

  for (uint32_t probes = 0; probes < SLOTS; probes++) {
    struct slot *s = &table[index];

    if (!s->used) {
      if (!insert)
        return 0;
      s->used = 1;
      s->key = key;
      s->tag = (uint16_t)(key >> 48);
      return s;
    }
    if (s->key == key)
      return s;
    index = (index + 1) & (SLOTS - 1);
  }
  return 0;
}

int main(void)
{
  uint64_t seed = 0xa4093822299f31d0ull;
  int64_t expected_total = 0;
  uint64_t expected_hits = 0;

  for (uint32_t i = 0; i < KEYS; i++) {
    keys[i] = next_random(&seed) | 1;
    CHECK(find_slot(keys[i], 1) != 0);
  }

  // INSERT AND UPDATE
  for (uint32_t round = 0; round < 240; round++) {
    uint64_t r = next_random(&seed);
    uint64_t key = keys[r % KEYS];
    struct slot *s = find_slot(key, 1);
    int8_t delta = (int8_t)(r >> 16);

    CHECK(s != 0);
    s->total += delta;
    s->hits++;
    s->last = (int16_t)(delta * 200);
    s->delta = delta;
    expected_total += delta;
    expected_hits++;
  }

  // SCAN WITH SIGN AND ZERO EXTENSION
  int64_t total = 0;
  uint64_t hits = 0;
  for (uint32_t i = 0; i < SLOTS; i++) {
    const struct slot *s = &table[i];

    if (!s->used)
      continue;
    CHECK(s->tag == (uint16_t)(s->key >> 48));
    CHECK(s->last == (int16_t)(s->delta * 200));
    total += s->total;
    hits += s->hits;
  }
  CHECK(total == expected_total);
  CHECK(hits == expected_hits);

  // LOOKUP, HALF OF THEM ABSENT
  for (uint32_t i = 0; i < 2 * KEYS; i++) {
    uint64_t key = (i & 1) ? keys[i >> 1] : (keys[i >> 1] ^ 1);
    struct slot *s = find_slot(key, 0);

    if (i & 1)
      CHECK(s && s->key == key);
    else
      CHECK(!s);
  }

  // BYTE AND HALF REWRITES
  for (uint32_t i = 0; i < SLOTS; i++) {
    struct slot *s = &table[i];

    s->spare = (uint16_t)(s->hits * 0x1111);
    s->delta = (int8_t)-s->delta;
  }
  for (uint32_t i = 0; i < SLOTS; i++) {
    volatile struct slot *s = &table[i];

    CHECK(s->spare == (uint16_t)(s->hits * 0x1111));
    CHECK((int32_t)s->delta * 200 == -(int32_t)(int16_t)s->last || s->delta == -128);
  }

  return 0;
}
