/* Pamiers-PHY register map */
#ifndef PMR_REGS_H
#define PMR_REGS_H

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
#define PMR_LANE_RD(l)        (0x0C0u + 4u * (l))
#define PMR_LANE_WR(l)        (0x0D0u + 4u * (l))
#define PMR_LANE_FAIL         0x0E0u
#define PMR_CODE(n)           (0x100u + 4u * (n))
#define PMR_WORK(n)           (0x140u + 4u * (n))
#define PMR_TBL_ENTRY(k)      (0x800u + 4u * (k))

#define PMR_ID_VALUE          0x504D5201u

/* CTRL */
#define PMR_CTRL_BOOT         (1u << 0)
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
