#include "cases.h"

// STRING ROUTINES
static NOINLINE size_t string_length(const char *text) {
  const char *end = text;
  while (*end) end++;
  return (size_t)(end - text);
}

static NOINLINE char *string_copy(char *to, const char *from) {
  char *out = to;
  while ((*out++ = *from++) != 0) {
  }
  return to;
}

static NOINLINE int string_compare(const char *left, const char *right) {
  while (*left && *left == *right) {
    left++;
    right++;
  }
  return (int)(signed char)*left - (int)(signed char)*right;
}

static NOINLINE void string_reverse(char *text) {
  size_t length = string_length(text);
  for (size_t i = 0; i < length / 2; i++) {
    char swap = text[i];
    text[i] = text[length - 1 - i];
    text[length - 1 - i] = swap;
  }
}

// MEMORY ROUTINES
// Copies a doubleword at a time only when both pointers share an alignment,
// so no access crosses a doubleword.
static NOINLINE void *memory_copy(void *to, const void *from, size_t count) {
  uint8_t *out = to;
  const uint8_t *in = from;
  if ((((uintptr_t)out ^ (uintptr_t)in) & 7) == 0) {
    while (count && ((uintptr_t)out & 7)) {
      *out++ = *in++;
      count--;
    }
    while (count >= 8) {
      *(uint64_t *)out = *(const uint64_t *)in;
      out += 8;
      in += 8;
      count -= 8;
    }
  } else if ((((uintptr_t)out ^ (uintptr_t)in) & 1) == 0) {
    while (count && ((uintptr_t)out & 1)) {
      *out++ = *in++;
      count--;
    }
    while (count >= 2) {
      *(uint16_t *)out = *(const uint16_t *)in;
      out += 2;
      in += 2;
      count -= 2;
    }
  }
  while (count--) *out++ = *in++;
  return to;
}

static NOINLINE void *memory_move(void *to, const void *from, size_t count) {
  uint8_t *out = to;
  const uint8_t *in = from;
  if (out <= in || out >= in + count) return memory_copy(to, from, count);
  while (count--) out[count] = in[count];
  return to;
}

static NOINLINE void memory_set(void *to, uint8_t value, size_t count) {
  uint8_t *out = to;
  uint32_t fill = value * 0x01010101u;
  while (count && ((uintptr_t)out & 3)) {
    *out++ = value;
    count--;
  }
  while (count >= 4) {
    *(uint32_t *)out = fill;
    out += 4;
    count -= 4;
  }
  while (count--) *out++ = value;
}

// DECIMAL CONVERSION
static NOINLINE char *format_decimal(char *out, int64_t value) {
  char digits[24];
  int count = 0;
  uint64_t magnitude = value < 0 ? -(uint64_t)value : (uint64_t)value;
  do {
    digits[count++] = (char)('0' + magnitude % 10);
    magnitude /= 10;
  } while (magnitude);
  if (value < 0) *out++ = '-';
  while (count) *out++ = digits[--count];
  *out = 0;
  return out;
}

static NOINLINE int64_t parse_decimal(const char *text) {
  int negative = *text == '-';
  uint64_t magnitude = 0;
  if (negative) text++;
  while (*text >= '0' && *text <= '9') magnitude = magnitude * 10 + (uint64_t)(*text++ - '0');
  return negative ? -(int64_t)magnitude : (int64_t)magnitude;
}

static const char greeting[] = "load store unit, two threads, out of order";

static uint64_t source_buffer[32];
static uint64_t target_buffer[40];
static char text[128];

int main(void) {
  uint8_t *source = (uint8_t *)source_buffer;
  uint8_t *target = (uint8_t *)target_buffer;
  uint32_t seed = 5;
  char *cursor;

  // COPY AND COMPARE
  string_copy(text, greeting);
  if (string_length(text) != sizeof(greeting) - 1) return 1;
  if (string_compare(text, greeting) != 0) return 2;
  string_reverse(text);
  if (text[0] != 'r' || string_compare(text, greeting) <= 0) return 3;
  string_reverse(text);
  if (string_compare(text, greeting) != 0) return 4;
  text[5] = 'S';
  if (string_compare(text, greeting) >= 0) return 5;

  // COPIES AT EVERY ALIGNMENT
  for (int i = 0; i < 256; i++) source[i] = (uint8_t)next_random(&seed);
  for (int offset = 0; offset < 8; offset++) {
    memory_set(target, 0xa5, sizeof(target_buffer));
    memory_copy(target + offset, source + 3, 90);
    for (int i = 0; i < 90; i++)
      if (target[offset + i] != source[3 + i]) return 6;
    if (offset > 0 && target[offset - 1] != 0xa5) return 7;
    if (target[offset + 90] != 0xa5) return 8;
  }

  // OVERLAPPING MOVE
  memory_copy(target, source, 128);
  memory_move(target + 5, target, 100);
  for (int i = 0; i < 100; i++)
    if (target[5 + i] != source[i]) return 9;
  memory_move(target, target + 5, 100);
  for (int i = 0; i < 100; i++)
    if (target[i] != source[i]) return 10;

  // NUMBER TEXT ROUND TRIP
  for (int i = 0; i < 24; i++) {
    int64_t value = (int64_t)(((uint64_t)next_random(&seed) << 32) | next_random(&seed)) >> (i * 2);
    cursor = format_decimal(text, value);
    if ((size_t)(cursor - text) != string_length(text)) return 11;
    if (parse_decimal(text) != value) return 12;
  }
  return 0;
}
