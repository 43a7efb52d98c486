/* ==========================================================================
 * rz_lc_regs.h : line-card VOQ manager register map for software
 * ========================================================================== */

#ifndef RZ_LC_REGS_H
#define RZ_LC_REGS_H

/* Register offsets (bytes) */
#define RZ_LC_APB_ADDR_W                 12u
#define RZ_LC_REG_ID                     0x000u
#define RZ_LC_REG_PARAM                  0x004u
#define RZ_LC_REG_CTRL                   0x008u
#define RZ_LC_REG_COMMAND                0x00Cu
#define RZ_LC_REG_SHARED_SIZE            0x010u
#define RZ_LC_REG_FLUSH                  0x014u
#define RZ_LC_REG_STATUS                 0x018u
#define RZ_LC_REG_FREE_CELLS             0x01Cu
#define RZ_LC_REG_SHARED_USED            0x020u
#define RZ_LC_REG_PG_INDEX               0x024u
#define RZ_LC_REG_PG_MIN                 0x028u
#define RZ_LC_REG_PG_SHARED              0x02Cu
#define RZ_LC_REG_PG_HEADROOM            0x030u
#define RZ_LC_REG_QUEUE_INDEX            0x034u
#define RZ_LC_REG_QUEUE_LENGTH           0x038u
#define RZ_LC_REG_ERR_STATUS             0x080u
#define RZ_LC_REG_ERR_IRQ_EN             0x084u
#define RZ_LC_REG_CLASS_BASE             0x100u
#define RZ_LC_REG_COUNTER_BASE           0x200u
#define RZ_LC_REG_CLASS_DROP_BASE        0x280u

/* ID: identifier, version major and minor */
#define RZ_LC_ID_IDENT                   0x4C43u
#define RZ_LC_ID_MAJOR                   1u
#define RZ_LC_ID_MINOR                   0u
#define RZ_LC_ID_VALUE                   0x4C430100u

/* PARAM fields, one byte each */
#define RZ_LC_PARAM_OUTPUTS_LSB          0u
#define RZ_LC_PARAM_CLASSES_LSB          8u
#define RZ_LC_PARAM_SOURCES_LSB          16u
#define RZ_LC_PARAM_CELLS_LSB            24u

/* CTRL, COMMAND, FLUSH and STATUS fields */
#define RZ_LC_CTRL_ENABLE_BIT            0u
#define RZ_LC_CTRL_ENABLE_RESET          0u
#define RZ_LC_COMMAND_CLEAR_COUNTERS_BIT 0u
#define RZ_LC_FLUSH_OUTPUT_LSB           0u
#define RZ_LC_FLUSH_CLASS_LSB            8u
#define RZ_LC_FLUSH_ALL_BIT              12u
#define RZ_LC_STATUS_FLUSH_BUSY_BIT      0u

/* Class table: four words per class at CLASS_BASE + CLASS_STRIDE x class */
#define RZ_LC_CLASS_STRIDE               16u
#define RZ_LC_CLASS_CTRL_OFFSET          0u
#define RZ_LC_CLASS_MIN_OFFSET           4u
#define RZ_LC_CLASS_HEADROOM_OFFSET      8u
#define RZ_LC_CLASS_XON_OFFSET           12u

/* CLASS_CTRL fields and reset word (lossy, not strict, ALPHA 1, WEIGHT 1) */
#define RZ_LC_CLASS_LOSSLESS_BIT         0u
#define RZ_LC_CLASS_STRICT_BIT           1u
#define RZ_LC_CLASS_ALPHA_LSB            4u
#define RZ_LC_CLASS_WEIGHT_LSB           8u
#define RZ_LC_ALPHA_W                    4u
#define RZ_LC_WEIGHT_W                   8u
#define RZ_LC_CLASS_CTRL_RESET           0x170u

/* ALPHA = 2^(code - ALPHA_ONE) */
#define RZ_LC_ALPHA_ONE                  7u
#define RZ_LC_ALPHA_MAX_CODE             10u

/* ERR_STATUS and ERR_IRQ_EN bits */
#define RZ_LC_ERR_LOSSLESS_DROP          0u
#define RZ_LC_ERR_UNEXPECTED_GRANT       1u
#define RZ_LC_ERR_GRANT_OVERFLOW         2u
#define RZ_LC_ERR_RELEASE                3u
#define RZ_LC_ERR_CFG                    4u
#define RZ_LC_ERR_COUNT                  5u

/* Counter indices; counter k sits at COUNTER_BASE + 4 k */
#define RZ_LC_CNT_ENQUEUED               0u
#define RZ_LC_CNT_DROPPED                1u
#define RZ_LC_CNT_LOSSLESS_DROPS         2u
#define RZ_LC_CNT_DEQUEUED               3u
#define RZ_LC_CNT_FLUSHED                4u
#define RZ_LC_CNT_STALE_GRANTS           5u
#define RZ_LC_CNT_UNEXPECTED_GRANTS      6u
#define RZ_LC_CNT_GRANT_OVERFLOWS        7u
#define RZ_LC_CNT_RELEASE_ERRORS         8u
#define RZ_LC_CNT_PAUSE_ASSERTIONS       9u
#define RZ_LC_CNT_CFG_ERRORS             10u
#define RZ_LC_COUNTER_COUNT              11u

/* Enqueue response reasons */
#define RZ_LC_REASON_W                   3u
#define RZ_LC_REASON_NONE                0u
#define RZ_LC_REASON_DISABLED            1u
#define RZ_LC_REASON_NO_BUFFER           2u
#define RZ_LC_REASON_SHARED_LIMIT        3u
#define RZ_LC_REASON_HEADROOM_FULL       4u

/* Admission regions */
#define RZ_LC_REGION_MIN                 0u
#define RZ_LC_REGION_SHARED              1u
#define RZ_LC_REGION_HEADROOM            2u

/* Report kinds and report word widths */
#define RZ_LC_REP_ARRIVAL                0u
#define RZ_LC_REP_DISCARD                1u
#define RZ_LC_REP_HEAD                   2u
#define RZ_LC_REP_RESYNC                 3u
#define RZ_LC_TDATA_W                    32u
#define RZ_LC_REP_COUNT_W                16u
#define RZ_LC_PORT_FIELD_W               8u
#define RZ_LC_STAMP_W                    17u

/* Depths and timing in cycles */
#define RZ_LC_GRANT_FIFO_DEPTH           4u
#define RZ_LC_RELEASE_FIFO_DEPTH         4u
#define RZ_LC_CFG_SETTLE                 8u
#define RZ_LC_ENQ_RSP_LATENCY            2u

#endif /* RZ_LC_REGS_H */
