/* Pamiers-PHY register map */
#ifndef PMR_REGS_H
#define PMR_REGS_H

#include <stdint.h>

#define PMR_ID                0x000u
#define PMR_CTRL              0x004u
#define PMR_STATUS            0x008u
#define PMR_STICKY            0x00Cu
#define PMR_IRQ_EN            0x010u
#define PMR_SETTLE            0x014u
#define PMR_CAL_CFG           0x018u
#define PMR_BAND_MIN          0x01Cu
#define PMR_BAND_MAX          0x020u
#define PMR_RATIO_QMAX        0x024u
#define PMR_RATIO_LIMIT       0x028u
#define PMR_LOST_LIMIT        0x02Cu
#define PMR_TONE_SHORT        0x030u
#define PMR_TONE_LONG         0x034u
#define PMR_TABLE_VALID       0x038u
#define PMR_FAIL_MONO         0x03Cu
#define PMR_FAIL_GAP          0x040u
#define PMR_FAIL_SPAN         0x044u
#define PMR_START_CODE(n)     (0x048u + 4u * ((n) / 4u))
#define PMR_START_CODE_SHIFT(n) (8u * ((n) % 4u))
#define PMR_TBL_SEL           0x058u
#define PMR_PARITY_PI         0x05Cu
#define PMR_TRN_CFG           0x080u
#define PMR_TRN_LAT           0x084u
#define PMR_SWEEP             0x088u
#define PMR_TRK_CFG           0x08Cu
#define PMR_TRK_INTERVAL      0x090u
#define PMR_TRK_STATUS        0x094u
#define PMR_RETRY_CFG         0x098u
#define PMR_WDOG(n)           (0x0A0u + 4u * (n))
#define PMR_WDOG_STATUS       0x0BCu
#define PMR_LANE_RD(l)        (0x0C0u + 4u * (l))
#define PMR_LANE_WR(l)        (0x0D0u + 4u * (l))
#define PMR_LANE_FAIL         0x0E0u
#define PMR_LANE_STATE        0x0E4u
#define PMR_LANE_FALLBACK     0x0E8u
#define PMR_PI_FALLBACK       0x0ECu
#define PMR_RECOV_STATUS      0x0F0u
#define PMR_CODE(n)           (0x100u + 4u * (n))
#define PMR_WORK(n)           (0x140u + 4u * (n))
#define PMR_TRK_EDGE(l)       (0x180u + 4u * (l))
#define PMR_TBL_ENTRY(k)      (0x800u + 4u * (k))

#define PMR_ID_VALUE          0x504D5201u

/* sizes */
#define PMR_PI_NUM            13u
#define PMR_LANE_NUM          4u
#define PMR_CODE_BITS         7u
#define PMR_CODE_MASK         0x7Fu
#define PMR_WDOG_NUM          7u

/* reset values of the read-write registers */
#define PMR_CTRL_RESET        0x00000700u
#define PMR_IRQ_EN_RESET      0x00000000u
#define PMR_SETTLE_RESET      0x00000002u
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
#define PMR_TRK_CFG_RESET     0x0420F232u
#define PMR_TRK_INTERVAL_RESET 1000u
#define PMR_RETRY_CFG_RESET   0x00048903u
#define PMR_WDOG_RESET(n) \
  ((n) == 0u ? 0xFFFFFFu : (n) == 1u ? 0x040000u : (n) <= 3u ? 0x100000u : \
   (n) == 4u ? 0x001000u : (n) == 5u ? 0x000400u : 0x004200u)

/* CTRL */
#define PMR_CTRL_BOOT         (1u << 0)
#define PMR_CTRL_RETRAIN      (1u << 1)
#define PMR_CTRL_RETRAIN_LANES_SHIFT 4u
#define PMR_CTRL_RETRAIN_LANES_MASK  (0xFu << 4)
#define PMR_CTRL_RETRAIN_LANES(v) (((v) & 0xFu) << 4)
#define PMR_CTRL_WL_EN        (1u << 8)
#define PMR_CTRL_RDEYE_EN     (1u << 9)
#define PMR_CTRL_WREYE_EN     (1u << 10)

/* STATUS */
#define PMR_STATUS_STATE(v)   ((v) & 0x1Fu)
#define PMR_STATUS_BUSY       (1u << 8)
#define PMR_STATUS_INIT_DONE  (1u << 9)
#define PMR_STATUS_TONE_LOST  (1u << 10)
#define PMR_STATUS_TONE_OK    (1u << 11)

/* boot states */
#define PMR_BOOT_IDLE         0u
#define PMR_BOOT_TONE         1u
#define PMR_BOOT_CAL          2u
#define PMR_BOOT_FINE         3u
#define PMR_BOOT_START        4u
#define PMR_BOOT_WL           5u
#define PMR_BOOT_RDEYE        6u
#define PMR_BOOT_WREYE        7u
#define PMR_BOOT_FINISH       8u
#define PMR_BOOT_DONE         9u
#define PMR_BOOT_RECHECK      10u

