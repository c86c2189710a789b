#!/usr/bin/env python3
"""tv_pcm reference model and case files for the tv_pcm unit testbench."""

import math
import os
import sys

import numpy as np

HOP = 256
WINDOW = 512


def hann():
    index = np.arange(WINDOW)
    values = np.floor(65536.0 * (0.5 - 0.5 * np.cos(2.0 * np.pi * index / WINDOW)) + 0.5)
    return [int(v) for v in values]


def bit_length(value):
    return int(value).bit_length()


def exponent(peak):
    return max(0, min(15, 16 - bit_length(peak)))


def preemphasis(samples, coef, enable):
    out = []
    previous = 0
    for x in samples:
        if enable:
            r = (coef * previous + (1 << 14)) >> 15
            y = max(-65536, min(65535, x - r))
        else:
            y = x
        out.append(y)
        previous = x
    return out


def frames(beats, coef, enable):
    """beats: list of (x0, x1). Returns [(e0, e1, [(w0, w1), ...])]."""
    window = hann()
    channels = []
    for chan in range(2):
        channels.append(preemphasis([beat[chan] for beat in beats], coef, enable))
    result = []
    for frame in range(len(beats) // HOP):
        start = HOP * frame - HOP
        exps = []
        outs = []
        for y in channels:
            u = [y[start + i] if start + i >= 0 else 0 for i in range(WINDOW)]
            e = exponent(max(abs(v) for v in u))
            exps.append(e)
            outs.append([((v << e) * window[i] + (1 << 14)) >> 15 for i, v in enumerate(u)])
        result.append((exps[0], exps[1], list(zip(outs[0], outs[1]))))
    return result


def to16(value):
    return int(value) & 0xFFFF


def write_case(folder, name, beats, coef, enable):
    expected = frames(beats, coef, enable)
    with open(os.path.join(folder, name + ".in"), "w") as handle:
        for x0, x1 in beats:
            handle.write(f"{(to16(x1) << 16) | to16(x0):08x}\n")
    with open(os.path.join(folder, name + ".exp"), "w") as handle:
        for e0, e1, samples in expected:
            handle.write(f"{(e1 << 4) | e0:09x}\n")
            for w0, w1 in samples:
                handle.write(f"{((w1 & 0x3FFFF) << 18) | (w0 & 0x3FFFF):09x}\n")
    with open(os.path.join(folder, name + ".cfg"), "w") as handle:
        handle.write(f"{len(beats):08x}\n{len(expected):08x}\n{int(enable):08x}\n{coef:08x}\n")
    return expected


def tone(count, freq, level_db, phase=0.0):
    amplitude = 32767.0 * 10.0 ** (level_db / 20.0)
    n = np.arange(count)
    return np.round(amplitude * np.sin(2.0 * np.pi * freq * n / 16000.0 + phase)).astype(int)


def noise(count, level_db, seed):
    rng = np.random.default_rng(seed)
    amplitude = 32767.0 * 10.0 ** (level_db / 20.0)
    return np.clip(np.round(rng.uniform(-amplitude, amplitude, count)), -32768, 32767).astype(int)


def main():
    folder = sys.argv[1]
    os.makedirs(folder, exist_ok=True)

    # Back-to-back beats across hop boundaries
    count = 5 * HOP + 37
    ch0 = np.clip(tone(count, 440, -6) + noise(count, -30, 1), -32768, 32767)
    ch1 = noise(count, -12, 2)
    write_case(folder, "burst", list(zip(ch0, ch1)), 31785, True)

    # Random pacing, full-scale square wave that saturates with a above 1.0
    count = 6 * HOP + 11
    square = np.where((np.arange(count) // 7) % 2 == 0, 32767, -32768)
    write_case(folder, "stall", list(zip(square, noise(count, 0, 3))), 65535, True)

    # Silence, then a -40 dBFS tone without pre-emphasis
    count = 5 * HOP
    quiet = np.concatenate([np.zeros(2 * HOP, dtype=int), tone(3 * HOP, 1000, -40)])
    expected = write_case(folder, "quiet", list(zip(quiet, tone(count, 437, -40, 0.7))), 0, False)
    assert expected[0][0] == 15 and all(frame[0] == 7 for frame in expected[2:])

    # Minimum spacing with the downstream held
    count = 3 * HOP + 5
    write_case(folder, "spacing", list(zip(tone(count, 1250, -3), noise(count, -20, 4))),
               31785, True)

    # One long hold at the single-hold spacing
    count = 4 * HOP + 10
    write_case(folder, "single", list(zip(noise(count, -9, 8), tone(count, 700, -30))), 31785, True)

    # Stream cut by a reset, and the stream after it
    count = 3 * HOP + 100
    write_case(folder, "before", list(zip(noise(count, -6, 5), noise(count, -18, 6))), 31785, True)
    count = 3 * HOP + 3
    write_case(folder, "after", list(zip(tone(count, 300, -10), noise(count, -25, 7))), 16384, True)


if __name__ == "__main__":
    main()
