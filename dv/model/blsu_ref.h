#ifndef BLSU_REF_H
#define BLSU_REF_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/*
 * Ordering checks to come
 *
 * The model executes each hart's ops in program order on one byte memory per
 * address space, which gives the exact load values while the harts of a space
 * use disjoint physical pages. Once harts share memory the sequential value is
 * no longer the only legal one, so the value check moves to an RVWMO checker
 * that reads the records kept here:
 *
 *   - every executed op, as blsu_ref_op_t: hart, program order, class, physical
 *     address, size, the value the design returned and the value the model
 *     expected, the fence sets and the cause;
 *   - every effective cache write, as blsu_ref_write_t, in the global order in
 *     which the cache port accepted it, with hart, line, byte mask and data.
 *
 * The checker will build the coherence order of every byte from the write
 * records, take the reads-from edge of each load from its observed value
 * (forwarding from the hart's own older store or a write in coherence order),
 * and look for cycles over coherence, reads-from, from-reads and preserved
 * program order, with FENCE pred and succ sets and FENCE.TSO handled per the
 * RVWMO rules. LR and SC pairs are checked for atomicity against the write
 * order: no other hart's write to the reserved bytes may fall between the LR's
 * source write and the SC's write when the SC reports success.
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

typedef struct {
  int hart;
  int64_t order;          /* program order within the hart */
  int op;
  int func;
  int size;               /* log2 of the byte count */
  int fence_pred;
  int fence_succ;
  uint64_t va;
  uint64_t pa;
  uint64_t store_data;
  uint64_t observed;      /* value returned by the design */
  uint64_t expected;      /* sequential value */
  int cause;
} blsu_ref_op_t;

typedef struct {
  int64_t order;          /* position in the global write order */
  int hart;
  uint64_t line;          /* physical line address, PA[47:6] */
  uint64_t mask;
  uint8_t data[64];
} blsu_ref_write_t;

/* SETUP */
void blsu_ref_reset(int split_crossing);
void blsu_ref_map(int hart, uint64_t va, uint64_t pa, int status);
void blsu_ref_mem_set(int space, uint64_t pa, uint64_t value);
uint64_t blsu_ref_mem_get(int space, uint64_t pa);
void blsu_ref_bind(int hart, int space);

/* EXECUTION IN PROGRAM ORDER */
int blsu_ref_execute(int hart, int op, int func, uint64_t va, int size, int sign,
                     uint64_t store_data, int fence_pred, int fence_succ, uint64_t observed,
                     uint64_t *value, uint64_t *tval, uint64_t *pa);

/* RECORDS */
void blsu_ref_cache_write(int hart, uint64_t line, uint64_t mask, const uint32_t *data);
int blsu_ref_op_count(void);
int blsu_ref_write_count(void);
const blsu_ref_op_t *blsu_ref_op_record(int index);
const blsu_ref_write_t *blsu_ref_write_record(int index);

#ifdef __cplusplus
}
#endif

#endif
