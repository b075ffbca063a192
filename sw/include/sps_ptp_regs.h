// =============================================================================
// sps_ptp_regs.h : register map of the PTP core
// =============================================================================

#ifndef SPS_PTP_REGS_H
#define SPS_PTP_REGS_H

// Offsets are in bytes from the base of the block. Every register is 32 bits.

// =============================================================================
// Sizes
// =============================================================================

#define SPS_PTP_MAX_PORTS                  8u
#define SPS_PTP_EXT_INPUTS                 2u
#define SPS_PTP_SOURCE_QUEUE_DEPTH         4u
#define SPS_PTP_RECORD_QUEUE_DEPTH         256u
#define SPS_PTP_RECORD_WORDS               8u
#define SPS_PTP_PORT_COUNTERS              13u
#define SPS_PTP_CORE_COUNTERS              20u
#define SPS_PTP_IRQ_BITS                   8u

// =============================================================================
// Identification and interrupt
// =============================================================================

#define SPS_PTP_REG_ID                     0x000u
#define SPS_PTP_REG_VERSION                0x004u
#define SPS_PTP_REG_CONFIG                 0x008u
#define SPS_PTP_REG_IRQ_STATUS             0x010u
#define SPS_PTP_REG_IRQ_MASK               0x014u

#define SPS_PTP_ID_VALUE                   0x50545031u
#define SPS_PTP_VERSION_VALUE              0x00010000u

// CONFIG
#define SPS_PTP_CONFIG_PORTS_LSB           0u
#define SPS_PTP_CONFIG_PORTS_MASK          0x0000000Fu

// Bit numbers in IRQ_STATUS and IRQ_MASK. Status bits are cleared by
// writing 1.
#define SPS_PTP_IRQ_SERVO_STATE            0u
#define SPS_PTP_IRQ_SERVO_STEP             1u
#define SPS_PTP_IRQ_SERVO_UNLOCK           2u
#define SPS_PTP_IRQ_RECORD_DROP            3u
#define SPS_PTP_IRQ_RECORD_READY           4u
#define SPS_PTP_IRQ_PEROUT_FIRED           5u
#define SPS_PTP_IRQ_PEROUT_DISARMED        6u
#define SPS_PTP_IRQ_EXT_EVENT              7u
#define SPS_PTP_IRQ_ALL_MASK               0x000000FFu

// =============================================================================
// Clock
// =============================================================================

#define SPS_PTP_REG_CLOCK_CMD              0x020u
#define SPS_PTP_REG_CLOCK_SEC_HI           0x024u
#define SPS_PTP_REG_CLOCK_SEC_LO           0x028u
#define SPS_PTP_REG_CLOCK_NS               0x02Cu
#define SPS_PTP_REG_CLOCK_FRAC             0x030u
#define SPS_PTP_REG_NOMINAL_INC_HI         0x034u
#define SPS_PTP_REG_NOMINAL_INC_LO         0x038u
#define SPS_PTP_REG_FREQ                   0x03Cu
#define SPS_PTP_REG_FREQ_MAX               0x040u
#define SPS_PTP_REG_EPOCH                  0x044u
#define SPS_PTP_REG_SNAP_SEC_HI            0x048u
#define SPS_PTP_REG_SNAP_SEC_LO            0x04Cu
#define SPS_PTP_REG_SNAP_NS                0x050u
#define SPS_PTP_REG_SNAP_FRAC              0x054u
#define SPS_PTP_REG_SNAP_SYS_HI            0x058u
#define SPS_PTP_REG_SNAP_SYS_MID           0x05Cu
#define SPS_PTP_REG_SNAP_SYS_FRAC          0x060u
#define SPS_PTP_REG_PPS_WIDTH              0x070u

