#!/usr/bin/env python3
"""Check the CS float64 path of the C model against a NumPy run of the chain."""

import pathlib
import sys

import numpy as np

from check_common import MASK64, Results, load_complex, signed, sqnr_db

SCENES = ("squint", "ambiguous")


def read_info(directory):
    info = {}
    for line in (directory / "scene.txt").read_text().splitlines():
        key, value = line.split()
        info[key] = float(value) if "." in value else int(value)
    return info


def pair(info, word):
    return info[f"geo{word}"] | (info[f"geo{word + 1}"] << 32)


class Geometry:
    """The CS phases from the geometry words, in float64."""

    def __init__(self, info):
        self.cells = info["cells"]
        self.pulses = info["pulses"]
        self.chirp = info["chirp"]
        self.valid = info["valid"]
        self.rate = signed(pair(info, 0), 64) / 2.0**64
        self.beta = info["geo2"] / 2.0**32
        self.centroid = signed(info["geo3"], 32)
        self.ambiguity = signed(info["geo4"] & 0xFF, 8)
        self.phase0 = pair(info, 5) / 2.0**32
        self.phase1 = pair(info, 7) / 2.0**32
        self.cell0 = pair(info, 9) / 2.0**32
        self.eref = pair(info, 11) / 2.0**64
        self.sref = pair(info, 13) / 2.0**64
        self.reference = pair(info, 15) / 2.0**32
        self.g = signed(pair(info, 17), 64) / 2.0**48
        self.w = signed(pair(info, 19), 64) / 2.0**48

    def bin(self, k):
        """Doppler frequency in PRF and window entry of FFT bin k."""
        log2_np = self.pulses.bit_length() - 1
        shift = 32 - log2_np
        low = ((self.centroid + (1 << shift) - 1) >> shift) - self.pulses // 2
        index = (k - low) % self.pulses
        return (self.ambiguity * self.pulses + low + index) / self.pulses, index

    def phases(self, k):
        """Continuous form of the three phases, in cycles."""
        nu, index = self.bin(k)
        x = (self.beta * nu) ** 2
        d = np.sqrt(1.0 - x)
        d_ref = 1.0 - self.eref
        y = self.g * x / d**3
        rate_m = self.rate / (1.0 - y)
        alpha = d_ref / d - 1.0
        n_ref = self.reference / d - self.cell0 + self.chirp / 2
        r_0 = self.reference / d_ref - self.cell0
        n = np.arange(self.cells, dtype=float)
        phi1 = rate_m * alpha * (n - n_ref) ** 2
        f = np.fft.fftfreq(self.cells)
        phi2 = (self.w * (1.0 - y) * d / d_ref * f**2
                + (self.reference * (1.0 / d - 1.0 / d_ref) + self.chirp / 2) * f)
        r = np.arange(self.valid, dtype=float)
        # the azimuth filter phase is large, so its fraction is taken in parts
        azimuth = (self.phase0 * d * d_ref) % 1.0 + (r * (self.phase1 * d * d_ref)) % 1.0
        phi3 = azimuth - rate_m * alpha * (d_ref / d) * (r - r_0) ** 2
        return index, phi1, phi2, phi3


def phasor(phase):
    return np.exp(2j * np.pi * np.mod(phase, 1.0))


