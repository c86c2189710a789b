#!/usr/bin/env python3
"""Pick the Gaussian integer of each tv_fft stage against that stage's rounding step."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import fft_fixed as fft  # noqa: E402

CANDIDATES = ((5, 2), (29, 12), (70, 29), (169, 70))
KINDS = ("tone", "tone_pair", "windowed_noise")


def float_stream(x, rotator, integer_stage=None, round_stage=None):
    """Float64 copy of the pipeline with every rounding and table quantization removed.

    integer_stage uses the Gaussian integer itself (g or conj g, then -j), every
    other stage the exact pi/8-biased rotation with the same gain. round_stage
    keeps only that stage's rotator rounding. Output is in Z units of the design.
    """
    setting = fft.plan(rotator)
    data = np.asarray(x, dtype=np.complex128).copy()
    p = np.arange(fft.N)
    for stage in range(3):
        top = 8 - 3 * stage
        re, im = fft.butterfly(data.real.copy(), data.imag.copy(), top)
        data = re + 1j * im
        trivial = (((p >> top) & 1) == 1) & (((p >> (top - 1)) & 1) == 1)
        data = np.where(trivial, -1j * data, data)
        re, im = fft.butterfly(data.real.copy(), data.imag.copy(), top - 1)
        data = re + 1j * im

        g = complex(*rotator[stage])
        if stage == integer_stage:
            h_re, h_im = fft.rotator_factor(stage, rotator)
            factor = h_re + 1j * h_im
        else:
            k1 = (p >> top) & 1
            k2 = (p >> (top - 1)) & 1
            n3 = (p >> (top - 2)) & 1
            factor = g * np.exp(-2j * np.pi * n3 * (k1 + 2 * k2) / 8)
        data = data * factor / 2.0**setting["rot_shift"][stage]
        if stage == round_stage:
            data = np.floor(data.real + 0.5) + 1j * np.floor(data.imag + 0.5)

        re, im = fft.butterfly(data.real.copy(), data.imag.copy(), top - 2)
        data = re + 1j * im
        if stage < 2:
            size = 512 if stage == 0 else 64
            divisor = g if stage == 0 else g * complex(*rotator[2])
            table = 2.0**setting["table_log2"][stage] / divisor
            w = np.exp(-2j * np.pi * fft.twiddle_exponent(stage) / size)
            data = data * w * table / 2.0**setting["product_shift"][stage]
    return data


def rms(value):
    return float(np.sqrt(np.mean(np.abs(value)**2)))


def measure(stage, candidate, frames):
    """Residual and rounding errors of one stage at the output, rms over bins, in Z LSB."""
    rotator = list(fft.ROTATOR)
    rotator[stage] = candidate
    rotator = tuple(rotator)
    residual, rounding, peak = [], [], []
    for x in frames:
        exact = float_stream(x, rotator)
        with_g = float_stream(x, rotator, integer_stage=stage)
        rounded = float_stream(x, rotator, round_stage=stage)
        residual.append(rms(with_g - exact))
        rounding.append(rms(rounded - exact))
        peak.append(float(np.max(np.abs(with_g - exact))))
    return np.array(residual), np.array(rounding), np.array(peak)


def system_error(candidate_rotator, frames):
    errors = []
    for x in frames:
        re0, im0, re1, im1 = fft.fft_frame(x.real.astype(np.int64), x.imag.astype(np.int64),
                                           rotator=candidate_rotator)
        x0, x1 = fft.reference(x.real, x.imag)
        errors.append(rms(np.concatenate([re0 + 1j * im0 - x0, re1 + 1j * im1 - x1])))
    return float(np.mean(errors))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--frames", type=int, default=8, help="frames per stimulus kind")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    frames = []
    for kind in KINDS:
        for _ in range(args.frames):
            x_re, x_im = fft.stimulus(kind, rng)
            frames.append(x_re + 1j * x_im)

    chosen = []
    print("stage  g          rot shift  residual rms  rounding rms  worst ratio  residual peak  verdict")
    for stage in range(3):
        choice = None
        for candidate in CANDIDATES:
            residual, rounding, peak = measure(stage, candidate, frames)
            ratio = float(np.max(residual / rounding))
            passed = ratio < 1.0
            shift = fft.plan(tuple(candidate if s == stage else fft.ROTATOR[s]
                                   for s in range(3)))["rot_shift"][stage]
            name = f"{candidate[0]}+{candidate[1]}j"
            print(f"{stage + 1:5d}  {name:9s}  {shift:9d}  "
                  f"{residual.mean():12.4f}  {rounding.mean():12.4f}  "
                  f"{20 * np.log10(ratio):+9.1f} dB  {peak.max():13.3f}  "
                  f"{'below' if passed else 'above'}")
            if passed and choice is None:
                choice = candidate
        chosen.append(choice)

    print("chosen", " ".join("none" if g is None else f"{g[0]}+{g[1]}j" for g in chosen))
    for candidate in CANDIDATES[2:]:
        rotator = (candidate, candidate, candidate)
        print(f"all stages {candidate[0]}+{candidate[1]}j: output rms error "
              f"{system_error(rotator, frames):.4f} LSB")
    if tuple(chosen) != fft.ROTATOR:
        print("model ROTATOR differs from the choice")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
