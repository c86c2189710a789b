#!/usr/bin/env python3
"""Check the bins tv_fft produced against float64 numpy.fft."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import fft_fixed as fft  # noqa: E402

# Limits in output LSB (2^-7 of the DFT of the 18-bit input)
MAX_ERROR = 10.0
MAX_RMS = 1.5


def signed(value, width):
    value = int(value, 16)
    return value - (1 << width) if value >> (width - 1) else value


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("inputs")
    parser.add_argument("outputs")
    args = parser.parse_args()

    samples = np.loadtxt(args.inputs, dtype=str, ndmin=2)
    frames = len(samples) // fft.N
    x_re = np.array([signed(v, fft.IN_W) for v in samples[:, 0]]).reshape(frames, fft.N)
    x_im = np.array([signed(v, fft.IN_W) for v in samples[:, 1]]).reshape(frames, fft.N)

    got = {}
    with open(args.outputs) as handle:
        for line in handle:
            frame, k, re0, im0, re1, im1 = line.split()
            got.setdefault(int(frame), {})[int(k)] = [signed(v, fft.SPEC_W) for v in (re0, im0, re1, im1)]

    worst, worst_rms, checked = 0.0, 0.0, 0
    for frame, bins in sorted(got.items()):
        if len(bins) != fft.N // 2 + 1:
            print(f"FAIL frame {frame} has {len(bins)} bins")
            return 1
        values = np.array([bins[k] for k in range(fft.N // 2 + 1)], dtype=np.float64)
        x0, x1 = fft.reference(x_re[frame], x_im[frame])
        error = np.abs(np.concatenate([values[:, 0] + 1j * values[:, 1] - x0,
                                       values[:, 2] + 1j * values[:, 3] - x1]))
        worst = max(worst, float(error.max()))
        worst_rms = max(worst_rms, float(np.sqrt(np.mean(error**2))))
        checked += 1

    print(f"frames {checked}, largest error {worst:.3f} LSB, largest frame rms {worst_rms:.3f} LSB")
    if checked == 0 or worst > MAX_ERROR or worst_rms > MAX_RMS:
        print("FAIL float check")
        return 1
    print("PASS float check")
    return 0


if __name__ == "__main__":
    sys.exit(main())
