#include "blsu_rvwmo.h"

#include <limits.h>
#include <stdarg.h>
#include <stdlib.h>
#include <string.h>

/* Verilator builds user sources with the C++ compiler, so keep C linkage. */
#ifdef __cplusplus
extern "C" {
#endif

#define HARTS 8
#define NONE (-1)
#define REPORT_LIMIT 8
#define RETRY_LIMIT 64

enum { READS = 1, WRITES = 2 };
enum { TYPE_R = 0, TYPE_W = 1 };

enum {
  EDGE_CO,
  EDGE_RFE,
  EDGE_FR,
  EDGE_FENCE,
  EDGE_SAME_ADDRESS,
  EDGE_LOAD_LOAD,
  EDGE_RMW_READ,
  EDGE_ACQUIRE,
  EDGE_RELEASE,
  EDGE_RCSC,
  EDGE_PAIR
};

static const char *const edge_names[] = {
  "co", "rfe", "fr", "ppo fence", "ppo store after same address", "ppo same-address loads",
  "ppo load of an AMO or SC value", "ppo acquire", "ppo release", "ppo RCsc", "ppo LR/SC pair"
};

/* TYPES */
typedef struct {
  uint64_t *keys;
  int *values;
  int capacity;
  int count;
} table_t;

typedef struct {
  int op;
  int first;              /* first byte of the op it covers */
  int count;
  int kinds;
} piece_t;

typedef struct {
  uint64_t key;           /* space and byte PA */
  int op;
  int piece;
  int hart;
  int offset;             /* byte within the op */
  int kinds;
  int64_t order;
  uint8_t read_value;
  uint8_t write_value;
  int write_pos;          /* coherence position of the write, from 1 */
  int source_pos;         /* coherence position read, 0 for the initial value */
  int choice;
  int alternatives;
  int prefer;             /* op whose write this byte should read when it may, NONE for any */
} access_t;

typedef struct {
  uint64_t key;
  int record;
  int hart;
  uint8_t value;
} slot_t;

typedef struct {
  int access;
  int hart;
  int record;
  uint8_t value;
  uint8_t visible;        /* the memory held this value after the write */
  uint8_t written;        /* carried by a write record */
} instance_t;

typedef struct {
  uint64_t key;
  uint8_t initial;
  int access_begin;
  int access_end;
  int slot_begin;
  int slot_end;
  int instance_begin;
  int instance_end;
  int written;
} byte_t;

typedef struct {
  int from;
  int to;
  int kind;
  int origin;             /* op behind an ordering node, or NONE */
  uint64_t key;
} edge_t;

typedef struct {
  int pos;
  int node;
  int used;
} source_t;

typedef struct {
  const blsu_ref_op_t *ops;
  int op_count;
  const blsu_ref_write_t *writes;
  int write_count;
  const table_t *image;
  FILE *report;
  int violations;
  int resolve_failures;

  piece_t *pieces;
  int piece_count;
  int piece_capacity;
  int *op_piece;
  int *op_piece_count;
  int *op_access;

  access_t *accesses;
  int access_count;
  int access_capacity;
  int *sorted;

  slot_t *slots;
  int slot_count;
  int slot_capacity;

  byte_t *bytes;
  int byte_count;
  int byte_capacity;
  table_t byte_index;

  instance_t *instances;
  int instance_count;
  int instance_capacity;

  edge_t *edges;
  int edge_count;
  int edge_capacity;
  int *aux_origin;
  int aux_count;
  int aux_capacity;

  int *run;
  int run_count;
  int run_capacity;
  source_t *sources;
  int source_count;
  int source_capacity;
  int *pending[3];
  int pending_count[3];
  int pending_capacity[3];

  int *cycle_edges;
  int cycle_length;
  int last_failed_op;     /* one report per op for byte-level failures */
  int last_failed_kind;
} checker_t;

/* HELPERS */
static void *grow(void *array, int *capacity, int needed, size_t size) {
  int next = *capacity ? *capacity : 64;
  void *bigger;
  if (needed <= *capacity) return array;
  while (next < needed) next *= 2;
  bigger = realloc(array, (size_t)next * size);
  if (bigger == NULL) {
    fprintf(stderr, "blsu_rvwmo: out of memory\n");
    exit(2);
  }
  *capacity = next;
  return bigger;
}

static uint64_t mix(uint64_t key) {
  key ^= key >> 33;
  key *= 0xff51afd7ed558ccdULL;
  key ^= key >> 33;
  key *= 0xc4ceb9fe1a85ec53ULL;
  key ^= key >> 33;
  return key;
}

static int *table_find(table_t *table, uint64_t key, int insert) {
  int index;
  if (insert && 2 * (table->count + 1) > table->capacity) {
    table_t bigger;
    int slot;
    bigger.capacity = table->capacity ? 2 * table->capacity : 1024;
    bigger.count = 0;
    bigger.keys = (uint64_t *)malloc((size_t)bigger.capacity * sizeof(uint64_t));
    bigger.values = (int *)malloc((size_t)bigger.capacity * sizeof(int));
    if (bigger.keys == NULL || bigger.values == NULL) {
      fprintf(stderr, "blsu_rvwmo: out of memory\n");
      exit(2);
    }
    for (slot = 0; slot < bigger.capacity; slot++) bigger.values[slot] = NONE;
    for (slot = 0; slot < table->capacity; slot++) {
      if (table->values[slot] != NONE) *table_find(&bigger, table->keys[slot], 1) = table->values[slot];
    }
    free(table->keys);
    free(table->values);
    *table = bigger;
  }
  if (table->capacity == 0) return NULL;
  index = (int)(mix(key) & (uint64_t)(table->capacity - 1));
  while (table->values[index] != NONE) {
    if (table->keys[index] == key) return &table->values[index];
    index = (index + 1) & (table->capacity - 1);
  }
  if (!insert) return NULL;
  table->keys[index] = key;
  table->count++;
  return &table->values[index];
}

static void table_free(table_t *table) {
  free(table->keys);
  free(table->values);
  memset(table, 0, sizeof *table);
}

static uint64_t byte_key(int space, uint64_t pa) { return pa | ((uint64_t)space << 56); }

static int image_byte(const table_t *image, uint64_t key) {
  const int *value = image ? table_find((table_t *)image, key, 0) : NULL;
  return value ? *value : 0;
}

static void image_set(table_t *image, uint64_t key, int value) {
  int *slot = table_find(image, key, 1);
  *slot = value;
}

static int op_bytes(const blsu_ref_op_t *op) { return 1 << op->size; }

static uint64_t op_byte_pa(const blsu_ref_op_t *op, int offset) {
  int first_bytes = 8 - (int)(op->pa & 7);
  if ((int)(op->pa & 7) + op_bytes(op) > 8 && offset >= first_bytes)
    return op->pa_high + (uint64_t)(offset - first_bytes);
  return op->pa + (uint64_t)offset;
}

static int op_kinds(const blsu_ref_op_t *op) {
  if (op->cause != BLSU_REF_EXC_NONE) return 0;
  switch (op->op) {
    case BLSU_REF_LOAD:
    case BLSU_REF_LR: return READS;
    case BLSU_REF_STORE: return WRITES;
    case BLSU_REF_SC: return op->observed == 0 ? WRITES : 0;
    case BLSU_REF_AMO: return READS | WRITES;
    default: return 0;
  }
}

static int is_atomic(const blsu_ref_op_t *op) {
  return op->op == BLSU_REF_LR || op->op == BLSU_REF_SC || op->op == BLSU_REF_AMO;
}

static uint64_t written_value(const blsu_ref_op_t *op) {
  if (op->op == BLSU_REF_AMO) return blsu_ref_amo_result(op->func, op->observed, op->store_data, op_bytes(op));
  return op->store_data;
}

static void fence_text(int bits, char *text) {
  int length = 0;
  if (bits & 8) text[length++] = 'i';
  if (bits & 4) text[length++] = 'o';
  if (bits & 2) text[length++] = 'r';
  if (bits & 1) text[length++] = 'w';
  if (length == 0) text[length++] = '-';
  text[length] = 0;
}

static void describe_op(const checker_t *c, int index, char *text, size_t size) {
  const blsu_ref_op_t *op = &c->ops[index];
  static const char *const names[] = {"load", "store", "lr", "sc", "amo", "fence", "fence.tso"};
  const char *name = op->op >= 0 && op->op <= 6 ? names[op->op] : "op";
  int length = snprintf(text, size, "hart %d #%lld %s", op->hart, (long long)op->order, name);
  if (op->op == BLSU_REF_FENCE) {
    char pred[6];
    char succ[6];
    fence_text(op->fence_pred, pred);
    fence_text(op->fence_succ, succ);
    length += snprintf(text + length, size - (size_t)length, " %s,%s", pred, succ);
  } else if (op->op != BLSU_REF_FENCE_TSO) {
    length += snprintf(text + length, size - (size_t)length, " %dB va %llx pa %llx", op_bytes(op),
                       (unsigned long long)op->va, (unsigned long long)op->pa);
    if (op->op == BLSU_REF_LOAD || op->op == BLSU_REF_LR || op->op == BLSU_REF_AMO)
      length += snprintf(text + length, size - (size_t)length, " read %llx", (unsigned long long)op->observed);
    if (op->op == BLSU_REF_STORE || op->op == BLSU_REF_SC || op->op == BLSU_REF_AMO)
      length += snprintf(text + length, size - (size_t)length, " data %llx", (unsigned long long)op->store_data);
    if (op->op == BLSU_REF_SC) length += snprintf(text + length, size - (size_t)length, op->observed ? " failed" : " succeeded");
    if (op->op == BLSU_REF_AMO)
      length += snprintf(text + length, size - (size_t)length, " func %x", op->func & BLSU_REF_FUNC_AMO);
  }
  if (op->cycle > 0) snprintf(text + length, size - (size_t)length, " (cycle %lld)", (long long)op->cycle);
}

static void describe_record(const checker_t *c, int record, char *text, size_t size) {
  const blsu_ref_write_t *write = &c->writes[record];
  int length = snprintf(text, size, "write record %lld of hart %d, line %llx mask %016llx", (long long)write->order,
                        write->hart, (unsigned long long)(write->line << 6), (unsigned long long)write->mask);
  if (write->cycle > 0) snprintf(text + length, size - (size_t)length, " (cycle %lld)", (long long)write->cycle);
}

static int first_failure(checker_t *c, int op, int kind) {
  if (c->last_failed_op == op && c->last_failed_kind == kind) return 0;
  c->last_failed_op = op;
  c->last_failed_kind = kind;
  return 1;
}

static int violation(checker_t *c, const char *format, ...) {
  va_list arguments;
  c->violations++;
  if (c->report == NULL || c->violations > REPORT_LIMIT) return 0;
  fprintf(c->report, "RVWMO violation: ");
  va_start(arguments, format);
  vfprintf(c->report, format, arguments);
  va_end(arguments);
  fprintf(c->report, "\n");
  return 0;
}

static void report_line(checker_t *c, const char *format, ...) {
  va_list arguments;
  if (c->report == NULL || c->violations > REPORT_LIMIT) return;
  fprintf(c->report, "  ");
  va_start(arguments, format);
  vfprintf(c->report, format, arguments);
  va_end(arguments);
  fprintf(c->report, "\n");
}

static void report_op(checker_t *c, const char *label, int op) {
  char text[256];
  if (c->report == NULL || c->violations > REPORT_LIMIT) return;
  describe_op(c, op, text, sizeof text);
  report_line(c, "%s%s", label, text);
}

static void report_instance(checker_t *c, const byte_t *byte, int pos) {
  char text[256];
  const instance_t *instance;
  if (c->report == NULL || c->violations > REPORT_LIMIT) return;
  if (pos == 0) {
    report_line(c, "initial value %02x", byte->initial);
    return;
  }
  instance = &c->instances[byte->instance_begin + pos - 1];
  describe_op(c, c->accesses[instance->access].op, text, sizeof text);
  report_line(c, "write %d of the byte, value %02x%s: %s", pos, instance->value,
              instance->written ? (instance->visible ? "" : " (merged over in its record)") : " (never written)", text);
}

/* GRAPH */
static int new_node(checker_t *c, int origin) {
  c->aux_origin = (int *)grow(c->aux_origin, &c->aux_capacity, c->aux_count + 1, sizeof(int));
  c->aux_origin[c->aux_count] = origin;
  return c->piece_count + c->aux_count++;
}

static void add_edge(checker_t *c, int from, int to, int kind, int origin, uint64_t key) {
  edge_t *edge;
  if (from == to || from == NONE || to == NONE) return;
  c->edges = (edge_t *)grow(c->edges, &c->edge_capacity, c->edge_count + 1, sizeof(edge_t));
  edge = &c->edges[c->edge_count++];
  edge->from = from;
  edge->to = to;
  edge->kind = kind;
  edge->origin = origin;
  edge->key = key;
}

static void push(int **array, int *count, int *capacity, int value) {
  *array = (int *)grow(*array, capacity, *count + 1, sizeof(int));
  (*array)[(*count)++] = value;
}

/* PIECES AND ACCESSES */
static int build_pieces(checker_t *c) {
  int index;
  int64_t last_order[HARTS];
  for (index = 0; index < HARTS; index++) last_order[index] = -1;
  c->op_piece = (int *)malloc((size_t)(c->op_count + 1) * sizeof(int));
  c->op_piece_count = (int *)calloc((size_t)(c->op_count + 1), sizeof(int));
  c->op_access = (int *)malloc((size_t)(c->op_count + 1) * sizeof(int));

  for (index = 0; index < c->op_count; index++) {
    const blsu_ref_op_t *op = &c->ops[index];
    int kinds = op_kinds(op);
    int bytes = op_bytes(op);
    int aligned = (op->pa & (uint64_t)(bytes - 1)) == 0;
    int offset;

    c->op_piece[index] = c->piece_count;
    c->op_access[index] = NONE;
    if (op->hart < 0 || op->hart >= HARTS) {
      violation(c, "op record with hart %d outside 0..%d", op->hart, HARTS - 1);
      return 1;
    }
    if (op->order <= last_order[op->hart]) {
      violation(c, "ops of hart %d out of program order", op->hart);
      report_op(c, "", index);
      return 1;
    }
    last_order[op->hart] = op->order;
    if (kinds == 0) continue;

    /* Value of the bits above the access */
    if (kinds & READS && bytes < 8) {
      int sign = op->op == BLSU_REF_LOAD ? op->sign : 1;
      int shift = 64 - 8 * bytes;
      uint64_t extended = sign ? (uint64_t)((int64_t)(op->observed << shift) >> shift) : (op->observed << shift) >> shift;
      if (extended != op->observed) {
        violation(c, "load value not %s-extended", sign ? "sign" : "zero");
        report_op(c, "", index);
      }
    }

    /* A misaligned access may be split into byte accesses, so only an aligned one is kept whole. */
    for (offset = 0; offset < bytes; offset++) {
      if (offset == 0 || !aligned) {
        piece_t *piece;
        c->pieces = (piece_t *)grow(c->pieces, &c->piece_capacity, c->piece_count + 1, sizeof(piece_t));
        piece = &c->pieces[c->piece_count++];
        piece->op = index;
        piece->first = offset;
        piece->count = aligned ? bytes : 1;
        piece->kinds = kinds;
        c->op_piece_count[index]++;
      }
    }

    c->op_access[index] = c->access_count;
    c->accesses = (access_t *)grow(c->accesses, &c->access_capacity, c->access_count + bytes, sizeof(access_t));
    for (offset = 0; offset < bytes; offset++) {
      access_t *access = &c->accesses[c->access_count++];
      memset(access, 0, sizeof *access);
      access->key = byte_key(op->space, op_byte_pa(op, offset));
      access->op = index;
      access->piece = c->op_piece[index] + (aligned ? 0 : offset);
      access->hart = op->hart;
      access->offset = offset;
      access->kinds = kinds;
      access->order = op->order;
      access->read_value = (uint8_t)(op->observed >> (8 * offset));
      access->write_value = (uint8_t)(written_value(op) >> (8 * offset));
      access->prefer = NONE;
    }
  }
  return c->violations != 0;
}

static const checker_t *sort_context;

static int compare_accesses(const void *left, const void *right) {
  const access_t *a = &sort_context->accesses[*(const int *)left];
  const access_t *b = &sort_context->accesses[*(const int *)right];
  if (a->key != b->key) return a->key < b->key ? -1 : 1;
  if (a->hart != b->hart) return a->hart < b->hart ? -1 : 1;
  if (a->order != b->order) return a->order < b->order ? -1 : 1;
  return a->offset < b->offset ? -1 : a->offset > b->offset;
}

static int compare_slots(const void *left, const void *right) {
  const slot_t *a = (const slot_t *)left;
  const slot_t *b = (const slot_t *)right;
  if (a->key != b->key) return a->key < b->key ? -1 : 1;
  return a->record < b->record ? -1 : a->record > b->record;
}

static byte_t *byte_of(checker_t *c, uint64_t key) {
  int *slot = table_find(&c->byte_index, key, 1);
  if (*slot == NONE) {
    byte_t *byte;
    c->bytes = (byte_t *)grow(c->bytes, &c->byte_capacity, c->byte_count + 1, sizeof(byte_t));
    byte = &c->bytes[c->byte_count];
    memset(byte, 0, sizeof *byte);
    byte->key = key;
    byte->initial = (uint8_t)image_byte(c->image, key);
    byte->access_begin = byte->access_end = 0;
    byte->slot_begin = byte->slot_end = 0;
    *slot = c->byte_count++;
  }
  return &c->bytes[*slot];
}

static void build_bytes(checker_t *c) {
  int index;
  c->sorted = (int *)malloc((size_t)(c->access_count + 1) * sizeof(int));
  for (index = 0; index < c->access_count; index++) c->sorted[index] = index;
  sort_context = c;
  qsort(c->sorted, (size_t)c->access_count, sizeof(int), compare_accesses);

  for (index = 0; index < c->write_count; index++) {
    const blsu_ref_write_t *write = &c->writes[index];
    int offset;
    for (offset = 0; offset < 64; offset++) {
      slot_t *slot;
      if (!((write->mask >> offset) & 1)) continue;
      c->slots = (slot_t *)grow(c->slots, &c->slot_capacity, c->slot_count + 1, sizeof(slot_t));
      slot = &c->slots[c->slot_count++];
      slot->key = byte_key(write->space, (write->line << 6) + (uint64_t)offset);
      slot->record = index;
      slot->hart = write->hart;
      slot->value = write->data[offset];
    }
  }
  qsort(c->slots, (size_t)c->slot_count, sizeof(slot_t), compare_slots);

  for (index = 0; index < c->access_count;) {
    int end = index;
    byte_t *byte = byte_of(c, c->accesses[c->sorted[index]].key);
    while (end < c->access_count && c->accesses[c->sorted[end]].key == byte->key) end++;
    byte->access_begin = index;
    byte->access_end = end;
    index = end;
  }
  for (index = 0; index < c->slot_count;) {
    int end = index;
    byte_t *byte = byte_of(c, c->slots[index].key);
    while (end < c->slot_count && c->slots[end].key == byte->key) end++;
    byte->slot_begin = index;
    byte->slot_end = end;
    index = end;
  }
}

/* COHERENCE ORDER */
static void add_instance(checker_t *c, int access, int record, int visible, int written) {
  instance_t *instance;
  c->instances = (instance_t *)grow(c->instances, &c->instance_capacity, c->instance_count + 1, sizeof(instance_t));
  instance = &c->instances[c->instance_count++];
  instance->access = access;
  instance->hart = c->accesses[access].hart;
  instance->record = record;
  instance->value = c->accesses[access].write_value;
  instance->visible = (uint8_t)visible;
  instance->written = (uint8_t)written;
}

/* The write records give each byte's coherence order. Each record byte is
   matched to one store of its hart, in program order, taking the latest store
   that fits, so that equal data never leaves a later store unwritten. Stores
   passed over were merged into the next record of their hart. */
static void build_coherence(checker_t *c, int byte_index) {
  byte_t *byte = &c->bytes[byte_index];
  int hart;
  int slot;
  int carrier_of_slot_count = byte->slot_end - byte->slot_begin;
  int *carrier = (int *)malloc((size_t)(carrier_of_slot_count + 1) * sizeof(int));
  int next_store[HARTS];

  byte->instance_begin = byte->instance_end = c->instance_count;

  /* match each hart's record bytes to its stores, from the end */
  for (hart = 0; hart < HARTS; hart++) {
    int store = byte->access_end - 1;
    for (slot = byte->slot_end - 1; slot >= byte->slot_begin; slot--) {
      if (c->slots[slot].hart != hart) continue;
      while (store >= byte->access_begin) {
        const access_t *access = &c->accesses[c->sorted[store]];
        if (access->hart == hart && access->kinds & WRITES && access->write_value == c->slots[slot].value) break;
        store--;
      }
      if (store < byte->access_begin) {
        char text[256];
        c->resolve_failures++;
        free(carrier);
        if (!first_failure(c, c->slots[slot].record, 1)) return;
        describe_record(c, c->slots[slot].record, text, sizeof text);
        violation(c, "byte %llx written with %02x, which no store of hart %d in program order holds",
                  (unsigned long long)(byte->key & 0x00ffffffffffffffULL), c->slots[slot].value, hart);
        report_line(c, "%s", text);
        return;
      }
      carrier[slot - byte->slot_begin] = store--;
    }
  }

  /* coherence order, merged stores just before the store that carries their record */
  for (hart = 0; hart < HARTS; hart++) next_store[hart] = byte->access_begin;
  for (slot = byte->slot_begin; slot < byte->slot_end; slot++) {
    int owner = c->slots[slot].hart;
    int last = carrier[slot - byte->slot_begin];
    int store;
    for (store = next_store[owner]; store <= last; store++) {
      access_t *access = &c->accesses[c->sorted[store]];
      if (access->hart != owner || !(access->kinds & WRITES)) continue;
      add_instance(c, c->sorted[store], c->slots[slot].record, store == last, 1);
      access->write_pos = c->instance_count - byte->instance_begin;
    }
    next_store[owner] = last + 1;
  }
  byte->written = c->instance_count - byte->instance_begin;

  /* Stores lost to a block reset come last and stay visible to their own hart only. */
  for (hart = 0; hart < HARTS; hart++) {
    int store;
    for (store = next_store[hart]; store < byte->access_end; store++) {
      access_t *access = &c->accesses[c->sorted[store]];
      if (access->hart != hart || !(access->kinds & WRITES)) continue;
      add_instance(c, c->sorted[store], NONE, 0, 0);
      access->write_pos = c->instance_count - byte->instance_begin;
    }
  }
  byte->instance_end = c->instance_count;
  free(carrier);
}

/* READS-FROM AND SAME-ADDRESS ORDER */
static void report_bound(checker_t *c, int bound_access, const char *what) {
  char text[256];
  if (bound_access == NONE || c->report == NULL || c->violations > REPORT_LIMIT) return;
  describe_op(c, c->accesses[bound_access].op, text, sizeof text);
  report_line(c, "%s %s", what, text);
}

static int source_op(const checker_t *c, const byte_t *byte, int pos) {
  if (pos == 0) return c->op_count;
  return c->accesses[c->instances[byte->instance_begin + pos - 1].access].op;
}

static int pick_source(checker_t *c, const byte_t *byte, access_t *access, int lower, int upper,
                       int own_store_pos) {
  int found = 0;
  int chosen = NONE;
  int preferred = NONE;
  int pos;

  for (pos = lower; pos < upper; pos++) {
    int match;
    if (pos == 0) {
      match = byte->initial == access->read_value;
    } else {
      const instance_t *instance;
      if (byte->instance_begin + pos > byte->instance_end) break;
      instance = &c->instances[byte->instance_begin + pos - 1];
      match = instance->value == access->read_value && (instance->visible || pos == own_store_pos);
    }
    if (!match) continue;
    if (found <= access->choice) chosen = pos;
    if (preferred == NONE && access->prefer != NONE && source_op(c, byte, pos) == access->prefer) preferred = pos;
    found++;
    if (found > access->choice + 1 && (access->prefer == NONE || preferred != NONE)) break;
  }
  access->alternatives = found > access->choice + 1;
  if (access->choice == 0 && preferred != NONE) return preferred;
  return chosen;
}

static void resolve_group(checker_t *c, byte_t *byte, int begin, int end) {
  int hart = c->accesses[c->sorted[begin]].hart;
  int last_store_pos = 0;
  int last_store_piece = NONE;
  int last_store_access = NONE;
  int last_read_pos = 0;
  int last_read_access = NONE;
  int index;

  c->run_count = 0;
  c->source_count = 0;
  for (index = begin; index < end; index++) {
    int access_index = c->sorted[index];
    access_t *access = &c->accesses[access_index];

    if (access->kinds & READS) {
      int upper = INT_MAX;
      int lower = last_store_pos > last_read_pos ? last_store_pos : last_read_pos;
      int next;
      int chosen;
      int entry;

      for (next = index; next < end; next++) {
        if (c->accesses[c->sorted[next]].kinds & WRITES) {
          upper = c->accesses[c->sorted[next]].write_pos;
          break;
        }
      }
      /* An AMO reads the write right before its own whenever that write holds the value read,
         because any other choice puts a write between its read and its write. */
      chosen = NONE;
      if ((access->kinds & WRITES) && upper == access->write_pos && upper - 1 >= lower) {
        int pos = upper - 1;
        const instance_t *instance = pos > 0 ? &c->instances[byte->instance_begin + pos - 1] : NULL;
        if (instance == NULL ? byte->initial == access->read_value
                             : instance->value == access->read_value && instance->visible)
          chosen = pos;
      }
      if (chosen == NONE)
        chosen = pick_source(c, byte, access, lower, upper, last_store_access != NONE ? last_store_pos : NONE);
      if (chosen == NONE) {
        int pos;
        c->resolve_failures++;
        if (!first_failure(c, access->op, 2)) continue;
        violation(c, "load value %02x of byte %llx matches no write it may read", access->read_value,
                  (unsigned long long)(byte->key & 0x00ffffffffffffffULL));
        report_op(c, "load: ", access->op);
        if (lower > 0)
          report_bound(c, last_read_pos >= last_store_pos ? last_read_access : last_store_access,
                       "may not read a write older than what is seen by");
        for (pos = 0; pos <= byte->instance_end - byte->instance_begin; pos++) {
          if (pos == 0 ? byte->initial == access->read_value
                       : c->instances[byte->instance_begin + pos - 1].value == access->read_value)
            report_instance(c, byte, pos);
        }
        continue;
      }
      access->source_pos = chosen;

      /* rfe, or a load of the hart's own AMO or SC */
      if (chosen > 0) {
        const instance_t *source = &c->instances[byte->instance_begin + chosen - 1];
        const access_t *store = &c->accesses[source->access];
        const blsu_ref_op_t *store_op = &c->ops[store->op];
        if (source->hart != hart)
          add_edge(c, store->piece, access->piece, EDGE_RFE, NONE, byte->key);
        else if (store_op->op == BLSU_REF_AMO || store_op->op == BLSU_REF_SC)
          add_edge(c, store->piece, access->piece, EDGE_RMW_READ, NONE, byte->key);
      }

      /* fr to the next write of the byte */
      if (chosen < byte->written) {
        const instance_t *later = &c->instances[byte->instance_begin + chosen];
        add_edge(c, access->piece, c->accesses[later->access].piece, EDGE_FR, NONE, byte->key);
      }

      /* Loads of one byte with no store between them are ordered when they read
         different writes. One node per source collects the loads that read it. */
      for (entry = 0; entry < c->source_count; entry++) {
        if (c->sources[entry].pos == chosen) continue;
        add_edge(c, c->sources[entry].node, access->piece, EDGE_LOAD_LOAD, NONE, byte->key);
        c->sources[entry].used = 1;
      }
      for (entry = 0; entry < c->source_count && c->sources[entry].pos != chosen; entry++) {
      }
      if (entry == c->source_count) {
        c->sources = (source_t *)grow(c->sources, &c->source_capacity, c->source_count + 1, sizeof(source_t));
        c->sources[entry].pos = chosen;
        c->sources[entry].node = new_node(c, access->op);
        c->sources[entry].used = 0;
        c->source_count++;
      } else if (c->sources[entry].used) {
        int node = new_node(c, access->op);
        add_edge(c, c->sources[entry].node, node, EDGE_LOAD_LOAD, NONE, byte->key);
        c->sources[entry].node = node;
        c->sources[entry].used = 0;
      }
      add_edge(c, access->piece, c->sources[entry].node, EDGE_LOAD_LOAD, NONE, byte->key);
      push(&c->run, &c->run_count, &c->run_capacity, access_index);

      last_read_pos = chosen;
      last_read_access = access_index;
    }

    if (access->kinds & WRITES) {
      int member;
      if (access->write_pos <= last_read_pos && last_read_access != access_index &&
          first_failure(c, access->op, 3)) {
        violation(c, "store to byte %llx is coherence-ordered before a value its hart read earlier",
                  (unsigned long long)(byte->key & 0x00ffffffffffffffULL));
        report_op(c, "store: ", access->op);
        report_bound(c, last_read_access, "earlier load:");
        report_instance(c, byte, last_read_pos);
      }

      /* atomicity of an AMO */
      if (access->kinds & READS && last_read_access == access_index) {
        int pos;
        for (pos = access->source_pos + 1; pos < access->write_pos; pos++) {
          const instance_t *between = &c->instances[byte->instance_begin + pos - 1];
          if (between->hart == hart || !between->written) continue;
          if (!first_failure(c, access->op, 4)) break;
          violation(c, "another hart's write to byte %llx falls between the read and the write of an AMO",
                    (unsigned long long)(byte->key & 0x00ffffffffffffffULL));
          report_op(c, "amo: ", access->op);
          report_instance(c, byte, access->source_pos);
          report_instance(c, byte, pos);
          break;
        }
      }

      add_edge(c, last_store_piece, access->piece, EDGE_SAME_ADDRESS, NONE, byte->key);
      for (member = 0; member < c->run_count; member++)
        add_edge(c, c->accesses[c->run[member]].piece, access->piece, EDGE_SAME_ADDRESS, NONE, byte->key);

      last_store_pos = access->write_pos;
      last_store_piece = access->piece;
      last_store_access = access_index;
      c->run_count = 0;
      c->source_count = 0;
      if (access->kinds & READS) {
        c->sources = (source_t *)grow(c->sources, &c->source_capacity, 1, sizeof(source_t));
        c->sources[0].pos = access->write_pos;
        c->sources[0].node = new_node(c, access->op);
        c->sources[0].used = 0;
        c->source_count = 1;
        add_edge(c, access->piece, c->sources[0].node, EDGE_LOAD_LOAD, NONE, byte->key);
      }
    }
  }
}

static void resolve(checker_t *c) {
  int index;
  for (index = 0; index < c->byte_count; index++) {
    byte_t *byte = &c->bytes[index];
    int begin = byte->access_begin;
    int pos;
    while (begin < byte->access_end) {
      int end = begin;
      while (end < byte->access_end && c->accesses[c->sorted[end]].hart == c->accesses[c->sorted[begin]].hart) end++;
      resolve_group(c, byte, begin, end);
      begin = end;
    }
    for (pos = 1; pos < byte->written; pos++) {
      add_edge(c, c->accesses[c->instances[byte->instance_begin + pos - 1].access].piece,
               c->accesses[c->instances[byte->instance_begin + pos].access].piece, EDGE_CO, NONE, byte->key);
    }
  }
}

/* PROGRAM ORDER RULES */
static void flush_pending(checker_t *c, int list, int node, int kind, int origin) {
  int index;
  for (index = 0; index < c->pending_count[list]; index++) add_edge(c, c->pending[list][index], node, kind, origin, 0);
  c->pending_count[list] = 0;
}

static void check_pair(checker_t *c, int lr, int sc) {
  int offset;
  const blsu_ref_op_t *sc_op = &c->ops[sc];
  const blsu_ref_op_t *lr_op = &c->ops[lr];
  for (offset = 0; offset < op_bytes(sc_op); offset++) {
    const access_t *write = &c->accesses[c->op_access[sc] + offset];
    const byte_t *byte = &c->bytes[*table_find(&c->byte_index, write->key, 0)];
    int read_offset;
    for (read_offset = 0; read_offset < op_bytes(lr_op); read_offset++) {
      const access_t *read = &c->accesses[c->op_access[lr] + read_offset];
      int pos;
      if (read->key != write->key) continue;
      for (pos = read->source_pos + 1; pos < write->write_pos; pos++) {
        const instance_t *between = &c->instances[byte->instance_begin + pos - 1];
        if (between->hart == write->hart || !between->written) continue;
        violation(c, "another hart's write to byte %llx falls between an LR's source and its successful SC",
                  (unsigned long long)(byte->key & 0x00ffffffffffffffULL));
        report_op(c, "lr: ", lr);
        report_op(c, "sc: ", sc);
        report_instance(c, byte, read->source_pos);
        report_instance(c, byte, pos);
        return;
      }
    }
  }
}

static void order_hart(checker_t *c, int hart) {
  int pred_tail[2] = {NONE, NONE};
  int succ_tail[2] = {NONE, NONE};
  int acquire_tail = NONE;
  int release_tail = NONE;
  int last_annotated = NONE;
  int open_lr = NONE;
  int index;
  int list;

  for (list = 0; list < 3; list++) c->pending_count[list] = 0;
  for (index = 0; index < c->op_count; index++) {
    const blsu_ref_op_t *op = &c->ops[index];
    int first = c->op_piece[index];
    int count = c->op_piece_count[index];
    int piece;
    int aq;
    int rl;

    if (op->hart != hart || op->cause != BLSU_REF_EXC_NONE) continue;

    /* fences, one node per ordered set on each side */
    if (op->op == BLSU_REF_FENCE || op->op == BLSU_REF_FENCE_TSO) {
      int pairs[2][2];
      int pred_node[2] = {NONE, NONE};
      int succ_node[2] = {NONE, NONE};
      int from;
      int to;
      if (op->op == BLSU_REF_FENCE) {
        int pred[2] = {(op->fence_pred >> 1) & 1, op->fence_pred & 1};
        int succ[2] = {(op->fence_succ >> 1) & 1, op->fence_succ & 1};
        for (from = 0; from < 2; from++)
          for (to = 0; to < 2; to++) pairs[from][to] = pred[from] && succ[to];
      } else {
        pairs[TYPE_R][TYPE_R] = pairs[TYPE_R][TYPE_W] = pairs[TYPE_W][TYPE_W] = 1;
        pairs[TYPE_W][TYPE_R] = 0;
      }
      for (from = 0; from < 2; from++) {
        if (!pairs[from][TYPE_R] && !pairs[from][TYPE_W]) continue;
        pred_node[from] = new_node(c, index);
        flush_pending(c, from, pred_node[from], EDGE_FENCE, index);
        add_edge(c, pred_tail[from], pred_node[from], EDGE_FENCE, index, 0);
        pred_tail[from] = pred_node[from];
      }
      for (to = 0; to < 2; to++) {
        if (!pairs[TYPE_R][to] && !pairs[TYPE_W][to]) continue;
        succ_node[to] = new_node(c, index);
        add_edge(c, succ_tail[to], succ_node[to], EDGE_FENCE, index, 0);
        succ_tail[to] = succ_node[to];
      }
      for (from = 0; from < 2; from++)
        for (to = 0; to < 2; to++)
          if (pairs[from][to]) add_edge(c, pred_node[from], succ_node[to], EDGE_FENCE, index, 0);
      continue;
    }

    /* SC outcome against the reservation rule */
    if (op->op == BLSU_REF_SC && ((op->sc_rule == BLSU_REF_SC_SUCCEEDS && op->observed != 0) ||
                                  (op->sc_rule == BLSU_REF_SC_FAILS && op->observed == 0))) {
      violation(c, op->observed ? "SC failed while its reservation held" : "SC succeeded after its reservation was cleared");
      report_op(c, "sc: ", index);
    }

    /* LR and SC pairs */
    if (op->op == BLSU_REF_SC) {
      int lr = open_lr;
      open_lr = NONE;
      if (count > 0 && lr == NONE) {
        violation(c, "SC succeeded without a paired LR");
        report_op(c, "sc: ", index);
      } else if (count > 0) {
        int lr_piece;
        for (lr_piece = 0; lr_piece < c->op_piece_count[lr]; lr_piece++)
          for (piece = 0; piece < count; piece++)
            add_edge(c, c->op_piece[lr] + lr_piece, first + piece, EDGE_PAIR, NONE, 0);
        check_pair(c, lr, index);
      }
    }
    if (op->op == BLSU_REF_LR) open_lr = index;
    if (count == 0) continue;

    aq = is_atomic(op) && (op->func & BLSU_REF_FUNC_AQ);
    rl = is_atomic(op) && (op->func & BLSU_REF_FUNC_RL);

    /* ordered after */
    for (piece = first; piece < first + count; piece++) {
      if (c->pieces[piece].kinds & READS) add_edge(c, succ_tail[TYPE_R], piece, EDGE_FENCE, NONE, 0);
      if (c->pieces[piece].kinds & WRITES) add_edge(c, succ_tail[TYPE_W], piece, EDGE_FENCE, NONE, 0);
      add_edge(c, acquire_tail, piece, EDGE_ACQUIRE, NONE, 0);
    }
    if (rl) {
      int node = new_node(c, index);
      flush_pending(c, 2, node, EDGE_RELEASE, index);
      add_edge(c, release_tail, node, EDGE_RELEASE, index, 0);
      release_tail = node;
      for (piece = first; piece < first + count; piece++) add_edge(c, node, piece, EDGE_RELEASE, index, 0);
    }
    if ((aq || rl) && last_annotated != NONE) {
      int earlier;
      for (earlier = 0; earlier < c->op_piece_count[last_annotated]; earlier++)
        for (piece = first; piece < first + count; piece++)
          add_edge(c, c->op_piece[last_annotated] + earlier, piece, EDGE_RCSC, NONE, 0);
    }
    if (aq || rl) last_annotated = index;

    /* ordered before */
    for (piece = first; piece < first + count; piece++) {
      if (c->pieces[piece].kinds & READS) push(&c->pending[TYPE_R], &c->pending_count[TYPE_R], &c->pending_capacity[TYPE_R], piece);
      if (c->pieces[piece].kinds & WRITES) push(&c->pending[TYPE_W], &c->pending_count[TYPE_W], &c->pending_capacity[TYPE_W], piece);
      push(&c->pending[2], &c->pending_count[2], &c->pending_capacity[2], piece);
    }
    if (aq) {
      int node = new_node(c, index);
      for (piece = first; piece < first + count; piece++) add_edge(c, piece, node, EDGE_ACQUIRE, index, 0);
      add_edge(c, acquire_tail, node, EDGE_ACQUIRE, index, 0);
      acquire_tail = node;
    }
  }
}

/* CYCLE SEARCH */
static int compare_edges(const void *left, const void *right) {
  const edge_t *a = (const edge_t *)left;
  const edge_t *b = (const edge_t *)right;
  return a->from < b->from ? -1 : a->from > b->from;
}

static int find_cycle(checker_t *c) {
  int nodes = c->piece_count + c->aux_count;
  int *first = (int *)calloc((size_t)nodes + 1, sizeof(int));
  int *next = (int *)malloc((size_t)nodes * sizeof(int));
  int *parent = (int *)malloc((size_t)nodes * sizeof(int));
  int *stack = (int *)malloc((size_t)nodes * sizeof(int));
  char *color = (char *)calloc((size_t)nodes + 1, 1);
  int found = 0;
  int start;
  int index;

  qsort(c->edges, (size_t)c->edge_count, sizeof(edge_t), compare_edges);
  for (index = 0; index < c->edge_count; index++) first[c->edges[index].from + 1]++;
  for (index = 0; index < nodes; index++) first[index + 1] += first[index];

  for (start = 0; start < nodes && !found; start++) {
    int depth = 0;
    if (color[start]) continue;
    color[start] = 1;
    next[start] = first[start];
    stack[depth++] = start;
    while (depth > 0 && !found) {
      int node = stack[depth - 1];
      if (next[node] < first[node + 1]) {
        int edge = next[node]++;
        int target = c->edges[edge].to;
        if (color[target] == 0) {
          color[target] = 1;
          parent[target] = edge;
          next[target] = first[target];
          stack[depth++] = target;
        } else if (color[target] == 1) {
          int walk = node;
          int length = 1;
          while (walk != target) {
            walk = c->edges[parent[walk]].from;
            length++;
          }
          free(c->cycle_edges);
          c->cycle_edges = (int *)malloc((size_t)length * sizeof(int));
          c->cycle_length = length;
          c->cycle_edges[--length] = edge;
          walk = node;
          while (walk != target) {
            c->cycle_edges[--length] = parent[walk];
            walk = c->edges[parent[walk]].from;
          }
          found = 1;
        }
      } else {
        color[node] = 2;
        depth--;
      }
    }
  }
  free(first);
  free(next);
  free(parent);
  free(stack);
  free(color);
  return found;
}

static void report_cycle(checker_t *c) {
  int start = 0;
  int step;
  int origins[2];
  int origin_count = 0;
  violation(c, "cycle in the global memory order (ppo, rfe, co, fr)");
  if (c->report == NULL || c->violations > REPORT_LIMIT) return;
  while (start < c->cycle_length && c->edges[c->cycle_edges[start]].from >= c->piece_count) start++;
  if (start == c->cycle_length) return;
  report_op(c, "", c->pieces[c->edges[c->cycle_edges[start]].from].op);
  for (step = 1; step <= c->cycle_length; step++) {
    const edge_t *edge = &c->edges[c->cycle_edges[(start + step - 1) % c->cycle_length]];
    if (edge->to >= c->piece_count) {
      int origin = c->aux_origin[edge->to - c->piece_count];
      if (origin_count < 2 && (origin_count == 0 || origins[origin_count - 1] != origin)) origins[origin_count++] = origin;
      continue;
    }
    if (edge->kind == EDGE_FENCE || edge->kind == EDGE_RELEASE || edge->kind == EDGE_ACQUIRE) {
      char text[256];
      describe_op(c, origins[origin_count > 0 ? origin_count - 1 : 0], text, sizeof text);
      report_line(c, "  -> %s (%s)", edge_names[edge->kind], origin_count > 0 ? text : "");
    } else if (edge->key != 0) {
      report_line(c, "  -> %s on byte %llx", edge_names[edge->kind], (unsigned long long)(edge->key & 0x00ffffffffffffffULL));
    } else {
      report_line(c, "  -> %s", edge_names[edge->kind]);
    }
    report_op(c, "", c->pieces[edge->to].op);
    origin_count = 0;
  }
}

/* CHECK */
static void clear_graph(checker_t *c) {
  c->last_failed_op = NONE;
  c->last_failed_kind = NONE;
  c->edge_count = 0;
  c->aux_count = 0;
  c->violations = 0;
  c->resolve_failures = 0;
}

/* An aligned load reads all its bytes at one point, so where one byte can only
   have come from one store, its other bytes prefer that store over older
   writes of equal value. */
static void set_preferences(checker_t *c) {
  int piece_index;
  for (piece_index = 0; piece_index < c->piece_count; piece_index++) {
    const piece_t *piece = &c->pieces[piece_index];
    int anchor = NONE;
    int offset;
    if (!(piece->kinds & READS) || piece->count < 2) continue;
    for (offset = piece->first; offset < piece->first + piece->count; offset++) {
      const access_t *access = &c->accesses[c->op_access[piece->op] + offset];
      const byte_t *byte = &c->bytes[*table_find(&c->byte_index, access->key, 0)];
      int source;
      if (access->alternatives || access->choice != 0) continue;
      source = source_op(c, byte, access->source_pos);
      if (anchor == NONE) anchor = source;
      else if (anchor != source) anchor = NONE - 1;
    }
    if (anchor < 0) continue;
    for (offset = piece->first; offset < piece->first + piece->count; offset++)
      c->accesses[c->op_access[piece->op] + offset].prefer = anchor;
  }
}

static int evaluate(checker_t *c, int *cycle) {
  int hart;
  FILE *report = c->report;
  clear_graph(c);
  *cycle = 0;
  c->report = NULL;
  resolve(c);
  set_preferences(c);
  c->report = report;
  clear_graph(c);
  resolve(c);
  for (hart = 0; hart < HARTS; hart++) order_hart(c, hart);
  if (c->resolve_failures == 0 && find_cycle(c)) {
    *cycle = 1;
    report_cycle(c);
  }
  return c->violations;
}

/* Bump the reads-from choice of every load byte on the cycle that has another candidate. */
static int next_choice(checker_t *c) {
  int step;
  int changed = 0;
  for (step = 0; step < c->cycle_length; step++) {
    int node = c->edges[c->cycle_edges[step]].to;
    int offset;
    const piece_t *piece;
    if (node >= c->piece_count) continue;
    piece = &c->pieces[node];
    if (!(piece->kinds & READS)) continue;
    for (offset = piece->first; offset < piece->first + piece->count; offset++) {
      access_t *access = &c->accesses[c->op_access[piece->op] + offset];
      if (access->alternatives) {
        access->choice++;
        changed = 1;
      }
    }
  }
  return changed;
}

static int check_epoch(const blsu_ref_op_t *ops, int op_count, const blsu_ref_write_t *writes, int write_count,
                       const table_t *image, FILE *report) {
  checker_t checker;
  checker_t *c = &checker;
  int violations;
  int index;
  int cycle;

  memset(c, 0, sizeof *c);
  c->ops = ops;
  c->op_count = op_count;
  c->writes = writes;
  c->write_count = write_count;
  c->image = image;
  c->report = report;
  c->last_failed_op = NONE;

  if (build_pieces(c)) {
    violations = c->violations;
  } else {
    int attempt;
    c->report = NULL;
    build_bytes(c);
    for (index = 0; index < c->byte_count; index++) build_coherence(c, index);
    violations = c->violations;
    if (violations == 0) {
      violations = evaluate(c, &cycle);
      for (attempt = 0; attempt < RETRY_LIMIT && cycle && violations == 1 && next_choice(c); attempt++) {
        violations = evaluate(c, &cycle);
      }
    }

    /* A failing execution is checked again from the first choices to report it. */
    if (violations != 0 && report != NULL) {
      c->report = report;
      c->violations = 0;
      c->last_failed_op = NONE;
      c->instance_count = 0;
      for (index = 0; index < c->access_count; index++) {
        c->accesses[index].choice = 0;
        c->accesses[index].prefer = NONE;
      }
      for (index = 0; index < c->byte_count; index++) build_coherence(c, index);
      violations = c->violations;
      if (violations == 0) violations = evaluate(c, &cycle);
      if (c->violations > REPORT_LIMIT) fprintf(report, "RVWMO: %d more violations not shown\n", c->violations - REPORT_LIMIT);
    }
  }

  free(c->pieces);
  free(c->op_piece);
  free(c->op_piece_count);
  free(c->op_access);
  free(c->accesses);
  free(c->sorted);
  free(c->slots);
  free(c->bytes);
  table_free(&c->byte_index);
  free(c->instances);
  free(c->edges);
  free(c->aux_origin);
  free(c->run);
  free(c->sources);
  for (index = 0; index < 3; index++) free(c->pending[index]);
  free(c->cycle_edges);
  if (report != NULL) fflush(report);
  return violations;
}

static void apply_init(table_t *image, const blsu_ref_init_t *init, int count) {
  int index;
  int offset;
  for (index = 0; index < count; index++)
    for (offset = 0; offset < 8; offset++)
      image_set(image, byte_key(init[index].space, init[index].pa + (uint64_t)offset),
                (int)((init[index].value >> (8 * offset)) & 0xff));
}

int blsu_rvwmo_check_execution(const blsu_rvwmo_execution_t *execution, FILE *report) {
  table_t image;
  int violations;
  memset(&image, 0, sizeof image);
  apply_init(&image, execution->init, execution->init_count);
  violations = check_epoch(execution->ops, execution->op_count, execution->writes, execution->write_count, &image, report);
  table_free(&image);
  return violations;
}

/* Epochs one after the other, each from the memory the previous one left. */
static int check_epochs(const blsu_ref_op_t *ops, const blsu_ref_write_t *writes, const blsu_ref_init_t *init,
                        const blsu_ref_epoch_t *epochs, int epoch_count, FILE *report) {
  table_t image;
  int violations = 0;
  int epoch;
  int op_total = 0;
  int write_total = 0;

  memset(&image, 0, sizeof image);
  for (epoch = 0; epoch < epoch_count; epoch++) {
    const blsu_ref_epoch_t *range = &epochs[epoch];
    int op_count = range->op_end - range->op_begin;
    int write_count = range->write_end - range->write_begin;
    int index;
    if (range->init_end > range->init_begin) apply_init(&image, init + range->init_begin, range->init_end - range->init_begin);
    violations += check_epoch(op_count ? ops + range->op_begin : NULL, op_count,
                              write_count ? writes + range->write_begin : NULL, write_count, &image, report);

    /* memory at the end of the epoch */
    for (index = range->write_begin; index < range->write_end; index++) {
      const blsu_ref_write_t *write = &writes[index];
      int offset;
      for (offset = 0; offset < 64; offset++)
        if ((write->mask >> offset) & 1)
          image_set(&image, byte_key(write->space, (write->line << 6) + (uint64_t)offset), write->data[offset]);
    }
    op_total += op_count;
    write_total += write_count;
  }
  table_free(&image);
  fprintf(report, "RVWMO: %d ops and %d writes in %d epochs, %d violations\n", op_total, write_total, epoch_count,
          violations);
  fflush(report);
  return violations;
}

int blsu_rvwmo_check(void) {
  int epochs = blsu_ref_epoch_count();
  if (epochs == 0) return check_epochs(NULL, NULL, NULL, NULL, 0, stdout);
  return check_epochs(blsu_ref_op_record(0), blsu_ref_write_record(0), blsu_ref_init_record(0), blsu_ref_epoch_record(0),
                      epochs, stdout);
}

/* RECORDED LOG */
int blsu_rvwmo_write_log(const char *path) {
  FILE *file = fopen(path, "w");
  int epoch;
  if (file == NULL) return -1;
  for (epoch = 0; epoch < blsu_ref_epoch_count(); epoch++) {
    const blsu_ref_epoch_t *range = blsu_ref_epoch_record(epoch);
    int index;
    int offset;
    fprintf(file, "epoch\n");
    for (index = range->init_begin; index < range->init_end; index++) {
      const blsu_ref_init_t *init = blsu_ref_init_record(index);
      fprintf(file, "init %d %llx %llx\n", init->space, (unsigned long long)init->pa, (unsigned long long)init->value);
    }
    for (index = range->op_begin; index < range->op_end; index++) {
      const blsu_ref_op_t *op = blsu_ref_op_record(index);
      fprintf(file, "op %d %d %lld %lld %d %d %d %d %d %d %llx %llx %llx %llx %llx %llx %d %d\n", op->hart, op->space,
              (long long)op->order, (long long)op->cycle, op->op, op->func, op->size, op->sign, op->fence_pred,
              op->fence_succ, (unsigned long long)op->va, (unsigned long long)op->pa, (unsigned long long)op->pa_high,
              (unsigned long long)op->store_data, (unsigned long long)op->observed, (unsigned long long)op->expected,
              op->cause, op->sc_rule);
    }
    for (index = range->write_begin; index < range->write_end; index++) {
      const blsu_ref_write_t *write = blsu_ref_write_record(index);
      fprintf(file, "write %lld %lld %d %d %llx %llx ", (long long)write->order, (long long)write->cycle, write->hart,
              write->space, (unsigned long long)write->line, (unsigned long long)write->mask);
      for (offset = 0; offset < 64; offset++) fprintf(file, "%02x", write->data[offset]);
      fprintf(file, "\n");
    }
  }
  return fclose(file) == 0 ? 0 : -1;
}

static int read_write_record(const char *text, blsu_ref_write_t *write) {
  long long order;
  long long cycle;
  unsigned long long line;
  unsigned long long mask;
  int used;
  int offset;
  if (sscanf(text, "write %lld %lld %d %d %llx %llx %n", &order, &cycle, &write->hart, &write->space, &line, &mask,
             &used) != 6)
    return -1;
  write->order = order;
  write->cycle = cycle;
  write->line = line;
  write->mask = mask;
  for (offset = 0; offset < 64; offset++) {
    unsigned value;
    if (sscanf(text + used + 2 * offset, "%2x", &value) != 1) return -1;
    write->data[offset] = (uint8_t)value;
  }
  return 0;
}

static int read_op_record(const char *text, blsu_ref_op_t *op) {
  long long order;
  long long cycle;
  unsigned long long field[6];
  int fields;
  /* logs written before the SC rule field have 17 fields */
  op->sc_rule = BLSU_REF_SC_NO_RULE;
  fields = sscanf(text, "op %d %d %lld %lld %d %d %d %d %d %d %llx %llx %llx %llx %llx %llx %d %d", &op->hart, &op->space,
                  &order, &cycle, &op->op, &op->func, &op->size, &op->sign, &op->fence_pred, &op->fence_succ, &field[0],
                  &field[1], &field[2], &field[3], &field[4], &field[5], &op->cause, &op->sc_rule);
  if (fields != 17 && fields != 18) return -1;
  op->order = order;
  op->cycle = cycle;
  op->va = field[0];
  op->pa = field[1];
  op->pa_high = field[2];
  op->store_data = field[3];
  op->observed = field[4];
  op->expected = field[5];
  return 0;
}

int blsu_rvwmo_check_log(const char *path, FILE *report) {
  FILE *file = fopen(path, "r");
  char text[512];
  int number = 0;
  int result = -1;
  blsu_ref_op_t *ops = NULL;
  blsu_ref_write_t *writes = NULL;
  blsu_ref_init_t *init = NULL;
  blsu_ref_epoch_t *epochs = NULL;
  int op_count = 0, op_capacity = 0;
  int write_count = 0, write_capacity = 0;
  int init_count = 0, init_capacity = 0;
  int epoch_count = 0, epoch_capacity = 0;

  if (file == NULL) {
    fprintf(report, "RVWMO: cannot open %s\n", path);
    return -1;
  }
  while (fgets(text, sizeof text, file) != NULL) {
    int bad = 0;
    number++;
    if (strchr(text, '\n') == NULL && !feof(file)) bad = 1;
    else if (strncmp(text, "epoch", 5) == 0) {
      epochs = (blsu_ref_epoch_t *)grow(epochs, &epoch_capacity, epoch_count + 1, sizeof *epochs);
      epochs[epoch_count].op_begin = epochs[epoch_count].op_end = op_count;
      epochs[epoch_count].write_begin = epochs[epoch_count].write_end = write_count;
      epochs[epoch_count].init_begin = epochs[epoch_count].init_end = init_count;
      epoch_count++;
    } else if (epoch_count == 0) {
      bad = 1;
    } else if (strncmp(text, "init ", 5) == 0) {
      unsigned long long pa;
      unsigned long long value;
      init = (blsu_ref_init_t *)grow(init, &init_capacity, init_count + 1, sizeof *init);
      if (sscanf(text, "init %d %llx %llx", &init[init_count].space, &pa, &value) != 3) bad = 1;
      init[init_count].pa = pa;
      init[init_count].value = value;
      epochs[epoch_count - 1].init_end = ++init_count;
    } else if (strncmp(text, "op ", 3) == 0) {
      ops = (blsu_ref_op_t *)grow(ops, &op_capacity, op_count + 1, sizeof *ops);
      memset(&ops[op_count], 0, sizeof *ops);
      bad = read_op_record(text, &ops[op_count]) != 0;
      epochs[epoch_count - 1].op_end = ++op_count;
    } else if (strncmp(text, "write ", 6) == 0) {
      writes = (blsu_ref_write_t *)grow(writes, &write_capacity, write_count + 1, sizeof *writes);
      memset(&writes[write_count], 0, sizeof *writes);
      bad = read_write_record(text, &writes[write_count]) != 0;
      epochs[epoch_count - 1].write_end = ++write_count;
    } else {
      bad = 1;
    }
    if (bad) {
      fprintf(report, "RVWMO: %s:%d cannot be read\n", path, number);
      goto done;
    }
  }
  result = check_epochs(ops, writes, init, epochs, epoch_count, report);

done:
  fclose(file);
  free(ops);
  free(writes);
  free(init);
  free(epochs);
  return result;
}

#ifdef __cplusplus
}
#endif
