"""Cycle model of the register map."""

ID_VALUE = 0x434F_4F31
VERSION_VALUE = 0x0001_0000

REGISTERS = {
    "ID": 0x000,
    "VERSION": 0x004,
    "CTRL": 0x010,
    "MAINT_CMD": 0x020,
    "MAINT_STATUS": 0x024,
    "IRQ_STATUS": 0x030,
    "IRQ_ENABLE": 0x034,
    "ERR_INFO": 0x040,
    "ERR_ADDR_LO": 0x044,
    "ERR_ADDR_HI": 0x048,
    "CNT_LINES": 0x050,
    "CNT_SEGS": 0x054,
    "CNT_COMPACTIONS": 0x058,
    "CNT_COMPACT_STALL": 0x05C,
}

ACCESS = {
    "ID": "RO",
    "VERSION": "RO",
    "CTRL": "RW",
    "MAINT_CMD": "WO",
    "MAINT_STATUS": "RO",
    "IRQ_STATUS": "RW1C",
    "IRQ_ENABLE": "RW",
    "ERR_INFO": "RW1C",
    "ERR_ADDR_LO": "RO",
    "ERR_ADDR_HI": "RO",
    "CNT_LINES": "RO",
    "CNT_SEGS": "RO",
    "CNT_COMPACTIONS": "RW",
    "CNT_COMPACT_STALL": "RW",
}

READ_ONLY = [name for name, access in ACCESS.items() if access == "RO"]

RESET_VALUES = {name: 0 for name in REGISTERS}
RESET_VALUES.update({"ID": ID_VALUE, "VERSION": VERSION_VALUE, "CTRL": 0x7})

NAMES = {offset: name for name, offset in REGISTERS.items()}
SRC_MAINT = 4
RES_DONE = 0
ERR_COUNT_MAX = 255
WORD_MASK = (1 << 32) - 1


def strobed(old, new, strb):
    mask = 0
    for lane in range(4):
        if strb >> lane & 1:
            mask |= 0xFF << (8 * lane)
    return (old & ~mask) | (new & mask)


class RegsModel:
    def __init__(self):
        self.reset()

    def reset(self):
        self.in_reset = True
        self.ready = 0
        self.cfg = 0x7
        self.maint_busy = 0
        self.maint_fields = 0
        self.irq_status = 0
        self.irq_enable = 0
        self.irq = 0
        self.err_valid = 0
        self.err_type = 0
        self.err_addr = 0
        self.err_count = 0
        self.lines = 0
        self.segs = 0
        self.compactions = 0
        self.compact_stall = 0
        # Response of the coming access cycle, decided in the cycle before it
        self.response_data = 0
        self.response_error = False

    def error(self, addr, write):
        name = NAMES.get(addr)
        if name is None:
            return True
        if write and ACCESS[name] == "RO":
            return True
        return bool(write and name == "MAINT_CMD" and self.maint_busy)

    def read(self, addr):
        name = NAMES.get(addr)
        values = {
            "ID": ID_VALUE,
            "VERSION": VERSION_VALUE,
            "CTRL": self.cfg,
            "MAINT_CMD": 0,
            "MAINT_STATUS": self.maint_busy,
            "IRQ_STATUS": self.irq_status,
            "IRQ_ENABLE": self.irq_enable,
            "ERR_INFO": self.err_count << 8 | self.err_type << 1 | self.err_valid,
            "ERR_ADDR_LO": (self.err_addr << 6) & WORD_MASK,
            "ERR_ADDR_HI": (self.err_addr << 6) >> 32,
            "CNT_LINES": self.lines,
            "CNT_SEGS": self.segs,
            "CNT_COMPACTIONS": self.compactions,
            "CNT_COMPACT_STALL": self.compact_stall,
        }
        return values.get(name, 0)

    def step(self, signals):
        """Advance one clock edge with the inputs that edge samples."""
        s = signals
        access = s["s_apb_psel"] and s["s_apb_penable"] and self.ready
        write = access and s["s_apb_pwrite"] and not self.response_error
        access_next = s["s_apb_psel"] and (not s["s_apb_penable"] or not self.ready)
        if access_next:
            response_data = self.read(s["s_apb_paddr"])
            response_error = self.error(s["s_apb_paddr"], s["s_apb_pwrite"])
        else:
            response_data, response_error = self.response_data, False
        name = NAMES.get(s["s_apb_paddr"]) if write else None
        data = s["s_apb_pwdata"]
        strb = s["s_apb_pstrb"]
        lane0 = strb & 1

        # Interrupt from the values before this edge
        self.irq = int(bool(self.irq_status & self.irq_enable))

        # Enables and command
        if name == "CTRL" and lane0:
            self.cfg = data & 0x7
        if name == "IRQ_ENABLE" and lane0:
            self.irq_enable = data & 0x3
        if name == "MAINT_CMD":
            self.maint_fields = strobed(self.maint_fields, data, strb)
            self.maint_busy = 1
        elif s["res_valid"] and s["res_src"] == SRC_MAINT and s["res_res"] == RES_DONE:
            self.maint_busy = 0

        # Interrupt status, events win over a clear
        clear = data & 0x3 if name == "IRQ_STATUS" and lane0 else 0
        events = s["wb_err_valid"] << 1 | s["fill_err_valid"]
        self.irq_status = (self.irq_status & ~clear) | events

        # Error log, cleared first, then this cycle's events with the fill first
        if name == "ERR_INFO" and lane0 and data & 1:
            self.err_valid = self.err_type = self.err_addr = self.err_count = 0
        for valid, kind, addr in ((s["fill_err_valid"], 0, s["fill_err_addr"]),
                                  (s["wb_err_valid"], 1, s["wb_err_addr"])):
            if not valid:
                continue
            if not self.err_valid:
                self.err_valid, self.err_type, self.err_addr = 1, kind, addr
            self.err_count = min(ERR_COUNT_MAX, self.err_count + 1)

        # Counters
        if s["delta_valid"]:
            self.lines += s["lines_delta"]
            self.segs += s["segs_delta"]
        if name == "CNT_COMPACTIONS" and strb:
            self.compactions = 0
        if name == "CNT_COMPACT_STALL" and strb:
            self.compact_stall = 0
        self.compactions = (self.compactions + s["compaction_done"]) & WORD_MASK
        self.compact_stall = (self.compact_stall + s["compaction_stall"]) & WORD_MASK

        self.response_data = response_data
        self.response_error = response_error
        self.in_reset = False
        self.ready = 1
