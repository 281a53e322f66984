/* Nagoya-BF register map, line flags and stream bits */
#ifndef NBF_REGS_H
#define NBF_REGS_H

/* Register offsets */
#define NBF_REG_ID                0x000u
#define NBF_REG_VERSION           0x004u
#define NBF_REG_CTRL              0x008u
#define NBF_REG_STATUS            0x00Cu
#define NBF_REG_FRAME_BASE        0x010u
#define NBF_REG_FRAME_STRIDE      0x014u
#define NBF_REG_FRAME_LINES       0x018u
#define NBF_REG_FRAME_MODE        0x01Cu
#define NBF_REG_FRAME_LENGTH      0x020u
#define NBF_REG_STUCK_RUN         0x024u
#define NBF_REG_WATCHDOG          0x028u
#define NBF_REG_OUT_SHIFT         0x02Cu
#define NBF_REG_CH_ENABLE_LO      0x030u
#define NBF_REG_CH_ENABLE_HI      0x034u
#define NBF_REG_IRQ_STATUS        0x040u
#define NBF_REG_IRQ_ENABLE        0x044u
#define NBF_REG_LAST_STATUS       0x050u
#define NBF_REG_LAST_INFO         0x054u
#define NBF_REG_LAST_SAT_LO       0x060u
#define NBF_REG_LAST_SAT_HI       0x064u
#define NBF_REG_LAST_STUCK_LO     0x068u
#define NBF_REG_LAST_STUCK_HI     0x06Cu
#define NBF_REG_LAST_MIS_LO       0x070u
#define NBF_REG_LAST_MIS_HI       0x074u
#define NBF_REG_LAST_EXCL_LO      0x078u
#define NBF_REG_LAST_EXCL_HI      0x07Cu
#define NBF_REG_ERRLOG_POP        0x080u
#define NBF_REG_ERRLOG_STATUS     0x084u
#define NBF_REG_CURRENT           0x088u
#define NBF_REG_COUNTER_CLEAR     0x08Cu

/* Counters, 32-bit saturating */
#define NBF_REG_CNT_LINES             0x090u
#define NBF_REG_CNT_DAMAGED           0x094u
#define NBF_REG_CNT_TABLE_CRC         0x098u
#define NBF_REG_CNT_TABLE_AXI         0x09Cu
#define NBF_REG_CNT_TABLE_FORMAT      0x0A0u
#define NBF_REG_CNT_TABLE_NOT_READY   0x0A4u
#define NBF_REG_CNT_MISSING_TRIGGER   0x0A8u
#define NBF_REG_CNT_ABORTED           0x0ACu
#define NBF_REG_CNT_EMPTY             0x0B0u
#define NBF_REG_CNT_TRUNCATED         0x0B4u
#define NBF_REG_CNT_DELAY_CLAMPED     0x0B8u
#define NBF_REG_CNT_OUTPUT_SAT        0x0BCu
#define NBF_REG_CNT_NO_CHANNELS       0x0C0u
#define NBF_REG_CNT_CHANNEL_SAT       0x0C4u
#define NBF_REG_CNT_CHANNEL_FAULT     0x0C8u
#define NBF_REG_CNT_TX_SKIPPED        0x0CCu
#define NBF_CNT_COUNT                 16u
#define NBF_REG_CNT_FLAG(bit)         (NBF_REG_CNT_TABLE_CRC + 4u * (bit))

/* Coefficient shadow bank, h[phase][tap] */
#define NBF_REG_COEF_BASE         0x100u
#define NBF_COEF_COUNT            64u
#define NBF_COEF_PHASES           16u
#define NBF_COEF_TAPS             4u
#define NBF_REG_COEF(phase, tap)  (NBF_REG_COEF_BASE + 4u * (NBF_COEF_TAPS * (phase) + (tap)))
#define NBF_COEF_MASK             0x3FFFu
#define NBF_COEF_UNITY            4096

/* Reset values that are not zero */
#define NBF_ID_RESET              0x4E424631u
#define NBF_VERSION_RESET         0x00010000u
#define NBF_FRAME_LINES_RESET     1u
#define NBF_FRAME_MODE_RESET      0x00400002u
#define NBF_FRAME_LENGTH_RESET    1024u
#define NBF_STUCK_RUN_RESET       256u
#define NBF_WATCHDOG_RESET        0x10000u
#define NBF_OUT_SHIFT_RESET       4u
#define NBF_CH_ENABLE_LO_RESET    0xFFFFFFFFu
#define NBF_CH_ENABLE_HI_RESET    0xFFFFFFFFu

/* CTRL */
#define NBF_CTRL_ENABLE_SHIFT         0u
#define NBF_CTRL_ENABLE_MASK          0x1u
#define NBF_CTRL_COMMIT_SHIFT         1u
#define NBF_CTRL_COMMIT_MASK          0x2u
#define NBF_CTRL_STOP_SHIFT           2u
#define NBF_CTRL_STOP_MASK            0x4u
#define NBF_CTRL_COEF_COMMIT_SHIFT    3u
#define NBF_CTRL_COEF_COMMIT_MASK     0x8u

