"""Helpers shared by the NumPy checks of the C model."""

import numpy as np

MASK64 = (1 << 64) - 1


class Results:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, name, condition, detail):
        if condition:
            self.passed += 1
        else:
            self.failed += 1
            print(f"FAIL {name}: {detail}")


def sqnr_db(image, reference):
    return 10 * np.log10(np.sum(np.abs(reference) ** 2) / np.sum(np.abs(image - reference) ** 2))


def load_complex(path, shape):
    data = np.fromfile(path, dtype="<f8")
    return (data[0::2] + 1j * data[1::2]).reshape(shape)


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value
