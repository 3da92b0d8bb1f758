#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "blsu_ref.h"

/* Verilator builds user sources with the C++ compiler, so keep C linkage. */
#ifdef __cplusplus
extern "C" {
#endif

/* op kinds, returned in place of is_store */
enum { ISS_LOAD = 0, ISS_STORE = 1, ISS_AMO = 2, ISS_LR = 3, ISS_SC = 4 };

typedef struct {
  int is_store;  /* one of the op kinds */
  int size;
  int is_signed;
  int func;      /* atomics: AMO function in bits 4:0, rl in bit 5, aq in bit 6 */
  int64_t pc;
  int64_t addr;
  int64_t value;
  int64_t data;  /* AMO or SC operand */
} blsu_iss_op_t;

/* A doubleword after the last op, for the bytes of mask. */
typedef struct {
  int64_t addr;
  int mask;
  int64_t value;
} blsu_iss_final_t;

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

static blsu_iss_final_t *final_table;
static int final_count;
static int final_capacity;

static void release_tables(void) {
  free(init_table);
  free(op_table);
  free(flow_table);
  free(final_table);
  final_table = NULL;
  final_count = 0;
  final_capacity = 0;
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

static int parse_line(char *line, int *seen_op, int *seen_final) {
  char *cursor = line + 1;
  int64_t fields[6];
  int field_count;
  int kind = -1;
  int index;

  if (line[0] == 'L' && line[1] == 'R') {
    kind = ISS_LR;
    field_count = 5;
    cursor++;
  } else if (line[0] == 'S' && line[1] == 'C') {
    kind = ISS_SC;
    field_count = 6;
    cursor++;
  } else {
    switch (line[0]) {
      case 'M': field_count = 2; break;
      case 'L': kind = ISS_LOAD; field_count = 5; break;
      case 'S': kind = ISS_STORE; field_count = 4; break;
      case 'A': kind = ISS_AMO; field_count = 6; break;
      case 'F': field_count = 3; break;
      case 'C':
      case 'R': field_count = 2; break;
      default: return 0;
    }
  }
  for (index = 0; index < field_count; index++)
    if (!parse_hex(&cursor, &fields[index])) return 0;
  if (*cursor != '\0') return 0;

  /* final doublewords close the trace */
  if (*seen_final && line[0] != 'F') return 0;
  if (line[0] == 'F') {
    blsu_iss_final_t *entry;
    if ((fields[0] & 7) != 0 || fields[1] <= 0 || fields[1] > 0xff) return 0;
    if (final_count == final_capacity) {
      void *bigger = grow(final_table, &final_capacity, sizeof(blsu_iss_final_t));
      if (bigger == NULL) return 0;
      final_table = (blsu_iss_final_t *)bigger;
    }
    entry = &final_table[final_count++];
    entry->addr = fields[0];
    entry->mask = (int)fields[1];
    entry->value = fields[2];
    *seen_final = 1;
    return 1;
  }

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
    int atomic = kind >= ISS_AMO;
    int64_t size = fields[2];
    int64_t is_signed = kind == ISS_LOAD ? fields[3] : atomic;
    if (size != 1 && size != 2 && size != 4 && size != 8) return 0;
    if (is_signed != 0 && is_signed != 1) return 0;
    if (atomic && ((size != 4 && size != 8) || (fields[1] & (size - 1)) != 0)) return 0;
    if (atomic && (fields[3] & ~(int64_t)0x7f) != 0) return 0;
    if (op_count == op_capacity) {
      void *bigger = grow(op_table, &op_capacity, sizeof(blsu_iss_op_t));
      if (bigger == NULL) return 0;
      op_table = (blsu_iss_op_t *)bigger;
    }
    op = &op_table[op_count++];
    op->is_store = kind;
    op->pc = fields[0];
    op->addr = fields[1];
    op->size = (int)size;
    op->is_signed = (int)is_signed;
    op->func = atomic ? (int)fields[3] : 0;
    op->data = kind == ISS_AMO || kind == ISS_SC ? fields[4] : 0;
    switch (kind) {
      case ISS_STORE: op->value = fields[3]; break;
      case ISS_LR: op->value = fields[4]; break;
      case ISS_LOAD: op->value = fields[4]; break;
      default: op->value = fields[5]; break;
    }
    *seen_op = 1;
    return 1;
  }
}

/* DPI FUNCTIONS */
int blsu_iss_open(const char *path) {
  char line[256];
  int line_number = 0;
  int seen_op = 0;
  int seen_final = 0;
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
    if (!parse_line(line, &seen_op, &seen_final)) {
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

/* AMO function and ordering bits and the operand of an atomic op. */
void blsu_iss_op_atomic(int index, int *func, int64_t *data) {
  if (index < 0 || index >= op_count) {
    fprintf(stderr, "blsu_iss_op_atomic: index %d outside 0..%d\n", index, op_count - 1);
    *func = 0;
    *data = 0;
    return;
  }
  *func = op_table[index].func;
  *data = op_table[index].data;
}

int blsu_iss_final_count(void) { return final_count; }

/* An index out of range returns mask 0. */
void blsu_iss_final_get(int index, int64_t *addr, int *mask, int64_t *value) {
  if (index < 0 || index >= final_count) {
    fprintf(stderr, "blsu_iss_final_get: index %d outside 0..%d\n", index, final_count - 1);
    *addr = 0;
    *mask = 0;
    *value = 0;
    return;
  }
  *addr = final_table[index].addr;
  *mask = final_table[index].mask;
  *value = final_table[index].value;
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
