/* Nagoya-BF transmit beamformer register map, event flags and interrupts */
#ifndef NBF_TX_REGS_H
#define NBF_TX_REGS_H

/* Register offsets */
#define NBF_TX_REG_ID                  0x000u
#define NBF_TX_REG_VERSION             0x004u
#define NBF_TX_REG_CTRL                0x008u
#define NBF_TX_REG_STATUS              0x00Cu
#define NBF_TX_REG_FRAME_BASE          0x010u
#define NBF_TX_REG_FRAME_STRIDE        0x014u
#define NBF_TX_REG_FRAME_EVENTS        0x018u
#define NBF_TX_REG_FRAME_REPEAT        0x01Cu
#define NBF_TX_REG_T0_OFFSET           0x020u
#define NBF_TX_REG_DEAD_TIME           0x024u
#define NBF_TX_REG_MAX_ON              0x028u
#define NBF_TX_REG_ABORT_CLAMP         0x02Cu
#define NBF_TX_REG_FALLBACK_INTERVAL   0x030u
#define NBF_TX_REG_SYNC_TIMEOUT        0x034u
#define NBF_TX_REG_RX_TRIG_DEFAULT     0x038u
#define NBF_TX_REG_IRQ_STATUS          0x040u
#define NBF_TX_REG_IRQ_ENABLE          0x044u
#define NBF_TX_REG_LAST_STATUS         0x050u
#define NBF_TX_REG_LAST_EVENT          0x054u
#define NBF_TX_REG_CURRENT             0x058u
#define NBF_TX_REG_ERRLOG_HEAD         0x080u
#define NBF_TX_REG_ERRLOG_POP          0x084u
#define NBF_TX_REG_ERRLOG_STATUS       0x088u
#define NBF_TX_REG_COUNTER_CLEAR       0x08Cu

/* Counters, 32-bit saturating */
#define NBF_TX_REG_CNT_FIRED           0x090u
#define NBF_TX_REG_CNT_SKIPPED         0x094u
#define NBF_TX_REG_CNT_NOT_READY       0x098u
#define NBF_TX_REG_CNT_CRC             0x09Cu
#define NBF_TX_REG_CNT_AXI             0x0A0u
#define NBF_TX_REG_CNT_FORMAT          0x0A4u
#define NBF_TX_REG_CNT_INHIBITED       0x0A8u
#define NBF_TX_REG_CNT_BUSY            0x0ACu
#define NBF_TX_REG_CNT_SYNC_MISSING    0x0B0u
#define NBF_TX_REG_CNT_ABORTED         0x0B4u
#define NBF_TX_REG_CNT_SYNC_EARLY      0x0B8u
#define NBF_TX_CNT_COUNT               11u
#define NBF_TX_REG_CNT_FLAG(bit)       (NBF_TX_REG_CNT_NOT_READY + 4u * (bit))

/* Reset values that are not zero */
#define NBF_TX_ID_RESET                0x4E425458u
#define NBF_TX_VERSION_RESET           0x00010000u
#define NBF_TX_FRAME_STRIDE_RESET      0x100u
#define NBF_TX_FRAME_EVENTS_RESET      1u
#define NBF_TX_FRAME_REPEAT_RESET      1u
#define NBF_TX_DEAD_TIME_RESET         1u
#define NBF_TX_MAX_ON_RESET            2047u
#define NBF_TX_ABORT_CLAMP_RESET       8u
#define NBF_TX_FALLBACK_INTERVAL_RESET 4096u
#define NBF_TX_SYNC_TIMEOUT_RESET      0x10000u
#define NBF_TX_RX_TRIG_DEFAULT_RESET   1u

/* CTRL */
#define NBF_TX_CTRL_ENABLE_SHIFT       0u
#define NBF_TX_CTRL_ENABLE_MASK        0x1u
#define NBF_TX_CTRL_COMMIT_SHIFT       1u
#define NBF_TX_CTRL_COMMIT_MASK        0x2u
#define NBF_TX_CTRL_STOP_SHIFT         2u
#define NBF_TX_CTRL_STOP_MASK          0x4u
#define NBF_TX_CTRL_ABORT_SHIFT        3u
#define NBF_TX_CTRL_ABORT_MASK         0x8u
#define NBF_TX_CTRL_EXTERNAL_SHIFT     4u
#define NBF_TX_CTRL_EXTERNAL_MASK      0x10u
#define NBF_TX_CTRL_ALIGN_SHIFT        5u
#define NBF_TX_CTRL_ALIGN_MASK         0x20u

