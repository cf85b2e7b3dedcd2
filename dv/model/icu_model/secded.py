from collections import Counter
from dataclasses import dataclass, field

from .spec import ST_CHECK_ECC_ERROR, ST_ECC_ERROR

STAGES = ("S2", "S3", "S4")
BANK_LIMIT = 4
RECORD_MAX = 0xFFFF


@dataclass(frozen=True)
class Fault:
    """Bits inverted in one stored word, and the first stage that reads the word afterwards (None for none)."""
    stage: str
    bank: int
    address: int
    bits: frozenset


@dataclass
class Counts:
    corrected: dict = field(default_factory=lambda: dict.fromkeys(STAGES, 0))
    uncorrectable: int = 0
    failed_stage: str = None

    @property
    def corrected_total(self):
        return sum(self.corrected.values())

    def status(self, decode_job=False):
        """Record status that the SECDED errors give, or None when they fail nothing."""
        if self.failed_stage is None:
            return None
        return ST_ECC_ERROR if decode_job or self.failed_stage == "S2" else ST_CHECK_ECC_ERROR

    def record_corrected(self, status, decode_job=False):
        if decode_job or 0x10 <= status <= 0x1F:
            return 0
        return min(self.corrected_total, RECORD_MAX)


def stage_words(faults, stage):
    """The words that `stage` finds in error, in the order of its reads, with the bits left inverted in each."""
    words = {}
    for fault in faults:
        if fault.stage != stage:
            continue
        key = fault.bank, fault.address
        words[key] = words.get(key, frozenset()) ^ frozenset(fault.bits)
    for key, bits in words.items():
        if len(bits) > 2:
            raise ValueError(f"{len(bits)} bits inverted in bank {key[0]} word {key[1]}, beyond SECDED")
    return [(key, len(bits)) for key, bits in words.items() if bits]


def count(faults):
    """CNT_ECC_CORR per stage and CNT_ECC_UNCORR for one segment, with the faults listed in the order of reads.

    Each fault counts in the stage given as its first reader only: S3 writes a corrected word back with new check
    bits, and a word that the decoder lanes never wrote reads as zero without a check, so its fault has no reader.
    """
    counts = Counts()
    for stage in STAGES:
        per_bank = Counter()
        for (bank, _), flipped in stage_words(faults, stage):
            if flipped == 2:
                counts.uncorrectable = 1
                counts.failed_stage = stage
                return counts

            # at most four words a bank in s2
            if stage == "S2":
                if per_bank[bank] == BANK_LIMIT:
                    continue
                per_bank[bank] += 1
            counts.corrected[stage] += 1
    return counts
