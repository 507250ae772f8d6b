import numpy as np

WINDOW = 32
HALF_PELS_PER_SAMPLE = 8
RANGE_X = 96
RANGE_Y = 48
PEAKS = 4
PERFECT_HEIGHT = 32768


def raised_cosine(points=WINDOW):
    n = np.arange(points, dtype=np.float64)
    return np.sin(np.pi * (n + 0.5) / points) ** 2


# separable window of the coefficients W(n), scaled by 2^-32
def window_of_table(half):
    half = np.asarray(half, dtype=np.float64)
    taper = np.concatenate([half, half[::-1]])
    return np.outer(taper, taper) / 2.0**32


# the exact 32-bit products P(x, y) = W(x) * W(y), indexed [y, x]
def product_of_table(half):
    half = np.asarray(half, dtype=np.int64)
    taper = np.concatenate([half, half[::-1]])
    return np.outer(taper, taper)


def forward(samples, window):
    samples = np.asarray(samples, dtype=np.float64)
    return np.fft.fft2((samples - samples.mean()) * window)


def normalized(spectrum):
    magnitude = np.abs(spectrum)
    safe = np.where(magnitude > 0.0, magnitude, 1.0)
    return np.where(magnitude > 0.0, spectrum / safe, 0.0)


def low_frequencies():
    near = np.zeros(WINDOW, dtype=bool)
    near[[0, 1, WINDOW - 1]] = True
    return np.outer(near, near)


# a perfect match gives 1 less the share of the nine cleared points
def phase_plane(current, previous, window=None):
    if window is None:
        window = np.outer(raised_cosine(), raised_cosine())
    cross = normalized(forward(current, window)) * np.conj(normalized(forward(previous, window)))
    cross[low_frequencies()] = 0.0
    return np.real(np.fft.ifft2(cross))


def local_maxima(plane):
    strict = ((-1, -1), (0, -1), (1, -1), (-1, 0))
    loose = ((1, 0), (-1, 1), (0, 1), (1, 1))
    peak = np.ones(plane.shape, dtype=bool)
    for dx, dy in strict:
        peak &= plane > np.roll(plane, (-dy, -dx), axis=(0, 1))
    for dx, dy in loose:
        peak &= plane >= np.roll(plane, (-dy, -dx), axis=(0, 1))
    peak &= plane * PERFECT_HEIGHT >= 0.5
    rows, cols = np.nonzero(peak)
    order = np.lexsort((rows * WINDOW + cols, -plane[rows, cols]))
    return [(int(cols[i]), int(rows[i])) for i in order]


def parabolic(left, centre, right):
    curvature = 2.0 * centre - left - right
    return 0.5 * (right - left) / curvature


def signed_position(index):
    return index - WINDOW if index >= WINDOW // 2 else index


def fit(plane, x, y):
    def at(px, py):
        return plane[py % WINDOW, px % WINDOW]

    fx = parabolic(at(x - 1, y), at(x, y), at(x + 1, y))
    fy = parabolic(at(x, y - 1), at(x, y), at(x, y + 1))
    return signed_position(x) + fx, signed_position(y) + fy


def in_range(mv_x, mv_y):
    return abs(mv_x) <= RANGE_X and abs(mv_y) <= RANGE_Y


# the highest maxima in table order, each with its range verdict
def peaks(plane, count=PEAKS):
    found = []
    for x, y in local_maxima(plane)[:count]:
        position = fit(plane, x, y)
        mv_x = -HALF_PELS_PER_SAMPLE * position[0]
        mv_y = -HALF_PELS_PER_SAMPLE * position[1]
        found.append({"x": x, "y": y, "mv_x": mv_x, "mv_y": mv_y,
                      "height": float(plane[y, x]) * PERFECT_HEIGHT,
                      "valid": in_range(mv_x, mv_y)})
    return found


def first_valid(table):
    for entry in table:
        if entry["valid"]:
            return entry
    return None
