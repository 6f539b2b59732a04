/* ============================================================================
 * eyd_llc_regs.h : Eurydome-LLC APB register map
 * ============================================================================ */

#ifndef EYD_LLC_REGS_H
#define EYD_LLC_REGS_H

/* Offsets are bytes from the APB base. Field masks are in place. */

/* ============================================================================
 * Offsets
 * ============================================================================ */

#define EYD_ID                  0x0000u
#define EYD_CONFIG              0x0004u
#define EYD_STATUS              0x0008u
#define EYD_PART_WAYS           0x0020u
#define EYD_SRC_PARTS           0x0040u
#define EYD_SRC_QUOTA           0x0080u
#define EYD_FWD_TIMEOUT         0x00C0u
#define EYD_EGRESS_TIMEOUT      0x00C4u
#define EYD_FENCE               0x00D0u
#define EYD_FENCE_SET           0x00D4u
#define EYD_FENCE_RELEASE       0x00D8u
#define EYD_SCRUB_CTRL          0x00E0u
#define EYD_SCRUB_STATUS        0x00E4u
#define EYD_SCRUB_COUNT         0x00F0u
#define EYD_MAINT_CMD           0x0100u
#define EYD_MAINT_START_LO      0x0104u
#define EYD_MAINT_START_HI      0x0108u
#define EYD_MAINT_END_LO        0x010Cu
#define EYD_MAINT_END_HI        0x0110u
#define EYD_MAINT_STATUS        0x0114u
#define EYD_DIR_READ_CTRL       0x0120u
#define EYD_DIR_READ_STAT       0x0124u
#define EYD_DIR_READ_DATA       0x0180u
#define EYD_ERR_STATUS          0x0200u
#define EYD_ERR_MASK            0x0204u
#define EYD_ERR_FIRST_INFO      0x0208u
#define EYD_ERR_FIRST_ALO       0x020Cu
#define EYD_ERR_FIRST_AHI       0x0210u
#define EYD_ERR_FIRST_SYND      0x0214u
#define EYD_ERR_LOG_STATUS      0x0218u
#define EYD_ERR_LOG_POP         0x021Cu
#define EYD_ERR_LOG_INFO        0x0220u
#define EYD_ERR_LOG_ALO         0x0224u
#define EYD_ERR_LOG_AHI         0x0228u
#define EYD_ERR_LOG_SYND        0x022Cu
#define EYD_IRQ_STATUS          0x0230u
#define EYD_IRQ_ENABLE          0x0234u
#define EYD_ERR_COUNT           0x0280u
#define EYD_SLICE_STATUS        0x0300u

/* register arrays */
#define EYD_PART_WAYS_N(p)      (EYD_PART_WAYS + 4u * (p))
#define EYD_SRC_PARTS_N(n)      (EYD_SRC_PARTS + 4u * (n))
#define EYD_SRC_QUOTA_N(n)      (EYD_SRC_QUOTA + 4u * (n))
#define EYD_SCRUB_COUNT_N(s)    (EYD_SCRUB_COUNT + 4u * (s))
#define EYD_DIR_READ_TAG_N(w)   (EYD_DIR_READ_DATA + 8u * (w))
#define EYD_DIR_READ_ENTRY_N(w) (EYD_DIR_READ_DATA + 8u * (w) + 4u)
#define EYD_ERR_COUNT_N(c)      (EYD_ERR_COUNT + 4u * (c))
#define EYD_SLICE_STATUS_N(s)   (EYD_SLICE_STATUS + 4u * (s))

#define EYD_NUM_PARTITIONS      8u
#define EYD_NUM_SOURCES         16u
#define EYD_NUM_AGENTS          12u
#define EYD_NUM_SLICES          4u
#define EYD_NUM_WAYS            16u
#define EYD_NUM_ERR_CLASSES     18u
#define EYD_LOG_DEPTH           16u
#define EYD_QUOTA_MAX           60u

/* ============================================================================
 * Identification and status
 * ============================================================================ */

#define EYD_ID_RESET                    0x45594401u
#define EYD_ID_REVISION_SHIFT           0
#define EYD_ID_REVISION_MASK            0x000000FFu
#define EYD_ID_MAGIC_SHIFT              8
#define EYD_ID_MAGIC_MASK               0xFFFFFF00u

