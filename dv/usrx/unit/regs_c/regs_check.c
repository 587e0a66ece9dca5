/* Compile and run check of the receiver's register header against the register table */

#include <stdio.h>

#include "../../../../sw/olv_usrx_regs.h"

#define MASK_OF(shift, width) ((((1u << ((width) - 1u)) << 1u) - 1u) << (shift))

/* Offsets */
_Static_assert(OLV_USRX_REG_ID == 0x000u, "ID");
_Static_assert(OLV_USRX_REG_CTRL == 0x004u, "CTRL");
_Static_assert(OLV_USRX_REG_IDLE_PORT == 0x008u, "IDLE_PORT");
_Static_assert(OLV_USRX_REG_IRQ_STATUS == 0x00Cu, "IRQ_STATUS");
_Static_assert(OLV_USRX_REG_IRQ_MASK == 0x010u, "IRQ_MASK");
_Static_assert(OLV_USRX_REG_ONU_SEL == 0x020u, "ONU_SEL");
_Static_assert(OLV_USRX_REG_ONU_SYMBOLS == 0x024u, "ONU_SYMBOLS");
_Static_assert(OLV_USRX_REG_ONU_CW_FAILED == 0x028u, "ONU_CW_FAILED");
_Static_assert(OLV_USRX_REG_ONU_BIP == 0x02Cu, "ONU_BIP");
_Static_assert(OLV_USRX_REG_ONU_HEC == 0x030u, "ONU_HEC");
_Static_assert(OLV_USRX_REG_COUNTER0 == 0x100u, "COUNTER0");
_Static_assert(OLV_USRX_REG_COUNTER(19) == 0x14Cu, "COUNTER19");
_Static_assert(OLV_USRX_NUM_COUNTERS == 20u, "counters");
_Static_assert(OLV_USRX_NUM_IRQ_CAUSES == 8u, "causes");
_Static_assert(OLV_USRX_ID_VALUE == 0x55535258u, "ID value");

/* Fields: each mask is its width at its shift */
_Static_assert(OLV_USRX_CTRL_ENABLE_MASK == MASK_OF(OLV_USRX_CTRL_ENABLE_SHIFT, 1u), "enable");
_Static_assert(OLV_USRX_CTRL_CLEAR_MASK == MASK_OF(OLV_USRX_CTRL_CLEAR_SHIFT, 1u), "clear");
_Static_assert(OLV_USRX_CTRL_ENABLE_SHIFT == 0u && OLV_USRX_CTRL_CLEAR_SHIFT == 1u, "CTRL");
_Static_assert(OLV_USRX_IDLE_PORT_MASK == MASK_OF(OLV_USRX_IDLE_PORT_SHIFT, 16u), "idle port");
_Static_assert(OLV_USRX_IRQ_MASK == MASK_OF(OLV_USRX_IRQ_SHIFT, 8u), "irq");
_Static_assert(OLV_USRX_ONU_SEL_ID_MASK == MASK_OF(0u, 10u), "ONU-ID");
_Static_assert(OLV_USRX_ONU_SEL_ID_SHIFT == 0u, "ONU-ID shift");
_Static_assert(OLV_USRX_ONU_SEL_CLEAR_MASK == MASK_OF(16u, 1u), "ONU clear");
_Static_assert(OLV_USRX_ONU_SEL_CLEAR_SHIFT == 16u, "ONU clear shift");
_Static_assert((OLV_USRX_ONU_SEL_ID_MASK & OLV_USRX_ONU_SEL_CLEAR_MASK) == 0u, "ONU_SEL overlap");

/* Causes */
_Static_assert(OLV_USRX_IRQ_BIT(OLV_USRX_IRQ_HEADER) == 0x01u, "header cause");
_Static_assert(OLV_USRX_IRQ_BIT(OLV_USRX_IRQ_CW_FAILED) == 0x02u, "cw failed cause");
_Static_assert(OLV_USRX_IRQ_BIT(OLV_USRX_IRQ_LOST) == 0x04u, "lost cause");
_Static_assert(OLV_USRX_IRQ_BIT(OLV_USRX_IRQ_UNDESCRIBED) == 0x08u, "undescribed cause");
_Static_assert(OLV_USRX_IRQ_BIT(OLV_USRX_IRQ_TRUNCATED) == 0x10u, "truncated cause");
_Static_assert(OLV_USRX_IRQ_BIT(OLV_USRX_IRQ_XGEM) == 0x20u, "xgem cause");
_Static_assert(OLV_USRX_IRQ_BIT(OLV_USRX_IRQ_PLOAM_DROPPED) == 0x40u, "ploam dropped cause");
_Static_assert(OLV_USRX_IRQ_BIT(OLV_USRX_IRQ_PLOAM_STORED) == 0x80u, "ploam stored cause");

