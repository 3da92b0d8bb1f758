#include "cases.h"

typedef union {
  uint64_t d;
  int64_t sd;
  uint32_t w[2];
  int32_t sw[2];
  uint16_t h[4];
  int16_t sh[4];
  uint8_t b[8];
  int8_t sb[8];
} cell_t;

#define CELLS 48

static cell_t cells[CELLS];

static uint64_t pattern(uint32_t *seed) {
  uint64_t high = next_random(seed);
  return (high << 32) | next_random(seed);
}

static uint64_t byte_of(uint64_t value, int index) { return (value >> (8 * index)) & 0xff; }

// WIDE STORE, NARROW LOADS
static NOINLINE int split_doubleword(cell_t *cell, uint64_t value) {
  uint64_t middle = 0;
  uint64_t unsigned_sum = 0;
  uint64_t expect_unsigned = 0;
  int64_t signed_sum = 0;
  int64_t expect_signed = 0;
  int errors = 0;

  cell->d = value;
  barrier();

  // bytes 3..6 read back one at a time
  for (int k = 6; k >= 3; k--) middle = (middle << 8) | cell->b[k];
  if (middle != ((value >> 24) & 0xffffffffu)) errors++;

  // sums widen every lane to 64 bits, which keeps the signed loads signed
  for (int k = 0; k < 8; k++) {
    signed_sum += cell->sb[k];
    expect_signed += (int8_t)byte_of(value, k);
  }
  for (int k = 0; k < 4; k++) {
    unsigned_sum += cell->h[k];
    signed_sum += cell->sh[k];
    expect_unsigned += (uint16_t)(value >> (16 * k));
    expect_signed += (int16_t)(value >> (16 * k));
  }
  for (int k = 0; k < 2; k++) {
    unsigned_sum += cell->w[k];
    signed_sum += cell->sw[k];
    expect_unsigned += (uint32_t)(value >> (32 * k));
    expect_signed += (int32_t)(value >> (32 * k));
  }
  if (signed_sum != expect_signed || unsigned_sum != expect_unsigned) errors++;
  if (cell->sd != (int64_t)value) errors++;
  return errors;
}

// NARROW STORES, WIDE LOADS
static NOINLINE int merge_narrow(cell_t *cell, uint64_t value, int lane) {
  uint64_t expect;
  int errors = 0;

  cell->d = value;
  expect = value;

  barrier();
  cell->b[lane] = 0x80 | (uint8_t)lane;
  barrier();
  expect = (expect & ~(0xffull << (8 * lane))) | ((uint64_t)(0x80 | lane) << (8 * lane));
  if (cell->d != expect) errors++;

  cell->h[lane & 3] = 0xfedc;
  barrier();
  expect = (expect & ~(0xffffull << (16 * (lane & 3)))) | (0xfedcull << (16 * (lane & 3)));
  if (cell->w[(lane & 3) >> 1] != (uint32_t)(expect >> (32 * ((lane & 3) >> 1)))) errors++;
  if (cell->sh[lane & 3] != -292) errors++;

  cell->sw[lane & 1] = -5;
  barrier();
  expect = (expect & ~(0xffffffffull << (32 * (lane & 1)))) | (0xfffffffbull << (32 * (lane & 1)));
  for (int k = 0; k < 8; k++)
    if (cell->b[k] != byte_of(expect, k)) errors++;
  if (cell->sd != (int64_t)expect) errors++;
  return errors;
}

// STACK LOCALS
static NOINLINE int stack_locals(uint32_t seed) {
  volatile int32_t words[4];
  volatile int64_t doubles[2];
  volatile uint8_t bytes[8];
  volatile int32_t first;
  int32_t start = (int32_t)seed;
  int errors = 0;

  first = start;
  for (int i = 0; i < 4; i++) words[i] = (int32_t)next_random(&seed);
  doubles[0] = words[0] + (int64_t)words[1];
  doubles[1] = words[2] - (int64_t)words[3];
  for (int i = 0; i < 8; i++) bytes[i] = (uint8_t)(words[i >> 1] >> (i & 1 ? 8 : 0));
  for (int i = 0; i < 8; i++)
    if (bytes[i] != (uint8_t)(words[i >> 1] >> (i & 1 ? 8 : 0))) errors++;
  if (doubles[0] - doubles[1] != (int64_t)words[0] + words[1] - words[2] + words[3]) errors++;
  if (first != start) errors++;
  return errors;
}

// INITIAL DATA
static cell_t table[4] = {
    {.d = 0x8091a2b3c4d5e6f7ull},
    {.d = 0x0123456789abcdefull},
    {.d = 0xfffefdfcfbfaf9f8ull},
    {.d = 0x7f00ff8001807e81ull},
};

static NOINLINE int read_table(volatile cell_t *entry) {
  int errors = 0;

  if (entry[0].b[7] != 0x80 || entry[0].b[0] != 0xf7) errors++;
  if (entry[1].h[1] != 0x89ab || entry[1].h[2] != 0x4567) errors++;
  if (entry[2].w[1] != 0xfffefdfcu || entry[2].w[0] != 0xfbfaf9f8u) errors++;
  if (entry[3].b[1] != 0x7e || entry[3].b[2] != 0x80 || entry[3].h[3] != 0x7f00) errors++;
  return errors;
}

// LOADS INTO X0
static NOINLINE void discard_loads(cell_t *cell) {
  __asm__ volatile("ld zero, 0(%0)\n\tlw zero, 4(%0)\n\tlbu zero, 7(%0)" : : "r"(cell) : "memory");
}

int main(void) {
  uint32_t seed = 12345;
  int errors = 0;

  errors += read_table(table);
  for (int round = 0; round < 2; round++) {
    for (int i = 0; i < CELLS; i++) errors += split_doubleword(&cells[i], pattern(&seed));
    for (int i = 0; i < CELLS; i++) errors += merge_narrow(&cells[i], pattern(&seed), i & 7);
  }
  for (int i = 0; i < 16; i++) errors += stack_locals(seed + i);

  // left over from the last merge, every lane ends as -5
  for (int i = 0; i < CELLS; i++) {
    discard_loads(&cells[i]);
    if (cells[i].sw[i & 1] != -5) errors++;
  }
  return errors ? 10 + (errors > 100 ? 100 : errors) : 0;
}
