"""Register map of the slice as software sees it over APB."""

from dataclasses import dataclass


@dataclass(frozen=True)
class Register:
    offset: int
    name: str
    access: str  # RO, RW, WO, RW1C, or LOG for ERR_INFO (RO with write-1-to-clear on bit 0)
    reset: int
    mask: int  # bits that exist


REGISTERS = (
    Register(0x000, "ID", "RO", 0x434F4F31, 0xFFFFFFFF),
    Register(0x004, "VERSION", "RO", 0x00010000, 0xFFFFFFFF),
    Register(0x010, "CTRL", "RW", 0x00000007, 0x00000007),
    Register(0x020, "MAINT_CMD", "WO", 0x00000000, 0x010703FF),
    Register(0x024, "MAINT_STATUS", "RO", 0x00000000, 0x00000001),
    Register(0x030, "IRQ_STATUS", "RW1C", 0x00000000, 0x00000003),
    Register(0x034, "IRQ_ENABLE", "RW", 0x00000000, 0x00000003),
    Register(0x040, "ERR_INFO", "LOG", 0x00000000, 0x0000FF03),
    Register(0x044, "ERR_ADDR_LO", "RO", 0x00000000, 0xFFFFFFFF),
    Register(0x048, "ERR_ADDR_HI", "RO", 0x00000000, 0x000000FF),
    Register(0x050, "CNT_LINES", "RO", 0x00000000, 0x0000FFFF),
    Register(0x054, "CNT_SEGS", "RO", 0x00000000, 0x0001FFFF),
    Register(0x058, "CNT_COMPACTIONS", "RW", 0x00000000, 0xFFFFFFFF),
    Register(0x05C, "CNT_COMPACT_STALL", "RW", 0x00000000, 0xFFFFFFFF),
)

BY_NAME = {register.name: register for register in REGISTERS}
BY_OFFSET = {register.offset: register for register in REGISTERS}
OFFSET = {register.name: register.offset for register in REGISTERS}

# FIELDS
ALLOC_EN = 1 << 0
COMP_EN = 1 << 1
COMPACT_EN = 1 << 2
MAINT_FLUSH = 1 << 24
MAINT_BUSY = 1 << 0
FILL_ERR = 1 << 0
WB_ERR = 1 << 1
ERR_VALID = 1 << 0
ERR_TYPE_WRITEBACK = 1 << 1
ERR_COUNT_SHIFT = 8
ERR_COUNT_MAX = 255


def maint_command(set_index, way, flush):
    return (set_index & 0x3FF) | (way & 0x7) << 16 | (MAINT_FLUSH if flush else 0)


def strobe_mask(strobes):
    return sum(0xFF << 8 * lane for lane in range(4) if strobes >> lane & 1)


def access_error(offset, write, busy=False):
    """True when the access answers PSLVERR."""
    register = BY_OFFSET.get(offset)
    if register is None:
        return True
    if write and register.access == "RO":
        return True
    return write and register.name == "MAINT_CMD" and busy


def plain_write(register, old, data, strobes):
    """Value of an RW register after a write, for the registers without side effects."""
    lanes = strobe_mask(strobes)
    return (old & ~lanes | data & lanes) & register.mask
