#!/usr/bin/env python3
"""tvm_fe_fft and tvm_fe_split against numpy.fft in float64."""

import argparse
import ctypes
import sys

import numpy as np

N = 512
BINS = 257
FULL = 131071
Z_BOUND = 370742

# Limits of the FFT section, in output LSB: every bin, and rms over a frame
MAX_ERROR_LSB = 10.0
MAX_RMS_LSB = 1.5

# Table entries printed in the FFT section
TWIDDLE_STAGE1 = {0: (84736, -35098), 1: (84299, -36135), 8: (80888, -43234),
                  15: (76880, -50015), 127: (-34055, -85160)}
TWIDDLE_STAGE2 = {0: (90764, -90760), 1: (81431, -99220), 8: (3, -128357),
                  15: (-81427, -99223)}

Int32Frame = ctypes.c_int32 * N
Int32Bins = ctypes.c_int32 * BINS


def run_fft(library, x):
    re = Int32Frame(*[int(v) for v in x.real])
    im = Int32Frame(*[int(v) for v in x.imag])
    z_re, z_im = Int32Frame(), Int32Frame()
    library.tvm_fe_fft(re, im, z_re, z_im)
    bins = [Int32Bins() for _ in range(4)]
    library.tvm_fe_split(z_re, z_im, *bins)
    z = np.array(z_re[:]) + 1j * np.array(z_im[:])
    split = [np.array(b[:], dtype=np.int64) for b in bins]
    return z, split[0] + 1j * split[1], split[2] + 1j * split[3]


def frames(rng):
    n = np.arange(N)
    hann = 0.5 - 0.5 * np.cos(2 * np.pi * n / N)
    yield "impulse", np.where(n == 0, FULL, 0) + 0j
    yield "impulse 300", np.where(n == 300, -FULL - 1, 0) + 1j * np.where(n == 7, FULL, 0)
    yield "dc", np.full(N, FULL) + 1j * np.full(N, -FULL - 1)
    yield "square", np.where(n % 2, FULL, -FULL - 1) + 1j * np.where(n % 4 < 2, FULL, -FULL - 1)
    yield "square 64", (np.where((n // 4) % 2, FULL, -FULL - 1)
                        + 1j * np.where((n // 32) % 2, -FULL - 1, FULL))
    for k in (1, 32, 100, 255, 256):
        tone = np.round(FULL * hann * np.cos(2 * np.pi * k * n / N))
        yield f"tone bin {k}", tone + 0j
    for k in (32, 100, 200):
        tone = np.round(FULL * np.cos(2 * np.pi * k * n / N))
        yield f"unwindowed tone bin {k}", tone + 1j * np.round(FULL * np.sin(2 * np.pi * k * n / N))
    for k0, k1 in ((17.3, 60.0), (141.5, 9.25), (230.0, 230.0)):
        tone0 = np.round(FULL * hann * np.cos(2 * np.pi * k0 * n / N))
        tone1 = np.round(FULL / 100 * hann * np.sin(2 * np.pi * k1 * n / N + 0.4))
        yield f"tones {k0}/{k1} at 0/-40 dB", tone0 + 1j * tone1
        yield f"tones {k1}/{k0} at -40/0 dB", tone1 + 1j * tone0
    for trial in range(8):
        noise = rng.integers(-FULL - 1, FULL + 1, size=(2, N))
        yield f"noise {trial}", noise[0] + 1j * noise[1]
        windowed = np.round(noise * hann)
        yield f"windowed noise {trial}", windowed[0] + 1j * windowed[1]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--library", required=True)
    args = parser.parse_args()

    library = ctypes.CDLL(args.library)
    failures = 0

    # Twiddle tables, every entry against NumPy and the printed ones as given
    g = 169 + 70j
    tables = {1: [2 ** 24 * np.exp(-2j * np.pi * r / 512) / g for r in range(128)],
              2: [2 ** 32 * np.exp(-2j * np.pi * r / 64) / g ** 2 for r in range(16)]}
    for stage, values in tables.items():
        for index, value in enumerate(values):
            re, im = ctypes.c_int32(), ctypes.c_int32()
            library.tvm_fe_twiddle(stage, index, ctypes.byref(re), ctypes.byref(im))
            expected = (int(np.floor(value.real + 0.5)), int(np.floor(value.imag + 0.5)))
            if (re.value, im.value) != expected:
                print(f"FAIL twiddle stage {stage} entry {index}: {re.value}{im.value:+d}j, "
                      f"NumPy {expected[0]}{expected[1]:+d}j")
                failures += 1
    for stage, expected in ((1, TWIDDLE_STAGE1), (2, TWIDDLE_STAGE2)):
        for index, value in expected.items():
            re, im = ctypes.c_int32(), ctypes.c_int32()
            library.tvm_fe_twiddle(stage, index, ctypes.byref(re), ctypes.byref(im))
            if (re.value, im.value) != value:
                print(f"FAIL twiddle stage {stage} entry {index}: {re.value}{im.value:+d}j, "
                      f"expected {value[0]}{value[1]:+d}j")
                failures += 1

    # Transform and split against numpy.fft, scaled to the block's 2^-7
    rng = np.random.default_rng(5)
    worst_error = 0.0
    worst_rms = 0.0
    for name, x in frames(rng):
        z, x0, x1 = run_fft(library, x)
        reference0 = np.fft.fft(x.real)[:BINS] / 128
        reference1 = np.fft.fft(x.imag)[:BINS] / 128
        reference_z = np.fft.fft(x) / 256
        error = np.abs(np.concatenate([x0 - reference0, x1 - reference1]))
        rms = float(np.sqrt(np.mean(error ** 2)))
        z_error = float(np.max(np.abs(z - reference_z)))
        z_peak = float(max(np.max(np.abs(z.real)), np.max(np.abs(z.imag))))
        worst_error = max(worst_error, float(error.max()))
        worst_rms = max(worst_rms, rms)
        status = "ok"
        if error.max() > MAX_ERROR_LSB or rms > MAX_RMS_LSB or z_peak > Z_BOUND:
            status = "FAIL"
            failures += 1
        print(f"{status:4s} {name:30s} max {error.max():6.3f}  rms {rms:6.3f}  "
              f"Z error {z_error:6.3f}  Z peak {z_peak:8.0f}")

    print(f"worst bin error {worst_error:.3f} LSB, worst frame rms {worst_rms:.3f} LSB")
    library.tvm_fe_fft_width_violations.restype = ctypes.c_ulong
    violations = library.tvm_fe_fft_width_violations()
    if violations:
        print(f"FAIL: {violations} pipeline values outside their widths")
        failures += 1
    if failures:
        print(f"FAIL: {failures} checks")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
