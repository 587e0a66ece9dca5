/* Olivet-DBA register map, fields, commands and result codes */

#ifndef OLV_DBA_REGS_H
#define OLV_DBA_REGS_H

/* Register offsets, in bytes from the APB base */
#define OLV_REG_ID               0x000u
#define OLV_REG_STATUS           0x004u
#define OLV_REG_IRQ_STATUS       0x008u
#define OLV_REG_IRQ_ENABLE       0x00Cu
#define OLV_REG_CMD_ARG0         0x010u
#define OLV_REG_CMD_ARG1         0x014u
#define OLV_REG_CMD_ARG2         0x018u
#define OLV_REG_CMD_ARG3         0x01Cu
#define OLV_REG_CMD_OP           0x020u
#define OLV_REG_CMD_RESULT       0x024u
#define OLV_REG_QUIET_REQ        0x028u
#define OLV_REG_QUIET_RESULT     0x02Cu
#define OLV_REG_PLOAM_REQ        0x030u
#define OLV_REG_FRAME            0x034u
#define OLV_REG_RD_DATA0         0x040u
#define OLV_REG_RESUME           0x068u
#define OLV_REG_LEVEL            0x06Cu
#define OLV_REG_MAP_CYCLES       0x070u
#define OLV_REG_QUANTUM          0x074u
#define OLV_REG_LIVE_PARAM       0x078u
#define OLV_REG_LIVE_DEADLINE    0x07Cu
#define OLV_REG_LIVE_OVERHEAD0   0x080u
#define OLV_REG_COUNTER0         0x100u

/* Register arrays */
#define OLV_NUM_CMD_ARGS         4u
#define OLV_NUM_RD_DATA          10u
#define OLV_NUM_PROFILES         4u
#define OLV_NUM_EVENTS           12u
#define OLV_REG_CMD_ARG(n)       (OLV_REG_CMD_ARG0 + 4u * (n))
#define OLV_REG_RD_DATA(n)       (OLV_REG_RD_DATA0 + 4u * (n))
#define OLV_REG_LIVE_OVERHEAD(n) (OLV_REG_LIVE_OVERHEAD0 + 4u * (n))
#define OLV_REG_COUNTER(n)       (OLV_REG_COUNTER0 + 4u * (n))

/* ID */
#define OLV_ID_VALUE             0x4F4C5600u
#define OLV_ID_VALUE_MASK        0xFFFFFFFEu
#define OLV_ID_CO_SHIFT          0u
#define OLV_ID_CO_MASK           0x00000001u

/* STATUS */
#define OLV_STATUS_INIT_DONE_SHIFT     0u
#define OLV_STATUS_INIT_DONE_MASK      0x00000001u
#define OLV_STATUS_COMMIT_QUEUED_SHIFT 1u
#define OLV_STATUS_COMMIT_QUEUED_MASK  0x00000002u
#define OLV_STATUS_QUEUE_SHIFT         2u
#define OLV_STATUS_QUEUE_MASK          0x0000001Cu
#define OLV_STATUS_READ_DONE_SHIFT     5u
#define OLV_STATUS_READ_DONE_MASK      0x00000020u
#define OLV_STATUS_READ_FOUND_SHIFT    6u
#define OLV_STATUS_READ_FOUND_MASK     0x00000040u
#define OLV_STATUS_QUIET_BUSY_SHIFT    7u
#define OLV_STATUS_QUIET_BUSY_MASK     0x00000080u

/* CMD_OP */
#define OLV_CMD_OP_SHIFT         0u
#define OLV_CMD_OP_MASK          0x0000000Fu

/* Command ops */
#define OLV_OP_TCONT_SET         1u
#define OLV_OP_TCONT_DEL         2u
#define OLV_OP_ONU_SET           3u
#define OLV_OP_PROFILE_SET       4u
#define OLV_OP_PARAM_SET         5u
#define OLV_OP_COMMIT            6u
#define OLV_OP_READ_TCONT        7u
#define OLV_OP_READ_ONU          8u

/* CMD_RESULT */
#define OLV_CMD_RESULT_CODE_SHIFT  0u
#define OLV_CMD_RESULT_CODE_MASK   0x00000003u
#define OLV_CMD_RESULT_COUNT_SHIFT 8u
#define OLV_CMD_RESULT_COUNT_MASK  0x0000FF00u

