from dataclasses import dataclass

from .spec import DESC_BYTES, REC_BYTES

BEAT_BYTES = 16
DESCRIPTOR_BEATS = DESC_BYTES // BEAT_BYTES
RECORD_BEATS = REC_BYTES // BEAT_BYTES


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


class Busy:
    """STATUS.BUSY from the descriptor fetches, the record write responses, CQ_HEAD and abort.

    Each event is given in the cycle of its handshake or APB access phase and takes effect from the next cycle, as
    the registers do. A record is counted in CQ_HEAD some cycles after its last write response, so between the two
    BUSY can read either way. `counted` is the number of records known to be counted, from reads of CQ_HEAD and
    from reads of BUSY as 0.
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
        self.unsure = 0
        self.aborting = False
        self.slots = {}

    def in_flight(self):
        return bool(self.fetches)

    def fetching(self, halted=False):
        if self.halt_pending and not halted:
            return True
        return any(not (fetch.failed and (halted or fetch.settled)) for fetch in self.fetches)

    def unrecorded(self):
        return self.consumed - self.counted

    def snapshot(self):
        return Snapshot(self.fetching(True), self.fetching(False), self.consumed, self.answered, self.counted)

    def allowed(self, snapshot=None, halted=False, aborting=False):
        """The values of BUSY that a read may return: {True}, {False} or both while a record awaits CQ_HEAD."""
        state = snapshot or self.snapshot()
        fetching = state.fetching if halted else state.fetching_until_halted
        if aborting or fetching or state.consumed > state.answered:
            return {True}
        if state.counted >= state.consumed:
            return {False}
        return {False, True}

    # reads
    def seen_idle(self, snapshot):
        """A read returned BUSY as 0, so every record consumed by then is counted."""
        if snapshot.consumed > snapshot.answered:
            # a mismatch already reported, so the model takes the unit's view to avoid a cascade
            self.consumed -= snapshot.consumed - snapshot.answered
        self.counted = max(self.counted, min(snapshot.consumed, snapshot.answered))

    def seen_head(self, snapshot, head):
        """A read returned CQ_HEAD; False when no number of counted records gives it."""
        if not self.cq_size:
            return head == 0
        for count in range(snapshot.counted, snapshot.answered + 1):
            if (count - self.head_origin) % self.cq_size == head:
                self.counted = max(self.counted, count)
                return True
        return False

    def ring_size(self, size):
        # CQ_HEAD restarts at 0, and the ring is set up only with every record counted
        self.cq_size = size
        self.counted = self.answered
        self.head_origin = self.answered

    # descriptor fetch
    def fetch_address(self, beats):
        if self.fetches and self.fetches[-1].requested < DESCRIPTOR_BEATS:
            self.fetches[-1].requested += beats
        else:
            self.fetches.append(Fetch(beats, dropped=self.aborting))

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
            self.halt_pending = True
        elif with_abort:
            # the last beat and the abort take effect at one edge, so the end of the abort decides
            self.unsure += 1
        else:
            self.consumed += 1

    # abort
    def abort(self):
        self.aborting = True
        for fetch in self.fetches:
            fetch.dropped = True

    def abort_ended(self):
        """Every consumed descriptor has its record by the end of an abort."""
        if self.consumed <= self.answered <= self.consumed + self.unsure:
            self.consumed = self.answered
        self.unsure = 0
        self.aborting = False

    # halt and enable
    def halted(self):
        self.halt_pending = False
        for fetch in self.fetches:
            fetch.settled |= fetch.failed

    def enabled(self):
        # an ENABLE write after a halt clears HALTED, so a failed fetch no longer counts and an abort has ended
        self.halted()
        if self.aborting:
            self.abort_ended()

    # record write
    def record_response(self, addresses, okay):
        """The write response of one burst of a record, with the address of each of its beats."""
        if not okay:
            return
        for address in addresses:
            slot, offset = divmod(address - self.cq_base, REC_BYTES)
            beats = self.slots.setdefault(slot, set())
            beats.add(offset // BEAT_BYTES)
            if len(beats) == RECORD_BEATS:
                del self.slots[slot]
                self.answered += 1
