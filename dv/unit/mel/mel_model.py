#!/usr/bin/env python3
"""tv_mel reference model and case files for the tv_mel unit testbench."""

import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "scripts"))
import gen_mel_table  # noqa: E402

BINS = 257
BANDS = 40
MASK24 = (1 << 24) - 1

LOG_TABLE = [math.floor(1024.0 * math.log2(1.0 + (2 * i + 1) / 512.0) + 0.5) for i in range(256)]


class Registers:
    def __init__(self, floor, ctrl, scale):
        self.floor = floor
        self.length = min(ctrl & 0x3FF, 512)
        self.norm_shift = (ctrl >> 16) & 0xF
        self.norm_enable = (ctrl >> 20) & 1
        self.log_offset = (ctrl >> 24) & 0xFF
        self.scale = scale & 0xFFFF
        self.shift = (scale >> 16) & 0x1F
        self.words = (floor, ctrl, scale)


def accumulate(table, length, power):
    acc = [[0] * BANDS for _ in range(2)]
    highest = 0
    for word in table[:length]:
        fft_bin, band, weight = gen_mel_table.unpack_entry(word)
        if fft_bin < highest:
            continue
        highest = fft_bin
        if fft_bin > 256 or band >= BANDS:
            continue
        for chan in range(2):
            acc[chan][band] += (power[chan][fft_bin] * weight) >> 15
    return acc


def log2_fixed(value):
    value = max(value, 1)
    position = value.bit_length() - 1
    index = ((value << 8) >> position) - 256
    return 1024 * position + LOG_TABLE[index]


def saturate8(value):
    return max(-128, min(127, value))


class Mel:
    def __init__(self, table, registers):
        self.table = table
        self.registers = registers
        self.mean = [[0] * BANDS for _ in range(2)]
        self.first = True

    def frame(self, bins, exps):
        regs = self.registers
        power = [[0] * BINS for _ in range(2)]
        for k, (re0, im0, re1, im1) in enumerate(bins):
            power[0][k] = re0 * re0 + im0 * im0
            power[1][k] = re1 * re1 + im1 * im1
        acc = accumulate(self.table, regs.length, power)
        features = []
        for band in range(BANDS):
            for chan in range(2):
                e = exps[chan]
                value = acc[chan][band] + (regs.floor << (2 * e))
                f = log2_fixed(value) - 2048 * e
                x = 256 * f
                m = x if self.first else self.mean[chan][band]
                d = x - m
                self.mean[chan][band] = m + (d >> regs.norm_shift)
                g = d if regs.norm_enable else x - (regs.log_offset << 18)
                product = g * regs.scale
                if regs.shift:
                    product = (product + (1 << (regs.shift - 1))) >> regs.shift
                features.append(saturate8(product))
        self.first = False
        return features


def random_component(rng, zero_share=0.05):
    if rng.random() < zero_share:
        return 0
    magnitude = int(2.0 ** rng.uniform(0.0, 23.0))
    return -magnitude if rng.random() < 0.5 else min(magnitude, (1 << 23) - 1)


def random_frame(rng, kind):
    if kind == "zero":
        return [(0, 0, 0, 0)] * BINS
    if kind == "max":
        return [(-(1 << 23), -(1 << 23), -(1 << 23), -(1 << 23))] * BINS
    return [tuple(random_component(rng) for _ in range(4)) for _ in range(BINS)]


def write_case(folder, name, table, registers, frames):
    mel = Mel(table, registers)
    with open(os.path.join(folder, name + ".tab"), "w") as handle:
        for index in range(512):
            word = table[index] if index < len(table) else 0
            handle.write(f"{word:08x}\n")
    with open(os.path.join(folder, name + ".bins"), "w") as handle, \
            open(os.path.join(folder, name + ".feat"), "w") as feat:
        for bins, exps in frames:
            for re0, im0, re1, im1 in bins:
                word = (exps[1] << 100) | (exps[0] << 96) | ((im1 & MASK24) << 72) | \
                    ((re1 & MASK24) << 48) | ((im0 & MASK24) << 24) | (re0 & MASK24)
                handle.write(f"{word:026x}\n")
            for value in mel.frame(bins, exps):
                feat.write(f"{value & 0xFF:02x}\n")
    with open(os.path.join(folder, name + ".cfg"), "w") as handle:
        floor, ctrl, scale = registers.words
        handle.write(f"{len(frames):08x}\n{floor:08x}\n{ctrl:08x}\n{scale:08x}\n{len(table):08x}\n")


def main():
    folder = sys.argv[1]
    os.makedirs(folder, exist_ok=True)
    rng = np.random.default_rng(2026)

    # Mel filter bank, running mean
    table = [gen_mel_table.pack_entry(*entry) for entry in gen_mel_table.mel_entries()]
    words = gen_mel_table.register_values(len(table), floor=1 << 16, norm_shift=2, scale=3,
                                          shift=18)
    frames = [(random_frame(rng, "random"), (int(rng.integers(0, 16)), int(rng.integers(0, 16))))
              for _ in range(6)]
    write_case(folder, "bank", table, Registers(words["MEL_FLOOR"], words["MEL_CTRL"],
                                                words["MEL_SCALE"]), frames)

    # Fixed offset, zero floor, silent and full-scale frames
    words = gen_mel_table.register_values(len(table), floor=0, norm_enable=0, log_offset=25,
                                          scale=12330, shift=31)
    frames = [(random_frame(rng, "zero"), (15, 0)), (random_frame(rng, "max"), (0, 3)),
              (random_frame(rng, "random"), (5, 9)), (random_frame(rng, "random"), (0, 0)),
              (random_frame(rng, "zero"), (0, 15))]
    write_case(folder, "offset", table, Registers(words["MEL_FLOOR"], words["MEL_CTRL"],
                                                  words["MEL_SCALE"]), frames)

    # Unsorted table with bands and bins out of range, length above 512
    table = []
    for _ in range(512):
        fft_bin = int(rng.integers(0, 300)) if rng.random() < 0.97 else int(rng.integers(0, 512))
        table.append(gen_mel_table.pack_entry(fft_bin, int(rng.integers(0, 44)),
                                              int(rng.integers(0, 65536))))
    table.sort(key=lambda word: (word & 0x1FF) + (int(rng.integers(-3, 4)) if rng.random() < 0.1 else 0))
    ctrl = 1000 | (0 << 16) | (1 << 20)
    frames = [(random_frame(rng, "random"), (int(rng.integers(0, 16)), 15)) for _ in range(4)]
    write_case(folder, "unsorted", table, Registers(0xFFFFFFFF, ctrl, (20 << 16) | 0xFFFF), frames)

    # Ring wrap: a short table and many frames
    # Two entries of one bin and band in a row exercise the accumulator bypass
    table = [gen_mel_table.pack_entry(3 * band + 2 + min(step, 1), band, 20000 + 3000 * step)
             for band in range(BANDS) for step in range(3)]
    table.sort(key=lambda word: word & 0x1FF)
    words = gen_mel_table.register_values(len(table), floor=256, norm_enable=0, log_offset=20,
                                          scale=1, shift=17)
    frames = [(random_frame(rng, "random"), (int(rng.integers(0, 16)), int(rng.integers(0, 16))))
              for _ in range(70)]
    write_case(folder, "ring", table, Registers(words["MEL_FLOOR"], words["MEL_CTRL"],
                                                words["MEL_SCALE"]), frames)


if __name__ == "__main__":
    main()
