#!/usr/bin/env python3
# =============================================================================
# gen_regs_header.py : writes the C register header sw/nsk_regs.h
# =============================================================================
"""Usage: scripts/gen_regs_header.py [output]  (default sw/nsk_regs.h)"""

import sys

# =============================================================================
# Register map
# =============================================================================

# Each register: name, byte offset, description, fields.
# Each field: name, msb, lsb. Offsets of domain and port registers are
# relative to the base of their block.

GLOBAL = [
    ("ID", 0x000, "Identification", [("VALUE", 31, 0)]),
    ("BUILD", 0x004, "Build parameters", [("NUM_PORTS", 7, 0), ("NUM_DOMAINS", 15, 8)]),
    ("IRQ_STATUS", 0x008, "Interrupt status", []),
    ("IRQ_ENABLE", 0x00C, "Interrupt enable", []),
    ("LINK_CTRL", 0x010, "Lane lock thresholds", [("LOCK_GOOD", 7, 0), ("LOSS_BAD", 15, 8)]),
    ("FC_CTRL", 0x014, "Fast-control settings", [("POS_LIMIT", 1, 0)]),
    ("FENCE_THRESH", 0x018, "Automatic fence threshold", [("VALUE", 15, 0)]),
    ("VOTE_REPAIRS", 0x01C, "Corrected upsets", [("COUNT", 15, 0)]),
    ("TIME_CTRL", 0x020, "Time control",
     [("SYNC", 0, 0), ("AUTO_SYNC", 1, 1), ("AUTO_RESYNC", 2, 2)]),
    ("TIME_STATUS", 0x024, "Time status", [("STATE", 1, 0)]),
    ("TIME_COUNT_LO", 0x028, "Frame count, bits 31 to 0", [("VALUE", 31, 0)]),
    ("TIME_COUNT_HI", 0x02C, "Frame count, bits 47 to 32", [("VALUE", 15, 0)]),
    ("TIME_MISMATCHES", 0x030, "Time message mismatches", [("COUNT", 15, 0)]),
    ("UPSET_STATUS", 0x034, "Upsets of voted state by group",
     [("GLOBAL", 0, 0), ("DOMAIN", 1, 1), ("PORT", 2, 2), ("GLOBAL_FATAL", 8, 8),
      ("DOMAIN_FATAL", 9, 9), ("PORT_FATAL", 10, 10)]),
    ("VOTE_FATALS", 0x038, "Uncorrectable upsets", [("COUNT", 15, 0)]),
    ("TQ_FIRE_LO", 0x040, "Timed command fire frame, bits 31 to 0", [("VALUE", 31, 0)]),
    ("TQ_FIRE_HI", 0x044, "Timed command fire frame, bits 47 to 32", [("VALUE", 15, 0)]),
    ("TQ_CMD", 0x048, "Timed command insert", [("MASK", 7, 0), ("CODE", 15, 8)]),
    ("TQ_STATUS", 0x04C, "Timed queue status", [("FILL", 6, 0)]),
    ("TQ_REJECTS", 0x050, "Rejected inserts", [("COUNT", 15, 0)]),
    ("TQ_LATES", 0x054, "Late timed commands", [("COUNT", 15, 0)]),
    ("TQ_FIRED", 0x058, "Fired timed commands", [("COUNT", 15, 0)]),
    ("DDMTD_OFFSET", 0x060, "DDMTD global offset", [("VALUE", 15, 0)]),
    ("CAL_CTRL", 0x064, "Calibration control", [("START", 0, 0)]),
    ("CAL_STATUS", 0x068, "Calibration status",
     [("BUSY", 0, 0), ("ERROR", 1, 1), ("ERROR_PORT", 13, 8)]),
    ("CAL_TARGET", 0x06C, "Equalization target", [("VALUE", 23, 0), ("FRACTION", 27, 24)]),
    ("CAL_PORTS_LO", 0x070, "Ports to calibrate, 31 to 0", [("MASK", 31, 0)]),
    ("CAL_PORTS_HI", 0x074, "Ports to calibrate, 46 to 32", [("MASK", 14, 0)]),
    ("EQ_PORT", 0x080, "Equalization update port", [("PORT", 5, 0)]),
    ("EQ_FRAME_LO", 0x084, "Equalization update frame, bits 31 to 0", [("VALUE", 31, 0)]),
    ("EQ_FRAME_HI", 0x088, "Equalization update frame, bits 47 to 32", [("VALUE", 15, 0)]),
    ("EQ_SETTING", 0x08C, "Equalization update setting",
     [("DEPTH", 5, 0), ("PARITY", 8, 8), ("FINE", 23, 16), ("PUSH", 31, 31)]),
    ("POOL_CELLS", 0x094, "Shared reply pool", [("CELLS", 11, 0)]),
    ("SC_TIMEOUT", 0x098, "Slow-control timeout", [("CYCLES", 19, 0)]),
    ("SC_STATUS", 0x09C, "Slow-control status", [("POOL_FREE", 11, 0)]),
    ("SC_TIMEOUTS", 0x0A0, "Slow-control timeouts", [("COUNT", 15, 0)]),
    ("SC_LINK_DOWNS", 0x0A4, "Slow-control link-down completions", [("COUNT", 15, 0)]),
    ("SC_REJECTS", 0x0A8, "Slow-control immediate errors", [("COUNT", 15, 0)]),
    ("SC_STALE", 0x0AC, "Stale replies", [("COUNT", 15, 0)]),
    ("UP_CMD_DROPS", 0x0B0, "Upstream commands lost to CRC errors", [("COUNT", 15, 0)]),
    ("EQ_STEP", 0x0B4, "Size and spacing of equalization steps",
     [("SIZE", 1, 0), ("SPACING", 31, 16)]),
]

