#!/usr/bin/env python3
"""Build the mel filter table words and the mel register values."""

import argparse
import math

BINS = 257
BANDS = 40
SAMPLE_RATE = 16000
FFT_SIZE = 512
TABLE_DEPTH = 512

# Register field positions
CTRL_LEN_LSB = 0
CTRL_SHIFT_LSB = 16
CTRL_NORM_EN = 20
CTRL_OFFSET_LSB = 24
SCALE_LSB = 0
SCALE_SHIFT_LSB = 16


def hz_to_mel(hz):
    return 2595.0 * math.log10(1.0 + hz / 700.0)


def mel_to_hz(mel):
    return 700.0 * (10.0 ** (mel / 2595.0) - 1.0)


def pack_entry(fft_bin, band, weight):
    assert 0 <= fft_bin < 512 and 0 <= band < 64 and 0 <= weight < 65536
    return (weight << 16) | (band << 9) | fft_bin


def unpack_entry(word):
    return word & 0x1FF, (word >> 9) & 0x3F, (word >> 16) & 0xFFFF


def mel_entries(low_hz=20.0, high_hz=8000.0, bands=BANDS):
    """Triangular filters on the HTK mel scale, weights in Q15."""
    edges = [mel_to_hz(hz_to_mel(low_hz) + (hz_to_mel(high_hz) - hz_to_mel(low_hz)) * i / (bands + 1))
             for i in range(bands + 2)]
    entries = []
    for fft_bin in range(BINS):
        hz = fft_bin * SAMPLE_RATE / FFT_SIZE
        for band in range(bands):
            left, centre, right = edges[band], edges[band + 1], edges[band + 2]
            if left < hz < right:
                rise = (hz - left) / (centre - left)
                fall = (right - hz) / (right - centre)
                weight = math.floor(32768.0 * min(rise, fall) + 0.5)
                if weight > 0:
                    entries.append((fft_bin, band, weight))
    assert len(entries) <= TABLE_DEPTH, len(entries)
    return entries


def register_values(length, floor=1024, norm_shift=4, norm_enable=1, log_offset=0,
                    scale=1, shift=15):
    ctrl = ((length & 0x3FF) << CTRL_LEN_LSB) | ((norm_shift & 0xF) << CTRL_SHIFT_LSB) | \
        ((norm_enable & 1) << CTRL_NORM_EN) | ((log_offset & 0xFF) << CTRL_OFFSET_LSB)
    scale_word = ((scale & 0xFFFF) << SCALE_LSB) | ((shift & 0x1F) << SCALE_SHIFT_LSB)
    return {"MEL_FLOOR": floor & 0xFFFFFFFF, "MEL_CTRL": ctrl, "MEL_SCALE": scale_word}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--low", type=float, default=20.0, help="lowest filter edge in Hz")
    parser.add_argument("--high", type=float, default=8000.0, help="highest filter edge in Hz")
    parser.add_argument("--floor", type=lambda text: int(text, 0), default=1024)
    parser.add_argument("--norm-shift", type=int, default=4)
    parser.add_argument("--norm-enable", type=int, default=1)
    parser.add_argument("--log-offset", type=int, default=0)
    parser.add_argument("--scale", type=int, default=1)
    parser.add_argument("--shift", type=int, default=15)
    parser.add_argument("--out", help="file for the table words, one hex word per line")
    args = parser.parse_args()

    entries = mel_entries(args.low, args.high)
    words = [pack_entry(*entry) for entry in entries]
    registers = register_values(len(words), args.floor, args.norm_shift, args.norm_enable,
                                args.log_offset, args.scale, args.shift)
    for name, value in registers.items():
        print(f"{name} 0x{value:08X}")
    print(f"entries {len(words)}")
    if args.out:
        with open(args.out, "w") as handle:
            for word in words:
                handle.write(f"{word:08x}\n")
    else:
        for word in words:
            print(f"0x{word:08X}")


if __name__ == "__main__":
    main()
