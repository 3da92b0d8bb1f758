#include "blsu_ref.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* Verilator builds user sources with the C++ compiler, so keep C linkage. */
#ifdef __cplusplus
extern "C" {
#endif

#define PAGE_BITS 12
#define PAGE_BYTES (1u << PAGE_BITS)
#define MAX_HARTS 8
#define MAX_SPACES 4
#define TABLE_START 256

/* TABLES */
typedef struct {
  uint64_t vpn;
  uint64_t ppn;
  int status;
  int used;
} map_slot_t;

typedef struct {
  uint64_t ppn;
  uint8_t *bytes;
} page_slot_t;

typedef struct {
  map_slot_t *slots;
  int capacity;
  int count;
} page_map_t;

typedef struct {
  page_slot_t *slots;
  int capacity;
  int count;
} memory_t;

typedef struct {
  int space;
  int64_t order;
  int reserved;
  uint64_t reserved_line;
  int sc_rule;
} hart_t;

static page_map_t maps[MAX_HARTS];
static memory_t spaces[MAX_SPACES];
static hart_t harts[MAX_HARTS];
static int split_crossing_mode;
static uint64_t last_pa_high;

static blsu_ref_op_t *op_records;
static int op_record_count;
static int op_record_capacity;
static blsu_ref_write_t *write_records;
static int write_record_count;
static int write_record_capacity;
static blsu_ref_init_t *init_records;
static int init_record_count;
static int init_record_capacity;
static blsu_ref_epoch_t *epochs;
static int epoch_count;
static int epoch_capacity;
static int64_t current_cycle;

static uint64_t hash_key(uint64_t key) {
  key ^= key >> 33;
  key *= 0xff51afd7ed558ccdULL;
  key ^= key >> 33;
  return key;
}

static void *grow_array(void *array, int *capacity, size_t item_size) {
  int next = *capacity ? 2 * *capacity : 1024;
  void *bigger = realloc(array, (size_t)next * item_size);
  if (bigger == NULL) {
    fprintf(stderr, "blsu_ref: out of memory\n");
    exit(2);
  }
  *capacity = next;
  return bigger;
}

/* PAGE MAP */
static map_slot_t *map_find(page_map_t *map, uint64_t vpn, int insert) {
  int index;
  if (map->capacity == 0) {
    if (!insert) return NULL;
    map->capacity = TABLE_START;
    map->slots = (map_slot_t *)calloc((size_t)map->capacity, sizeof(map_slot_t));
  }
  if (insert && 2 * (map->count + 1) > map->capacity) {
    map_slot_t *old = map->slots;
    int old_capacity = map->capacity;
    int slot;
    map->capacity *= 2;
    map->slots = (map_slot_t *)calloc((size_t)map->capacity, sizeof(map_slot_t));
    map->count = 0;
    for (slot = 0; slot < old_capacity; slot++) {
      if (old[slot].used) {
        map_slot_t *moved = map_find(map, old[slot].vpn, 1);
        *moved = old[slot];
      }
    }
    free(old);
  }
  index = (int)(hash_key(vpn) & (uint64_t)(map->capacity - 1));
  while (map->slots[index].used) {
    if (map->slots[index].vpn == vpn) return &map->slots[index];
    index = (index + 1) & (map->capacity - 1);
  }
  if (!insert) return NULL;
  map->slots[index].used = 1;
  map->slots[index].vpn = vpn;
  map->count++;
  return &map->slots[index];
}

/* MEMORY */
static uint8_t *page_bytes(memory_t *memory, uint64_t ppn) {
  int index;
  if (memory->capacity == 0) {
    memory->capacity = TABLE_START;
    memory->slots = (page_slot_t *)calloc((size_t)memory->capacity, sizeof(page_slot_t));
  }
  if (2 * (memory->count + 1) > memory->capacity) {
    page_slot_t *old = memory->slots;
    int old_capacity = memory->capacity;
    int slot;
    memory->capacity *= 2;
    memory->slots = (page_slot_t *)calloc((size_t)memory->capacity, sizeof(page_slot_t));
    memory->count = 0;
    for (slot = 0; slot < old_capacity; slot++) {
      if (old[slot].bytes != NULL) {
        int target = (int)(hash_key(old[slot].ppn) & (uint64_t)(memory->capacity - 1));
        while (memory->slots[target].bytes != NULL) target = (target + 1) & (memory->capacity - 1);
        memory->slots[target] = old[slot];
        memory->count++;
      }
    }
    free(old);
  }
  index = (int)(hash_key(ppn) & (uint64_t)(memory->capacity - 1));
  while (memory->slots[index].bytes != NULL) {
    if (memory->slots[index].ppn == ppn) return memory->slots[index].bytes;
    index = (index + 1) & (memory->capacity - 1);
  }
  memory->slots[index].ppn = ppn;
  memory->slots[index].bytes = (uint8_t *)calloc(PAGE_BYTES, 1);
  memory->count++;
  return memory->slots[index].bytes;
}

static uint8_t read_byte(int space, uint64_t pa) {
  return page_bytes(&spaces[space], pa >> PAGE_BITS)[pa & (PAGE_BYTES - 1)];
}

static void write_byte(int space, uint64_t pa, uint8_t value) {
  page_bytes(&spaces[space], pa >> PAGE_BITS)[pa & (PAGE_BYTES - 1)] = value;
}

static uint64_t read_value(int space, uint64_t pa, int bytes) {
  uint64_t value = 0;
  int index;
  for (index = bytes - 1; index >= 0; index--) value = (value << 8) | read_byte(space, pa + (uint64_t)index);
  return value;
}

static void write_value(int space, uint64_t pa, int bytes, uint64_t value) {
  int index;
  for (index = 0; index < bytes; index++) write_byte(space, pa + (uint64_t)index, (uint8_t)(value >> (8 * index)));
}

static uint64_t extend(uint64_t value, int bytes, int sign) {
  int shift;
  if (bytes >= 8) return value;
  shift = 64 - 8 * bytes;
  if (sign) return (uint64_t)((int64_t)(value << shift) >> shift);
  return (value << shift) >> shift;
}

/* TRANSLATION */
static int translate(int hart, uint64_t va, int store, uint64_t *pa) {
  map_slot_t *slot = map_find(&maps[hart], va >> PAGE_BITS, 0);
  if (slot == NULL || slot->status == BLSU_REF_PAGE_FAULT)
    return store ? BLSU_REF_EXC_STORE_PAGE : BLSU_REF_EXC_LOAD_PAGE;
  if (slot->status == BLSU_REF_PAGE_ACCESS_FAULT)
    return store ? BLSU_REF_EXC_STORE_ACCESS : BLSU_REF_EXC_LOAD_ACCESS;
  *pa = (slot->ppn << PAGE_BITS) | (va & (PAGE_BYTES - 1));
  return BLSU_REF_EXC_NONE;
}

uint64_t blsu_ref_amo_result(int func, uint64_t old, uint64_t operand, int bytes) {
  int64_t old_signed = (int64_t)extend(old, bytes, 1);
  int64_t operand_signed = (int64_t)extend(operand, bytes, 1);
  uint64_t old_unsigned = extend(old, bytes, 0);
  uint64_t operand_unsigned = extend(operand, bytes, 0);
  switch (func & BLSU_REF_FUNC_AMO) {
    case 0x00: return old + operand;
    case 0x01: return operand;
    case 0x04: return old ^ operand;
    case 0x08: return old | operand;
    case 0x0c: return old & operand;
    case 0x10: return old_signed < operand_signed ? old : operand;
    case 0x14: return old_signed > operand_signed ? old : operand;
    case 0x18: return old_unsigned < operand_unsigned ? old : operand;
    case 0x1c: return old_unsigned > operand_unsigned ? old : operand;
    default: return old;
  }
}

/* EPOCHS */
static blsu_ref_epoch_t *open_epoch(void) {
  blsu_ref_epoch_t *epoch;
  if (epoch_count == epoch_capacity)
    epochs = (blsu_ref_epoch_t *)grow_array(epochs, &epoch_capacity, sizeof(blsu_ref_epoch_t));
  epoch = &epochs[epoch_count++];
  epoch->op_begin = epoch->op_end = op_record_count;
  epoch->write_begin = epoch->write_end = write_record_count;
  epoch->init_begin = epoch->init_end = init_record_count;
  return epoch;
}

static blsu_ref_epoch_t *last_epoch(void) {
  return epoch_count ? &epochs[epoch_count - 1] : open_epoch();
}

/* SETUP */
void blsu_ref_reset(int split_crossing) {
  int index;
  for (index = 0; index < MAX_HARTS; index++) {
    free(maps[index].slots);
    memset(&maps[index], 0, sizeof maps[index]);
    memset(&harts[index], 0, sizeof harts[index]);
  }
  for (index = 0; index < MAX_SPACES; index++) {
    int slot;
    for (slot = 0; slot < spaces[index].capacity; slot++) free(spaces[index].slots[slot].bytes);
    free(spaces[index].slots);
    memset(&spaces[index], 0, sizeof spaces[index]);
  }
  free(op_records);
  free(write_records);
  free(init_records);
  free(epochs);
  op_records = NULL;
  write_records = NULL;
  init_records = NULL;
  epochs = NULL;
  op_record_count = op_record_capacity = 0;
  write_record_count = write_record_capacity = 0;
  init_record_count = init_record_capacity = 0;
  epoch_count = epoch_capacity = 0;
  current_cycle = 0;
  split_crossing_mode = split_crossing;
}

void blsu_ref_split_mode(int split_crossing) { split_crossing_mode = split_crossing; }

void blsu_ref_bind(int hart, int space) {
  if (hart >= 0 && hart < MAX_HARTS && space >= 0 && space < MAX_SPACES) harts[hart].space = space;
}

void blsu_ref_map(int hart, uint64_t va, uint64_t pa, int status) {
  map_slot_t *slot;
  if (hart < 0 || hart >= MAX_HARTS) return;
  slot = map_find(&maps[hart], va >> PAGE_BITS, 1);
  slot->ppn = pa >> PAGE_BITS;
  slot->status = status;
}

void blsu_ref_mem_set(int space, uint64_t pa, uint64_t value) {
  blsu_ref_epoch_t *epoch = last_epoch();
  blsu_ref_init_t *record;
  write_value(space, pa & ~(uint64_t)7, 8, value);

  if (epoch->op_end > epoch->op_begin || epoch->write_end > epoch->write_begin) epoch = open_epoch();
  if (init_record_count == init_record_capacity)
    init_records = (blsu_ref_init_t *)grow_array(init_records, &init_record_capacity, sizeof(blsu_ref_init_t));
  record = &init_records[init_record_count++];
  record->space = space;
  record->pa = pa & ~(uint64_t)7;
  record->value = value;
  epoch->init_end = init_record_count;
}

uint64_t blsu_ref_mem_get(int space, uint64_t pa) {
  return read_value(space, pa & ~(uint64_t)7, 8);
}

/* EXECUTION */
int blsu_ref_execute(int hart, int op, int func, uint64_t va, int size, int sign,
                     uint64_t store_data, int fence_pred, int fence_succ, uint64_t observed,
                     uint64_t *value, uint64_t *tval, uint64_t *pa) {
  int bytes = 1 << size;
  int space = harts[hart].space;
  int store_like = op == BLSU_REF_STORE || op == BLSU_REF_SC || op == BLSU_REF_AMO;
  int cause = BLSU_REF_EXC_NONE;
  int crosses = (int)(va & 7) + bytes > 8;
  int performed = 0;
  uint64_t physical = 0;
  uint64_t physical_high = 0;
  blsu_ref_op_t *record;
  blsu_ref_epoch_t *epoch;

  *value = 0;
  *tval = 0;
  *pa = 0;

  if (op == BLSU_REF_LOAD || store_like || op == BLSU_REF_LR) {
    int atomic = op == BLSU_REF_LR || op == BLSU_REF_SC || op == BLSU_REF_AMO;
    /* Misaligned before page fault before access fault, as RISC-V orders them. */
    if ((atomic && (va & (uint64_t)(bytes - 1)) != 0) || (!atomic && crosses && !split_crossing_mode)) {
      cause = store_like ? BLSU_REF_EXC_STORE_MISALIGNED : BLSU_REF_EXC_LOAD_MISALIGNED;
      *tval = va;
    } else {
      cause = translate(hart, va, store_like, &physical);
      if (cause != BLSU_REF_EXC_NONE) {
        *tval = va;
      } else if (crosses) {
        uint64_t second_va = (va | 7) + 1;
        uint64_t second_pa = 0;
        cause = translate(hart, second_va, store_like, &second_pa);
        if (cause != BLSU_REF_EXC_NONE) {
          *tval = second_va;
        } else {
          physical_high = second_pa;
          /* The halves may sit on different physical pages. */
          int first_bytes = 8 - (int)(va & 7);
          uint64_t low = read_value(space, physical, first_bytes);
          uint64_t high = read_value(space, second_pa, bytes - first_bytes);
          if (op == BLSU_REF_LOAD) {
            *value = extend(low | (high << (8 * first_bytes)), bytes, sign);
          } else {
            write_value(space, physical, first_bytes, store_data);
            write_value(space, second_pa, bytes - first_bytes, store_data >> (8 * first_bytes));
          }
          performed = 1;
        }
      }
    }
  }

  if (cause == BLSU_REF_EXC_NONE && !performed) {
    switch (op) {
      case BLSU_REF_LOAD:
        *value = extend(read_value(space, physical, bytes), bytes, sign);
        break;
      case BLSU_REF_STORE:
        write_value(space, physical, bytes, store_data);
        break;
      case BLSU_REF_LR:
        *value = extend(read_value(space, physical, bytes), bytes, 1);
        harts[hart].reserved = 1;
        harts[hart].reserved_line = physical >> 6;
        break;
      case BLSU_REF_SC:
        /* Notices, the other thread's writes and flushes clear a reservation at
           cycles the model does not see, so the testbench's rule decides the
           outcome. Memory follows the design's answer, and a wrong answer shows as
           a value that differs from the expected one. */
        if (harts[hart].sc_rule == BLSU_REF_SC_SUCCEEDS) *value = 0;
        else if (harts[hart].sc_rule == BLSU_REF_SC_FAILS) *value = 1;
        else if (harts[hart].sc_rule == BLSU_REF_SC_OPEN) *value = observed;
        else *value = (harts[hart].reserved && harts[hart].reserved_line == physical >> 6) ? 0 : 1;
        if (observed == 0) write_value(space, physical, bytes, store_data);
        harts[hart].reserved = 0;
        break;
      case BLSU_REF_AMO: {
        uint64_t old = read_value(space, physical, bytes);
        write_value(space, physical, bytes, blsu_ref_amo_result(func, old, store_data, bytes));
        *value = extend(old, bytes, 1);
        break;
      }
      default:
        break;
    }
  }

  *pa = physical;
  last_pa_high = physical_high;
  epoch = last_epoch();
  if (op_record_count == op_record_capacity)
    op_records = (blsu_ref_op_t *)grow_array(op_records, &op_record_capacity, sizeof(blsu_ref_op_t));
  record = &op_records[op_record_count++];
  record->hart = hart;
  record->space = space;
  record->order = harts[hart].order++;
  record->cycle = current_cycle;
  record->op = op;
  record->func = func;
  record->size = size;
  record->sign = sign;
  record->fence_pred = fence_pred;
  record->fence_succ = fence_succ;
  record->va = va;
  record->pa = physical;
  record->pa_high = physical_high;
  record->store_data = store_data;
  record->observed = observed;
  record->expected = *value;
  record->cause = cause;
  record->sc_rule = op == BLSU_REF_SC ? harts[hart].sc_rule : BLSU_REF_SC_NO_RULE;
  if (op == BLSU_REF_SC) harts[hart].sc_rule = BLSU_REF_SC_NO_RULE;
  epoch->op_end = op_record_count;
  return cause;
}

void blsu_ref_sc_rule(int hart, int rule) {
  if (hart >= 0 && hart < MAX_HARTS) harts[hart].sc_rule = rule;
}

/* RECORDS */
void blsu_ref_cache_write(int hart, uint64_t line, uint64_t mask, const uint32_t *data) {
  blsu_ref_write_t *record;
  blsu_ref_epoch_t *epoch = last_epoch();
  int index;
  if (write_record_count == write_record_capacity)
    write_records = (blsu_ref_write_t *)grow_array(write_records, &write_record_capacity, sizeof(blsu_ref_write_t));
  record = &write_records[write_record_count];
  record->order = write_record_count++;
  record->cycle = current_cycle;
  record->hart = hart;
  record->space = (hart >= 0 && hart < MAX_HARTS) ? harts[hart].space : 0;
  record->line = line;
  record->mask = mask;
  for (index = 0; index < 64; index++) record->data[index] = (uint8_t)(data[index / 4] >> (8 * (index % 4)));
  epoch->write_end = write_record_count;
}

void blsu_ref_set_cycle(int64_t cycle) { current_cycle = cycle; }

uint64_t blsu_ref_pa_high(void) { return last_pa_high; }

int blsu_ref_op_count(void) { return op_record_count; }

int blsu_ref_write_count(void) { return write_record_count; }

const blsu_ref_op_t *blsu_ref_op_record(int index) {
  return (index >= 0 && index < op_record_count) ? &op_records[index] : NULL;
}

const blsu_ref_write_t *blsu_ref_write_record(int index) {
  return (index >= 0 && index < write_record_count) ? &write_records[index] : NULL;
}

int blsu_ref_epoch_count(void) { return epoch_count; }

const blsu_ref_epoch_t *blsu_ref_epoch_record(int index) {
  return (index >= 0 && index < epoch_count) ? &epochs[index] : NULL;
}

const blsu_ref_init_t *blsu_ref_init_record(int index) {
  return (index >= 0 && index < init_record_count) ? &init_records[index] : NULL;
}

#ifdef __cplusplus
}
#endif
