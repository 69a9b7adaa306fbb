"""Hex file helpers."""

import numpy as np

_HEX = np.frombuffer(b"0123456789abcdef", dtype=np.uint8)


def hex_words(values, digits):
    """Format unsigned integers as fixed-width lowercase hex, one column each."""
    values = np.asarray(values, dtype=np.uint64)
    shifts = np.arange(digits - 1, -1, -1, dtype=np.uint64) * np.uint64(4)
    nibbles = (values[..., None] >> shifts) & np.uint64(15)
    return _HEX[nibbles.astype(np.intp)]


def write_adc_hex(path, samples):
    """Write int16 samples (n, 4) as one 64-bit word per line, branch 0 low."""
    words = np.zeros(samples.shape[0], dtype=np.uint64)
    for branch in range(samples.shape[1]):
        part = samples[:, branch].astype(np.int64) & 0xFFFF
        words |= part.astype(np.uint64) << np.uint64(16 * branch)
    text = hex_words(words, 16)
    newline = np.full((text.shape[0], 1), ord("\n"), dtype=np.uint8)
    with open(path, "wb") as handle:
        handle.write(np.hstack([text, newline]).tobytes())


def write_cells_hex(path, cells):
    """Write complex cells as `IIII QQQQ` in Q3.12."""
    real = np.clip(np.round(cells.real * 4096), -32768, 32767).astype(np.int64) & 0xFFFF
    imag = np.clip(np.round(cells.imag * 4096), -32768, 32767).astype(np.int64) & 0xFFFF
    left = hex_words(real, 4)
    right = hex_words(imag, 4)
    space = np.full((left.shape[0], 1), ord(" "), dtype=np.uint8)
    newline = np.full((left.shape[0], 1), ord("\n"), dtype=np.uint8)
    with open(path, "wb") as handle:
        handle.write(np.hstack([left, space, right, newline]).tobytes())


def to_signed(values, bits):
    values = np.asarray(values, dtype=np.int64)
    return np.where(values >= 1 << (bits - 1), values - (1 << bits), values)


def read_adc_hex(path):
    raw = np.loadtxt(path, dtype=str)
    words = np.array([int(w, 16) for w in np.atleast_1d(raw)], dtype=np.uint64)
    lanes = [(words >> np.uint64(16 * b)) & np.uint64(0xFFFF) for b in range(4)]
    return to_signed(np.stack(lanes, axis=1).astype(np.int64), 16).astype(np.int16)


def read_cells_hex(path):
    """Read `IIII QQQQ` lines back to complex values."""
    data = np.fromfile(path, dtype=np.uint8).reshape(-1, 10)
    digits = data[:, [0, 1, 2, 3, 5, 6, 7, 8]].astype(np.int64)
    digits = np.where(digits >= ord("a"), digits - ord("a") + 10,
                      np.where(digits >= ord("A"), digits - ord("A") + 10, digits - ord("0")))
    weights = np.array([4096, 256, 16, 1])
    real = to_signed(digits[:, :4] @ weights, 16)
    imag = to_signed(digits[:, 4:] @ weights, 16)
    return (real + 1j * imag) / 4096.0
