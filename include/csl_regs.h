/* Cassiar-LSU register map */

#ifndef CSL_REGS_H
#define CSL_REGS_H

/* Register offsets in bytes */
#define CSL_ID_OFFSET           0x000u
#define CSL_VERSION_OFFSET      0x004u
#define CSL_CONFIG_OFFSET       0x008u
#define CSL_STATUS_OFFSET       0x00Cu
#define CSL_ERROR_OFFSET        0x010u
#define CSL_COUNTER_CTRL_OFFSET 0x014u
#define CSL_MODE_OFFSET         0x018u
#define CSL_BANKS_OFFSET        0x01Cu
#define CSL_COUNTER_LO_OFFSET(n) (0x100u + 8u * (n))
#define CSL_COUNTER_HI_OFFSET(n) (0x104u + 8u * (n))

/* Fixed values */
#define CSL_ID_VALUE      0x43534C55u
#define CSL_VERSION_VALUE 0x00000100u

/* CONFIG fields */
#define CSL_CONFIG_VARIANT_SHIFT       0u
#define CSL_CONFIG_VARIANT_MASK        0x00000001u
#define CSL_CONFIG_BANKS_SHIFT         4u
#define CSL_CONFIG_BANKS_MASK          0x000000F0u
#define CSL_CONFIG_MSHR_ENTRIES_SHIFT  8u
#define CSL_CONFIG_MSHR_ENTRIES_MASK   0x0000FF00u
#define CSL_CONFIG_WB_ENTRIES_SHIFT    16u
#define CSL_CONFIG_WB_ENTRIES_MASK     0x00FF0000u
#define CSL_CONFIG_DRAIN_ENTRIES_SHIFT 24u
#define CSL_CONFIG_DRAIN_ENTRIES_MASK  0xFF000000u

#define CSL_CONFIG_VARIANT_A 0u
#define CSL_CONFIG_VARIANT_B 1u

/* STATUS fields */
#define CSL_STATUS_TSO_SHIFT          0u
#define CSL_STATUS_TSO_MASK           0x00000001u
#define CSL_STATUS_SSBD_SHIFT         1u
#define CSL_STATUS_SSBD_MASK          0x00000002u
#define CSL_STATUS_LINK_UP_SHIFT      2u
#define CSL_STATUS_LINK_UP_MASK       0x00000004u
#define CSL_STATUS_STB2_EMPTY_SHIFT   3u
#define CSL_STATUS_STB2_EMPTY_MASK    0x00000008u
#define CSL_STATUS_DRAIN_ACKED_SHIFT  4u
#define CSL_STATUS_DRAIN_ACKED_MASK   0x00000010u
#define CSL_STATUS_SWITCHING_SHIFT    5u
#define CSL_STATUS_SWITCHING_MASK     0x00000020u
#define CSL_STATUS_FENCING_SHIFT      6u
#define CSL_STATUS_FENCING_MASK       0x00000040u
#define CSL_STATUS_ACTIVE_BANKS_SHIFT 8u
#define CSL_STATUS_ACTIVE_BANKS_MASK  0x00000F00u

/* ERROR fields, write one to clear */
#define CSL_ERROR_WRITE_ERROR_SHIFT 0u
#define CSL_ERROR_WRITE_ERROR_MASK  0x00000001u

/* COUNTER_CTRL fields */
#define CSL_COUNTER_CTRL_CLEAR_SHIFT 0u
#define CSL_COUNTER_CTRL_CLEAR_MASK  0x00000001u

/* MODE fields, in force once STATUS.SWITCHING is clear */
#define CSL_MODE_TSO_SHIFT  0u
#define CSL_MODE_TSO_MASK   0x00000001u
#define CSL_MODE_SSBD_SHIFT 1u
#define CSL_MODE_SSBD_MASK  0x00000002u

/* BANKS fields, in force once STATUS.FENCING is clear */
#define CSL_BANKS_FENCED_SHIFT 0u
#define CSL_BANKS_FENCED_MASK  0x00000001u

/* Cycles from the BANKS write to the end of a fence, worst case */
#define CSL_BANK_FENCE_CYCLES 3000u

/* Cycles from the last older WRITE_ACK to the new mode in STATUS */
#define CSL_MODE_SWITCH_CYCLES 32u

/* Event counters */
#define CSL_COUNTER_LOADS            0u
#define CSL_COUNTER_STORES           1u
#define CSL_COUNTER_CHECK_WAITS      2u
#define CSL_COUNTER_ORDER_VIOLATIONS 3u
#define CSL_COUNTER_REDISPATCHES     4u
#define CSL_COUNTER_REROUTES         5u
#define CSL_COUNTER_REPLAYS          6u
#define CSL_COUNTER_MISSES           7u
#define CSL_COUNTER_COUNT            8u

#endif /* CSL_REGS_H */
