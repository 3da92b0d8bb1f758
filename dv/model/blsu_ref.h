#ifndef BLSU_REF_H
#define BLSU_REF_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/*
 * The model executes each hart's ops in program order on one byte memory per
 * address space, which gives the exact load values while the harts of a space
 * use disjoint physical pages. Every executed op and every effective cache
 * write is also recorded for the RVWMO checker (blsu_rvwmo.h), which needs no
 * sequential value and so still holds once harts share memory.
 *
 * A call of blsu_ref_mem_set after any op or write was recorded opens a new
 * epoch, as the testbench does when it reloads memory after a block reset.
 * The checker takes each epoch on its own.
 */

/* page status of blsu_ref_map */
enum {
  BLSU_REF_PAGE_OK = 0,
  BLSU_REF_PAGE_FAULT = 1,
  BLSU_REF_PAGE_ACCESS_FAULT = 2
};

/* op classes, the codes of op_class_e */
enum {
  BLSU_REF_LOAD = 0,
  BLSU_REF_STORE = 1,
  BLSU_REF_LR = 2,
  BLSU_REF_SC = 3,
  BLSU_REF_AMO = 4,
  BLSU_REF_FENCE = 5,
  BLSU_REF_FENCE_TSO = 6
};

/* causes, the codes of exc_cause_e */
enum {
  BLSU_REF_EXC_NONE = 0,
  BLSU_REF_EXC_LOAD_MISALIGNED = 4,
  BLSU_REF_EXC_LOAD_ACCESS = 5,
  BLSU_REF_EXC_STORE_MISALIGNED = 6,
  BLSU_REF_EXC_STORE_ACCESS = 7,
  BLSU_REF_EXC_LOAD_PAGE = 13,
  BLSU_REF_EXC_STORE_PAGE = 15
};

/* AMO function in func bits 4:0, release in bit 5, acquire in bit 6 */
#define BLSU_REF_FUNC_AMO 0x1f
#define BLSU_REF_FUNC_RL 0x20
#define BLSU_REF_FUNC_AQ 0x40

/* SC outcome that the reservation rule of the specification demands */
enum {
  BLSU_REF_SC_NO_RULE = 0,
  BLSU_REF_SC_SUCCEEDS = 1,
  BLSU_REF_SC_FAILS = 2,
  BLSU_REF_SC_OPEN = 3      /* a case the rule leaves open, either outcome */
};

typedef struct {
  int hart;
  int space;
  int64_t order;          /* program order within the hart */
  int64_t cycle;          /* last blsu_ref_set_cycle value at execution */
  int op;
  int func;
  int size;               /* log2 of the byte count */
  int sign;
  int fence_pred;
  int fence_succ;
  uint64_t va;
  uint64_t pa;
  uint64_t pa_high;       /* PA of the first byte past the 8-byte word, crossing ops only */
  uint64_t store_data;
  uint64_t observed;      /* value returned by the design */
  uint64_t expected;      /* sequential value */
  int cause;
  int sc_rule;            /* SC only, BLSU_REF_SC_NO_RULE unless the testbench gave one */
} blsu_ref_op_t;

typedef struct {
  int64_t order;          /* position in the global write order */
  int64_t cycle;
  int hart;
  int space;
  uint64_t line;          /* physical line address, PA[47:6] */
  uint64_t mask;
  uint8_t data[64];
} blsu_ref_write_t;

typedef struct {
  int space;
  uint64_t pa;            /* 8-byte aligned */
  uint64_t value;
} blsu_ref_init_t;

typedef struct {
  int op_begin;
  int op_end;
  int write_begin;
  int write_end;
  int init_begin;
  int init_end;
} blsu_ref_epoch_t;

/* SETUP */
void blsu_ref_reset(int split_crossing);
void blsu_ref_map(int hart, uint64_t va, uint64_t pa, int status);
void blsu_ref_mem_set(int space, uint64_t pa, uint64_t value);
uint64_t blsu_ref_mem_get(int space, uint64_t pa);
void blsu_ref_bind(int hart, int space);
/* word-crossing accesses split in two halves (1) or address-misaligned (0) */
void blsu_ref_split_mode(int split_crossing);

/* EXECUTION IN PROGRAM ORDER */
int blsu_ref_execute(int hart, int op, int func, uint64_t va, int size, int sign,
                     uint64_t store_data, int fence_pred, int fence_succ, uint64_t observed,
                     uint64_t *value, uint64_t *tval, uint64_t *pa);

/* Outcome for the hart's next SC, judged by the testbench from the timing of its
   reservation. Without one the SC follows the model's own LR since the last SC. */
void blsu_ref_sc_rule(int hart, int rule);

/* RECORDS */
void blsu_ref_cache_write(int hart, uint64_t line, uint64_t mask, const uint32_t *data);
void blsu_ref_set_cycle(int64_t cycle);
/* PA of the second half of the last executed op, 0 unless it was split */
uint64_t blsu_ref_pa_high(void);
int blsu_ref_op_count(void);
int blsu_ref_write_count(void);
const blsu_ref_op_t *blsu_ref_op_record(int index);
const blsu_ref_write_t *blsu_ref_write_record(int index);
int blsu_ref_epoch_count(void);
const blsu_ref_epoch_t *blsu_ref_epoch_record(int index);
const blsu_ref_init_t *blsu_ref_init_record(int index);
uint64_t blsu_ref_amo_result(int func, uint64_t old, uint64_t operand, int bytes);

#ifdef __cplusplus
}
#endif

#endif
