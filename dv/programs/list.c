#include "common.h"

#define NODES 96

struct node {
  struct node *next;
  uint32_t key;
  int16_t weight;
  uint8_t color;
  int8_t bias;
};

static struct node pool[NODES];
static struct node *free_list;

static struct node *take_node(void)
{
  struct node *n = free_list;

  free_list = n->next;
  return n;
}

static void give_node(struct node *n)
{
  n->next = free_list;
  free_list = n;
}

// Sorted insert, so every insert walks part of the list.
static struct node *insert_sorted(struct node *head, struct node *n)
{
  struct node **link = &head;

  while (*link && (*link)->key < n->key)
    link = &(*link)->next;
  n->next = *link;
  *link = n;
  return head;
}

static struct node *remove_key(struct node *head, uint32_t key, int *found)
{
  struct node **link = &head;

  *found = 0;
  while (*link) {
    if ((*link)->key == key) {
      struct node *victim = *link;

      *link = victim->next;
      give_node(victim);
      *found = 1;
      break;
    }
    link = &(*link)->next;
  }
  return head;
}

static int64_t walk_sum(const struct node *head, uint32_t *count)
{
  int64_t sum = 0;

  *count = 0;
  for (; head; head = head->next) {
    sum += head->weight + head->bias + head->color;
    (*count)++;
  }
  return sum;
}

int main(void)
{
  uint64_t seed = 0x13198a2e03707344ull;
  struct node *head = 0;
  int64_t expected = 0;
  uint32_t live = 0;
  uint32_t count;
  int found;

  // FREE LIST IN SHUFFLED ORDER
  free_list = 0;
  for (uint32_t i = 0; i < NODES; i++)
    give_node(&pool[(i * 37) % NODES]);

  // BUILD
  for (uint32_t i = 0; i < 64; i++) {
    struct node *n = take_node();
    uint64_t r = next_random(&seed);

    n->key = (uint32_t)(r >> 40);
    n->weight = (int16_t)(r >> 8);
    n->color = (uint8_t)r;
    n->bias = (int8_t)(r >> 24);
    expected += n->weight + n->bias + n->color;
    head = insert_sorted(head, n);
    live++;
  }
  CHECK(walk_sum(head, &count) == expected);
  CHECK(count == live);

  // ORDER CHECK
  for (struct node *n = head; n && n->next; n = n->next)
    CHECK(n->key <= n->next->key);

  // CHURN
  for (uint32_t round = 0; round < 24; round++) {
    struct node *n = head;
    uint32_t steps = (uint32_t)(next_random(&seed) % live);

    while (steps--)
      n = n->next;
    expected -= n->weight + n->bias + n->color;
    head = remove_key(head, n->key, &found);
    CHECK(found);
    live--;

    n = take_node();
    n->key = (uint32_t)(next_random(&seed) >> 40);
    n->weight = (int16_t)-round;
    n->color = (uint8_t)(round * 9);
    n->bias = (int8_t)(round - 12);
    expected += n->weight + n->bias + n->color;
    head = insert_sorted(head, n);
    live++;
  }
  CHECK(walk_sum(head, &count) == expected);
  CHECK(count == live);

  // REVERSE IN PLACE
  struct node *reversed = 0;
  while (head) {
    struct node *next = head->next;

    head->next = reversed;
    reversed = head;
    head = next;
  }
  for (struct node *n = reversed; n && n->next; n = n->next)
    CHECK(n->key >= n->next->key);
  CHECK(walk_sum(reversed, &count) == expected);

  return 0;
}
