#include "cases.h"

struct node {
  struct node *next;
  int64_t value;
  int32_t key;
  uint16_t visits;
  uint8_t tag;
  int8_t delta;
};

#define NODES 96

static struct node pool[NODES];
static struct node *head;

// SORTED INSERT
static NOINLINE void insert_sorted(struct node *item) {
  struct node **link = &head;
  while (*link && (*link)->key < item->key) link = &(*link)->next;
  item->next = *link;
  *link = item;
}

// WALKS
static NOINLINE int count_sorted(const struct node *item, int ascending) {
  int count = 0;
  for (; item; item = item->next) {
    if (item->next && (ascending ? item->key > item->next->key : item->key < item->next->key)) return -1;
    count++;
  }
  return count;
}

static NOINLINE int64_t visit_all(struct node *item) {
  int64_t total = 0;
  for (; item; item = item->next) {
    item->visits++;
    total += item->value + item->delta;
  }
  return total;
}

static NOINLINE struct node *reverse(struct node *item) {
  struct node *previous = 0;
  while (item) {
    struct node *next = item->next;
    item->next = previous;
    previous = item;
    item = next;
  }
  return previous;
}

// REMOVAL
static NOINLINE int remove_tagged(struct node **link, uint8_t mask) {
  int removed = 0;
  while (*link) {
    if ((*link)->tag & mask) {
      *link = (*link)->next;
      removed++;
    } else {
      link = &(*link)->next;
    }
  }
  return removed;
}

int main(void) {
  uint32_t seed = 99;
  int64_t expect_all = 0;
  int64_t expect_kept = 0;
  int expect_removed = 0;

  for (int i = 0; i < NODES; i++) {
    uint32_t r = next_random(&seed);
    struct node *item = &pool[i];
    item->key = (int32_t)(r >> 8) - (1 << 23);
    item->value = (int64_t)item->key * 1000 + i;
    item->tag = (uint8_t)r;
    item->delta = (int8_t)(r >> 4);
    insert_sorted(item);
    expect_all += item->value + item->delta;
    if (item->tag & 0x21) {
      expect_removed++;
    } else {
      expect_kept += item->value + item->delta;
    }
  }

  if (count_sorted(head, 1) != NODES) return 1;
  if (visit_all(head) != expect_all) return 2;
  head = reverse(head);
  if (count_sorted(head, 0) != NODES) return 3;
  if (visit_all(head) != expect_all) return 4;
  if (remove_tagged(&head, 0x21) != expect_removed) return 5;
  if (count_sorted(head, 0) != NODES - expect_removed) return 6;
  if (visit_all(head) != expect_kept) return 7;

  for (int i = 0; i < NODES; i++) {
    int expect_visits = (pool[i].tag & 0x21) ? 2 : 3;
    if (pool[i].visits != expect_visits) return 8;
  }
  return 0;
}
