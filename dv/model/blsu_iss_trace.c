#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "blsu_ref.h"

/* Verilator builds user sources with the C++ compiler, so keep C linkage. */
#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
  int is_store;
  int size;
  int is_signed;
  int64_t pc;
  int64_t addr;
  int64_t value;
} blsu_iss_op_t;

typedef struct {
  int64_t addr;
  int64_t value;
} blsu_iss_init_t;

/* A call or return, placed before the op at position. */
typedef struct {
  int is_return;
  int position;
  int64_t pc;
  int64_t target;
} blsu_iss_flow_t;

static blsu_iss_init_t *init_table;
static int init_count;
static int init_capacity;

static blsu_iss_op_t *op_table;
static int op_count;
static int op_capacity;

static blsu_iss_flow_t *flow_table;
static int flow_count;
static int flow_capacity;

static void release_tables(void) {
  free(init_table);
  free(op_table);
  free(flow_table);
  init_table = NULL;
  op_table = NULL;
  flow_table = NULL;
  init_count = 0;
  init_capacity = 0;
  op_count = 0;
  op_capacity = 0;
  flow_count = 0;
  flow_capacity = 0;
}

static void *grow(void *table, int *capacity, size_t item_size) {
  int next = *capacity ? 2 * *capacity : 1024;
  void *bigger = realloc(table, (size_t)next * item_size);
  if (bigger != NULL) *capacity = next;
  return bigger;
}

/* FIELD PARSING */
static int parse_hex(char **cursor, int64_t *result) {
  uint64_t value = 0;
  int digits = 0;
  char *scan = *cursor;

  if (*scan++ != ' ') return 0;
  for (; *scan != ' ' && *scan != '\0'; scan++, digits++) {
    int digit;
    if (*scan >= '0' && *scan <= '9') {
      digit = *scan - '0';
    } else if (*scan >= 'a' && *scan <= 'f') {
      digit = *scan - 'a' + 10;
    } else if (*scan >= 'A' && *scan <= 'F') {
      digit = *scan - 'A' + 10;
    } else {
      return 0;
    }
    value = (value << 4) | (uint64_t)digit;
  }
  if (digits == 0 || digits > 16) return 0;
  *cursor = scan;
  *result = (int64_t)value;
  return 1;
}

static int parse_line(char *line, int *seen_op) {
  char *cursor = line + 1;
  int64_t fields[5];
  int field_count;
  int index;

  switch (line[0]) {
    case 'M': field_count = 2; break;
    case 'L': field_count = 5; break;
    case 'S': field_count = 4; break;
    case 'C':
    case 'R': field_count = 2; break;
    default: return 0;
  }
  for (index = 0; index < field_count; index++)
    if (!parse_hex(&cursor, &fields[index])) return 0;
  if (*cursor != '\0') return 0;

  if (line[0] == 'M') {
    blsu_iss_init_t *entry;
    if (*seen_op || (fields[0] & 7) != 0) return 0;
    if (init_count == init_capacity) {
      void *bigger = grow(init_table, &init_capacity, sizeof(blsu_iss_init_t));
      if (bigger == NULL) return 0;
      init_table = (blsu_iss_init_t *)bigger;
    }
    entry = &init_table[init_count++];
    entry->addr = fields[0];
    entry->value = fields[1];
    return 1;
  }

  if (line[0] == 'C' || line[0] == 'R') {
    blsu_iss_flow_t *flow;
    if (flow_count == flow_capacity) {
      void *bigger = grow(flow_table, &flow_capacity, sizeof(blsu_iss_flow_t));
      if (bigger == NULL) return 0;
      flow_table = (blsu_iss_flow_t *)bigger;
    }
    flow = &flow_table[flow_count++];
    flow->is_return = line[0] == 'R';
    flow->position = op_count;
    flow->pc = fields[0];
    flow->target = fields[1];
    *seen_op = 1;
    return 1;
  }

  {
    blsu_iss_op_t *op;
    int is_store = line[0] == 'S';
    int64_t size = fields[2];
    int64_t is_signed = is_store ? 0 : fields[3];
    if (size != 1 && size != 2 && size != 4 && size != 8) return 0;
    if (is_signed != 0 && is_signed != 1) return 0;
    if (op_count == op_capacity) {
      void *bigger = grow(op_table, &op_capacity, sizeof(blsu_iss_op_t));
      if (bigger == NULL) return 0;
      op_table = (blsu_iss_op_t *)bigger;
    }
    op = &op_table[op_count++];
    op->is_store = is_store;
    op->pc = fields[0];
    op->addr = fields[1];
    op->size = (int)size;
    op->is_signed = (int)is_signed;
    op->value = is_store ? fields[3] : fields[4];
    *seen_op = 1;
    return 1;
  }
}

