/* Appleby-LLC register map */

#ifndef APL_LLC_REGS_H
#define APL_LLC_REGS_H

/* Identification and configuration */
#define APL_ID                      0x0000u
#define APL_ID_VALUE                0x41504C4Cu
#define APL_VERSION                 0x0004u
#define APL_VERSION_VALUE           0x00010000u
#define APL_CONFIG0                 0x0008u
#define APL_CONFIG0_SLICES_SHIFT    0
#define APL_CONFIG0_SLICES_MASK     0xFFu
#define APL_CONFIG0_WAYS_SHIFT      8
#define APL_CONFIG0_WAYS_MASK       0xFFu
#define APL_CONFIG0_TRACKERS_SHIFT  16
#define APL_CONFIG0_TRACKERS_MASK   0xFFu
#define APL_CONFIG0_WBB_SHIFT       24
#define APL_CONFIG0_WBB_MASK        0xFFu
#define APL_CONFIG1                 0x000Cu
#define APL_CONFIG1_SETS_SHIFT      0
#define APL_CONFIG1_SETS_MASK       0xFFFFu
#define APL_CONFIG1_HARTS_SHIFT     16
#define APL_CONFIG1_HARTS_MASK      0xFFu
#define APL_CONFIG1_PARTS_SHIFT     24
#define APL_CONFIG1_PARTS_MASK      0xFFu
#define APL_OPTIONS                 0x0010u
#define APL_OPTIONS_STASH_SHIFT     0
#define APL_OPTIONS_STASH_MASK      0x1u
#define APL_OPTIONS_ECC_SHIFT       1
#define APL_OPTIONS_ECC_MASK        0x1u
#define APL_OPTIONS_QUOTA_SHIFT     2
#define APL_OPTIONS_QUOTA_MASK      0x1u
#define APL_OPTIONS_AMO_SHIFT       3
#define APL_OPTIONS_AMO_MASK        0x1u

/* Hart-to-partition map, hart h in register h / 8, field h % 8 */
#define APL_HART_PART               0x0100u
#define APL_HART_PART_STRIDE        0x4u
#define APL_HART_PART_COUNT         4
#define APL_HART_PART_FIELD_STRIDE  4
#define APL_HART_PART_FIELD_MASK    0x7u

/* Tracker quota per partition */
#define APL_QUOTA                   0x0200u
#define APL_QUOTA_STRIDE            0x4u
#define APL_QUOTA_COUNT             8
#define APL_QUOTA_RESET             0x30u
#define APL_QUOTA_VALUE_SHIFT       0
#define APL_QUOTA_VALUE_MASK        0x3Fu
#define APL_QUOTA_MIN               1
#define APL_QUOTA_MAX               48

/* Interrupt, bit s for slice s */
#define APL_IRQ_STATUS              0x0300u
#define APL_IRQ_ENABLE              0x0304u

/* Error log, one block per slice */
#define APL_ERR_BASE                0x0400u
#define APL_ERR_STRIDE              0x80u
#define APL_ERR_STATUS              0x00u
#define APL_ERR_STATUS_VALID_SHIFT  0
#define APL_ERR_STATUS_VALID_MASK   0x1u
#define APL_ERR_STATUS_KIND_SHIFT   4
#define APL_ERR_STATUS_KIND_MASK    0xFu
#define APL_ERR_COUNT               0x04u
#define APL_ERR_COUNT_VALUE_SHIFT   0
#define APL_ERR_COUNT_VALUE_MASK    0xFFFFu
#define APL_ERR_LOC                 0x08u
#define APL_ERR_LOC_SET_SHIFT       0
#define APL_ERR_LOC_SET_MASK        0xFFFFu
#define APL_ERR_LOC_WAY_SHIFT       16
#define APL_ERR_LOC_WAY_MASK        0xFu
#define APL_ERR_LOC_HART_SHIFT      20
#define APL_ERR_LOC_HART_MASK       0x1Fu
#define APL_ERR_LOC_TRK_SHIFT       25
#define APL_ERR_LOC_TRK_MASK        0x3Fu
#define APL_ERR_ADDR_LO             0x0Cu
#define APL_ERR_ADDR_HI             0x10u
#define APL_ERR_ADDR_HI_MASK        0xFFFFu
#define APL_ERR_SYNDROME            0x14u
#define APL_ERR_SYNDROME_SHIFT      0
#define APL_ERR_SYNDROME_MASK       0xFFu
#define APL_ERR_CLEAR               0x18u
#define APL_ERR_CLEAR_SHIFT         0
#define APL_ERR_CLEAR_MASK          0x1u

/* Error log kinds */
#define APL_ERR_KIND_NONE           0
#define APL_ERR_KIND_DATA_CE        1
#define APL_ERR_KIND_DATA_UE        2
#define APL_ERR_KIND_DIR_CE         3
#define APL_ERR_KIND_DIR_UE         4
#define APL_ERR_KIND_DIR_UE_UNFENCED 5
#define APL_ERR_KIND_POISON         6
#define APL_ERR_KIND_POISON_FULL    7
#define APL_ERR_KIND_AXI_READ       8
#define APL_ERR_KIND_AXI_WRITE      9
#define APL_ERR_KIND_PROTOCOL       10

