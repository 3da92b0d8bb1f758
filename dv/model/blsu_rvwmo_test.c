#define _POSIX_C_SOURCE 200809L

#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <unistd.h>

#include "blsu_rvwmo.h"

#define X 0x1000
#define Y 0x2000
#define Z 0x3000
#define DOUBLE 3
#define LEGAL 1
#define ILLEGAL 0

#define AMO_ADD 0x00
#define AMO_SWAP 0x01

/* EXECUTION UNDER CONSTRUCTION */
static blsu_ref_op_t ops[64];
static blsu_ref_write_t writes[64];
static blsu_ref_init_t init[16];
static int op_count;
static int write_count;
static int init_count;
static int64_t next_order[8];
static int passed;
static int failed;

static void begin(void) {
  memset(ops, 0, sizeof ops);
  memset(writes, 0, sizeof writes);
  memset(next_order, 0, sizeof next_order);
  op_count = write_count = init_count = 0;
}

/* Values repeat their low byte in every byte, so the bytes of a double word never tell apart two writes. */
static uint64_t spread(uint64_t value) { return value * 0x0101010101010101ULL; }

static blsu_ref_op_t *add_op(int hart, int op, uint64_t pa) {
  blsu_ref_op_t *record = &ops[op_count++];
  record->hart = hart;
  record->order = next_order[hart]++;
  record->op = op;
  record->size = DOUBLE;
  record->va = pa;
  record->pa = pa;
  record->fence_pred = 3;
  record->fence_succ = 3;
  return record;
}

static void load_raw(int hart, uint64_t pa, int size, uint64_t value) {
  blsu_ref_op_t *record = add_op(hart, BLSU_REF_LOAD, pa);
  record->size = size;
  record->observed = value;
}

static void store_raw(int hart, uint64_t pa, int size, uint64_t value) {
  blsu_ref_op_t *record = add_op(hart, BLSU_REF_STORE, pa);
  record->size = size;
  record->store_data = value;
}

static void load(int hart, uint64_t pa, uint64_t value) { add_op(hart, BLSU_REF_LOAD, pa)->observed = spread(value); }

static void store(int hart, uint64_t pa, uint64_t value) { add_op(hart, BLSU_REF_STORE, pa)->store_data = spread(value); }

static int fence_bits(const char *text) { return (strchr(text, 'r') ? 2 : 0) | (strchr(text, 'w') ? 1 : 0); }

static void fence(int hart, const char *pred, const char *succ) {
  blsu_ref_op_t *record = add_op(hart, BLSU_REF_FENCE, 0);
  record->fence_pred = fence_bits(pred);
  record->fence_succ = fence_bits(succ);
}

static void fence_tso(int hart) { add_op(hart, BLSU_REF_FENCE_TSO, 0); }

static void lr(int hart, uint64_t pa, uint64_t value) { add_op(hart, BLSU_REF_LR, pa)->observed = spread(value); }

static void sc(int hart, uint64_t pa, uint64_t value, int success) {
  blsu_ref_op_t *record = add_op(hart, BLSU_REF_SC, pa);
  record->store_data = spread(value);
  record->observed = success ? 0 : 1;
}

static void amo(int hart, uint64_t pa, int func, uint64_t operand, uint64_t old) {
  blsu_ref_op_t *record = add_op(hart, BLSU_REF_AMO, pa);
  record->func = func;
  record->store_data = spread(operand);
  record->observed = spread(old);
}

/* one double word written at the coherence point */
static void perform(int hart, uint64_t pa, uint64_t value) {
  blsu_ref_write_t *record = &writes[write_count];
  int offset;
  record->order = write_count++;
  record->hart = hart;
  record->line = pa >> 6;
  record->mask = (uint64_t)0xff << (pa & 63);
  for (offset = 0; offset < 8; offset++) record->data[(pa & 63) + (uint64_t)offset] = (uint8_t)value;
}

static void perform_raw(int hart, uint64_t pa, int size, uint64_t value) {
  blsu_ref_write_t *record = &writes[write_count];
  int offset;
  record->order = write_count++;
  record->hart = hart;
  record->line = pa >> 6;
  for (offset = 0; offset < (1 << size); offset++) {
    record->mask |= (uint64_t)1 << ((pa & 63) + (uint64_t)offset);
    record->data[(pa & 63) + (uint64_t)offset] = (uint8_t)(value >> (8 * offset));
  }
}