/* Result codes */
#define OLV_RESULT_OK            0u
#define OLV_RESULT_SLOT_BUSY     1u
#define OLV_RESULT_NOT_FOUND     2u
#define OLV_RESULT_BAD_ARG       3u

/* TCONT_SET, TCONT_DEL and READ_TCONT: ARG0 */
#define OLV_TCONT_ALLOC_SHIFT    0u
#define OLV_TCONT_ALLOC_MASK     0x00003FFFu
#define OLV_TCONT_ONU_SHIFT      16u
#define OLV_TCONT_ONU_MASK       0x00FF0000u
#define OLV_TCONT_SRC_SHIFT      24u
#define OLV_TCONT_SRC_MASK       0x03000000u
#define OLV_TCONT_HINT_EN_SHIFT  26u
#define OLV_TCONT_HINT_EN_MASK   0x04000000u

/* T-CONT sources */
#define OLV_SRC_FIXED            0u
#define OLV_SRC_REPORT           1u
#define OLV_SRC_MONITOR          2u

/* TCONT_SET: ARG1 and ARG2 rates in words per frame, 8 fraction bits */
#define OLV_RATE_SHIFT           0u
#define OLV_RATE_MASK            0x00FFFFFFu
#define OLV_RATE_FRAC_BITS       8u

/* TCONT_SET: ARG3 */
#define OLV_TCONT_MAX_SHIFT      0u
#define OLV_TCONT_MAX_MASK       0x0000FFFFu
#define OLV_TCONT_WEIGHT_SHIFT   16u
#define OLV_TCONT_WEIGHT_MASK    0x00FF0000u

/* ONU_SET and READ_ONU: ARG0 */
#define OLV_ONU_SHIFT            0u
#define OLV_ONU_MASK             0x000000FFu
#define OLV_ONU_PROFILE_SHIFT    8u
#define OLV_ONU_PROFILE_MASK     0x00000300u
#define OLV_ONU_ACTIVE_SHIFT     16u
#define OLV_ONU_ACTIVE_MASK      0x00010000u

/* PROFILE_SET */
#define OLV_PROFILE_SHIFT        0u
#define OLV_PROFILE_MASK         0x00000003u
#define OLV_OVERHEAD_SHIFT       0u
#define OLV_OVERHEAD_MASK        0x0000FFFFu

/* PARAM_SET: ARG0 selects, ARG1 holds the value */
#define OLV_PARAM_SHIFT          0u
#define OLV_PARAM_MASK           0x00000003u
#define OLV_PARAM_MIN_GRANT      0u
#define OLV_PARAM_POLL_INTERVAL  1u
#define OLV_PARAM_DEADLINE       2u

/* QUIET_REQ */
#define OLV_QUIET_OFFSET_SHIFT   0u
#define OLV_QUIET_OFFSET_MASK    0x0000000Fu
#define OLV_QUIET_WORDS_SHIFT    16u
#define OLV_QUIET_WORDS_MASK     0xFFFF0000u

/* QUIET_RESULT */
#define OLV_QUIET_STATUS_SHIFT   0u
#define OLV_QUIET_STATUS_MASK    0x00000003u
#define OLV_QUIET_BUSY_SHIFT     2u
#define OLV_QUIET_BUSY_MASK      0x00000004u

/* Quiet-window answers */
#define OLV_QUIET_ACCEPTED       0u
#define OLV_QUIET_TOO_LATE       1u
#define OLV_QUIET_TABLE_FULL     2u
#define OLV_QUIET_MALFORMED      3u

/* PLOAM_REQ */
#define OLV_PLOAM_ONU_SHIFT      0u
#define OLV_PLOAM_ONU_MASK       0x000000FFu

/* FRAME */
#define OLV_FRAME_NUMBER_SHIFT   0u
#define OLV_FRAME_NUMBER_MASK    0x0000FFFFu
#define OLV_FRAME_OUTCOME_SHIFT  16u
#define OLV_FRAME_OUTCOME_MASK   0x00030000u

/* Map outcomes */
#define OLV_MAP_NONE             0u
#define OLV_MAP_NORMAL           1u
#define OLV_MAP_FALLBACK         2u