/* STATUS */
#define NBF_TX_STATUS_RUNNING_SHIFT         0u
#define NBF_TX_STATUS_RUNNING_MASK          0x1u
#define NBF_TX_STATUS_FETCH_BUSY_SHIFT      1u
#define NBF_TX_STATUS_FETCH_BUSY_MASK       0x2u
#define NBF_TX_STATUS_ARRAY_BUSY_SHIFT      2u
#define NBF_TX_STATUS_ARRAY_BUSY_MASK       0x4u
#define NBF_TX_STATUS_INHIBIT_SHIFT         3u
#define NBF_TX_STATUS_INHIBIT_MASK          0x8u
#define NBF_TX_STATUS_COMMIT_PENDING_SHIFT  4u
#define NBF_TX_STATUS_COMMIT_PENDING_MASK   0x10u
#define NBF_TX_STATUS_WAITING_SHIFT         5u
#define NBF_TX_STATUS_WAITING_MASK          0x20u

/* Frame settings, read back as written */
#define NBF_TX_FRAME_BASE_ADDR_SHIFT             8u
#define NBF_TX_FRAME_BASE_ADDR_MASK              0xFFFFFF00u
#define NBF_TX_FRAME_STRIDE_BYTES_SHIFT          8u
#define NBF_TX_FRAME_STRIDE_BYTES_MASK           0xFFFFFF00u
#define NBF_TX_FRAME_EVENTS_COUNT_SHIFT          0u
#define NBF_TX_FRAME_EVENTS_COUNT_MASK           0xFFFFu
#define NBF_TX_FRAME_REPEAT_COUNT_SHIFT          0u
#define NBF_TX_FRAME_REPEAT_COUNT_MASK           0xFFFFu
#define NBF_TX_T0_OFFSET_CYCLES_SHIFT            0u
#define NBF_TX_T0_OFFSET_CYCLES_MASK             0xFFFFu
#define NBF_TX_DEAD_TIME_CYCLES_SHIFT            0u
#define NBF_TX_DEAD_TIME_CYCLES_MASK             0xFu
#define NBF_TX_MAX_ON_CYCLES_SHIFT               0u
#define NBF_TX_MAX_ON_CYCLES_MASK                0x7FFu
#define NBF_TX_ABORT_CLAMP_CYCLES_SHIFT          0u
#define NBF_TX_ABORT_CLAMP_CYCLES_MASK           0x3Fu
#define NBF_TX_FALLBACK_INTERVAL_CYCLES_SHIFT    0u
#define NBF_TX_FALLBACK_INTERVAL_CYCLES_MASK     0xFFFFFFu
#define NBF_TX_SYNC_TIMEOUT_CYCLES_SHIFT         0u
#define NBF_TX_SYNC_TIMEOUT_CYCLES_MASK          0xFFFFFFu
#define NBF_TX_RX_TRIG_DEFAULT_FLAG_SHIFT        0u
#define NBF_TX_RX_TRIG_DEFAULT_FLAG_MASK         0x1u

/* Interrupt bits, shared by IRQ_STATUS and IRQ_ENABLE */
#define NBF_TX_IRQ_FRAME_DONE_BIT      0u
#define NBF_TX_IRQ_SKIPPED_BIT         1u
#define NBF_TX_IRQ_DESC_ERROR_BIT      2u
#define NBF_TX_IRQ_ABORTED_BIT         3u
#define NBF_TX_IRQ_SYNC_EARLY_BIT      4u
#define NBF_TX_IRQ_INHIBIT_BIT         5u
#define NBF_TX_IRQ_LOG_OVERFLOW_BIT    6u
#define NBF_TX_IRQ_COUNTER_SAT_BIT     7u
#define NBF_TX_IRQ_FRAME_DONE          (1u << NBF_TX_IRQ_FRAME_DONE_BIT)
#define NBF_TX_IRQ_SKIPPED             (1u << NBF_TX_IRQ_SKIPPED_BIT)
#define NBF_TX_IRQ_DESC_ERROR          (1u << NBF_TX_IRQ_DESC_ERROR_BIT)
#define NBF_TX_IRQ_ABORTED             (1u << NBF_TX_IRQ_ABORTED_BIT)
#define NBF_TX_IRQ_SYNC_EARLY          (1u << NBF_TX_IRQ_SYNC_EARLY_BIT)
#define NBF_TX_IRQ_INHIBIT             (1u << NBF_TX_IRQ_INHIBIT_BIT)
#define NBF_TX_IRQ_LOG_OVERFLOW        (1u << NBF_TX_IRQ_LOG_OVERFLOW_BIT)
#define NBF_TX_IRQ_COUNTER_SAT         (1u << NBF_TX_IRQ_COUNTER_SAT_BIT)
#define NBF_TX_IRQ_ALL_MASK            0xFFu

