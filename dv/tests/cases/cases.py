import numpy as np

ROWS = 32
NAMES = ("all_zero_coefficients", "all_zero_samples", "checkerboard", "gradient", "edges", "texture",
         "periodic64", "noise")


def _rng(name, width, bits, seed):
    return np.random.default_rng([seed, width, bits, NAMES.index(name)])


def _fit(image, bits):
    return np.clip(np.rint(image), 0, (1 << bits) - 1).astype(np.int64)


def _texture(rng, rows, width, bits):
    # a few oriented sinusoids over band-limited noise
    y, x = np.mgrid[0:rows, 0:width].astype(np.float64)
    full = (1 << bits) - 1
    image = np.zeros((rows, width))
    for _ in range(6):
        fx, fy = rng.uniform(-0.35, 0.35, 2)
        image += rng.uniform(0.02, 0.08) * full * np.sin(2 * np.pi * (fx * x + fy * y) + rng.uniform(0, 6.3))
    noise = rng.normal(0, 1, (rows, width))
    kernel = np.array([1, 4, 6, 4, 1], dtype=np.float64) / 16
    for axis in (0, 1):
        noise = np.apply_along_axis(lambda v: np.convolve(np.pad(v, 2, mode="reflect"), kernel, "valid"), axis,
                                    noise)
    image += noise * 0.06 * full
    return image + 0.5 * full


def gen(name, width, bits, seed=0):
    assert name in NAMES and width % 16 == 0 and bits in (12, 16)
    rng = _rng(name, width, bits, seed)
    full = (1 << bits) - 1
    y, x = np.mgrid[0:ROWS, 0:width].astype(np.float64)

    if name == "all_zero_coefficients":
        return np.full((ROWS, width), 1 << (bits - 1), dtype=np.int64)

    if name == "all_zero_samples":
        return np.zeros((ROWS, width), dtype=np.int64)

    if name == "checkerboard":
        phase = int(rng.integers(0, 2))
        return np.where((np.indices((ROWS, width)).sum(axis=0) + phase) % 2 == 1, full, 0).astype(np.int64)

    if name == "gradient":
        angle = rng.uniform(0, 2 * np.pi)
        span = rng.uniform(0.3, 0.9) * full
        t = (np.cos(angle) * x / width + np.sin(angle) * y / ROWS)
        curve = rng.uniform(-0.1, 0.1) * full * ((x / width - 0.5) ** 2)
        return _fit(0.5 * full + span * (t - t.mean()) + curve, bits)

    if name == "edges":
        image = np.full((ROWS, width), rng.uniform(0.2, 0.8) * full)
        for _ in range(max(2, width // 64)):
            nx, ny = rng.normal(0, 1, 2)
            cx, cy = rng.uniform(0, width), rng.uniform(0, ROWS)
            side = (x - cx) * nx + (y - cy) * ny * 4 > 0
            image = np.where(side, rng.uniform(0.05, 0.95) * full, image)
        return _fit(image + rng.normal(0, 2 ** (bits - 12), image.shape), bits)

    if name == "texture":
        return _fit(_texture(rng, ROWS, width, bits), bits)

    if name == "periodic64":
        tile = _fit(_texture(rng, ROWS, 64, bits), bits)
        return np.tile(tile, (1, -(-width // 64)))[:, :width]

    if name == "noise":
        return _fit(rng.normal(0.5 * full, 0.15 * full, (ROWS, width)), bits)


def all_cases(widths=(16, 128), bits_list=(12, 16), seed=0):
    for name in NAMES:
        for width in widths:
            for bits in bits_list:
                yield name, width, bits, gen(name, width, bits, seed)
