#include "cases.h"

// LR/SC PRIMITIVES
// Nothing but the branch lies between an LR and its SC, and every SC names
// the address of the LR before it.
static NOINLINE int64_t fetch_add_d(volatile int64_t *address, int64_t increment) {
  int64_t old;
  int64_t fail;
  __asm__ volatile(
      "1: lr.d %0, (%2)\n"
      "   add %1, %0, %3\n"
      "   sc.d %1, %1, (%2)\n"
      "   bnez %1, 1b\n"
      : "=&r"(old), "=&r"(fail)
      : "r"(address), "r"(increment)
      : "memory");
  return old;
}

static NOINLINE int32_t fetch_add_w_aqrl(volatile int32_t *address, int32_t increment) {
  int32_t old;
  int32_t fail;
  __asm__ volatile(
      "1: lr.w.aq %0, (%2)\n"
      "   addw %1, %0, %3\n"
      "   sc.w.rl %1, %1, (%2)\n"
      "   bnez %1, 1b\n"
      : "=&r"(old), "=&r"(fail)
      : "r"(address), "r"(increment)
      : "memory");
  return old;
}

// Returns the value seen. The LR is left without an SC when it differs.
static NOINLINE int64_t compare_swap_d(volatile int64_t *address, int64_t expected, int64_t desired) {
  int64_t seen;
  int64_t fail;
  __asm__ volatile(
      "1: lr.d.aqrl %0, (%2)\n"
      "   bne %0, %3, 2f\n"
      "   sc.d.aqrl %1, %4, (%2)\n"
      "   bnez %1, 1b\n"
      "2:\n"
      : "=&r"(seen), "=&r"(fail)
      : "r"(address), "r"(expected), "r"(desired)
      : "memory");
  return seen;
}

static NOINLINE int32_t compare_swap_w(volatile int32_t *address, int32_t expected, int32_t desired) {
  int32_t seen;
  int32_t fail;
  __asm__ volatile(
      "1: lr.w %0, (%2)\n"
      "   bne %0, %3, 2f\n"
      "   sc.w.aq %1, %4, (%2)\n"
      "   bnez %1, 1b\n"
      "2:\n"
      : "=&r"(seen), "=&r"(fail)
      : "r"(address), "r"(expected), "r"(desired)
      : "memory");
  return seen;
}

// An SC right after a successful SC has no reservation and must fail.
static NOINLINE int second_sc(volatile int64_t *address, int64_t value) {
  int64_t old;
  int64_t first;
  int64_t second;
  __asm__ volatile(
      "lr.d.aq %0, (%3)\n"
      "sc.d %1, %4, (%3)\n"
      "sc.d.rl %2, %4, (%3)\n"
      : "=&r"(old), "=&r"(first), "=&r"(second)
      : "r"(address), "r"(value)
      : "memory");
  (void)old;
  return first == 0 && second == 1;
}

// COUNTERS
static int64_t wide_counter;
static int32_t narrow_counters[4];

static NOINLINE int counting(void) {
  int errors = 0;
  int64_t total = 0;
  wide_counter = -5;
  for (int index = 0; index < 4; index++) narrow_counters[index] = 0x7ffffff0 - index;
  barrier();
  for (int index = 0; index < 32; index++) {
    if (fetch_add_d(&wide_counter, index * 3 - 7) != total - 5) errors++;
    total += index * 3 - 7;
    fetch_add_w_aqrl(&narrow_counters[index % 4], 5);
  }
  barrier();
  if (wide_counter != total - 5) errors++;
  // the word counters wrapped past the largest int32_t
  for (int index = 0; index < 4; index++) {
    if (narrow_counters[index] != (int32_t)(0x7ffffff0u - (uint32_t)index + 40u)) errors++;
  }
  return errors;
}

// LOCK-FREE STACK
// Push and pop on a linked stack whose head moves by compare and swap.
struct item {
  struct item *next;
  int64_t value;
};

#define ITEMS 24

static struct item items[ITEMS];
static struct item *volatile top;

static NOINLINE void push(struct item *item) {
  for (;;) {
    struct item *head = top;
    item->next = head;
    if (compare_swap_d((volatile int64_t *)&top, (int64_t)head, (int64_t)item) == (int64_t)head) return;
  }
}

static NOINLINE struct item *pop(void) {
  for (;;) {
    struct item *head = top;
    if (!head) return 0;
    if (compare_swap_d((volatile int64_t *)&top, (int64_t)head, (int64_t)head->next) == (int64_t)head) return head;
  }
}

static NOINLINE int stack(uint32_t *state) {
  int errors = 0;
  int64_t pushed = 0;
  int64_t popped = 0;
  top = 0;
  for (int index = 0; index < ITEMS; index++) {
    items[index].value = (int64_t)next_random(state) - 0x40000000;
    pushed += items[index].value;
    push(&items[index]);
    if (index % 3 == 2) {
      struct item *item = pop();
      if (item != &items[index]) errors++;
      popped += item->value;
      push(item);
      popped -= item->value;
    }
  }
  for (int index = ITEMS - 1; index >= 0; index--) {
    struct item *item = pop();
    if (item != &items[index]) errors++;
    if (item) popped += item->value;
  }
  if (pop() != 0) errors++;
  if (pushed != popped) errors++;
  return errors;
}

// FLAGS AND FAILURES
// Word compare and swap on both halves of a doubleword, misses that leave an
// LR without an SC, and SCs with no reservation left.
static int32_t pairs[8];
static int64_t spare[4];

static NOINLINE int flags(void) {
  int errors = 0;
  for (int index = 0; index < 8; index++) pairs[index] = index * 11 - 30;
  for (int index = 0; index < 4; index++) spare[index] = index;
  barrier();
  for (int round = 0; round < 16; round++) {
    int slot = round % 8;
    int32_t now = pairs[slot];
    if (compare_swap_w(&pairs[slot], now, now ^ 0x55) != now) errors++;
    if (compare_swap_w(&pairs[slot], now, 0) != (now ^ 0x55)) errors++;
    if (!second_sc(&spare[round % 4], round)) errors++;
  }
  barrier();
  for (int index = 0; index < 4; index++) {
    if (spare[index] != 12 + index) errors++;
  }
  return errors;
}

int main(void) {
  uint32_t state = 0x13579bdfu;
  int errors = 0;
  errors += counting();
  errors += stack(&state);
  errors += flags();
  return errors;
}
