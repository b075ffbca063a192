// =============================================================================
// sps_regs.h : register map of the switching engine
// =============================================================================

#ifndef SPS_REGS_H
#define SPS_REGS_H

// Offsets are in bytes from the base of the block. Every register is 32 bits.

// =============================================================================
// Sizes
// =============================================================================

#define SPS_NUM_LEGS                  2u
#define SPS_NUM_FLOWS                 512u
#define SPS_LK_WAYS                   4u
#define SPS_LK_DEPTH                  1024u
#define SPS_LK_STAGE_DEPTH            8u
#define SPS_CNT_W                     48u
#define SPS_NUM_IRQ                   8u

// =============================================================================
// Global registers
// =============================================================================

#define SPS_REG_ID                    0x000u
#define SPS_REG_VERSION               0x004u
#define SPS_REG_CTRL                  0x008u
#define SPS_REG_STATUS                0x00Cu
#define SPS_REG_BUF_BASE_LO           0x010u
#define SPS_REG_BUF_BASE_HI           0x014u
#define SPS_REG_PORT_RATE_LO          0x018u
#define SPS_REG_PORT_RATE_HI          0x01Cu
#define SPS_REG_PORT_OVERHEAD         0x020u
#define SPS_REG_EGRESS_LATENCY        0x024u
#define SPS_REG_RESYNC_K              0x028u
#define SPS_REG_STALE_WINDOW          0x02Cu
#define SPS_REG_LEG_HOLDOFF           0x030u
#define SPS_REG_MAP_LIMIT             0x034u
#define SPS_REG_IRQ_STATUS            0x040u
#define SPS_REG_IRQ_MASK              0x044u

// Identification
#define SPS_ID_VALUE                  0x53505331u
#define SPS_VERSION_VALUE             0x00010000u

// CTRL and STATUS bits
#define SPS_CTRL_RX_ENABLE            0u
#define SPS_CTRL_RX_ENABLE_MASK       0x00000001u
#define SPS_STATUS_INIT_DONE          0u
#define SPS_STATUS_INIT_DONE_MASK     0x00000001u

// Buffer base, 2 KiB aligned, bits 47:0
#define SPS_BUF_BASE_LO_SHIFT         11u
#define SPS_BUF_BASE_LO_MASK          0xFFFFF800u
#define SPS_BUF_BASE_HI_MASK          0x0000FFFFu

// Port rate in ns per byte, 14.32 fixed point
#define SPS_PORT_RATE_HI_MASK         0x00003FFFu
#define SPS_PORT_OVERHEAD_MASK        0x000000FFu
#define SPS_EGRESS_LATENCY_MASK       0x0000FFFFu
#define SPS_RESYNC_K_MASK             0x0000000Fu

// Reset values
#define SPS_PORT_RATE_LO_RESET        0x147AE148u
#define SPS_PORT_OVERHEAD_RESET       24u
#define SPS_RESYNC_K_RESET            2u
#define SPS_STALE_WINDOW_RESET        10000000u
#define SPS_LEG_HOLDOFF_RESET         1000000u
#define SPS_MAP_LIMIT_RESET           100000000u

// =============================================================================
// Interrupt
// =============================================================================

// Bit numbers in IRQ_STATUS and IRQ_MASK. Status bits are cleared by
// writing 1.
#define SPS_IRQ_WRITE_ERROR           0u
#define SPS_IRQ_READ_ERROR            1u
#define SPS_IRQ_RX_OVERFLOW           2u
#define SPS_IRQ_CFG_REFUSED           3u
#define SPS_IRQ_COMMIT_DONE           4u
#define SPS_IRQ_FLOW_DRAINED          5u
#define SPS_IRQ_LATE_LAUNCH           6u
#define SPS_IRQ_OVERDUE               7u
#define SPS_IRQ_ALL_MASK              0x000000FFu

// =============================================================================
// Per-flow access
// =============================================================================

#define SPS_REG_FLOW_SEL              0x100u
#define SPS_REG_FLOW_CMD              0x104u
#define SPS_REG_FLOW_STATUS           0x108u
#define SPS_REG_FLOW_PARAM0           0x140u
#define SPS_NUM_FLOW_PARAM_REGS       18u
#define SPS_REG_FLOW_PARAM(i)         (SPS_REG_FLOW_PARAM0 + 4u * (unsigned)(i))

