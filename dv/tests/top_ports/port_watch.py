"""Cycle checks of the slice's output channels, run in the environment's clock loop."""

from coo_model.axi import LINE_BYTES

from llc_env import sample


class HeldChannel:
    """A channel whose VALID and payload must not change from VALID until READY."""

    def __init__(self, env, prefix, name, payload):
        self.env = env
        self.name = f"{prefix}_{name}"
        self.valid = getattr(env.dut, f"{prefix}_{name}valid")
        self.ready = getattr(env.dut, f"{prefix}_{name}ready")
        self.fields = [(field, getattr(env.dut, f"{prefix}_{name}{field}")) for field in payload]
        self.previous = None  # (cycle, valid, ready, payload)
        self.stalls = 0  # cycles that held a stalled beat
        self.handshakes = 0
        self.last_handshakes = 0  # beats with the last flag, where the channel has one

    def step(self, cycle):
        valid = sample(self.valid)
        ready = sample(self.ready)
        payload = tuple(sample(signal) for _, signal in self.fields)
        if self.env.ready_cycle is not None and (valid is None or ready is None):
            self.env.error(f"cycle {cycle}: {self.name} VALID or READY is X")

        previous = self.previous
        if previous is not None and previous[0] == cycle - 1 and previous[1] and not previous[2]:
            self.stalls += 1
            if not valid:
                self.env.error(f"cycle {cycle}: {self.name}valid fell before READY")
            else:
                for (field, _), old, new in zip(self.fields, previous[3], payload):
                    if old != new:
                        self.env.error(f"cycle {cycle}: {self.name}{field} changed from {_text(old)} to"
                                       f" {_text(new)} while VALID waited for READY")

        if valid and ready:
            self.handshakes += 1
            if dict(zip((field for field, _ in self.fields), payload)).get("last"):
                self.last_handshakes += 1
        self.previous = (cycle, valid, ready, payload)


class WritebackData:
    """Pairs every write-back AW with its two W beats, in order, and compares them with the model.

    Only lines in checked are compared, and a test puts a line there only while no write to it can
    follow its write-back.
    """

    def __init__(self, env):
        self.env = env
        self.checked = set()
        self.addresses = []
        self.bursts = []
        self.beats = []
        self.compared = 0

    def step(self, cycle):
        s = self.env.downstream.signal
        if sample(s["awvalid"]) and sample(s["awready"]):
            self.addresses.append(sample(s["awaddr"]))
        if sample(s["wvalid"]) and sample(s["wready"]):
            self.beats.append(sample(s["wdata"]))
            if sample(s["wlast"]):
                self.bursts.append((cycle, self.beats))
                self.beats = []
        while self.compared < min(len(self.addresses), len(self.bursts)):
            line = self.addresses[self.compared]
            done, beats = self.bursts[self.compared]
            self.compared += 1
            if line not in self.checked:
                continue
            data = self.env.model.line(line)
            expected = [int.from_bytes(data[:32], "little"), int.from_bytes(data[32:], "little")]
            if beats != expected:
                self.env.error(f"cycle {done}: write-back of {line:#x} sent"
                               f" {[_text(beat) for beat in beats]}, expected {data.hex()}")


class PortWatch:
    def __init__(self, env):
        self.env = env
        self.r = HeldChannel(env, "s_axi", "r", ("id", "data", "resp", "last"))
        self.b = HeldChannel(env, "s_axi", "b", ("id", "resp"))
        self.master_aw = HeldChannel(env, "m_axi", "aw",
                                     ("id", "addr", "len", "size", "burst", "lock", "cache", "prot"))
        self.master_w = HeldChannel(env, "m_axi", "w", ("data", "strb", "last"))
        self.master_ar = HeldChannel(env, "m_axi", "ar",
                                     ("id", "addr", "len", "size", "burst", "lock", "cache", "prot"))
        self.channels = [self.r, self.b, self.master_aw, self.master_w, self.master_ar]
        self.requests = {name: Offered(env, name) for name in ("ar", "aw", "w")}
        self.writebacks = WritebackData(env)

    def step(self, cycle):
        for channel in self.channels:
            channel.step(cycle)
        for channel in self.requests.values():
            channel.step(cycle)
        if self.env.ready_cycle is not None:
            self.writebacks.step(cycle)

    def check_counts(self):
        """Every accepted request got exactly one response."""
        reads = self.requests["ar"].handshakes
        writes = self.requests["aw"].handshakes
        if self.r.last_handshakes != reads:
            self.env.error(f"{reads} ARs were accepted and {self.r.last_handshakes} R bursts ended")
        if self.b.handshakes != writes:
            self.env.error(f"{writes} AWs were accepted and {self.b.handshakes} B responses came")


class Offered:
    """VALID and READY of one request channel of the upstream port."""

    def __init__(self, env, name):
        self.env = env
        self.name = name
        self.valid = getattr(env.dut, f"s_axi_{name}valid")
        self.ready = getattr(env.dut, f"s_axi_{name}ready")
        self.offered = 0
        self.handshakes = 0
        self.refused = 0  # cycles with VALID high and READY low
        self.handshake_cycles = []
        self.refused_cycles = []

    def step(self, cycle):
        if self.env.ready_cycle is None:
            return
        ready = sample(self.ready)
        if ready is None:
            self.env.error(f"cycle {cycle}: s_axi_{self.name}ready is X")
        if sample(self.valid):
            self.offered += 1
            if ready:
                self.handshakes += 1
                self.handshake_cycles.append(cycle)
            else:
                self.refused += 1
                self.refused_cycles.append(cycle)

    def snapshot(self):
        return self.offered, self.handshakes, self.refused


def watch_ports(env):
    """Run the port checks at every edge, before the upstream agent drives its next values."""
    watch = PortWatch(env)
    step = env.upstream.step

    def checked_step(cycle):
        watch.step(cycle)
        step(cycle)

    env.upstream.step = checked_step
    return watch


def _text(value):
    return "X" if value is None else f"{value:#x}"


def line_of(addr):
    return addr & ~(LINE_BYTES - 1)
