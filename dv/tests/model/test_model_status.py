import sys
from pathlib import Path

DV = Path(__file__).resolve().parents[2]
sys.path[:0] = [str(DV / "model")]

from icu_model.status import ABORT_UNCONSUMED_CYCLES, Busy  # noqa: E402

CQ_BASE = 0x8000
EITHER = {False, True}


def record(busy, slot, okay=True, split=False):
    first = CQ_BASE + 32 * slot
    if split:
        busy.record_response([first], okay)
        busy.record_response([first + 16], okay)
    else:
        busy.record_response([first, first + 16], okay)


def fetch(busy, okay=(True, True), beats=(2,), with_abort=False):
    for count in beats:
        busy.fetch_address(count)
    for index, flag in enumerate(okay):
        busy.fetch_data(flag, with_abort=with_abort and index == len(okay) - 1)


def later(busy, cycles):
    for _ in range(cycles):
        busy.tick(False)


def counted(busy, head=None):
    """A read of CQ_HEAD that shows every answered record."""
    assert busy.seen_head(busy.snapshot(), busy.answered % busy.cq_size if head is None else head)


def fresh(size=8):
    busy = Busy(CQ_BASE)
    busy.ring_size(size)
    return busy


def test_idle_after_reset():
    busy = fresh()
    assert busy.allowed() == {False}
    busy.fetch_address(2)
    busy.reset()
    assert busy.allowed() == {False}


def test_fetch_then_record():
    busy = fresh()
    busy.fetch_address(2)
    assert busy.allowed() == {True}
    busy.fetch_data(True)
    busy.fetch_data(True)
    assert busy.allowed() == {True} and busy.unrecorded() == 1 and not busy.in_flight()
    record(busy, 0)
    assert busy.allowed() == EITHER
    counted(busy)
    assert busy.allowed() == {False}


def test_idle_read_counts_the_record():
    busy = fresh()
    fetch(busy)
    record(busy, 0)
    busy.seen_idle(busy.snapshot())
    assert busy.allowed() == {False}
    assert not busy.seen_head(busy.snapshot(), 0)
    assert busy.seen_head(busy.snapshot(), 1)


def test_head_within_answered_records():
    busy = fresh(size=4)
    for slot in range(3):
        fetch(busy)
        record(busy, slot)
    snapshot = busy.snapshot()
    assert busy.seen_head(snapshot, 1)
    assert busy.allowed() == EITHER
    assert not busy.seen_head(busy.snapshot(), 0)
    assert busy.seen_head(busy.snapshot(), 3)
    assert busy.allowed() == {False}


def test_head_wraps():
    busy = fresh(size=2)
    for slot in range(3):
        fetch(busy)
        record(busy, slot % 2)
        counted(busy)
    assert busy.counted == 3 and busy.allowed() == {False}


def test_head_ahead_of_responses():
    busy = fresh()
    fetch(busy)
    assert not busy.seen_head(busy.snapshot(), 1)


def test_fetch_in_single_beats():
    busy = fresh()
    busy.fetch_address(1)
    busy.fetch_data(True)
    assert busy.fetching()
    busy.fetch_address(1)
    busy.fetch_data(True)
    assert not busy.fetching() and busy.unrecorded() == 1


def test_records_in_order_and_split():
    busy = fresh()
    for _ in range(3):
        fetch(busy)
    record(busy, 0, split=True)
    assert busy.answered == 1
    record(busy, 1)
    assert busy.allowed() == {True}
    record(busy, 2, split=True)
    counted(busy)
    assert busy.allowed() == {False}


def test_failed_fetch_until_halted():
    busy = fresh()
    fetch(busy, okay=(True, False))
    assert busy.unrecorded() == 0
    assert busy.allowed(halted=False) == {True}
    assert busy.allowed(halted=True) == {False}
    busy.halted()
    assert busy.allowed() == {False}


def test_failed_beat_before_halted():
    busy = fresh()
    busy.fetch_address(2)
    busy.fetch_data(False)
    assert busy.allowed(halted=False) == {True}
    assert busy.allowed(halted=True) == {False}
    busy.halted()
    busy.fetch_data(True)
    assert busy.allowed() == {False} and not busy.in_flight()


def test_enable_after_failed_fetch():
    busy = fresh()
    fetch(busy, okay=(False, True))
    busy.enabled()
    assert busy.allowed() == {False}
    fetch(busy)
    record(busy, 0)
    counted(busy)
    assert busy.allowed() == {False}


def test_failed_record_keeps_busy():
    busy = fresh()
    fetch(busy)
    record(busy, 0, okay=False)
    assert busy.allowed(halted=True) == {True}
    record(busy, 0)
    counted(busy)
    assert busy.allowed() == {False}


def test_enable_write_keeps_consumed():
    busy = fresh()
    fetch(busy)
    busy.enabled()
    assert busy.allowed(halted=True) == {True}


