"""Response checking against the model, per ID and in request order."""

from collections import defaultdict, deque
from dataclasses import dataclass, field

from .axi import RESP_NAMES, Burst


@dataclass(eq=False)
class Transaction:
    kind: str  # "read" or "write"
    id: int
    request: Burst
    lock: int = 0
    cache: int = 0
    prot: int = 0
    beats: list = field(default_factory=list)  # write (data, strobes) per beat
    expected: list = field(default_factory=list)  # read (data, resp) per beat
    expected_resp: int = None  # write
    data: list = field(default_factory=list)
    resp: list = field(default_factory=list)
    start_cycle: int = None  # first cycle with VALID
    handshake_cycle: int = None
    first_beat_cycle: int = None  # first cycle the first R beat was valid
    last_w_cycle: int = None
    done_cycle: int = None
    not_before: int = 0  # earliest cycle to present the request
    submit_cycle: int = 0
    watch_from: int = None
    dropped: bool = False
    on_done: object = None

    @property
    def done(self):
        return self.done_cycle is not None

    @property
    def latency(self):
        return self.first_beat_cycle - self.handshake_cycle

    def describe(self):
        return f"{self.kind} id {self.id:#x} {self.request.describe()}"


class Scoreboard:
    def __init__(self, log=None, max_reported=20):
        self.log = log
        self.max_reported = max_reported
        self.reads = defaultdict(deque)
        self.writes = defaultdict(deque)
        self.current_read = None
        self.errors = []

    def error(self, message):
        self.errors.append(message)
        if self.log is not None and len(self.errors) <= self.max_reported:
            self.log.error(message)

    # EXPECTATIONS
    def expect_read(self, transaction: Transaction):
        self.reads[transaction.id].append(transaction)

    def expect_write(self, transaction: Transaction):
        self.writes[transaction.id].append(transaction)

    def outstanding(self):
        return [t for queue in (*self.reads.values(), *self.writes.values()) for t in queue]

    def clear(self):
        self.reads.clear()
        self.writes.clear()
        self.current_read = None

    # RESPONSES
    def read_beat(self, rid, data, resp, last, cycle, valid_cycle):
        """Check one R beat. Returns the transaction when its last beat arrived."""
        transaction = self.current_read
        if transaction is None:
            if not self.reads[rid]:
                self.error(f"cycle {cycle}: R beat with ID {rid:#x} and no read outstanding")
                return None
            transaction = self.reads[rid][0]
            transaction.first_beat_cycle = valid_cycle
            self.current_read = transaction
        elif rid != transaction.id:
            self.error(f"cycle {cycle}: R beat with ID {rid:#x} inside the burst of {transaction.describe()}")
            return None

        beat = len(transaction.data)
        if beat >= len(transaction.expected):
            self.error(f"cycle {cycle}: {transaction.describe()} got beat {beat} after its last one")
            self.current_read = None
            return None
        expected_data, expected_resp = transaction.expected[beat]
        transaction.data.append(data)
        transaction.resp.append(resp)
        if resp != expected_resp:
            self.error(f"cycle {cycle}: {transaction.describe()} beat {beat} RRESP {RESP_NAMES[resp]},"
                       f" expected {RESP_NAMES[expected_resp]}")
        if expected_data is not None and data != expected_data:
            self._explain_order(transaction, beat, data, cycle)
            self.error(f"cycle {cycle}: {transaction.describe()} beat {beat} RDATA {data:064x},"
                       f" expected {expected_data:064x}")
        final = beat == len(transaction.expected) - 1
        if bool(last) != final:
            self.error(f"cycle {cycle}: {transaction.describe()} beat {beat} RLAST {int(last)}")
        if not (final or last):
            return None

        self.reads[rid].popleft()
        self.current_read = None
        transaction.done_cycle = cycle
        return transaction

    def _explain_order(self, transaction, beat, data, cycle):
        for position, other in enumerate(self.reads[transaction.id]):
            if other is not transaction and beat < len(other.expected) and other.expected[beat][0] == data:
                self.error(f"cycle {cycle}: same-ID order, the data of {other.describe()} (position {position}"
                           f" among ID {transaction.id:#x} reads) came ahead of {transaction.describe()}")
                return

    def write_response(self, bid, resp, cycle):
        if not self.writes[bid]:
            self.error(f"cycle {cycle}: B with ID {bid:#x} and no write outstanding")
            return None
        transaction = self.writes[bid].popleft()
        if transaction.last_w_cycle is None or transaction.last_w_cycle >= cycle:
            self.error(f"cycle {cycle}: B for {transaction.describe()} before its last W beat was accepted")
        if resp != transaction.expected_resp:
            self.error(f"cycle {cycle}: {transaction.describe()} BRESP {RESP_NAMES[resp]},"
                       f" expected {RESP_NAMES[transaction.expected_resp]}")
        transaction.resp.append(resp)
        transaction.done_cycle = cycle
        return transaction