IRQ_BITS = [
    "TIME_MISMATCH", "TQ_LATE", "TQ_REJECT", "PHASE_MOVED", "LANE_LOST", "AUTOFENCE",
    "EQ_CANCEL", "EQ_PARITY", "CAL_DONE", "CAL_ERROR", "SC_TIMEOUT", "CAP_SWITCH",
    "EQ_DONE", "VOTE_REPAIR", "VOTE_FATAL",
]

DOMAIN = [
    ("CTRL", 0x00, "Domain control",
     [("BCAST_ACCEPT", 0, 0), ("WEIGHT", 7, 4), ("MIN_CELLS", 25, 16)]),
    ("THRESH", 0x04, "Fill thresholds",
     [("THROTTLE_ON", 7, 0), ("THROTTLE_OFF", 15, 8), ("CLEAR_LEVEL", 23, 16)]),
    ("HOLDOFF", 0x08, "Hold-off after a FIFO clear", [("FRAMES", 15, 0)]),
    ("STATUS", 0x0C, "Domain status",
     [("MAX_FILL", 7, 0), ("THROTTLED", 13, 8), ("ALMOST_FULL", 16, 16), ("ERROR", 17, 17),
      ("THROTTLING", 18, 18)]),
    ("WAITS", 0x10, "Local commands that waited", [("COUNT", 15, 0)]),
    ("CLEARS", 0x14, "FIFO clears issued", [("COUNT", 15, 0)]),
    ("DROPS", 0x18, "Local commands dropped", [("COUNT", 15, 0)]),
    ("REPLIES", 0x1C, "Reply cells and replies sent", [("CELLS", 11, 0), ("COUNT", 31, 16)]),
]

PORT = [
    ("CTRL", 0x00, "Port control",
     [("ENABLE", 0, 0), ("FENCE", 1, 1), ("DMASK", 15, 8), ("QUOTA", 20, 16),
      ("CAP_FORCE", 24, 24), ("CAP_FALL", 25, 25)]),
    ("ASYM", 0x04, "One-way asymmetry", [("VALUE", 15, 0)]),
    ("CMD", 0x08, "Port commands", [("CAP_RESELECT", 0, 0)]),
    ("STATUS", 0x0C, "Lane status",
     [("LANE_STATE", 2, 0), ("CAP_FALL", 4, 4), ("CAP_LATE", 5, 5), ("CAP_HOLD", 6, 6),
      ("FENCED", 8, 8), ("EQ_PENDING", 9, 9)]),
    ("PHASE", 0x10, "Averaged DDMTD phase", [("VALUE", 15, 0), ("VALID", 16, 16)]),
    ("EQ", 0x14, "Applied equalization",
     [("DEPTH", 5, 0), ("PARITY", 8, 8), ("FINE", 23, 16)]),
    ("RTT", 0x18, "Measured round trip", [("VALUE", 23, 0)]),
    ("ONEWAY", 0x1C, "Computed one-way delay", [("VALUE", 23, 0), ("FRACTION", 27, 24)]),
    ("CRC_ERRS", 0x20, "CRC errors", [("COUNT", 7, 0)]),
    ("HDR_ERRS", 0x24, "Header errors", [("COUNT", 7, 0)]),
    ("RELOCKS", 0x28, "Relocks", [("COUNT", 7, 0)]),
    ("LOSTS", 0x2C, "Lock losses", [("COUNT", 7, 0)]),
    ("EQ_END", 0x30, "Frame of the last step of the series", [("FRAME", 31, 0)]),
    ("EQ_STEPS", 0x34, "Steps left in the series",
     [("STEPS", 8, 0), ("CARRY_WAIT", 16, 16), ("STOPPED", 17, 17), ("RANGE", 18, 18)]),
]

