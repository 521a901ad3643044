#ifndef KZ_REGS_H
#define KZ_REGS_H

/* REGISTER OFFSETS */
#define KZ_REG_ID              0x000u
#define KZ_REG_CTRL            0x004u
#define KZ_REG_STATUS          0x008u
#define KZ_REG_FRAME_LIMIT     0x00Cu
#define KZ_REG_TIMEOUT         0x010u
#define KZ_REG_HOT_WM          0x014u
#define KZ_REG_COLD_BASE       0x018u
#define KZ_REG_COLD_BLOCKS     0x01Cu
#define KZ_REG_RETRY_LIMIT     0x020u
#define KZ_REG_Q_TIMEOUT       0x024u
#define KZ_REG_CMD             0x028u
#define KZ_REG_IRQ_STATUS      0x030u
#define KZ_REG_IRQ_ENABLE      0x034u
#define KZ_REG_HOT_USAGE       0x03Cu
#define KZ_REG_DIR_INDEX       0x040u
#define KZ_REG_DIR_LO          0x044u
#define KZ_REG_DIR_HI          0x048u
#define KZ_REG_COUNTER_BASE    0x080u
#define KZ_REG_MODE_BASE       0x100u
#define KZ_REG_STREAM_STATUS_BASE 0x200u

#define KZ_REG_COUNTER(index)        (KZ_REG_COUNTER_BASE + 4u * (unsigned)(index))
#define KZ_REG_MODE(stream)          (KZ_REG_MODE_BASE + 4u * (unsigned)(stream))
#define KZ_REG_STREAM_STATUS(stream) (KZ_REG_STREAM_STATUS_BASE + 4u * (unsigned)(stream))

#define KZ_ID_VALUE 0x4B5A0100u
#define KZ_STREAMS  64u
#define KZ_FRAMES   1024u

/* CTRL */
#define KZ_CTRL_OVF_DROP_SHIFT 0u
#define KZ_CTRL_OVF_DROP_MASK  0x00000001u
#define KZ_CTRL_Q_POLICY_SHIFT 1u
#define KZ_CTRL_Q_POLICY_MASK  0x00000006u

enum kz_q_policy {
  KZ_Q_POLICY_DENY   = 0,
  KZ_Q_POLICY_FLUSH  = 1,
  KZ_Q_POLICY_RETAIN = 2
};

/* STATUS */
#define KZ_STATUS_INIT_DONE 0x00000001u
#define KZ_STATUS_Q_STOPPED 0x00000002u

/* FRAME_LIMIT */
#define KZ_FRAME_LIMIT_MASK  0x00001FFFu
#define KZ_FRAME_LIMIT_MIN   256u
#define KZ_FRAME_LIMIT_MAX   4096u
#define KZ_FRAME_LIMIT_RESET 4096u

/* HOT_WM, both fields written together */
#define KZ_HOT_WM_LOW_SHIFT  0u
#define KZ_HOT_WM_LOW_MASK   0x000001FFu
#define KZ_HOT_WM_HIGH_SHIFT 16u
#define KZ_HOT_WM_HIGH_MASK  0x01FF0000u
#define KZ_HOT_WM_LOW_MIN    1u
#define KZ_HOT_WM_HIGH_MAX   190u
#define KZ_HOT_WM_LOW_RESET  96u
#define KZ_HOT_WM_HIGH_RESET 160u
#define KZ_HOT_WM_VALUE(low, high) \
  ((((unsigned)(low) << KZ_HOT_WM_LOW_SHIFT) & KZ_HOT_WM_LOW_MASK) | \
   (((unsigned)(high) << KZ_HOT_WM_HIGH_SHIFT) & KZ_HOT_WM_HIGH_MASK))

/* COLD_BASE */
#define KZ_COLD_BASE_MASK 0xFFFFFF00u

/* COLD_BLOCKS */
#define KZ_COLD_BLOCKS_MASK  0x01FFFFFFu
#define KZ_COLD_BLOCKS_MIN   20u
#define KZ_COLD_BLOCKS_MAX   16777216u
#define KZ_COLD_BLOCKS_RESET 20u