/* STATUS */
#define NBF_STATUS_LOCKED_SHIFT        0u
#define NBF_STATUS_LOCKED_MASK         0x1u
#define NBF_STATUS_FRAME_ACTIVE_SHIFT  1u
#define NBF_STATUS_FRAME_ACTIVE_MASK   0x2u
#define NBF_STATUS_BUSY_SHIFT          2u
#define NBF_STATUS_BUSY_MASK           0x4u
#define NBF_STATUS_FETCH_BUSY_SHIFT    3u
#define NBF_STATUS_FETCH_BUSY_MASK     0x8u
#define NBF_STATUS_COEF_PENDING_SHIFT  4u
#define NBF_STATUS_COEF_PENDING_MASK   0x10u

/* Frame and settings */
#define NBF_FRAME_LINES_MASK          0xFFFFu
#define NBF_FRAME_MODE_BEAMS_SHIFT    0u
#define NBF_FRAME_MODE_BEAMS_MASK     0x3u
#define NBF_FRAME_MODE_HALF_SHIFT     2u
#define NBF_FRAME_MODE_HALF_MASK      0x4u
#define NBF_FRAME_MODE_FIRST_SHIFT    8u
#define NBF_FRAME_MODE_FIRST_MASK     0x3F00u
#define NBF_FRAME_MODE_WIDTH_SHIFT    16u
#define NBF_FRAME_MODE_WIDTH_MASK     0x7F0000u
#define NBF_FRAME_LENGTH_MASK         0x7FFFu
#define NBF_STUCK_RUN_MASK            0xFFFFu
#define NBF_WATCHDOG_MASK             0xFFFFFFu
#define NBF_OUT_SHIFT_MASK            0xFu

/* IRQ_STATUS and IRQ_ENABLE share the bits */
#define NBF_IRQ_STATUS_LINE_DONE_SHIFT        0u
#define NBF_IRQ_STATUS_LINE_DONE_MASK         0x1u
#define NBF_IRQ_STATUS_LINE_DAMAGED_SHIFT     1u
#define NBF_IRQ_STATUS_LINE_DAMAGED_MASK      0x2u
#define NBF_IRQ_STATUS_TABLE_ERROR_SHIFT      2u
#define NBF_IRQ_STATUS_TABLE_ERROR_MASK       0x4u
#define NBF_IRQ_STATUS_MISSING_TRIGGER_SHIFT  3u
#define NBF_IRQ_STATUS_MISSING_TRIGGER_MASK   0x8u
#define NBF_IRQ_STATUS_TRUNCATED_SHIFT        4u
#define NBF_IRQ_STATUS_TRUNCATED_MASK         0x10u
#define NBF_IRQ_STATUS_LOG_OVERFLOW_SHIFT     5u
#define NBF_IRQ_STATUS_LOG_OVERFLOW_MASK      0x20u
#define NBF_IRQ_STATUS_COUNTER_SAT_SHIFT      6u
#define NBF_IRQ_STATUS_COUNTER_SAT_MASK       0x40u
#define NBF_IRQ_ALL_MASK                      0x7Fu

/* LAST_STATUS and LAST_INFO */
#define NBF_LAST_STATUS_LINE_SHIFT     0u
#define NBF_LAST_STATUS_LINE_MASK      0xFFFFu
#define NBF_LAST_STATUS_FLAGS_SHIFT    16u
#define NBF_LAST_STATUS_FLAGS_MASK     0xFFFF0000u
#define NBF_LAST_INFO_DELIVERED_SHIFT  0u
#define NBF_LAST_INFO_DELIVERED_MASK   0x7FFFu

/* Error log */
#define NBF_ERRLOG_DEPTH                16u
#define NBF_ERRLOG_POP_LINE_SHIFT       0u
#define NBF_ERRLOG_POP_LINE_MASK        0xFFFFu
#define NBF_ERRLOG_POP_FLAGS_SHIFT      16u
#define NBF_ERRLOG_POP_FLAGS_MASK       0x3FFF0000u
#define NBF_ERRLOG_POP_VALID_SHIFT      31u
#define NBF_ERRLOG_POP_VALID_MASK       0x80000000u
#define NBF_ERRLOG_STATUS_COUNT_SHIFT   0u
#define NBF_ERRLOG_STATUS_COUNT_MASK    0x1Fu
#define NBF_ERRLOG_STATUS_OVERFLOW_SHIFT 8u
#define NBF_ERRLOG_STATUS_OVERFLOW_MASK 0x100u
#define NBF_ERRLOG_STATUS_LOST_SHIFT    16u
#define NBF_ERRLOG_STATUS_LOST_MASK     0xFFFF0000u

