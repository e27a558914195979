from cocotb_coverage.coverage import CoverPoint, coverage_db

from coo_model.axi import DECERR, FIXED, OKAY, RESERVED, SLVERR, WRAP, supported
from coo_model.mcc import BY_OFFSET, CLASSES, ERROR_KINDS, INFLATION_SLOTS, TOP_CLASS, needed_class, split

FORMS = ["line", "line_wrap_upper", "half", "narrow", "fixed", "reserved", "long", "crossing", "misaligned_wrap"]
WRITE_CASES = ["zero_unmapped", "in_place", "inflation", "repack_first", "repack", "repack_class_change",
               "pool_empty", "repack_read_error", "repack_write_error", "in_place_write_error",
               "inflation_write_error", "merge_read_error", "md_fill_error", "refused", "decerr"]
PLACEMENTS = ["zero_unmapped", "first_write", "in_place", "in_place_zero", "in_place_inflated", "in_place_class3",
              "inflation", "inflation_last", "repack_same_class", "repack_class_change", "repack_fallback",
              "pool_empty"]
ERROR_PATHS = {
    "read": ["unsupported", "disabled", "page_range", "md_fill", "data_read"],
    "write": ["unsupported", "disabled", "page_range", "md_fill", "merge_read", "data_write", "repack_read",
              "repack_write", "pool_empty"],
}
WRITE_ERROR_CAUSES = {"decerr": "page_range", "md_fill_error": "md_fill", "merge_read_error": "merge_read",
                      "in_place_write_error": "data_write", "inflation_write_error": "data_write",
                      "repack_read_error": "repack_read", "repack_write_error": "repack_write",
                      "pool_empty": "pool_empty"}
READ_ERROR_CAUSES = {"MD_FILL": "md_fill", "DATA_READ": "data_read"}
APB_ERRORS = ["unmapped_read", "unmapped_write", "setup_enabled", "setup_busy", "command_busy", "push_refused"]
QUEUES = ["request_table", "mshrs", "writeback_buffer", "read_queue", "write_queue", "write_order", "repack_busy",
          "page_locked", "pool_refilling", "pool_empty"]

# Sizes and replay reasons of the controller, as the microarchitecture gives them (coo_mcc_pkg, mrsn_t).
REQUEST_ENTRIES = 32
MSHRS = 8
DATA_QUEUE_DEPTH = 8
WRITE_ORDER_DEPTH = 4
REPLAY_REASONS = {3: "page_locked", 4: "repack_busy", 5: "pool_refilling"}


def request_form(request):
    if supported(request):
        if request.size < 5:
            return "narrow"
        if request.len == 0:
            return "half"
        if request.burst == WRAP and request.addr & 32:
            return "line_wrap_upper"
        return "line"
    if request.burst == FIXED:
        return "fixed"
    if request.burst == RESERVED:
        return "reserved"
    if request.len > 1:
        return "long"
    if request.burst != WRAP:
        return "crossing"
    return "misaligned_wrap"


# UPSTREAM REQUESTS
@CoverPoint("mcc.request.form", xf=lambda kind, form, resp, full: (kind, form),
            bins=[(kind, form) for kind in ("read", "write") for form in FORMS])
@CoverPoint("mcc.request.response", xf=lambda kind, form, resp, full: (kind, resp),
            bins=[(kind, resp) for kind in ("read", "write") for resp in (OKAY, SLVERR, DECERR)])
@CoverPoint("mcc.request.partial_write", xf=lambda kind, form, resp, full: (kind, full),
            bins=[("write", True), ("write", False)])
def _sample_request(kind, form, resp, full):
    pass


def sample_transaction(transaction, full=None):
    resp = transaction.resp[-1] if transaction.resp else None
    _sample_request(transaction.kind, request_form(transaction.request), resp, full)


# PLACEMENT
@CoverPoint("mcc.write.case", bins=WRITE_CASES)
def sample_write_case(case):
    pass


def placement(model, request, case):
    """Finer placement case of a write the model has just placed."""
    if case not in ("in_place", "inflation", "repack_first", "repack", "repack_class_change"):
        return case
    page, line = split(request.addr)
    entry = model.entry(page)
    if case == "in_place":
        if entry.cls == TOP_CLASS:
            return "in_place_class3"
        if entry.stored[line] == 0:
            return "in_place_zero"
        return "in_place_inflated" if entry.inflation_slot(line) is not None else "in_place"
    if case == "inflation":
        return "inflation_last" if entry.inflation_slot(line) == INFLATION_SLOTS - 1 else "inflation"
    if case == "repack_first":
        return "first_write"
    if entry.cls > needed_class(sum(entry.stored)):
        return "repack_fallback"
    return "repack_class_change" if case == "repack_class_change" else "repack_same_class"