/* RETRY_LIMIT, each failed response is judged against the value in force
   when it arrives */
#define KZ_RETRY_LIMIT_MASK  0x0000000Fu
#define KZ_RETRY_LIMIT_RESET 3u

/* Q_TIMEOUT, zero means no limit */
#define KZ_Q_TIMEOUT_RESET 4096u

/* CMD, write only, reads zero */
#define KZ_CMD_OP_SHIFT     0u
#define KZ_CMD_OP_MASK      0x00000007u
#define KZ_CMD_ARG_SHIFT    16u
#define KZ_CMD_ARG_MASK     0x03FF0000u
#define KZ_CMD_STREAM_SHIFT 20u
#define KZ_CMD_STREAM_MASK  0x03F00000u

enum kz_cmd {
  KZ_CMD_FLUSH       = 1,
  KZ_CMD_FLUSH_ALL   = 2,
  KZ_CMD_MIGRATE_ALL = 3,
  KZ_CMD_REQUEUE     = 4
};

#define KZ_CMD_FLUSH_STREAM(stream) \
  ((unsigned)KZ_CMD_FLUSH | (((unsigned)(stream) << KZ_CMD_STREAM_SHIFT) & KZ_CMD_STREAM_MASK))
/* A REQUEUE written while four wait for the tier table is ignored and sets
   KZ_IRQ_CFG_ERROR, as a command written while four are held does. */
#define KZ_CMD_REQUEUE_FRAME(index) \
  ((unsigned)KZ_CMD_REQUEUE | (((unsigned)(index) << KZ_CMD_ARG_SHIFT) & KZ_CMD_ARG_MASK))

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define KZ_IRQ_DROP           0x00000001u
#define KZ_IRQ_STREAM_BLOCKED 0x00000002u
#define KZ_IRQ_MIG_FAULT      0x00000004u
#define KZ_IRQ_EVICTION       0x00000008u
#define KZ_IRQ_READ_ERROR     0x00000010u
#define KZ_IRQ_CRC_ERROR      0x00000020u
#define KZ_IRQ_CFG_ERROR      0x00000040u
#define KZ_IRQ_HOT_HIGH       0x00000080u
#define KZ_IRQ_Q_DENY         0x00000100u /* set at the end of the deny cycle, reads 1 from the next */
#define KZ_IRQ_ALL            0x000001FFu

/* HOT_USAGE */
#define KZ_HOT_USAGE_USED_SHIFT 0u
#define KZ_HOT_USAGE_USED_MASK  0x000001FFu
#define KZ_HOT_USAGE_RESV_SHIFT 16u
#define KZ_HOT_USAGE_RESV_MASK  0x01FF0000u

/* DIR_INDEX. A write takes four wait states while the tier table is idle,
   and longer while other units use the table, because they go first, so the
   wait has no fixed bound. */
#define KZ_DIR_INDEX_MASK 0x000003FFu
#define KZ_FRAME_INDEX(stream, seq) \
  (((((unsigned)(stream)) & 0x3Fu) << 4) | (((unsigned)(seq)) & 0xFu))

/* TIER TABLE ENTRY, DIR_HI:DIR_LO as one 64-bit value */
#define KZ_ENTRY_STATE_SHIFT      0u
#define KZ_ENTRY_STATE_MASK       0x0000000000000007ull
#define KZ_ENTRY_SEQ_SHIFT        3u
#define KZ_ENTRY_SEQ_MASK         0x000000000001FFF8ull
#define KZ_ENTRY_RAW_LEN_SHIFT    17u
#define KZ_ENTRY_RAW_LEN_MASK     0x000000003FFE0000ull
#define KZ_ENTRY_PAGES_SHIFT      30u
#define KZ_ENTRY_PAGES_MASK       0x00000007C0000000ull
#define KZ_ENTRY_LOC_SHIFT        35u
#define KZ_ENTRY_LOC_MASK         0x07FFFFF800000000ull
#define KZ_ENTRY_FIRST_PAGE_SHIFT 35u
#define KZ_ENTRY_FIRST_PAGE_MASK  0x000007F800000000ull
#define KZ_ENTRY_LAST_PAGE_SHIFT  43u
#define KZ_ENTRY_LAST_PAGE_MASK   0x0007F80000000000ull

