#include "common.h"

#define RING_SLOTS 16

struct message {
  uint64_t sequence;
  uint32_t length;
  uint16_t kind;
  uint8_t flags;
  uint8_t check;
};

struct ring {
  volatile uint32_t head __attribute__((aligned(64)));
  volatile uint32_t tail __attribute__((aligned(64)));
  volatile struct message slots[RING_SLOTS] __attribute__((aligned(64)));
};

static struct ring ring;

static uint8_t message_check(uint64_t sequence, uint32_t length, uint16_t kind)
{
  return (uint8_t)(sequence ^ (sequence >> 8) ^ length ^ kind ^ (kind >> 8));
}

// Payload first, then a store-store fence, then the tail
static int produce(uint64_t sequence, uint64_t r)
{
  uint32_t tail = ring.tail;
  uint32_t head = ring.head;

  if (tail - head == RING_SLOTS)
    return 0;

  volatile struct message *m = &ring.slots[tail % RING_SLOTS];
  m->sequence = sequence;
  m->length = (uint32_t)(r >> 32);
  m->kind = (uint16_t)r;
  m->flags = (uint8_t)(r >> 16);
  m->check = message_check(sequence, (uint32_t)(r >> 32), (uint16_t)r);
  fence_w_w();
  ring.tail = tail + 1;
  return 1;
}

// Tail first, then a load-load fence, then the payload
static int consume(uint64_t *sequence)
{
  uint32_t head = ring.head;
  uint32_t tail = ring.tail;

  if (head == tail)
    return 0;
  fence_r_r();

  volatile struct message *m = &ring.slots[head % RING_SLOTS];
  uint64_t s = m->sequence;
  if (m->check != message_check(s, m->length, m->kind))
    return -1;
  *sequence = s;
  fence_rw_rw();
  ring.head = head + 1;
  return 1;
}

int main(void)
{
  uint64_t seed = 0xc0ac29b7c97c50ddull;
  uint64_t produced = 0;
  uint64_t consumed = 0;

  ring.head = 0;
  ring.tail = 0;

  for (uint32_t round = 0; round < 80; round++) {
    uint64_t r = next_random(&seed);
    uint32_t puts = r % 7;
    uint32_t gets = (r >> 8) % 7;

    for (uint32_t i = 0; i < puts; i++)
      produced += produce(produced, next_random(&seed));
    for (uint32_t i = 0; i < gets; i++) {
      uint64_t sequence;
      int got = consume(&sequence);

      CHECK(got >= 0);
      if (got) {
        CHECK(sequence == consumed);
        consumed++;
      }
    }
  }

  // DRAIN
  for (;;) {
    uint64_t sequence;
    int got = consume(&sequence);

    CHECK(got >= 0);
    if (!got)
      break;
    CHECK(sequence == consumed);
    consumed++;
  }
  CHECK(consumed == produced);
  CHECK(ring.head == ring.tail);

  return 0;
}