static void expect(const char *name, int legal) {
  blsu_rvwmo_execution_t execution;
  int violations;
  execution.ops = ops;
  execution.op_count = op_count;
  execution.writes = writes;
  execution.write_count = write_count;
  execution.init = init;
  execution.init_count = init_count;
  printf("-- %s, expected %s\n", name, legal ? "legal" : "illegal");
  violations = blsu_rvwmo_check_execution(&execution, stdout);
  if ((violations == 0) == legal) {
    passed++;
    printf("PASS %s: %s\n", name, violations == 0 ? "legal" : "illegal");
  } else {
    failed++;
    printf("FAIL %s: checker found %d violations\n", name, violations);
  }
}

/* MESSAGE PASSING */
static void message_passing(const char *name, const char *writer_fence, const char *reader_fence, int legal) {
  begin();
  store(0, X, 1);
  if (writer_fence) fence(0, writer_fence, writer_fence);
  store(0, Y, 1);
  load(1, Y, 1);
  if (reader_fence) fence(1, reader_fence, reader_fence);
  load(1, X, 0);
  perform(0, X, 1);
  perform(0, Y, 1);
  expect(name, legal);
}

/* STORE BUFFERING */
static void store_buffering(const char *name, int fenced, int tso, int legal) {
  int hart;
  begin();
  for (hart = 0; hart < 2; hart++) {
    store(hart, hart ? Y : X, 1);
    if (fenced) fence(hart, "rw", "rw");
    if (tso) fence_tso(hart);
    load(hart, hart ? X : Y, 0);
  }
  perform(0, X, 1);
  perform(1, Y, 1);
  expect(name, legal);
}

/* LOAD BUFFERING */
static void load_buffering(const char *name, int fenced, int legal) {
  int hart;
  begin();
  for (hart = 0; hart < 2; hart++) {
    load(hart, hart ? Y : X, 1);
    if (fenced) fence(hart, "r", "w");
    store(hart, hart ? X : Y, 1);
  }
  perform(0, Y, 1);
  perform(1, X, 1);
  expect(name, legal);
}

/* TWO PLUS TWO WRITES */
static void two_plus_two(const char *name, int fenced, int legal) {
  begin();
  store(0, X, 1);
  if (fenced) fence(0, "w", "w");
  store(0, Y, 2);
  store(1, Y, 1);
  if (fenced) fence(1, "w", "w");
  store(1, X, 2);
  perform(0, Y, 2);
  perform(1, Y, 1);
  perform(1, X, 2);
  perform(0, X, 1);
  expect(name, legal);
}

/* INDEPENDENT READS OF INDEPENDENT WRITES */
static void iriw(const char *name, int fenced, int legal) {
  begin();
  store(0, X, 1);
  store(1, Y, 1);
  load(2, X, 1);
  if (fenced) fence(2, "r", "r");
  load(2, Y, 0);
  load(3, Y, 1);
  if (fenced) fence(3, "r", "r");
  load(3, X, 0);
  perform(0, X, 1);
  perform(1, Y, 1);
  expect(name, legal);
}

/* TWO LSUS, FOUR HARTS */
/* Harts 0 and 1 share one LSU, harts 2 and 3 the other, as in the two-LSU testbench. */
static void wrc(const char *name, int fenced, int legal) {
  begin();
  store(0, X, 1);
  load(2, X, 1);
  if (fenced) fence(2, "rw", "rw");
  store(2, Y, 1);
  load(1, Y, 1);
  if (fenced) fence(1, "r", "r");
  load(1, X, 0);
  perform(0, X, 1);
  perform(2, Y, 1);
  expect(name, legal);
}

static void iriw_beside(const char *name, int fenced, int legal) {
  begin();
  store(0, X, 1);
  store(2, Y, 1);
  load(1, X, 1);
  if (fenced) fence(1, "r", "r");
  load(1, Y, 0);
  load(3, Y, 1);
  if (fenced) fence(3, "r", "r");
  load(3, X, 0);
  perform(2, Y, 1);
  perform(0, X, 1);
  expect(name, legal);
}

/* two double words of one line in one write record */
static void perform_pair(int hart, uint64_t pa, uint64_t first, uint64_t second) {
  blsu_ref_write_t *record = &writes[write_count];
  int offset;
  record->order = write_count++;
  record->hart = hart;
  record->line = pa >> 6;
  record->mask = (uint64_t)0xffff << (pa & 63);
  for (offset = 0; offset < 8; offset++) {
    record->data[(pa & 63) + (uint64_t)offset] = (uint8_t)first;
    record->data[(pa & 63) + 8 + (uint64_t)offset] = (uint8_t)second;
  }
}