#define SPS_FLOW_SEL_FLOW_MASK        0x000001FFu

// FLOW_CMD codes
#define SPS_FLOW_OP_WRITE             1u
#define SPS_FLOW_OP_READ              2u
#define SPS_FLOW_OP_ENABLE            3u
#define SPS_FLOW_OP_DISABLE           4u

// FLOW_STATUS bits
#define SPS_FLOW_ST_ENABLED           0u
#define SPS_FLOW_ST_BUSY              1u
#define SPS_FLOW_ST_PENDING           2u
#define SPS_FLOW_ST_REFUSED           3u
#define SPS_FLOW_ST_ENABLED_MASK      0x00000001u
#define SPS_FLOW_ST_BUSY_MASK         0x00000002u
#define SPS_FLOW_ST_PENDING_MASK      0x00000004u
#define SPS_FLOW_ST_REFUSED_MASK      0x00000008u

// FLOW_PARAM layout. A field split over two registers has a _LO part with
// the low bits and a _HI part with the rest.
#define SPS_FLOW_PARAM0_RING_BASE_SHIFT     0u
#define SPS_FLOW_PARAM0_RING_BASE_MASK      0x00003FFFu
#define SPS_FLOW_PARAM0_RING_LOG2_SHIFT     16u
#define SPS_FLOW_PARAM0_RING_LOG2_MASK      0x000F0000u
#define SPS_FLOW_PARAM0_CLASS_TWO_SHIFT     24u
#define SPS_FLOW_PARAM0_CLASS_TWO_MASK      0x01000000u
#define SPS_FLOW_PARAM0_VLAN_EN_SHIFT       25u
#define SPS_FLOW_PARAM0_VLAN_EN_MASK        0x02000000u
#define SPS_FLOW_PARAM1_TICK_LO_SHIFT       0u
#define SPS_FLOW_PARAM1_TICK_LO_MASK        0xFFFFFFFFu
#define SPS_FLOW_PARAM2_TICK_HI_SHIFT       0u
#define SPS_FLOW_PARAM2_TICK_HI_MASK        0x00FFFFFFu
#define SPS_FLOW_PARAM3_DELAY_SHIFT         0u
#define SPS_FLOW_PARAM3_DELAY_MASK          0x3FFFFFFFu
#define SPS_FLOW_PARAM4_RATE_X_LO_SHIFT     0u
#define SPS_FLOW_PARAM4_RATE_X_LO_MASK      0xFFFFFFFFu
#define SPS_FLOW_PARAM5_RATE_X_HI_SHIFT     0u
#define SPS_FLOW_PARAM5_RATE_X_HI_MASK      0x00003FFFu
#define SPS_FLOW_PARAM6_RATE_T_LO_SHIFT     0u
#define SPS_FLOW_PARAM6_RATE_T_LO_MASK      0xFFFFFFFFu
#define SPS_FLOW_PARAM7_RATE_T_HI_SHIFT     0u
#define SPS_FLOW_PARAM7_RATE_T_HI_MASK      0x00003FFFu
#define SPS_FLOW_PARAM8_TAU_SHIFT           0u
#define SPS_FLOW_PARAM8_TAU_MASK            0xFFFFFFFFu
#define SPS_FLOW_PARAM9_NOMINAL_LEN_SHIFT   0u
#define SPS_FLOW_PARAM9_NOMINAL_LEN_MASK    0x00000FFFu
#define SPS_FLOW_PARAM9_VLAN_PCP_SHIFT      16u
#define SPS_FLOW_PARAM9_VLAN_PCP_MASK       0x00070000u
#define SPS_FLOW_PARAM9_VLAN_VID_SHIFT      20u
#define SPS_FLOW_PARAM9_VLAN_VID_MASK       0xFFF00000u
#define SPS_FLOW_PARAM10_DST_MAC_LO_SHIFT   0u
#define SPS_FLOW_PARAM10_DST_MAC_LO_MASK    0xFFFFFFFFu
#define SPS_FLOW_PARAM11_DST_MAC_HI_SHIFT   0u
#define SPS_FLOW_PARAM11_DST_MAC_HI_MASK    0x0000FFFFu
#define SPS_FLOW_PARAM11_SRC_MAC_LO_SHIFT   16u
#define SPS_FLOW_PARAM11_SRC_MAC_LO_MASK    0xFFFF0000u
#define SPS_FLOW_PARAM12_SRC_MAC_HI_SHIFT   0u
#define SPS_FLOW_PARAM12_SRC_MAC_HI_MASK    0xFFFFFFFFu
#define SPS_FLOW_PARAM13_SRC_IP_SHIFT       0u
#define SPS_FLOW_PARAM13_SRC_IP_MASK        0xFFFFFFFFu
#define SPS_FLOW_PARAM14_DST_IP_SHIFT       0u
#define SPS_FLOW_PARAM14_DST_IP_MASK        0xFFFFFFFFu
#define SPS_FLOW_PARAM15_SRC_PORT_SHIFT     0u
#define SPS_FLOW_PARAM15_SRC_PORT_MASK      0x0000FFFFu
#define SPS_FLOW_PARAM15_DST_PORT_SHIFT     16u
#define SPS_FLOW_PARAM15_DST_PORT_MASK      0xFFFF0000u
#define SPS_FLOW_PARAM16_SSRC_SHIFT         0u
#define SPS_FLOW_PARAM16_SSRC_MASK          0xFFFFFFFFu
#define SPS_FLOW_PARAM17_DSCP_SHIFT         0u
#define SPS_FLOW_PARAM17_DSCP_MASK          0x0000003Fu

