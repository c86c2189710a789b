#!/usr/bin/env python3
"""Tarvisio-KWS model image packer and NumPy integer reference."""

import argparse
import struct
import sys
import zlib
from dataclasses import dataclass, field

import numpy as np

MAGIC = 0x4B575654
BANDS, FRAMES = 40, 64
WORDS, WORD_BYTES = 768, 64
CONV, DWCONV, PWCONV, AVGPOOL, GAPOOL, FC = range(6)
CLAMP_NONE, CLAMP_RELU, CLAMP_RELU6 = range(3)
KIND_NAMES = ["conv", "dwconv", "pwconv", "avgpool", "gapool", "fc"]

CSD = {
    0: [], 1: [(0, 0)], 2: [(0, 1)], 3: [(0, 2), (1, 0)], 4: [(0, 2)], 5: [(0, 2), (0, 0)],
    6: [(0, 3), (1, 1)], 7: [(0, 3), (1, 0)], -1: [(1, 0)], -2: [(1, 1)], -3: [(1, 2), (0, 0)],
    -4: [(1, 2)], -5: [(1, 2), (1, 0)], -6: [(1, 3), (0, 1)], -7: [(1, 3), (0, 0)], -8: [(1, 3)],
}


def crc32(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0xEDB88320 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


@dataclass
class Layer:
    kind: int
    in_ch: int
    out_ch: int
    kh: int = 1
    kw: int = 1
    sy2: int = 0
    sx2: int = 0
    pad_y: int = 0
    pad_x: int = 0
    clamp: int = CLAMP_NONE
    relu6_max: int = 0
    weights: np.ndarray = None  # conv [oc, filter], FC [out, in]
    bias: np.ndarray = None
    mult: np.ndarray = None
    shift: np.ndarray = None
    tail_escape: bool = False
    w_offset: int = 0
    w_bytes: int = 0
    p_offset: int = 0

    @property
    def taps(self):
        return self.kh * self.kw

    @property
    def filter_size(self):
        if self.kind in (CONV, PWCONV):
            return self.in_ch * self.taps
        if self.kind == DWCONV:
            return self.taps
        if self.kind == FC:
            return self.in_ch
        return 0

    @property
    def weighted(self):
        return self.kind in (CONV, DWCONV, PWCONV, FC)


@dataclass
class Model:
    layers: list
    n_classes: int
    ly0: int = 0
    lx0: int = 0
    extra: dict = field(default_factory=dict)


# Weight stream

def encode_stream(weights, tail_escape=False):
    """Run-length entries for a [oc, filter] INT4 array, one layer pass."""
    out = bytearray()
    filters, size = weights.shape
    for oc in range(filters):
        row = weights[oc]
        nonzero = np.flatnonzero(row)
        if nonzero.size == 0:
            out.append(0x00)
            continue
        position = 0
        for index in nonzero:
            gap = int(index) - position
            while gap > 15:
                out.append(0xF0)
                gap -= 16
            out.append((gap << 4) | (int(row[index]) & 15))
            position = int(index) + 1
        tail = size - position
        if tail == 0:
            continue
        if tail_escape and oc == filters - 1 and tail >= 2:
            while tail:
                step = min(16, tail)
                if tail - step == 1:
                    step -= 1
                out.append((step - 1) << 4)
                tail -= step
        else:
            out.append(0x00)
    return bytes(out)


def decode_stream(data, offset, out_ch, size):
    weights = np.zeros(out_ch * size, dtype=np.int64)
    total = out_ch * size
    position = 0
    address = offset
    while position < total:
        entry = data[address]
        address += 1
        value, run = entry & 15, entry >> 4
        if value:
            position += run
            if position >= total:
                raise ValueError("weight past the end of the layer")
            weights[position] = value - 16 if value >= 8 else value
            position += 1
        elif run:
            position += run + 1
        else:
            position = (position // size + 1) * size
    if position != total:
        raise ValueError("stream overshoots the layer")
    return weights.reshape(out_ch, size), address - offset


def encode_dense(weights):
    out_ch, in_ch = weights.shape
    groups = (out_ch + 63) // 64
    area = bytearray(32 * groups * in_ch)
    for o in range(out_ch):
        group, lane = divmod(o, 64)
        for i in range(in_ch):
            index = 32 * (group * in_ch + i) + lane // 2
            nibble = int(weights[o, i]) & 15
            area[index] |= nibble << 4 if lane & 1 else nibble
    return bytes(area)


# Image

def descriptor(layer):
    bits = (layer.kind | layer.kh << 4 | layer.kw << 7 | layer.sy2 << 10 | layer.sx2 << 11
            | layer.pad_y << 12 | layer.pad_x << 15 | layer.clamp << 18 | layer.relu6_max << 20)
    word = struct.pack("<IBBH", bits, layer.in_ch - 1, layer.out_ch - 1, 0)
    word += struct.pack("<HHH", layer.w_offset, layer.w_bytes, layer.p_offset)
    return word.ljust(32, b"\0")


def param_record(bias, mult, shift):
    value = (int(bias) & 0xFFFFFF) | (int(mult) & 0xFFFFFFFF) << 24 | (int(shift) & 63) << 56
    return struct.pack("<Q", value)


def pack(model):
    body = bytearray(32 * (1 + len(model.layers)))
    for layer in model.layers:
        if layer.kind == FC:
            body.extend(b"\0" * (-len(body) % 32))
            blob = encode_dense(layer.weights)
        elif layer.weighted:
            blob = encode_stream(layer.weights, layer.tail_escape)
        else:
            blob = b""
        layer.w_offset = len(body) if blob else 0
        layer.w_bytes = len(blob)
        body.extend(blob)
    for layer in model.layers:
        body.extend(b"\0" * (-len(body) % 8))
        layer.p_offset = len(body)
        for c in range(layer.out_ch):
            body.extend(param_record(layer.bias[c], layer.mult[c], layer.shift[c]))
    body.extend(b"\0" * (-len(body) % 8))
    size = len(body) + 8
    if size > 32768:
        raise ValueError(f"image of {size} bytes exceeds a slot")
    header = struct.pack("<IBBBBH", MAGIC, len(model.layers), model.n_classes,
                         model.ly0 | model.lx0 << 4, 0, size & 0xFFFF)
    body[0:32] = header.ljust(32, b"\0")
    for index, layer in enumerate(model.layers):
        body[32 * (index + 1):32 * (index + 2)] = descriptor(layer)
    return bytes(body) + struct.pack("<II", zlib.crc32(bytes(body)), 0)


def parse(image):
    magic, n_layers, n_classes, levels, _, size = struct.unpack_from("<IBBBBH", image, 0)
    if magic != MAGIC or size != len(image):
        raise ValueError("bad header")
    if struct.unpack_from("<I", image, size - 8)[0] != crc32(image[:size - 8]):
        raise ValueError("CRC mismatch")
    model = Model(layers=[], n_classes=n_classes, ly0=levels & 15, lx0=levels >> 4)
    for index in range(n_layers):
        bits, in_m1, out_m1 = struct.unpack_from("<IBB", image, 32 * (index + 1))
        w_offset, w_bytes, p_offset = struct.unpack_from("<HHH", image, 32 * (index + 1) + 8)
        layer = Layer(kind=bits & 15, kh=bits >> 4 & 7, kw=bits >> 7 & 7, sy2=bits >> 10 & 1,
                      sx2=bits >> 11 & 1, pad_y=bits >> 12 & 7, pad_x=bits >> 15 & 7,
                      clamp=bits >> 18 & 3, relu6_max=bits >> 20 & 255, in_ch=in_m1 + 1,
                      out_ch=out_m1 + 1, w_offset=w_offset, w_bytes=w_bytes, p_offset=p_offset)
        if layer.kind == FC:
            area = np.frombuffer(image, np.uint8, 32 * layer.in_ch * ((layer.out_ch + 63) // 64),
                                 w_offset)
            nibbles = np.stack([area & 15, area >> 4], axis=1).reshape(-1, 64).astype(np.int64)
            nibbles = np.where(nibbles >= 8, nibbles - 16, nibbles)
            groups = nibbles.reshape(-1, layer.in_ch, 64)
            layer.weights = groups.transpose(0, 2, 1).reshape(-1, layer.in_ch)[:layer.out_ch]
        elif layer.weighted:
            layer.weights, used = decode_stream(image, w_offset, layer.out_ch, layer.filter_size)
            if used > w_bytes:
                raise ValueError("stream longer than W_BYTES")
        records = np.frombuffer(image, "<u8", layer.out_ch, p_offset).astype(object)
        bias = np.array([int(r) & 0xFFFFFF for r in records], dtype=np.int64)
        layer.bias = np.where(bias >= 1 << 23, bias - (1 << 24), bias)
        layer.mult = np.array([int(r) >> 24 & 0xFFFFFFFF for r in records], dtype=np.int64)
        layer.shift = np.array([int(r) >> 56 & 63 for r in records], dtype=np.int64)
        model.layers.append(layer)
    return model


# Integer reference

def requant(acc, bias, mult, shift, clamp, relu6_max):
    """acc [C, ...] int64, parameters per channel along axis 0."""
    shape = (-1,) + (1,) * (acc.ndim - 1)
    value = (acc + bias.reshape(shape)) * mult.reshape(shape)
    shift = shift.reshape(shape)
    half = np.where(shift > 0, np.left_shift(1, np.maximum(shift - 1, 0)), 0)
    result = np.right_shift(value + half, shift)
    low = -128 if clamp == CLAMP_NONE else 0
    high = relu6_max if clamp == CLAMP_RELU6 else 127
    return np.clip(result, low, high).astype(np.int64)


def conv_acc(layer, planes):
    """planes [C, H, W] int64 -> acc [OC, Ho, Wo] int64."""
    channels, height, width = planes.shape
    sy, sx = (2 if layer.sy2 else 1), (2 if layer.sx2 else 1)
    out_h, out_w = height // sy, width // sx
    padded = np.zeros((channels, height + 2 * 5, width + 2 * 5), dtype=np.int64)
    padded[:, 5:5 + height, 5:5 + width] = planes
    acc = np.zeros((layer.out_ch, out_h, out_w), dtype=np.int64)
    for ky in range(layer.kh):
        for kx in range(layer.kw):
            y0, x0 = 5 + ky - layer.pad_y, 5 + kx - layer.pad_x
            window = padded[:, y0:y0 + sy * out_h:sy, x0:x0 + sx * out_w:sx]
            tap = ky * layer.kw + kx
            if layer.kind == AVGPOOL:
                acc += window
            elif layer.kind == DWCONV:
                acc += layer.weights[:, tap].reshape(-1, 1, 1) * window
            else:
                w = layer.weights.reshape(layer.out_ch, layer.in_ch, layer.taps)[:, :, tap]
                acc += np.tensordot(w, window, axes=([1], [0]))
    return acc


def layer_acc(layer, x):
    if layer.kind == GAPOOL:
        return x.reshape(x.shape[0], -1).sum(axis=1)
    if layer.kind == FC:
        return layer.weights @ x
    return conv_acc(layer, x)


def forward(model, feature_map, keep_acc=False):
    """Run the integer network; returns per layer (output, acc)."""
    x = np.asarray(feature_map, dtype=np.int64).reshape(1, BANDS, FRAMES)
    outputs = []
    for layer in model.layers:
        acc = layer_acc(layer, x)
        y = requant(acc, layer.bias, layer.mult, layer.shift, layer.clamp, layer.relu6_max)
        outputs.append((y, acc if keep_acc else None))
        x = y
    return outputs


# Activation layout

def geometry(model):
    rows, pitch = BANDS >> model.ly0, FRAMES >> model.lx0
    return rows, pitch, -(-rows * pitch // 64)


def plane_words(model, plane, ly, lx):
    rows, pitch, sub_words = geometry(model)
    out = np.zeros((1 << (ly + lx)) * sub_words * 64, dtype=np.uint8)
    for sp in range(1 << (ly + lx)):
        py, px = sp >> lx, sp & ((1 << lx) - 1)
        sub = plane[py::1 << ly, px::1 << lx][:rows, :pitch]
        out[sp * sub_words * 64:sp * sub_words * 64 + rows * pitch] = sub.reshape(-1) & 255
    return out.reshape(-1, 64)


def layer_writes(model, outputs):
    """Expected tv_post writes per layer: list of (word, 64 bytes) in write order."""
    ly, lx = model.ly0, model.lx0
    result = []
    for layer, (y, _) in zip(model.layers, outputs):
        writes = []
        if layer.kind in (GAPOOL, FC):
            data = np.zeros(((layer.out_ch + 63) // 64) * 64, dtype=np.uint8)
            data[:layer.out_ch] = y & 255
            writes = [(w, data[64 * w:64 * w + 64]) for w in range(len(data) // 64)]
        else:
            ly, lx = ly - layer.sy2, lx - layer.sx2
            words = [plane_words(model, y[c], ly, lx) for c in range(layer.out_ch)]
            per_plane = words[0].shape[0]
            for t in range(per_plane):
                for c in range(layer.out_ch):
                    writes.append((c * per_plane + t, words[c][t]))
        result.append(writes)
    return result


def write_expected(path, model, feature_map):
    outputs = forward(model, feature_map)
    with open(path, "wb") as handle:
        writes = layer_writes(model, outputs)
        handle.write(struct.pack("<I", len(writes)))
        for layer_list in writes:
            handle.write(struct.pack("<I", len(layer_list)))
            for word, data in layer_list:
                handle.write(struct.pack("<I", word) + bytes(data))
        logits = outputs[-1][0][:model.n_classes]
        handle.write(bytes(np.asarray(logits, dtype=np.int64).astype(np.int8).tobytes()))


# Builders

def random_weights(rng, shape, sparsity):
    values = rng.choice([v for v in range(-8, 8) if v], size=shape)
    flat = values.reshape(-1)
    zeros = int(round(sparsity * flat.size))
    flat[rng.permutation(flat.size)[:zeros]] = 0
    return flat.reshape(shape).astype(np.int64)


def calibration_maps(rng, count=4):
    maps = []
    for _ in range(count):
        base = rng.normal(0, 1, (BANDS, FRAMES))
        smooth = np.cumsum(base, axis=1) / np.sqrt(np.arange(1, FRAMES + 1))
        smooth += np.linspace(-1, 1, BANDS)[:, None] * rng.normal(0, 1)
        maps.append(np.clip(np.round(smooth * 40), -128, 127).astype(np.int64))
    return maps


def split_multiplier(scale):
    """MULT (unsigned 32-bit) and SHIFT with MULT / 2^SHIFT close to scale."""
    shift = 30 - int(np.floor(np.log2(scale)))
    shift = max(0, min(63, shift))
    mult = int(round(scale * (1 << shift)))
    while mult >= 1 << 32:
        shift -= 1
        mult = int(round(scale * (1 << shift)))
    return mult, shift


def calibrate(model, rng, maps, target=110, logit_target=60):
    """Choose bias, MULT and SHIFT per channel so every layer spans the INT8 range."""
    xs = [np.asarray(m, dtype=np.int64).reshape(1, BANDS, FRAMES) for m in maps]
    for layer in model.layers:
        accs = [layer_acc(layer, x) for x in xs]
        stacked = np.stack([a.reshape(layer.out_ch, -1) for a in accs], axis=1)
        stacked = stacked.reshape(layer.out_ch, -1)
        spread = np.maximum(np.abs(stacked).max(axis=1), 1).astype(np.float64)
        signed = layer.clamp == CLAMP_NONE
        if layer.weighted:
            bias = np.round(rng.normal(0, 0.15, layer.out_ch) * spread).astype(np.int64)
        else:
            bias = np.zeros(layer.out_ch, dtype=np.int64)
        empty = ~np.any(stacked != 0, axis=1)
        bias[empty] = rng.integers(50, 400, int(empty.sum())) * rng.choice([-1, 1], int(empty.sum()))
        if not signed:
            bias[empty] = np.abs(bias[empty])
        centred = stacked + bias[:, None]
        magnitude = np.abs(centred) if signed else np.maximum(centred, 0)
        if centred.shape[1] > 16:
            peak = np.percentile(magnitude, 99.9, axis=1)
        else:
            peak = magnitude.max(axis=1)
        peak = np.maximum(peak, 1.0)
        goal = logit_target if layer is model.layers[-1] else target
        if layer.clamp == CLAMP_RELU6:
            goal = min(goal, layer.relu6_max)
        layer.bias = np.clip(bias, -(1 << 23), (1 << 23) - 1)
        layer.mult = np.zeros(layer.out_ch, dtype=np.int64)
        layer.shift = np.zeros(layer.out_ch, dtype=np.int64)
        for c in range(layer.out_ch):
            layer.mult[c], layer.shift[c] = split_multiplier(goal / peak[c])
        xs = [requant(a, layer.bias, layer.mult, layer.shift, layer.clamp, layer.relu6_max)
              for a in accs]
    return model


def apply_options(layers, rng, empty_last=False, minus8=False, tail_escape=False):
    for layer in layers:
        if not layer.weighted:
            continue
        if empty_last:
            layer.weights[-1, :] = 0
        if minus8:
            nonzero = np.argwhere(layer.weights != 0)
            if nonzero.size:
                o, i = nonzero[rng.integers(len(nonzero))]
                layer.weights[o, i] = -8
            else:
                layer.weights[0, 0] = -8
        if tail_escape and layer.kind != FC and not empty_last:
            size = layer.filter_size
            tail = max(2, min(size - 1, size // 2))
            layer.weights[-1, size - tail:] = 0
            if not layer.weights[-1].any():
                layer.weights[-1, 0] = 1
            layer.tail_escape = True


def conv_layer(kind, rng, sparsity, in_ch, out_ch, k=3, stride=0, clamp=CLAMP_RELU, relu6_max=0):
    pad = k // 2 if kind != PWCONV else 0
    layer = Layer(kind=kind, in_ch=in_ch, out_ch=out_ch, kh=k, kw=k, sy2=stride, sx2=stride,
                  pad_y=pad, pad_x=pad, clamp=clamp, relu6_max=relu6_max)
    layer.weights = random_weights(rng, (out_ch, layer.filter_size), sparsity)
    return layer


def head_layers(rng, sparsity, channels, classes, gap_clamp=CLAMP_RELU):
    gap = Layer(kind=GAPOOL, in_ch=channels, out_ch=channels, clamp=gap_clamp)
    fc = Layer(kind=FC, in_ch=channels, out_ch=classes)
    fc.weights = random_weights(rng, (classes, channels), sparsity)
    return [gap, fc]


def minimal_model(seed=1, sparsity=0.5, classes=12, **options):
    rng = np.random.default_rng(seed)
    layers = [conv_layer(CONV, rng, sparsity, 1, 64, stride=1)]
    layers += head_layers(rng, sparsity, 64, classes)
    apply_options(layers, rng, **options)
    model = Model(layers=layers, n_classes=classes, ly0=1, lx0=1)
    return calibrate(model, rng, calibration_maps(rng))


def reference_model(seed=1, sparsity=0.5, classes=12, blocks=5, **options):
    rng = np.random.default_rng(seed)
    layers = [conv_layer(CONV, rng, sparsity, 1, 64, stride=1)]
    for block in range(blocks):
        relu6 = block % 2 == 1
        layers.append(conv_layer(DWCONV, rng, sparsity, 64, 64,
                                 clamp=CLAMP_RELU6 if relu6 else CLAMP_RELU,
                                 relu6_max=96 if relu6 else 0))
        # linear bottleneck: a ReLU here lets rounding noise grow through the blocks
        layers.append(conv_layer(PWCONV, rng, sparsity, 64, 64, k=1, clamp=CLAMP_NONE))
    layers += head_layers(rng, sparsity, 64, classes, gap_clamp=CLAMP_NONE)
    apply_options(layers, rng, **options)
    model = Model(layers=layers, n_classes=classes, ly0=1, lx0=1)
    return calibrate(model, rng, calibration_maps(rng))


def mixed_model(seed=1, sparsity=0.5, classes=10, **options):
    """Input level (2, 1), average pooling and a stride on one axis only."""
    rng = np.random.default_rng(seed)
    layers = [conv_layer(CONV, rng, sparsity, 1, 16, stride=1)]
    layers.append(Layer(kind=AVGPOOL, in_ch=16, out_ch=16, kh=3, kw=3, pad_y=1, pad_x=1,
                        clamp=CLAMP_RELU))
    depthwise = conv_layer(DWCONV, rng, sparsity, 16, 16)
    depthwise.sx2 = 0
    layers.append(depthwise)
    layers.append(conv_layer(PWCONV, rng, sparsity, 16, 32, k=1, clamp=CLAMP_NONE))
    layers += head_layers(rng, sparsity, 32, classes, gap_clamp=CLAMP_NONE)
    apply_options(layers, rng, **options)
    model = Model(layers=layers, n_classes=classes, ly0=2, lx0=1)
    return calibrate(model, rng, calibration_maps(rng))


def tail_model(seed=1, sparsity=0.5, classes=8, **options):
    """Input level (2, 2), so every sub-plane is 10 x 16 bytes with a 32-byte tail."""
    rng = np.random.default_rng(seed)
    layers = [conv_layer(CONV, rng, sparsity, 1, 16, stride=1)]
    layers.append(conv_layer(DWCONV, rng, sparsity, 16, 16, stride=1))
    layers.append(conv_layer(PWCONV, rng, sparsity, 16, 32, k=1, clamp=CLAMP_NONE))
    layers += head_layers(rng, sparsity, 32, classes, gap_clamp=CLAMP_NONE)
    apply_options(layers, rng, **options)
    model = Model(layers=layers, n_classes=classes, ly0=2, lx0=2)
    return calibrate(model, rng, calibration_maps(rng))


BUILDERS = {"minimal": minimal_model, "reference": reference_model, "mixed": mixed_model,
            "tail": tail_model}


def terms_per_layer(model):
    """Column terms per layer for one hop, as the engine retires them."""
    counts = []
    ly, lx = model.ly0, model.lx0
    rows, pitch, sub_words = geometry(model)
    csd_len = np.vectorize(lambda w: len(CSD[int(w)]))
    for layer in model.layers:
        in_words = (1 << (ly + lx)) * sub_words
        if layer.kind in (GAPOOL, FC):
            if layer.kind == GAPOOL:
                counts.append(layer.out_ch * in_words)
            else:
                lengths = csd_len(layer.weights)
                groups = (layer.out_ch + 63) // 64
                total = 0
                for g in range(groups):
                    total += int(np.maximum(lengths[64 * g:64 * g + 64].max(axis=0), 1).sum())
                counts.append(total)
            continue
        ly, lx = ly - layer.sy2, lx - layer.sx2
        tiles = (1 << (ly + lx)) * sub_words
        if layer.kind == AVGPOOL:
            counts.append(tiles * layer.out_ch * layer.taps)
        else:
            counts.append(tiles * int(csd_len(layer.weights).sum()))
    return counts


# Self-test

def selftest():
    failures = 0

    def check(condition, message):
        nonlocal failures
        if not condition:
            failures += 1
            print("FAIL", message)

    check(crc32(b"123456789") == 0xCBF43926, "CRC-32 check value")
    rng = np.random.default_rng(7)
    for length in (0, 1, 63, 1000):
        data = rng.integers(0, 256, length, dtype=np.uint8).tobytes()
        check(crc32(data) == zlib.crc32(data), f"CRC-32 against zlib, {length} bytes")

    for w, digits in CSD.items():
        value = sum((-1 if neg else 1) << shift for neg, shift in digits)
        check(value == w, f"CSD of {w}")
        check([1 << s for _, s in digits] == sorted([1 << s for _, s in digits], reverse=True),
              f"CSD order of {w}")

    one = np.ones(1, dtype=np.int64)
    cases = [((5, 0, 1, 1), 3), ((-5, 0, 1, 1), -2), ((3, 0, 1, 1), 2), ((-3, 0, 1, 1), -1),
             ((1000, 24, 1, 0), 127), ((-1000, 0, 1, 0), -128), ((7, 0, 1, 0), 7),
             ((400, 0, 1 << 31, 33), 100), ((1, 0, 3, 1), 2)]
    for (acc, bias, mult, shift), expected in cases:
        got = requant(np.array([acc]), bias * one, mult * one, shift * one, CLAMP_NONE, 0)[0]
        check(got == expected, f"requant {acc},{bias},{mult},{shift} -> {got}, want {expected}")
    got = requant(np.array([-9]), 0 * one, one, 0 * one, CLAMP_RELU, 0)[0]
    check(got == 0, "ReLU clamp")
    got = requant(np.array([90]), 0 * one, one, 0 * one, CLAMP_RELU6, 64)[0]
    check(got == 64, "ReLU6 clamp")

    weights = np.zeros((3, 40), dtype=np.int64)
    weights[0, [0, 17, 39]] = [3, -8, 1]
    weights[2, [5]] = [7]
    for tail_escape in (False, True):
        stream = encode_stream(weights, tail_escape)
        decoded, used = decode_stream(stream, 0, 3, 40)
        check(np.array_equal(decoded, weights) and used == len(stream),
              f"stream round trip (tail escapes {tail_escape})")
    check(encode_stream(np.zeros((2, 9), dtype=np.int64)) == b"\0\0", "empty filters")

    for name, builder in BUILDERS.items():
        for options in ({}, {"empty_last": True, "minus8": True}, {"tail_escape": True}):
            model = builder(seed=3, sparsity=0.5, **options)
            image = pack(model)
            check(struct.unpack_from("<I", image, len(image) - 8)[0]
                  == zlib.crc32(image[:-8]), f"{name} trailer CRC")
            back = parse(image)
            for a, b in zip(model.layers, back.layers):
                if a.weighted:
                    check(np.array_equal(a.weights, b.weights), f"{name} {options} weights")
                check(np.array_equal(a.bias, b.bias) and np.array_equal(a.mult, b.mult)
                      and np.array_equal(a.shift, b.shift), f"{name} parameters")
            outputs = forward(back, calibration_maps(np.random.default_rng(11), 1)[0])
            spread = [int(np.abs(y).max()) for y, _ in outputs]
            check(min(spread[:-1]) >= 16, f"{name} activations use the INT8 range {spread}")
    print(f"tv_pack self-test: {failures} failures")
    return failures == 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    build = sub.add_parser("build", help="write a model image")
    build.add_argument("model", choices=sorted(BUILDERS))
    build.add_argument("-o", "--output", required=True)
    build.add_argument("--seed", type=int, default=1)
    build.add_argument("--sparsity", type=float, default=0.5)
    build.add_argument("--classes", type=int, default=12)
    build.add_argument("--empty-last", action="store_true")
    build.add_argument("--minus8", action="store_true")
    build.add_argument("--tail-escape", action="store_true")
    expect = sub.add_parser("expect", help="write the NumPy reference writes for one map")
    expect.add_argument("image")
    expect.add_argument("features", help="40 x 64 INT8, band-major")
    expect.add_argument("-o", "--output", required=True)
    terms = sub.add_parser("terms", help="print column terms per layer")
    terms.add_argument("image")
    sub.add_parser("selftest")
    args = parser.parse_args()

    if args.command == "build":
        model = BUILDERS[args.model](seed=args.seed, sparsity=args.sparsity, classes=args.classes,
                                     empty_last=args.empty_last, minus8=args.minus8,
                                     tail_escape=args.tail_escape)
        with open(args.output, "wb") as handle:
            handle.write(pack(model))
        return 0
    if args.command == "expect":
        model = parse(open(args.image, "rb").read())
        features = np.fromfile(args.features, dtype=np.int8).reshape(BANDS, FRAMES)
        write_expected(args.output, model, features)
        return 0
    if args.command == "terms":
        counts = terms_per_layer(parse(open(args.image, "rb").read()))
        for index, count in enumerate(counts):
            print(index, count)
        print("total", sum(counts))
        return 0
    return 0 if selftest() else 1


if __name__ == "__main__":
    sys.exit(main())