/* Litmus iterations one after the other in one epoch, each on fresh locations.
   The second iteration reads its location new then old when broken. */
static void iterations(const char *name, int broken, int legal) {
  begin();
  store(3, Z, 1);
  store(3, Z + 8, 2);
  load(1, Z + 8, 2);
  fence(1, "r", "r");
  load(1, Z, 1);
  perform_pair(3, Z, 1, 2);

  store(0, X, 1);
  load(2, X, 1);
  load(2, X, broken ? 0 : 1);
  perform(0, X, 1);
  expect(name, legal);
}

/* The records of blsu_ref written to a log and read back must give the same
   verdict as the records themselves. */
static void log_round_trip(const char *name, uint64_t second_value, int legal) {
  char path[512];
  const char *folder = getenv("TMPDIR");
  int handle;
  uint32_t data[16];
  uint64_t value;
  uint64_t tval;
  uint64_t pa;
  int hart;
  int direct;
  int logged;

  blsu_ref_reset(0);
  for (hart = 0; hart < 4; hart++) blsu_ref_map(hart, X, X, BLSU_REF_PAGE_OK);
  blsu_ref_mem_set(0, X, 0);
  memset(data, 0, sizeof data);
  data[0] = 0x01010101;
  data[1] = 0x01010101;
  blsu_ref_set_cycle(10);
  blsu_ref_execute(0, BLSU_REF_STORE, 0, X, DOUBLE, 0, spread(1), 0, 0, 0, &value, &tval, &pa);
  blsu_ref_set_cycle(14);
  blsu_ref_cache_write(0, X >> 6, 0xff, data);
  blsu_ref_set_cycle(20);
  blsu_ref_execute(2, BLSU_REF_LOAD, 0, X, DOUBLE, 0, 0, 0, 0, spread(1), &value, &tval, &pa);
  blsu_ref_set_cycle(21);
  blsu_ref_execute(2, BLSU_REF_LOAD, 0, X, DOUBLE, 0, 0, 0, 0, spread(second_value), &value, &tval, &pa);

  printf("-- %s, expected %s\n", name, legal ? "legal" : "illegal");
  direct = blsu_rvwmo_check();
  snprintf(path, sizeof path, "%s/rvwmo_log_XXXXXX", folder ? folder : "/tmp");
  handle = mkstemp(path);
  logged = -1;
  if (handle >= 0) {
    close(handle);
    if (blsu_rvwmo_write_log(path) == 0) logged = blsu_rvwmo_check_log(path, stdout);
    remove(path);
  }
  blsu_ref_reset(0);
  if (logged == direct && (direct == 0) == legal) {
    passed++;
    printf("PASS %s: %s\n", name, direct == 0 ? "legal" : "illegal");
  } else {
    failed++;
    printf("FAIL %s: %d violations in the records, %d in the log\n", name, direct, logged);
  }
}

/* Checks a log of records written by a testbench run, so that a copy can be
   edited by hand and checked again. */
static int check_log(const char *path) {
  int violations = blsu_rvwmo_check_log(path, stdout);
  if (violations < 0) return 2;
  return violations != 0;
}

