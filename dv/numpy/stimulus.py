import numpy as np

WINDOW = 32
DECIMATION = 4
WINDOW_PIXELS = WINDOW * DECIMATION
SAMPLE_MAX = 4095
DEC_MAX = 16 * SAMPLE_MAX

CLASSES = ("random", "impulse", "constant", "full_scale", "low_level", "textured")


# periodic 1/f texture, moved by any real offset through its spectrum
class Texture:

    def __init__(self, rng, size=256, mean=2048.0, deviation=600.0, slope=1.0):
        fy = np.fft.fftfreq(size)[:, None]
        fx = np.fft.fftfreq(size)[None, :]
        radius = np.hypot(fx, fy)
        shape = np.where(radius > 0.0, np.maximum(radius, 1.0 / size) ** -slope, 0.0)
        shape *= np.exp(-((radius / 0.35) ** 4))
        field = np.real(np.fft.ifft2(shape * (rng.normal(size=(size, size)) +
                                              1j * rng.normal(size=(size, size)))))
        field *= deviation / field.std()
        self.spectrum = np.fft.fft2(field)
        self.fx = fx
        self.fy = fy
        self.mean = mean

    def picture(self, shift):
        ramp = np.exp(-2j * np.pi * (self.fx * shift[0] + self.fy * shift[1]))
        field = np.real(np.fft.ifft2(self.spectrum * ramp))
        return self.mean + field[:WINDOW_PIXELS, :WINDOW_PIXELS]


def to_codes(picture):
    return np.clip(np.rint(picture), 0, SAMPLE_MAX).astype(np.int64)


def decimate(pixels):
    rows, cols = pixels.shape
    boxes = pixels.reshape(rows // DECIMATION, DECIMATION, cols // DECIMATION, DECIMATION)
    return boxes.sum(axis=(1, 3)).astype(np.int64)


def textured_window(texture, rng, shift=(0.0, 0.0), sigma=0.0):
    picture = texture.picture(shift)
    if sigma > 0.0:
        picture = picture + rng.normal(0.0, sigma, picture.shape)
    return decimate(to_codes(picture))


def window(kind, rng):
    shape = (WINDOW, WINDOW)
    y, x = np.mgrid[0:WINDOW, 0:WINDOW]
    if kind == "random":
        return rng.integers(0, DEC_MAX + 1, shape)
    if kind == "impulse":
        samples = np.zeros(shape, dtype=np.int64)
        samples[rng.integers(0, WINDOW), rng.integers(0, WINDOW)] = rng.integers(1, DEC_MAX + 1)
        return samples
    if kind == "constant":
        return np.full(shape, rng.integers(0, DEC_MAX + 1), dtype=np.int64)
    if kind == "full_scale":
        style = rng.integers(0, 4)
        if style == 0:
            return np.where((x + y) % 2 == 0, DEC_MAX, 0).astype(np.int64)
        if style == 1:
            return DEC_MAX * rng.integers(0, 2, shape)
        if style == 2:
            edge = rng.integers(1, WINDOW)
            return np.where((x if rng.integers(0, 2) else y) < edge, DEC_MAX, 0).astype(np.int64)
        cycles = rng.integers(1, WINDOW // 2, 2)
        wave = np.cos(2.0 * np.pi * (cycles[0] * x + cycles[1] * y) / WINDOW)
        return np.rint(DEC_MAX * (0.5 + 0.5 * wave)).astype(np.int64)
    if kind == "low_level":
        base = rng.integers(0, DEC_MAX - 64) if rng.integers(0, 2) else 0
        return base + rng.integers(0, rng.integers(2, 65), shape)
    if kind == "textured":
        texture = Texture(rng, mean=rng.uniform(500.0, 3500.0),
                          deviation=rng.uniform(50.0, 1200.0))
        return textured_window(texture, rng, sigma=rng.choice([0.0, 8.0, 32.0]))
    raise ValueError(kind)


def windows(kind, count, seed):
    rng = np.random.default_rng(seed)
    return [window(kind, rng) for _ in range(count)]


def impulse_sweep(amplitude):
    for index in range(WINDOW * WINDOW):
        samples = np.zeros(WINDOW * WINDOW, dtype=np.int64)
        samples[index] = amplitude
        yield samples.reshape(WINDOW, WINDOW)


# content moves by shift pixels from the previous window to the current one
def shifted_pair(rng, shift, sigma):
    texture = Texture(rng)
    previous = textured_window(texture, rng, (0.0, 0.0), sigma)
    current = textured_window(texture, rng, shift, sigma)
    return previous, current