#define EYD_CONFIG_RESET_FULL           0x0C44100Bu
#define EYD_CONFIG_RESET_LAYOUT         0x0C441008u
#define EYD_CONFIG_SET_BITS_SHIFT       0
#define EYD_CONFIG_SET_BITS_MASK        0x0000001Fu
#define EYD_CONFIG_WAYS_SHIFT           8
#define EYD_CONFIG_WAYS_MASK            0x00001F00u
#define EYD_CONFIG_SLICES_SHIFT         16
#define EYD_CONFIG_SLICES_MASK          0x00070000u
#define EYD_CONFIG_DMA_PORTS_SHIFT      20
#define EYD_CONFIG_DMA_PORTS_MASK       0x00F00000u
#define EYD_CONFIG_AGENTS_SHIFT         24
#define EYD_CONFIG_AGENTS_MASK          0x0F000000u

#define EYD_STATUS_RESET                0x0000000Fu
#define EYD_STATUS_SWEEP_SHIFT          0
#define EYD_STATUS_SWEEP_MASK           0x0000000Fu
#define EYD_STATUS_READY_SHIFT          4
#define EYD_STATUS_READY_MASK           0x00000010u

#define EYD_SLICE_STATUS_RESET          0x01000000u
#define EYD_SLICE_STATUS_TRK_LIVE_SHIFT   0
#define EYD_SLICE_STATUS_TRK_LIVE_MASK    0x0000007Fu
#define EYD_SLICE_STATUS_WB_LIVE_SHIFT    8
#define EYD_SLICE_STATUS_WB_LIVE_MASK     0x00007F00u
#define EYD_SLICE_STATUS_READS_LIVE_SHIFT 16
#define EYD_SLICE_STATUS_READS_LIVE_MASK  0x007F0000u
#define EYD_SLICE_STATUS_SWEEP_SHIFT      24
#define EYD_SLICE_STATUS_SWEEP_MASK       0x01000000u
#define EYD_SLICE_STATUS_MAINT_BUSY_SHIFT 25
#define EYD_SLICE_STATUS_MAINT_BUSY_MASK  0x02000000u

/* ============================================================================
 * Configuration
 * ============================================================================ */

#define EYD_PART_WAYS_RESET             0x0000FFFFu
#define EYD_PART_WAYS_WAYS_SHIFT        0
#define EYD_PART_WAYS_WAYS_MASK         0x0000FFFFu

#define EYD_SRC_PARTS_RESET             0x000000FFu
#define EYD_SRC_PARTS_PARTS_SHIFT       0
#define EYD_SRC_PARTS_PARTS_MASK        0x000000FFu

#define EYD_SRC_QUOTA_RESET             0x00000010u
#define EYD_SRC_QUOTA_QUOTA_SHIFT       0
#define EYD_SRC_QUOTA_QUOTA_MASK        0x0000007Fu

#define EYD_FWD_TIMEOUT_RESET           0x00000400u
#define EYD_FWD_TIMEOUT_CYCLES_SHIFT    0
#define EYD_FWD_TIMEOUT_CYCLES_MASK     0x0000FFFFu

#define EYD_EGRESS_TIMEOUT_RESET        0x00000200u
#define EYD_EGRESS_TIMEOUT_LIMIT_SHIFT  0
#define EYD_EGRESS_TIMEOUT_LIMIT_MASK   0x0000FFFFu

/* ============================================================================
 * Fences
 * ============================================================================ */

#define EYD_FENCE_RESET                 0x00000000u
#define EYD_FENCE_FENCED_SHIFT          0
#define EYD_FENCE_FENCED_MASK           0x00000FFFu
#define EYD_FENCE_RELEASED_SHIFT        16
#define EYD_FENCE_RELEASED_MASK         0x0FFF0000u

#define EYD_FENCE_SET_RESET             0x00000000u
#define EYD_FENCE_SET_FENCE_SHIFT       0
#define EYD_FENCE_SET_FENCE_MASK        0x00000FFFu

#define EYD_FENCE_RELEASE_RESET         0x00000000u
#define EYD_FENCE_RELEASE_RELEASE_SHIFT 0
#define EYD_FENCE_RELEASE_RELEASE_MASK  0x00000FFFu

/* ============================================================================
 * Patrol scrubber
 * ============================================================================ */

