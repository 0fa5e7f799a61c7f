#pragma once

#include "../../sw/pmr_regs.h"

// Tracking and recovery registers, until the register header holds them
#ifndef PMR_TRK_CFG
#define PMR_TRK_CFG           0x08Cu
#define PMR_TRK_INTERVAL      0x090u
#define PMR_TRK_STATUS        0x094u
#define PMR_RETRY_CFG         0x098u
#define PMR_WDOG(n)           (0x0A0u + 4u * (n))
#define PMR_WDOG_STATUS       0x0BCu
#define PMR_LANE_STATE        0x0E4u
#define PMR_LANE_FALLBACK     0x0E8u
#define PMR_PI_FALLBACK       0x0ECu
#define PMR_RECOV_STATUS      0x0F0u
#define PMR_TRK_EDGE(l)       (0x180u + 4u * (l))
/* sizes */
#define PMR_PI_NUM            13u
#define PMR_LANE_NUM          4u
#define PMR_CODE_BITS         7u
#define PMR_CODE_MASK         0x7Fu
#define PMR_WDOG_NUM          7u

/* reset values of the read-write registers */
#define PMR_CTRL_RESET        0x00000700u
#define PMR_IRQ_EN_RESET      0x00000000u
#define PMR_SETTLE_RESET      0x00000004u
#define PMR_CAL_CFG_RESET     0x0000400Eu
#define PMR_BAND_MIN_RESET    62415u
#define PMR_BAND_MAX_RESET    74898u
#define PMR_RATIO_QMAX_RESET  0x00080100u
#define PMR_RATIO_LIMIT_RESET 655u
#define PMR_LOST_LIMIT_RESET  64u
#define PMR_START_CODE_RESET  0x00000000u
#define PMR_TBL_SEL_RESET     0x00000000u
#define PMR_TRN_CFG_RESET     0x00040405u
#define PMR_TRN_LAT_RESET     0x00082004u
#define PMR_SWEEP_RESET       0x00008000u
#define PMR_TRK_CFG_RESET     0x0420F122u
#define PMR_TRK_INTERVAL_RESET 1000u
#define PMR_RETRY_CFG_RESET   0x00048903u
#define PMR_WDOG_RESET(n) \
  ((n) == 0u ? 0xFFFFFFu : (n) == 1u ? 0x040000u : (n) <= 3u ? 0x100000u : \
   (n) == 4u ? 0x001000u : (n) == 5u ? 0x000400u : 0x004000u)

#define PMR_CTRL_RETRAIN      (1u << 1)
#define PMR_CTRL_RETRAIN_LANES_SHIFT 4u
#define PMR_CTRL_RETRAIN_LANES_MASK  (0xFu << 4)
#define PMR_CTRL_RETRAIN_LANES(v) (((v) & 0xFu) << 4)
#define PMR_STK_WDOG          (1u << 9)
#define PMR_STK_RETRY         (1u << 10)
#define PMR_STK_FALLBACK      (1u << 11)
#define PMR_STK_LANE_FAULT    (1u << 12)
#define PMR_STK_WIN_DROP      (1u << 13)
#define PMR_STK_RETRAIN_OK    (1u << 14)
#define PMR_STK_RECAL_REFUSED (1u << 15)
#define PMR_STK_ALL           0xFFFFu
/* TRK_CFG */
#define PMR_TRK_TRACK_EN      (1u << 0)
#define PMR_TRK_RECOVER_EN    (1u << 1)
#define PMR_TRK_SPAN_SHIFT    4u
#define PMR_TRK_SPAN_MASK     (0xFu << 4)
#define PMR_TRK_READS_SHIFT   8u
#define PMR_TRK_READS_MASK    (0xFu << 8)
#define PMR_TRK_EDGE_SET_SHIFT 12u
#define PMR_TRK_EDGE_SET_MASK (0xFu << 12)
#define PMR_TRK_HYST_SHIFT    16u
#define PMR_TRK_HYST_MASK     (0xFFu << 16)
#define PMR_TRK_ACC_SHIFT     24u
#define PMR_TRK_ACC_MASK      (0xFu << 24)
#define PMR_TRK_SPAN(v)       (((v) & 0xFu) << 4)
#define PMR_TRK_READS(v)      (((v) & 0xFu) << 8)
#define PMR_TRK_EDGE_SET(v)   (((v) & 0xFu) << 12)
#define PMR_TRK_HYST(v)       (((v) & 0xFFu) << 16)
#define PMR_TRK_ACC(v)        (((v) & 0xFu) << 24)

