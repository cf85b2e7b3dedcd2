"""Record and stream checks shared by the sweep and corner tests."""

import zlib

from . import spec


def ring_crc(env, job):
    """The committed stream's CRC field against zlib over its header and body, and against the record."""
    stream = job.ring_stream or b""
    where = f"tag {job.tag:#x}"
    if len(stream) < spec.MIN_BUDGET:
        env.error(f"{where}: committed stream of {len(stream)} bytes")
        return
    stored = int.from_bytes(stream[-spec.CRC_BYTES:], "little")
    computed = zlib.crc32(stream[:-spec.CRC_BYTES])
    env.check(stored == computed, f"{where}: stream CRC 0x{stored:08x}, zlib gives 0x{computed:08x}")
    env.check(job.record.crc == computed, f"{where}: record CRC 0x{job.record.crc:08x}, zlib gives 0x{computed:08x}")


def failed_record_empty(env, job):
    """A record with a status from 0x10 to 0x1F carries only the tag, the status and the decode-job bit."""
    record = job.record
    if record is None or not 0x10 <= record.status < 0x20:
        return
    words = [int.from_bytes(record.raw[4 * k:4 * k + 4], "little") for k in range(8)]
    where = f"tag {job.tag:#x} status 0x{record.status:02x}"
    env.check(words[0] >> 25 == 0, f"{where}: record word 0 bits 31:25 are {words[0] >> 25:#x}")
    env.check(not any(words[1:]), f"{where}: record words 1 to 7 are not 0: {[hex(w) for w in words[1:]]}")


def lossless_exact(env, job):
    record = job.record
    if record is None or job.kind != "encode" or record.status != spec.ST_OK:
        return
    if job.filt == "53" and job.final == 0 and not record.cut and job.decode_back:
        env.check(record.max_err == 0 and record.sse == 0 and record.lossless == 1,
                  f"tag {job.tag:#x}: lossless job reports error {record.max_err}/{record.sse}, "
                  f"lossless bit {record.lossless}")


def all_jobs(env, jobs, empty_failed=True):
    for job in jobs:
        if job.record is None:
            continue
        if empty_failed:
            failed_record_empty(env, job)
        lossless_exact(env, job)
        committed = job.kind == "encode" and (job.record.status < 0x10 or 0x20 <= job.record.status < 0x30)
        if committed and not getattr(job, "corrupted", False):
            ring_crc(env, job)


async def counter(env, offset, clear=True):
    """Read a counter and clear it for the next step."""
    value = await env.apb.read(offset)
    if clear:
        await env.apb.write(offset, 0)
    return value