/* DPI FUNCTIONS */
int blsu_iss_open(const char *path) {
  char line[256];
  int line_number = 0;
  int seen_op = 0;
  FILE *file;

  release_tables();
  file = fopen(path, "r");
  if (file == NULL) {
    fprintf(stderr, "blsu_iss_open: cannot open %s\n", path);
    return -1;
  }

  while (fgets(line, sizeof line, file) != NULL) {
    size_t length = strlen(line);
    line_number++;
    if (length > 0 && line[length - 1] == '\n') {
      line[--length] = '\0';
    } else if (!feof(file)) {
      fprintf(stderr, "blsu_iss_open: %s:%d: line too long\n", path, line_number);
      release_tables();
      fclose(file);
      return -1;
    }
    if (!parse_line(line, &seen_op)) {
      fprintf(stderr, "blsu_iss_open: %s:%d: bad record \"%s\"\n", path, line_number, line);
      release_tables();
      fclose(file);
      return -1;
    }
  }

  if (ferror(file)) {
    fprintf(stderr, "blsu_iss_open: read error on %s\n", path);
    release_tables();
    fclose(file);
    return -1;
  }
  fclose(file);

  /* The simulator performed every access whole, so a trace replays under the split rule. */
  blsu_ref_split_mode(1);
  return op_count;
}

int blsu_iss_init_count(void) { return init_count; }

void blsu_iss_init_get(int index, int64_t *addr, int64_t *value) {
  if (index < 0 || index >= init_count) {
    fprintf(stderr, "blsu_iss_init_get: index %d outside 0..%d\n", index, init_count - 1);
    *addr = 0;
    *value = 0;
    return;
  }
  *addr = init_table[index].addr;
  *value = init_table[index].value;
}

int blsu_iss_op_count(void) { return op_count; }

/* An index out of range returns size 0, which no real op has. */
void blsu_iss_op_get(int index, int *is_store, int64_t *pc, int64_t *addr, int *size,
                     int *is_signed, int64_t *value) {
  const blsu_iss_op_t *op;
  if (index < 0 || index >= op_count) {
    fprintf(stderr, "blsu_iss_op_get: index %d outside 0..%d\n", index, op_count - 1);
    *is_store = 0;
    *pc = 0;
    *addr = 0;
    *size = 0;
    *is_signed = 0;
    *value = 0;
    return;
  }
  op = &op_table[index];
  *is_store = op->is_store;
  *pc = op->pc;
  *addr = op->addr;
  *size = op->size;
  *is_signed = op->is_signed;
  *value = op->value;
}

int blsu_iss_flow_count(void) { return flow_count; }

/* An index out of range returns position -1. */
void blsu_iss_flow_get(int index, int *is_return, int64_t *pc, int64_t *target, int *position) {
  const blsu_iss_flow_t *flow;
  if (index < 0 || index >= flow_count) {
    fprintf(stderr, "blsu_iss_flow_get: index %d outside 0..%d\n", index, flow_count - 1);
    *is_return = 0;
    *pc = 0;
    *target = 0;
    *position = -1;
    return;
  }
  flow = &flow_table[index];
  *is_return = flow->is_return;
  *pc = flow->pc;
  *target = flow->target;
  *position = flow->position;
}

/* Folder of the program traces: BLSU_ISS_DIR, or build/iss from the repository root. */
const char *blsu_iss_dir(void) {
  const char *folder = getenv("BLSU_ISS_DIR");
  return folder != NULL && folder[0] != '\0' ? folder : "build/iss";
}

#ifdef __cplusplus
}
#endif