ENUMS = [
    ("NSK_ID_VALUE_RESET", 0x4E534B01, "ID register contents"),
    ("NSK_LINK_CTRL_LOSS_BAD_MIN", 3, "Least LINK_CTRL.LOSS_BAD, a smaller write stores it"),
    ("NSK_EQ_STEP_RESET", 0x04000002, "EQ_STEP after reset: SIZE 2, SPACING 1024"),
    ("NSK_EQ_STEP_SPACING_MIN", 128, "Least EQ_STEP.SPACING, a smaller write stores it"),
    ("NSK_LANE_STATE_DOWN", 0, "PORT_STATUS.LANE_STATE values"),
    ("NSK_LANE_STATE_ALIGN", 1, None),
    ("NSK_LANE_STATE_PHASE", 2, None),
    ("NSK_LANE_STATE_CHECK", 3, None),
    ("NSK_LANE_STATE_UP", 4, None),
    ("NSK_TIME_STATE_IDLE", 0, "TIME_STATUS.STATE values"),
    ("NSK_TIME_STATE_ARMED", 1, None),
    ("NSK_TIME_STATE_LOCKED", 2, None),
    ("NSK_TIME_STATE_ERROR", 3, None),
]

# =============================================================================
# Output
# =============================================================================


def mask(msb, lsb):
    return ((1 << (msb - lsb + 1)) - 1) << lsb


def define(lines, name, value):
    lines.append(f"#define {name:<44} {value}")


def fields(lines, prefix, regs, offset_name):
    for name, offset, description, field_list in regs:
        lines.append("")
        lines.append(f"/* {description} */")
        define(lines, f"{prefix}{name}{offset_name}", f"0x{offset:03X}u")
        for field, msb, lsb in field_list:
            define(lines, f"{prefix}{name}_{field}_SHIFT", f"{lsb}u")
            define(lines, f"{prefix}{name}_{field}_MASK", f"0x{mask(msb, lsb):08X}u")


def header():
    lines = [
        "/* ===========================================================================",
        " * nsk_regs.h : register map of the hub",
        " * ===========================================================================",
        " * Generated by scripts/gen_regs_header.py, do not edit by hand.",
        " */",
        "",
        "#ifndef NSK_REGS_H",
        "#define NSK_REGS_H",
        "",
        "/* ===========================================================================",
        " * Blocks",
        " * =========================================================================== */",
        "",
    ]
    define(lines, "NSK_REG_SPAN", "0x1000u")
    define(lines, "NSK_LARGE_NUM_PORTS", "47u")
    define(lines, "NSK_LARGE_NUM_DOMAINS", "8u")
    define(lines, "NSK_SMALL_NUM_PORTS", "11u")
    define(lines, "NSK_SMALL_NUM_DOMAINS", "4u")
    define(lines, "NSK_DOM_BASE(d)", "(0x100u + 0x20u * (unsigned)(d))")
    define(lines, "NSK_PORT_BASE(p)", "(0x200u + 0x40u * (unsigned)(p))")
    define(lines, "NSK_UP_BASE", "0x0C0u")
    define(lines, "NSK_DOM_REG(d, reg)", "(NSK_DOM_BASE(d) + NSK_DOM_##reg)")
    define(lines, "NSK_PORT_REG(p, reg)", "(NSK_PORT_BASE(p) + NSK_PORT_##reg)")
    define(lines, "NSK_UP_REG(reg)", "(NSK_UP_BASE + NSK_PORT_##reg)")
    define(lines, "NSK_FIELD_GET(reg_field, value)",
           "(((value) & reg_field##_MASK) >> reg_field##_SHIFT)")
    define(lines, "NSK_FIELD_SET(reg_field, value)",
           "(((unsigned)(value) << reg_field##_SHIFT) & reg_field##_MASK)")

    lines += ["", "/* ===========================================================================",
              " * Global registers",
              " * =========================================================================== */"]
    fields(lines, "NSK_", GLOBAL, "")

    lines += ["", "/* Interrupt bits of IRQ_STATUS and IRQ_ENABLE */"]
    for bit, name in enumerate(IRQ_BITS):
        define(lines, f"NSK_IRQ_{name}", f"(1u << {bit})")
    define(lines, "NSK_IRQ_ALL", f"0x{(1 << len(IRQ_BITS)) - 1:08X}u")

    lines += ["", "/* ===========================================================================",
              " * Domain registers, offsets within NSK_DOM_BASE(d)",
              " * =========================================================================== */"]
    fields(lines, "NSK_DOM_", DOMAIN, "")

    lines += ["", "/* ===========================================================================",
              " * Port registers, offsets within NSK_PORT_BASE(p) and NSK_UP_BASE",
              " * =========================================================================== */"]
    fields(lines, "NSK_PORT_", PORT, "")

    lines += ["", "/* ===========================================================================",
              " * Values",
              " * =========================================================================== */"]
    for name, value, comment in ENUMS:
        if comment:
            lines += ["", f"/* {comment} */"]
        define(lines, name, f"0x{value:08X}u" if value > 9 else f"{value}u")

    lines += ["", "#endif /* NSK_REGS_H */", ""]
    return "\n".join(lines)


def main():
    out = sys.argv[1] if len(sys.argv) > 1 else "sw/nsk_regs.h"
    with open(out, "w", encoding="ascii") as handle:
        handle.write(header())


if __name__ == "__main__":
    main()
