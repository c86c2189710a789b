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


def input_words(model, index):
    """Words of one input step of a streaming layer, without the bitmap word."""
    ly, channels, vector = model.ly0, 1, False
    for layer in model.layers[:index]:
        ly, channels, vector = ly - layer.sy2, layer.out_ch, layer.kind in tp.VECTOR_KINDS
    return tp.step_words(model, ly, channels, vector)


def bitmap_fc():
    """stream_small with RING_BITMAP on its FC layer."""
    model = tp.stream_small_model(seed=14, sparsity=0.5)
    index = [layer.kind for layer in model.layers].index(tp.FC)
    return tp.set_ring(tp.pack(model), index, ring_bitmap=1)


def bitmap_words_dw():
    """stream_small with no room for the bitmap word in the ring of its depthwise layer,
    which tv_post rather than the copy writes."""
    model = tp.stream_small_model(seed=14, sparsity=0.5)
    return tp.set_ring(tp.pack(model), 1, ring_words=input_words(model, 1))


def bitmap_full():
    """A full-recompute image with RING_BITMAP set in every layer, which must be ignored."""
    model = tp.mixed_model(seed=30, sparsity=0.5, empty_last=True, minus8=True)
    image = tp.pack(model)
    for index in range(len(model.layers)):
        image = tp.set_ring(image, index, ring_bitmap=1)
    return image


def lift_layer(layer, channels=None):
    """Biases of the chosen output channels (all by default) raised above the most negative
    accumulator the layer can reach, so that none of their output bytes is ever 0."""
    channels = np.arange(layer.out_ch) if channels is None else np.asarray(channels)
    reach = -tp.dead_bias(layer)
    margin = np.array([-(-(1 << int(s)) // int(m)) + 1 for s, m in
                       zip(layer.shift, layer.mult)], dtype=np.int64)
    layer.bias = np.array(layer.bias, dtype=np.int64)
    layer.bias[channels] = (reach + margin)[channels]
    if layer.bias.max() >= 1 << 23:
        raise ValueError(f"{tp.KIND_NAMES[layer.kind]} bias past 24 bits")
    low = tp.requant(-reach, layer.bias, layer.mult, layer.shift, layer.clamp, layer.relu6_max)
    if low[channels].min() < 1:
        raise ValueError(f"{tp.KIND_NAMES[layer.kind]} output can still reach 0")


def lift(model):
    """Every hidden layer lifted, so that no word, line or vector element is ever dead."""
    for layer in model.layers[:-1]:
        lift_layer(layer)
    return model


def dw_half(seed):
    """The reference network at 80% in which exactly half the channels that feed each
    depthwise layer are dead in every tile: layer 0 and every pointwise layer ahead of a
    depthwise one get 32 dead channels and 32 lifted ones. The depthwise filters of the dead
    channels keep their biases, so their tiles are bias-only."""
    model = tp.reference_model(seed=seed, sparsity=0.8)
    rng = np.random.default_rng(seed)
    for index, layer in enumerate(model.layers):
        if index + 1 < len(model.layers) and model.layers[index + 1].kind == tp.DWCONV:
            dead = rng.choice(layer.out_ch, layer.out_ch // 2, replace=False)
            lift_layer(layer, np.setdiff1d(np.arange(layer.out_ch), dead))
            kill(layer, dead)
    return model


def stream_bands(seed):
    """The reference streaming network with channel 0 of its last pointwise layer dead, so the
    last plane step written before each layer 0 has bit 0 set while the copied frame does
    not."""
    model = tp.stream_ref_model(seed=seed, sparsity=0.5)
    pointwise = [layer for layer in model.layers if layer.kind == tp.PWCONV]
    kill(pointwise[-1], [0])
    return model


IMAGES = {
    "zero_fc_silence": lambda: fc_silence(71),
    "zero_fc_first": lambda: fc_dead(72, [0]),
    "zero_fc_last": lambda: fc_dead(73, [63]),
    "zero_dw_pw": lambda: dw_pw(74),
    "zero_watermark": lambda: watermark(75),
    "zero_stream_tpool": lambda: stream_tpool(77),
    "zero_dw_half": lambda: dw_half(13),
    "zero_cost_ref": lambda: lift(tp.reference_model(seed=10, sparsity=0.5)),
    "zero_cost_stream": lambda: lift(tp.stream_ref_model(seed=10, sparsity=0.5)),
    "zero_stream_bands": lambda: stream_bands(10),
}

# RING_BITMAP patched into packed images, beside the packer's own bitmap rules
PATCHED = {
    "bad_bitmap_fc": bitmap_fc,
    "bad_bitmap_words_dw": bitmap_words_dw,
    "bitmap_full": bitmap_full,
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
    for name, make in PATCHED.items():
        image = make()
        verdict = tp.check_rules(image)
        if (verdict is None) == name.startswith("bad_"):
            sys.exit(f"{name}: the packer's layer rules give {verdict}")
        with open(os.path.join(args.folder, name + ".bin"), "wb") as out:
            out.write(image)


if __name__ == "__main__":
    main()
