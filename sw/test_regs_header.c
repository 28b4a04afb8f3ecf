/* ===========================================================================
 * test_regs_header.c : compile-time checks of the register header
 * =========================================================================== */

#include "nsk_regs.h"

/* Block bases */
_Static_assert(NSK_DOM_BASE(0) == 0x100u, "domain 0 base");
_Static_assert(NSK_DOM_BASE(7) == 0x1E0u, "domain 7 base");
_Static_assert(NSK_PORT_BASE(0) == 0x200u, "port 0 base");
_Static_assert(NSK_PORT_BASE(46) == 0xD80u, "port 46 base");
_Static_assert(NSK_PORT_BASE(NSK_LARGE_NUM_PORTS) == 0xDC0u, "end of the port region");

/* Register addresses */
_Static_assert(NSK_IRQ_STATUS == 0x008u, "IRQ_STATUS");
_Static_assert(NSK_TQ_CMD == 0x048u, "TQ_CMD");
_Static_assert(NSK_EQ_SETTING == 0x08Cu, "EQ_SETTING");
_Static_assert(NSK_DOM_REG(3, THRESH) == 0x164u, "domain 3 thresholds");
_Static_assert(NSK_PORT_REG(5, CRC_ERRS) == 0x360u, "port 5 CRC errors");
_Static_assert(NSK_UP_REG(PHASE) == 0x0D0u, "upstream phase");

/* Fields */
_Static_assert(NSK_PORT_CTRL_DMASK_MASK == 0x0000FF00u, "domain mask field");
_Static_assert(NSK_FIELD_SET(NSK_EQ_SETTING_FINE, 0x1FFu) == 0x00FF0000u, "fine code field");
_Static_assert(NSK_FIELD_GET(NSK_DOM_STATUS_THROTTLED, 0x00003F00u) == 0x3Fu, "throttled field");
_Static_assert(NSK_IRQ_VOTE_REPAIR == 0x2000u, "corrected upset interrupt");
_Static_assert(NSK_IRQ_VOTE_FATAL == 0x4000u, "last interrupt bit");
_Static_assert(NSK_UPSET_STATUS == 0x034u, "UPSET_STATUS");
_Static_assert(NSK_VOTE_FATALS == 0x038u, "VOTE_FATALS");
_Static_assert(NSK_UPSET_STATUS_PORT_FATAL_MASK == 0x00000400u, "port fatal field");

unsigned nsk_regs_header_port_ctrl(unsigned port)
{
  return NSK_PORT_REG(port, CTRL);
}