/* STICKY and IRQ_EN */
#define PMR_STK_BOOT_DONE     (1u << 0)
#define PMR_STK_TONE_BAND     (1u << 1)
#define PMR_STK_TONE_RATIO    (1u << 2)
#define PMR_STK_TONE_LOST     (1u << 3)
#define PMR_STK_TABLE_FAIL    (1u << 4)
#define PMR_STK_PARITY        (1u << 5)
#define PMR_STK_PROTO         (1u << 6)
#define PMR_STK_WL_FAIL       (1u << 7)
#define PMR_STK_EYE_FAIL      (1u << 8)
#define PMR_STK_WDOG          (1u << 9)
#define PMR_STK_RETRY         (1u << 10)
#define PMR_STK_FALLBACK      (1u << 11)
#define PMR_STK_LANE_FAULT    (1u << 12)
#define PMR_STK_WIN_DROP      (1u << 13)
#define PMR_STK_RETRAIN_OK    (1u << 14)
#define PMR_STK_RECAL_REFUSED (1u << 15)
#define PMR_STK_ALL           0xFFFFu

/* CAL_CFG */
#define PMR_CAL_SAMPLE_LOG2(v) ((v) & 0xFu)
#define PMR_CAL_MONO_TOL(v)    (((v) & 0x7Fu) << 8)

/* RATIO_QMAX */
#define PMR_RATIO_QMAX_F(v)       ((v) & 0x1FFu)
#define PMR_RATIO_QMAX_SHORT_F(v) (((v) & 0x1FFu) << 16)

/* TRN_CFG */
#define PMR_TRN_WL_VOTES(v)   ((v) & 0xFu)
#define PMR_TRN_WL_CONFIRM(v) (((v) & 0xFu) << 8)
#define PMR_TRN_READS(v)      (((v) & 0xFu) << 16)

/* TRN_LAT */
#define PMR_LAT_MIN(v)        ((v) & 0xFFu)
#define PMR_LAT_MAX(v)        (((v) & 0xFFu) << 8)
#define PMR_WR_LAT(v)         (((v) & 0xFFu) << 16)

/* SWEEP */
#define PMR_SWEEP_FIRST(v)    ((v) & 0x7Fu)
#define PMR_SWEEP_COUNT(v)    (((v) & 0xFFu) << 8)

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
#define PMR_TRK_WIN_LEN_MAX(v) (((v) >> 16) & 0xFFFFu)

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

/* RECOV_STATUS.RECOV_STATE */
#define PMR_RECOV_IDLE        0u
#define PMR_RECOV_WAIT        1u
#define PMR_RECOV_RDEYE       2u
#define PMR_RECOV_WREYE       3u
#define PMR_RECOV_FALLBACK    4u
#define PMR_RECOV_RETRY       5u

/* TRK_EDGE(l), signed, 1/4 step from the working index */
#define PMR_TRK_EDGE_EST(v, e) ((int8_t)(((v) >> (8u * (e))) & 0xFFu))

/* CODE(n) */
#define PMR_CODE_RAW(v)       ((v) & 0x7Fu)
#define PMR_CODE_INDEX(v)     (((v) >> 8) & 0x7Fu)
#define PMR_CODE_RESIDUE(v)   ((int8_t)(((v) >> 16) & 0xFFu))
#define PMR_CODE_BUSY         (1u << 24)
#define PMR_CODE_SETTLED      (1u << 25)

/* WORK(n) */
#define PMR_WORK_INDEX(v)     ((v) & 0x7Fu)
#define PMR_GOOD_INDEX(v)     (((v) >> 8) & 0x7Fu)

/* LANE_FAIL, failing DQ bits of lane l */
#define PMR_LANE_FAIL_BITS(v, l) (((v) >> (8u * (l))) & 0xFFu)

/* PARITY_PI, TABLE_VALID and FAIL_* */
#define PMR_PI_MASK           0x1FFFu

/* TBL_ENTRY(k) */
#define PMR_TBL_CODE(v)       ((v) & 0x7Fu)
#define PMR_TBL_RESIDUE(v)    ((int8_t)(((v) >> 8) & 0xFFu))
#define PMR_TBL_PARITY_BIT    (1u << 16)
#define PMR_TBL_PARITY_ERR    (1u << 17)

/* LANE_RD(l) and LANE_WR(l) */
#define PMR_LANE_WL_EDGE(v)   ((v) & 0x7Fu)
#define PMR_LANE_RD_LEFT(v)   (((v) >> 8) & 0x7Fu)
#define PMR_LANE_RD_RIGHT(v)  (((v) >> 16) & 0x7Fu)
#define PMR_LANE_RD_CENTER(v) (((v) >> 24) & 0x7Fu)
#define PMR_LANE_WR_LEFT(v)   ((v) & 0x7Fu)
#define PMR_LANE_WR_RIGHT(v)  (((v) >> 8) & 0x7Fu)
#define PMR_LANE_WR_CENTER(v) (((v) >> 16) & 0x7Fu)
#define PMR_LANE_WL_OK        (1u << 24)
#define PMR_LANE_RD_OK        (1u << 25)
#define PMR_LANE_WR_OK        (1u << 26)

#endif
