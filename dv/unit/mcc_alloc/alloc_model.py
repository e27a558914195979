"""Free lists as the specification describes them, and a memory that answers one beat per transfer."""

import random
from collections import Counter

CLASSES = 4
CACHE_ENTRIES = 16
BEAT_WORDS = 8
WORD_BYTES = 4
BEAT_BYTES = 32
OKAY = 0
SLVERR = 2
ERR_PUSH_REFUSED = 8
ERR_FREE_LIST = 9


class FreeList:
    """One class: the stack in memory and the free blocks held on chip, as multisets."""

    def __init__(self, cls, base, cap):
        self.cls = cls
        self.base = base
        self.cap = cap
        self.stack = []
        self.cached = Counter()
        self.in_flight = Counter()
        self.lost = 0
        self.dropped = 0
        self.dropped_pushes = []  # engine pushes onto a list that held FL_CAP numbers
        self.refill_values = []
        self.count_set = False

    def free_total(self):
        return len(self.stack) + sum(self.cached.values()) + sum(self.in_flight.values())

    def accepts(self, value):
        if value >= 1 << 31:
            return False
        if value % (1 << self.cls):
            return False
        return self.free_total() < self.cap

    def start_refill(self):
        """Beat address and word count of the refill the list must make next."""
        count = len(self.stack)
        assert count > 0, f"class {self.cls}: refill of an empty stack"
        first = (count - 1) // BEAT_WORDS * BEAT_WORDS
        self.refill_values = self.stack[first:]
        return self.base + WORD_BYTES * first, count - first

    def set_count(self, values, in_flight):
        """Software wrote values into the stack and then FL_COUNT. The written count stands against a
        transfer already in flight, whose numbers neither join nor leave the stack, and a transfer that
        has not started yet starts from it."""
        self.stack = list(values)
        self.count_set = in_flight

    def check_spill(self, addr, words, flushing):
        """words: {index in beat: value}. Checks the beat against the stack top and the cap."""
        count = len(self.stack)
        offset = count % BEAT_WORDS
        assert addr == self.base + WORD_BYTES * (count - offset), (
            f"class {self.cls}: spill at {addr:#x}, stack holds {count} from {self.base:#x}"
        )
        indices = sorted(words)
        assert indices == list(range(offset, offset + len(indices))), (
            f"class {self.cls}: spill words {indices}, next free word {offset}"
        )
        assert count + len(indices) <= self.cap, f"class {self.cls}: spill past cap {self.cap}"
        if offset + len(indices) < BEAT_WORDS:
            cached_after = sum(self.cached.values()) - len(indices)
            assert count + len(indices) == self.cap or (flushing and cached_after == 0), (
                f"class {self.cls}: short spill of {len(indices)} words at offset {offset}"
            )
        for value in words.values():
            assert self.cached[value] > 0, f"class {self.cls}: spilled {value} is not cached"
            self.cached[value] -= 1
            self.in_flight[value] += 1
        return [words[index] for index in indices]

    def spill_done(self, values, ok):
        for value in values:
            self.in_flight[value] -= 1
        if self.count_set:
            self.dropped += len(values)
        elif ok:
            self.stack.extend(values)
        else:
            self.lost += len(values)
        self.count_set = False

    def refill_done(self, count, ok):
        values = self.refill_values
        assert len(values) == count
        if not self.count_set:
            del self.stack[len(self.stack) - count :]
        self.count_set = False
        if ok:
            for value in values:
                self.cached[value] += 1
        else:
            self.lost += len(values)
        return values

    def pop(self, value):
        assert self.cached[value] > 0, f"class {self.cls}: popped block {value} is not a cached free block"
        self.cached[value] -= 1

    def push(self, value):
        self.cached[value] += 1

    def engine_push(self, value):
        """An engine push is dropped when the list already holds its cap. Returns True when dropped."""
        if self.free_total() >= self.cap:
            self.dropped_pushes.append(value)
            return True
        self.push(value)
        return False


class Memory:
    """Downstream memory. Reads take their data at the AR, writes land at their B, so a read that
    overtakes a write of the same words returns the old numbers."""

    def __init__(self, rng, ready=0.7, r_delay=(2, 12), b_delay=(2, 12)):
        self.rng = rng
        self.words = {}
        self.ready = ready
        self.r_delay = r_delay
        self.b_delay = b_delay
        self.reads = []
        self.writes = []
        self.aw_queue = []
        self.w_queue = []
        self.read_errors = set()
        self.write_errors = set()

    def word(self, addr):
        return self.words.get(addr, 0xDEAD0000 | (addr >> 2 & 0xFFFF))

    def set_words(self, addr, values):
        for index, value in enumerate(values):
            self.words[addr + WORD_BYTES * index] = value