#define KZ_ENTRY_FIELD(entry, name) \
  ((unsigned)(((entry) & KZ_ENTRY_##name##_MASK) >> KZ_ENTRY_##name##_SHIFT))

enum kz_tier_state {
  KZ_TIER_EMPTY     = 0,
  KZ_TIER_HOT       = 1,
  KZ_TIER_MIGRATING = 2,
  KZ_TIER_FAULTED   = 3,
  KZ_TIER_COLD      = 4
};

/* COUNTERS */
enum kz_counter {
  KZ_CNT_REC_ACCEPTED     = 0,
  KZ_CNT_DROP_FORMAT      = 1,
  KZ_CNT_DROP_TID         = 2,
  KZ_CNT_DROP_MODE        = 3,
  KZ_CNT_DROP_DISABLED    = 4,
  KZ_CNT_DROP_OVERFLOW    = 5,
  KZ_CNT_DROP_BLOCKED     = 6,
  KZ_CNT_FRAMES_COMMITTED = 7,
  KZ_CNT_FRAMES_MIGRATED  = 8,
  KZ_CNT_MIG_RETRIES      = 9,
  KZ_CNT_MIG_FAULTS       = 10,
  KZ_CNT_EVICTIONS        = 11,
  KZ_CNT_READ_ERRORS      = 12,
  KZ_CNT_CRC_ERRORS       = 13,
  KZ_CNT_Q_ACCEPTS        = 14,
  KZ_CNT_Q_DENIES         = 15,
  KZ_COUNTERS             = 16
};

/* MODE[stream], taken at the stream's next frame open */
#define KZ_MODE_ENABLE       0x00000001u
#define KZ_MODE_MODE_SHIFT   1u
#define KZ_MODE_MODE_MASK    0x00000006u
#define KZ_MODE_WINDOW_SHIFT 3u
#define KZ_MODE_WINDOW_MASK  0x00000018u
#define KZ_MODE_RESET        0x00000010u

enum kz_mode {
  KZ_MODE_RAW     = 0,
  KZ_MODE_LZSS    = 1,
  KZ_MODE_TS      = 2,
  KZ_MODE_TS_LZSS = 3
};

enum kz_window {
  KZ_WINDOW_128 = 0,
  KZ_WINDOW_256 = 1,
  KZ_WINDOW_512 = 2
};

#define KZ_MODE_VALUE(enable, mode, window) \
  (((enable) ? KZ_MODE_ENABLE : 0u) | \
   (((unsigned)(mode) << KZ_MODE_MODE_SHIFT) & KZ_MODE_MODE_MASK) | \
   (((unsigned)(window) << KZ_MODE_WINDOW_SHIFT) & KZ_MODE_WINDOW_MASK))

/* STREAM_STATUS[stream], a read takes three wait states */
#define KZ_STREAM_STATUS_OPEN           0x00000001u
#define KZ_STREAM_STATUS_MODE_SHIFT     1u
#define KZ_STREAM_STATUS_MODE_MASK      0x00000006u
#define KZ_STREAM_STATUS_WINDOW_SHIFT   3u
#define KZ_STREAM_STATUS_WINDOW_MASK    0x00000018u
#define KZ_STREAM_STATUS_BLOCKED        0x00000020u
#define KZ_STREAM_STATUS_NEXT_SEQ_SHIFT 8u
#define KZ_STREAM_STATUS_NEXT_SEQ_MASK  0x003FFF00u

/* HOST READ ADDRESS of a frame byte */
#define KZ_READ_ADDR(stream, seq, offset) \
  (((((unsigned long)(stream)) & 0x3Ful) << 26) | \
   ((((unsigned long)(seq)) & 0x3FFFul) << 12) | \
   (((unsigned long)(offset)) & 0xFFFul))

#endif /* KZ_REGS_H */
