#!/usr/bin/env python3
"""One GRU step of the C reference model against float64 on the same INT8 inputs."""

import argparse
import ctypes
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import tv_pack  # noqa: E402

TARGET = 0.99
TOLERANCE = 2
SHAPES = ((64, 64), (256, 64), (1, 1), (17, 33), (128, 32), (5, 64), (64, 1), (200, 48))
X_SCALE = 1 / 64


def random_gru(rng, inputs, units):
    """Float GRU in PyTorch form with its default initialization range."""
    bound = 1 / np.sqrt(units)
    return (rng.uniform(-bound, bound, (3 * units, inputs)),
            rng.uniform(-bound, bound, (3 * units, units)),
            rng.uniform(-bound, bound, 3 * units), rng.uniform(-bound, bound, 3 * units))


def float_step(layer, x, h):
    """h' x 128 of the dequantized GRU: every record's scale applied to its INT8 row, no
    rounding and no clamp."""
    units = layer.out_ch
    scale = (layer.mult / np.power(2.0, layer.shift) / 256).reshape(4, units)
    bias = layer.bias.reshape(4, units) * scale
    acc_r, acc_z, acc_nh, acc_nx = (acc.astype(np.float64) for acc in
                                    tv_pack.gru_accs(layer, x, h))
    r = 1 / (1 + np.exp(-(acc_r * scale[0] + bias[0])))
    z = 1 / (1 + np.exp(-(acc_z * scale[1] + bias[1])))
    n = np.tanh(acc_nx * scale[3] + bias[3] + r * (acc_nh * scale[2] + bias[2]))
    return 128 * (n + z * (h / 128 - n))


def load(library):
    engine = ctypes.CDLL(library)
    step = engine.tvm_eng_gru_step
    pointer = np.ctypeslib.ndpointer
    step.argtypes = [ctypes.c_int, ctypes.c_int, pointer(np.int8), pointer(np.int8),
                     pointer(np.int8), pointer(np.int32), pointer(np.uint32), pointer(np.intc),
                     pointer(np.int8), pointer(np.int32)]
    step.restype = ctypes.c_int
    return step


def c_step(step, layer, x, h):
    units = layer.out_ch
    # blocks in image order, H bytes each
    blocks = np.ascontiguousarray(layer.weights.T.astype(np.int8))
    h_next = np.zeros(units, dtype=np.int8)
    gates = np.zeros(4 * units, dtype=np.int32)
    code = step(layer.in_ch, units, x.astype(np.int8), h.astype(np.int8), blocks,
                layer.bias.astype(np.int32), layer.mult.astype(np.uint32),
                layer.shift.astype(np.intc), h_next, gates)
    if code:
        raise ValueError(f"tvm_eng_gru_step returned {code} for I {layer.in_ch} H {units}")
    return h_next.astype(np.int64), gates.reshape(4, units).astype(np.int64)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("library", help="shared build of tvm_eng.c")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--grus", type=int, default=8, help="random GRUs per shape")
    parser.add_argument("--steps", type=int, default=64, help="random (x, h) pairs per GRU")
    args = parser.parse_args()

    try:
        step = load(args.library)
    except (OSError, AttributeError) as error:
        print(f"FAIL gru_step_check: {error}")
        return 1

    rng = np.random.default_rng(args.seed)
    errors, differ = [], 0
    for inputs, units in SHAPES:
        for _ in range(args.grus):
            layer = tv_pack.quantize_gru(*random_gru(rng, inputs, units), X_SCALE)
            for _ in range(args.steps):
                x = rng.integers(-128, 128, inputs)
                h = rng.integers(-127, 128, units)
                try:
                    got, gates = c_step(step, layer, x, h)
                except ValueError as error:
                    print(f"FAIL gru_step_check: {error}")
                    return 1

                # the packer's own integer step must agree bit for bit
                ours = tv_pack.gate_values(layer, tv_pack.gru_accs(layer, x, h))
                if not (np.array_equal(got, tv_pack.gru_step(layer, x, h))
                        and np.array_equal(gates, np.stack(ours))):
                    differ += 1
                errors.append(np.abs(got - float_step(layer, x, h)))
    errors = np.concatenate(errors)

    within = float(np.mean(errors <= TOLERANCE))
    print(f"{errors.size} h' values from {len(SHAPES) * args.grus} GRUs: "
          f"{100 * within:.2f}% within {TOLERANCE} LSB, {100 * np.mean(errors <= 1):.2f}% within"
          f" 1 LSB, mean {errors.mean():.3f}, largest {errors.max():.2f} LSB")
    if differ:
        print(f"FAIL gru_step_check: the C model and the packer differ on {differ} steps")
        return 1
    verdict = "PASS" if within >= TARGET else "FAIL"
    print(f"{verdict} gru_step_check: {100 * within:.2f}% of h' within {TOLERANCE} LSB, target"
          f" {100 * TARGET:.0f}%")
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
