/* ==========================================================================
 * rz_regs.h : Ritzville-OCS register map for software
 * ========================================================================== */

#ifndef RZ_REGS_H
#define RZ_REGS_H

/* Register offsets (bytes) */
#define RZ_REG_ID                0x000u
#define RZ_REG_PARAM             0x004u
#define RZ_REG_CTRL              0x008u
#define RZ_REG_COMMAND           0x00Cu
#define RZ_REG_SLOT_LEN          0x010u
#define RZ_REG_FRAME_LEN         0x014u
#define RZ_REG_GUARD_LEN         0x018u
#define RZ_REG_LOOKAHEAD         0x01Cu
#define RZ_REG_THRESHOLD         0x020u
#define RZ_REG_SERVICE_CAP       0x024u
#define RZ_REG_AGE_LIMIT         0x028u
#define RZ_REG_ACK_TIMEOUT       0x02Cu
#define RZ_REG_LFSR_SEED         0x030u
#define RZ_REG_ACTIVE_OFFSET     0x040u
#define RZ_REG_ERR_STATUS        0x080u
#define RZ_REG_ERR_IRQ_EN        0x084u
#define RZ_REG_UNDERFLOW_CAPTURE 0x088u
#define RZ_REG_STATUS            0x08Cu
#define RZ_REG_COUNTER_BASE      0x100u

/* Active copy of a shadow register */
#define RZ_REG_ACTIVE(reg)       ((reg) + RZ_REG_ACTIVE_OFFSET)

/* ID fields: identifier, version major and minor, release 1.0 */
#define RZ_ID_IDENT_LSB          16u
#define RZ_ID_MAJOR_LSB          8u
#define RZ_ID_MINOR_LSB          0u
#define RZ_ID_IDENT              0x525Au
#define RZ_ID_MAJOR              1u
#define RZ_ID_MINOR              0u
#define RZ_ID_VALUE              0x525A0100u

/* CTRL fields */
#define RZ_CTRL_ENABLE_BIT       0u
#define RZ_CTRL_MODE_LSB         1u
#define RZ_CTRL_MODE_MASK        0x6u
#define RZ_CTRL_WEIGHT_BIT       3u

#define RZ_MODE_GREEDY           0u
#define RZ_MODE_ITER             1u
#define RZ_MODE_ASYNC            2u

#define RZ_WEIGHT_LENGTH         0u
#define RZ_WEIGHT_AGE            1u

/* COMMAND fields */
#define RZ_COMMAND_RESEND_BIT         0u
#define RZ_COMMAND_CLEAR_COUNTERS_BIT 1u

/* ERR_STATUS and ERR_IRQ_EN bits */
#define RZ_ERR_UNDERFLOW         0u
#define RZ_ERR_OVERFLOW          1u
#define RZ_ERR_BAD_REPORT        2u
#define RZ_ERR_STALE_GRANT       3u
#define RZ_ERR_LATE_MATCHING     4u
#define RZ_ERR_LATE_ACK          5u
#define RZ_ERR_ACK_TIMEOUT       6u
#define RZ_ERR_BAD_ACK           7u
#define RZ_ERR_SKIPPED_ACK       8u
#define RZ_ERR_CFG               9u
#define RZ_ERR_COUNT             10u

/* Counter indices; counter k sits at RZ_REG_COUNTER_BASE + 4 k */
#define RZ_CNT_FRAMES            0u
#define RZ_CNT_MATCHINGS         1u
#define RZ_CNT_MATCHED_PAIRS     2u
#define RZ_CNT_GRANTS            3u
#define RZ_CNT_COMMANDS          4u
#define RZ_CNT_ACKS              5u
#define RZ_CNT_RELEASES          6u
#define RZ_CNT_CAP_EXPIRIES      7u
#define RZ_CNT_LATE_MATCHINGS    8u
#define RZ_CNT_STALE_GRANTS      9u
#define RZ_CNT_UNDERFLOWS        10u
#define RZ_CNT_OVERFLOWS         11u
#define RZ_CNT_BAD_REPORTS       12u
#define RZ_CNT_LATE_ACKS         13u
#define RZ_CNT_ACK_TIMEOUTS      14u
#define RZ_CNT_BAD_ACKS          15u
#define RZ_CNT_SKIPPED_ACKS      16u
#define RZ_CNT_CFG_ERRORS        17u
#define RZ_COUNTER_COUNT         18u

#define RZ_REG_COUNTER(index)    (RZ_REG_COUNTER_BASE + 4u * (index))

#endif /* RZ_REGS_H */
