#!/usr/bin/env python3
"""Bit-accurate model of tv_fft (radix-2^3 SDF pipeline and two-channel split)."""

import argparse
import sys

import numpy as np

N = 512
IN_W = 18
ROT_W = (18, 19, 19)
DATA_W = 19
TWIDDLE_W = 18
SPEC_W = 24

# Gaussian integer per stage, see fft_choose_rotator.py
ROTATOR = ((169, 70), (169, 70), (169, 70))


def plan(rotator):
    """Shifts and table scales that keep every point inside its width for any input.

    Bounds are tracked per component and per magnitude. A rotator shift is the
    smallest that fits ROT_W, a table is as large as TWIDDLE_W allows, and the
    product shift is the smallest that fits DATA_W.
    """
    gains = [abs(complex(*g)) for g in rotator]
    comp = float(1 << (IN_W - 1))
    mag = comp * np.sqrt(2.0)
    data_limit = (1 << (DATA_W - 1)) - 1
    rot_shift, table_log2, product_shift = [], [], []
    scale_log2 = 1
    for stage in range(3):
        a, b = rotator[stage]
        rot_limit = (1 << (ROT_W[stage] - 1)) - 1
        bound = min((a + b) * 4 * comp, gains[stage] * 4 * mag)
        shift = 1
        while np.floor((bound + 2**(shift - 1)) / 2**shift) > rot_limit:
            shift += 1
        rot_shift.append(shift)
        scale_log2 -= shift
        mag = 2 * (gains[stage] * 4 * mag / 2**shift + np.sqrt(0.5))
        if stage == 2:
            break
        divisor = gains[0] if stage == 0 else gains[1] * gains[2]
        log2 = int(np.floor(np.log2(((1 << (TWIDDLE_W - 1)) - 2) * divisor)))
        table_max = 2.0**log2 / divisor + np.sqrt(0.5)
        shift = 1
        while mag * table_max / 2**shift + np.sqrt(0.5) > data_limit:
            shift += 1
        table_log2.append(log2)
        product_shift.append(shift)
        scale_log2 += log2 - shift
        mag = mag * table_max / 2**shift + np.sqrt(0.5)
        comp = mag
    return {"rot_shift": tuple(rot_shift), "table_log2": tuple(table_log2),
            "product_shift": tuple(product_shift), "scale_log2": scale_log2}


# Rotator rounding shift per stage
ROT_SHIFT = (10, 10, 10)

# Twiddle tables: base entry r = round(2^TABLE_LOG2 * W^r / gains), product >> PRODUCT_SHIFT
TABLE_LOG2 = (24, 32)
PRODUCT_SHIFT = (17, 17)

# X_out[k] = 2^SCALE_LOG2 * DFT(x)[k]
SCALE_LOG2 = -7

assert plan(ROTATOR) == {"rot_shift": ROT_SHIFT, "table_log2": TABLE_LOG2,
                         "product_shift": PRODUCT_SHIFT, "scale_log2": SCALE_LOG2}


def round_shift(value, shift):
    """(value + 2^(shift-1)) >> shift on integer arrays."""
    return (value + (1 << (shift - 1))) >> shift


def bit_reverse(value, bits):
    value = np.asarray(value)
    result = np.zeros_like(value)
    for b in range(bits):
        result |= ((value >> b) & 1) << (bits - 1 - b)
    return result


def round_half_up(x):
    return np.floor(np.asarray(x, dtype=np.float64) + 0.5).astype(np.int64)


def twiddle_base(stage, rotator=ROTATOR, table_log2=None):
    """Base table of the twiddle multiplier after stage 1 (stage=0) or 2 (stage=1)."""
    if stage == 0:
        size, quarter = 512, 128
        gain = complex(*rotator[0])
    else:
        size, quarter = 64, 16
        gain = complex(*rotator[1]) * complex(*rotator[2])
    if table_log2 is None:
        table_log2 = plan(rotator)["table_log2"]
    r = np.arange(quarter)
    w = np.exp(-2j * np.pi * r / size)
    value = (2.0**table_log2[stage]) * w / gain
    return round_half_up(value.real), round_half_up(value.imag)


def twiddle_entry(stage, exponent, base):
    """Table value for an exponent, from the base quarter by exact -j rotations."""
    quarter = 128 if stage == 0 else 16
    quadrant = np.asarray(exponent) // quarter
    index = np.asarray(exponent) % quarter
    re, im = base[0][index], base[1][index]
    out_re = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [re, im, -re], -im)
    out_im = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [im, -re, -im], re)
    return out_re, out_im


def butterfly(re, im, bit):
    """Sum at the position with the bit clear, difference at the one with it set."""
    span = 1 << bit
    p = np.arange(N)
    low = p[(p & span) == 0]
    high = low + span
    out_re, out_im = re.copy(), im.copy()
    out_re[low] = re[low] + re[high]
    out_im[low] = im[low] + im[high]
    out_re[high] = re[low] - re[high]
    out_im[high] = im[low] - im[high]
    return out_re, out_im


