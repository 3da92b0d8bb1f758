#include "cases.h"

struct slot {
  uint32_t key;
  uint16_t count;
  int16_t last;
};

#define SLOTS 128
#define INSERTS 300
#define KEY_RANGE 90

static struct slot table[SLOTS];
static uint32_t reference[KEY_RANGE];

// OPEN ADDRESSING
static NOINLINE struct slot *find_slot(uint32_t key) {
  uint32_t index = (key * 2654435761u) >> 25;
  while (table[index].key != 0 && table[index].key != key) index = (index + 1) & (SLOTS - 1);
  return &table[index];
}

static NOINLINE void add_key(uint32_t key, int16_t stamp) {
  struct slot *slot = find_slot(key);
  slot->key = key;
  slot->count++;
  slot->last = stamp;
}

// CHECKS
static NOINLINE int check_counts(void) {
  int used = 0;
  for (uint32_t value = 0; value < KEY_RANGE; value++) {
    struct slot *slot = find_slot(value * 7919u + 1u);
    if (reference[value] == 0) {
      if (slot->key != 0) return -1;
      continue;
    }
    if (slot->count != reference[value]) return -1;
    used++;
  }
  return used;
}

static NOINLINE uint64_t total_keys(void) {
  uint64_t total = 0;
  for (int i = 0; i < SLOTS; i++) total += (uint64_t)table[i].key * table[i].count;
  return total;
}

int main(void) {
  uint32_t seed = 77;
  uint64_t expect_total = 0;
  int expect_used = 0;

  for (int i = 0; i < INSERTS; i++) {
    uint32_t value = (next_random(&seed) >> 16) % KEY_RANGE;
    add_key(value * 7919u + 1u, (int16_t)-i);
    reference[value]++;
    expect_total += value * 7919u + 1u;
  }
  for (int value = 0; value < KEY_RANGE; value++) expect_used += reference[value] != 0;

  if (check_counts() != expect_used) return 1;
  if (total_keys() != expect_total) return 2;
  for (int i = 0; i < SLOTS; i++)
    if (table[i].key != 0 && (table[i].last > 0 || table[i].last <= -INSERTS)) return 3;
  return 0;
}