/* Counter indexes */
_Static_assert(OLV_USRX_CNT_BURSTS == 0u, "BURSTS");
_Static_assert(OLV_USRX_CNT_LOST == 1u, "LOST");
_Static_assert(OLV_USRX_CNT_MISSED == 2u, "MISSED");
_Static_assert(OLV_USRX_CNT_TRUNCATED == 3u, "TRUNCATED");
_Static_assert(OLV_USRX_CNT_UNDESCRIBED == 4u, "UNDESCRIBED");
_Static_assert(OLV_USRX_CNT_EXCESS_WORDS == 5u, "EXCESS_WORDS");
_Static_assert(OLV_USRX_CNT_CODEWORDS == 6u, "CODEWORDS");
_Static_assert(OLV_USRX_CNT_CW_CORRECTED == 7u, "CW_CORRECTED");
_Static_assert(OLV_USRX_CNT_SYMBOLS == 8u, "SYMBOLS");
_Static_assert(OLV_USRX_CNT_CW_FAILED == 9u, "CW_FAILED");
_Static_assert(OLV_USRX_CNT_HEADER_ERRORS == 10u, "HEADER_ERRORS");
_Static_assert(OLV_USRX_CNT_BIP_ERRORS == 11u, "BIP_ERRORS");
_Static_assert(OLV_USRX_CNT_XGEM_FRAMES == 12u, "XGEM_FRAMES");
_Static_assert(OLV_USRX_CNT_HEC_CORRECTED == 13u, "HEC_CORRECTED");
_Static_assert(OLV_USRX_CNT_HEC_FAILED == 14u, "HEC_FAILED");
_Static_assert(OLV_USRX_CNT_DELINEATION_LOSSES == 15u, "DELINEATION_LOSSES");
_Static_assert(OLV_USRX_CNT_PLOAM_RECEIVED == 16u, "PLOAM_RECEIVED");
_Static_assert(OLV_USRX_CNT_PLOAM_DROPPED == 17u, "PLOAM_DROPPED");
_Static_assert(OLV_USRX_CNT_CRC_FAILURES == 18u, "CRC_FAILURES");
_Static_assert(OLV_USRX_CNT_LONG_BURSTS == 19u, "LONG_BURSTS");
_Static_assert(OLV_USRX_CNT_LONG_BURSTS + 1u == OLV_USRX_NUM_COUNTERS, "last counter");

/* Outcomes and reset values */
_Static_assert(OLV_USRX_OUTCOME_OK == 0u && OLV_USRX_OUTCOME_HEADER_FAIL == 1u, "outcomes");
_Static_assert(OLV_USRX_OUTCOME_ONU_MISMATCH == 2u && OLV_USRX_OUTCOME_TRUNCATED == 3u, "outcomes");
_Static_assert(OLV_USRX_OUTCOME_LOST == 4u && OLV_USRX_OUTCOME_MISSED == 5u, "outcomes");
_Static_assert(OLV_USRX_RESET_CTRL == OLV_USRX_CTRL_ENABLE_MASK, "CTRL reset");
_Static_assert(OLV_USRX_RESET_IDLE_PORT == 0xFFFFu, "IDLE_PORT reset");

int main(void) {
  unsigned checks = 0;
  unsigned errors = 0;
  unsigned seen = 0;

  /* Counter offsets are distinct words above the window registers */
  for (unsigned index = 0; index < OLV_USRX_NUM_COUNTERS; index++) {
    unsigned offset = OLV_USRX_REG_COUNTER(index);
    checks++;
    if (offset != 0x100u + 4u * index || offset <= OLV_USRX_REG_ONU_HEC || (offset & 3u) != 0u) {
      errors++;
      printf("counter %u at 0x%03X\n", index, offset);
    }
  }

  /* Every cause bit is used once and lies within IRQ_MASK */
  for (unsigned cause = 0; cause < OLV_USRX_NUM_IRQ_CAUSES; cause++) {
    seen |= OLV_USRX_IRQ_BIT(cause);
  }
  checks++;
  if (seen != OLV_USRX_IRQ_MASK) {
    errors++;
    printf("cause bits 0x%02X\n", seen);
  }

  if (errors != 0u) {
    printf("FAIL: %u of %u checks\n", errors, checks);
    return 1;
  }
  printf("PASS %u checks\n", checks);
  return 0;
}
