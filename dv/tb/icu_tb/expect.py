"""Expected outcome of each job, taken from the reference model (icu_model.codec)."""

import zlib
from dataclasses import dataclass, field

import numpy as np

from . import spec

STATUS_NAMES = {
    "OK": spec.ST_OK, "TRUNCATED": spec.ST_TRUNCATED, "DESC_ERROR": spec.ST_DESC_ERROR,
    "READ_ERROR": spec.ST_READ_ERROR, "WRITE_ERROR": spec.ST_WRITE_ERROR, "HEADER_ERROR": spec.ST_HEADER_ERROR,
    "STREAM_ERROR": spec.ST_STREAM_ERROR, "ECC_ERROR": spec.ST_ECC_ERROR, "ABORTED": spec.ST_ABORTED,
    "LOSSLESS_FAULT": spec.ST_LOSSLESS_FAULT, "CHECK_READ_ERROR": spec.ST_CHECK_READ_ERROR,
    "CHECK_ECC_ERROR": spec.ST_CHECK_ECC_ERROR, "CHECK_STREAM_ERROR": spec.ST_CHECK_STREAM_ERROR,
}


class ModelError(AssertionError):
    """The reference model broke one of its own invariants."""


@dataclass
class Expected:
    status: int
    fields: dict = field(default_factory=dict)
    stream: bytes = None
    samples: object = None


def codec():
    from icu_model import codec as module
    return module


def info_get(info, *names, default=None):
    for name in names:
        if isinstance(info, dict) and name in info:
            return info[name]
        if hasattr(info, name):
            return getattr(info, name)
    return default


def status_code(value):
    if isinstance(value, str):
        return STATUS_NAMES[value.upper()]
    if hasattr(value, "value") and not isinstance(value, int):
        value = value.value
    return int(value)


def filter_name(filt):
    return "53" if str(filt) in ("53", "0") else "97"


def error_measures(decoded, source):
    diff = np.asarray(decoded, dtype=np.int64) - np.asarray(source, dtype=np.int64)
    return int(np.abs(diff).max()), int((diff * diff).sum())


def check_crc(stream):
    crc = int.from_bytes(stream[-4:], "little")
    if zlib.crc32(bytes(stream[:-4])) != crc:
        raise ModelError("model stream CRC differs from zlib.crc32 of header and body")
    return crc


def encode(job, build):
    """Stream and record of an encode job that runs without a bus error."""
    stream, info = codec().encode_segment(job.samples, job.bits, filter_name(job.filt), job.levels, job.budget,
                                          job.final, band=job.band, tag=job.tag)
    stream = bytes(stream)
    if job.budget and len(stream) > job.budget:
        raise ModelError(f"model stream of {len(stream)} bytes exceeds budget {job.budget}")
    cut = bool(info_get(info, "cut", default=False))
    lossless = filter_name(job.filt) == "53" and job.final == 0 and not cut
    cut_sub = info_get(info, "cut_sub", default=None)
    fields = {
        "tag": job.tag, "decode_job": 0, "cut": int(cut), "lossless": int(lossless),
        "decode_back": int(job.decode_back), "length": len(stream), "n_top": stream[10],
        "last_plane": info_get(info, "last_plane"),
        "cut_sub": spec.CUT_NONE if cut_sub is None and not cut else cut_sub,
        "crc": check_crc(stream), "max_err": 0, "sse": 0, "corrected": 0,
    }
    status = spec.ST_OK
    if job.decode_back:
        dstatus, decoded, _ = codec().decode_segment(stream, len(stream), complete=True, build=build)
        if status_code(dstatus) != spec.ST_OK or decoded is None:
            raise ModelError(f"model rejects its own stream (status {dstatus})")
        fields["max_err"], fields["sse"] = error_measures(decoded, job.samples)
        if lossless and fields["max_err"]:
            raise ModelError("5/3 round trip to plane 0 is not exact in the model")
    return Expected(status, {k: v for k, v in fields.items() if v is not None}, stream=stream)


def decode(job, build):
    """Record and destination samples of a decode job."""
    avail = job.stream[:job.length]
    dstatus, decoded, info = codec().decode_segment(avail, job.length, complete=job.complete, build=build,
                                                    dest_stride=job.dest_stride)
    status = status_code(dstatus)
    fields = {"tag": job.tag, "decode_job": 1, "offset": 0, "decode_back": 0, "max_err": 0, "sse": 0}
    if status < 0x10:
        fields["length"] = int(info_get(info, "consumed"))
        fields["n_top"] = avail[10] & 0x1F
        fields["last_plane"] = int(info_get(info, "last_plane"))
        fields["cut"] = int(info_get(info, "ended_by") == "budget")
        fields["lossless"] = 0
        fields["corrected"] = 0
    if status == spec.ST_OK:
        fields["crc"] = int(info_get(info, "crc"))
    samples = None if status >= 0x10 else np.asarray(decoded, dtype=np.int64)
    return Expected(status, fields, samples=samples)


def failed(job, status):
    """A job that fails before it moves data, or one that abort finished."""
    return Expected(status, {"tag": job.tag, "decode_job": int(job.kind == "decode"), "max_err": 0, "sse": 0})