#define EYD_SCRUB_CTRL_RESET            0x01000000u
#define EYD_SCRUB_CTRL_ENABLE_SHIFT     0
#define EYD_SCRUB_CTRL_ENABLE_MASK      0x00000001u
#define EYD_SCRUB_CTRL_INTERVAL_SHIFT   16
#define EYD_SCRUB_CTRL_INTERVAL_MASK    0xFFFF0000u

#define EYD_SCRUB_STATUS_RESET          0x00000000u
#define EYD_SCRUB_STATUS_RUNNING_SHIFT  0
#define EYD_SCRUB_STATUS_RUNNING_MASK   0x0000000Fu

#define EYD_SCRUB_COUNT_RESET           0x00000000u

/* ============================================================================
 * Maintenance
 * ============================================================================ */

#define EYD_MAINT_CMD_RESET             0x00000000u
#define EYD_MAINT_CMD_OP_SHIFT          0
#define EYD_MAINT_CMD_OP_MASK           0x00000007u
#define EYD_MAINT_CMD_ALL_SHIFT         4
#define EYD_MAINT_CMD_ALL_MASK          0x00000010u
#define EYD_MAINT_CMD_SLICES_SHIFT      8
#define EYD_MAINT_CMD_SLICES_MASK       0x00000F00u
#define EYD_MAINT_CMD_SET_SHIFT         16
#define EYD_MAINT_CMD_SET_MASK          0x07FF0000u

/* command codes, as maint_op_e */
#define EYD_MAINT_OP_FLUSH              0u
#define EYD_MAINT_OP_INVALIDATE         1u
#define EYD_MAINT_OP_LOSS_CLEAR         5u
#define EYD_MAINT_OP_LOST_CLEAR         6u

#define EYD_MAINT_ADDR_LO_MASK          0xFFFFFFFFu
#define EYD_MAINT_ADDR_HI_MASK          0x000000FFu
#define EYD_MAINT_ADDR_RESET            0x00000000u

#define EYD_MAINT_STATUS_RESET          0x00000000u
#define EYD_MAINT_STATUS_BUSY_SHIFT     0
#define EYD_MAINT_STATUS_BUSY_MASK      0x0000000Fu
#define EYD_MAINT_STATUS_DONE_SHIFT     8
#define EYD_MAINT_STATUS_DONE_MASK      0x00000F00u

/* ============================================================================
 * Directory read
 * ============================================================================ */

#define EYD_DIR_READ_CTRL_RESET         0x00000000u
#define EYD_DIR_READ_CTRL_SET_SHIFT     0
#define EYD_DIR_READ_CTRL_SET_MASK      0x000007FFu
#define EYD_DIR_READ_CTRL_SLICE_SHIFT   12
#define EYD_DIR_READ_CTRL_SLICE_MASK    0x00003000u

#define EYD_DIR_READ_STAT_RESET         0x00000000u
#define EYD_DIR_READ_STAT_BUSY_SHIFT    0
#define EYD_DIR_READ_STAT_BUSY_MASK     0x00000001u
#define EYD_DIR_READ_STAT_DONE_SHIFT    1
#define EYD_DIR_READ_STAT_DONE_MASK     0x00000002u

/* first word of a way */
#define EYD_DIR_TAG_SHIFT               0
#define EYD_DIR_TAG_MASK                0x03FFFFFFu

/* second word of a way */
#define EYD_DIR_STATE_SHIFT             0
#define EYD_DIR_STATE_MASK              0x0000000Fu
#define EYD_DIR_OWNER_SHIFT             4
#define EYD_DIR_OWNER_MASK              0x000000F0u
#define EYD_DIR_SHARERS_SHIFT           8
#define EYD_DIR_SHARERS_MASK            0x000FFF00u
#define EYD_DIR_DIRTY_SHIFT             20
#define EYD_DIR_DIRTY_MASK              0x00100000u
#define EYD_DIR_POISON_SHIFT            21
#define EYD_DIR_POISON_MASK             0x00200000u
#define EYD_DIR_RRIP_SHIFT              24
#define EYD_DIR_RRIP_MASK               0x03000000u

/* directory states, as dir_state_e */
#define EYD_DIR_I                       0u
#define EYD_DIR_V                       1u
#define EYD_DIR_S                       2u
#define EYD_DIR_E                       3u
#define EYD_DIR_M                       4u
#define EYD_DIR_SD                      5u
#define EYD_DIR_MD                      6u
#define EYD_DIR_SMA                     7u
#define EYD_DIR_SIA                     8u
#define EYD_DIR_EID                     9u
#define EYD_DIR_MID                     10u

