from cocotb_coverage.coverage import CoverPoint, coverage_db

from coo_model.axi import DECERR, FIXED, OKAY, RESERVED, SLVERR, WRAP, supported
from coo_model.mcc import CLASSES, ERROR_KINDS

FORMS = ["line", "line_wrap_upper", "half", "narrow", "fixed", "reserved", "long", "crossing", "misaligned_wrap"]
WRITE_CASES = ["zero_unmapped", "in_place", "inflation", "repack_first", "repack", "repack_class_change",
               "pool_empty", "repack_read_error", "repack_write_error", "in_place_write_error",
               "inflation_write_error", "merge_read_error", "md_fill_error", "refused", "decerr"]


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


def export(path="cover_points.yml"):
    coverage_db.export_to_yaml(filename=path)
