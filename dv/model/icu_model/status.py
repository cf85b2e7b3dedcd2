from dataclasses import dataclass

from .spec import DESC_BYTES, HALT_ABORTED, HALT_RECORD_ERROR, REC_BYTES

BEAT_BYTES = 16
DESCRIPTOR_BEATS = DESC_BYTES // BEAT_BYTES
RECORD_BEATS = REC_BYTES // BEAT_BYTES

# an abort whose access phase is this many cycles or fewer after a fetch's last beat leaves it unconsumed
ABORT_UNCONSUMED_CYCLES = 2

# a fetch that the start rule has begun and AR has not yet shown
STARTED = "started"
MAYBE_STARTED = "maybe started"


@dataclass
class Fetch:
    requested: int
    returned: int = 0
    failed: bool = False
    dropped: bool = False
    settled: bool = False


@dataclass(frozen=True)
class Snapshot:
    fetching: bool
    fetching_until_halted: bool
    consumed: int
    answered: int
    counted: int
    start: object = None
    ready: bool = False


class Busy:
    """STATUS.BUSY from the register writes, the descriptor fetches, the record write responses, CQ_HEAD and abort.

    Each event is given in the cycle of its handshake or APB access phase and takes effect from the next cycle, as
    the registers do. A record is counted in CQ_HEAD some cycles after its last write response, so between the two
    BUSY can read either way. `counted` is the number of records known to be counted, from reads of CQ_HEAD and
    from reads of BUSY as 0.

    A fetch starts by the start rule: in a cycle with BUSY at 0, CTRL.ENABLE set, DQ_TAIL below DQ_SIZE, DQ_HEAD
    apart from DQ_TAIL and no abort requested, and BUSY is 1 from the next cycle. `tick` applies it once a cycle,
    with the registers as they are in that cycle. Where BUSY may read either way, the start is only possible until
    a read of BUSY as 0 decides it.
    """

    def __init__(self, cq_base=0):
        self.cq_base = cq_base
        self.reset()

    def reset(self):
        self.fetches = []
        self.halt_pending = False
        self.consumed = 0
        self.answered = 0
        self.counted = 0
        self.head_origin = 0
        self.cq_size = 0
        self.cycle = 0
        self.landing = []
        self.aborting = False
        self.abort_record_failed = False
        self.records_first = False
        self.slots = {}
        self.enable = False
        self.dq_size = 0
        self.dq_tail = 0
        self.dq_origin = 0
        self.start = None
        self.start_dropped = False

    def in_flight(self):
        return bool(self.fetches)

    def fetching(self, halted=False):
        if self.halt_pending and not halted:
            return True
        return any(not (fetch.failed and (halted or fetch.settled)) for fetch in self.fetches)

    def unrecorded(self):
        return self.consumed - self.counted

    def ready(self):
        """The start rule's register terms: ENABLE, DQ_TAIL below DQ_SIZE and DQ_HEAD apart from DQ_TAIL."""
        if not self.enable or self.dq_tail >= self.dq_size:
            return False
        return (self.consumed - self.dq_origin) % self.dq_size != self.dq_tail

    def snapshot(self):
        return Snapshot(self.fetching(True), self.fetching(False), self.consumed, self.answered, self.counted,
                        self.start, self.ready())

    def allowed(self, snapshot=None, halted=False, aborting=False):
        """The values of BUSY that a read may return: {True}, {False} or both while a record awaits CQ_HEAD."""
        state = snapshot or self.snapshot()
        fetching = state.fetching if halted else state.fetching_until_halted
        if aborting or fetching or state.consumed > state.answered or state.start == STARTED:
            return {True}
        if state.counted >= state.consumed and state.start is None:
            return {False}
        return {False, True}

    def tick(self, abort_requested):
        """The start rule in one cycle, before that cycle's events."""
        self.cycle += 1
        self.landing = [cycle for cycle in self.landing if self.cycle - cycle <= ABORT_UNCONSUMED_CYCLES]
        if self.start == STARTED or self.aborting or abort_requested or not self.ready():
            return
        start = self.start
        self.start = None
        idle = self.allowed()
        if idle == {True}:
            # busy for another reason, where the start is not visible until AR shows it
            self.start = start
        elif idle == {False}:
            self.start = STARTED
        else:
            self.start = MAYBE_STARTED

    # reads
    def seen_idle(self, snapshot):
        """A read returned BUSY as 0, so every record consumed by then is counted and no fetch had started."""
        if snapshot.consumed > snapshot.answered:
            # a mismatch already reported, so the model takes the unit's view to avoid a cascade
            self.consumed -= snapshot.consumed - snapshot.answered
        self.counted = max(self.counted, min(snapshot.consumed, snapshot.answered))
        if self.start == MAYBE_STARTED:
            # BUSY at 0 with the start terms true starts the fetch in that cycle
            if snapshot.ready:
                self.start = STARTED
            elif snapshot.start == MAYBE_STARTED:
                self.start = None
        elif self.start == STARTED and snapshot.start == STARTED:
            self.start = None

    def seen_head(self, snapshot, head):
        """A read returned CQ_HEAD; False when no number of counted records gives it."""
        if not self.cq_size:
            return head == 0
        for count in range(snapshot.counted, snapshot.answered + 1):
            if (count - self.head_origin) % self.cq_size == head:
                self.counted = max(self.counted, count)
                return True
        return False

    # register writes
    def control(self, enable):
        if enable:
            self.enabled()
        else:
            self.enable = False

    def ring_size(self, size):
        # CQ_HEAD restarts at 0, and the ring is set up only with every record counted
        self.cq_size = size
        self.counted = self.answered
        self.head_origin = self.answered

    def descriptor_ring_size(self, size):
        if self.enable:
            return
        self.dq_size = size
        self.dq_origin = self.consumed

    def descriptor_tail(self, value):
        if value < self.dq_size:
            self.dq_tail = value

    # descriptor fetch
    def may_present_fetch(self):
        """Whether a descriptor fetch may appear on AR now. During an abort only a fetch started before the abort
        request, or the rest of one already on the bus, may. After an abort that a failed record write ended, no
        fetch comes before every consumed descriptor has its record."""
        if self.records_first:
            if self.answered < self.consumed:
                return False
            self.records_first = False
        if not self.aborting or self.start_dropped:
            return True
        return bool(self.fetches) and self.fetches[-1].requested < DESCRIPTOR_BEATS

    def fetch_address(self, beats):
        self.start = None
        if self.fetches and self.fetches[-1].requested < DESCRIPTOR_BEATS:
            self.fetches[-1].requested += beats
        else:
            self.fetches.append(Fetch(beats, dropped=self.aborting))
        if self.fetches[-1].requested >= DESCRIPTOR_BEATS:
            self.start_dropped = False

    def fetch_data(self, okay, with_abort=False):
        """One read beat of a fetch. `with_abort` marks a beat in the access phase of the ABORT write."""
        if not self.fetches:
            raise ValueError("descriptor read data with no fetch outstanding")
        fetch = self.fetches[0]
        fetch.returned += 1
        fetch.failed |= not okay
        if fetch.returned < DESCRIPTOR_BEATS or fetch.returned < fetch.requested:
            return
        self.fetches.pop(0)
        if fetch.dropped or fetch.settled:
            return
        if fetch.failed:
            # the halt that follows clears ENABLE
            self.halt_pending = True
            self.enable = False
        elif not with_abort:
            self.consumed += 1
            self.landing.append(self.cycle)

    # abort
    def abort(self):
        self.aborting = True
        self.abort_record_failed = False
        # the end of the abort clears ENABLE, and no fetch starts before it
        self.enable = False
        self.start_dropped = self.start is not None
        self.start = None
        for fetch in self.fetches:
            fetch.dropped = True
        # a descriptor whose last beat came up to two cycles before the abort is not consumed
        self.consumed -= len(self.landing)
        self.landing = []

    def abort_ended(self):
        """Every consumed descriptor has its record by the end of an abort, unless a record write failed during
        it. Returns the HALT_CODE that the end of the abort sets."""
        self.aborting = False
        self.start_dropped = False
        self.enable = False
        self.records_first = self.abort_record_failed
        return HALT_RECORD_ERROR if self.abort_record_failed else HALT_ABORTED

    # halt and enable
    def halted(self):
        self.halt_pending = False
        for fetch in self.fetches:
            fetch.settled |= fetch.failed

    def seen_halted(self):
        """A read returned HALTED, so the halt has cleared ENABLE."""
        self.halted()
        self.enable = False

    def enabled(self):
        # an ENABLE write after a halt clears HALTED, so a failed fetch no longer counts and an abort has ended
        self.halted()
        if self.aborting:
            self.abort_ended()
        self.enable = True

    # record write
    def record_response(self, addresses, okay):
        """The write response of one burst of a record, with the address of each of its beats."""
        if not okay:
            # the halt on a failed record clears ENABLE, and during an abort the abort ends with HALT_CODE 2
            self.enable = False
            if self.aborting:
                self.abort_record_failed = True
            return
        for address in addresses:
            slot, offset = divmod(address - self.cq_base, REC_BYTES)
            beats = self.slots.setdefault(slot, set())
            beats.add(offset // BEAT_BYTES)
            if len(beats) == RECORD_BEATS:
                del self.slots[slot]
                self.answered += 1
