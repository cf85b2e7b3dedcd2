"""Stage triggers seen on the bus, and SRAM faults placed in the stored words of the RAM models."""

import os
import re

from . import hier, spec
from .driver import OUT_BASE

STAGES = ("S1", "S2", "S3", "S4")

RECON_ROOT = os.environ.get("ICU_HIER_RECON", "u_recon_store")
COEF_ROOT = os.environ.get("ICU_HIER_COEF_ROOT", "u_coef_store")
MEMORY_NAME = os.environ.get("ICU_HIER_MEMORY", "mem_reg")


# stage triggers
def ring_window(driver, job, offset=None):
    """Output-ring address range of `job`'s stream, placed at the software fill pointer."""
    start = driver.fill if offset is None else offset
    return OUT_BASE + start, OUT_BASE + start + spec.roundup16(len(job.expected.stream))


def stage_seen(env, driver, job, stage):
    """True once the bus shows that `job` has reached `stage` (one job in flight)."""
    mem = env.mem
    if job.kind == "decode":
        if stage == "S3":
            return bool(mem.reads_in(job.stream_addr, job.stream_addr + job.length, since=job.reads_before))
        if stage == "S4":
            return bool(mem.writes_in(job.dest_addr, job.dest_addr + job.dest_region, since=job.writes_before))
        raise ValueError(f"a decode job has no stage {stage}")
    source = (job.src_addr, job.src_addr + 32 * job.stride)
    if stage == "S1":
        return bool(mem.reads_in(*source, since=job.reads_before))
    if stage == "S2":
        return bool(mem.writes_in(OUT_BASE, OUT_BASE + driver.out_size, since=job.writes_before))
    if stage == "S3":
        return bool(mem.reads_in(OUT_BASE, OUT_BASE + driver.out_size, since=job.reads_before))
    if stage == "S4":
        return len(mem.reads_in(job.src_addr, job.src_addr + 16, since=job.reads_before)) >= 2
    raise ValueError(stage)


async def wait_stage(env, driver, job, stage, limit=2_000_000):
    await env.wait_for(lambda: stage_seen(env, driver, job, stage), limit, poll=2, what=f"{stage} of {job.tag:#x}")


# RAM model arrays
def children(handle):
    try:
        return list(handle)
    except (TypeError, AttributeError, NotImplementedError):
        return []


def find_memories(root, under):
    """Paths (relative to `root`) of every RAM model array below the instance `under`."""
    found = []
    prefix = root._path + "."

    def walk(handle, depth):
        for child in children(handle):
            path = _normalise(child._path)
            if path.rsplit(".", 1)[-1] == MEMORY_NAME:
                found.append(path[len(prefix):] if path.startswith(prefix) else path)
            elif depth < 12 and type(child).__name__ in ("HierarchyObject", "HierarchyArrayObject"):
                walk(child, depth + 1)

    walk(hier.resolve(root, under), 0)
    return sorted(set(found))


def _normalise(path):
    # generate-block names can come back as g_lane__BRA__0__KET__
    return re.sub(r"__BRA__(\d+)__KET__", r"[\1]", path)


def word_width(root, path):
    array = hier.resolve(root, path)
    return len(array[0].value)


def read_word(root, path, address):
    value = hier.resolve(root, path)[address].value
    return int(value) if value.is_resolvable else None


def flip_bits(root, path, address, bits):
    """Invert `bits` of one stored word, as a fault in the cell array would."""
    array = hier.resolve(root, path)
    word = int(array[address].value)
    for bit in bits:
        word ^= 1 << bit
    array[address].value = word
    return word


def locate_quad(root, paths, quad, coef_bits, depth):
    """(path, address) of every stored word whose four data fields hold `quad`."""
    hits = []
    for path in paths:
        for address, word in enumerate(hier.read_words(root, path, depth)):
            if word is not None and hier.split_quad(word, coef_bits) == tuple(quad):
                hits.append((path, address))
    return hits