/* ============================================================================
 * Errors and interrupt
 * ============================================================================ */

/* error classes, as err_class_e */
#define EYD_ERR_PARITY                  0u
#define EYD_ERR_FORMAT                  1u
#define EYD_ERR_SOURCE                  2u
#define EYD_ERR_PARTITION               3u
#define EYD_ERR_FENCED                  4u
#define EYD_ERR_UNEXPECTED              5u
#define EYD_ERR_DUPLICATE               6u
#define EYD_ERR_FWD_TIMEOUT             7u
#define EYD_ERR_EGRESS_TIMEOUT          8u
#define EYD_ERR_TAG_CORRECTED           9u
#define EYD_ERR_TAG_DOUBLE              10u
#define EYD_ERR_DATA_CORRECTED          11u
#define EYD_ERR_DATA_DOUBLE             12u
#define EYD_ERR_AXI_READ                13u
#define EYD_ERR_AXI_WRITE               14u
#define EYD_ERR_AXI_WRITE_LOST          15u
#define EYD_ERR_BUF_PARITY              16u
#define EYD_ERR_SET_LOSS                17u

/* format error reason codes, syndrome bits 15:8 */
#define EYD_FMT_OPCODE                  1u
#define EYD_FMT_LENGTH                  2u
#define EYD_FMT_RESERVED                3u
#define EYD_FMT_DMA_LENGTH              4u
#define EYD_FMT_ALIGN                   5u

#define EYD_ERR_STATUS_RESET            0x00000000u
#define EYD_ERR_STATUS_CLASS_MASK       0x0003FFFFu

#define EYD_ERR_MASK_RESET              0x00000A00u
#define EYD_ERR_MASK_CLASS_MASK         0x0003FFFFu
#define EYD_ERR_MASK_FIXED_MASK         0x00028000u

/* ERR_FIRST_INFO and ERR_LOG_INFO */
#define EYD_ERR_INFO_RESET              0x00000000u
#define EYD_ERR_INFO_CLASS_SHIFT        0
#define EYD_ERR_INFO_CLASS_MASK         0x0000001Fu
#define EYD_ERR_INFO_SOURCE_SHIFT       8
#define EYD_ERR_INFO_SOURCE_MASK        0x00000F00u
#define EYD_ERR_INFO_SOURCE_VALID_SHIFT 12
#define EYD_ERR_INFO_SOURCE_VALID_MASK  0x00001000u
#define EYD_ERR_INFO_SLICE_SHIFT        16
#define EYD_ERR_INFO_SLICE_MASK         0x00030000u
#define EYD_ERR_INFO_SLICE_VALID_SHIFT  18
#define EYD_ERR_INFO_SLICE_VALID_MASK   0x00040000u
#define EYD_ERR_INFO_VALID_SHIFT        31
#define EYD_ERR_INFO_VALID_MASK         0x80000000u

#define EYD_ERR_ADDR_HI_MASK            0x000000FFu
#define EYD_ERR_SYND_MASK               0x0000FFFFu

#define EYD_ERR_LOG_STATUS_RESET        0x00000000u
#define EYD_ERR_LOG_STATUS_COUNT_SHIFT  0
#define EYD_ERR_LOG_STATUS_COUNT_MASK   0x0000001Fu
#define EYD_ERR_LOG_STATUS_OVERFLOW_SHIFT 8
#define EYD_ERR_LOG_STATUS_OVERFLOW_MASK  0x00000100u

#define EYD_ERR_LOG_POP_POP_MASK        0x00000001u

#define EYD_ERR_COUNT_RESET             0x00000000u
#define EYD_ERR_COUNT_MAX               0xFFFFFFFFu

#define EYD_IRQ_STATUS_RESET            0x00000000u
#define EYD_IRQ_ERROR_MASK              0x00000001u
#define EYD_IRQ_MAINT_DONE_MASK         0x00000002u
#define EYD_IRQ_RELEASE_DONE_MASK       0x00000004u
#define EYD_IRQ_DIR_DONE_MASK           0x00000008u
#define EYD_IRQ_ENABLE_RESET            0x00000001u
#define EYD_IRQ_ENABLE_MASK             0x0000000Fu

#endif /* EYD_LLC_REGS_H */