/* LAST_STATUS, LAST_EVENT and CURRENT */
#define NBF_TX_LAST_STATUS_FLAGS_SHIFT    0u
#define NBF_TX_LAST_STATUS_FLAGS_MASK     0xFFu
#define NBF_TX_LAST_STATUS_FIRED_SHIFT    8u
#define NBF_TX_LAST_STATUS_FIRED_MASK     0x100u
#define NBF_TX_LAST_STATUS_RX_TRIG_SHIFT  9u
#define NBF_TX_LAST_STATUS_RX_TRIG_MASK   0x200u
#define NBF_TX_LAST_STATUS_VALID_SHIFT    31u
#define NBF_TX_LAST_STATUS_VALID_MASK     0x80000000u
#define NBF_TX_LAST_EVENT_EVENT_SHIFT     0u
#define NBF_TX_LAST_EVENT_EVENT_MASK      0xFFFFu
#define NBF_TX_LAST_EVENT_FRAME_SHIFT     16u
#define NBF_TX_LAST_EVENT_FRAME_MASK      0xFFFF0000u
#define NBF_TX_CURRENT_EVENT_SHIFT        0u
#define NBF_TX_CURRENT_EVENT_MASK         0xFFFFu
#define NBF_TX_CURRENT_FRAME_SHIFT        16u
#define NBF_TX_CURRENT_FRAME_MASK         0xFFFF0000u

/* Error log, read ERRLOG_HEAD before ERRLOG_POP */
#define NBF_TX_ERRLOG_DEPTH                 16u
#define NBF_TX_ERRLOG_HEAD_EVENT_SHIFT      0u
#define NBF_TX_ERRLOG_HEAD_EVENT_MASK       0xFFFFu
#define NBF_TX_ERRLOG_HEAD_FRAME_SHIFT      16u
#define NBF_TX_ERRLOG_HEAD_FRAME_MASK       0xFFFF0000u
#define NBF_TX_ERRLOG_POP_FLAGS_SHIFT       0u
#define NBF_TX_ERRLOG_POP_FLAGS_MASK        0xFFu
#define NBF_TX_ERRLOG_POP_FIRED_SHIFT       8u
#define NBF_TX_ERRLOG_POP_FIRED_MASK        0x100u
#define NBF_TX_ERRLOG_POP_VALID_SHIFT       31u
#define NBF_TX_ERRLOG_POP_VALID_MASK        0x80000000u
#define NBF_TX_ERRLOG_STATUS_COUNT_SHIFT    0u
#define NBF_TX_ERRLOG_STATUS_COUNT_MASK     0x1Fu
#define NBF_TX_ERRLOG_STATUS_OVERFLOW_SHIFT 8u
#define NBF_TX_ERRLOG_STATUS_OVERFLOW_MASK  0x100u
#define NBF_TX_ERRLOG_STATUS_LOST_SHIFT     16u
#define NBF_TX_ERRLOG_STATUS_LOST_MASK      0xFFFF0000u

/* COUNTER_CLEAR */
#define NBF_TX_COUNTER_CLEAR_COUNTERS_SHIFT  0u
#define NBF_TX_COUNTER_CLEAR_COUNTERS_MASK   0x1u
#define NBF_TX_COUNTER_CLEAR_ERRLOG_SHIFT    1u
#define NBF_TX_COUNTER_CLEAR_ERRLOG_MASK     0x2u

/* Event flags, bits 7:0 of LAST_STATUS and ERRLOG_POP */
#define NBF_TX_FLAG_NOT_READY_BIT      0u
#define NBF_TX_FLAG_CRC_BIT            1u
#define NBF_TX_FLAG_AXI_BIT            2u
#define NBF_TX_FLAG_FORMAT_BIT         3u
#define NBF_TX_FLAG_INHIBITED_BIT      4u
#define NBF_TX_FLAG_BUSY_BIT           5u
#define NBF_TX_FLAG_SYNC_MISSING_BIT   6u
#define NBF_TX_FLAG_ABORTED_BIT        7u
#define NBF_TX_FLAG_NOT_READY          (1u << NBF_TX_FLAG_NOT_READY_BIT)
#define NBF_TX_FLAG_CRC                (1u << NBF_TX_FLAG_CRC_BIT)
#define NBF_TX_FLAG_AXI                (1u << NBF_TX_FLAG_AXI_BIT)
#define NBF_TX_FLAG_FORMAT             (1u << NBF_TX_FLAG_FORMAT_BIT)
#define NBF_TX_FLAG_INHIBITED          (1u << NBF_TX_FLAG_INHIBITED_BIT)
#define NBF_TX_FLAG_BUSY               (1u << NBF_TX_FLAG_BUSY_BIT)
#define NBF_TX_FLAG_SYNC_MISSING       (1u << NBF_TX_FLAG_SYNC_MISSING_BIT)
#define NBF_TX_FLAG_ABORTED            (1u << NBF_TX_FLAG_ABORTED_BIT)
#define NBF_TX_FLAG_COUNT              8u

/* A slot with any of these flags was skipped */
#define NBF_TX_FLAGS_SKIPPED  (NBF_TX_FLAG_NOT_READY | NBF_TX_FLAG_CRC | NBF_TX_FLAG_AXI | \
                               NBF_TX_FLAG_FORMAT | NBF_TX_FLAG_INHIBITED | NBF_TX_FLAG_BUSY | \
                               NBF_TX_FLAG_SYNC_MISSING)

#endif /* NBF_TX_REGS_H */