int main(int argc, char **argv) {
  if (argc == 3 && strcmp(argv[1], "--log") == 0) return check_log(argv[2]);

  /* message passing */
  message_passing("mp", NULL, NULL, LEGAL);
  message_passing("mp fence w,w only", "w", NULL, LEGAL);
  message_passing("mp fence r,r only", NULL, "r", LEGAL);
  message_passing("mp fence w,w and r,r", "w", "r", ILLEGAL);
  message_passing("mp fence rw,rw", "rw", "rw", ILLEGAL);

  begin();
  store(0, X, 1);
  fence_tso(0);
  store(0, Y, 1);
  load(1, Y, 1);
  fence_tso(1);
  load(1, X, 0);
  perform(0, X, 1);
  perform(0, Y, 1);
  expect("mp fence.tso", ILLEGAL);

  begin();
  store(0, X, 1);
  fence(0, "w", "w");
  store(0, Y, 1);
  load(1, Y, 1);
  fence(1, "w", "r");
  load(1, X, 0);
  perform(0, X, 1);
  perform(0, Y, 1);
  expect("mp reader fence w,r orders nothing", LEGAL);

  /* coherence of one address */
  begin();
  store(0, X, 1);
  load(1, X, 1);
  load(1, X, 0);
  perform(0, X, 1);
  expect("corr new then old", ILLEGAL);

  begin();
  store(0, X, 1);
  load(1, X, 0);
  load(1, X, 1);
  load(1, X, 1);
  perform(0, X, 1);
  expect("corr old then new", LEGAL);

  begin();
  store(0, X, 1);
  store(0, X, 2);
  load(1, X, 2);
  load(1, X, 1);
  perform(0, X, 1);
  perform(0, X, 2);
  expect("corr two writes new then old", ILLEGAL);

  begin();
  store(0, X, 1);
  store(1, X, 2);
  load(2, X, 1);
  load(2, X, 2);
  load(3, X, 2);
  load(3, X, 1);
  perform(0, X, 1);
  perform(1, X, 2);
  expect("coherence order seen in two orders", ILLEGAL);

  begin();
  store(0, X, 1);
  load(0, Z, 0);
  load(1, X, 1);
  fence(1, "r", "r");
  load(1, Z, 0);
  load(1, X, 0);
  perform(0, X, 1);
  expect("same-address loads around a fence, new then old", ILLEGAL);

  begin();
  store(0, X, 1);
  store(0, X, 2);
  load(1, X, 1);
  load(1, X, 3);
  perform(0, X, 1);
  perform(0, X, 2);
  expect("load value from no write", ILLEGAL);

  begin();
  store(0, X, 1);
  perform(0, X, 2);
  expect("write record no store holds", ILLEGAL);

  /* single-copy atomicity */
  begin();
  store_raw(0, X, DOUBLE, 0x0100);
  load_raw(1, X, DOUBLE, 0x0100);
  perform_raw(0, X, DOUBLE, 0x0100);
  expect("load of a store whose low byte equals the old value", LEGAL);

  begin();
  store_raw(0, X, DOUBLE, 0x1111111111111111ULL);
  store_raw(1, X, DOUBLE, 0x2222222222222222ULL);
  load_raw(2, X, DOUBLE, 0x1111111122222222ULL);
  perform_raw(0, X, DOUBLE, 0x1111111111111111ULL);
  perform_raw(1, X, DOUBLE, 0x2222222222222222ULL);
  expect("aligned load torn between two writes", ILLEGAL);

  begin();
  store_raw(0, X, DOUBLE, 0x1111111111111111ULL);
  store_raw(1, X, DOUBLE, 0x2222222222222222ULL);
  load_raw(2, X + 2, 2, 0x11112222);
  perform_raw(0, X, DOUBLE, 0x1111111111111111ULL);
  perform_raw(1, X, DOUBLE, 0x2222222222222222ULL);
  expect("misaligned load torn between two writes", LEGAL);

  /* store buffering, load buffering, 2+2W, IRIW */
  store_buffering("sb", 0, 0, LEGAL);
  store_buffering("sb fence rw,rw", 1, 0, ILLEGAL);
  store_buffering("sb fence.tso", 0, 1, LEGAL);
  load_buffering("lb", 0, LEGAL);
  load_buffering("lb fence r,w", 1, ILLEGAL);
  two_plus_two("2+2w", 0, LEGAL);
  two_plus_two("2+2w fence w,w", 1, ILLEGAL);
  iriw("iriw", 0, LEGAL);
  iriw("iriw fence r,r", 1, ILLEGAL);

  /* forwarding from the hart's own older store */
  begin();
  store(0, X, 1);
  load(0, X, 1);
  store(1, X, 2);
  perform(1, X, 2);
  perform(0, X, 1);
  expect("load forwards its own store before the write", LEGAL);

  begin();
  store(0, X, 1);
  load(0, X, 2);
  store(1, X, 2);
  perform(1, X, 2);
  perform(0, X, 1);
  expect("load reads a write older than its own store", ILLEGAL);

  begin();
  store(0, X, 1);
  load(0, X, 1);
  load(0, Y, 0);
  store(1, Y, 1);
  load(1, Y, 1);
  load(1, X, 0);
  perform(0, X, 1);
  perform(1, Y, 1);
  expect("sb with forwarding", LEGAL);

  begin();
  store(0, X, 1);
  load(0, X, 1);
  fence(0, "r", "r");
  load(0, Y, 0);
  store(1, Y, 1);
  load(1, Y, 1);
  fence(1, "r", "r");
  load(1, X, 0);
  perform(0, X, 1);
  perform(1, Y, 1);
  expect("sb with forwarding and fence r,r", LEGAL);

  begin();
  store(0, X, 1);
  store(0, X, 2);
  load(0, X, 2);
  perform(0, X, 2);
  expect("stores merged into one write", LEGAL);

  /* FENCE.TSO */
  begin();
  load(0, X, 1);
  fence_tso(0);
  store(0, Y, 1);
  load(1, Y, 1);
  fence_tso(1);
  store(1, X, 1);
  perform(0, Y, 1);
  perform(1, X, 1);
  expect("lb fence.tso", ILLEGAL);

  /* LR and SC */
  begin();
  lr(0, X, 0);
  sc(0, X, 1, 1);
  store(1, X, 2);
  perform(0, X, 1);
  perform(1, X, 2);
  expect("lr/sc, other store after the sc", LEGAL);

  begin();
  lr(0, X, 0);
  sc(0, X, 1, 1);
  store(1, X, 2);
  perform(1, X, 2);
  perform(0, X, 1);
  expect("lr/sc, other store between lr source and sc", ILLEGAL);

  begin();
  lr(0, X, 0);
  sc(0, X, 1, 0);
  store(1, X, 2);
  perform(1, X, 2);
  expect("lr/sc, sc fails after other store", LEGAL);

  begin();
  store(1, X, 2);
  lr(0, X, 2);
  sc(0, X, 1, 1);
  perform(1, X, 2);
  perform(0, X, 1);
  expect("lr/sc, lr reads the other store", LEGAL);

  begin();
  sc(0, X, 1, 1);
  perform(0, X, 1);
  expect("sc succeeds with no lr", ILLEGAL);

  /* SC outcome against the reservation rule the testbench gives */
  begin();
  lr(0, X, 0);
  sc(0, X, 1, 0);
  ops[op_count - 1].sc_rule = BLSU_REF_SC_SUCCEEDS;
  expect("sc fails while its reservation held", ILLEGAL);

  begin();
  lr(0, X, 0);
  sc(0, X, 1, 1);
  ops[op_count - 1].sc_rule = BLSU_REF_SC_FAILS;
  perform(0, X, 1);
  expect("sc succeeds after its reservation was cleared", ILLEGAL);

  begin();
  lr(0, X, 0);
  sc(0, X, 1, 0);
  ops[op_count - 1].sc_rule = BLSU_REF_SC_OPEN;
  expect("sc fails where the rule leaves the outcome open", LEGAL);

  begin();
  lr(0, X, 0);
  sc(0, X, 1, 1);
  ops[op_count - 1].sc_rule = BLSU_REF_SC_SUCCEEDS;
  perform(0, X, 1);
  expect("sc succeeds while its reservation held", LEGAL);

  /* AMO */
  begin();
  amo(0, X, AMO_ADD, 1, 0);
  store(1, X, 2);
  perform(0, X, 1);
  perform(1, X, 2);
  expect("amo then other store", LEGAL);

  begin();
  amo(0, X, AMO_ADD, 1, 0);
  store(1, X, 2);
  perform(1, X, 2);
  perform(0, X, 1);
  expect("other store between amo read and write", ILLEGAL);

  begin();
  amo(0, X, AMO_SWAP, 1, 0);
  load(0, X, 1);
  perform(0, X, 1);
  expect("load after own amo reads its value", LEGAL);

  /* acquire and release on AMOs */
  begin();
  store(0, X, 1);
  amo(0, Y, AMO_SWAP | BLSU_REF_FUNC_RL, 1, 0);
  amo(1, Y, AMO_SWAP | BLSU_REF_FUNC_AQ, 2, 1);
  load(1, X, 0);
  perform(0, X, 1);
  perform(0, Y, 1);
  perform(1, Y, 2);
  expect("mp release and acquire", ILLEGAL);

  begin();
  store(0, X, 1);
  amo(0, Y, AMO_SWAP, 1, 0);
  amo(1, Y, AMO_SWAP, 2, 1);
  load(1, X, 0);
  perform(0, X, 1);
  perform(0, Y, 1);
  perform(1, Y, 2);
  expect("mp amo without annotations", LEGAL);

  /* two LSUs */
  wrc("wrc over two lsus", 0, LEGAL);
  wrc("wrc over two lsus, fence rw,rw and r,r", 1, ILLEGAL);
  iriw_beside("iriw, readers beside the writers", 0, LEGAL);
  iriw_beside("iriw, readers beside the writers, fence r,r", 1, ILLEGAL);
  iterations("two iterations in one epoch", 0, LEGAL);
  iterations("two iterations in one epoch, the second reads new then old", 1, ILLEGAL);

  log_round_trip("log round trip, corr old then new", 1, LEGAL);
  log_round_trip("log round trip, corr new then old", 0, ILLEGAL);

  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}