// =============================================================================
// Lookup staging
// =============================================================================

#define SPS_REG_LK_KEY_IP             0x200u
#define SPS_REG_LK_KEY_PORT           0x204u
#define SPS_REG_LK_ENTRY              0x208u
#define SPS_REG_LK_CMD                0x20Cu
#define SPS_REG_LK_STATUS             0x210u
#define SPS_REG_LK_RD_KEY_IP          0x214u
#define SPS_REG_LK_RD_KEY_PORT        0x218u
#define SPS_REG_LK_RD_ENTRY           0x21Cu
#define SPS_REG_LK_HASH01             0x220u
#define SPS_REG_LK_HASH23             0x224u

// LK_KEY_PORT and LK_RD_KEY_PORT
#define SPS_LK_KEY_PORT_PORT_SHIFT    0u
#define SPS_LK_KEY_PORT_PORT_MASK     0x0000FFFFu
#define SPS_LK_KEY_PORT_LEG_SHIFT     16u
#define SPS_LK_KEY_PORT_LEG_MASK      0x00010000u

// LK_ENTRY, and VALID and FLOW of LK_RD_ENTRY
#define SPS_LK_ENTRY_INDEX_SHIFT      0u
#define SPS_LK_ENTRY_INDEX_MASK       0x000003FFu
#define SPS_LK_ENTRY_WAY_SHIFT        12u
#define SPS_LK_ENTRY_WAY_MASK         0x00003000u
#define SPS_LK_ENTRY_VALID_SHIFT      16u
#define SPS_LK_ENTRY_VALID_MASK       0x00010000u
#define SPS_LK_ENTRY_FLOW_SHIFT       20u
#define SPS_LK_ENTRY_FLOW_MASK        0x1FF00000u

// LK_CMD codes
#define SPS_LK_OP_STAGE               1u
#define SPS_LK_OP_COMMIT              2u
#define SPS_LK_OP_READ                3u
#define SPS_LK_OP_CLEAR               4u

// LK_STATUS
#define SPS_LK_ST_COUNT_LSB           0u
#define SPS_LK_ST_COUNT_MASK          0x0000000Fu
#define SPS_LK_ST_BUSY                8u
#define SPS_LK_ST_BUSY_MASK           0x00000100u
#define SPS_LK_ST_FULL                9u
#define SPS_LK_ST_FULL_MASK           0x00000200u

// LK_HASH01 holds ways 0 and 1, LK_HASH23 ways 2 and 3
#define SPS_LK_HASH_LOW_SHIFT         0u
#define SPS_LK_HASH_HIGH_SHIFT        16u
#define SPS_LK_HASH_INDEX_MASK        0x000003FFu

// =============================================================================
// Counters
// =============================================================================