/* CURRENT */
#define NBF_CURRENT_NEXT_LINE_SHIFT    0u
#define NBF_CURRENT_NEXT_LINE_MASK     0xFFFFu
#define NBF_CURRENT_FETCH_STATE_SHIFT  16u
#define NBF_CURRENT_FETCH_STATE_MASK   0x70000u
#define NBF_FETCH_STATE_IDLE           0u
#define NBF_FETCH_STATE_FETCHING       1u
#define NBF_FETCH_STATE_GOOD           2u
#define NBF_FETCH_STATE_DRAINING       3u

/* COUNTER_CLEAR */
#define NBF_COUNTER_CLEAR_COUNTERS_MASK  0x1u
#define NBF_COUNTER_CLEAR_ERRLOG_MASK    0x2u

/* Line flags, bits 47:32 of the end-of-line status word */
#define NBF_FLAG_TABLE_CRC_BIT          0u
#define NBF_FLAG_TABLE_AXI_BIT          1u
#define NBF_FLAG_TABLE_FORMAT_BIT       2u
#define NBF_FLAG_TABLE_NOT_READY_BIT    3u
#define NBF_FLAG_MISSING_TRIGGER_BIT    4u
#define NBF_FLAG_ABORTED_BIT            5u
#define NBF_FLAG_EMPTY_BIT              6u
#define NBF_FLAG_TRUNCATED_BIT          7u
#define NBF_FLAG_DELAY_CLAMPED_BIT      8u
#define NBF_FLAG_OUTPUT_SAT_BIT         9u
#define NBF_FLAG_NO_CHANNELS_BIT        10u
#define NBF_FLAG_CHANNEL_SAT_BIT        11u
#define NBF_FLAG_CHANNEL_FAULT_BIT      12u
#define NBF_FLAG_TX_SKIPPED_BIT         13u
#define NBF_FLAG_TABLE_CRC              (1u << NBF_FLAG_TABLE_CRC_BIT)
#define NBF_FLAG_TABLE_AXI              (1u << NBF_FLAG_TABLE_AXI_BIT)
#define NBF_FLAG_TABLE_FORMAT           (1u << NBF_FLAG_TABLE_FORMAT_BIT)
#define NBF_FLAG_TABLE_NOT_READY        (1u << NBF_FLAG_TABLE_NOT_READY_BIT)
#define NBF_FLAG_MISSING_TRIGGER        (1u << NBF_FLAG_MISSING_TRIGGER_BIT)
#define NBF_FLAG_ABORTED                (1u << NBF_FLAG_ABORTED_BIT)
#define NBF_FLAG_EMPTY                  (1u << NBF_FLAG_EMPTY_BIT)
#define NBF_FLAG_TRUNCATED              (1u << NBF_FLAG_TRUNCATED_BIT)
#define NBF_FLAG_DELAY_CLAMPED          (1u << NBF_FLAG_DELAY_CLAMPED_BIT)
#define NBF_FLAG_OUTPUT_SAT             (1u << NBF_FLAG_OUTPUT_SAT_BIT)
#define NBF_FLAG_NO_CHANNELS            (1u << NBF_FLAG_NO_CHANNELS_BIT)
#define NBF_FLAG_CHANNEL_SAT            (1u << NBF_FLAG_CHANNEL_SAT_BIT)
#define NBF_FLAG_CHANNEL_FAULT          (1u << NBF_FLAG_CHANNEL_FAULT_BIT)
#define NBF_FLAG_TX_SKIPPED             (1u << NBF_FLAG_TX_SKIPPED_BIT)
#define NBF_FLAG_COUNT                  14u

/* A line with any of these flags is invalid and has no data beats */
#define NBF_FLAGS_INVALID  (NBF_FLAG_TABLE_CRC | NBF_FLAG_TABLE_AXI | NBF_FLAG_TABLE_FORMAT | \
                            NBF_FLAG_TABLE_NOT_READY | NBF_FLAG_MISSING_TRIGGER | NBF_FLAG_EMPTY)

/* End-of-line status word (64-bit tdata) */
#define NBF_EOL_LINE_SHIFT       0u
#define NBF_EOL_LINE_MASK        0xFFFFull
#define NBF_EOL_DELIVERED_SHIFT  16u
#define NBF_EOL_DELIVERED_MASK   0x7FFF0000ull
#define NBF_EOL_FLAGS_SHIFT      32u
#define NBF_EOL_FLAGS_MASK       0xFFFF00000000ull

/* TUSER bits of the beam stream */
#define NBF_TUSER_EOL_BIT   0u
#define NBF_TUSER_SAT_BIT   1u
#define NBF_TUSER_NOCH_BIT  2u
#define NBF_TUSER_EOL       (1u << NBF_TUSER_EOL_BIT)
#define NBF_TUSER_SAT       (1u << NBF_TUSER_SAT_BIT)
#define NBF_TUSER_NOCH      (1u << NBF_TUSER_NOCH_BIT)

#endif /* NBF_REGS_H */
