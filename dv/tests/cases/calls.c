#include "cases.h"

// RECURSION
static NOINLINE int64_t fibonacci(int n) {
  if (n < 2) return n;
  return fibonacci(n - 1) + fibonacci(n - 2);
}

static NOINLINE int is_odd(unsigned n);

static NOINLINE int is_even(unsigned n) {
  if (n == 0) return 1;
  return is_odd(n - 1);
}

static NOINLINE int is_odd(unsigned n) {
  if (n == 0) return 0;
  return is_even(n - 1);
}

// TOWER OF HANOI
struct peg {
  uint8_t disk[16];
  int32_t height;
};

static struct peg pegs[3];
static uint32_t move_count;

static NOINLINE int move_disk(struct peg *from, struct peg *to) {
  uint8_t disk = from->disk[--from->height];
  if (to->height > 0 && to->disk[to->height - 1] < disk) return 1;
  to->disk[to->height++] = disk;
  move_count++;
  return 0;
}

static NOINLINE int hanoi(int n, struct peg *from, struct peg *to, struct peg *via) {
  int errors = 0;
  if (n == 0) return 0;
  errors += hanoi(n - 1, from, via, to);
  errors += move_disk(from, to);
  errors += hanoi(n - 1, via, to, from);
  return errors;
}

// STACK FRAMES PASSED DOWN
static NOINLINE void fill_frame(int32_t *slots, int16_t *halves, int depth) {
  for (int i = 0; i < 4; i++) {
    slots[i] = depth * 10 + i;
    halves[i] = (int16_t)(-depth - i);
  }
}

static NOINLINE int64_t nested_frames(int depth) {
  int32_t slots[4];
  int16_t halves[4];
  int64_t total;

  fill_frame(slots, halves, depth);
  total = depth > 0 ? nested_frames(depth - 1) : 0;
  for (int i = 0; i < 4; i++) total += slots[i] + halves[i];
  return total;
}

// CALLS THROUGH A TABLE
typedef int64_t (*operation_t)(int64_t, int64_t);

static NOINLINE int64_t op_add(int64_t a, int64_t b) { return a + b; }
static NOINLINE int64_t op_sub(int64_t a, int64_t b) { return a - b; }
static NOINLINE int64_t op_mul(int64_t a, int64_t b) { return a * b; }
static NOINLINE int64_t op_xor(int64_t a, int64_t b) { return a ^ b; }

static operation_t const operations[4] = {op_add, op_sub, op_mul, op_xor};

static NOINLINE int64_t run_table(int rounds) {
  int64_t acc = 1;
  uint32_t seed = 7;
  for (int i = 0; i < rounds; i++) {
    uint32_t r = next_random(&seed);
    acc = operations[r >> 30](acc, (int64_t)(r & 0xff) - 100);
  }
  return acc;
}

static NOINLINE int64_t run_switch(int rounds) {
  int64_t acc = 1;
  uint32_t seed = 7;
  for (int i = 0; i < rounds; i++) {
    uint32_t r = next_random(&seed);
    int64_t b = (int64_t)(r & 0xff) - 100;
    switch (r >> 30) {
      case 0: acc = acc + b; break;
      case 1: acc = acc - b; break;
      case 2: acc = acc * b; break;
      default: acc = acc ^ b; break;
    }
  }
  return acc;
}

int main(void) {
  int n = 9;

  if (fibonacci(12) != 144) return 1;
  if (!is_even(60) || !is_odd(41) || is_odd(30)) return 2;

  for (int i = 0; i < n; i++) pegs[0].disk[i] = (uint8_t)(n - i);
  pegs[0].height = n;
  if (hanoi(n, &pegs[0], &pegs[2], &pegs[1]) != 0) return 3;
  if (move_count != (1u << n) - 1) return 4;
  if (pegs[0].height != 0 || pegs[1].height != 0 || pegs[2].height != n) return 5;
  for (int i = 0; i < n; i++)
    if (pegs[2].disk[i] != n - i) return 6;

  // each frame adds 4*10*d + 6 - 4*d - 6 = 36*d
  if (nested_frames(20) != 36 * (20 * 21 / 2)) return 7;

  if (run_table(200) != run_switch(200)) return 8;
  return 0;
}