// CLOCK_CMD codes in bits 1:0. SET and STEP take CLOCK_SEC, CLOCK_NS and
// CLOCK_FRAC, FREQ takes FREQ.
#define SPS_PTP_CLOCK_CMD_CODE_LSB         0u
#define SPS_PTP_CLOCK_CMD_CODE_MASK        0x00000003u
#define SPS_PTP_CLOCK_CMD_SET              0u
#define SPS_PTP_CLOCK_CMD_STEP             1u
#define SPS_PTP_CLOCK_CMD_FREQ             2u
#define SPS_PTP_CLOCK_CMD_SNAPSHOT         3u

// Time fields. Seconds are 48 bits, split over a HI and a LO register.
#define SPS_PTP_SEC_HI_MASK                0x0000FFFFu
#define SPS_PTP_NS_MASK                    0x3FFFFFFFu
#define SPS_PTP_NS_PER_SEC                 1000000000u
#define SPS_PTP_SYS_HI_MASK                0x0000FFFFu
#define SPS_PTP_EPOCH_MASK                 0x0000000Fu

// Increment in 8.32 ns and the frequency word limit
#define SPS_PTP_NOMINAL_INC_HI_MASK        0x000000FFu
#define SPS_PTP_NOMINAL_INC_HI_RESET       0x00000002u
#define SPS_PTP_NOMINAL_INC_LO_RESET       0x15555555u
#define SPS_PTP_FREQ_MAX_MASK              0x01FFFFFFu
#define SPS_PTP_FREQ_MAX_LIMIT             0x01000000u
#define SPS_PTP_FREQ_MAX_RESET             0x01000000u
#define SPS_PTP_PPS_WIDTH_MASK             0x0000FFFFu
#define SPS_PTP_PPS_WIDTH_RESET            48000u

// =============================================================================
// Periodic output and external events
// =============================================================================

#define SPS_PTP_REG_PEROUT_CTRL            0x080u
#define SPS_PTP_REG_PEROUT_SEC_HI          0x084u
#define SPS_PTP_REG_PEROUT_SEC_LO          0x088u
#define SPS_PTP_REG_PEROUT_NS              0x08Cu
#define SPS_PTP_REG_PEROUT_PERIOD_NS       0x090u
#define SPS_PTP_REG_PEROUT_PERIOD_FRAC     0x094u
#define SPS_PTP_REG_PEROUT_WIDTH           0x098u
#define SPS_PTP_REG_EXT_CTRL               0x0A0u
#define SPS_PTP_REG_EXT_CORR0_LO           0x0A4u
#define SPS_PTP_REG_EXT_CORR0_HI           0x0A8u
#define SPS_PTP_REG_EXT_CORR1_LO           0x0ACu
#define SPS_PTP_REG_EXT_CORR1_HI           0x0B0u

// PEROUT_CTRL: ARM and DISARM are written, ARMED is read
#define SPS_PTP_PEROUT_CTRL_ARM            0u
#define SPS_PTP_PEROUT_CTRL_ARM_MASK       0x00000001u
#define SPS_PTP_PEROUT_CTRL_DISARM         1u
#define SPS_PTP_PEROUT_CTRL_DISARM_MASK    0x00000002u
#define SPS_PTP_PEROUT_CTRL_ARMED          0u
#define SPS_PTP_PEROUT_CTRL_ARMED_MASK     0x00000001u

// PEROUT_PERIOD_FRAC holds NUM and DEN, and PEROUT_WIDTH is in cycles
#define SPS_PTP_PEROUT_FRAC_NUM_LSB        0u
#define SPS_PTP_PEROUT_FRAC_NUM_MASK       0x0000FFFFu
#define SPS_PTP_PEROUT_FRAC_DEN_LSB        16u
#define SPS_PTP_PEROUT_FRAC_DEN_MASK       0xFFFF0000u
#define SPS_PTP_PEROUT_WIDTH_MASK          0x0000FFFFu

// EXT_CTRL holds one enable per input
#define SPS_PTP_EXT_CTRL_ENABLE_LSB        0u
#define SPS_PTP_EXT_CTRL_ENABLE_MASK       0x00000003u

