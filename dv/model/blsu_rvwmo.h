#ifndef BLSU_RVWMO_H
#define BLSU_RVWMO_H

#include <stdio.h>

#include "blsu_ref.h"

#ifdef __cplusplus
extern "C" {
#endif

/*
 * An execution as the checker reads it. Ops of every hart may be interleaved,
 * but each hart's ops must appear in program order. Writes are effective cache
 * or L2 writes in the global order of the coherence point. Bytes that no init
 * record names start as zero.
 */
typedef struct {
  const blsu_ref_op_t *ops;
  int op_count;
  const blsu_ref_write_t *writes;
  int write_count;
  const blsu_ref_init_t *init;
  int init_count;
} blsu_rvwmo_execution_t;

/* Checks one execution. Violations go to report (none printed when NULL).
   Returns the number of violations, 0 for a legal execution. */
int blsu_rvwmo_check_execution(const blsu_rvwmo_execution_t *execution, FILE *report);

/* Checks every epoch of the records blsu_ref keeps, in order, and prints a
   summary and any violation to stdout. Returns the number of violations. */
int blsu_rvwmo_check(void);

/* Writes the records blsu_ref keeps as text, one line each. Returns 0, or -1
   when the file cannot be written. */
int blsu_rvwmo_write_log(const char *path);

/* Checks a log that blsu_rvwmo_write_log wrote, as blsu_rvwmo_check does.
   Returns the number of violations, or -1 for a log that cannot be read. */
int blsu_rvwmo_check_log(const char *path, FILE *report);

#ifdef __cplusplus
}
#endif

#endif
