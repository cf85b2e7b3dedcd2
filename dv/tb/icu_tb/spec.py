"""Register map, memory formats and codes of the Chimes-ICU interface specification."""

# register offsets
ID = 0x000
VERSION = 0x004
BUILD = 0x008
CTRL = 0x010
STATUS = 0x014
INT_STATUS = 0x018
INT_ENABLE = 0x01C
DQ_BASE = 0x020
DQ_SIZE = 0x024
DQ_HEAD = 0x028
DQ_TAIL = 0x02C
CQ_BASE = 0x030
CQ_SIZE = 0x034
CQ_HEAD = 0x038
CQ_TAIL = 0x03C
OUT_BASE = 0x040
OUT_SIZE = 0x044
OUT_WPTR = 0x048
OUT_RPTR = 0x04C
CNT_ECC_CORR = 0x050
CNT_ECC_UNCORR = 0x054
CNT_RD_ERR = 0x058
CNT_WR_ERR = 0x05C
CNT_LOSSLESS = 0x060
CNT_DONE = 0x064
CNT_FAILED = 0x068

ID_VALUE = 0x49435531
VERSION_VALUE = 0x00010000

# name, offset, access, writable mask (RW bits), reset value (None: build dependent)
REGISTERS = [
    ("ID", ID, "RO", 0, ID_VALUE),
    ("VERSION", VERSION, "RO", 0, VERSION_VALUE),
    ("BUILD", BUILD, "RO", 0, None),
    ("CTRL", CTRL, "RW", 0x1, 0),
    ("STATUS", STATUS, "RO", 0, 0),
    ("INT_STATUS", INT_STATUS, "W1C", 0, 0),
    ("INT_ENABLE", INT_ENABLE, "RW", 0x3F, 0),
    ("DQ_BASE", DQ_BASE, "RW", 0xFFFFFFF0, 0),
    ("DQ_SIZE", DQ_SIZE, "RW", 0xFFFF, 0),
    ("DQ_HEAD", DQ_HEAD, "RO", 0, 0),
    ("DQ_TAIL", DQ_TAIL, "RW", 0xFFFF, 0),
    ("CQ_BASE", CQ_BASE, "RW", 0xFFFFFFF0, 0),
    ("CQ_SIZE", CQ_SIZE, "RW", 0xFFFF, 0),
    ("CQ_HEAD", CQ_HEAD, "RO", 0, 0),
    ("CQ_TAIL", CQ_TAIL, "RW", 0xFFFF, 0),
    ("OUT_BASE", OUT_BASE, "RW", 0xFFFFFFF0, 0),
    ("OUT_SIZE", OUT_SIZE, "RW", 0xFFFFFFF0, 0),
    ("OUT_WPTR", OUT_WPTR, "RO", 0, 0),
    ("OUT_RPTR", OUT_RPTR, "RW", 0xFFFFFFF0, 0),
    ("CNT_ECC_CORR", CNT_ECC_CORR, "RC", 0, 0),
    ("CNT_ECC_UNCORR", CNT_ECC_UNCORR, "RC", 0, 0),
    ("CNT_RD_ERR", CNT_RD_ERR, "RC", 0, 0),
    ("CNT_WR_ERR", CNT_WR_ERR, "RC", 0, 0),
    ("CNT_LOSSLESS", CNT_LOSSLESS, "RC", 0, 0),
    ("CNT_DONE", CNT_DONE, "RC", 0, 0),
    ("CNT_FAILED", CNT_FAILED, "RC", 0, 0),
]
MAPPED = {offset for _, offset, _, _, _ in REGISTERS}

# CTRL and STATUS fields
CTRL_ENABLE = 1 << 0
CTRL_ABORT = 1 << 1
STATUS_BUSY = 1 << 0
STATUS_HALTED = 1 << 1
STATUS_ABORTING = 1 << 2
HALT_NONE = 0
HALT_FETCH_ERROR = 1
HALT_RECORD_ERROR = 2
HALT_ABORTED = 3

# interrupt bits
INT_DONE = 1 << 0
INT_HALT = 1 << 1
INT_SEG_FAIL = 1 << 2
INT_LOSSLESS = 1 << 3
INT_ECC_UNCORR = 1 << 4
INT_ECC_CORR = 1 << 5
INT_ALL = 0x3F

# record status codes
ST_OK = 0x00
ST_TRUNCATED = 0x01
ST_DESC_ERROR = 0x10
ST_READ_ERROR = 0x11
ST_WRITE_ERROR = 0x12
ST_HEADER_ERROR = 0x13
ST_STREAM_ERROR = 0x14
ST_ECC_ERROR = 0x15
ST_ABORTED = 0x16
ST_LOSSLESS_FAULT = 0x20
ST_CHECK_READ_ERROR = 0x21
ST_CHECK_ECC_ERROR = 0x22
ST_CHECK_STREAM_ERROR = 0x23

CUT_IN_FIELDS = 4
CUT_NONE = 7

# memory formats
DESC_BYTES = 32
REC_BYTES = 32
HEADER_BYTES = 16
CRC_BYTES = 4
MIN_BUDGET = HEADER_BYTES + CRC_BYTES
SYNC = 0x5A1C
FORMAT_VERSION = 2
JOB_ENCODE = 0
JOB_DECODE = 1

BUILDS = {
    "large": {"LANES": 4, "SAMPLES_PER_CLOCK": 2, "MAX_COLUMNS": 2048, "SAMPLE_BITS": 16},
    "small": {"LANES": 1, "SAMPLES_PER_CLOCK": 1, "MAX_COLUMNS": 1024, "SAMPLE_BITS": 12},
}


def build_value(build):
    p = BUILDS[build]
    return (p["LANES"] | p["SAMPLES_PER_CLOCK"] << 4 | p["SAMPLE_BITS"] << 8
            | p["MAX_COLUMNS"] << 16)


def mag_bits(bits):
    return bits + 5


def row_bytes(width, bits):
    return 2 * width if bits == 16 else 3 * width // 2


def roundup16(value):
    return (value + 15) & ~15


def stream_geometry(width, levels):
    """Width code bits c, length-field bound w and largest part P_v of each sub-stream."""
    from icu_model import tree
    geo = tree.geometry(width, levels)
    return geo.code_bits, geo.w, [geo.part_max(v) for v in range(4)]


def worst_stream_bytes(width, levels, bits, budget):
    """Worst-case stream size, rounded up to a beat, that the ring-fit check compares with OUT_SIZE - 16."""
    if budget:
        return roundup16(budget)
    code, w, part_max = stream_geometry(width, levels)
    body_bits = mag_bits(bits) * (code + 4 * w + sum(part_max))
    return roundup16(HEADER_BYTES + CRC_BYTES + (body_bits + 7) // 8)