def rotator_factor(stage, rotator=ROTATOR):
    """Gaussian integer h(p) = (h_re, h_im) applied at each stream position."""
    a, b = rotator[stage]
    top = 8 - 3 * stage
    p = np.arange(N)
    k1 = (p >> top) & 1
    k2 = (p >> (top - 1)) & 1
    n3 = (p >> (top - 2)) & 1
    m = np.where(n3 == 1, k1 + 2 * k2, 0)
    # g, conj g, -j g, -j conj g
    h_re = np.select([m == 0, m == 1, m == 2], [a, a, b], -b)
    h_im = np.select([m == 0, m == 1, m == 2], [b, -b, -a], -a)
    return h_re, h_im


def twiddle_exponent(stage):
    p = np.arange(N)
    if stage == 0:
        return (p & 63) * bit_reverse(p >> 6, 3)
    return (p & 7) * bit_reverse((p >> 3) & 7, 3)


def check_range(name, value, width):
    limit = 1 << (width - 1)
    if value.min() < -limit or value.max() >= limit:
        raise OverflowError(f"{name} exceeds {width} bits")


def fft_stream(x_re, x_im, rotator=ROTATOR):
    """Pipeline output in stream order: element p holds Z[bitrev9(p)]."""
    setting = plan(rotator)
    rot_shift = setting["rot_shift"]
    table_log2 = setting["table_log2"]
    product_shift = setting["product_shift"]
    re = np.asarray(x_re, dtype=np.int64).copy()
    im = np.asarray(x_im, dtype=np.int64).copy()
    check_range("input", re, IN_W)
    check_range("input", im, IN_W)
    p = np.arange(N)
    for stage in range(3):
        top = 8 - 3 * stage
        re, im = butterfly(re, im, top)
        trivial = (((p >> top) & 1) == 1) & (((p >> (top - 1)) & 1) == 1)
        re, im = np.where(trivial, im, re), np.where(trivial, -re, im)
        re, im = butterfly(re, im, top - 1)
        in_w = IN_W if stage == 0 else DATA_W
        check_range("second butterfly", re, in_w + 2)
        check_range("second butterfly", im, in_w + 2)

        h_re, h_im = rotator_factor(stage, rotator)
        prod_re = re * h_re - im * h_im
        prod_im = re * h_im + im * h_re
        check_range("rotator product", prod_re + (1 << (rot_shift[stage] - 1)), in_w + 10)
        check_range("rotator product", prod_im + (1 << (rot_shift[stage] - 1)), in_w + 10)
        re = round_shift(prod_re, rot_shift[stage])
        im = round_shift(prod_im, rot_shift[stage])
        check_range("rotator", re, ROT_W[stage])
        check_range("rotator", im, ROT_W[stage])

        re, im = butterfly(re, im, top - 2)
        check_range("butterfly", re, ROT_W[stage] + 1)
        check_range("butterfly", im, ROT_W[stage] + 1)

        if stage < 2:
            base = twiddle_base(stage, rotator, table_log2)
            t_re, t_im = twiddle_entry(stage, twiddle_exponent(stage), base)
            check_range("twiddle table", t_re, TWIDDLE_W)
            check_range("twiddle table", t_im, TWIDDLE_W)
            prod_re = re * t_re - im * t_im
            prod_im = re * t_im + im * t_re
            re = round_shift(prod_re, product_shift[stage])
            im = round_shift(prod_im, product_shift[stage])
            check_range("twiddle", re, DATA_W)
            check_range("twiddle", im, DATA_W)
    return re, im


def fft_natural(x_re, x_im, **kwargs):
    """Pipeline output Z[k] in natural order."""
    s_re, s_im = fft_stream(x_re, x_im, **kwargs)
    k = bit_reverse(np.arange(N), 9)
    z_re = np.empty(N, dtype=np.int64)
    z_im = np.empty(N, dtype=np.int64)
    z_re[k] = s_re
    z_im[k] = s_im
    return z_re, z_im


