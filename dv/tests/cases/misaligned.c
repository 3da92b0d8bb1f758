#include "cases.h"

// GCC turns an unaligned C access into byte accesses on this target, so the
// word-crossing accesses are written out as single instructions.
static inline uint64_t load_d(const uint8_t *address) {
  uint64_t value;
  __asm__ volatile("ld %0, 0(%1)" : "=r"(value) : "r"(address) : "memory");
  return value;
}

static inline int64_t load_w(const uint8_t *address) {
  int64_t value;
  __asm__ volatile("lw %0, 0(%1)" : "=r"(value) : "r"(address) : "memory");
  return value;
}

static inline uint64_t load_wu(const uint8_t *address) {
  uint64_t value;
  __asm__ volatile("lwu %0, 0(%1)" : "=r"(value) : "r"(address) : "memory");
  return value;
}

static inline int64_t load_h(const uint8_t *address) {
  int64_t value;
  __asm__ volatile("lh %0, 0(%1)" : "=r"(value) : "r"(address) : "memory");
  return value;
}

static inline uint64_t load_hu(const uint8_t *address) {
  uint64_t value;
  __asm__ volatile("lhu %0, 0(%1)" : "=r"(value) : "r"(address) : "memory");
  return value;
}

static inline void store_d(uint8_t *address, uint64_t value) {
  __asm__ volatile("sd %1, 0(%0)" : : "r"(address), "r"(value) : "memory");
}

static inline void store_w(uint8_t *address, uint64_t value) {
  __asm__ volatile("sw %1, 0(%0)" : : "r"(address), "r"(value) : "memory");
}

static inline void store_h(uint8_t *address, uint64_t value) {
  __asm__ volatile("sh %1, 0(%0)" : : "r"(address), "r"(value) : "memory");
}

// The buffer spans two pages, so accesses around its middle cross a page.
#define PAGE 4096
static uint8_t buffer[2 * PAGE] __attribute__((aligned(PAGE)));

static uint64_t pattern(uint32_t *seed) {
  uint64_t high = next_random(seed);
  return (high << 32) | next_random(seed);
}

static uint64_t bytes_at(const uint8_t *address, int count) {
  uint64_t value = 0;
  for (int k = count - 1; k >= 0; k--) value = (value << 8) | address[k];
  return value;
}

// PACKED RECORDS
// tag at 0, key at 1, count at 9, sum at 11: 15 bytes, so most fields cross a word.
#define RECORD 15
#define RECORDS 24

static NOINLINE void fill_records(uint8_t *base, uint32_t *seed) {
  for (int i = 0; i < RECORDS; i++) {
    uint8_t *record = base + i * RECORD;
    uint64_t key = pattern(seed);
    record[0] = (uint8_t)i;
    store_d(record + 1, key);
    store_h(record + 9, (uint16_t)(0x8000 | i));
    store_w(record + 11, (uint32_t)(key >> 16) | 0x80000000u);
  }
}

static NOINLINE int check_records(const uint8_t *base) {
  int errors = 0;
  for (int i = 0; i < RECORDS; i++) {
    const uint8_t *record = base + i * RECORD;
    uint64_t key = load_d(record + 1);
    barrier();
    if (record[0] != (uint8_t)i) errors++;
    if (key != bytes_at(record + 1, 8)) errors++;
    if (load_h(record + 9) != (int16_t)(0x8000 | i)) errors++;
    if (load_hu(record + 9) != (uint64_t)(0x8000 | i)) errors++;
    if (load_w(record + 11) != (int32_t)((uint32_t)(key >> 16) | 0x80000000u)) errors++;
    if (load_wu(record + 11) != ((uint32_t)(key >> 16) | 0x80000000u)) errors++;
  }
  return errors;
}

// COPY AT ODD OFFSETS
// Eight bytes at a time from any source offset to any destination offset,
// then the tail byte by byte, as a memcpy for unaligned buffers does.
static NOINLINE void copy_bytes(uint8_t *destination, const uint8_t *source, int count) {
  int done = 0;
  for (; done + 8 <= count; done += 8) store_d(destination + done, load_d(source + done));
  for (; done < count; done++) destination[done] = source[done];
}

static NOINLINE int check_copy(uint8_t *base, int source_offset, int destination_offset, int count,
                               uint32_t *seed) {
  uint8_t *source = base + source_offset;
  uint8_t *destination = base + 256 + destination_offset;
  int errors = 0;
  for (int k = 0; k < count + 16; k++) source[k] = (uint8_t)next_random(seed);
  copy_bytes(destination, source, count);
  barrier();
  for (int k = 0; k < count; k++) {
    if (destination[k] != source[k]) errors++;
  }
  return errors;
}

// ACROSS THE PAGE
static NOINLINE int check_page_edge(uint8_t *edge, uint32_t *seed) {
  int errors = 0;
  for (int offset = 1; offset < 8; offset++) {
    uint64_t value = pattern(seed);
    uint8_t *address = edge - offset;
    store_d(address, value);
    barrier();
    if (load_d(address) != value) errors++;
    if (load_wu(edge - 2) != bytes_at(edge - 2, 4)) errors++;
    if (load_h(edge - 1) != (int16_t)bytes_at(edge - 1, 2)) errors++;
    store_w(edge - 3, value >> 8);
    barrier();
    if (bytes_at(edge - 3, 4) != (uint32_t)(value >> 8)) errors++;
    store_h(edge - 1, value >> 40);
    barrier();
    if (load_hu(edge - 1) != ((value >> 40) & 0xffff)) errors++;
    if (load_d(edge - 4) != bytes_at(edge - 4, 8)) errors++;
  }
  return errors;
}

int main(void) {
  uint32_t seed = 2024;
  int errors = 0;

  // one aligned store on each page, so both pages are in use from the start
  store_d(buffer, 0);
  store_d(buffer + PAGE, 0);

  fill_records(buffer + 3, &seed);
  errors += check_records(buffer + 3);
  fill_records(buffer + 1, &seed);
  errors += check_records(buffer + 1);

  for (int source_offset = 0; source_offset < 8; source_offset += 3) {
    for (int destination_offset = 1; destination_offset < 8; destination_offset += 2) {
      errors += check_copy(buffer + 512, source_offset, destination_offset, 37, &seed);
    }
  }

  errors += check_page_edge(buffer + PAGE, &seed);
  return errors ? 10 + (errors > 100 ? 100 : errors) : 0;
}
