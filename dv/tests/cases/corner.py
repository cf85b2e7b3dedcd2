import numpy as np

ROWS = 32
NAMES = ("full_scale_noise", "full_scale_checkerboard", "point_target", "sparse_blocks")


def gen(name, width, bits, seed=0):
    assert name in NAMES and width % 16 == 0 and bits in (12, 16)
    rng = np.random.default_rng([seed, width, bits, NAMES.index(name), 7])
    full = (1 << bits) - 1

    if name == "full_scale_noise":
        return rng.integers(0, full + 1, (ROWS, width), dtype=np.int64)

    if name == "full_scale_checkerboard":
        phase = int(rng.integers(0, 2))
        return np.where((np.indices((ROWS, width)).sum(axis=0) + phase) % 2 == 1, full, 0).astype(np.int64)

    # one bright pixel on a flat mid-scale background
    if name == "point_target":
        image = np.full((ROWS, width), 1 << (bits - 1), dtype=np.int64)
        image[int(rng.integers(0, ROWS)), int(rng.integers(0, width))] = full
        return image

    # a few 16 by 16 patches of noise on a flat background, so most blocks stay empty
    if name == "sparse_blocks":
        image = np.full((ROWS, width), 1 << (bits - 1), dtype=np.int64)
        for _ in range(max(1, width // 128)):
            row = 16 * int(rng.integers(0, 2))
            col = 16 * int(rng.integers(0, width // 16))
            image[row:row + 16, col:col + 16] = rng.integers(0, full + 1, (16, 16))
        return image
