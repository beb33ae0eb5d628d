/* -----------------------------------------------------------------------------
 * header_c99.c : C99 compile check of the register header
 * -----------------------------------------------------------------------------
 */

#include <stdint.h>

#include "htd_regs.h"

/* status word fields as firmware would read them */
uint32_t htd_status_k(uint32_t status) { return HTD_FIELD_GET(status, HTD_STATUS_K); }

uint32_t htd_status_cause(uint32_t status) { return HTD_FIELD_GET(status, HTD_STATUS_CAUSE); }

/* DESC_CTRL as firmware would build it */
uint32_t htd_desc_ctrl(uint32_t iter, uint32_t scale, uint32_t esen) {
  return HTD_FIELD_SET(iter, HTD_DESC_CTRL_ITER) | HTD_FIELD_SET(scale, HTD_DESC_CTRL_SCALE) |
         HTD_FIELD_SET(esen, HTD_DESC_CTRL_ESEN);
}
