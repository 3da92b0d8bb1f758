/* Register map of the bubup-LSU, as seen by software. */
#ifndef BLSU_REGS_H
#define BLSU_REGS_H

#include <stdint.h>

/* Offsets */
#define BLSU_MODE             0x000u
#define BLSU_MSHR_QUOTA       0x008u
#define BLSU_REPLAY_CAP       0x010u
#define BLSU_PREDICTOR        0x018u
#define BLSU_COUNTERS(thread) (0x100u + 0x80u * (uint32_t)(thread))

/* MODE */
#define BLSU_MODE_STRICT      (1ull << 0)
#define BLSU_MODE_PENDING     (1ull << 1)

/* MSHR_QUOTA, shared mode only; written values are clamped to 1..15 */
#define BLSU_MSHR_QUOTA_T0_SHIFT 0
#define BLSU_MSHR_QUOTA_T1_SHIFT 8
#define BLSU_MSHR_QUOTA_MASK     0x1full
#define BLSU_MSHR_QUOTA_MIN      1u
#define BLSU_MSHR_QUOTA_MAX      15u
#define BLSU_MSHR_QUOTA_RESET    12u

/* REPLAY_CAP; written values are clamped to 1..64 */
#define BLSU_REPLAY_CAP_T0_SHIFT 0
#define BLSU_REPLAY_CAP_T1_SHIFT 8
#define BLSU_REPLAY_CAP_MASK     0x7full
#define BLSU_REPLAY_CAP_MIN      1u
#define BLSU_REPLAY_CAP_MAX      64u
#define BLSU_REPLAY_CAP_RESET    8u

/* PREDICTOR */
#define BLSU_PREDICTOR_ENABLE          (1ull << 0)
#define BLSU_PREDICTOR_CLEAR           (1ull << 1)
#define BLSU_PREDICTOR_INTERVAL_SHIFT  32
#define BLSU_PREDICTOR_INTERVAL_MASK   0xffffffffull

/* Per-thread counters, 32 bits, read-only, a write clears one */
#define BLSU_CNT_LOADS            0x00u
#define BLSU_CNT_STORES           0x08u
#define BLSU_CNT_FORWARDS         0x10u
#define BLSU_CNT_REPLAY_TLB       0x18u
#define BLSU_CNT_REPLAY_MISS      0x20u
#define BLSU_CNT_REPLAY_NO_MSHR   0x28u
#define BLSU_CNT_REPLAY_FWD_DATA  0x30u
#define BLSU_CNT_REPLAY_PARTIAL   0x38u
#define BLSU_CNT_REPLAY_BUSY      0x40u
#define BLSU_CNT_VIOLATIONS       0x48u
#define BLSU_CNT_SNOOP_REPLAYS    0x50u
#define BLSU_CNT_QUOTA_STALLS     0x58u
#define BLSU_CNT_DROPPED_OPERANDS 0x60u
#define BLSU_CNT_STORESET_WAITS   0x68u
#define BLSU_COUNTERS_PER_THREAD  14u

#endif
