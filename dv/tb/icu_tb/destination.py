"""Destination of a decode job that ended while its samples were written, against the model's samples."""

from . import expect, spec
from .driver import CQ_BASE
from .samples import ROWS, pack_row

BEAT_BYTES = 16


def model_image(env, job):
    """The destination as it would be after the whole job: the model's rows over the bytes placed before it."""
    exp = expect.decode(job, env.build)
    if exp.samples is None:
        env.error(f"tag {job.tag:#x}: the model decodes no samples from the stream (status 0x{exp.status:02x})")
        return None, set()
    image = bytearray(job.dest_canary[:job.dest_region])
    row_bytes = set()
    for r in range(ROWS):
        row = pack_row(exp.samples[r], job.dest_bits)
        start = r * job.dest_stride
        image[start:start + len(row)] = row
        row_bytes.update(range(start, start + len(row)))
    return image, row_bytes


def destination_bursts(env, job):
    """(write-log index, burst) of every burst with an enabled byte at the destination."""
    lo = job.dest_addr
    hi = lo + job.dest_region
    found = []
    for index in range(job.writes_before, len(env.mem.write_log)):
        burst = env.mem.write_log[index]
        if any(strb and lo < burst.addr + BEAT_BYTES * (n + 1) and burst.addr + BEAT_BYTES * n < hi
               for n, strb in enumerate(burst.strb)):
            found.append((index, burst))
    return found


def record_index(env, driver, job):
    """Write-log index of the burst that carried `job`'s record."""
    if job not in driver.done:
        return None
    slot = driver.done.index(job) % driver.cq_size
    address = CQ_BASE + slot * spec.REC_BYTES
    for index in range(job.writes_before, len(env.mem.write_log)):
        burst = env.mem.write_log[index]
        if burst.addr == address and int.from_bytes(burst.data[:2], "little") == job.tag:
            return index
    return None


def place(job, offset):
    row, byte = divmod(offset, job.dest_stride)
    return f"row {row} byte {byte}" if row < ROWS else f"byte {offset - ROWS * job.dest_stride} past the last row"


def check_partial(env, driver, job, what):
    """Bytes the unit wrote at the destination hold the model's samples, and every other byte is unchanged.

    Returns the number of destination bytes written.
    """
    where = f"{what} (tag {job.tag:#x})"
    image, row_bytes = model_image(env, job)
    if image is None:
        return 0
    lo = job.dest_addr
    bursts = destination_bursts(env, job)

    # every byte of every burst, so a wrong byte that a later burst covers still counts
    written = set()
    wrong = []
    outside = []
    short = []
    for _, burst in bursts:
        for n, strb in enumerate(burst.strb):
            beat = burst.addr + BEAT_BYTES * n - lo
            for k in range(BEAT_BYTES):
                offset = beat + k
                enabled = strb >> k & 1
                if not 0 <= offset < job.dest_region:
                    continue
                if not enabled:
                    if offset in row_bytes:
                        short.append((burst.addr, offset))
                    continue
                written.add(offset)
                if offset not in row_bytes:
                    outside.append(offset)
                elif burst.data[BEAT_BYTES * n + k] != image[offset]:
                    wrong.append((offset, burst.data[BEAT_BYTES * n + k], image[offset]))
    if wrong:
        offset, seen, want = wrong[0]
        env.error(f"{where}: {len(wrong)} written destination bytes differ from the model's samples, first at "
                  f"{place(job, offset)}: 0x{seen:02x} written, model 0x{want:02x}")
    if outside:
        env.error(f"{where}: {len(outside)} bytes written outside the rows' samples, first at "
                  f"{place(job, outside[0])}")
    if short:
        address, offset = short[0]
        env.error(f"{where}: {len(short)} sample bytes inside the beats of a destination burst are not enabled, "
                  f"first at {place(job, offset)} in the burst at 0x{address:08x}")

    # memory after the job, byte by byte
    final = env.mem.read(lo, job.dest_region)
    changed = [k for k in range(job.dest_region) if k not in written and final[k] != job.dest_canary[k]]
    if changed:
        env.error(f"{where}: {len(changed)} destination bytes that no burst wrote have changed, first at "
                  f"{place(job, changed[0])}")
    stale = [k for k in written & row_bytes if final[k] != image[k]]
    if stale:
        env.error(f"{where}: {len(stale)} written destination bytes do not hold the model's samples at the end")

    # the record goes out only after the job's data writes
    record = record_index(env, driver, job)
    if record is None:
        env.error(f"{where}: the record write was not found in the write log")
    else:
        late = [burst for index, burst in bursts if index > record]
        env.check(not late, f"{where}: {len(late)} destination bursts issued after the record, first at "
                            f"0x{late[0].addr if late else 0:08x}")

    rows = sum(all(k in written for k in range(r * job.dest_stride, r * job.dest_stride
                                               + spec.row_bytes(job.dest_width, job.dest_bits)))
               for r in range(ROWS))
    env.log.info("%s: %d bursts wrote %d of %d sample bytes (%d whole rows)", where, len(bursts), len(written),
                 len(row_bytes), rows)
    return len(written)