// Latency corrections are signed 24.16 ns, 40 bits over LO and HI
#define SPS_PTP_CORR_HI_MASK               0x000000FFu

// =============================================================================
// Ports
// =============================================================================

#define SPS_PTP_REG_PORT_BASE              0x100u
#define SPS_PTP_REG_PORT_STRIDE            0x020u
#define SPS_PTP_REG_PORT_CTRL              0x000u
#define SPS_PTP_REG_PORT_RX_CORR_LO        0x004u
#define SPS_PTP_REG_PORT_RX_CORR_HI        0x008u
#define SPS_PTP_REG_PORT_TX_CORR_LO        0x00Cu
#define SPS_PTP_REG_PORT_TX_CORR_HI        0x010u
#define SPS_PTP_REG_PORT(port, reg)                                            \
  (SPS_PTP_REG_PORT_BASE + SPS_PTP_REG_PORT_STRIDE * (unsigned)(port) + (reg))

// PORT_CTRL bits
#define SPS_PTP_PORT_CTRL_RX_ENABLE        0u
#define SPS_PTP_PORT_CTRL_RX_ENABLE_MASK   0x00000001u
#define SPS_PTP_PORT_CTRL_TX_ENABLE        1u
#define SPS_PTP_PORT_CTRL_TX_ENABLE_MASK   0x00000002u
#define SPS_PTP_PORT_CTRL_ETHERNET         2u
#define SPS_PTP_PORT_CTRL_ETHERNET_MASK    0x00000004u
#define SPS_PTP_PORT_CTRL_UDP_IPV4         3u
#define SPS_PTP_PORT_CTRL_UDP_IPV4_MASK    0x00000008u
#define SPS_PTP_PORT_CTRL_ONE_STEP         4u
#define SPS_PTP_PORT_CTRL_ONE_STEP_MASK    0x00000010u

// =============================================================================
// Matcher and servo
// =============================================================================

#define SPS_PTP_REG_SERVO_CTRL             0x200u
#define SPS_PTP_REG_SLAVE_PORT             0x204u
#define SPS_PTP_REG_DOMAIN                 0x208u
#define SPS_PTP_REG_PARENT_ID_HI           0x20Cu
#define SPS_PTP_REG_PARENT_ID_LO           0x210u
#define SPS_PTP_REG_PARENT_PORT            0x214u
#define SPS_PTP_REG_OWN_ID_HI              0x218u
#define SPS_PTP_REG_OWN_ID_LO              0x21Cu
#define SPS_PTP_REG_OWN_PORT               0x220u
#define SPS_PTP_REG_SERVO_KP               0x224u
#define SPS_PTP_REG_SERVO_KI               0x228u
#define SPS_PTP_REG_SERVO_SHIFT            0x22Cu
#define SPS_PTP_REG_STEP_THRESHOLD         0x230u
#define SPS_PTP_REG_LOCK_THRESHOLD         0x234u
#define SPS_PTP_REG_UNLOCK_THRESHOLD       0x238u
#define SPS_PTP_REG_OUTLIER_THRESHOLD      0x23Cu
#define SPS_PTP_REG_LOCK_COUNT             0x240u
#define SPS_PTP_REG_HOLDOVER_TIMEOUT       0x244u
#define SPS_PTP_REG_INITIAL_DELAY          0x248u
#define SPS_PTP_REG_SERVO_STATUS           0x260u
#define SPS_PTP_REG_SERVO_OFFSET_HI        0x264u
#define SPS_PTP_REG_SERVO_OFFSET_LO        0x268u
#define SPS_PTP_REG_SERVO_DELAY_HI         0x26Cu
#define SPS_PTP_REG_SERVO_DELAY_LO         0x270u
#define SPS_PTP_REG_SERVO_FREQ             0x274u
#define SPS_PTP_REG_SERVO_INTEGRAL         0x278u