def seed_checks(geometry, seeds, results, name):
    worst = 0.0
    points = (0, 1, 2, 17, geometry.cells // 2 - 1, geometry.cells - 1)
    for k in range(0, geometry.pulses, max(1, geometry.pulses // 64)):
        row = [int(v) for v in seeds[k]]
        index, phi1, phi2, phi3 = geometry.phases(k)
        if row[1] != index:
            results.check(f"{name} window index", False, f"bin {k}: {row[1]} != {index}")
            return
        runs = ((row[2:5], phi1, 0, points), (row[5:8], phi2, 0, points[:5]),
                (row[8:11], phi2, geometry.cells // 2, points[:5]),
                (row[11:14], phi3, 0, (0, 1, geometry.valid - 1)))
        for (phase, step, accel), reference, first, where in runs:
            for n in where:
                value = (phase + n * step + n * (n - 1) // 2 * accel) & MASK64
                error = (value / 2.0**64 - reference[first + n] + 0.5) % 1.0 - 0.5
                worst = max(worst, abs(error))
    results.check(f"{name} phase seeds against the closed form", worst < 1e-8, f"{worst:.3g} cycle")


def chain(geometry, raw, range_table, azimuth_table, start):
    data = (raw & 0xFFFF).astype(np.int16) + 1j * (raw >> 16).astype(np.int16)
    aux = np.fft.fft(data.reshape(geometry.pulses, geometry.cells), axis=0)
    window = range_table[(np.arange(geometry.cells) + geometry.cells // 2) % geometry.cells]
    work = np.empty((geometry.pulses, geometry.valid), dtype=complex)
    for k in range(geometry.pulses):
        index, phi1, phi2, phi3 = geometry.phases(k)
        line = np.fft.fft(aux[k] * phasor(phi1))
        line = np.fft.ifft(line * window * phasor(phi2))
        work[k] = line[: geometry.valid] * azimuth_table[index] * phasor(phi3)
    image = np.fft.ifft(work, axis=0).T
    order = (start.first + np.arange(start.samples)) % geometry.pulses
    return aux, image[:, order]


class Trim:
    def __init__(self, first, samples):
        self.first = first
        self.samples = samples


def scene_checks(directory, results):
    name = directory.name
    info = read_info(directory)
    geometry = Geometry(info)
    raw = np.fromfile(directory / "raw.bin", dtype="<u4")
    range_table = np.fromfile(directory / "rtable.bin", dtype="<f4").astype(float)
    azimuth_table = np.fromfile(directory / "atable.bin", dtype="<f4").astype(float)
    seeds = np.fromfile(directory / "seeds.bin", dtype="<u8").reshape(geometry.pulses, 14)
    model_aux = load_complex(directory / "aux_f64.bin", (geometry.pulses, geometry.cells))
    model_image = load_complex(directory / "image_f64.bin", (geometry.valid, info["samples"]))

    seed_checks(geometry, seeds, results, name)

    # Lag-one sums of S1, exact in 64-bit integers
    i = (raw & 0xFFFF).astype(np.int16).astype(np.int64).reshape(geometry.pulses, geometry.cells)
    q = (raw >> 16).astype(np.int16).astype(np.int64).reshape(geometry.pulses, geometry.cells)
    real = (i[1:] * i[:-1] + q[1:] * q[:-1]).sum(axis=0).reshape(-1, 64).sum(axis=1)
    imag = (q[1:] * i[:-1] - i[1:] * q[:-1]).sum(axis=0).reshape(-1, 64).sum(axis=1)
    dce = np.fromfile(directory / "dce.bin", dtype="<i8").reshape(-1, 2)
    results.check(f"{name} S1 correlation sums", np.array_equal(dce[:, 0], real) and np.array_equal(dce[:, 1], imag),
                  f"first block {dce[0].tolist()} against {[int(real[0]), int(imag[0])]}")
    aux, image = chain(geometry, raw, range_table, azimuth_table,
                       Trim(info["azimuth_start"], info["samples"]))

    aux_sqnr = sqnr_db(model_aux, aux)
    image_sqnr = sqnr_db(model_image, image)
    results.check(f"{name} S1 aux against NumPy", aux_sqnr >= 250.0, f"{aux_sqnr:.1f} dB")
    results.check(f"{name} image against NumPy", image_sqnr >= 140.0, f"{image_sqnr:.1f} dB")

    # The NumPy image focuses the first target where the scene put it
    cell, sample = info["target_cell"], info["target_sample"]
    patch = np.abs(image[cell - 4 : cell + 5, sample - 4 : sample + 5])
    peak = np.unravel_index(np.argmax(patch), patch.shape)
    results.check(f"{name} NumPy peak at the target", peak == (4, 4), f"offset {peak[0] - 4}, {peak[1] - 4}")
    print(f"{name}: S1 {aux_sqnr:.1f} dB, image {image_sqnr:.1f} dB against NumPy")


def main():
    build = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else "build/model")
    results = Results()
    for scene in SCENES:
        directory = build / f"cs-{scene}"
        if not (directory / "scene.txt").exists():
            results.check(f"{scene} files", False, f"{directory} missing")
            continue
        scene_checks(directory, results)
    print(f"{results.passed} passed, {results.failed} failed")
    return 1 if results.failed else 0


if __name__ == "__main__":
    sys.exit(main())