def test_abort_drops_outstanding_fetch():
    busy = fresh()
    fetch(busy)
    later(busy, ABORT_UNCONSUMED_CYCLES + 1)
    busy.fetch_address(2)
    busy.abort()
    assert busy.allowed(aborting=True) == {True}
    busy.fetch_data(True)
    busy.fetch_data(True)
    assert busy.unrecorded() == 1
    record(busy, 0)
    busy.abort_ended()
    counted(busy)
    assert busy.allowed() == {False}


def test_abort_ends_before_dropped_fetch_returns():
    busy = fresh()
    busy.fetch_address(2)
    busy.abort()
    busy.abort_ended()
    assert busy.allowed(halted=True) == {True}
    busy.fetch_data(True)
    busy.fetch_data(False)
    assert busy.allowed(halted=True) == {False}


def test_abort_after_last_beat():
    for gap in range(6):
        busy = fresh()
        fetch(busy, with_abort=gap == 0)
        later(busy, gap)
        busy.abort()
        consumed = gap > ABORT_UNCONSUMED_CYCLES
        assert busy.unrecorded() == int(consumed), f"abort {gap} cycles after the last beat"
        if consumed:
            record(busy, 0)
        busy.abort_ended()
        counted(busy)
        assert busy.unrecorded() == 0 and busy.allowed() == {False}


def test_ring_size_restarts_head():
    busy = fresh()
    fetch(busy)
    record(busy, 0)
    counted(busy)
    busy.ring_size(4)
    assert busy.seen_head(busy.snapshot(), 0)
    fetch(busy)
    record(busy, 0)
    counted(busy, head=1)
    assert busy.allowed() == {False}


def test_fetch_during_abort_is_dropped():
    busy = fresh()
    busy.abort()
    fetch(busy)
    assert busy.unrecorded() == 0
    busy.enabled()
    assert not busy.aborting
    fetch(busy)
    assert busy.unrecorded() == 1


def test_idle_read_takes_the_unit_view():
    busy = fresh()
    fetch(busy)
    fetch(busy)
    record(busy, 0)
    busy.seen_idle(busy.snapshot())
    assert busy.consumed == 1 and busy.allowed() == {False}
    counted(busy)


def queued(busy, tail=1, size=8):
    busy.descriptor_ring_size(size)
    busy.control(True)
    busy.descriptor_tail(tail)


def test_start_rule_before_address():
    busy = fresh()
    queued(busy)
    assert busy.allowed() == {False}
    busy.tick(False)
    assert busy.allowed() == {True}
    busy.fetch_address(2)
    busy.fetch_data(True)
    busy.fetch_data(True)
    busy.tick(False)
    assert busy.start is None and busy.allowed() == {True}
    record(busy, 0)
    counted(busy)
    busy.tick(False)
    assert busy.allowed() == {False}


def test_no_start_with_abort_or_terms_false():
    busy = fresh()
    queued(busy)
    busy.tick(True)
    assert busy.allowed() == {False}
    busy.control(False)
    busy.tick(False)
    assert busy.allowed() == {False}
    busy.control(True)
    busy.descriptor_tail(8)
    busy.tick(False)
    assert busy.allowed() == {True}


def test_start_while_record_uncounted():
    busy = fresh()
    queued(busy, tail=2)
    busy.tick(False)
    fetch(busy)
    record(busy, 0)
    busy.tick(False)
    assert busy.start == "maybe started" and busy.allowed() == EITHER
    snapshot = busy.snapshot()
    busy.seen_idle(snapshot)
    assert busy.allowed() == {True}


def test_uncounted_start_decided_by_head():
    busy = fresh()
    queued(busy, tail=2)
    busy.tick(False)
    fetch(busy)
    record(busy, 0)
    busy.tick(False)
    counted(busy)
    assert busy.allowed() == EITHER
    busy.tick(False)
    assert busy.allowed() == {True}


def test_start_before_abort_may_reach_the_bus():
    busy = fresh()
    queued(busy)
    busy.tick(False)
    busy.abort()
    assert busy.may_present_fetch()
    fetch(busy)
    assert not busy.may_present_fetch() and busy.unrecorded() == 0
    assert busy.abort_ended() == 3


def test_record_failure_ends_abort_with_record_halt():
    busy = fresh()
    queued(busy, tail=2)
    fetch(busy)
    fetch(busy)
    later(busy, ABORT_UNCONSUMED_CYCLES + 1)
    busy.abort()
    record(busy, 0, okay=False)
    assert busy.abort_ended() == 2
    assert busy.allowed(halted=True) == {True}
    busy.enabled()
    record(busy, 0)
    assert not busy.may_present_fetch()
    record(busy, 1)
    assert busy.may_present_fetch()
    counted(busy)
    busy.tick(False)
    assert busy.allowed() == {False}
