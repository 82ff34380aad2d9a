/* Umangite-LL register map: offsets, fields, reset values, counters and interrupt causes */
#ifndef UM_LINK_REGS_H
#define UM_LINK_REGS_H

/* Register offsets (bytes) */
#define UM_REG_ID                 0x000u
#define UM_REG_VERSION            0x004u
#define UM_REG_CTRL               0x008u
#define UM_REG_STATUS             0x00Cu
#define UM_REG_LANE_STATUS        0x010u
#define UM_REG_IRQ_STATUS         0x014u
#define UM_REG_IRQ_ENABLE         0x018u
#define UM_REG_FATAL_CAUSE        0x01Cu
#define UM_REG_REPLAY_TIMER       0x020u
#define UM_REG_ROUND_TRIP         0x024u
#define UM_REG_LIMITS             0x028u
#define UM_REG_DEGRADE_WINDOW     0x02Cu
#define UM_REG_DEGRADE_THRESHOLD  0x030u
#define UM_REG_TRAIN_TIMEOUT      0x034u
#define UM_REG_OCCUPANCY          0x038u
#define UM_REG_LANE_CORRECTED(n)  (0x040u + 4u * (n))
#define UM_REG_LANE_BLOCK_ERRORS(n) (0x050u + 4u * (n))
#define UM_REG_COUNTER(i)         (0x060u + 4u * (i))
#define UM_REG_LANE_UNCORRECTABLE(n) (0x0B0u + 4u * (n))
#define UM_REG_RECEIVE_DISCARDED  0x0C0u

/* Reset values */
#define UM_ID_VALUE                  0x554D4C4Cu
#define UM_VERSION_VALUE             0x00000009u
#define UM_CTRL_RESET                0x000000F1u
#define UM_STATUS_RESET              0x00000000u
#define UM_LANE_STATUS_RESET         0x00000000u
#define UM_IRQ_STATUS_RESET          0x00000000u
#define UM_IRQ_ENABLE_RESET          0x00000000u
#define UM_FATAL_CAUSE_RESET         0x00000000u
#define UM_REPLAY_TIMER_RESET        0x02000400u
#define UM_ROUND_TRIP_RESET          0x130340A0u
#define UM_LIMITS_RESET              0x00100448u
#define UM_DEGRADE_WINDOW_RESET      0x00010000u
#define UM_DEGRADE_THRESHOLD_RESET   0x00000800u
#define UM_TRAIN_TIMEOUT_RESET       0x00004000u
#define UM_OCCUPANCY_RESET           0x00000000u
#define UM_COUNTER_RESET             0x00000000u

/* VERSION */
#define UM_VERSION_MINOR_SHIFT  0u
#define UM_VERSION_MINOR_MASK   0x0000FFFFu
#define UM_VERSION_MAJOR_SHIFT  16u
#define UM_VERSION_MAJOR_MASK   0xFFFF0000u

/* CTRL: ENABLE and LANES read-write, RESTART and RETRAIN write one for a pulse (read zero) */
#define UM_CTRL_ENABLE          0x00000001u
#define UM_CTRL_RESTART         0x00000002u
#define UM_CTRL_RETRAIN         0x00000004u
#define UM_CTRL_LANES_SHIFT     4u
#define UM_CTRL_LANES_MASK      0x000000F0u

/* STATUS (read-only) */
#define UM_STATUS_STATE_SHIFT      0u
#define UM_STATUS_STATE_MASK       0x00000007u
#define UM_STATUS_TX_WIDTH_SHIFT   3u
#define UM_STATUS_TX_WIDTH_MASK    0x00000018u
#define UM_STATUS_RX_WIDTH_SHIFT   5u
#define UM_STATUS_RX_WIDTH_MASK    0x00000060u
#define UM_STATUS_SESSION          0x00000080u
#define UM_STATUS_CONFIRMED        0x00000100u
#define UM_STATUS_REVERSED         0x00000200u
#define UM_STATUS_TX_MAP_SHIFT     16u
#define UM_STATUS_TX_MAP_MASK      0x00FF0000u
#define UM_STATUS_RX_MAP_SHIFT     24u
#define UM_STATUS_RX_MAP_MASK      0xFF000000u
/* Slot i of TX_MAP or RX_MAP is in bits 2i+1:2i of the field */
#define UM_STATUS_MAP_SLOT(map, i) (((map) >> (2u * (i))) & 0x3u)

/* Link states (STATUS.STATE) */
#define UM_STATE_DISABLED  0u
#define UM_STATE_LOCK      1u
#define UM_STATE_EXCHANGE  2u
#define UM_STATE_CHECK     3u
#define UM_STATE_UP        4u
#define UM_STATE_RETRAIN   5u
#define UM_STATE_FAILED    6u

/* Widths (STATUS.TX_WIDTH, RX_WIDTH) */
#define UM_WIDTH_NONE  0u
#define UM_WIDTH_X1    1u
#define UM_WIDTH_X2    2u
#define UM_WIDTH_X4    3u

/* LANE_STATUS (read-only) */
#define UM_LANE_STATUS_LOCKED_SHIFT    0u
#define UM_LANE_STATUS_LOCKED_MASK     0x0000000Fu
#define UM_LANE_STATUS_RX_GOOD_SHIFT   4u
#define UM_LANE_STATUS_RX_GOOD_MASK    0x000000F0u
#define UM_LANE_STATUS_FAR_GOOD_SHIFT  8u
#define UM_LANE_STATUS_FAR_GOOD_MASK   0x00000F00u
#define UM_LANE_STATUS_DEGRADED_SHIFT  12u
#define UM_LANE_STATUS_DEGRADED_MASK   0x0000F000u