class Bench:
    """Drives the allocator one cycle at a time: inputs at the falling edge, outputs read after it settles."""

    def __init__(self, dut, seed, bases=None, caps=None, memory=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.memory = memory or Memory(self.rng)
        self.bases = bases or [0x10_0000_0000 + 0x1_0000 * c for c in range(CLASSES)]
        self.caps = caps or [4096] * CLASSES
        self.lists = [FreeList(c, self.bases[c], self.caps[c]) for c in range(CLASSES)]
        self.cycle = 0
        self.flushing = False
        self.errors = []
        self.pop_request = None
        self.pop_result = None
        self.push_request = None
        self.sw_request = None
        self.sw_result = None
        self.low_water = [0] * CLASSES
        self.enable = 0
        self.pool_waiting = 0
        self.flush_pulse = 0
        self.count_wr = None
        self.cap_change = None  # (class, cap) written through FL_CAP, in force from the next cycle
        self.cap_next = None
        self.read_in_flight = {}
        self.write_in_flight = {}
        self.transfers = Counter()
        self.refill_cycles = []
        self.b_cycles = []

    # INPUT DRIVE
    def drive(self):
        dut = self.dut
        dut.enable.value = self.enable
        dut.pool_waiting.value = self.pool_waiting
        if self.cap_next is not None:
            cls, cap = self.cap_next
            self.caps[cls] = cap
            self.lists[cls].cap = cap
            self.cap_next = None
        # The register block refuses a set-up write while the list's transfer is in flight, so the
        # change waits for a cycle in which the list is idle.
        dut.setup_wr.value = 0
        if self.cap_change is not None and not int(dut.xfer_busy.value) >> self.cap_change[0] & 1:
            dut.setup_wr.value = 1 << self.cap_change[0]
            self.cap_next = self.cap_change
            self.cap_change = None
        dut.fl_base.value = sum(base << (40 * c) for c, base in enumerate(self.bases))
        dut.fl_cap.value = sum(cap << (32 * c) for c, cap in enumerate(self.caps))
        dut.low_water.value = sum(level << (32 * c) for c, level in enumerate(self.low_water))
        if self.count_wr is not None:
            dut.count_wr_valid.value = 1
            dut.count_wr_class.value = self.count_wr[0]
            dut.count_wr_value.value = self.count_wr[1]
        else:
            dut.count_wr_valid.value = 0
        dut.fl_flush.value = self.flush_pulse
        if self.pop_request is not None:
            dut.pop_valid.value = 1
            dut.pop_class.value = self.pop_request
        else:
            dut.pop_valid.value = 0
        if self.push_request is not None:
            dut.push_valid.value = 1
            dut.push_block.value = self.push_request[1]
            dut.push_class.value = self.push_request[0]
        else:
            dut.push_valid.value = 0
        if self.sw_request is not None:
            dut.sw_push_valid.value = 1
            dut.sw_push_class.value = self.sw_request[0]
            dut.sw_push_value.value = self.sw_request[1]
        else:
            dut.sw_push_valid.value = 0
        memory = self.memory
        dut.ar_ready.value = int(self.rng.random() < memory.ready)
        dut.aw_ready.value = int(self.rng.random() < memory.ready)
        dut.w_ready.value = int(self.rng.random() < memory.ready)
        due = [read for read in memory.reads if read[0] <= self.cycle]
        if due:
            read = due[0]
            dut.r_valid.value = 1
            dut.r_id.value = read[1]
            dut.r_data.value = read[2]
            dut.r_resp.value = read[3]
            dut.r_last.value = 1
            self.r_driven = read
        else:
            dut.r_valid.value = 0
            self.r_driven = None
        due = [write for write in memory.writes if write[0] <= self.cycle]
        if due:
            write = due[0]
            dut.b_valid.value = 1
            dut.b_id.value = write[1]
            dut.b_resp.value = write[4]
            self.b_driven = write
        else:
            dut.b_valid.value = 0
            self.b_driven = None

    # OUTPUT CHECKS
    def observe(self):
        dut = self.dut
        memory = self.memory
        if int(dut.err_valid.value):
            self.errors.append((int(dut.err_code.value), int(dut.err_addr.value)))
        if self.pop_request is not None and int(dut.pop_ack.value):
            got = int(dut.pop_got_class.value)
            block = int(dut.pop_block.value)
            assert got >= self.pop_request, f"pop of class {self.pop_request} got class {got}"
            self.lists[got].pop(block)
            self.pop_result = (got, block)
            self.pop_request = None
        if self.push_request is not None and int(dut.push_ready.value):
            cls, block = self.push_request
            self.lists[cls].engine_push(block)
            self.push_request = None
        if self.sw_request is not None and int(dut.sw_push_ready.value):
            cls, value = self.sw_request
            ok = int(dut.sw_push_ok.value)
            self.sw_result = ok
            valid = value < 1 << 31 and value % (1 << cls) == 0
            total = self.lists[cls].free_total()
            cap = self.lists[cls].cap
            # An engine pop or push in the cycle of the decision may move the total by one.
            if ok:
                assert valid and total <= cap, f"class {cls}: push of {value:#x} taken with {total} of {cap} free"
            else:
                assert not valid or total >= cap - 1, f"class {cls}: push of {value:#x} refused with {total} of {cap}"
            if ok:
                self.lists[cls].push(value & ((1 << 31) - 1))
            self.sw_request = None

        # Responses driven this cycle are taken at the coming edge.
        if self.r_driven is not None:
            _, ident, _, resp, count = self.r_driven
            memory.reads.remove(self.r_driven)
            self.lists[ident].refill_done(count, resp == OKAY)
            del self.read_in_flight[ident]
        if self.b_driven is not None:
            _, ident, writes, values, resp = self.b_driven
            memory.writes.remove(self.b_driven)
            self.b_cycles.append(self.cycle)
            if resp == OKAY:
                for addr, value in writes:
                    memory.words[addr] = value
            self.lists[ident].spill_done(values, resp == OKAY)
            del self.write_in_flight[ident]

        if int(dut.ar_valid.value) and int(dut.ar_ready.value):
            ident = int(dut.ar_id.value)
            addr = int(dut.ar_addr.value)
            assert ident < CLASSES, f"AR ID {ident}"
            assert int(dut.ar_len.value) == 0, "refill of more than one beat"
            assert ident not in self.write_in_flight, f"class {ident}: refill before the B of its spill"
            assert ident not in self.read_in_flight, f"class {ident}: second refill in flight"
            expected_addr, count = self.lists[ident].start_refill()
            assert addr == expected_addr, f"class {ident}: refill at {addr:#x}, expected {expected_addr:#x}"
            data = 0
            for word in range(BEAT_WORDS):
                data |= memory.word(addr + WORD_BYTES * word) << (32 * word)
            resp = SLVERR if ident in memory.read_errors else OKAY
            memory.read_errors.discard(ident)
            delay = self.rng.randint(*memory.r_delay)
            memory.reads.append((self.cycle + delay, ident, data, resp, count))
            memory.reads.sort(key=lambda read: read[0])
            self.read_in_flight[ident] = addr
            self.refill_cycles.append(self.cycle)
            self.transfers["refill"] += 1

        if int(dut.aw_valid.value) and int(dut.aw_ready.value):
            memory.aw_queue.append((int(dut.aw_id.value), int(dut.aw_addr.value), int(dut.aw_len.value)))
        if int(dut.w_valid.value) and int(dut.w_ready.value):
            memory.w_queue.append((int(dut.w_data.value), int(dut.w_strb.value), int(dut.w_last.value)))
        while memory.aw_queue and memory.w_queue:
            ident, addr, length = memory.aw_queue.pop(0)
            data, strb, last = memory.w_queue.pop(0)
            assert length == 0 and last == 1, "spill of more than one beat"
            assert ident < CLASSES, f"AW ID {ident}"
            assert ident not in self.read_in_flight and ident not in self.write_in_flight, (
                f"class {ident}: second transfer in flight"
            )
            words = {}
            for word in range(BEAT_WORDS):
                lanes = strb >> (WORD_BYTES * word) & 0xF
                assert lanes in (0, 0xF), f"class {ident}: partial word strobes {strb:#x}"
                if lanes:
                    words[word] = data >> (32 * word) & 0xFFFFFFFF
            assert words, f"class {ident}: spill without words"
            values = self.lists[ident].check_spill(addr, words, self.flushing)
            writes = [(addr + WORD_BYTES * word, value) for word, value in words.items()]
            resp = SLVERR if ident in memory.write_errors else OKAY
            memory.write_errors.discard(ident)
            delay = self.rng.randint(*memory.b_delay)
            memory.writes.append((self.cycle + delay, ident, writes, values, resp))
            memory.writes.sort(key=lambda write: write[0])
            self.write_in_flight[ident] = addr
            self.transfers["spill"] += 1

    def write_count(self, cls, values):
        """Software writes the stack words and then FL_COUNT, driven in the next cycle."""
        self.memory.set_words(self.bases[cls], values)
        in_flight = cls in self.read_in_flight or cls in self.write_in_flight
        self.lists[cls].set_count(values, in_flight)
        self.count_wr = (cls, len(values))

    def levels(self):
        dut = self.dut
        mem_count = int(dut.mem_count.value)
        cached = int(dut.cached_count.value)
        return (
            [mem_count >> (32 * c) & 0xFFFFFFFF for c in range(CLASSES)],
            [cached >> (5 * c) & 0x1F for c in range(CLASSES)],
        )