// SERVO_CTRL bits
#define SPS_PTP_SERVO_CTRL_ENABLE          0u
#define SPS_PTP_SERVO_CTRL_ENABLE_MASK     0x00000001u
#define SPS_PTP_SERVO_CTRL_STEP_IN_LOCK    1u
#define SPS_PTP_SERVO_CTRL_STEP_IN_LOCK_MASK 0x00000002u

// Matcher configuration fields
#define SPS_PTP_SLAVE_PORT_MASK            0x00000007u
#define SPS_PTP_DOMAIN_MASK                0x000000FFu
#define SPS_PTP_PORT_NUMBER_MASK           0x0000FFFFu

// Gains, shifts and lock count
#define SPS_PTP_SERVO_GAIN_MASK            0x0000FFFFu
#define SPS_PTP_SERVO_SHIFT_GAIN_LSB       0u
#define SPS_PTP_SERVO_SHIFT_GAIN_MASK      0x0000003Fu
#define SPS_PTP_SERVO_SHIFT_FILTER_LSB     8u
#define SPS_PTP_SERVO_SHIFT_FILTER_MASK    0x00000700u
#define SPS_PTP_LOCK_COUNT_MASK            0x000000FFu

// SERVO_STATUS fields and states
#define SPS_PTP_SERVO_STATUS_STATE_LSB     0u
#define SPS_PTP_SERVO_STATUS_STATE_MASK    0x00000007u
#define SPS_PTP_SERVO_STATUS_LOADED        3u
#define SPS_PTP_SERVO_STATUS_LOADED_MASK   0x00000008u
#define SPS_PTP_SERVO_DISABLED             0u
#define SPS_PTP_SERVO_UNLOCKED             1u
#define SPS_PTP_SERVO_LOCKING              2u
#define SPS_PTP_SERVO_LOCKED               3u
#define SPS_PTP_SERVO_HOLDOVER             4u

// Reset values
#define SPS_PTP_SERVO_KP_RESET             25655u
#define SPS_PTP_SERVO_KI_RESET             10995u
#define SPS_PTP_SERVO_SHIFT_RESET          0x00000218u
#define SPS_PTP_STEP_THRESHOLD_RESET       20000u
#define SPS_PTP_LOCK_THRESHOLD_RESET       100u
#define SPS_PTP_UNLOCK_THRESHOLD_RESET     1000u
#define SPS_PTP_OUTLIER_THRESHOLD_RESET    1000u
#define SPS_PTP_LOCK_COUNT_RESET           16u
#define SPS_PTP_HOLDOVER_TIMEOUT_RESET     1953125u

// =============================================================================
// Record readout
// =============================================================================

#define SPS_PTP_REG_RECORD_WORD0           0x300u
#define SPS_PTP_REG_RECORD_STATUS          0x320u
#define SPS_PTP_REG_RECORD_WORD(word)      (SPS_PTP_REG_RECORD_WORD0 + 4u * (unsigned)(word))

// Word 0. Reading it pops the queue head into the latch that words 1 to 7
// read.
#define SPS_PTP_RECORD_VALID               31u
#define SPS_PTP_RECORD_VALID_MASK          0x80000000u
#define SPS_PTP_RECORD_SOURCE_LSB          20u
#define SPS_PTP_RECORD_SOURCE_MASK         0x00300000u
#define SPS_PTP_RECORD_INDEX_LSB           16u
#define SPS_PTP_RECORD_INDEX_MASK          0x00070000u
#define SPS_PTP_RECORD_DOMAIN_LSB          8u
#define SPS_PTP_RECORD_DOMAIN_MASK         0x0000FF00u
#define SPS_PTP_RECORD_MSG_TYPE_LSB        0u
#define SPS_PTP_RECORD_MSG_TYPE_MASK       0x0000000Fu

// Word 1
#define SPS_PTP_RECORD_PORT_NUMBER_LSB     16u
#define SPS_PTP_RECORD_PORT_NUMBER_MASK    0xFFFF0000u
#define SPS_PTP_RECORD_SEQ_ID_LSB          0u
#define SPS_PTP_RECORD_SEQ_ID_MASK         0x0000FFFFu