/* edges of a lane, as bits of TRK_CFG.EDGE_SET */
#define PMR_EDGE_RD_LEFT      0u
#define PMR_EDGE_RD_RIGHT     1u
#define PMR_EDGE_WR_LEFT      2u
#define PMR_EDGE_WR_RIGHT     3u

/* TRK_INTERVAL */
#define PMR_TRK_INTERVAL_MASK 0xFFFFu

/* TRK_STATUS */
#define PMR_TRK_WINDOWS(v)    ((v) & 0xFFFFu)
#define PMR_TRK_WIN_LEN_MAX(v) (((v) >> 16) & 0xFFu)

/* RETRY_CFG */
#define PMR_RETRY_MAX_SHIFT   0u
#define PMR_RETRY_MAX_MASK    0x3u
#define PMR_RETRY_WL_VOTES_SHIFT 8u
#define PMR_RETRY_WL_VOTES_MASK (0xFu << 8)
#define PMR_RETRY_READS_SHIFT 12u
#define PMR_RETRY_READS_MASK  (0xFu << 12)
#define PMR_RETRY_SPAN_SHIFT  16u
#define PMR_RETRY_SPAN_MASK   (0xFu << 16)
#define PMR_RETRY_MAX(v)      ((v) & 0x3u)
#define PMR_RETRY_WL_VOTES(v) (((v) & 0xFu) << 8)
#define PMR_RETRY_READS(v)    (((v) & 0xFu) << 12)
#define PMR_RETRY_SPAN(v)     (((v) & 0xFu) << 16)

/* WDOG(n) and WDOG_STATUS, watchdog numbers */
#define PMR_WDOG_CAL          0u
#define PMR_WDOG_TONE         1u
#define PMR_WDOG_WL           2u
#define PMR_WDOG_EYE          3u
#define PMR_WDOG_WIN          4u
#define PMR_WDOG_PORT         5u
#define PMR_WDOG_STEP         6u
#define PMR_WDOG_BUDGET_MASK  0xFFFFFFu
#define PMR_WDOG_BIT(n)       (1u << (n))
#define PMR_WDOG_STATUS_MASK  0x7Fu

/* LANE_STATE, lane l */
#define PMR_LANE_TRACKED(v, l)     (((v) >> (l)) & 1u)
#define PMR_LANE_FAULTY(v, l)      (((v) >> (4u + (l))) & 1u)
#define PMR_LANE_RETRAINING(v, l)  (((v) >> (8u + (l))) & 1u)
#define PMR_LANE_CENTER_FAIL(v, l) (((v) >> (12u + (l))) & 1u)

/* LANE_FALLBACK and PI_FALLBACK */
#define PMR_LANE_FALLBACK_MASK 0xFu
#define PMR_PI_FALLBACK_MASK  0x1FFFu

/* RECOV_STATUS */
#define PMR_RECOV_STATE(v)    ((v) & 0x7u)
#define PMR_RECOV_LANE(v)     (((v) >> 4) & 0x3u)
#define PMR_RECOV_ATTEMPT(v)  (((v) >> 8) & 0x3u)
#define PMR_RECOV_DETECT(v)   (((v) >> 16) & 0xFFu)

/* TRK_EDGE(l), signed, 1/4 step from the working index */
#define PMR_TRK_EDGE_EST(v, e) ((int8_t)(((v) >> (8u * (e))) & 0xFFu))

/* PARITY_PI, TABLE_VALID and FAIL_* */
#define PMR_PI_MASK           0x1FFFu
#endif

#ifndef PMR_BOOT_RECHECK
#define PMR_BOOT_RECHECK      10u
#endif

#ifndef PMR_RECOV_IDLE
#define PMR_RECOV_IDLE        0u
#define PMR_RECOV_WAIT        1u
#define PMR_RECOV_RDEYE       2u
#define PMR_RECOV_WREYE       3u
#define PMR_RECOV_FALLBACK    4u
#define PMR_RECOV_RETRY       5u
#endif
