"""Functional cover points of the top-level test plan."""

from cocotb_coverage.coverage import CoverPoint, coverage_db

from coo_model.axi import FIXED, INCR, OKAY, RESERVED, SLVERR, WRAP, supported

FORMS = ["line", "line_wrap_upper", "half", "narrow", "narrow_wrap",
         "fixed", "reserved", "long", "crossing", "misaligned_wrap"]


def request_form(request):
    if supported(request):
        if request.size < 5:
            return "narrow_wrap" if request.burst == WRAP else "narrow"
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
    if request.burst == INCR:
        return "crossing"
    return "misaligned_wrap"


def latency_bin(latency):
    if latency <= 10:
        return "le10"
    if latency <= 12:
        return "le12"
    return "miss" if latency <= 400 else "long_miss"


# UPSTREAM REQUESTS
@CoverPoint("top.request.form", xf=lambda kind, form, resp, lock, depth, latency: (kind, form),
            bins=[(kind, form) for kind in ("read", "write") for form in FORMS])
@CoverPoint("top.request.response", xf=lambda kind, form, resp, lock, depth, latency: (kind, resp),
            bins=[(kind, resp) for kind in ("read", "write") for resp in (OKAY, SLVERR)])
@CoverPoint("top.request.exclusive", xf=lambda kind, form, resp, lock, depth, latency: (kind, lock),
            bins=[("read", 1), ("write", 1)])
@CoverPoint("top.request.same_id_depth", xf=lambda kind, form, resp, lock, depth, latency: (kind, min(depth, 4)),
            bins=[(kind, depth) for kind in ("read", "write") for depth in (1, 2, 3, 4)])
@CoverPoint("top.request.read_latency", xf=lambda kind, form, resp, lock, depth, latency: latency,
            bins=["le10", "miss", "long_miss"])
def _sample_request(kind, form, resp, lock, depth, latency):
    pass


def sample_transaction(transaction):
    latency = latency_bin(transaction.latency) if transaction.kind == "read" else None
    resp = transaction.resp[-1] if transaction.resp else None
    _sample_request(transaction.kind, request_form(transaction.request), resp, transaction.lock,
                    getattr(transaction, "same_id_depth", 1), latency)


# DOWNSTREAM
@CoverPoint("top.downstream.fills", xf=lambda kind, count: count if kind == "fills" else None,
            rel=lambda count, bounds: count is not None and bounds[0] <= count <= bounds[1],
            bins=[(1, 1), (2, 11), (12, 12)])
@CoverPoint("top.downstream.writebacks", xf=lambda kind, count: count if kind == "writebacks" else None,
            rel=lambda count, bounds: count is not None and bounds[0] <= count <= bounds[1],
            bins=[(1, 1), (2, 15), (16, 16)])
def sample_downstream(kind, count):
    pass


# REGISTERS AND RESET
@CoverPoint("top.apb.access", bins=[(write, error) for write in (0, 1) for error in (0, 1)])
def _sample_apb(write, error):
    pass


def sample_apb(write, error):
    _sample_apb(int(bool(write)), error)


@CoverPoint("top.reset.traffic", xf=lambda pending, writebacks: (pending > 0, writebacks > 0),
            bins=[(False, False), (True, False), (True, True)])
def sample_reset(pending, writebacks):
    pass


def export(path="cover_points.yml"):
    coverage_db.export_to_yaml(filename=path)