// Words 4 to 7 hold the timestamp, with the fraction in 2^-16 ns
#define SPS_PTP_RECORD_FRAC_MASK           0x0000FFFFu

// Sources
#define SPS_PTP_SRC_RX                     0u
#define SPS_PTP_SRC_TX                     1u
#define SPS_PTP_SRC_EXT                    2u

// RECORD_STATUS
#define SPS_PTP_RECORD_STATUS_COUNT_LSB    0u
#define SPS_PTP_RECORD_STATUS_COUNT_MASK   0x000001FFu

// =============================================================================
// Counters
// =============================================================================

// 32-bit saturating counters, cleared by any write
#define SPS_PTP_REG_COUNTER_BASE           0x400u
#define SPS_PTP_PORT_COUNTER_STRIDE        0x040u
#define SPS_PTP_REG_CORE_COUNTER_BASE      0x600u
#define SPS_PTP_REG_PORT_COUNTER(port, index)                                  \
  (SPS_PTP_REG_COUNTER_BASE + SPS_PTP_PORT_COUNTER_STRIDE * (unsigned)(port) + \
   4u * (unsigned)(index))
#define SPS_PTP_REG_CORE_COUNTER(index)                                        \
  (SPS_PTP_REG_CORE_COUNTER_BASE + 4u * (unsigned)(index))

// Per port
#define SPS_PTP_PCNT_RX_EVENT              0u
#define SPS_PTP_PCNT_RX_GENERAL            1u
#define SPS_PTP_PCNT_RX_IGN_MAC_ERROR      2u
#define SPS_PTP_PCNT_RX_IGN_SHORT          3u
#define SPS_PTP_PCNT_RX_IGN_HEADER         4u
#define SPS_PTP_PCNT_RX_IGN_VERSION        5u
#define SPS_PTP_PCNT_RX_IGN_TRANSPORT      6u
#define SPS_PTP_PCNT_TX_EVENT              7u
#define SPS_PTP_PCNT_TX_ONE_STEP           8u
#define SPS_PTP_PCNT_TX_ONE_STEP_ETH       9u
#define SPS_PTP_PCNT_TX_RESET_DROP         10u
#define SPS_PTP_PCNT_RX_RECORD_DROP        11u
#define SPS_PTP_PCNT_TX_RECORD_DROP        12u

// Core
#define SPS_PTP_CCNT_EXT0_RECORD_DROP      0u
#define SPS_PTP_CCNT_EXT1_RECORD_DROP      1u
#define SPS_PTP_CCNT_SYNC_REPLACED         2u
#define SPS_PTP_CCNT_FOLLOW_UP_UNMATCHED   3u
#define SPS_PTP_CCNT_DELAY_RESP_UNMATCHED  4u
#define SPS_PTP_CCNT_DELAY_RESP_NO_SYNC    5u
#define SPS_PTP_CCNT_STALE_EPOCH           6u
#define SPS_PTP_CCNT_SYNC_SAMPLES          7u
#define SPS_PTP_CCNT_DELAY_SAMPLES         8u
#define SPS_PTP_CCNT_SERVO_SAMPLES         9u
#define SPS_PTP_CCNT_SAMPLE_REPLACED       10u
#define SPS_PTP_CCNT_DELAY_OUTLIER         11u
#define SPS_PTP_CCNT_DELAY_NEGATIVE        12u
#define SPS_PTP_CCNT_FAR_SAMPLES           13u
#define SPS_PTP_CCNT_SERVO_STEPS           14u
#define SPS_PTP_CCNT_RESULT_STALE          15u
#define SPS_PTP_CCNT_STEP_OVERRIDDEN       16u
#define SPS_PTP_CCNT_SW_STEPS              17u
#define SPS_PTP_CCNT_SAMPLE_STALE          18u
#define SPS_PTP_CCNT_BAD_ORIGIN            19u

#endif
