import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parents[2]
sys.path[:0] = [str(DV / "model")]

from icu_model.secded import Fault, count  # noqa: E402
from icu_model.spec import ST_CHECK_ECC_ERROR, ST_ECC_ERROR, ST_OK  # noqa: E402


def fault(stage, bank, address, *bits):
    return Fault(stage, bank, address, frozenset(bits))


def test_no_fault():
    counts = count([])
    assert counts.corrected_total == 0 and counts.uncorrectable == 0 and counts.status() is None


def test_single_in_each_stage():
    counts = count([fault("S2", 0, 5, 3), fault("S3", 1, 7, 40), fault("S4", 1, 9, 2)])
    assert counts.corrected == {"S2": 1, "S3": 1, "S4": 1}
    assert counts.record_corrected(ST_OK) == 3
    assert counts.record_corrected(ST_OK, decode_job=True) == 0


def test_word_counted_once_per_stage():
    counts = count([fault("S2", 0, 5, 3), fault("S2", 0, 5, 3, 4), fault("S4", 0, 5, 1)])
    assert counts.corrected == {"S2": 1, "S3": 0, "S4": 1}


def test_flips_that_cancel():
    assert count([fault("S4", 0, 5, 3), fault("S4", 0, 5, 3)]).corrected_total == 0


def test_no_reader():
    assert count([fault(None, 0, 5, 3), fault(None, 0, 6, 1, 2)]).corrected_total == 0


def test_bank_limit_in_s2():
    faults = [fault("S2", bank, address, 1) for bank in (0, 1) for address in range(6)]
    assert count(faults).corrected["S2"] == 8
    assert count([fault("S2", 0, address, 1) for address in range(3)]).corrected["S2"] == 3
    assert count([fault("S4", 0, address, 1) for address in range(6)]).corrected["S4"] == 6


def test_record_saturates():
    faults = [fault("S4", 0, address, 1) for address in range(0x10005)]
    counts = count(faults)
    assert counts.corrected_total == 0x10005
    assert counts.record_corrected(ST_OK) == 0xFFFF


@pytest.mark.parametrize("stage,decode_job,status", [
    ("S2", False, ST_ECC_ERROR), ("S3", False, ST_CHECK_ECC_ERROR), ("S4", False, ST_CHECK_ECC_ERROR),
    ("S3", True, ST_ECC_ERROR), ("S4", True, ST_ECC_ERROR)])
def test_uncorrectable_status(stage, decode_job, status):
    counts = count([fault(stage, 0, 5, 1, 2)])
    assert counts.uncorrectable == 1 and counts.failed_stage == stage
    assert counts.status(decode_job) == status


def test_stage_stops_at_uncorrectable():
    faults = [fault("S3", 0, 1, 1), fault("S3", 0, 2, 1, 2), fault("S3", 0, 3, 1), fault("S3", 0, 4, 5, 6),
              fault("S4", 0, 9, 1)]
    counts = count(faults)
    assert counts.corrected == {"S2": 0, "S3": 1, "S4": 0}
    assert counts.uncorrectable == 1
    assert counts.record_corrected(counts.status()) == 1
    assert counts.record_corrected(counts.status(decode_job=True), decode_job=True) == 0


def test_failed_encode_record_is_empty():
    counts = count([fault("S2", 0, 1, 1), fault("S2", 0, 2, 1, 2)])
    assert counts.corrected["S2"] == 1 and counts.status() == ST_ECC_ERROR
    assert counts.record_corrected(counts.status()) == 0


def test_three_bits_refused():
    with pytest.raises(ValueError):
        count([fault("S2", 0, 1, 1, 2, 3)])
