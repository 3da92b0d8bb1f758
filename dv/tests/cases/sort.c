#include "cases.h"

#define WORDS 80
#define HALVES 48
#define DOUBLES 40
#define BYTES 128

static int32_t words[WORDS];
static int16_t halves[HALVES];
static uint64_t doubles[DOUBLES];
static uint8_t bytes[BYTES];
static uint16_t histogram[256];

// QUICKSORT ON WORDS
static NOINLINE void quicksort(int32_t *data, int low, int high) {
  while (low < high) {
    int32_t pivot = data[(low + high) / 2];
    int i = low;
    int j = high;
    while (i <= j) {
      while (data[i] < pivot) i++;
      while (data[j] > pivot) j--;
      if (i <= j) {
        int32_t swap = data[i];
        data[i++] = data[j];
        data[j--] = swap;
      }
    }
    // recurse into the smaller part to bound the stack depth
    if (j - low < high - i) {
      quicksort(data, low, j);
      low = i;
    } else {
      quicksort(data, i, high);
      high = j;
    }
  }
}

// INSERTION SORT ON HALFWORDS
static NOINLINE void insertion_sort(int16_t *data, int count) {
  for (int i = 1; i < count; i++) {
    int16_t item = data[i];
    int j = i - 1;
    while (j >= 0 && data[j] > item) {
      data[j + 1] = data[j];
      j--;
    }
    data[j + 1] = item;
  }
}

// SHELL SORT ON DOUBLEWORDS
static NOINLINE void shell_sort(uint64_t *data, int count) {
  for (int gap = count / 2; gap > 0; gap /= 2) {
    for (int i = gap; i < count; i++) {
      uint64_t item = data[i];
      int j = i;
      for (; j >= gap && data[j - gap] > item; j -= gap) data[j] = data[j - gap];
      data[j] = item;
    }
  }
}

// COUNTING SORT ON BYTES
static NOINLINE void counting_sort(uint8_t *data, int count) {
  int out = 0;
  for (int i = 0; i < count; i++) histogram[data[i]]++;
  for (int value = 0; value < 256; value++)
    for (int n = histogram[value]; n > 0; n--) data[out++] = (uint8_t)value;
}

int main(void) {
  uint32_t seed = 2024;
  int64_t sum_words = 0;
  int64_t sum_halves = 0;
  uint64_t sum_doubles = 0;
  uint32_t sum_bytes = 0;

  for (int i = 0; i < WORDS; i++) sum_words += words[i] = (int32_t)next_random(&seed);
  for (int i = 0; i < HALVES; i++) sum_halves += halves[i] = (int16_t)(next_random(&seed) >> 16);
  for (int i = 0; i < DOUBLES; i++) {
    uint64_t high = next_random(&seed);
    sum_doubles += doubles[i] = (high << 32) | next_random(&seed);
  }
  for (int i = 0; i < BYTES; i++) sum_bytes += bytes[i] = (uint8_t)(next_random(&seed) >> 24);

  quicksort(words, 0, WORDS - 1);
  insertion_sort(halves, HALVES);
  shell_sort(doubles, DOUBLES);
  counting_sort(bytes, BYTES);

  // ORDER AND CONTENT
  for (int i = 1; i < WORDS; i++)
    if (words[i - 1] > words[i]) return 1;
  for (int i = 1; i < HALVES; i++)
    if (halves[i - 1] > halves[i]) return 2;
  for (int i = 1; i < DOUBLES; i++)
    if (doubles[i - 1] > doubles[i]) return 3;
  for (int i = 1; i < BYTES; i++)
    if (bytes[i - 1] > bytes[i]) return 4;

  for (int i = 0; i < WORDS; i++) sum_words -= words[i];
  for (int i = 0; i < HALVES; i++) sum_halves -= halves[i];
  for (int i = 0; i < DOUBLES; i++) sum_doubles -= doubles[i];
  for (int i = 0; i < BYTES; i++) sum_bytes -= bytes[i];
  if (sum_words || sum_halves || sum_doubles || sum_bytes) return 5;
  return 0;
}
