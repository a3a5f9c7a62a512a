#!/usr/bin/env python3
"""Check the float64 path of the C model against a NumPy run of the same chain."""

import math
import pathlib
import re
import subprocess
import sys

import mpmath
import numpy as np

from check_common import MASK64, Results, load_complex, signed, sqnr_db

ROOT = pathlib.Path(__file__).resolve().parent
TOLERANCE = 1e-9


def relative_error(model, reference):
    return np.linalg.norm(model - reference) / np.linalg.norm(reference)


def words_to_float(words):
    return np.asarray(words, dtype="<u4").view("<f4").astype(float)


# Sincos in Python integers


def sincos_tables():
    text = (ROOT / "lip_sincos_table.h").read_text()
    tables = {}
    for name in ("lip_sc_cos", "lip_sc_sin"):
        body = text.split(name)[1].split("};")[0]
        tables[name] = [int(w, 16) for w in re.findall(r"0x([0-9A-F]+)ull", body)]
    return tables["lip_sc_cos"], tables["lip_sc_sin"]


SC_COS, SC_SIN = sincos_tables()
SC_ANGLE = 6908435304715
SC_THIRD = 0x55555555


def fixed_to_binary32(value):
    if value == 0:
        return 0
    top = value.bit_length() - 1
    shift = top - 23
    if shift <= 0:
        significand = value << -shift
    else:
        significand = value >> shift
        rest = value & ((1 << shift) - 1)
        half = 1 << (shift - 1)
        if rest > half or (rest == half and significand & 1):
            significand += 1
        if significand == 1 << 24:
            significand >>= 1
            top += 1
    return ((top - 62 + 127) << 23) | (significand & 0x7FFFFF)


def sincos(phase):
    octant = phase >> 29
    f = phase & 0x1FFFFFFF
    t = (1 << 29) - f if octant & 1 else f
    k = t >> 20
    e = t & 0xFFFFF
    angle = e * SC_ANGLE
    u = angle >> 10
    v = angle >> 32
    half = (v * v) >> 19
    cube = (((half * SC_THIRD) >> 32) * v) >> 40
    sin_e = u - cube
    c, s = SC_COS[k], SC_SIN[k]
    ys = fixed_to_binary32((s << 22) - ((s * half) >> 40) + ((c * sin_e) >> 40))
    yc = fixed_to_binary32((c << 22) - ((c * half) >> 40) - ((s * sin_e) >> 40))

    def neg(word):
        return word ^ 0x80000000 if word else word

    return [
        (yc, ys),
        (ys, yc),
        (neg(ys), yc),
        (neg(yc), ys),
        (neg(yc), neg(ys)),
        (neg(ys), neg(yc)),
        (ys, neg(yc)),
        (yc, neg(ys)),
    ][octant]


# Interpolation table


def interpolation_words():
    text = (ROOT / "lip_interp_table.h").read_text()
    body = text.split("lip_interp_coef")[1].split("};")[0]
    words = [int(w, 16) for w in re.findall(r"0x([0-9A-F]+)u", body)]
    return np.array(words, dtype=np.uint32).reshape(64, 8)


def binary32_nearest(value):
    """Correctly rounded binary32 word of a normal mpmath value, ties to even."""
    if value == 0:
        return 0
    sign = 0x80000000 if value < 0 else 0
    magnitude = abs(value)
    exponent = int(mpmath.floor(mpmath.log(magnitude, 2)))
    if mpmath.ldexp(1, exponent) > magnitude:
        exponent -= 1
    elif mpmath.ldexp(1, exponent + 1) <= magnitude:
        exponent += 1
    scaled = mpmath.ldexp(magnitude, 23 - exponent)
    significand = int(mpmath.floor(scaled))
    rest = scaled - significand
    if rest > 0.5 or (rest == 0.5 and significand & 1):
        significand += 1
    if significand == 1 << 24:
        significand >>= 1
        exponent += 1
    return sign | (exponent + 127) << 23 | (significand & 0x7FFFFF)