/* Error injection */
#define APL_INJ_CTRL                0x0800u
#define APL_INJ_CTRL_SLICE_SHIFT    0
#define APL_INJ_CTRL_SLICE_MASK     0x7u
#define APL_INJ_CTRL_TARGET_SHIFT   4
#define APL_INJ_CTRL_TARGET_MASK    0x1u
#define APL_INJ_CTRL_TWO_SHIFT      5
#define APL_INJ_CTRL_TWO_MASK       0x1u
#define APL_INJ_CTRL_THREE_SHIFT    6
#define APL_INJ_CTRL_THREE_MASK     0x1u
#define APL_INJ_CTRL_WAY_SHIFT      8
#define APL_INJ_CTRL_WAY_MASK       0xFu
#define APL_INJ_CTRL_ARM_SHIFT      16
#define APL_INJ_CTRL_ARM_MASK       0x1u
#define APL_INJ_TARGET_DIR          0
#define APL_INJ_TARGET_DATA         1
#define APL_INJ_BITS                0x0804u
#define APL_INJ_BITS_BIT0_SHIFT     0
#define APL_INJ_BITS_BIT0_MASK      0x1FFu
#define APL_INJ_BITS_BIT1_SHIFT     16
#define APL_INJ_BITS_BIT1_MASK      0x1FFu
#define APL_INJ_WAYS                0x0808u
#define APL_INJ_WAYS_WAYS_SHIFT     0
#define APL_INJ_WAYS_WAYS_MASK      0xFFFFu
#define APL_INJ_BIT2                0x080Cu
#define APL_INJ_BIT2_BIT2_SHIFT     0
#define APL_INJ_BIT2_BIT2_MASK      0x1FFu

/* Fence table, one block per slice */
#define APL_FENCE_BASE              0x0900u
#define APL_FENCE_STRIDE            0x20u
#define APL_FENCE_ENTRIES           4
#define APL_FENCE_VALID             0x00u
#define APL_FENCE_VALID_MASK        0xFu
#define APL_FENCE_CLEAR             0x04u
#define APL_FENCE_CLEAR_INDEX_SHIFT 0
#define APL_FENCE_CLEAR_INDEX_MASK  0x3u
#define APL_FENCE_CLEAR_CLEAR_SHIFT 31
#define APL_FENCE_CLEAR_CLEAR_MASK  0x1u
#define APL_FENCE_ENTRY             0x10u
#define APL_FENCE_ENTRY_STRIDE      0x4u
#define APL_FENCE_ENTRY_SET_SHIFT   0
#define APL_FENCE_ENTRY_SET_MASK    0xFFFFu
#define APL_FENCE_ENTRY_WAY_SHIFT   16
#define APL_FENCE_ENTRY_WAY_MASK    0xFu
#define APL_FENCE_ENTRY_VALID_SHIFT 31
#define APL_FENCE_ENTRY_VALID_MASK  0x1u

/* Partition flush controls, one block per slice */
#define APL_FLUSH_BASE              0x0A00u
#define APL_FLUSH_STRIDE            0x20u
#define APL_FLUSH_CTRL              0x00u
#define APL_FLUSH_CTRL_WAYS_SHIFT   0
#define APL_FLUSH_CTRL_WAYS_MASK    0xFFFFu
#define APL_FLUSH_CTRL_PART_SHIFT   16
#define APL_FLUSH_CTRL_PART_MASK    0x7u
#define APL_FLUSH_CTRL_BY_PART_SHIFT 20
#define APL_FLUSH_CTRL_BY_PART_MASK 0x1u
#define APL_FLUSH_CTRL_FLUSH_SHIFT  21
#define APL_FLUSH_CTRL_FLUSH_MASK   0x1u
#define APL_FLUSH_CTRL_START_SHIFT  31
#define APL_FLUSH_CTRL_START_MASK   0x1u
#define APL_FLUSH_STATUS            0x04u
#define APL_FLUSH_STATUS_BUSY_SHIFT 0
#define APL_FLUSH_STATUS_BUSY_MASK  0x1u
#define APL_FLUSH_STATUS_DONE_SHIFT 1
#define APL_FLUSH_STATUS_DONE_MASK  0x1u

/* Poisoned-line table, one block per slice */
#define APL_POISON_BASE             0x0B00u
#define APL_POISON_STRIDE           0x80u
#define APL_POISON_ENTRIES          8
#define APL_POISON_VALID            0x00u
#define APL_POISON_VALID_MASK       0xFFu
#define APL_POISON_CLEAR            0x04u
#define APL_POISON_CLEAR_INDEX_SHIFT 0
#define APL_POISON_CLEAR_INDEX_MASK 0x7u
#define APL_POISON_CLEAR_CLEAR_SHIFT 31
#define APL_POISON_CLEAR_CLEAR_MASK 0x1u
#define APL_POISON_ADDR_LO          0x40u
#define APL_POISON_ADDR_HI          0x44u
#define APL_POISON_ADDR_STRIDE      0x8u
#define APL_POISON_ADDR_HI_MASK     0xFFFFu

/* Counters, one block per slice and partition */
#define APL_CNT_BASE                0x1000u
#define APL_CNT_SLICE_STRIDE        0x200u
#define APL_CNT_PART_STRIDE         0x40u
#define APL_CNT_HIT                 0x00u
#define APL_CNT_MISS                0x04u
#define APL_CNT_OCC                 0x08u

#endif
