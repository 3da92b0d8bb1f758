#ifndef CASES_H
#define CASES_H

#include <stddef.h>
#include <stdint.h>

#define NOINLINE __attribute__((noinline))

// Memory values are reloaded after a barrier. Plain accesses with a barrier
// are used where volatile would stop GCC from folding the sign extension into
// the load (it emits lbu and two shifts for a volatile int8_t).
#define barrier() __asm__ volatile("" : : : "memory")

int main(void);

static inline uint32_t next_random(uint32_t *state) {
  *state = *state * 1664525u + 1013904223u;
  return *state;
}

#endif
