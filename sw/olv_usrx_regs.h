/* Upstream burst receiver register map, fields, counters and interrupt causes */

#ifndef OLV_USRX_REGS_H
#define OLV_USRX_REGS_H

/* Register offsets, in bytes from the APB base */
#define OLV_USRX_REG_ID              0x000u
#define OLV_USRX_REG_CTRL            0x004u
#define OLV_USRX_REG_IDLE_PORT       0x008u
#define OLV_USRX_REG_IRQ_STATUS      0x00Cu
#define OLV_USRX_REG_IRQ_MASK        0x010u
#define OLV_USRX_REG_ONU_SEL         0x020u
#define OLV_USRX_REG_ONU_SYMBOLS     0x024u
#define OLV_USRX_REG_ONU_CW_FAILED   0x028u
#define OLV_USRX_REG_ONU_BIP         0x02Cu
#define OLV_USRX_REG_ONU_HEC         0x030u
#define OLV_USRX_REG_COUNTER0        0x100u

/* Register arrays */
#define OLV_USRX_NUM_COUNTERS        20u
#define OLV_USRX_NUM_IRQ_CAUSES      8u
#define OLV_USRX_REG_COUNTER(n)      (OLV_USRX_REG_COUNTER0 + 4u * (n))

/* ID */
#define OLV_USRX_ID_VALUE            0x55535258u

/* CTRL */
#define OLV_USRX_CTRL_ENABLE_SHIFT   0u
#define OLV_USRX_CTRL_ENABLE_MASK    0x00000001u
#define OLV_USRX_CTRL_CLEAR_SHIFT    1u
#define OLV_USRX_CTRL_CLEAR_MASK     0x00000002u

/* IDLE_PORT */
#define OLV_USRX_IDLE_PORT_SHIFT     0u
#define OLV_USRX_IDLE_PORT_MASK      0x0000FFFFu

/* IRQ_STATUS and IRQ_MASK */
#define OLV_USRX_IRQ_SHIFT           0u
#define OLV_USRX_IRQ_MASK            0x000000FFu

/* ONU_SEL */
#define OLV_USRX_ONU_SEL_ID_SHIFT    0u
#define OLV_USRX_ONU_SEL_ID_MASK     0x000003FFu
#define OLV_USRX_ONU_SEL_CLEAR_SHIFT 16u
#define OLV_USRX_ONU_SEL_CLEAR_MASK  0x00010000u

/* Interrupt causes, bit numbers of IRQ_STATUS and IRQ_MASK */
#define OLV_USRX_IRQ_HEADER          0u
#define OLV_USRX_IRQ_CW_FAILED       1u
#define OLV_USRX_IRQ_LOST            2u
#define OLV_USRX_IRQ_UNDESCRIBED     3u
#define OLV_USRX_IRQ_TRUNCATED       4u
#define OLV_USRX_IRQ_XGEM            5u
#define OLV_USRX_IRQ_PLOAM_DROPPED   6u
#define OLV_USRX_IRQ_PLOAM_STORED    7u
#define OLV_USRX_IRQ_BIT(n)          (1u << (n))

/* Global counter indexes */
#define OLV_USRX_CNT_BURSTS             0u
#define OLV_USRX_CNT_LOST               1u
#define OLV_USRX_CNT_MISSED             2u
#define OLV_USRX_CNT_TRUNCATED          3u
#define OLV_USRX_CNT_UNDESCRIBED        4u
#define OLV_USRX_CNT_EXCESS_WORDS       5u
#define OLV_USRX_CNT_CODEWORDS          6u
#define OLV_USRX_CNT_CW_CORRECTED       7u
#define OLV_USRX_CNT_SYMBOLS            8u
#define OLV_USRX_CNT_CW_FAILED          9u
#define OLV_USRX_CNT_HEADER_ERRORS      10u
#define OLV_USRX_CNT_BIP_ERRORS         11u
#define OLV_USRX_CNT_XGEM_FRAMES        12u
#define OLV_USRX_CNT_HEC_CORRECTED      13u
#define OLV_USRX_CNT_HEC_FAILED         14u
#define OLV_USRX_CNT_DELINEATION_LOSSES 15u
#define OLV_USRX_CNT_PLOAM_RECEIVED     16u
#define OLV_USRX_CNT_PLOAM_DROPPED      17u
#define OLV_USRX_CNT_CRC_FAILURES       18u
#define OLV_USRX_CNT_LONG_BURSTS        19u

/* Report outcomes */
#define OLV_USRX_OUTCOME_OK           0u
#define OLV_USRX_OUTCOME_HEADER_FAIL  1u
#define OLV_USRX_OUTCOME_ONU_MISMATCH 2u
#define OLV_USRX_OUTCOME_TRUNCATED    3u
#define OLV_USRX_OUTCOME_LOST         4u
#define OLV_USRX_OUTCOME_MISSED       5u

/* Reset values */
#define OLV_USRX_RESET_CTRL          0x00000001u
#define OLV_USRX_RESET_IDLE_PORT     0x0000FFFFu
#define OLV_USRX_RESET_ZERO          0x00000000u

#endif