def split(z_re, z_im):
    """Bins 0..256 of both channels: X0 = Z[k] + conj Z[-k], X1 = (Z[k] - conj Z[-k]) / j."""
    k = np.arange(N // 2 + 1)
    mirror = (N - k) % N
    a_re, a_im = z_re[k], z_im[k]
    b_re, b_im = z_re[mirror], z_im[mirror]
    re0 = a_re + b_re
    im0 = a_im - b_im
    re1 = a_im + b_im
    im1 = b_re - a_re
    for value in (re0, im0, re1, im1):
        check_range("split", value, SPEC_W)
    return re0, im0, re1, im1


def fft_frame(x_re, x_im, rotator=ROTATOR):
    """tv_fft output of one frame: (re0, im0, re1, im1) for k = 0..256."""
    return split(*fft_natural(x_re, x_im, rotator=rotator))


def reference(x_re, x_im):
    """Ideal output 2^SCALE_LOG2 * DFT of each channel, float64."""
    scale = 2.0**SCALE_LOG2
    x0 = np.fft.fft(np.asarray(x_re, dtype=np.float64))[:N // 2 + 1] * scale
    x1 = np.fft.fft(np.asarray(x_im, dtype=np.float64))[:N // 2 + 1] * scale
    return x0, x1


def tone(freq, amplitude, phase=0.0):
    n = np.arange(N)
    return amplitude * np.cos(2 * np.pi * freq * n / N + phase)


def to_input(value):
    limit = (1 << (IN_W - 1)) - 1
    return np.clip(np.round(value), -limit - 1, limit).astype(np.int64)


def stimulus(kind, rng):
    """Test frames shared by the unit testbench and the rotator choice."""
    full = (1 << (IN_W - 1)) - 1
    hann = 0.5 - 0.5 * np.cos(2 * np.pi * np.arange(N) / N)
    if kind == "impulse":
        re = np.zeros(N, dtype=np.int64)
        im = np.zeros(N, dtype=np.int64)
        re[rng.integers(N)] = full
        im[rng.integers(N)] = -full - 1
        return re, im
    if kind == "tone":
        f0, f1 = rng.uniform(1, 255, 2)
        return (to_input(hann * tone(f0, full, rng.uniform(0, 6.3))),
                to_input(hann * tone(f1, full, rng.uniform(0, 6.3))))
    if kind == "tone_pair":
        f0 = rng.uniform(1, 255)
        return (to_input(hann * tone(f0, full)),
                to_input(hann * tone(rng.uniform(1, 255), full / 100.0)))
    if kind == "bin_tone":
        f0, f1 = rng.integers(1, 256, 2)
        return to_input(tone(f0, full)), to_input(tone(f1, full, 1.0))
    if kind == "noise":
        return (rng.integers(-full - 1, full + 1, N), rng.integers(-full - 1, full + 1, N))
    if kind == "windowed_noise":
        return (to_input(hann * rng.integers(-full - 1, full + 1, N)),
                to_input(hann * rng.integers(-full - 1, full + 1, N)))
    if kind == "extreme":
        pattern = rng.integers(0, 2, (2, N))
        return (np.where(pattern[0] == 1, full, -full - 1), np.where(pattern[1] == 1, full, -full - 1))
    if kind == "dc":
        sign = rng.choice([-1, 1], 2)
        return (np.full(N, full if sign[0] > 0 else -full - 1, dtype=np.int64),
                np.full(N, full if sign[1] > 0 else -full - 1, dtype=np.int64))
    if kind == "zero":
        return np.zeros(N, dtype=np.int64), np.zeros(N, dtype=np.int64)
    raise ValueError(kind)


def write_vectors(path_in, path_out, frames):
    """Hex vector files for the testbench, one sample or bin per line."""
    mask_in = (1 << IN_W) - 1
    mask_out = (1 << SPEC_W) - 1
    with open(path_in, "w") as f_in, open(path_out, "w") as f_out:
        for x_re, x_im, exp0, exp1 in frames:
            for n in range(N):
                f_in.write(f"{int(x_re[n]) & mask_in:05x} {int(x_im[n]) & mask_in:05x} "
                           f"{exp0:x} {exp1:x}\n")
            re0, im0, re1, im1 = fft_frame(x_re, x_im)
            for k in range(N // 2 + 1):
                f_out.write(f"{int(re0[k]) & mask_out:06x} {int(im0[k]) & mask_out:06x} "
                            f"{int(re1[k]) & mask_out:06x} {int(im1[k]) & mask_out:06x} "
                            f"{exp0:x} {exp1:x}\n")


def error_report(frames):
    """Largest error against float64 numpy.fft, in output LSB."""
    worst = 0.0
    for x_re, x_im, _, _ in frames:
        re0, im0, re1, im1 = fft_frame(x_re, x_im)
        x0, x1 = reference(x_re, x_im)
        err = np.concatenate([np.abs(re0 + 1j * im0 - x0), np.abs(re1 + 1j * im1 - x1)])
        worst = max(worst, float(err.max()))
    return worst


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--frames", type=int, default=24)
    parser.add_argument("--vectors", nargs=2, metavar=("INPUT", "EXPECTED"))
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    kinds = ["impulse", "dc", "extreme", "zero", "bin_tone"]
    cycle = ["tone", "tone_pair", "noise", "windowed_noise"]
    kinds += [cycle[i % len(cycle)] for i in range(max(0, args.frames - len(kinds)))]
    frames = []
    for kind in kinds[:args.frames]:
        x_re, x_im = stimulus(kind, rng)
        frames.append((x_re, x_im, int(rng.integers(16)), int(rng.integers(16))))

    if args.vectors:
        write_vectors(args.vectors[0], args.vectors[1], frames)
    print(f"frames {len(frames)} max error {error_report(frames):.3f} LSB")
    return 0


if __name__ == "__main__":
    sys.exit(main())
