#!/usr/bin/env python3
"""Compare INT8 features with the float64 front-end reference."""

import argparse
import ctypes
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fe_reference  # noqa: E402

BANDS = fe_reference.BANDS

REG_CTRL = 0x004
REG_PREEMPH = 0x008
REG_MEL_FLOOR = 0x060
REG_MEL_CTRL = 0x064
REG_MEL_SCALE = 0x068
REG_MEL_TAB_ADDR = 0x070
REG_MEL_TAB_DATA = 0x074


# Case files


def read_words(path):
    words = []
    with open(path) as file:
        for line in file:
            text = line.strip()
            if text and not text.startswith(("#", "/")):
                words.append(int(text, 16))
    return np.array(words, dtype=np.uint32)


def read_case(directory, name):
    settings = {}
    with open(os.path.join(directory, name + ".cfg")) as file:
        for line in file:
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            key, value = text.split()[:2]
            settings[key] = value if key == "mel_table" else int(value, 0)
    words = read_words(os.path.join(directory, name + ".hex"))[: settings["samples"]]
    pcm = np.stack([(words & 0xFFFF).astype(np.uint16).view(np.int16),
                    (words >> 16).astype(np.uint16).view(np.int16)]).astype(np.int64)
    table = read_words(os.path.join(directory, settings["mel_table"]))
    return settings, pcm, table


def read_dump(path):
    """Return {epoch: (first_sample, {hop: features[2][40]})}."""
    epochs = {}
    current = None
    with open(path) as file:
        for line in file:
            fields = line.split()
            if fields[0] == "epoch":
                current = int(fields[1])
                epochs[current] = (int(fields[2]), {})
            else:
                values = np.array([int(v) for v in fields[1:]]).reshape(2, BANDS)
                epochs[current][1][int(fields[0])] = values
    return epochs


# C model through ctypes


class Frame(ctypes.Structure):
    _fields_ = [("hop", ctypes.c_uint32), ("feature", (ctypes.c_int8 * BANDS) * 2)]


def model_features(library, settings, pcm, table):
    """Run tvm_fe on a case, resetting where the testbench resets."""
    library.tvm_fe_new.restype = ctypes.c_void_p
    library.tvm_fe_free.argtypes = [ctypes.c_void_p]
    library.tvm_fe_reset.argtypes = [ctypes.c_void_p]
    library.tvm_fe_write_reg.argtypes = [ctypes.c_void_p, ctypes.c_uint32, ctypes.c_uint32]
    library.tvm_fe_push.argtypes = [ctypes.c_void_p, ctypes.c_int16, ctypes.c_int16,
                                    ctypes.POINTER(Frame)]
    model = library.tvm_fe_new()

    def configure(with_table):
        library.tvm_fe_write_reg(model, REG_PREEMPH, settings.get("preemph_coef", 0))
        library.tvm_fe_write_reg(model, REG_MEL_FLOOR, settings.get("mel_floor", 0))
        library.tvm_fe_write_reg(model, REG_MEL_CTRL, settings.get("mel_ctrl", 0))
        library.tvm_fe_write_reg(model, REG_MEL_SCALE, settings.get("mel_scale", 0))
        if with_table:
            library.tvm_fe_write_reg(model, REG_MEL_TAB_ADDR, 0)
            for entry in table:
                library.tvm_fe_write_reg(model, REG_MEL_TAB_DATA, int(entry))
        library.tvm_fe_write_reg(model, REG_CTRL, 1 | (settings.get("preemph_en", 0) << 1))

    epochs = {}
    reset_sample = settings.get("reset_sample", -1)
    library.tvm_fe_reset(model)
    configure(True)
    epoch = 0
    epochs[0] = (0, {})
    frame = Frame()
    pause_sample = settings.get("pause_sample", -1)
    for index in range(pcm.shape[1]):
        if index == pause_sample:
            library.tvm_fe_write_reg(model, REG_PREEMPH, settings["resume_preemph_coef"])
            library.tvm_fe_write_reg(model, REG_CTRL, 1 | (settings["resume_preemph_en"] << 1))
        if index == reset_sample:
            library.tvm_fe_reset(model)
            configure(settings.get("reload_table", 1) != 0)
            epoch += 1
            epochs[epoch] = (index, {})
        if library.tvm_fe_push(model, int(pcm[0, index]), int(pcm[1, index]), ctypes.byref(frame)):
            values = np.array([[frame.feature[c][b] for b in range(BANDS)] for c in range(2)])
            epochs[epoch][1][frame.hop] = values
    library.tvm_fe_free(model)
    return epochs


# Comparison


def compare(settings, pcm, table, epochs):
    """Return (values within 1 LSB, values compared, worst error)."""
    within = 0
    total = 0
    worst = 0.0
    starts = sorted(first for first, _ in epochs.values())
    for first, frames in epochs.values():
        later = [s for s in starts if s > first]
        last = later[0] if later else pcm.shape[1]
        reference = fe_reference.features(pcm[:, first:last], settings, table, first)
        for hop, values in frames.items():
            index = hop - fe_reference.FIRST_HOP
            if index < 0 or index >= len(reference):
                raise SystemExit(f"hop {hop} has no reference frame")
            error = np.abs(values - reference[index])
            within += int(np.count_nonzero(error <= 1.0))
            total += error.size
            worst = max(worst, float(error.max()))
    return within, total, worst


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cases", required=True, help="directory of .cfg and .hex files")
    source = parser.add_mutually_exclusive_group(required=True)
    source.add_argument("--dumps", help="directory of feature dumps from the testbench")
    source.add_argument("--model", help="tvm_fe shared library")
    parser.add_argument("--target", type=float, default=99.0, help="percent within 1 LSB")
    parser.add_argument("names", nargs="*", help="cases to check (default: every case)")
    args = parser.parse_args()

    names = args.names or sorted(f[:-4] for f in os.listdir(args.cases) if f.endswith(".cfg"))
    library = ctypes.CDLL(os.path.abspath(args.model)) if args.model else None

    within_all = 0
    total_all = 0
    missing = []
    print(f"{'case':24s} {'values':>8s} {'within 1 LSB':>13s} {'worst':>7s}")
    for name in names:
        settings, pcm, table = read_case(args.cases, name)
        if library:
            epochs = model_features(library, settings, pcm, table)
        else:
            path = os.path.join(args.dumps, name + ".feat")
            if not os.path.exists(path):
                print(f"{name:24s} no dump")
                missing.append(name)
                continue
            epochs = read_dump(path)
        within, total, worst = compare(settings, pcm, table, epochs)
        within_all += within
        total_all += total
        percent = 100.0 * within / total if total else 0.0
        print(f"{name:24s} {total:8d} {percent:12.2f}% {worst:7.2f}")

    percent = 100.0 * within_all / total_all if total_all else 0.0
    print(f"{'overall':24s} {total_all:8d} {percent:12.2f}%")
    if missing:
        print(f"FAIL: no features for {' '.join(missing)}")
        return 1
    if percent < args.target:
        print(f"FAIL: {percent:.2f}% of values within 1 LSB, target {args.target}%")
        return 1
    print(f"PASS: {percent:.2f}% of values within 1 LSB")
    return 0


if __name__ == "__main__":
    sys.exit(main())