/* Interrupt causes (IRQ_STATUS write one to clear, IRQ_ENABLE read-write) */
#define UM_IRQ_LINK_UP        (1u << 0)
#define UM_IRQ_LINK_DOWN      (1u << 1)
#define UM_IRQ_RETRAIN        (1u << 2)
#define UM_IRQ_DEGRADE        (1u << 3)
#define UM_IRQ_FATAL          (1u << 4)
#define UM_IRQ_FAR_RESET      (1u << 5)
#define UM_IRQ_INGRESS        (1u << 6)
#define UM_IRQ_UNCORRECTABLE  (1u << 7)
#define UM_IRQ_ESCALATION     (1u << 8)
#define UM_IRQ_PROTOCOL       (1u << 9)
#define UM_IRQ_HOLD_OVERFLOW  (1u << 10)
#define UM_IRQ_ALL            0x000007FFu

/* FATAL_CAUSE (read-only) */
#define UM_FATAL_BAD_LENGTH       (1u << 0)
#define UM_FATAL_MALFORMED        (1u << 1)
#define UM_FATAL_NO_MESSAGE       (1u << 2)
#define UM_FATAL_BEYOND_CREDIT    (1u << 3)
#define UM_FATAL_CREDIT_OVERFLOW  (1u << 4)
#define UM_FATAL_RECEIVE_STATE    (1u << 5)
#define UM_FATAL_REPLAY_STUCK     (1u << 6)
#define UM_FATAL_TRANSMIT_STATE   (1u << 7)

/* REPLAY_TIMER (cycles) */
#define UM_REPLAY_TIMER_REPLAY_SHIFT  0u
#define UM_REPLAY_TIMER_REPLAY_MASK   0x0000FFFFu
#define UM_REPLAY_TIMER_NAK_SHIFT     16u
#define UM_REPLAY_TIMER_NAK_MASK      0xFFFF0000u

/* ROUND_TRIP (cycles) */
#define UM_ROUND_TRIP_X4_SHIFT  0u
#define UM_ROUND_TRIP_X4_MASK   0x000003FFu
#define UM_ROUND_TRIP_X2_SHIFT  10u
#define UM_ROUND_TRIP_X2_MASK   0x000FFC00u
#define UM_ROUND_TRIP_X1_SHIFT  20u
#define UM_ROUND_TRIP_X1_MASK   0x3FF00000u

/* LIMITS */
#define UM_LIMITS_ESCALATE_SHIFT       0u
#define UM_LIMITS_ESCALATE_MASK        0x0000000Fu
#define UM_LIMITS_LOCK_MISS_SHIFT      4u
#define UM_LIMITS_LOCK_MISS_MASK       0x000000F0u
#define UM_LIMITS_CHECK_PASS_SHIFT     8u
#define UM_LIMITS_CHECK_PASS_MASK      0x00000F00u
#define UM_LIMITS_PAUSE_TIMEOUT_SHIFT  16u
#define UM_LIMITS_PAUSE_TIMEOUT_MASK   0x00FF0000u

/* DEGRADE_WINDOW, DEGRADE_THRESHOLD, TRAIN_TIMEOUT */
#define UM_DEGRADE_WINDOW_MASK     0x00FFFFFFu
#define UM_DEGRADE_THRESHOLD_MASK  0x0000FFFFu
#define UM_TRAIN_TIMEOUT_MASK      0x000FFFFFu

/* OCCUPANCY (read-only) */
#define UM_OCCUPANCY_RETRY_SHIFT  0u
#define UM_OCCUPANCY_RETRY_MASK   0x0000007Fu
#define UM_OCCUPANCY_HOLD_SHIFT   8u
#define UM_OCCUPANCY_HOLD_MASK    0x00003F00u

/* Counter indexes for UM_REG_COUNTER(i): 32 bits, saturating, cleared by a strobed write */
#define UM_COUNTER_FLITS_SENT          0u
#define UM_COUNTER_FLITS_RECEIVED      1u
#define UM_COUNTER_UNCORRECTABLE       2u
#define UM_COUNTER_CRC_ERRORS          3u
#define UM_COUNTER_DUPLICATES          4u
#define UM_COUNTER_HOLD_OVERFLOWS      5u
#define UM_COUNTER_NAKS_SENT           6u
#define UM_COUNTER_GOBACKS_SENT        7u
#define UM_COUNTER_REPLAYS_SELECTIVE   8u
#define UM_COUNTER_REPLAYS_GOBACK      9u
#define UM_COUNTER_REPLAY_TIMEOUTS     10u
#define UM_COUNTER_ESCALATIONS         11u
#define UM_COUNTER_IGNORED             12u
#define UM_COUNTER_PROTOCOL_ERRORS     13u
#define UM_COUNTER_INGRESS_DROPS       14u
#define UM_COUNTER_INGRESS_ABORTS      15u
#define UM_COUNTER_RETRY_DISCARDED     16u
#define UM_COUNTER_RETRAINS            17u
#define UM_COUNTER_DEGRADES            18u
#define UM_COUNTER_SESSION_ENDS        19u
#define UM_NUM_COUNTERS                20u
#define UM_NUM_LANES                   4u

#endif /* UM_LINK_REGS_H */