#define SPS_REG_CNT_SEL               0x300u
#define SPS_REG_CNT_CMD               0x304u
#define SPS_REG_CNT_STATUS            0x308u
#define SPS_REG_CNT_DATA_LO           0x30Cu
#define SPS_REG_CNT_DATA_HI           0x310u

// CNT_SEL
#define SPS_CNT_SEL_INDEX_SHIFT       0u
#define SPS_CNT_SEL_INDEX_MASK        0x0000000Fu
#define SPS_CNT_SEL_LEG_SHIFT         8u
#define SPS_CNT_SEL_LEG_MASK          0x00000100u
#define SPS_CNT_SEL_FLOW_SHIFT        16u
#define SPS_CNT_SEL_FLOW_MASK         0x01FF0000u
#define SPS_CNT_SEL_GROUP_SHIFT       28u
#define SPS_CNT_SEL_GROUP_MASK        0x30000000u
#define SPS_CNT_SEL(group, index, leg, flow)                                    \
  ((((unsigned)(group) << SPS_CNT_SEL_GROUP_SHIFT) & SPS_CNT_SEL_GROUP_MASK) |   \
   (((unsigned)(index) << SPS_CNT_SEL_INDEX_SHIFT) & SPS_CNT_SEL_INDEX_MASK) |   \
   (((unsigned)(leg) << SPS_CNT_SEL_LEG_SHIFT) & SPS_CNT_SEL_LEG_MASK) |         \
   (((unsigned)(flow) << SPS_CNT_SEL_FLOW_SHIFT) & SPS_CNT_SEL_FLOW_MASK))

// CNT_CMD codes, CNT_STATUS and CNT_DATA_HI
#define SPS_CNT_OP_READ               1u
#define SPS_CNT_OP_READ_CLEAR         2u
#define SPS_CNT_STATUS_BUSY_MASK      0x00000001u
#define SPS_CNT_DATA_HI_MASK          0x0000FFFFu

// Groups
#define SPS_CNT_GROUP_LEG             0u
#define SPS_CNT_GROUP_FLOW_LEG        1u
#define SPS_CNT_GROUP_FLOW            2u
#define SPS_CNT_GROUP_GLOBAL          3u

// Group 0, per leg
#define SPS_RXC_FRAME                 0u
#define SPS_RXC_MAC_ERROR             1u
#define SPS_RXC_NOT_IPV4              2u
#define SPS_RXC_OPTIONS               3u
#define SPS_RXC_FRAGMENT              4u
#define SPS_RXC_NOT_UDP               5u
#define SPS_RXC_CHECKSUM              6u
#define SPS_RXC_LENGTH                7u
#define SPS_RXC_NOT_RTP               8u
#define SPS_RXC_BUF_OVERFLOW          9u
#define SPS_RXC_DESC_OVERFLOW         10u
#define SPS_RXC_NOT_READY             11u
#define SPS_RXC_LOOKUP_MISS           12u
#define SPS_RXC_DISABLED              13u
#define SPS_NUM_LEG_COUNTERS          14u

// Group 1, per flow and leg
#define SPS_FLC_RECEIVED              0u
#define SPS_FLC_ACCEPTED              1u
#define SPS_FLC_DUPLICATE             2u
#define SPS_FLC_LATE                  3u
#define SPS_FLC_TOO_FAR               4u
#define SPS_FLC_OVERRUN               5u
#define SPS_FLC_STALE                 6u
#define SPS_FLC_LOST                  7u
#define SPS_FLC_OUT_OF_ORDER          8u
#define SPS_NUM_FLOW_LEG_COUNTERS     9u

// Group 2, per flow
#define SPS_FC_RESYNC                 0u
#define SPS_FC_TS_JUMP                1u
#define SPS_FC_SKIPPED                2u
#define SPS_FC_DISCARDED              3u
#define SPS_FC_FLUSHED                4u
#define SPS_FC_TX_PACKETS             5u
#define SPS_FC_TX_BYTES               6u
#define SPS_FC_OVERDUE                7u
#define SPS_FC_LATE_LAUNCH            8u
#define SPS_NUM_FLOW_COUNTERS         9u

// Group 3, global
#define SPS_GC_WRITE_ERROR            0u
#define SPS_GC_READ_ERROR             1u
#define SPS_NUM_GLOBAL_COUNTERS       2u

#endif
