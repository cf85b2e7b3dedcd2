import numpy as np

from . import dwt, tree
from .coder import encode_passes
from .spec import FILTER_CODES, FILTER_NAMES, ST_OK, ST_TRUNCATED
from .stream import Header, build_stream, parse_stream


def prepare(samples, bits, filt, levels, final=0, band=0, tag=0, coef=None):
    """Transform and code every pass down to final; build_stream cuts the result at any budget."""
    if coef is None:
        coef = dwt.forward(np.asarray(samples), bits, filt, levels)
    top = tree.n_top(coef)
    hdr = Header(filter=FILTER_CODES[filt], levels=levels, bits=bits, width=coef.shape[1], band=band, tag=tag,
                 n_top=top, final=final)
    nodes = tree.to_tree(coef, levels)
    passes = encode_passes(nodes, levels, top, final)
    return hdr, passes


def encode_segment(samples, bits, filt, levels, budget=0, final=0, band=0, tag=0):
    hdr, passes = prepare(samples, bits, filt, levels, final, band, tag)
    return build_stream(hdr, passes, budget)


def reconstruct(nodes, hdr):
    coef = tree.from_tree(nodes, hdr.width, hdr.levels)
    return dwt.inverse(coef, hdr.bits, FILTER_NAMES[hdr.filter], hdr.levels)


def decode_segment(stream, avail=None, complete=False, build="large", dest_stride=None):
    status, hdr, nodes, info = parse_stream(stream, avail, complete, build, dest_stride)
    if status not in (ST_OK, ST_TRUNCATED):
        return status, None, info
    return status, reconstruct(nodes, hdr), info