def interpolation_table_checks(words, results):
    """Every table word against the Kaiser-windowed sinc, from 60 digits."""
    mpmath.mp.dps = 60
    beta = mpmath.mpf(5) / 2
    scale = mpmath.besseli(0, beta)
    mismatches = 0
    for phase in range(64):
        weights = []
        for tap in range(8):
            distance = tap - 3 - mpmath.mpf(phase) / 64
            # mpmath leaves sin(pi d) a little off zero at whole cells
            if phase == 0:
                sinc = mpmath.mpf(1 if distance == 0 else 0)
            else:
                sinc = mpmath.sin(mpmath.pi * distance) / (mpmath.pi * distance)
            taper = mpmath.besseli(0, beta * mpmath.sqrt(1 - (distance / 4) ** 2)) / scale
            weights.append(sinc * taper)
        total = mpmath.fsum(weights)
        expected = [binary32_nearest(weight / total) for weight in weights]
        mismatches += sum(int(w) != e for w, e in zip(words[phase], expected))
    results.check("interpolation table from the windowed sinc", mismatches == 0, mismatches)


# Geometry engine, in Python integers


def geometry_engine(geo, log2_np, bin_index):
    pulses = 1 << log2_np
    centroid = signed(geo[3], 32)
    ambiguity = signed(geo[4] & 0xFF, 8)
    low = ((centroid + (1 << (32 - log2_np)) - 1) >> (32 - log2_np)) - pulses // 2
    index = (bin_index - low) % pulses
    n = ambiguity * pulses + low + index
    b = ((geo[2] * abs(n)) << (32 - log2_np)) & MASK64
    x = (b * b) >> 64
    d = math.isqrt(((1 << 64) - x) << 64)
    e = (x << 64) // ((1 << 64) + d)
    s = min((e << 64) // d, MASK64)
    phase0 = geo[5] | geo[6] << 32
    phase1 = geo[7] | geo[8] << 32
    cell0 = geo[9] | geo[10] << 32
    return {
        "frequency": n,
        "index": index,
        "x": x,
        "d": d,
        "e": e,
        "s": s,
        "f0": ((phase0 * d) >> 32) & MASK64,
        "f1": ((phase1 * d) >> 32) & MASK64,
        "h0": (cell0 * s) >> 32,
    }


def numpy_fft_checks(program, directory, results):
    """lip_fft_f64 against numpy.fft through the model's own test program."""
    directory.mkdir(parents=True, exist_ok=True)
    command = [program, "--dump-fft", str(directory)]
    output = subprocess.run(command, capture_output=True, check=True, text=True).stdout
    for line in output.splitlines():
        fields = line.split()
        log2n, inverse, path = int(fields[0]), int(fields[1]), fields[2]
        data = np.fromfile(path, dtype="<f8")
        n = 1 << log2n
        x = data[: 2 * n : 2] + 1j * data[1 : 2 * n : 2]
        y = data[2 * n :: 2] + 1j * data[2 * n + 1 :: 2]
        reference = np.fft.ifft(x) if inverse else np.fft.fft(x)
        error = relative_error(y, reference)
        results.check(f"fft_f64 {n} {'inverse' if inverse else 'forward'} against numpy", error < 1e-13, error)


def sincos_model_checks(program, directory, results):
    """lip_sincos of the C model against the Python integer version, bit for bit."""
    command = [program, "--dump-sincos", str(directory)]
    path = subprocess.run(command, capture_output=True, check=True, text=True).stdout.strip()
    records = np.fromfile(path, dtype="<u4").reshape(-1, 3)
    mismatches = sum(1 for phase, c, s in records if sincos(int(phase)) != (int(c), int(s)))
    results.check(f"lip_sincos bit-true on {len(records)} phases", mismatches == 0, mismatches)


def sincos_checks(results):
    """Python sincos against the exact value, at most 1 ulp."""
    rng = np.random.default_rng(11)
    phases = [int(p) for p in rng.integers(0, 1 << 32, 20000, dtype=np.uint64)]
    phases += [k << 20 for k in range(4096)]
    mpmath.mp.dps = 30
    worst = 0.0
    for phase in phases:
        pair = sincos(phase)
        values = words_to_float(list(pair))
        angle = 2 * mpmath.pi * phase / 2**32
        for value, exact in zip(values, (mpmath.cos(angle), mpmath.sin(angle))):
            # mpmath gives about 1e-31 where the exact value is zero
            if abs(exact) < 1e-20:
                error = 0.0 if value == 0 else math.inf
            else:
                ulp = mpmath.ldexp(1, int(mpmath.floor(mpmath.log(abs(exact), 2))) - 23)
                error = float(abs(value - exact) / ulp)
            worst = max(worst, error)
    print(f"sincos: worst error {worst:.3f} ulp over {len(phases)} phases")
    results.check("sincos within 1 ulp", worst <= 1.0, worst)
    results.check("sincos quarter cycle", sincos(0x40000000) == (0, 0x3F800000), sincos(0x40000000))


def phase_checks(directory, info, results):
    """Chirp phasors and per-bin engine values of the C model, bit for bit."""
    geo = [int(info[f"geo{i}"]) for i in range(16)]
    chirp = int(info["chirp"])
    pulses = int(info["pulses"])
    a = geo[0] | geo[1] << 32
    words = np.fromfile(directory / "chirp.bin", dtype="<u4")
    expected = []
    for n in range(chirp):
        phase = (a * (n - chirp // 2) ** 2) & MASK64
        expected += sincos(phase >> 32)
    mismatches = int(np.count_nonzero(words != np.array(expected, dtype=np.uint32)))
    results.check(f"{directory.name} chirp phasors", mismatches == 0, mismatches)

    bins = np.fromfile(directory / "bins.bin", dtype="<u8").reshape(pulses, 12)
    log2_np = pulses.bit_length() - 1
    mismatches = 0
    engine = []
    for k in range(pulses):
        value = geometry_engine(geo, log2_np, k)
        engine.append(value)
        row = [int(w) for w in bins[k]]
        model = {
            "frequency": signed(row[0], 64),
            "index": row[1],
            "x": row[2],
            "d": row[3] | row[4] << 64,
            "e": row[5],
            "s": row[6],
            "f0": row[7],
            "f1": row[8],
            "h0": row[9] | row[10] << 64,
        }
        if model != value or row[11] != value["s"]:
            if mismatches == 0:
                print(f"first engine mismatch at bin {k}: model {model}, python {value}")
            mismatches += 1
    results.check(f"{directory.name} geometry engine", mismatches == 0, mismatches)
    return engine


def rcmc_numpy(azimuth, engine, taps):
    """Resamples every Doppler-bin column at the shifts of the integer engine."""
    valid = azimuth.shape[0]
    limit = 64 << 64
    shifted = np.empty_like(azimuth)
    saturated = 0
    window = np.arange(valid)[:, None] + np.arange(8)[None, :]
    for k, value in enumerate(engine):
        shifts = [value["h0"] + r * value["s"] for r in range(valid)]
        saturated += max(shifts) > limit
        shifts = [min(shift, limit) for shift in shifts]
        offset = np.array([shift >> 64 for shift in shifts])
        phase = np.array([(shift >> 58) & 63 for shift in shifts])
        # Input cell i sits at index i + 3, with zeros past either end
        line = np.concatenate([np.zeros(3), azimuth[:, k], np.zeros(68)])
        shifted[:, k] = np.sum(taps[phase] * line[window + offset[:, None]], axis=1)
    return shifted, saturated


def cut_measure(line, peak, length=64, upsample=32):
    """Position, PSLR, ISLR and 3 dB width of one cut, by zero-padded FFT interpolation."""
    cut = line[peak - length // 2 : peak + length // 2]
    lag = np.sum(cut[1:] * np.conj(cut[:-1]))
    centre = int(np.floor(np.angle(lag) / (2 * np.pi) * length + 0.5))
    ramp = np.exp(-2j * np.pi * centre * np.arange(length) / length)
    spectrum = np.fft.fft(cut * ramp)
    padded = np.zeros(length * upsample, dtype=complex)
    half = length // 2
    padded[:half] = spectrum[:half]
    padded[-half:] = spectrum[half:]
    power = np.abs(np.fft.ifft(padded) * upsample) ** 2
    quarter = length * upsample // 4
    top = quarter + int(np.argmax(power[quarter : 3 * quarter]))
    left = top
    while left > 0 and power[left - 1] < power[left]:
        left -= 1
    right = top
    while right < power.size - 1 and power[right + 1] < power[right]:
        right += 1
    index = np.arange(power.size)
    near = np.abs(index - top) <= 16 * upsample
    main = near & (index > left) & (index < right)
    side = near & ~main
    before, here, after = power[top - 1], power[top], power[top + 1]
    curve = before - 2 * here + after
    offset = 0.5 * (before - after) / curve if curve < 0 else 0.0
    position = peak - half + (top + offset) / upsample
    pslr = 10 * np.log10(power[side].max() / power[top])
    islr = 10 * np.log10(power[side].sum() / power[main].sum())
    half_power = power[top] / 2
    low = top
    while power[low] > half_power:
        low -= 1
    high = top
    while power[high] > half_power:
        high += 1
    low += (half_power - power[low]) / (power[low + 1] - power[low])
    high -= (half_power - power[high]) / (power[high - 1] - power[high])
    return position, pslr, islr, (high - low) / upsample


def chain_checks(program, build, name, results):
    directory = build / f"check-{name}"
    directory.mkdir(parents=True, exist_ok=True)
    subprocess.run([program, str(build), name], check=True)
    info = {}
    for line in (directory / "scene.txt").read_text().splitlines():
        key, value = line.split()
        info[key] = float(value)
    cells, pulses = int(info["cells"]), int(info["pulses"])
    chirp, valid, samples = int(info["chirp"]), int(info["valid"]), int(info["samples"])
    start = int(info["azimuth_start"])
    engine = phase_checks(directory, info, results)

    raw = np.fromfile(directory / "raw.bin", dtype="<u4").reshape(pulses, cells)
    in_phase = (raw & 0xFFFF).astype(np.uint16).view(np.int16).astype(float)
    quadrature = (raw >> 16).astype(np.uint16).view(np.int16).astype(float)
    echo = in_phase + 1j * quadrature
    table = words_to_float(np.fromfile(directory / "rtable.bin", dtype="<u4"))
    window = words_to_float(np.fromfile(directory / "atable.bin", dtype="<u4"))

    # Reference line, generated or replica
    reference = np.zeros(cells, dtype=complex)
    if info["replica"]:
        reference[:chirp] = table[0::2] + 1j * table[1::2]
    else:
        geo = [int(info[f"geo{i}"]) for i in range(16)]
        a = geo[0] | geo[1] << 32
        phases = np.array([((a * (n - chirp // 2) ** 2) & MASK64) / 2.0**64 for n in range(chirp)])
        reference[:chirp] = table * np.exp(2j * np.pi * phases)

    # NumPy chain
    spectrum = np.conj(np.fft.fft(reference))
    compressed = np.fft.ifft(np.fft.fft(echo, axis=1) * spectrum, axis=1)[:, :valid].T
    azimuth = np.fft.fft(compressed, axis=1)
    taps = words_to_float(interpolation_words().ravel()).reshape(64, 8)
    shifted, saturated = rcmc_numpy(azimuth, engine, taps)
    largest = max(value["h0"] + (valid - 1) * value["s"] for value in engine) / 2.0**64
    print(f"{name}: largest RCMC shift {largest:.2f} cells")
    cell = np.arange(valid, dtype=object)
    filter_phasors = np.empty_like(azimuth)
    for k, value in enumerate(engine):
        phase = np.array([((value["f0"] + r * value["f1"]) & MASK64) / 2.0**64 for r in cell])
        filter_phasors[:, k] = window[value["index"]] * np.exp(2j * np.pi * phase)
    filtered = shifted * filter_phasors
    trim = (start + np.arange(samples)) % pulses
    image = np.fft.ifft(filtered, axis=1)[:, trim]

    # The same chain without RCMC, only to show what RCMC gains
    unshifted = np.fft.ifft(azimuth * filter_phasors, axis=1)[:, trim]

    stages = [
        ("pass A", "range", compressed, pulses),
        ("pass B", "azimuth", azimuth, pulses),
        ("pass C", "filter", filtered, pulses),
        ("pass D", "image", image, samples),
    ]
    for label, stem, expected, length in stages:
        model = load_complex(directory / f"{stem}_f64.bin", (valid, length))
        bit_true = load_complex(directory / f"{stem}_bt.bin", (valid, length))
        error = relative_error(model, expected)
        results.check(f"{name} {label} float64 against numpy", error < TOLERANCE, error)
        sqnr = sqnr_db(bit_true, model)
        results.check(f"{name} {label} bit-true SQNR", sqnr > 110.0, sqnr)
        print(f"{name} {label}: float64 relative error {error:.2e}, bit-true SQNR {sqnr:.1f} dB")
    results.check(f"{name} slot status", info["slot_bad"] == 0, info["slot_bad"])
    results.check(f"{name} no shift saturation", info["shift_saturated"] == 0, info["shift_saturated"])
    results.check(f"{name} saturated lines", info["shift_saturated_lines"] == saturated, info["shift_saturated_lines"])

    # Point response, NumPy measure against the C measure of the same image
    target_cell, target_sample = int(info["target_cell"]), int(info["target_sample"])
    measures = point_measures(image, target_cell, target_sample, name, True)
    for axis in ("range", "azimuth"):
        position, pslr, islr = (measures[axis][key] for key in ("position", "pslr", "islr"))
        results.check(f"{name} {axis} position", abs(position - info[f"{axis}_position_f64"]) < 0.02, position)
        results.check(f"{name} {axis} PSLR", abs(pslr - info[f"{axis}_pslr_f64"]) < 0.05, pslr)
        results.check(f"{name} {axis} ISLR", abs(islr - info[f"{axis}_islr_f64"]) < 0.05, islr)
        results.check(f"{name} {axis} focused at the target", abs(measures[axis]["offset"]) < 0.2, position)
        if name == "rectangular":
            results.check(f"{name} {axis} PSLR without window", -14.0 < pslr < -13.0, pslr)
        else:
            results.check(f"{name} {axis} PSLR with window", pslr < -25.0, pslr)
        for key in ("position", "pslr", "islr"):
            difference = info[f"{axis}_{key}_bt"] - info[f"{axis}_{key}_f64"]
            results.check(f"{name} bit-true {axis} {key}", abs(difference) < 0.02, difference)
    return measures, point_measures(unshifted, target_cell, target_sample, f"{name} without rcmc", False)


def point_measures(image, target_cell, target_sample, label, verbose):
    near = np.abs(image[target_cell - 4 : target_cell + 5, target_sample - 4 : target_sample + 5])
    peak_cell, peak_sample = np.unravel_index(np.argmax(near), near.shape)
    peak_cell += target_cell - 4
    peak_sample += target_sample - 4
    measures = {"peak": near.max()}
    for axis, line, peak, target in (
        ("range", image[:, peak_sample], peak_cell, target_cell),
        ("azimuth", image[peak_cell, :], peak_sample, target_sample),
    ):
        position, pslr, islr, width = cut_measure(line, peak)
        measures[axis] = {"position": position, "offset": position - target, "pslr": pslr, "islr": islr, "width": width}
        if verbose:
            print(
                f"{label} {axis}: position {position:.4f}, PSLR {pslr:.2f} dB, ISLR {islr:.2f} dB, 3 dB width {width:.3f}"
            )
    return measures


def rcmc_gain_checks(without, with_rcmc, results):
    """The migrating target focused with RCMC against the same scene without."""
    for axis in ("range", "azimuth"):
        for key in ("pslr", "islr", "width"):
            print(f"rcmc gain: {axis} {key} {without[axis][key]:.3f} without, {with_rcmc[axis][key]:.3f} with")
    print(f"rcmc gain: peak {without['peak']:.4g} without, {with_rcmc['peak']:.4g} with")
    for key in ("pslr", "islr"):
        results.check(
            f"rcmc lowers azimuth {key}",
            with_rcmc["azimuth"][key] < without["azimuth"][key],
            (without["azimuth"][key], with_rcmc["azimuth"][key]),
        )
    results.check(
        "rcmc narrows the range response",
        with_rcmc["range"]["width"] < without["range"]["width"],
        (without["range"]["width"], with_rcmc["range"]["width"]),
    )
    results.check("rcmc raises the peak", with_rcmc["peak"] > without["peak"], (without["peak"], with_rcmc["peak"]))
    results.check("migration moves the range peak without rcmc", without["range"]["offset"] > 0.2, without["range"]["offset"])


def main():
    build = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else "build/model")
    results = Results()
    numpy_fft_checks(str(build / "model_test"), build / "check-fft", results)
    sincos_checks(results)
    sincos_model_checks(str(build / "model_test"), build / "check-fft", results)
    interpolation_table_checks(interpolation_words(), results)
    for name in ("rectangular", "taylor"):
        chain_checks(str(build / "model_check"), build, name, results)
    with_rcmc, without = chain_checks(str(build / "model_check"), build, "migration", results)
    rcmc_gain_checks(without, with_rcmc, results)
    print(f"check_model: {results.passed} passed, {results.failed} failed")
    return 1 if results.failed else 0


if __name__ == "__main__":
    sys.exit(main())
