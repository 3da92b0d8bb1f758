#include "cases.h"

// AMO WRAPPERS
// One wrapper per function, width and ordering, so every encoding appears.
#define AMO(name, op, suffix)                                                   \
  static NOINLINE int64_t name(volatile void *address, int64_t operand) {      \
    int64_t old;                                                                \
    __asm__ volatile(op suffix " %0, %2, (%1)"                                  \
                     : "=r"(old)                                                \
                     : "r"(address), "r"(operand)                               \
                     : "memory");                                               \
    return old;                                                                 \
  }

#define AMO_ORDERS(name, op)  \
  AMO(name##_plain, op, "")   \
  AMO(name##_aq, op, ".aq")   \
  AMO(name##_rl, op, ".rl")   \
  AMO(name##_aqrl, op, ".aqrl")

AMO_ORDERS(add_w, "amoadd.w")
AMO_ORDERS(add_d, "amoadd.d")
AMO_ORDERS(swap_w, "amoswap.w")
AMO_ORDERS(swap_d, "amoswap.d")
AMO_ORDERS(and_w, "amoand.w")
AMO_ORDERS(and_d, "amoand.d")
AMO_ORDERS(or_w, "amoor.w")
AMO_ORDERS(or_d, "amoor.d")
AMO_ORDERS(xor_w, "amoxor.w")
AMO_ORDERS(xor_d, "amoxor.d")
AMO_ORDERS(min_w, "amomin.w")
AMO_ORDERS(min_d, "amomin.d")
AMO_ORDERS(max_w, "amomax.w")
AMO_ORDERS(max_d, "amomax.d")
AMO_ORDERS(minu_w, "amominu.w")
AMO_ORDERS(minu_d, "amominu.d")
AMO_ORDERS(maxu_w, "amomaxu.w")
AMO_ORDERS(maxu_d, "amomaxu.d")

typedef int64_t (*amo_fn)(volatile void *, int64_t);

enum { ADD, SWAP, AND, OR, XOR, MIN, MAX, MINU, MAXU, FUNCTIONS };

static const amo_fn word_amos[FUNCTIONS][4] = {
    {add_w_plain, add_w_aq, add_w_rl, add_w_aqrl},
    {swap_w_plain, swap_w_aq, swap_w_rl, swap_w_aqrl},
    {and_w_plain, and_w_aq, and_w_rl, and_w_aqrl},
    {or_w_plain, or_w_aq, or_w_rl, or_w_aqrl},
    {xor_w_plain, xor_w_aq, xor_w_rl, xor_w_aqrl},
    {min_w_plain, min_w_aq, min_w_rl, min_w_aqrl},
    {max_w_plain, max_w_aq, max_w_rl, max_w_aqrl},
    {minu_w_plain, minu_w_aq, minu_w_rl, minu_w_aqrl},
    {maxu_w_plain, maxu_w_aq, maxu_w_rl, maxu_w_aqrl},
};

static const amo_fn double_amos[FUNCTIONS][4] = {
    {add_d_plain, add_d_aq, add_d_rl, add_d_aqrl},
    {swap_d_plain, swap_d_aq, swap_d_rl, swap_d_aqrl},
    {and_d_plain, and_d_aq, and_d_rl, and_d_aqrl},
    {or_d_plain, or_d_aq, or_d_rl, or_d_aqrl},
    {xor_d_plain, xor_d_aq, xor_d_rl, xor_d_aqrl},
    {min_d_plain, min_d_aq, min_d_rl, min_d_aqrl},
    {max_d_plain, max_d_aq, max_d_rl, max_d_aqrl},
    {minu_d_plain, minu_d_aq, minu_d_rl, minu_d_aqrl},
    {maxu_d_plain, maxu_d_aq, maxu_d_rl, maxu_d_aqrl},
};

// EXPECTED VALUES
static uint64_t expect_double(int function, uint64_t old, uint64_t operand) {
  switch (function) {
    case ADD: return old + operand;
    case SWAP: return operand;
    case AND: return old & operand;
    case OR: return old | operand;
    case XOR: return old ^ operand;
    case MIN: return (int64_t)old < (int64_t)operand ? old : operand;
    case MAX: return (int64_t)old > (int64_t)operand ? old : operand;
    case MINU: return old < operand ? old : operand;
    default: return old > operand ? old : operand;
  }
}

static uint32_t expect_word(int function, uint32_t old, uint32_t operand) {
  switch (function) {
    case ADD: return old + operand;
    case SWAP: return operand;
    case AND: return old & operand;
    case OR: return old | operand;
    case XOR: return old ^ operand;
    case MIN: return (int32_t)old < (int32_t)operand ? old : operand;
    case MAX: return (int32_t)old > (int32_t)operand ? old : operand;
    case MINU: return old < operand ? old : operand;
    default: return old > operand ? old : operand;
  }
}

// Operands around the sign and width limits, then pseudo-random ones.
static const uint64_t edges[] = {
    0x0000000000000000ull, 0x0000000000000001ull, 0xffffffffffffffffull, 0x000000007fffffffull,
    0xffffffff80000000ull, 0x8000000000000000ull, 0x7fffffffffffffffull, 0x00000000ffffffffull,
};

#define EDGES (sizeof edges / sizeof edges[0])
#define SLOTS 24

static uint64_t slots[SLOTS];

// SWEEP
// Every function, width and ordering on rotating slots, with the old value
// and the memory after the AMO checked from C.
static NOINLINE int sweep(uint32_t *state) {
  int errors = 0;
  int slot = 0;
  for (int function = 0; function < FUNCTIONS; function++) {
    for (int order = 0; order < 4; order++) {
      for (int pass = 0; pass < 3; pass++) {
        uint64_t old = pass == 2 ? ((uint64_t)next_random(state) << 32) | next_random(state)
                                 : edges[(function + order + pass * 3) % EDGES];
        uint64_t operand = pass == 2 ? ((uint64_t)next_random(state) << 32) | next_random(state)
                                     : edges[(function * 3 + order + pass) % EDGES];
        uint64_t *cell = &slots[slot];
        slot = (slot + 1) % SLOTS;

        // double
        *cell = old;
        barrier();
        if ((uint64_t)double_amos[function][order](cell, (int64_t)operand) != old) errors++;
        barrier();
        if (*cell != expect_double(function, old, operand)) errors++;

        // word in the low half, then in the high half
        for (int half = 0; half < 2; half++) {
          uint32_t *word = (uint32_t *)cell + half;
          uint32_t before = (uint32_t)(old >> (half * 32));
          uint32_t other = ((uint32_t *)cell)[1 - half];
          *word = before;
          barrier();
          if (word_amos[function][order](word, (int64_t)operand) != (int64_t)(int32_t)before) errors++;
          barrier();
          if (*word != expect_word(function, before, (uint32_t)operand)) errors++;
          if (((uint32_t *)cell)[1 - half] != other) errors++;
        }
      }
    }
  }
  return errors;
}

// COUNTERS AND FLAGS
// Shared-counter and bitmap idioms, with the result of one AMO feeding the
// operand of the next and AMOs whose result goes to x0.
static uint64_t counter;
static uint32_t flags[4];
static int64_t extremes[2];

static NOINLINE int counters(uint32_t *state) {
  int errors = 0;
  uint64_t sum = 0;
  counter = 0;
  flags[0] = flags[1] = flags[2] = flags[3] = 0;
  extremes[0] = INT64_MAX;
  extremes[1] = INT64_MIN;
  barrier();
  for (int index = 0; index < 40; index++) {
    int64_t value = (int64_t)(((uint64_t)next_random(state) << 32) | next_random(state));
    uint32_t bit = 1u << (next_random(state) % 32);
    if ((uint64_t)add_d_aqrl(&counter, index) != sum) errors++;
    sum += index;
    or_w_rl(&flags[index % 4], bit);
    if (index % 3 == 0) and_w_aq(&flags[(index + 1) % 4], ~bit);
    min_d_plain(&extremes[0], value);
    max_d_plain(&extremes[1], value);
    __asm__ volatile("amoadd.d zero, %1, (%0)" : : "r"(&counter), "r"((int64_t)0) : "memory");
    __asm__ volatile("amoxor.w.aqrl zero, %1, (%0)" : : "r"(&flags[3]), "r"(bit) : "memory");
  }
  barrier();
  if (counter != sum) errors++;
  if (extremes[0] > extremes[1]) errors++;
  return errors;
}

// SPIN LOCK
// A test-and-set lock taken with amoswap.w.aq and released with amoswap.w.rl.
static uint32_t lock;
static int64_t guarded[8];

static NOINLINE int locked_updates(void) {
  int errors = 0;
  lock = 0;
  barrier();
  for (int round = 0; round < 24; round++) {
    if (swap_w_aq(&lock, 1) != 0) errors++;
    guarded[round % 8] += round;
    if (swap_w_aq(&lock, 1) != 1) errors++;
    __asm__ volatile("amoswap.w.rl zero, zero, (%0)" : : "r"(&lock) : "memory");
  }
  barrier();
  if (lock != 0) errors++;
  return errors;
}

int main(void) {
  uint32_t state = 0x2468ace1u;
  int errors = 0;
  errors += sweep(&state);
  errors += counters(&state);
  errors += locked_updates();
  return errors;
}