@CoverPoint("mcc.write.placement", bins=PLACEMENTS)
def sample_placement(name):
    pass


# A class 3 page never repacks, so no bin starts there.
@CoverPoint("mcc.repack.classes", xf=lambda old, new: (old, new),
            bins=[(old, new) for old in (None, 0, 1, 2) for new in range(CLASSES)])
def sample_repack(old, new):
    pass


@CoverPoint("mcc.read.stored", bins=["unmapped", 0, 1, 2, 3, 4])
def sample_read_stored(stored):
    pass


# ERRORS AND FREE LISTS
@CoverPoint("mcc.error.logged", bins=list(ERROR_KINDS))
def sample_error(kind):
    pass


def error_cause(model, transaction):
    """Why the model answers the request with SLVERR or DECERR, or None for OKAY."""
    request = transaction.request
    if not model.enabled:
        return "disabled"
    if not supported(request):
        return "unsupported"
    if transaction.kind == "write":
        return WRITE_ERROR_CAUSES.get(transaction.case)
    if not model.in_range(request.addr):
        return "page_range"
    if transaction.expected and transaction.expected[0][1] != OKAY and model.errors:
        return READ_ERROR_CAUSES.get(model.errors[-1].kind)
    return None


@CoverPoint("mcc.error.response", xf=lambda kind, cause: (kind, cause),
            bins=[(kind, cause) for kind, causes in ERROR_PATHS.items() for cause in causes])
def sample_error_response(kind, cause):
    pass


def apb_error_cause(model, offset, write):
    """Why the model refuses an APB access, or None."""
    register = BY_OFFSET.get(offset)
    if register is None:
        return "unmapped_write" if write else "unmapped_read"
    if not write:
        return None
    if register.access == "CFG":
        return "setup_enabled" if model.enabled else "setup_busy" if model.busy else None
    if register.name == "CMD":
        return "command_busy" if model.busy else None
    return "push_refused" if register.name.startswith("FL_PUSH") else None


@CoverPoint("mcc.apb.error", bins=APB_ERRORS)
def sample_apb_error(cause):
    pass


@CoverPoint("mcc.free_list.transfer", xf=lambda kind, cls: (kind, cls),
            bins=[(kind, cls) for kind in ("spill", "refill") for cls in range(CLASSES)])
def sample_free_list(kind, cls):
    pass


@CoverPoint("mcc.command", xf=lambda name, traffic: (name, traffic),
            bins=[(name, traffic) for name in ("FORMAT", "FLUSH") for traffic in (False, True)])
def sample_command(name, traffic):
    pass


# REGISTERS AND RESET
@CoverPoint("mcc.apb.access", bins=[(write, error) for write in (0, 1) for error in (0, 1)])
def _sample_apb(write, error):
    pass


def sample_apb(write, error):
    _sample_apb(int(bool(write)), int(bool(error)))


@CoverPoint("mcc.reset.traffic", xf=lambda upstream, downstream: (upstream > 0, downstream > 0),
            bins=[(False, False), (True, False), (True, True)])
def sample_reset(upstream, downstream):
    pass


# FULL QUEUES
@CoverPoint("mcc.queue.full", bins=QUEUES)
def sample_queue(name):
    pass


class QueueProbe:
    """Full levels that only internal state shows, read every cycle until each one has been seen."""

    def __init__(self, dut, sample):
        self.sample = sample
        meta = dut.u_meta
        self.levels = {
            "mshrs": (meta.mshr_busy, lambda value: value == (1 << MSHRS) - 1),
            "writeback_buffer": (meta.wb_has_free, lambda value: value == 0),
            "read_queue": (dut.u_datapath.u_read.queue_count, lambda value: value == DATA_QUEUE_DEPTH),
            "write_queue": (dut.u_datapath.u_write.queue_count, lambda value: value == DATA_QUEUE_DEPTH),
            "write_order": (dut.u_axi_master.order_count, lambda value: value == WRITE_ORDER_DEPTH),
        }
        self.replay = dut.u_frontend.u_table.replay_hit
        self.reason = meta.res_reason
        self.reasons = dict(REPLAY_REASONS)

    def step(self):
        for name, (signal, full) in list(self.levels.items()):
            value = self.sample(signal)
            if value is not None and full(value):
                sample_queue(name)
                del self.levels[name]
        if self.reasons and self.sample(self.replay):
            name = self.reasons.pop(self.sample(self.reason), None)
            if name is not None:
                sample_queue(name)


def export(path="cover_points.yml"):
    coverage_db.export_to_yaml(filename=path)
