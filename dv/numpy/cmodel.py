import ctypes

import numpy as np

PLANE = 1024
PEAKS = 4


class Point(ctypes.Structure):
    _fields_ = [("re", ctypes.c_int32), ("im", ctypes.c_int32)]


class Peak(ctypes.Structure):
    _fields_ = [(name, ctypes.c_int) for name in ("valid", "mv_x", "mv_y")] + [
        ("height", ctypes.c_uint)] + [(name, ctypes.c_int) for name in ("x", "y", "fx", "fy")]


class Peaks(ctypes.Structure):
    _fields_ = [("found", ctypes.c_int), ("zero_pass", ctypes.c_int),
                ("zero_height", ctypes.c_uint), ("peak", Peak * PEAKS)]


class Trace(ctypes.Structure):
    _fields_ = [("l0", ctypes.c_int), ("l1", ctypes.c_int), ("l3", ctypes.c_int)] + [
        (name, Point * PLANE) for name in ("input", "rows", "spectrum", "cross", "columns", "plane")]


def complex_plane(points):
    raw = np.ctypeslib.as_array(points).view(np.int32).reshape(32, 32, 2).astype(np.float64)
    return raw[..., 0] + 1j * raw[..., 1]


def unpack_words(words):
    words = np.asarray(words, dtype=np.uint32)
    re = (words & 0xFFFF).astype(np.uint16).view(np.int16).astype(np.float64)
    im = (words >> 16).astype(np.uint16).view(np.int16).astype(np.float64)
    return (re + 1j * im).reshape(32, 32)


class Model:
    def __init__(self, path):
        self.lib = ctypes.CDLL(path)
        self.lib.tsh_corr_window.restype = None
        self.lib.tsh_corr_window.argtypes = [
            ctypes.POINTER(ctypes.c_uint16), ctypes.POINTER(ctypes.c_uint32), ctypes.c_int,
            ctypes.POINTER(ctypes.c_uint32), ctypes.POINTER(Peaks), ctypes.POINTER(Trace)]
        self.lib.tsh_corr_peaks.restype = None
        self.lib.tsh_corr_peaks.argtypes = [ctypes.POINTER(Point), ctypes.c_int, ctypes.c_int,
                                            ctypes.POINTER(Peaks)]
        self.lib.tsh_fft_largest_internal.restype = ctypes.c_int32
        self.lib.tsh_fft_largest_internal.argtypes = [ctypes.c_int]

    def table(self, name, length):
        return np.array((ctypes.c_int32 * length).in_dll(self.lib, name)[:], dtype=np.int64)

    def largest_internal(self):
        return int(self.lib.tsh_fft_largest_internal(1))

    def peaks(self, plane, shift, peak_frac):
        points = (Point * PLANE)()
        for index, value in enumerate(np.asarray(plane, dtype=np.int64).reshape(PLANE)):
            points[index].re = int(value)
        peaks = Peaks()
        self.lib.tsh_corr_peaks(points, shift, peak_frac, ctypes.byref(peaks))
        return peaks

    def window(self, samples, previous=None, peak_frac=0):
        samples = np.ascontiguousarray(np.asarray(samples).reshape(PLANE), dtype=np.uint16)
        spectrum = np.zeros(PLANE, dtype=np.uint32)
        peaks = Peaks()
        trace = Trace()
        previous_pointer = None
        if previous is not None:
            previous = np.ascontiguousarray(previous, dtype=np.uint32)
            previous_pointer = previous.ctypes.data_as(ctypes.POINTER(ctypes.c_uint32))
        self.lib.tsh_corr_window(samples.ctypes.data_as(ctypes.POINTER(ctypes.c_uint16)),
                                 previous_pointer, peak_frac,
                                 spectrum.ctypes.data_as(ctypes.POINTER(ctypes.c_uint32)),
                                 ctypes.byref(peaks), ctypes.byref(trace))
        return spectrum, peaks, trace
