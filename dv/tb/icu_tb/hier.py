"""Reads RAM model arrays inside the design by hierarchical name.

The paths are parameters so that the S1 check follows the coefficient store's hierarchy without touching the
tests. Each path names the `mem_reg` array of an icu_ram_* instance and may use {buf} and {bank}; the environment
variables ICU_HIER_COEF and ICU_HIER_MAXPLANE override the defaults.
"""

import os
import re

COEF_PATH = os.environ.get(
    "ICU_HIER_COEF", "u_coef_store.g_lane[{bank}].g_buffer[{buf}].u_coef_ram.mem_reg")
MAXPLANE_PATH = os.environ.get(
    "ICU_HIER_MAXPLANE", "u_coef_store.g_lane[{bank}].g_buffer[{buf}].u_maxplane_ram.mem_reg")


def resolve(root, path):
    handle = root
    for part in path.split("."):
        match = re.fullmatch(r"(\w+)((?:\[\d+\])*)", part)
        if not match:
            raise ValueError(f"bad hierarchy element {part!r} in {path!r}")
        handle = getattr(handle, match.group(1))
        for index in re.findall(r"\[(\d+)\]", match.group(2)):
            handle = handle[int(index)]
    return handle


def read_words(root, path, count, start=0):
    """Words start..start+count-1 of the array at `path`; None for a word that is not 0/1."""
    array = resolve(root, path)
    words = []
    for address in range(start, start + count):
        value = array[address].value
        words.append(int(value) if value.is_resolvable else None)
    return words


def split_quad(word, coef_bits):
    """Four sign-magnitude coefficients of a quad word as signed integers (node 4q+j in field j)."""
    mask = (1 << coef_bits) - 1
    out = []
    for j in range(4):
        field = word >> (j * coef_bits) & mask
        magnitude = field & (mask >> 1)
        out.append(-magnitude if field >> (coef_bits - 1) else magnitude)
    return tuple(out)
