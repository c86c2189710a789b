#!/usr/bin/env python3
"""Model images with chosen dead channels, for the zero-skipping tests."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "scripts"))
import tv_pack as tp  # noqa: E402


def kill(layer, channels, keep_bias=False):
    """Output channels whose filters hold no weight. With a zero bias their words are 0."""
    channels = list(channels)
    if layer.weights is not None:
        layer.weights[channels, :] = 0
    if not keep_bias:
        layer.bias[channels] = 0


def build(layers, rng, classes, ly0, lx0, dead):
    """Calibrate with the dead filters already empty, then zero their biases."""
    for index, channels in dead.items():
        if layers[index].weights is not None:
            layers[index].weights[list(channels), :] = 0
    model = tp.finish(layers, rng, classes, ly0, lx0)
    for index, channels in dead.items():
        kill(model.layers[index], channels)
    return model


def fc_dead(seed, channels):
    """The minimal network with CONV channels dead, so the FC inputs of those channels are 0.
    Every other GAPOOL channel gets a bias of about 20, which keeps its output above 0."""
    model = tp.minimal_model(seed=seed, sparsity=0.5)
    conv, gap = model.layers[0], model.layers[1]
    for c in range(gap.out_ch):
        gap.bias[c] = int(round(20 * 2.0 ** int(gap.shift[c]) / int(gap.mult[c])))
    kill(conv, channels)
    kill(gap, channels)
    return model


def fc_silence(seed):
    """The minimal network with every CONV bias below zero, so that on silence the ReLU gives
    0 everywhere and the FC input vector is all zero."""
    model = tp.minimal_model(seed=seed, sparsity=0.5)
    conv, gap = model.layers[0], model.layers[1]
    conv.bias = -np.abs(conv.bias) - 1
    gap.bias[:] = 0
    return model


def dw_pw(seed):
    """CONV 3x3 (1 to 16) at level (1, 1), DW 3x3 with stride 2 on that plane, PW 16 to 32.
    CONV channels 0, 7 and 15 are dead, so those DW filters are empty. DW channels 0 and 7
    keep their bias (bias-only tiles), while DW channels 4 and 15 are dead for the PW."""
    rng = np.random.default_rng(seed)
    layers = [tp.make_layer(rng, tp.CONV, 1, 16, (3, 3), (1, 1), (1, 1)),
              tp.make_layer(rng, tp.DWCONV, 16, 16, (3, 3), (2, 2), (1, 1)),
              tp.make_layer(rng, tp.PWCONV, 16, 32, clamp=tp.CLAMP_NONE),
              tp.Layer(kind=tp.GAPOOL, in_ch=32, out_ch=32),
              tp.make_layer(rng, tp.FC, 32, 12, clamp=tp.CLAMP_NONE)]
    model = build(layers, rng, 12, 1, 1, {0: (0, 7, 15), 1: (4,)})
    kill(model.layers[1], (15,))

    # biases that requantize to about 50, so that the empty filters write nonzero words
    dw = model.layers[1]
    for c in (0, 7):
        dw.bias[c] = int(round(50 * 2.0 ** int(dw.shift[c]) / int(dw.mult[c])))
    return model


def watermark(seed):
    """Planes of one and two tiles from level (3, 3), each read by a PW layer with dead
    channels, so the mask of its first pass waits for most of the producer's plane."""
    rng = np.random.default_rng(seed)
    layers = [tp.make_layer(rng, tp.CONV, 1, 8, (3, 3), (2, 2), (1, 1)),
              tp.make_layer(rng, tp.DWCONV, 8, 8, (3, 3), (2, 2), (1, 1)),
              tp.make_layer(rng, tp.DWCONV, 8, 8, (3, 3), (1, 2), (1, 1)),
              tp.make_layer(rng, tp.PWCONV, 8, 16),
              tp.make_layer(rng, tp.DWCONV, 16, 16, (3, 3), (2, 1), (1, 1)),
              tp.make_layer(rng, tp.PWCONV, 16, 16, clamp=tp.CLAMP_NONE),
              tp.Layer(kind=tp.GAPOOL, in_ch=16, out_ch=16),
              tp.make_layer(rng, tp.FC, 16, 12, clamp=tp.CLAMP_NONE)]
    return build(layers, rng, 12, 3, 3, {2: (1, 6), 4: (0, 5, 11, 12)})


def stream_tpool(seed):
    """The reference streaming network with a TPOOL that scales its sum by 1/256, so that one
    step over 32 rounds to 0 in every channel and the FC input is all zero in the first hop
    of every stream. More steps give nonzero inputs later on."""
    rng = np.random.default_rng(seed)
    layers = [tp.stream_layer(rng, tp.CONV, 1, 64, stride=(2, 2))]
    for block in range(5):
        relu6 = block % 2 == 1
        layers.append(tp.stream_layer(rng, tp.DWCONV, 64, 64,
                                      clamp=tp.CLAMP_RELU6 if relu6 else tp.CLAMP_RELU,
                                      relu6_max=96 if relu6 else 0))
        layers.append(tp.stream_layer(rng, tp.PWCONV, 64, 64, (1, 1), clamp=tp.CLAMP_NONE))
    layers += tp.stream_head(rng, 0.5, 64, 12, 32)
    tpool = layers[-2]
    tpool.fixed = True
    tpool.bias = np.zeros(64, dtype=np.int64)
    tpool.mult = np.ones(64, dtype=np.int64)
    tpool.shift = np.full(64, 8, dtype=np.int64)
    return tp.stream_model(layers, rng, 12, 1)


IMAGES = {
    "zero_fc_silence": lambda: fc_silence(71),
    "zero_fc_first": lambda: fc_dead(72, [0]),
    "zero_fc_last": lambda: fc_dead(73, [63]),
    "zero_dw_pw": lambda: dw_pw(74),
    "zero_watermark": lambda: watermark(75),
    "zero_stream_tpool": lambda: stream_tpool(77),
}

# A weight stream error in the PW layer, whose input has dead channels
BAD_STREAMS = {"zero_stream_bad": ("zero_dw_pw", "past", 2, 76)}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder")
    args = parser.parse_args()
    for name, make in IMAGES.items():
        image = tp.pack(make())
        verdict = tp.check_rules(image)
        if verdict is not None:
            sys.exit(f"{name}: layer {verdict[0]}, {verdict[1]}")
        with open(os.path.join(args.folder, name + ".bin"), "wb") as out:
            out.write(image)
    for name, (base, kind, layer, seed) in BAD_STREAMS.items():
        image = tp.break_stream(IMAGES[base](), kind, str(layer), seed)
        if tp.check_rules(image) is not None:
            sys.exit(f"{name}: breaks a layer rule")
        with open(os.path.join(args.folder, name + ".bin"), "wb") as out:
            out.write(image)


if __name__ == "__main__":
    main()