/* READ_TCONT results: RD_DATA0 and RD_DATA4 take the ARG0 layout plus a valid bit */
#define OLV_RD_VALID_SHIFT       27u
#define OLV_RD_VALID_MASK        0x08000000u
#define OLV_RD_SHADOW_CONF       0u
#define OLV_RD_LIVE_CONF         4u
#define OLV_RD_DEMAND_SHIFT      0u
#define OLV_RD_DEMAND_MASK       0x0000FFFFu
#define OLV_RD_GRANTED_SHIFT     16u
#define OLV_RD_GRANTED_MASK      0xFFFF0000u
#define OLV_RD_DEFICIT_SHIFT     0u
/* The deficit is two's complement, sign-extended to the whole word */
#define OLV_RD_DEFICIT_MASK      0xFFFFFFFFu
#define OLV_RD_STATE             8u
#define OLV_RD_DEFICIT           9u

/* READ_ONU result in RD_DATA0 */
#define OLV_RD_ONU_SHADOW_ACTIVE_SHIFT  0u
#define OLV_RD_ONU_SHADOW_ACTIVE_MASK   0x00000001u
#define OLV_RD_ONU_SHADOW_PROFILE_SHIFT 1u
#define OLV_RD_ONU_SHADOW_PROFILE_MASK  0x00000006u
#define OLV_RD_ONU_LIVE_ACTIVE_SHIFT    8u
#define OLV_RD_ONU_LIVE_ACTIVE_MASK     0x00000100u
#define OLV_RD_ONU_LIVE_PROFILE_SHIFT   9u
#define OLV_RD_ONU_LIVE_PROFILE_MASK    0x00000600u

/* RESUME */
#define OLV_RESUME_SHIFT         0u
#define OLV_RESUME_MASK          0x000003FFu
#define OLV_RESUME_OPEN_SHIFT    16u
#define OLV_RESUME_OPEN_MASK     0x00010000u
#define OLV_RESUME_UNFINISHED_SHIFT 17u
#define OLV_RESUME_UNFINISHED_MASK  0x00020000u

/* LEVEL, in 1/256 of a word */
#define OLV_LEVEL_SHIFT          0u
#define OLV_LEVEL_MASK           0x00FFFFFFu

/* MAP_CYCLES */
#define OLV_MAP_CYCLES_LAST_SHIFT 0u
#define OLV_MAP_CYCLES_LAST_MASK  0x0000FFFFu
#define OLV_MAP_CYCLES_HIGH_SHIFT 16u
#define OLV_MAP_CYCLES_HIGH_MASK  0xFFFF0000u

/* QUANTUM, in 1/256 of a word per unit of weight */
#define OLV_QUANTUM_SHIFT        0u
#define OLV_QUANTUM_MASK         0x00FFFFFFu

/* LIVE_PARAM, LIVE_DEADLINE and LIVE_OVERHEAD0 to 3 */
#define OLV_LIVE_MIN_GRANT_SHIFT     0u
#define OLV_LIVE_MIN_GRANT_MASK      0x0000FFFFu
#define OLV_LIVE_POLL_INTERVAL_SHIFT 16u
#define OLV_LIVE_POLL_INTERVAL_MASK  0x00FF0000u
#define OLV_LIVE_DEADLINE_SHIFT      0u
#define OLV_LIVE_DEADLINE_MASK       0x0000FFFFu
#define OLV_LIVE_OVERHEAD_SHIFT      0u
#define OLV_LIVE_OVERHEAD_MASK       0x0000FFFFu

/* Event counters and IRQ_STATUS and IRQ_ENABLE bits */
#define OLV_EV_DROP_CRC          0u
#define OLV_EV_DROP_UNPROV       1u
#define OLV_EV_DROP_NOT_REPORT   2u
#define OLV_EV_DROP_LATE         3u
#define OLV_EV_HINT_REJECT       4u
#define OLV_EV_HINT_DROP         5u
#define OLV_EV_QUIET_REJECT      6u
#define OLV_EV_SHORTFALL         7u
#define OLV_EV_DEADLINE_MISS     8u
#define OLV_EV_FALLBACK          9u
#define OLV_EV_MAP_LOST          10u
#define OLV_EV_CMD_REFUSED       11u
#define OLV_EV_BIT(n)            (1u << (n))
#define OLV_COUNTER_SHIFT        0u
#define OLV_COUNTER_MASK         0x0000FFFFu

/* Reset values */
#define OLV_RESET_LIVE_PARAM     0x00080010u
#define OLV_RESET_LIVE_DEADLINE  34000u
#define OLV_RESET_ZERO           0x00000000u

#endif
