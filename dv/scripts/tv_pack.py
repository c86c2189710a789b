#!/usr/bin/env python3
"""Tarvisio-KWS model image packer and NumPy integer reference."""

import argparse
import functools
import math
import re
import struct
import sys
import zlib
from dataclasses import dataclass, field
from decimal import Decimal, localcontext

import numpy as np

import fe_reference

MAGIC = 0x4B575654
MAX_CLASSES = 16
BANDS, FRAMES = 40, 64
WORDS, WORD_BYTES = 768, 64
IMAGE_MAX = 32768
CONV, DWCONV, PWCONV, AVGPOOL, GAPOOL, FC, TPOOL, GRU = range(8)
CLAMP_NONE, CLAMP_RELU, CLAMP_RELU6, CLAMP_GATE = range(4)
KIND_NAMES = ["conv", "dwconv", "pwconv", "avgpool", "gapool", "fc", "tpool", "gru"]
VECTOR_KINDS = (GAPOOL, FC, TPOOL, GRU)
SKIPPING_KINDS = (CONV, DWCONV, PWCONV)
RING_DEPTH_MAX, TPOOL_MAX = 64, 64
W8_BIT = 28
GRU_UNITS_MAX = 64
GATE_LOW, GATE_HIGH = -2048, 2047
TABLE_DEPTH = 512
# gate passes in record order
GATE_R, GATE_Z, GATE_NH, GATE_NX = range(4)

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
    fixed: bool = False
    stream: bytes = None  # packed in place of the encoded weights
    stream_error: bool = False
    dead: np.ndarray = None  # output channels held at 0 by their bias
    dead_mult: bool = False  # by MULT = 0 instead, set after calibration
    dead_early: bool = False  # MULT = 0 set before the next layer is calibrated
    top_percent: float = None  # live DWCONV outputs positive on the top sums only
    w_offset: int = 0
    w_bytes: int = 0
    p_offset: int = 0
    ring_base: int = 0
    ring_buf: int = 0
    ring_bitmap: int = 0
    ring_depth: int = 0
    ring_words: int = 0
    tpool_n: int = 0
    out_base: int = 0
    out_buf: int = 0
    w8: int = 0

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

    @property
    def records(self):
        return 4 * self.out_ch if self.kind == GRU else self.out_ch

    @property
    def elements(self):
        """Dense elements: FC inputs, or the R, Z, NH and NX elements of a GRU in area order."""
        if self.kind == GRU:
            return 3 * (self.in_ch + self.out_ch)
        return self.in_ch


@dataclass
class Model:
    layers: list
    n_classes: int
    ly0: int = 0
    lx0: int = 0
    extra: dict = field(default_factory=dict)
    stream: int = 0
    warmup: int = 0
    foot: tuple = None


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


def decode_stream(data, offset, out_ch, size, length=None):
    """Dense weights of one pass, bytes read, and whether the pass has a stream error.

    A pass that needs an entry past `length` bytes, or would place a weight at or past the
    end of the layer, keeps the weights placed before that entry.
    """
    weights = np.zeros(out_ch * size, dtype=np.int64)
    total = out_ch * size
    end = len(data) if length is None else offset + length
    position = 0
    address = offset
    failed = False
    while position < total:
        if address >= end:
            failed = True
            break
        entry = data[address]
        address += 1
        value, run = entry & 15, entry >> 4
        if value:
            position += run
            if position >= total:
                failed = True
                break
            weights[position] = value - 16 if value >= 8 else value
            position += 1
        elif run:
            position += run + 1
        else:
            position = (position // size + 1) * size
    return weights.reshape(out_ch, size), address - offset, failed


def decode_cycles(data, offset, out_ch, size, length):
    """Decode cycles of one pass by the two-step rule. The entries are walked one at a time
    first, then grouped into steps (an optional escape, the main entry, and an end of filter
    behind a weight or a second escape), and the steps are paired."""
    total, end = out_ch * size, offset + length
    kinds, position, address, past_end = [], 0, offset, False
    while position < total:
        if address >= end:
            past_end = True
            break
        value, run = data[address] & 15, data[address] >> 4
        address += 1
        kinds.append("weight" if value else "escape" if run else "end")
        if value:
            position += run
            if position >= total:
                break
            position += 1
        elif run:
            position += run + 1
        else:
            position = (position // size + 1) * size

    steps, k = [], 0
    while k < len(kinds):
        step = [kinds[k]]
        k += 1
        if step[0] == "escape" and k < len(kinds):
            step.append(kinds[k])
            k += 1
        if step[-1] != "end" and step != ["escape"] and k < len(kinds) and kinds[k] == "end":
            step.append("end")
            k += 1
        steps.append(step)
    # a pass that ran out of bytes ends on a step that needs one, maybe its lone escape
    if past_end:
        if steps and steps[-1] == ["escape"]:
            steps[-1] = ["escape", "past"]
        else:
            steps.append(["past"])

    cycles, k = 0, 0
    while k < len(steps):
        alone = "end" in steps[k] or "past" in steps[k] or k == len(steps) - 1
        cycles += 1
        k += 1 if alone else 2
    return cycles


def layer_decode_cycles(image):
    """Decode cycles of one pass of every layer, 0 for the layers without a weight stream."""
    model = parse(image)
    return [decode_cycles(image, layer.w_offset, layer.out_ch, layer.filter_size, layer.w_bytes)
            if layer.kind in SKIPPING_KINDS else 0 for layer in model.layers]


def stream_positions(stream, size):
    """Position before each entry of a stream that decodes without error."""
    positions, position = [], 0
    for entry in stream:
        positions.append(position)
        value, run = entry & 15, entry >> 4
        if value or run:
            position += run + 1
        else:
            position = (position // size + 1) * size
    return positions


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


def block_bytes(lanes):
    return 32 if lanes <= 32 else 64


def encode_dense8(weights):
    """INT8 blocks of a [outputs, elements] array in the order group, element."""
    out_ch, elements = weights.shape
    area = bytearray()
    for first in range(0, out_ch, 64):
        lanes = min(64, out_ch - first)
        block = np.zeros((elements, block_bytes(lanes)), dtype=np.uint8)
        block[:, :lanes] = (weights[first:first + lanes].T & 255).astype(np.uint8)
        area += block.tobytes()
    return bytes(area)


def decode_dense8(data, offset, out_ch, elements):
    weights = np.zeros((out_ch, elements), dtype=np.int64)
    for first in range(0, out_ch, 64):
        lanes = min(64, out_ch - first)
        width = block_bytes(lanes)
        start = offset + 64 * elements * (first // 64)
        block = np.frombuffer(data, np.int8, elements * width, start)
        weights[first:first + lanes] = block.reshape(elements, width)[:, :lanes].T
    return weights


def dense_bytes(kind, in_ch, out_ch, w8):
    """Size of the dense area of an FC or GRU layer."""
    if kind == GRU:
        return 3 * (in_ch + out_ch) * block_bytes(out_ch)
    groups = -(-out_ch // 64)
    if not w8:
        return 32 * groups * in_ch
    return 64 * in_ch * (groups - 1) + block_bytes(out_ch - 64 * (groups - 1)) * in_ch


# Image

def descriptor(layer):
    if not 0 <= layer.relu6_max <= 127:
        raise ValueError(f"RELU6_MAX {layer.relu6_max} is outside 0 to 127")
    bits = (layer.kind | layer.kh << 4 | layer.kw << 7 | layer.sy2 << 10 | layer.sx2 << 11
            | layer.pad_y << 12 | layer.pad_x << 15 | layer.clamp << 18 | layer.relu6_max << 20
            | layer.w8 << W8_BIT)
    word = struct.pack("<IBBH", bits, layer.in_ch - 1, layer.out_ch - 1, 0)
    word += struct.pack("<HHH", layer.w_offset, layer.w_bytes, layer.p_offset)
    word = word.ljust(16, b"\0") + struct.pack("<Q", ring_fields(layer))
    return word.ljust(32, b"\0")


RING_FIELDS = {"ring_base": (0, 10), "ring_buf": (12, 1), "ring_bitmap": (13, 1),
               "ring_depth": (16, 7),
               "ring_words": (24, 8), "tpool_n": (32, 7), "out_base": (40, 10), "out_buf": (52, 1)}


def ring_fields(layer):
    value = 0
    for name, (lsb, width) in RING_FIELDS.items():
        field_value = getattr(layer, name)
        if not 0 <= field_value < 1 << width:
            raise ValueError(f"{name.upper()} {field_value} does not fit its field")
        value |= field_value << lsb
    return value


def unpack_ring(value):
    return {name: value >> lsb & ((1 << width) - 1) for name, (lsb, width) in RING_FIELDS.items()}


def param_record(bias, mult, shift):
    value = (int(bias) & 0xFFFFFF) | (int(mult) & 0xFFFFFFFF) << 24 | (int(shift) & 63) << 56
    return struct.pack("<Q", value)


def pack(model):
    body = bytearray(32 * (1 + len(model.layers)))
    for layer in model.layers:
        if layer.kind in (FC, GRU):
            body.extend(b"\0" * (-len(body) % 32))
            if layer.kind == GRU:
                # one lane group, so a GRU past 64 units (a broken image) loses the rest
                blob = encode_dense8(layer.weights[:GRU_UNITS_MAX])
            else:
                blob = encode_dense8(layer.weights) if layer.w8 else encode_dense(layer.weights)
        elif layer.stream is not None:
            blob = layer.stream
        elif layer.weighted:
            blob = encode_stream(layer.weights, layer.tail_escape)
        else:
            blob = b""
        layer.w_offset = len(body) if blob or layer.stream is not None else 0
        layer.w_bytes = len(blob)
        body.extend(blob)
    for layer in model.layers:
        body.extend(b"\0" * (-len(body) % 8))
        layer.p_offset = len(body)
        for c in range(layer.records):
            body.extend(param_record(layer.bias[c], layer.mult[c], layer.shift[c]))
    body.extend(b"\0" * (-len(body) % 8))
    size = len(body) + 8
    if size > 32768:
        raise ValueError(f"image of {size} bytes exceeds a slot")
    foot = model.foot if model.foot is not None else full_footprint(model)
    header = struct.pack("<IBBBBHHHH", MAGIC, len(model.layers), model.n_classes,
                         model.ly0 | model.lx0 << 4, model.stream, size & 0xFFFF, model.warmup,
                         foot[0], foot[1])
    body[0:32] = header.ljust(32, b"\0")
    for index, layer in enumerate(model.layers):
        body[32 * (index + 1):32 * (index + 2)] = descriptor(layer)
    return bytes(body) + struct.pack("<II", zlib.crc32(bytes(body)), 0)


def parse(image):
    magic, n_layers, n_classes, levels, flags, size, warmup, foot0, foot1 = struct.unpack_from(
        "<IBBBBHHHH", image, 0)
    if magic != MAGIC or size != len(image):
        raise ValueError("bad header")
    if struct.unpack_from("<I", image, size - 8)[0] != crc32(image[:size - 8]):
        raise ValueError("CRC mismatch")
    model = Model(layers=[], n_classes=n_classes, ly0=levels & 15, lx0=levels >> 4,
                  stream=flags & 1, warmup=warmup, foot=(foot0, foot1))
    for index in range(n_layers):
        bits, in_m1, out_m1 = struct.unpack_from("<IBB", image, 32 * (index + 1))
        w_offset, w_bytes, p_offset = struct.unpack_from("<HHH", image, 32 * (index + 1) + 8)
        layer = Layer(kind=bits & 15, kh=bits >> 4 & 7, kw=bits >> 7 & 7, sy2=bits >> 10 & 1,
                      sx2=bits >> 11 & 1, pad_y=bits >> 12 & 7, pad_x=bits >> 15 & 7,
                      clamp=bits >> 18 & 3, relu6_max=bits >> 20 & 255, in_ch=in_m1 + 1,
                      out_ch=out_m1 + 1, w_offset=w_offset, w_bytes=w_bytes, p_offset=p_offset,
                      w8=bits >> W8_BIT & 1,
                      **unpack_ring(struct.unpack_from("<Q", image, 32 * (index + 1) + 16)[0]))
        if layer.kind == GRU:
            layer.weights = np.zeros((layer.out_ch, layer.elements), dtype=np.int64)
            units = min(layer.out_ch, GRU_UNITS_MAX)
            layer.weights[:units] = decode_dense8(image, w_offset, units, layer.elements)
        elif layer.kind == FC and layer.w8:
            layer.weights = decode_dense8(image, w_offset, layer.out_ch, layer.elements)
        elif layer.kind == FC:
            area = np.frombuffer(image, np.uint8, 32 * layer.in_ch * ((layer.out_ch + 63) // 64),
                                 w_offset)
            nibbles = np.stack([area & 15, area >> 4], axis=1).reshape(-1, 64).astype(np.int64)
            nibbles = np.where(nibbles >= 8, nibbles - 16, nibbles)
            groups = nibbles.reshape(-1, layer.in_ch, 64)
            layer.weights = groups.transpose(0, 2, 1).reshape(-1, layer.in_ch)[:layer.out_ch]
        elif layer.weighted:
            layer.weights, _, layer.stream_error = decode_stream(
                image, w_offset, layer.out_ch, layer.filter_size, w_bytes)
        records = np.frombuffer(image, "<u8", layer.records, p_offset).astype(object)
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
    if clamp == CLAMP_GATE:
        return np.clip(result, GATE_LOW, GATE_HIGH).astype(np.int64)
    low = -128 if clamp == CLAMP_NONE else 0
    high = relu6_max if clamp == CLAMP_RELU6 else 127
    return np.clip(result, low, high).astype(np.int64)


# GRU gate stage

@functools.lru_cache(maxsize=None)
def gate_tables():
    """TS and TT from their definition, in 40-digit decimal so that no entry can round the
    wrong way."""
    sigmoid, tanh = [], []
    with localcontext() as context:
        context.prec = 40
        for k in range(TABLE_DEPTH):
            v = Decimal(k) / 64
            sigmoid.append(min(255, math.floor(256 / (1 + (-v).exp()) + Decimal("0.5"))))
            e = (-2 * v).exp()
            tanh.append(min(127, math.floor(128 * (1 - e) / (1 + e) + Decimal("0.5"))))
    return np.array(sigmoid, dtype=np.int64), np.array(tanh, dtype=np.int64)


def table_index(value):
    return np.right_shift(value + 2, 2)


def sigmoid_code(index):
    ts, _ = gate_tables()
    entry = ts[np.minimum(np.abs(index), TABLE_DEPTH - 1)]
    return np.where(index >= 0, entry, 256 - entry)


def tanh_code(index):
    _, tt = gate_tables()
    entry = tt[np.minimum(np.abs(index), TABLE_DEPTH - 1)]
    return np.where(index >= 0, entry, -entry)


def gru_parts(layer):
    """Weight blocks of the R, Z, NH and NX passes, [H, elements] each."""
    inputs, units = layer.in_ch, layer.out_ch
    both = inputs + units
    w = layer.weights
    return (w[:, :both], w[:, both:2 * both], w[:, 2 * both:2 * both + units],
            w[:, 2 * both + units:])


def gru_accs(layer, x, h):
    w_r, w_z, w_nh, w_nx = gru_parts(layer)
    xh = np.concatenate([x, h])
    return [w_r @ xh, w_z @ xh, w_nh @ h, w_nx @ x]


def gate_values(layer, accs):
    units = layer.out_ch
    return [requant(acc, layer.bias[k * units:(k + 1) * units],
                    layer.mult[k * units:(k + 1) * units], layer.shift[k * units:(k + 1) * units],
                    CLAMP_GATE, 0) for k, acc in enumerate(accs)]


def gate_stage(g_r, g_z, b, a, h):
    r = sigmoid_code(table_index(g_r))
    z = sigmoid_code(table_index(g_z))
    s = 256 * a + r * b
    n = tanh_code(np.right_shift(s + 512, 10))
    return n + np.right_shift(z * (h - n) + 128, 8)


def gru_step(layer, x, h):
    g_r, g_z, b, a = gate_values(layer, gru_accs(layer, x, h))
    return gate_stage(g_r, g_z, b, a, h)


def gru_scan(layer, x, keep_accs=False):
    """h' of every input step [I, T] from h = 0, and the gate accumulators when asked."""
    x = np.asarray(x, dtype=np.int64).reshape(layer.in_ch, -1)
    h = np.zeros(layer.out_ch, dtype=np.int64)
    out = np.zeros((layer.out_ch, x.shape[1]), dtype=np.int64)
    accs = []
    for t in range(x.shape[1]):
        step = gru_accs(layer, x[:, t], h)
        if keep_accs:
            accs.append(step)
        h = gate_stage(*gate_values(layer, step), h)
        out[:, t] = h
    return (out, accs) if keep_accs else out


def conv_acc(layer, planes):
    """planes [C, H, W] int64 -> acc [OC, Ho, Wo] int64."""
    channels, height, width = planes.shape
    sy, sx = (2 if layer.sy2 else 1), (2 if layer.sx2 else 1)
    # a causal stream of odd length still gets the output step of its newest input step
    out_h, out_w = height // sy, -(-width // sx)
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


def stream_layer_acc(layer, x):
    """Causal step-axis accumulators: planes [C, H, T], vectors [C, T]."""
    if layer.kind == GAPOOL:
        return x.sum(axis=1)
    if layer.kind == TPOOL:
        padded = np.concatenate([np.zeros((x.shape[0], layer.tpool_n - 1), np.int64), x], axis=1)
        return sum(padded[:, n:n + x.shape[1]] for n in range(layer.tpool_n))
    if layer.kind == FC:
        return layer.weights @ x
    return conv_acc(layer, x)


def layer_acc(layer, x):
    if layer.kind == GAPOOL:
        return x.reshape(x.shape[0], -1).sum(axis=1)
    if layer.kind == FC:
        return layer.weights @ x
    return conv_acc(layer, x)


def forward(model, feature_map, keep_acc=False):
    """Run the integer network; returns per layer (output, acc).

    The list ends at a layer with a stream error, since the model stops there.
    """
    x = np.asarray(feature_map, dtype=np.int64).reshape(1, BANDS, -1)
    outputs = []
    for layer in model.layers:
        if layer.kind == GRU:
            y = gru_scan(layer, x).reshape((layer.out_ch,) + x.shape[1:])
            outputs.append((y, None))
            x = y
            continue
        acc = stream_layer_acc(layer, x) if model.stream else layer_acc(layer, x)
        y = requant(acc, layer.bias, layer.mult, layer.shift, layer.clamp, layer.relu6_max)
        outputs.append((y, acc if keep_acc else None))
        x = y
        if layer.stream_error:
            break
    return outputs


# Activation layout

def geometry(model):
    rows, pitch = BANDS >> model.ly0, FRAMES >> model.lx0
    return rows, pitch, -(-rows * pitch // 64)


def full_footprint(model):
    """Largest plane or vector extent per buffer, capped at the buffer size."""
    _, _, sub_words = geometry(model)
    ly, lx = model.ly0, model.lx0
    foot, buf = [sub_words << (ly + lx), 0], 0
    for layer in model.layers:
        if layer.kind in VECTOR_KINDS:
            words = -(-layer.out_ch // 64)
        else:
            ly, lx = ly - layer.sy2, lx - layer.sx2
            words = layer.out_ch * (sub_words << max(ly + lx, 0))
        buf ^= 1
        foot[buf] = max(foot[buf], words)
    return tuple(min(f, WORDS) for f in foot)


# Streaming storage

def step_words(model, ly, channels, vector):
    if vector:
        return -(-channels // 64)
    return -(-((1 << ly) * channels * (BANDS >> model.ly0)) // 64)


def allocate_rings(model, bitmaps=True, gru_same=True):
    """Ring fields of every layer, alternating buffers from buffer 0, and the footprint. The
    input ring of every convolution carries a bitmap word per slot unless bitmaps is off. A
    GRU's output ring stays in the buffer of its input ring and holds at least two slots,
    because the previous slot is the state."""
    end = [0, 0]
    ly, channels, vector = model.ly0, 1, False
    buf, previous = 0, None
    for layer in model.layers:
        if previous is not None and not (gru_same and previous.kind == GRU):
            buf ^= 1
        layer.ring_buf = buf
        layer.ring_bitmap = int(bitmaps and layer.kind in SKIPPING_KINDS)
        layer.ring_words = step_words(model, ly, channels, vector) + layer.ring_bitmap
        layer.ring_depth = layer.tpool_n if layer.kind == TPOOL else layer.kw
        if previous is not None and previous.kind == GRU:
            layer.ring_depth = max(layer.ring_depth, 2)
        layer.ring_base = end[layer.ring_buf]
        end[layer.ring_buf] += layer.ring_depth * layer.ring_words
        ly, channels, vector = ly - layer.sy2, layer.out_ch, layer.kind in VECTOR_KINDS
        previous = layer
    last = model.layers[-1]
    last.out_buf = buf ^ 1
    last.out_base = end[last.out_buf]
    end[last.out_buf] += -(-last.out_ch // 64)
    model.foot = tuple(end)
    return model


def stream_warmup(model, limit=65535):
    """First hop from which the last layer's output depends on no step before the start.

    Each stored step carries the earliest frame it depends on, -1 for a step that reads one
    before the start, and the hops are run by the engine's rules for which layers run.
    """
    layers = model.layers
    rings = [[] for _ in layers]
    phase = [0] * len(layers)
    for hop in range(limit + 1):
        incoming = hop
        for index, layer in enumerate(layers):
            ring = rings[index]
            run = False
            if incoming is not None:
                ring.append(incoming)
                del ring[:-max(layer.ring_depth, 1)]
                run = not (layer.sx2 and phase[index])
                phase[index] ^= layer.sx2
            elif layer.kind == FC and index == len(layers) - 1 and ring:
                run = True
            incoming = None
            if run:
                # a GRU's zero initial state is its defined start, so it reads one step
                span = (layer.tpool_n if layer.kind == TPOOL else
                        1 if layer.kind in (GAPOOL, FC, GRU) else layer.kw)
                incoming = min(ring[-span:]) if len(ring) >= span else -1
        if incoming is not None and incoming >= 0:
            return hop
    return limit


def stream_finish(model, rng, noise_frames=0):
    """Rings, footprint and warm-up of a streaming network, then its scales."""
    model.stream, model.lx0 = 1, 0
    allocate_rings(model)
    model.warmup = stream_warmup(model)
    if noise_frames:
        return calibrate(model, rng, [noise_features(noise_frames).T])
    # one long stream, so that decimated layers and TPOOL see enough steps
    return calibrate(model, rng, [np.concatenate(calibration_maps(rng), axis=1)])


def steady_noise(n, seed=1):
    """The testbench's noise of +steady for sample n, 0 to 4,000."""
    mask = 0xFFFFFFFF
    x = (n * 0x9E3779B1 & mask) ^ (seed * 0x85EBCA6B & mask)
    x ^= x >> 16
    x = x * 0x7FEB352D & mask
    x ^= x >> 15
    return x % 4001


def noise_features(frames):
    """Channel 0 features of the first frames after reset of the testbench's default PCM with
    +steady (a 440 Hz tone of amplitude 8,000 and noise of +-2,000), through the float front end
    with the testbench's settings: six bins per band, floor 2^20, LOG_OFFSET 30, 8 codes per
    log2 unit and pre-emphasis 31,785."""
    n = np.arange(frames * fe_reference.HOP, dtype=np.uint64)
    noise = steady_noise(n).astype(np.float64) - 2000
    tone = np.round(8000 * np.sin(2 * np.pi * 440 * n.astype(np.float64) / 16000) + noise)
    pcm = np.stack([tone, np.zeros(n.size)]).astype(np.int64)
    table = np.array([0x8000 << 16 | band << 9 | (6 * band + k + 1)
                      for band in range(BANDS) for k in range(6)])
    settings = dict(mel_ctrl=30 << 24 | 240, mel_scale=15 << 16 | 1, mel_floor=1 << 20,
                    preemph_en=1, preemph_coef=31785)
    features = fe_reference.features(pcm, settings, table)[:, 0]
    return np.clip(np.round(features), -128, 127).astype(np.int64)


def buffer_use(model):
    """Words per buffer: the rings of a streaming model, the planes of a full one."""
    return tuple(model.foot) if model.foot is not None else full_footprint(model)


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


def stream_logits(model, frames):
    """Logits of every hop of a stream of frames [T, 40] by the causal network on the step
    axis, None for a hop in which the last layer does not run. The last layer, when it is an
    FC, reads the newest step of its input at every hop. Every other layer, an FC or GRU
    included, makes one output step per input step."""
    frames = np.asarray(frames, dtype=np.int64)
    hops = frames.shape[0]
    x = frames.T.reshape(1, BANDS, hops)
    count = np.arange(1, hops + 1)
    for index, layer in enumerate(model.layers):
        if layer.kind == FC and index == len(model.layers) - 1:
            x = x[:, count - 1]
            count = np.arange(1, hops + 1)
        if layer.kind == GRU:
            x = gru_scan(layer, x)
            continue
        acc = stream_layer_acc(layer, x)
        if layer.sx2:
            count = (count + 1) // 2
        x = requant(acc, layer.bias, layer.mult, layer.shift, layer.clamp, layer.relu6_max)
        if layer.stream_error:
            return [None] * hops
    ran = np.diff(np.concatenate([[0], count])) > 0
    return [x[:model.n_classes, count[n] - 1] if ran[n] or model.layers[-1].kind == FC else None
            for n in range(hops)]


def write_stream_expected(path, model, frames, restart):
    """Per hop: 1 and the logits, or 0 and zeros, with the stream restarted at hop `restart`."""
    hops = []
    for part in (frames[:restart], frames[restart:]):
        if len(part):
            hops += stream_logits(model, part)
    with open(path, "wb") as handle:
        for logits in hops:
            data = np.zeros(MAX_CLASSES, dtype=np.int8)
            if logits is not None:
                data[:len(logits)] = logits
            handle.write(bytes([logits is not None]) + data.tobytes())


def check_stream_dump(path, streams_min=1):
    """Logits of every streaming hop in a testbench dump against the causal network. A stream
    starts at stream hop 0, and each must run past its warm-up."""
    streams = {}
    for number, line in enumerate(open(path), 1):
        fields = line.split()
        if len(fields) != 6 or len(fields[4]) != 2 * BANDS:
            continue
        position, image, stream_hop = int(fields[1]), fields[2], int(fields[3])
        runs = streams.setdefault(position, [])
        if stream_hop == 0:
            runs.append((image, [], []))
        elif not runs or runs[-1][0] != image or len(runs[-1][1]) != stream_hop:
            print(f"FAIL line {number}: stream hop {stream_hop} of model {position}"
                  " follows no stream")
            return False
        runs[-1][1].append(np.frombuffer(bytes.fromhex(fields[4]), dtype=np.int8))
        runs[-1][2].append(None if fields[5] == "-" else [int(v) for v in fields[5].split(",")])

    ok, count = True, 0
    for position, runs in sorted(streams.items()):
        for image, frames, logits in runs:
            model = parse(open(image, "rb").read())
            expected = stream_logits(model, np.stack(frames))
            wrong = [n for n, (want, got) in enumerate(zip(expected, logits))
                     if (want is None) != (got is None) or
                     (got is not None and list(np.asarray(want).astype(np.int8)) != got)]
            decisions = sum(got is not None for got in logits[model.warmup:])
            print(f"model {position} {image}: {len(frames)} hops, warm-up {model.warmup},"
                  f" {decisions} decisions, {len(wrong)} hops differ")
            for n in wrong[:4]:
                print(f"  stream hop {n}: logits {logits[n]}, NumPy {expected[n]}")
            ok &= not wrong and decisions > 0
            count += 1
    if count < streams_min:
        print(f"FAIL {count} streams in the dump, want {streams_min}")
        return False
    print("PASS stream dump" if ok else "FAIL stream dump")
    return ok


def write_expected(path, model, feature_map):
    outputs = forward(model, feature_map)
    with open(path, "wb") as handle:
        writes = layer_writes(model, outputs)
        handle.write(struct.pack("<I", len(writes)))
        for layer_list in writes:
            handle.write(struct.pack("<I", len(layer_list)))
            for word, data in layer_list:
                handle.write(struct.pack("<I", word) + bytes(data))
        # a model stopped by a stream error has no logits
        if len(outputs) == len(model.layers):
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


def dead_bias(layer):
    """Per channel, minus the largest accumulator any INT8 input can give, so that acc + BIAS
    never exceeds 0 and a ReLU or ReLU6 output stays 0."""
    if layer.weighted:
        reach = np.abs(layer.weights).reshape(layer.out_ch, -1).sum(axis=1)
    elif layer.kind == AVGPOOL:
        reach = np.full(layer.out_ch, layer.taps)
    elif layer.kind == GAPOOL:
        reach = np.full(layer.out_ch, BANDS * FRAMES)
    else:
        reach = np.full(layer.out_ch, layer.tpool_n)
    return -128 * reach.astype(np.int64)


def hold_dead(layer):
    if layer.dead is not None and len(layer.dead) and not layer.dead_mult:
        layer.bias = np.array(layer.bias, dtype=np.int64)
        layer.bias[layer.dead] = dead_bias(layer)[layer.dead]


def calibrate(model, rng, maps, target=110, logit_target=60):
    """Choose bias, MULT and SHIFT per channel so every layer spans the INT8 range."""
    xs = [np.asarray(m, dtype=np.int64).reshape(1, BANDS, -1) for m in maps]
    held = np.zeros(0, dtype=np.int64)
    for layer in model.layers:
        if layer.kind == GRU:
            calibrate_gru(layer, xs, rng)
            xs = [gru_scan(layer, x).reshape((layer.out_ch,) + x.shape[1:]) for x in xs]
            held = np.zeros(0, dtype=np.int64)
            continue
        accs = [(stream_layer_acc if model.stream else layer_acc)(layer, x) for x in xs]
        chosen = layer.dead if layer.dead is not None else np.zeros(0, dtype=np.int64)
        if layer.fixed:
            hold_dead(layer)
            held = chosen
            xs = [requant(a, layer.bias, layer.mult, layer.shift, layer.clamp, layer.relu6_max)
                  for a in accs]
            continue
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
        kept = empty | np.isin(np.arange(layer.out_ch), chosen)
        if layer.top_percent is not None:
            bias = top_bias(stacked, bias, kept, layer.top_percent)
        elif layer.dead_early and not signed:
            share = 100 * np.mean(stacked + bias[:, None] > 0, axis=1)
            bias = top_bias(stacked, bias, kept | (share >= LIVE_SHARE), LIVE_SHARE)
        # A pooling layer passes a dead channel on as 0, not as a bias-only constant, so that
        # an FC behind it sees zero inputs.
        if not layer.weighted:
            bias[held] = 0
            held = np.union1d(held, chosen)
        else:
            held = chosen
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
        hold_dead(layer)
        if layer.dead_early:
            layer.mult[chosen] = 0
        xs = [requant(a, layer.bias, layer.mult, layer.shift, layer.clamp, layer.relu6_max)
              for a in accs]

    # MULT = 0 goes in after the whole network is calibrated, so that every other channel
    # keeps the bias, MULT and SHIFT of the network without dead channels
    for layer in model.layers:
        if layer.dead_mult:
            layer.mult[layer.dead] = 0
    return model


# Share of its calibration sums on which a live channel of a --dead-follow network is above 0
LIVE_SHARE = 25.0


def top_bias(stacked, bias, kept, percent):
    """Bias that leaves acc + BIAS above 0 only on the largest `percent` % of each channel's
    calibration sums, leaving the channels in `kept` alone. Sums tied with the largest one
    left out stay at 0 or below, so the share is at most `percent`, except that the largest
    sum always stays above 0 to keep the channel alive."""
    bias = bias.copy()
    count = stacked.shape[1]
    top = min(count - 1, max(1, int(round(percent / 100 * count))))
    for c in np.flatnonzero(~kept):
        ordered = np.sort(stacked[c])
        bias[c] = -min(ordered[count - top - 1], ordered[-1] - 1)
    return bias


GATE_PEAK = 3.0
GATE_ROUNDS = 3


def calibrate_gru(layer, xs, rng):
    """Records of the four gate passes. Each unit's scale puts the 99.9th percentile of its
    accumulators over the calibration steps at GATE_PEAK, well inside the GATE range of 8. The
    state depends on the scales, so the scan is repeated a few times."""
    units = layer.out_ch
    # bias of each pass in gate units
    offsets = rng.normal(0, 0.5, (4, units))
    layer.bias = np.zeros(4 * units, dtype=np.int64)
    layer.mult = np.zeros(4 * units, dtype=np.int64)
    layer.shift = np.zeros(4 * units, dtype=np.int64)
    for _ in range(GATE_ROUNDS):
        steps = []
        for x in xs:
            steps += gru_scan(layer, x, keep_accs=True)[1]
        for k in range(4):
            accs = np.stack([step[k] for step in steps], axis=1).astype(np.float64)
            if accs.shape[1] > 16:
                peak = np.percentile(np.abs(accs), 99.9, axis=1)
            else:
                peak = np.abs(accs).max(axis=1)
            scale = 256 * GATE_PEAK / np.maximum(peak, 1.0)
            rows = slice(k * units, (k + 1) * units)
            layer.bias[rows] = np.clip(np.round(256 * offsets[k] / scale), -(1 << 23),
                                       (1 << 23) - 1)
            for u in range(units):
                layer.mult[k * units + u], layer.shift[k * units + u] = split_multiplier(scale[u])


def quantize_gru(w_ih, w_hh, b_ih, b_hh, x_scale):
    """INT8 GRU layer from a float GRU in PyTorch form: w_ih [3H, I], w_hh [3H, H], b_ih and
    b_hh [3H], gates r, z and n in that order. Inputs are codes of scale x_scale and h is in
    units of 1/128. The x and h weights of one gate row share the row's accumulator scale."""
    units, inputs = w_hh.shape[1], w_ih.shape[1]
    w_ir, w_iz, w_in = np.split(np.asarray(w_ih, np.float64) * x_scale, 3)
    w_hr, w_hz, w_hn = np.split(np.asarray(w_hh, np.float64) / 128, 3)
    b_ir, b_iz, b_in = np.split(np.asarray(b_ih, np.float64), 3)
    b_hr, b_hz, b_hn = np.split(np.asarray(b_hh, np.float64), 3)
    passes = [(np.hstack([w_ir, w_hr]), b_ir + b_hr), (np.hstack([w_iz, w_hz]), b_iz + b_hz),
              (w_hn, b_hn), (w_in, b_in)]
    layer = Layer(kind=GRU, in_ch=inputs, out_ch=units, clamp=CLAMP_GATE, w8=1)
    blocks, bias, mult, shift = [], [], [], []
    for rows, offsets in passes:
        step = np.maximum(np.abs(rows).max(axis=1), 1e-12) / 127
        blocks.append(np.round(rows / step[:, None]).astype(np.int64))
        bias += list(np.clip(np.round(offsets / step), -(1 << 23), (1 << 23) - 1).astype(np.int64))
        for value in step:
            m, sh = split_multiplier(256 * value)
            mult.append(m)
            shift.append(sh)
    layer.weights = np.hstack(blocks)
    layer.bias = np.array(bias, dtype=np.int64)
    layer.mult = np.array(mult, dtype=np.int64)
    layer.shift = np.array(shift, dtype=np.int64)
    return layer


def gate_saturation(layer, x):
    """Fraction of gate values at the ends of the GATE range over a scan of input steps."""
    _, steps = gru_scan(layer, x, keep_accs=True)
    values = np.concatenate([np.concatenate(gate_values(layer, step)) for step in steps])
    return float(np.mean((values <= GATE_LOW) | (values >= GATE_HIGH)))


def apply_options(layers, rng, empty_last=False, minus8=False, tail_escape=False,
                  dead_fraction=0.0, dead_seed=1, dead_mult=False, dead_follow=False,
                  depthwise_top=None, depthwise_mixed=False):
    # The dead channels come from their own generator, so that the weights stay those of the
    # network without them.
    if dead_fraction and dead_follow:
        follow_dead(layers, dead_fraction, dead_seed)
    elif dead_fraction:
        pick = np.random.default_rng(dead_seed)
        for layer in layers[:-1]:
            if (layer.kind in (CONV, DWCONV, PWCONV) if dead_mult else
                    layer.clamp in (CLAMP_RELU, CLAMP_RELU6)):
                count = int(round(dead_fraction * layer.out_ch))
                layer.dead = np.sort(pick.choice(layer.out_ch, count, replace=False))
                layer.dead_mult = dead_mult
    if depthwise_top is not None:
        for layer in layers:
            if layer.kind == DWCONV:
                layer.top_percent = depthwise_top
    if depthwise_mixed:
        depthwise = [layer for layer in layers if layer.kind == DWCONV]
        for layer, percent in zip(depthwise, mixed_percents(len(depthwise), dead_seed)):
            layer.top_percent = percent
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


def follow_dead(layers, fraction, seed):
    """Dead channels by MULT = 0 in every hidden convolution layer. CONV and PWCONV layers
    draw theirs, and a DWCONV layer takes exactly the dead channels of its input, since a
    filter that reads a dead channel can only give its bias."""
    pick = np.random.default_rng(seed)
    dead = np.zeros(0, dtype=np.int64)
    last = max(i for i, layer in enumerate(layers) if layer.kind in SKIPPING_KINDS)
    for layer in layers[:last + 1]:
        if layer.kind == DWCONV:
            dead = np.array(dead, dtype=np.int64)
        elif layer.kind in (CONV, PWCONV):
            count = int(round(fraction * layer.out_ch))
            dead = np.sort(pick.choice(layer.out_ch, count, replace=False))
        else:
            raise ValueError("--dead-follow needs a network of convolutions up to its last "
                             "pointwise layer")
        layer.dead, layer.dead_mult, layer.dead_early = dead, True, True


# Ranges of P for the dense and sparse depthwise blocks of --depthwise-mixed
DENSE_TOP = (25.0, 60.0)
SPARSE_TOP = (2.0, 5.0)


def mixed_percents(count, seed):
    """One P per depthwise block, each block dense or sparse, with both kinds present. The
    generator is seeded apart from the dead-channel choice, so the two draws stay unrelated."""
    if count < 2:
        raise ValueError("--depthwise-mixed needs two depthwise layers")
    pick = np.random.default_rng((seed, 2))
    dense = pick.integers(2, size=count).astype(bool)
    while dense.all() or not dense.any():
        dense = pick.integers(2, size=count).astype(bool)
    return [round(float(pick.uniform(*(DENSE_TOP if d else SPARSE_TOP))), 1) for d in dense]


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


def mixed_model(seed=1, sparsity=0.5, classes=12, **options):
    """Input level (2, 1), average pooling and a stride on one axis only."""
    rng = np.random.default_rng(seed)
    layers = [conv_layer(CONV, rng, sparsity, 1, 16, stride=1)]
    layers.append(Layer(kind=AVGPOOL, in_ch=16, out_ch=16, kh=3, kw=3, pad_y=1, pad_x=1,
                        clamp=CLAMP_RELU))
    depthwise = conv_layer(DWCONV, rng, sparsity, 16, 16, stride=1)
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


def make_layer(rng, kind, in_ch, out_ch, kernel=(1, 1), stride=(1, 1), pad=(0, 0),
               clamp=CLAMP_RELU, relu6_max=0, sparsity=0.5):
    layer = Layer(kind=kind, in_ch=in_ch, out_ch=out_ch, kh=kernel[0], kw=kernel[1],
                  sy2=int(stride[0] == 2), sx2=int(stride[1] == 2), pad_y=pad[0], pad_x=pad[1],
                  clamp=clamp, relu6_max=relu6_max)
    if layer.weighted:
        layer.weights = random_weights(rng, (out_ch, layer.filter_size), sparsity)
    return layer


def finish(layers, rng, classes, ly0, lx0, **options):
    apply_options(layers, rng, **options)
    model = Model(layers=layers, n_classes=classes, ly0=ly0, lx0=lx0)
    return calibrate(model, rng, calibration_maps(rng))


# Input level, then (stride, padding) of each 5x5 depthwise layer after the first
# layer. The four plans give every padding of 0, 1 and 4 at every stride pair.
CONV5_PLANS = {
    (1, 1): ((0, 1), [((1, 2), 0), ((1, 1), 0), ((1, 1), 1), ((1, 1), 4)]),
    (2, 1): ((3, 1), [((2, 1), 0), ((2, 2), 1), ((1, 1), 4)]),
    (1, 2): ((2, 3), [((2, 1), 4), None, ((1, 2), 1), ((2, 2), 0)]),
    (2, 2): ((3, 3), [((2, 2), 4), ((2, 1), 1), ((1, 2), 4)]),
}


def conv5_model(stride, seed=1, sparsity=0.5, classes=None, **options):
    """5x5 CONV with padding 2 from the map, then 5x5 DWCONV layers."""
    rng = np.random.default_rng(seed)
    (ly0, lx0), plan = CONV5_PLANS[stride]
    channels = 8
    layers = [make_layer(rng, CONV, 1, channels, (5, 5), stride, (2, 2), sparsity=sparsity)]
    for index, step in enumerate(plan):
        if step is None:
            # pointwise layer feeding the next depthwise one
            layers.append(make_layer(rng, PWCONV, channels, 12, clamp=CLAMP_NONE,
                                     sparsity=sparsity))
            channels = 12
            continue
        dw_stride, pad = step
        clamp, limit = [(CLAMP_RELU, 0), (CLAMP_RELU6, 80), (CLAMP_NONE, 0)][index % 3]
        layers.append(make_layer(rng, DWCONV, channels, channels, (5, 5), dw_stride, (pad, pad),
                                 clamp=clamp, relu6_max=limit, sparsity=sparsity))
    layers.append(make_layer(rng, PWCONV, channels, 16, clamp=CLAMP_NONE, sparsity=sparsity))
    layers += head_layers(rng, sparsity, 16, classes or 12, gap_clamp=CLAMP_NONE)
    return finish(layers, rng, classes or 12, ly0, lx0, **options)


def pool_model(seed=1, sparsity=0.5, classes=None, **options):
    """AVGPOOL 2x2 stride 2 and 5x5 with padding, then FC 24 to 256 and FC 256 to 16."""
    rng = np.random.default_rng(seed)
    classes = classes or 16
    layers = [make_layer(rng, CONV, 1, 12, (3, 3), (1, 1), (1, 1), sparsity=sparsity)]
    layers.append(make_layer(rng, AVGPOOL, 12, 12, (2, 2), (2, 2)))
    layers.append(make_layer(rng, AVGPOOL, 12, 12, (5, 5), (1, 1), (2, 2), clamp=CLAMP_NONE))
    layers.append(make_layer(rng, DWCONV, 12, 12, (3, 3), (1, 1), (1, 1), sparsity=sparsity))
    layers.append(make_layer(rng, AVGPOOL, 12, 12, (2, 2), (2, 2), (1, 1), clamp=CLAMP_RELU6,
                             relu6_max=100))
    layers.append(make_layer(rng, AVGPOOL, 12, 12, (5, 5), (1, 1), (4, 4)))
    layers.append(make_layer(rng, PWCONV, 12, 24, clamp=CLAMP_NONE, sparsity=sparsity))
    layers.append(make_layer(rng, GAPOOL, 24, 24, clamp=CLAMP_NONE))
    layers.append(make_layer(rng, FC, 24, 256, clamp=CLAMP_NONE, sparsity=sparsity))
    layers.append(make_layer(rng, FC, 256, classes, clamp=CLAMP_NONE, sparsity=sparsity))
    return finish(layers, rng, classes, 2, 2, **options)


def wide_model(seed=1, sparsity=0.5, classes=None, bad_capacity=False, **options):
    """Level (2, 2), so planes of 12 and 3 words fill a buffer at 64 and 256 channels."""
    rng = np.random.default_rng(seed)
    classes = classes or 12
    width = 65 if bad_capacity else 64
    layers = [make_layer(rng, CONV, 1, 16, (3, 3), (2, 2), (1, 1), sparsity=sparsity)]
    layers.append(make_layer(rng, PWCONV, 16, width, clamp=CLAMP_NONE, sparsity=sparsity))
    layers.append(make_layer(rng, DWCONV, width, width, (3, 3), (2, 2), (1, 1),
                             sparsity=sparsity))
    layers.append(make_layer(rng, PWCONV, width, 256, clamp=CLAMP_NONE, sparsity=sparsity))
    layers.append(make_layer(rng, DWCONV, 256, 256, (5, 5), (1, 1), (2, 2), clamp=CLAMP_RELU6,
                             relu6_max=127, sparsity=sparsity))
    layers.append(make_layer(rng, PWCONV, 256, 64, clamp=CLAMP_NONE, sparsity=sparsity))
    layers += head_layers(rng, sparsity, 64, classes, gap_clamp=CLAMP_NONE)
    return finish(layers, rng, classes, 2, 2, **options)


ACC_WORST = 25 * 256 * 8 * 128


def acc_model(seed=1, sparsity=0.5, classes=None, **options):
    """5x5 CONV over 256 channels of -128 with every weight -8, the largest legal sum."""
    rng = np.random.default_rng(seed)
    classes = classes or 4
    layers = [make_layer(rng, CONV, 1, 16, (5, 5), (2, 2), (2, 2), sparsity=sparsity)]
    layers.append(make_layer(rng, DWCONV, 16, 16, (3, 3), (2, 2), (1, 1), sparsity=sparsity))

    # every output is its bias, -128
    fill = make_layer(rng, PWCONV, 16, 256, clamp=CLAMP_NONE, sparsity=1.0)
    fill.bias = np.full(256, -128, dtype=np.int64)
    fill.mult = np.ones(256, dtype=np.int64)
    fill.shift = np.zeros(256, dtype=np.int64)
    fill.fixed = True
    layers.append(fill)

    # Records that make an interior pixel's word show the sum to the LSB: the sum itself
    # offset to 100 and to 0, scaled to 127, and offset past the top.
    worst = make_layer(rng, CONV, 256, 4, (5, 5), (1, 1), (2, 2), clamp=CLAMP_NONE, sparsity=0.0)
    worst.weights[:] = -8
    worst.bias = np.array([100 - ACC_WORST, -ACC_WORST, 0, 200 - ACC_WORST], dtype=np.int64)
    mult, shift = split_multiplier(127 / ACC_WORST)
    worst.mult = np.array([1, 1, mult, 1], dtype=np.int64)
    worst.shift = np.array([0, 0, shift, 0], dtype=np.int64)
    worst.fixed = True
    layers.append(worst)
    layers += head_layers(rng, sparsity, 4, classes, gap_clamp=CLAMP_NONE)
    return finish(layers, rng, classes, 2, 2, **options)


def uniform_model(seed=1, sparsity=0.5, classes=None, **options):
    """One layer of every kind, every weight layer at the same sparsity."""
    rng = np.random.default_rng(seed)
    classes = classes or 10
    layers = [make_layer(rng, CONV, 1, 16, (3, 3), (2, 2), (1, 1), sparsity=sparsity)]
    layers.append(make_layer(rng, DWCONV, 16, 16, (3, 3), (1, 1), (1, 1), sparsity=sparsity))
    layers.append(make_layer(rng, AVGPOOL, 16, 16, (3, 3), (1, 1), (1, 1)))
    layers.append(make_layer(rng, PWCONV, 16, 32, clamp=CLAMP_NONE, sparsity=sparsity))
    layers.append(make_layer(rng, CONV, 32, 16, (3, 3), (1, 1), (1, 1), sparsity=sparsity))
    layers.append(make_layer(rng, GAPOOL, 16, 16, clamp=CLAMP_NONE))
    layers.append(make_layer(rng, FC, 16, 32, sparsity=sparsity))
    layers.append(make_layer(rng, FC, 32, classes, clamp=CLAMP_NONE, sparsity=sparsity))

    # Bias-only words at a gain of one, so an accumulator that is not 0 moves the byte.
    if sparsity >= 1:
        for layer in layers:
            if layer.weighted:
                low = -100 if layer.clamp == CLAMP_NONE else 1
                layer.bias = rng.integers(low, 101, layer.out_ch)
                layer.mult = np.ones(layer.out_ch, dtype=np.int64)
                layer.shift = np.zeros(layer.out_ch, dtype=np.int64)
                layer.fixed = True
    return finish(layers, rng, classes, 1, 1, **options)


# Random legal networks

TERM_BUDGET = 60000
WEIGHT_BYTES_BUDGET = 20000


def draw_sparsity(rng, limit):
    pick = rng.random()
    if pick < 0.15:
        return 0.0
    if pick < 0.3:
        return limit
    return float(rng.uniform(0, limit))


def draw_clamp(rng):
    clamp = int(rng.integers(3))
    if clamp != CLAMP_RELU6:
        return clamp, 0
    return clamp, int(rng.choice([127, 96, 64, int(rng.integers(1, 128))]))


def layer_cost(model, layer, ly, lx):
    """Column terms and stream bytes of one plane layer at output level (ly, lx)."""
    _, _, sub_words = geometry(model)
    tiles = sub_words << (ly + lx)
    if layer.kind == AVGPOOL:
        return tiles * layer.out_ch * layer.taps, 0
    nonzero = np.count_nonzero(layer.weights)
    return tiles * nonzero * 3 // 2, nonzero + nonzero // 15 + layer.out_ch


def random_model(seed=1, sparsity=1.0, classes=None, **options):
    """A legal network drawn from the seed; each layer's sparsity lies in [0, sparsity]."""
    rng = np.random.default_rng(seed)
    model = Model(layers=[], n_classes=0, ly0=int(rng.integers(4)), lx0=int(rng.integers(4)))
    _, _, sub_words = geometry(model)
    ly, lx, channels = model.ly0, model.lx0, 1
    terms = weight_bytes = 0
    kinds = [CONV, DWCONV, PWCONV, AVGPOOL]
    for _ in range(int(rng.integers(2, 8))):
        for _attempt in range(20):
            kind = kinds[int(rng.choice(4, p=[0.6, 0.1, 0.2, 0.1] if channels == 1
                                        else [0.25, 0.3, 0.3, 0.15]))]
            sy2 = int(ly > 0 and rng.random() < 0.4)
            sx2 = int(lx > 0 and rng.random() < 0.4)
            plane = sub_words << (ly - sy2 + lx - sx2)
            if kind in (CONV, PWCONV):
                most = min(256, WORDS // plane)
                out_ch = int(min(most, round(2 ** rng.uniform(1, 8))))
            else:
                out_ch = channels
            kernel = (1, 1) if kind == PWCONV else tuple(int(k) for k in rng.integers(1, 6, 2))
            if kind == PWCONV:
                pad = (0, 0)
            elif rng.random() < 0.5:
                pad = (kernel[0] // 2, kernel[1] // 2)
            else:
                pad = tuple(int(p) for p in rng.integers(0, 5, 2))
            clamp, limit = draw_clamp(rng)
            layer = make_layer(rng, kind, channels, out_ch, kernel, (1 + sy2, 1 + sx2), pad,
                               clamp, limit, draw_sparsity(rng, sparsity))
            cost, size = layer_cost(model, layer, ly - sy2, lx - sx2)
            if terms + cost <= TERM_BUDGET and weight_bytes + size <= WEIGHT_BYTES_BUDGET:
                break
        else:
            break
        model.layers.append(layer)
        terms += cost
        weight_bytes += size
        ly, lx, channels = ly - sy2, lx - sx2, out_ch

    if not model.layers:
        model.layers.append(make_layer(rng, AVGPOOL, 1, 1, (3, 3), (1, 1), (1, 1)))
    clamp, limit = draw_clamp(rng)
    model.layers.append(make_layer(rng, GAPOOL, channels, channels, clamp=clamp,
                                   relu6_max=limit))
    classes = classes or int(rng.integers(1, 17))
    if rng.random() < 0.3:
        hidden = int(rng.integers(1, 257))
        clamp, limit = draw_clamp(rng)
        model.layers.append(make_layer(rng, FC, channels, hidden, clamp=clamp, relu6_max=limit,
                                       sparsity=draw_sparsity(rng, sparsity)))
        channels = hidden
    model.layers.append(make_layer(rng, FC, channels, classes, clamp=CLAMP_NONE,
                                   sparsity=draw_sparsity(rng, sparsity)))
    model.n_classes = classes
    apply_options(model.layers, rng, **options)
    return calibrate(model, rng, calibration_maps(rng))


# Streaming networks

def stream_layer(rng, kind, in_ch, out_ch, kernel=(3, 3), stride=(1, 1), pad_y=None,
                 clamp=CLAMP_RELU, relu6_max=0, sparsity=0.5):
    """A causal layer: PAD_X = KW - 1, and SX2 decimates time."""
    pad_y = kernel[0] // 2 if pad_y is None else pad_y
    return make_layer(rng, kind, in_ch, out_ch, kernel, stride, (pad_y, kernel[1] - 1), clamp,
                      relu6_max, sparsity)


def stream_head(rng, sparsity, channels, classes, n, hidden=None):
    layers = [Layer(kind=GAPOOL, in_ch=channels, out_ch=channels),
              Layer(kind=TPOOL, in_ch=channels, out_ch=channels, tpool_n=n)]
    if hidden:
        layers.append(make_layer(rng, FC, channels, hidden, sparsity=sparsity))
        channels = hidden
    layers.append(make_layer(rng, FC, channels, classes, clamp=CLAMP_NONE, sparsity=sparsity))
    return layers


def stream_model(layers, rng, classes, ly0, noise_frames=0, **options):
    apply_options(layers, rng, **options)
    model = Model(layers=layers, n_classes=classes, ly0=ly0, lx0=0, stream=1)
    return stream_finish(model, rng, noise_frames)


def stream_ref_model(seed=1, sparsity=0.5, classes=None, tpool_n=32, **options):
    """The reference model made causal, with GAPOOL and a TPOOL of tpool_n steps."""
    rng = np.random.default_rng(seed)
    classes = classes or 12
    layers = [stream_layer(rng, CONV, 1, 64, stride=(2, 2), sparsity=sparsity)]
    for block in range(5):
        relu6 = block % 2 == 1
        layers.append(stream_layer(rng, DWCONV, 64, 64, clamp=CLAMP_RELU6 if relu6 else CLAMP_RELU,
                                   relu6_max=96 if relu6 else 0, sparsity=sparsity))
        layers.append(stream_layer(rng, PWCONV, 64, 64, (1, 1), clamp=CLAMP_NONE,
                                   sparsity=sparsity))
    layers += stream_head(rng, sparsity, 64, classes, tpool_n)
    return stream_model(layers, rng, classes, 1, **options)


def stream_small_model(seed=1, sparsity=0.5, classes=None, **options):
    rng = np.random.default_rng(seed)
    classes = classes or 4
    layers = [stream_layer(rng, CONV, 1, 8, stride=(2, 2), sparsity=sparsity),
              stream_layer(rng, DWCONV, 8, 8, sparsity=sparsity),
              stream_layer(rng, PWCONV, 8, 16, (1, 1), clamp=CLAMP_NONE, sparsity=sparsity)]
    layers += stream_head(rng, sparsity, 16, classes, 4)
    return stream_model(layers, rng, classes, 1, **options)


def stream_tpool_model(seed=1, sparsity=0.5, classes=None, **options):
    """TPOOL as the last layer, so the odd hops give no logits and no decision."""
    rng = np.random.default_rng(seed)
    classes = classes or 8
    layers = [stream_layer(rng, CONV, 1, classes, stride=(2, 2), sparsity=sparsity),
              stream_layer(rng, DWCONV, classes, classes, (3, 2), sparsity=sparsity)]
    layers += stream_head(rng, sparsity, classes, classes, 3)[:2]
    return stream_model(layers, rng, classes, 1, **options)


def stream_s2r3_model(seed=1, sparsity=0.5, classes=None, **options):
    """A 3-wide time-decimating layer with a ring of exactly 3 slots between plain layers."""
    rng = np.random.default_rng(seed)
    classes = classes or 8
    layers = [stream_layer(rng, CONV, 1, 16, stride=(2, 1), sparsity=sparsity),
              stream_layer(rng, DWCONV, 16, 16, stride=(1, 2), clamp=CLAMP_RELU6, relu6_max=100,
                           sparsity=sparsity),
              stream_layer(rng, PWCONV, 16, 16, (1, 1), clamp=CLAMP_NONE, sparsity=sparsity),
              stream_layer(rng, AVGPOOL, 16, 16, (2, 3), pad_y=1),
              stream_layer(rng, DWCONV, 16, 16, (3, 2), sparsity=sparsity)]
    layers += stream_head(rng, sparsity, 16, classes, 6)
    return stream_model(layers, rng, classes, 1, **options)


def stream_sx2_model(seed=1, sparsity=0.5, classes=None, **options):
    """Five time-decimating layers, which the y-axis stride limit does not count."""
    rng = np.random.default_rng(seed)
    classes = classes or 6
    layers = [stream_layer(rng, CONV, 1, 8, stride=(2, 2), sparsity=sparsity)]
    for index in range(4):
        layers.append(stream_layer(rng, DWCONV, 8, 8, (3, 2 + index % 2), stride=(1, 2),
                                   sparsity=sparsity))
    layers.append(stream_layer(rng, PWCONV, 8, 12, (1, 1), clamp=CLAMP_NONE, sparsity=sparsity))
    layers += stream_head(rng, sparsity, 12, classes, 2)
    return stream_model(layers, rng, classes, 1, **options)


def stream_sy4_model(seed=1, sparsity=0.5, classes=None, **options):
    """Three stride-2 y layers from LY0 = 3. The image gets a fourth, which is illegal."""
    rng = np.random.default_rng(seed)
    classes = classes or 4
    layers = [stream_layer(rng, CONV, 1, 8, stride=(2, 2), sparsity=sparsity),
              stream_layer(rng, DWCONV, 8, 8, stride=(2, 1), sparsity=sparsity),
              stream_layer(rng, DWCONV, 8, 8, stride=(2, 1), sparsity=sparsity),
              stream_layer(rng, DWCONV, 8, 8, sparsity=sparsity)]
    layers += stream_head(rng, sparsity, 8, classes, 4)
    model = stream_model(layers, rng, classes, 3, **options)
    model.extra["bad"] = "level"
    return model


def stream_long_model(seed=1, sparsity=0.5, classes=None, **options):
    """A 5-wide stride-2 first layer, 16 depthwise layers of width 5 and a TPOOL of 64."""
    rng = np.random.default_rng(seed)
    classes = classes or 10
    layers = [stream_layer(rng, CONV, 1, 8, (5, 5), (2, 2), sparsity=sparsity)]
    for index in range(16):
        clamp, limit = [(CLAMP_RELU, 0), (CLAMP_RELU6, 90), (CLAMP_NONE, 0)][index % 3]
        layers.append(stream_layer(rng, DWCONV, 8, 8, (5, 5), clamp=clamp, relu6_max=limit,
                                   sparsity=sparsity))
    layers += stream_head(rng, sparsity, 8, classes, 64)
    return stream_model(layers, rng, classes, 1, **options)


def stream_wide_model(channels, seed=1, sparsity=0.5, classes=None, **options):
    rng = np.random.default_rng(seed)
    classes = classes or 12
    layers = [stream_layer(rng, CONV, 1, 16, stride=(2, 2), sparsity=sparsity),
              stream_layer(rng, DWCONV, 16, 16, sparsity=sparsity),
              stream_layer(rng, PWCONV, 16, channels, (1, 1), clamp=CLAMP_NONE, sparsity=sparsity)]
    if channels <= 128:
        layers.append(stream_layer(rng, DWCONV, channels, channels, (3, 2), sparsity=sparsity))
    layers += stream_head(rng, sparsity, channels, classes, 16 if channels <= 128 else 8)
    return stream_model(layers, rng, classes, 1, **options)


STREAM_WARMUP_MAX = 600


def stream_random_model(seed=1, sparsity=1.0, classes=None, **options):
    """A legal streaming network drawn from the seed, within the footprints and budgets."""
    rng = np.random.default_rng(seed)
    for _attempt in range(500):
        model = draw_stream(rng, sparsity, classes)
        if model is not None:
            apply_options(model.layers, rng, **options)
            return stream_finish(model, rng)
    raise ValueError("no legal streaming network drawn")


def draw_stream(rng, sparsity, classes):
    ly0 = int(rng.integers(4))
    ly, channels, cost, weight_bytes = ly0, 1, 0, 0
    rows = BANDS >> ly0
    layers = []
    for _ in range(int(rng.integers(1, 7))):
        kind = [CONV, DWCONV, PWCONV, AVGPOOL][int(rng.choice(4, p=[0.6, 0.1, 0.2, 0.1] if
                                                             channels == 1 else
                                                             [0.25, 0.3, 0.3, 0.15]))]
        kh, kw = (1, 1) if kind == PWCONV else (int(rng.integers(1, 6)), int(rng.integers(1, 6)))
        sy2 = int(ly > 0 and rng.random() < 0.4)
        sx2 = int(rng.random() < 0.3)
        out_ch = channels
        if kind in (CONV, PWCONV):
            out_ch = int(rng.choice([4, 8, 12, 16, 32, 64, 128, 256]))
        clamp, limit = draw_clamp(rng)
        pad_y = int(rng.integers(0, min(4, kh - 1) + 1))
        layer = stream_layer(rng, kind, channels, out_ch, (kh, kw), (1 + sy2, 1 + sx2), pad_y,
                             clamp, limit, draw_sparsity(rng, sparsity))
        ly -= sy2
        if layer.weighted:
            nonzero = np.count_nonzero(layer.weights)
            cost += nonzero << ly
            weight_bytes += nonzero + nonzero // 15 + out_ch
        else:
            cost += (kh * kw * out_ch) << ly
        layers.append(layer)
        channels = out_ch
    if channels <= 16 and classes in (None, channels) and rng.random() < 0.3:
        # the logits are the pooled features, so a hop without a new step has none
        classes = channels
        layers += stream_head(rng, sparsity, channels, classes,
                              int(rng.integers(1, TPOOL_MAX + 1)))[:2]
    else:
        classes = classes or int(rng.integers(2, 17))
        hidden = int(rng.choice([16, 32, 64, 256])) if rng.random() < 0.3 else None
        layers += stream_head(rng, draw_sparsity(rng, sparsity), channels, classes,
                              int(rng.integers(1, TPOOL_MAX + 1)), hidden)
    for layer in layers[-2:]:
        if layer.kind == FC:
            weight_bytes += 32 * -(-layer.out_ch // 64) * layer.in_ch
    model = Model(layers=layers, n_classes=classes, ly0=ly0, lx0=0, stream=1)
    allocate_rings(model)
    if max(model.foot) > WORDS or cost * rows > 4_000_000 or weight_bytes > WEIGHT_BYTES_BUDGET:
        return None
    if max(layer.ring_words for layer in layers) > 255 or len(layers) > 32:
        return None
    if stream_warmup(model, STREAM_WARMUP_MAX) >= STREAM_WARMUP_MAX:
        return None
    return model


BUILDERS = {"minimal": minimal_model, "reference": reference_model, "mixed": mixed_model,
            "tail": tail_model, "pool": pool_model, "wide": wide_model, "acc": acc_model,
            "uniform": uniform_model, "random": random_model}
BUILDERS.update({"stream_ref": stream_ref_model, "stream_small": stream_small_model,
                 "stream_s2r3": stream_s2r3_model, "stream_tpool": stream_tpool_model,
                 "stream_sx2": stream_sx2_model, "stream_sy4": stream_sy4_model,
                 "stream_long": stream_long_model,
                 "stream_c128": lambda **args: stream_wide_model(128, **args),
                 "stream_c256": lambda **args: stream_wide_model(256, **args),
                 "stream_random": stream_random_model})
for _stride in CONV5_PLANS:
    BUILDERS["conv5_s%d%d" % _stride] = (
        lambda stride: lambda **args: conv5_model(stride, **args))(_stride)

# The reference streaming network with a TPOOL of 4 steps, whose scores move from hop to hop
BUILDERS["stream_ref_t4"] = lambda **args: stream_ref_model(tpool_n=4, **args)


# Streaming networks with a time pooling behind a fully connected layer

def stream_fc_tpool_model(seed=1, sparsity=0.5, classes=None, decimate=0, **options):
    """GAPOOL, FC, TPOOL of 5 and FC. With `decimate` the first layer and a depthwise layer
    have SX2, so the hidden FC gets a new step every fourth hop and repeats it in between."""
    rng = np.random.default_rng(seed)
    classes = classes or 6
    hidden = 72 if decimate else 24
    layers = [stream_layer(rng, CONV, 1, 16, stride=(2, 1 + decimate), sparsity=sparsity),
              stream_layer(rng, DWCONV, 16, 16, stride=(1, 1 + decimate), sparsity=sparsity),
              stream_layer(rng, PWCONV, 16, 32, (1, 1), clamp=CLAMP_NONE, sparsity=sparsity),
              Layer(kind=GAPOOL, in_ch=32, out_ch=32),
              make_layer(rng, FC, 32, hidden, sparsity=sparsity),
              Layer(kind=TPOOL, in_ch=hidden, out_ch=hidden, tpool_n=5),
              make_layer(rng, FC, hidden, classes, clamp=CLAMP_NONE, sparsity=sparsity)]
    return stream_model(layers, rng, classes, 1, **options)


FC_TPOOL_TERMS_MAX = 12000
FC_TPOOL_WARMUP_MAX = 60


def stream_fc_tpool_random_model(seed=1, sparsity=1.0, classes=None, **options):
    """A drawn streaming network whose head is GAPOOL, FC, TPOOL and FC."""
    rng = np.random.default_rng(seed)
    for _attempt in range(500):
        drawn = draw_stream(rng, sparsity, None)
        if drawn is None:
            continue
        layers = drawn.layers[:[layer.kind for layer in drawn.layers].index(GAPOOL) + 1]
        channels = layers[-1].out_ch
        hidden = int(rng.choice([8, 16, 40, 64, 100]))
        n_classes = classes or int(rng.integers(2, 17))
        clamp = int(rng.choice([CLAMP_NONE, CLAMP_RELU]))
        layers += [make_layer(rng, FC, channels, hidden, clamp=clamp,
                              sparsity=draw_sparsity(rng, sparsity)),
                   Layer(kind=TPOOL, in_ch=hidden, out_ch=hidden,
                         tpool_n=int(rng.integers(2, 13))),
                   make_layer(rng, FC, hidden, n_classes, clamp=CLAMP_NONE,
                              sparsity=draw_sparsity(rng, sparsity))]
        model = Model(layers=layers, n_classes=n_classes, ly0=drawn.ly0, lx0=0, stream=1)
        allocate_rings(model)
        weight_bytes = 0
        for layer in layers:
            if layer.kind == FC:
                weight_bytes += 32 * -(-layer.out_ch // 64) * layer.in_ch
            elif layer.weighted:
                nonzero = np.count_nonzero(layer.weights)
                weight_bytes += nonzero + nonzero // 15 + layer.out_ch
        if max(model.foot) > WORDS or weight_bytes > WEIGHT_BYTES_BUDGET:
            continue
        if sum(stream_terms_per_layer(model)) > FC_TPOOL_TERMS_MAX:
            continue
        if stream_warmup(model, FC_TPOOL_WARMUP_MAX) >= FC_TPOOL_WARMUP_MAX:
            continue
        apply_options(model.layers, rng, **options)
        return stream_finish(model, rng)
    raise ValueError("no legal streaming network with FC and TPOOL drawn")


BUILDERS.update({"stream_fc_tpool": stream_fc_tpool_model,
                 "stream_fc_tpool_s2": lambda **args: stream_fc_tpool_model(decimate=1, **args),
                 "stream_fc_tpool_random": stream_fc_tpool_random_model})


def stream_decimate_model(seed=1, sparsity=0.5, classes=None, **options):
    """A time-decimating first layer ahead of a GAPOOL head, so odd hops hand over no layer."""
    rng = np.random.default_rng(seed)
    classes = classes or 6
    layers = [stream_layer(rng, CONV, 1, 8, stride=(2, 2), sparsity=sparsity),
              stream_layer(rng, PWCONV, 8, classes, (1, 1), clamp=CLAMP_NONE, sparsity=sparsity),
              Layer(kind=GAPOOL, in_ch=classes, out_ch=classes)]
    return stream_model(layers, rng, classes, 1, **options)


BUILDERS["stream_decimate"] = stream_decimate_model


# Layers that retire no term

def stream_pruned_model(seed=1, sparsity=0.5, classes=None, **options):
    """A fully pruned first layer, so its pass is a lone EOP token, ahead of a convolution."""
    rng = np.random.default_rng(seed)
    classes = classes or 7
    first = stream_layer(rng, CONV, 1, 1, (2, 2), (2, 1), pad_y=2, sparsity=sparsity)
    first.weights[:] = 0
    layers = [first, stream_layer(rng, CONV, 1, 9, (2, 5), sparsity=sparsity),
              Layer(kind=GAPOOL, in_ch=9, out_ch=9),
              make_layer(rng, FC, 9, classes, clamp=CLAMP_NONE, sparsity=sparsity)]
    return stream_model(layers, rng, classes, 1, **options)


def pruned_pool_model(seed=1, sparsity=0.5, classes=None, **options):
    """A fully pruned first layer and two depthwise layers, all held at 0 by their bias, take
    level (3, 1) to (0, 0). With skipping on, the convolution behind them retires no term in
    its three passes, and the AVGPOOL after it starts with taps wholly in the padding."""
    rng = np.random.default_rng(seed)
    classes = classes or 5
    layers = [make_layer(rng, CONV, 1, 4, (3, 3), (2, 2), (1, 1), sparsity=sparsity),
              make_layer(rng, DWCONV, 4, 4, (3, 3), (2, 1), (1, 1), sparsity=sparsity),
              make_layer(rng, DWCONV, 4, 4, (3, 3), (2, 1), (1, 1), sparsity=sparsity),
              make_layer(rng, CONV, 4, 4, (3, 3), (1, 1), (1, 1), sparsity=sparsity),
              make_layer(rng, AVGPOOL, 4, 4, (5, 5), (1, 1), (4, 4)),
              make_layer(rng, GAPOOL, 4, 4),
              make_layer(rng, FC, 4, classes, clamp=CLAMP_NONE, sparsity=sparsity)]
    layers[0].weights[:] = 0
    for layer in layers[:3]:
        layer.dead = np.arange(layer.out_ch)
    return finish(layers, rng, classes, 3, 1, **options)


BUILDERS.update({"stream_pruned": stream_pruned_model, "pruned_pool": pruned_pool_model})


# INT8 dense layers and GRU networks

EXTREME_WEIGHTS = (-128, 127, 85, -86, 107, -107)


def int8_weights(rng, shape):
    return rng.integers(-128, 128, size=shape).astype(np.int64)


def fc8_layer(rng, in_ch, out_ch, clamp=CLAMP_NONE):
    layer = Layer(kind=FC, in_ch=in_ch, out_ch=out_ch, clamp=clamp, w8=1)
    layer.weights = int8_weights(rng, (out_ch, in_ch))
    return layer


GRU_RECURRENT_MAX = 32


def gru_layer(rng, inputs, units):
    """Full-range INT8 weights on x. The weights on h are kept small, so that the state
    forgets and a rounding step in it dies out instead of changing the decisions for good."""
    layer = Layer(kind=GRU, in_ch=inputs, out_ch=units, clamp=CLAMP_GATE, w8=1)
    layer.weights = int8_weights(rng, (units, 3 * (inputs + units)))
    both = inputs + units
    recurrent = np.zeros(layer.weights.shape[1], dtype=bool)
    for start in (inputs, both + inputs, 2 * both):
        recurrent[start:start + units] = True
    layer.weights[:, recurrent] = rng.integers(-GRU_RECURRENT_MAX, GRU_RECURRENT_MAX + 1,
                                               (units, 3 * units))
    return layer


def plant_extreme(layers):
    """Each extreme value once per lane of every INT8 layer, at elements spread over the
    whole area, so every pass of a GRU gets some."""
    for layer in layers:
        if not layer.w8:
            continue
        lanes, elements = layer.weights.shape
        stride = elements // len(EXTREME_WEIGHTS) + 1
        for lane in range(lanes):
            for k, value in enumerate(EXTREME_WEIGHTS):
                layer.weights[lane, (7 * lane + k * stride) % elements] = value


def stream_front(rng, sparsity):
    """Layer 0 of the reference streaming network and a per-step GAPOOL."""
    return [stream_layer(rng, CONV, 1, 64, stride=(2, 2), sparsity=sparsity),
            Layer(kind=GAPOOL, in_ch=64, out_ch=64)]


def image_bytes(model):
    """Size that pack() gives the model, without encoding the dense areas."""
    size = 32 * (1 + len(model.layers))
    for layer in model.layers:
        if layer.kind in (FC, GRU):
            size += -size % 32 + dense_bytes(layer.kind, layer.in_ch, layer.out_ch, layer.w8)
        elif layer.stream is not None:
            size += len(layer.stream)
        elif layer.weighted:
            size += len(encode_stream(layer.weights, layer.tail_escape))
    for layer in model.layers:
        size += -size % 8 + 8 * layer.records
    return size + -size % 8 + 8


def gru_layers(rng, sparsity, classes, inputs, units, front_fc=False, bad=None):
    """Layer 0, GAPOOL, an INT8 FC to the GRU's inputs when they are not 64 or front_fc is
    set, the GRU and an INT8 FC to the classes. `bad` gives the variants that break one rule."""
    layers = stream_front(rng, sparsity)
    if front_fc or inputs != 64:
        layers.append(fc8_layer(rng, 64, inputs))
    layers.append(gru_layer(rng, inputs, units))
    if bad != "gru_last":
        layers.append(fc8_layer(rng, units, classes))
    return layers


def gru_model(seed=1, sparsity=0.5, classes=None, gru_i=64, gru_h=64, front_fc=False,
              fc8_extreme=False, bad_gru=None, **options):
    rng = np.random.default_rng(seed)
    classes = classes or 12
    if bad_gru == "gru_h65":
        gru_h = 65
    elif not 1 <= gru_h <= GRU_UNITS_MAX:
        raise ValueError(f"a GRU has 1 to {GRU_UNITS_MAX} hidden units, not {gru_h}")
    if bad_gru == "gru_last":
        gru_h = classes
    if gru_i == "max":
        gru_i = gru_inputs_max(seed, sparsity, classes, gru_h, front_fc)
    gru_i = int(gru_i)
    if not 1 <= gru_i <= 256:
        raise ValueError(f"a GRU has 1 to 256 inputs, not {gru_i}")
    layers = gru_layers(rng, sparsity, classes, gru_i, gru_h, front_fc, bad_gru)
    apply_options(layers, rng, **options)
    if fc8_extreme:
        plant_extreme(layers)
    model = Model(layers=layers, n_classes=classes, ly0=1, lx0=0, stream=1)
    size = image_bytes(model)
    if size > IMAGE_MAX:
        raise ValueError(f"a GRU of {gru_i} inputs and {gru_h} units makes an image of {size}"
                         f" bytes, past the {IMAGE_MAX} of a slot")
    if bad_gru == "gru_full":
        # layer 0 as the full-recompute reference model has it
        layers[0].pad_x, model.lx0, model.stream = 1, 1, 0
        return calibrate(model, rng, calibration_maps(rng))
    model = stream_finish(model, rng)
    if bad_gru == "gru_plane":
        # a 1 x 1 average pooling in place of GAPOOL hands the GRU a plane
        layers[1].kind, layers[1].clamp = AVGPOOL, CLAMP_NONE
        allocate_rings(model)
    elif bad_gru == "gru_ring_buf":
        allocate_rings(model, gru_same=False)
    return model


def gru_inputs_max(seed, sparsity, classes, units, front_fc=False):
    """Largest I whose image fits a slot, for the given H."""
    front = stream_front(np.random.default_rng(seed), sparsity)
    for inputs in range(256, 0, -1):
        layers = list(front)
        if front_fc or inputs != 64:
            layers.append(Layer(kind=FC, in_ch=64, out_ch=inputs, w8=1))
        layers += [Layer(kind=GRU, in_ch=inputs, out_ch=units, w8=1),
                   Layer(kind=FC, in_ch=units, out_ch=classes, w8=1)]
        if image_bytes(Model(layers=layers, n_classes=classes)) <= IMAGE_MAX:
            return inputs
    raise ValueError(f"no GRU of {units} units fits a slot")


def fc8_stream_model(seed=1, sparsity=0.5, classes=None, fc8_out=12, fc8_extreme=False,
                     **options):
    """Layer 0, GAPOOL and an INT8 FC to fc8_out, then an INT8 FC to the classes when
    fc8_out is not the class count. That hidden FC runs by the convolution rule."""
    rng = np.random.default_rng(seed)
    classes = classes or 12
    if not 1 <= fc8_out <= 256:
        raise ValueError(f"--fc8-out {fc8_out} lies outside 1 to 256")
    layers = stream_front(rng, sparsity)
    if fc8_out == classes:
        layers.append(fc8_layer(rng, 64, classes))
    else:
        layers += [fc8_layer(rng, 64, fc8_out, CLAMP_RELU), fc8_layer(rng, fc8_out, classes)]
    apply_options(layers, rng, **options)
    if fc8_extreme:
        plant_extreme(layers)
    model = Model(layers=layers, n_classes=classes, ly0=1, lx0=0, stream=1)
    return stream_finish(model, rng)


def fc8_full_model(seed=1, sparsity=0.5, classes=12, fc8_extreme=False, **options):
    """The reference full model with INT8 dense weights in its FC."""
    rng = np.random.default_rng(seed)
    classes = classes or 12
    layers = [conv_layer(CONV, rng, sparsity, 1, 64, stride=1)]
    for block in range(5):
        relu6 = block % 2 == 1
        layers.append(conv_layer(DWCONV, rng, sparsity, 64, 64,
                                 clamp=CLAMP_RELU6 if relu6 else CLAMP_RELU,
                                 relu6_max=96 if relu6 else 0))
        layers.append(conv_layer(PWCONV, rng, sparsity, 64, 64, k=1, clamp=CLAMP_NONE))
    layers += [Layer(kind=GAPOOL, in_ch=64, out_ch=64), fc8_layer(rng, 64, classes)]
    apply_options(layers, rng, **options)
    if fc8_extreme:
        plant_extreme(layers)
    model = Model(layers=layers, n_classes=classes, ly0=1, lx0=1)
    return calibrate(model, rng, calibration_maps(rng))


BUILDERS.update({"gru_ref": gru_model,
                 "gru_g2": lambda **args: gru_model(front_fc=True, gru_h=48, **args),
                 "gru_shape": gru_model, "fc8_full": fc8_full_model,
                 "fc8_stream": fc8_stream_model})
INT8_BUILDERS = ("gru_ref", "gru_g2", "gru_shape", "fc8_full", "fc8_stream")
GRU_BUILDERS = ("gru_ref", "gru_g2", "gru_shape")


# Layer rules, as tv_sched checks them

def check_rules(image):
    """First broken rule as (layer, text), layer -1 for the header, or None for a legal image."""
    size = len(image)
    magic, n_layers, n_classes, levels, flags, image_bytes, _, foot0, foot1 = struct.unpack_from(
        "<IBBBBHHHH", image, 0)
    ly, lx = levels & 15, levels >> 4
    stream = flags & 1
    foot = (foot0, foot1)
    if magic != MAGIC:
        return -1, "MAGIC"
    if not 1 <= n_layers <= 32:
        return -1, "N_LAYERS"
    if not 1 <= n_classes <= 16:
        return -1, "N_CLASSES"
    if ly > 3 or lx > 3:
        return -1, "input level"
    if image_bytes != size or image_bytes % 8 or not 72 <= image_bytes <= IMAGE_MAX:
        return -1, "IMAGE_BYTES"
    if 32 * (n_layers + 1) > image_bytes - 8:
        return -1, "descriptor table"
    if max(foot) > WORDS:
        return -1, "FOOT"
    if stream and lx:
        return -1, "LX0 of a streaming model"
    limit = image_bytes - 8
    rows = BANDS >> ly
    sub_words = -(-rows * (FRAMES >> lx) // 64)
    vector, channels = False, 1
    end, ring_buf, previous_kind = [0, 0], None, None
    for index in range(n_layers):
        base = 32 * (index + 1)
        bits, in_m1, out_m1 = struct.unpack_from("<IBB", image, base)
        w_offset, w_bytes, p_offset = struct.unpack_from("<HHH", image, base + 8)
        ring = unpack_ring(struct.unpack_from("<Q", image, base + 16)[0])
        kind, kh, kw = bits & 15, bits >> 4 & 7, bits >> 7 & 7
        sy2, sx2, pad_y, pad_x = bits >> 10 & 1, bits >> 11 & 1, bits >> 12 & 7, bits >> 15 & 7
        clamp, relu6_max, w8 = bits >> 18 & 3, bits >> 20 & 255, bits >> W8_BIT & 1
        in_ch, out_ch = in_m1 + 1, out_m1 + 1
        last = index == n_layers - 1
        if kind > GRU:
            return index, "KIND"
        if kind == TPOOL and not stream:
            return index, "TPOOL in a full model"
        if kind == GRU and not stream:
            return index, "GRU in a full model"
        if not (1 <= kh <= 5 and 1 <= kw <= 5):
            return index, "kernel size"
        if pad_y > 4 or pad_x > 4:
            return index, "padding"
        if clamp == CLAMP_GATE and kind != GRU:
            return index, "GATE clamp outside a GRU"
        if w8 and kind not in (FC, GRU):
            return index, "W8 outside FC and GRU"
        if relu6_max > 127:
            return index, "RELU6_MAX"
        if in_ch != channels:
            return index, "IN_CH differs from the producer"
        if kind == GRU:
            if not w8:
                return index, "GRU without W8"
            if clamp != CLAMP_GATE:
                return index, "GRU without the GATE clamp"
            if out_ch > GRU_UNITS_MAX:
                return index, "GRU hidden units"
            if kh != 1 or kw != 1 or sy2 or sx2 or pad_y or pad_x:
                return index, "GRU kernel"
            if last:
                return index, "GRU as the last layer"
        if kind == PWCONV and (kh != 1 or kw != 1 or pad_y or pad_x):
            return index, "pointwise kernel"
        if kind in (DWCONV, AVGPOOL, GAPOOL, TPOOL) and in_ch != out_ch:
            return index, "IN_CH differs from OUT_CH"
        if (kind in (FC, TPOOL, GRU)) != vector:
            return index, "input shape"
        if kind in (FC, TPOOL) and (kh != 1 or kw != 1):
            return index, "FC kernel"
        if kind == TPOOL and (pad_y or pad_x):
            return index, "TPOOL padding"
        if kind in VECTOR_KINDS and (sy2 or sx2):
            return index, "stride on GAPOOL or FC"
        if (sy2 and ly < 1) or (sx2 and lx < 1 and not stream):
            return index, "stride 2 below level 1"
        out_ly, out_lx = ly - sy2, 0 if stream else lx - sx2
        if stream:
            failed = check_ring(ring, kind, kw, pad_x, index, ring_buf, previous_kind, end, foot,
                                -(-in_ch // 64) if vector else
                                -(-((1 << ly) * in_ch * rows) // 64))
            if failed:
                return index, failed
            ring_buf = ring["ring_buf"]
            if last:
                if ring["out_buf"] == ring_buf:
                    return index, "output in the input ring's buffer"
                out_end = ring["out_base"] + -(-out_ch // 64)
                if ring["out_base"] < end[ring["out_buf"]]:
                    return index, "output word below the running end"
                if out_end > foot[ring["out_buf"]]:
                    return index, "ring past the footprint"
        else:
            in_words = -(-in_ch // 64) if vector else in_ch * (sub_words << (ly + lx))
            out_words = (-(-out_ch // 64) if kind in VECTOR_KINDS else
                         out_ch * (sub_words << (out_ly + out_lx)))
            if in_words > foot[index & 1]:
                return index, "input over the footprint"
            if out_words > foot[~index & 1]:
                return index, "output over the footprint"
        records = 4 * out_ch if kind == GRU else out_ch
        if p_offset % 8 or p_offset + 8 * records > limit:
            return index, "P_OFFSET"
        if kind in (CONV, DWCONV, PWCONV, FC, GRU) and w_offset + w_bytes > limit:
            return index, "weight area"
        if kind in (FC, GRU) and (w_offset % 32 or
                                  w_bytes < dense_bytes(kind, in_ch, out_ch, w8)):
            return index, "FC dense area" if kind == FC else "GRU dense area"
        if last and kind not in ((GAPOOL, FC, TPOOL) if stream else (GAPOOL, FC)):
            return index, "last layer kind"
        if last and out_ch != n_classes:
            return index, "last layer OUT_CH"
        ly, lx, channels, vector = out_ly, out_lx, out_ch, kind in VECTOR_KINDS
        previous_kind = kind
    return None


def check_ring(ring, kind, kw, pad_x, index, previous_buf, previous_kind, end, foot, words):
    """Streaming rules of one layer's input ring. Moves the running end of its buffer. The
    output ring of a GRU is checked with its consumer, like every other producer's."""
    depth, buf = ring["ring_depth"], ring["ring_buf"]
    if kind in (CONV, DWCONV, PWCONV, AVGPOOL):
        if pad_x != kw - 1:
            return "streaming PAD_X"
        if depth < kw:
            return "ring depth below KW"
    if kind == TPOOL:
        if not 1 <= ring["tpool_n"] <= TPOOL_MAX:
            return "TPOOL_N"
        if depth < ring["tpool_n"]:
            return "ring depth below TPOOL_N"
    if not 1 <= depth <= RING_DEPTH_MAX:
        return "RING_DEPTH"
    if ring["ring_words"] < words:
        return "RING_WORDS below the step"
    if ring["ring_bitmap"] and kind not in SKIPPING_KINDS:
        return "RING_BITMAP on a layer that does not skip"
    if ring["ring_bitmap"] and ring["ring_words"] < words + 1:
        return "RING_WORDS leaves no bitmap word"
    if index == 0 and buf:
        return "ring of layer 0 out of the copy's buffer"
    if previous_kind == GRU:
        if depth < 2:
            return "GRU output ring below 2 slots"
        if buf != previous_buf:
            return "GRU output ring in another buffer"
    elif index and buf == previous_buf:
        return "ring in its producer's buffer"
    if ring["ring_base"] < end[buf]:
        return "ring below the running end"
    end[buf] = ring["ring_base"] + depth * ring["ring_words"]
    if end[buf] > foot[buf]:
        return "ring past the footprint"
    return None


# Images that break one rule

def with_trailer(data):
    return bytes(data) + struct.pack("<II", zlib.crc32(bytes(data)), 0)


def set_descriptor(image, index, bits=None, in_ch=None):
    data = bytearray(image[:-8])
    base = 32 * (index + 1)
    if bits is not None:
        struct.pack_into("<I", data, base, bits)
    if in_ch is not None:
        data[base + 4] = in_ch - 1
    return with_trailer(data)


def set_relu6_max(image, index, value):
    bits = struct.unpack_from("<I", image, 32 * (index + 1))[0]
    return set_descriptor(image, index, bits=(bits & ~(255 << 20)) | value << 20)


HEADER_FIELDS = {"magic": ("<I", 0), "n_layers": ("B", 4), "n_classes": ("B", 5),
                 "levels": ("B", 6), "flags": ("B", 7), "image_bytes": ("<H", 8),
                 "warmup": ("<H", 10), "foot0": ("<H", 12), "foot1": ("<H", 14)}


def set_header(image, **fields):
    data = bytearray(image[:-8])
    for name, value in fields.items():
        form, offset = HEADER_FIELDS[name]
        struct.pack_into(form, data, offset, value)
    return with_trailer(data)


BAD_RULES = {"kind": "KIND", "kernel": "kernel size", "channels": "IN_CH differs from the producer",
             "capacity": "output over the footprint", "level": "stride 2 below level 1",
             "magic": "MAGIC", "layers_0": "N_LAYERS", "layers_33": "N_LAYERS",
             "classes_0": "N_CLASSES", "classes_17": "N_CLASSES", "ly0": "input level",
             "lx0": "input level", "image_bytes_low": "IMAGE_BYTES",
             "image_bytes_high": "IMAGE_BYTES", "last_kind": "last layer kind",
             "last_classes": "last layer OUT_CH", "relu6_128": "RELU6_MAX",
             "relu6_255": "RELU6_MAX", "tpool_full": "TPOOL in a full model",
             "foot0_769": "FOOT", "stream_lx0": "LX0 of a streaming model",
             "stream_pad": "streaming PAD_X", "stream_depth": "ring depth below KW",
             "tpool_depth": "ring depth below TPOOL_N",
             "ring_overlap": "ring below the running end",
             "ring_buffer": "ring in its producer's buffer",
             "out_buffer": "output in the input ring's buffer",
             "ring_words": "RING_WORDS below the step", "ring_foot": "ring past the footprint",
             "bitmap_gapool": "RING_BITMAP on a layer that does not skip",
             "bitmap_tpool": "RING_BITMAP on a layer that does not skip",
             "bitmap_words": "RING_WORDS leaves no bitmap word"}
INT8_RULES = {"gru_full": "GRU in a full model", "gru_h65": "GRU hidden units",
              "w8_conv": "W8 outside FC and GRU", "gru_no_w8": "GRU without W8",
              "gate_conv": "GATE clamp outside a GRU", "gru_clamp": "GRU without the GATE clamp",
              "gru_plane": "input shape", "gru_last": "GRU as the last layer",
              "gru_ring_r1": "GRU output ring below 2 slots",
              "gru_ring_buf": "GRU output ring in another buffer", "gru_area": "weight area",
              "fc8_area": "weight area", "gru_kernel": "GRU kernel",
              "gru_wbytes": "GRU dense area", "fc8_wbytes": "FC dense area"}
BAD_RULES.update(INT8_RULES)
# rules that the GRU builders break while they build the network
GRU_MODEL_RULES = ("gru_full", "gru_h65", "gru_plane", "gru_last", "gru_ring_buf")
STREAM_RULES = ("stream_lx0", "stream_pad", "stream_depth", "tpool_depth", "ring_overlap",
                "ring_buffer", "out_buffer", "ring_words", "ring_foot", "bitmap_gapool",
                "bitmap_tpool", "bitmap_words")


def set_ring(image, index, **fields):
    data = bytearray(image[:-8])
    offset = 32 * (index + 1) + 16
    ring = unpack_ring(struct.unpack_from("<Q", data, offset)[0])
    ring.update(fields)
    struct.pack_into("<Q", data, offset, ring_fields(Layer(kind=0, in_ch=1, out_ch=1, **ring)))
    return with_trailer(data)


def break_stream_rule(model, image, rule):
    """Break one streaming rule of a streaming image."""
    layers = model.layers
    if not model.stream:
        raise ValueError(f"--bad {rule} needs a streaming network")
    if rule == "stream_lx0":
        return set_header(image, levels=model.ly0 | 1 << 4)
    if rule == "ring_foot":
        # the buffer whose last allocation is a ring rather than the output word
        buf = 1 - layers[-1].out_buf
        return set_header(image, **{f"foot{buf}": model.foot[buf] - 1})
    if rule == "out_buffer":
        return set_ring(image, len(layers) - 1, out_buf=layers[-1].ring_buf)
    if rule in ("stream_pad", "stream_depth"):
        index = next(i for i, layer in enumerate(layers) if layer.kw >= 2)
        if rule == "stream_depth":
            return set_ring(image, index, ring_depth=layers[index].kw - 1)
        bits = struct.unpack_from("<I", image, 32 * (index + 1))[0]
        return set_descriptor(image, index, bits=(bits & ~(7 << 15)) | (layers[index].kw - 2) << 15)
    if rule == "tpool_depth":
        index = next(i for i, layer in enumerate(layers)
                     if layer.kind == TPOOL and layer.tpool_n > 1)
        return set_ring(image, index, ring_depth=layers[index].tpool_n - 1)
    if rule == "ring_overlap":
        index = next(i for i, layer in enumerate(layers) if i and layer.ring_base)
        return set_ring(image, index, ring_base=layers[index].ring_base - 1)
    if rule == "ring_buffer":
        index = len(layers) // 2
        return set_ring(image, index, ring_buf=1 - layers[index].ring_buf)
    if rule in ("bitmap_gapool", "bitmap_tpool"):
        kind = GAPOOL if rule == "bitmap_gapool" else TPOOL
        index = next(i for i, layer in enumerate(layers) if layer.kind == kind)
        return set_ring(image, index, ring_bitmap=1)
    if rule == "bitmap_words":
        index = next(i for i, layer in enumerate(layers) if layer.ring_bitmap)
        return set_ring(image, index, ring_words=layers[index].ring_words - 1)
    index = next(i for i, layer in enumerate(layers)
                 if layer.ring_words - layer.ring_bitmap >= 2)
    return set_ring(image, index, ring_words=layers[index].ring_words - layers[index].ring_bitmap - 1)


def break_header(model, image, rule):
    layers = model.layers
    if rule == "magic":
        return set_header(image, magic=MAGIC ^ 1 << 31)
    if rule in ("layers_0", "layers_33"):
        return set_header(image, n_layers=int(rule[7:]))
    if rule in ("classes_0", "classes_17"):
        return set_header(image, n_classes=int(rule[8:]))
    if rule == "ly0":
        return set_header(image, levels=4 | model.lx0 << 4)
    if rule == "lx0":
        return set_header(image, levels=model.ly0 | 8 << 4)
    if rule == "image_bytes_low":
        # Eight bytes more before the trailer than IMAGE_BYTES counts, so that every area
        # still lies inside the size the header gives.
        return with_trailer(bytearray(image[:-8]) + bytes(8))
    if rule == "image_bytes_high":
        return set_header(image, image_bytes=len(image) + 8)
    if rule == "last_kind":
        # end the model early on a plane layer that has a legal class count
        index = max(i for i in range(len(layers) - 1)
                    if layers[i].kind not in VECTOR_KINDS and layers[i].out_ch <= 16)
        return set_header(image, n_layers=index + 1, n_classes=layers[index].out_ch)
    if rule == "last_classes":
        if layers[-1].out_ch >= 16:
            raise ValueError("--bad last_classes needs fewer than 16 classes")
        return set_header(image, n_classes=layers[-1].out_ch + 1)
    if rule == "foot0_769":
        return set_header(image, foot0=769)
    if rule in STREAM_RULES:
        return break_stream_rule(model, image, rule)
    return None


def break_int8_rule(model, image, rule):
    """Break one rule of the INT8 dense mode or the GRU in a packed image."""
    layers = model.layers
    if rule in GRU_MODEL_RULES:
        return image
    kinds = [layer.kind for layer in layers]
    if rule in ("fc8_area", "fc8_wbytes"):
        index = next((i for i, layer in enumerate(layers) if layer.kind == FC and layer.w8), None)
    elif rule in ("w8_conv", "gate_conv"):
        index = next((i for i, kind in enumerate(kinds) if kind in SKIPPING_KINDS), None)
    else:
        index = kinds.index(GRU) if GRU in kinds else None
    if index is None:
        raise ValueError(f"--bad {rule} finds no layer to break")
    bits = struct.unpack_from("<I", image, 32 * (index + 1))[0]
    if rule == "w8_conv":
        return set_descriptor(image, index, bits=bits | 1 << W8_BIT)
    if rule == "gru_no_w8":
        return set_descriptor(image, index, bits=bits & ~(1 << W8_BIT))
    if rule in ("gate_conv", "gru_clamp"):
        clamp = CLAMP_GATE if rule == "gate_conv" else CLAMP_NONE
        return set_descriptor(image, index, bits=(bits & ~(3 << 18)) | clamp << 18)
    if rule == "gru_kernel":
        return set_descriptor(image, index, bits=(bits & ~(7 << 4)) | 3 << 4)
    if rule == "gru_ring_r1":
        return set_ring(image, index + 1, ring_depth=1)
    layer = layers[index]
    data = bytearray(image[:-8])
    if rule.endswith("wbytes"):
        struct.pack_into("<H", data, 32 * (index + 1) + 10, layer.w_bytes - 32)
    else:
        # the dense area moved whole past the trailer, W_OFFSET still a multiple of 32
        limit = len(image) - 8
        struct.pack_into("<H", data, 32 * (index + 1) + 8,
                         ((limit - layer.w_bytes) // 32 + 1) * 32)
    return with_trailer(data)


def break_rule(model, image, rule):
    """Break one rule in a packed image. The capacity break is built by the wide network."""
    broken = break_header(model, image, rule)
    if broken is not None:
        return broken
    if rule in INT8_RULES:
        return break_int8_rule(model, image, rule)
    layers = model.layers
    later = range(1, len(layers) - 1)
    if rule == "capacity":
        return image
    if rule in ("relu6_128", "relu6_255"):
        clamp = CLAMP_RELU6 if rule == "relu6_128" else CLAMP_NONE
        index = next(i for i, layer in enumerate(layers) if layer.clamp == clamp)
        return set_relu6_max(image, index, int(rule[6:]))
    if rule == "channels":
        index = next(i for i in later if layers[i].kind == PWCONV)
        return set_descriptor(image, index, in_ch=layers[index].in_ch + 1)
    if rule == "level":
        # a stride-2 layer on y once the y level is used up
        ly = model.ly0
        for index, layer in enumerate(layers):
            if index and ly == 0 and layer.kind not in VECTOR_KINDS and not layer.sy2:
                break
            ly -= layer.sy2
        else:
            raise ValueError("no layer left at level 0 on y")
        field = 1 << 10
    elif rule in ("kind", "tpool_full"):
        index = next(i for i in later if layers[i].kind in (AVGPOOL, DWCONV))
        field = GRU + 1 if rule == "kind" else TPOOL
    else:
        index = next(i for i in later if layers[i].kind == DWCONV)
        field = 6 << 4
    bits = struct.unpack_from("<I", image, 32 * (index + 1))[0]
    mask = {"level": 1 << 10, "kind": 15, "tpool_full": 15, "kernel": 7 << 4}[rule]
    return set_descriptor(image, index, bits=(bits & ~mask) | field)


# Images with a weight stream error

STREAM_KINDS = ("short", "mid", "past", "zero")


def bad_stream(stream, total, size, kind):
    """A stream of one layer rewritten so that every pass fails as `kind` says."""
    positions = stream_positions(stream, size)
    if kind == "zero":
        return b""
    if kind == "short":
        return stream[:-1]
    if kind == "mid":
        # cut right after the last escape that has a weight behind it
        for index in range(len(stream) - 2, -1, -1):
            if stream[index] & 15 == 0 and stream[index] >> 4 and stream[index + 1] & 15:
                return stream[:index + 1]
        # no such escape, so the last entry that leaves room gives way to one
        for index in range(len(stream) - 1, -1, -1):
            if positions[index] + 3 <= total:
                run = min(15, total - positions[index] - 2)
                return stream[:index] + bytes([run << 4])
        raise ValueError("layer too small for an escape")
    # past: the last entry gives way to escapes and a weight placed at exactly T
    gap = total - positions[-1]
    out = bytearray(stream[:-1])
    while gap > 15:
        step = min(16, gap - 1)
        out.append((step - 1) << 4)
        gap -= step
    out.append(gap << 4 | (stream[-1] & 15 or 1))
    # an entry behind the failing one, which no pass may read
    out.append(0x07)
    return bytes(out)


def break_stream(model, kind, where, seed):
    """Pack the model with one layer's stream broken. The choices marked random come from
    a generator of their own, so the network itself is drawn as without the option."""
    rng = np.random.default_rng((seed, 0x57))
    streams = [i for i, layer in enumerate(model.layers) if layer.kind in (CONV, DWCONV, PWCONV)]
    if not streams:
        raise ValueError("the network has no weight stream")
    if kind == "random":
        kind = STREAM_KINDS[int(rng.integers(len(STREAM_KINDS)))]
    if where == "first":
        index = streams[0]
    elif where == "last":
        index = streams[-1]
    elif where == "random":
        index = streams[int(rng.integers(len(streams)))]
    else:
        index = int(where)
        if index not in streams:
            raise ValueError(f"layer {index} has no weight stream")
    layer = model.layers[index]
    good = encode_stream(layer.weights, layer.tail_escape)
    layer.stream = bad_stream(good, layer.out_ch * layer.filter_size, layer.filter_size, kind)
    image = pack(model)
    failing = [i for i, back in enumerate(parse(image).layers) if back.stream_error]
    if failing[:1] != [index]:
        raise ValueError(f"--bad-stream {kind} on layer {index} fails layers {failing}")
    return image


def dense8_terms(layer):
    """Four term cycles per element and group, and one for a GRU's state pass."""
    if layer.kind == GRU:
        return 4 * layer.elements + 1
    return 4 * layer.elements * -(-layer.out_ch // 64)


def stream_terms_per_layer(model):
    """Column terms per layer of a streaming hop in which every layer runs."""
    csd_len = np.vectorize(lambda w: len(CSD[int(w)]))
    counts, ly = [], model.ly0
    for layer in model.layers:
        passes = 1 << (ly - layer.sy2)
        if layer.kind == GAPOOL:
            counts.append(layer.in_ch << ly)
        elif layer.kind == TPOOL:
            counts.append(layer.tpool_n * -(-layer.in_ch // 64))
        elif layer.w8 or layer.kind == GRU:
            counts.append(dense8_terms(layer))
        elif layer.kind == FC:
            lengths = csd_len(layer.weights)
            counts.append(sum(int(np.maximum(lengths[64 * g:64 * g + 64].max(axis=0), 1).sum())
                              for g in range(-(-layer.out_ch // 64))))
        elif layer.kind == AVGPOOL:
            counts.append(passes * layer.out_ch * layer.taps)
        else:
            counts.append(passes * int(csd_len(layer.weights).sum()))
        ly -= layer.sy2
        if layer.stream_error:
            break
    return counts


def terms_per_layer(model):
    """Column terms per layer for one hop, as the engine retires them."""
    if model.stream:
        return stream_terms_per_layer(model)
    counts = []
    ly, lx = model.ly0, model.lx0
    rows, pitch, sub_words = geometry(model)
    csd_len = np.vectorize(lambda w: len(CSD[int(w)]))
    for layer in model.layers:
        in_words = (1 << (ly + lx)) * sub_words
        if layer.kind in (GAPOOL, FC):
            if layer.kind == GAPOOL:
                counts.append(layer.out_ch * in_words)
            elif layer.w8:
                counts.append(dense8_terms(layer))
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
        if layer.stream_error:
            break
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
        decoded, used, failed = decode_stream(stream, 0, 3, 40, len(stream))
        check(np.array_equal(decoded, weights) and used == len(stream) and not failed,
              f"stream round trip (tail escapes {tail_escape})")
    check(encode_stream(np.zeros((2, 9), dtype=np.int64)) == b"\0\0", "empty filters")

    # the two stream error examples of the specification, 3 x 3 from 2 to 2 channels
    for stream, placed in ((b"\x05\xF0\xF3", {0: 5, 32: 3}), (b"\x05\xF0\xF0\x33", {0: 5})):
        decoded, _, failed = decode_stream(stream, 0, 2, 18, len(stream))
        want = np.zeros(36, dtype=np.int64)
        for position, value in placed.items():
            want[position] = value
        check(failed and np.array_equal(decoded.reshape(-1), want),
              f"stream error example {stream.hex()}")
    # an escape or end of filter that passes T ends the pass without an error
    for stream in (b"\x05\xF0\xF0\xF0", b"\x05\xF0\x00\x00", b"\x05\x00\x00"):
        decoded, used, failed = decode_stream(stream + b"\x11", 0, 2, 18, len(stream) + 1)
        check(not failed and used == len(stream) and decoded[0, 0] == 5,
              f"pass end past T, {stream.hex()}")
    _, _, failed = decode_stream(b"\x05", 0, 2, 18, 0)
    check(failed, "W_BYTES of 0")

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
            held = [layer.dead is not None and len(layer.dead) == layer.out_ch
                    for layer in model.layers]
            check(all(s == 0 if h else s >= 16 for s, h in zip(spread[:-1], held)),
                  f"{name} activations use the INT8 range {spread}")
    # new networks: round trip and the layer rules
    originals = ("minimal", "reference", "mixed", "tail")
    for name in sorted(set(BUILDERS) - set(originals)):
        for seed in (3, 4) if name == "random" else (3,):
            model = BUILDERS[name](seed=seed)
            image = pack(model)
            back = parse(image)
            same = all(np.array_equal(a.weights, b.weights) for a, b in
                       zip(model.layers, back.layers) if a.weighted)
            check(same, f"{name} weights round trip")
            check(check_rules(image) is None, f"{name} breaks {check_rules(image)}")

    # the accumulator bound is reached in the interior
    model = acc_model(seed=3)
    outputs = forward(model, calibration_maps(np.random.default_rng(11), 1)[0], keep_acc=True)
    check(int(outputs[3][1].max()) == ACC_WORST, "acc network reaches the worst sum")
    check(int(outputs[3][0][0].max()) == 100, "acc network record offsets the worst sum")

    # one broken rule per image, at the expected layer
    expected = {"kind": ("mixed", 1), "kernel": ("mixed", 2), "channels": ("mixed", 3),
                "capacity": ("wide", 1), "level": ("conv5_s21", 3), "last_kind": ("mixed", 2),
                "last_classes": ("mixed", 5), "relu6_128": ("conv5_s21", 2),
                "relu6_255": ("conv5_s21", 3)}
    for rule in ("magic", "layers_0", "layers_33", "classes_0", "classes_17", "ly0", "lx0",
                 "image_bytes_low", "image_bytes_high"):
        expected[rule] = ("mixed", -1)
    for rule, (name, index) in expected.items():
        extra = {"bad_capacity": True} if rule == "capacity" else {}
        model = BUILDERS[name](seed=3, **extra)
        image = break_rule(model, pack(model), rule)
        check(check_rules(image) == (index, BAD_RULES[rule]),
              f"--bad {rule}: {check_rules(image)}")
        check(struct.unpack_from("<I", image, len(image) - 8)[0] == zlib.crc32(image[:-8]),
              f"--bad {rule} keeps the CRC")

    # footprints, warm-up and the streaming rules
    model = stream_ref_model(seed=3)
    check(model.foot == (144, 336) and model.warmup == 84,
          f"reference streaming network: {model.foot}, warm-up {model.warmup}")
    check(stream_long_model(seed=3).warmup == 258, "warm-up of the long network")
    check(full_footprint(reference_model(seed=3)) == (640, 640), "reference footprint")
    check(parse(pack(model)).foot == (144, 336), "footprint round trip")
    bitmaps = [layer.ring_bitmap for layer in parse(pack(model)).layers]
    check(bitmaps == [1] * 11 + [0] * 3, f"bitmap flags of the reference streaming network: {bitmaps}")
    plain = stream_ref_model(seed=3)
    allocate_rings(plain, bitmaps=False)
    check(plain.foot == (136, 321) and not any(layer.ring_bitmap for layer in plain.layers),
          f"reference streaming network without bitmaps: {plain.foot}")
    stream_expected = {"stream_lx0": -1, "foot0_769": -1, "stream_pad": 0, "stream_depth": 0,
                       "tpool_depth": 12, "ring_overlap": 2, "ring_buffer": 7, "out_buffer": 13,
                       "ring_words": 1, "ring_foot": 13, "bitmap_gapool": 11,
                       "bitmap_tpool": 12, "bitmap_words": 0}
    for rule, index in stream_expected.items():
        image = break_rule(model, pack(model), rule)
        check(check_rules(image) == (index, BAD_RULES[rule]), f"--bad {rule}: {check_rules(image)}")
    model = stream_sy4_model(seed=3)
    image = break_rule(model, pack(model), "level")
    check(check_rules(image) == (3, BAD_RULES["level"]), f"fourth stride-2 y layer: "
          f"{check_rules(image)}")
    model = mixed_model(seed=3)
    image = break_rule(model, pack(model), "tpool_full")
    check(check_rules(image) == (1, BAD_RULES["tpool_full"]), f"TPOOL in a full model: "
          f"{check_rules(image)}")
    for seed in range(5, 15):
        image = pack(stream_random_model(seed=seed))
        check(check_rules(image) is None, f"stream_random {seed} breaks {check_rules(image)}")

    # the top of the RELU6_MAX range is legal, and the packer writes nothing above it
    model = conv5_model((2, 1), seed=3)
    image = set_relu6_max(pack(model), 2, 127)
    check(check_rules(image) is None and parse(image).layers[2].relu6_max == 127,
          f"RELU6_MAX 127: {check_rules(image)}")
    model.layers[2].relu6_max = 128
    try:
        pack(model)
        check(False, "the packer wrote RELU6_MAX 128")
    except ValueError:
        pass

    # stream errors keep the layer rules, the CRC and every other layer's stream
    for name, where, kind in (("mixed", "last", "short"), ("reference", "first", "past"),
                              ("reference", "10", "mid"), ("minimal", "first", "zero"),
                              ("conv5_s21", "3", "mid"), ("tail", "1", "past"),
                              ("random", "random", "random")):
        good = BUILDERS[name](seed=3, sparsity=0.8)
        model = BUILDERS[name](seed=3, sparsity=0.8)
        image = break_stream(model, kind, where, 3)
        label = f"--bad-stream {kind} --bad-layer {where} on {name}"
        check(check_rules(image) is None, f"{label} breaks {check_rules(image)}")
        check(struct.unpack_from("<I", image, len(image) - 8)[0] == zlib.crc32(image[:-8]),
              f"{label} keeps the CRC")
        back = parse(image)
        failing = [i for i, layer in enumerate(back.layers) if layer.stream_error]
        index = failing[0] if failing else -1
        others = all(np.array_equal(a.weights, b.weights) for i, (a, b) in
                     enumerate(zip(good.layers, back.layers)) if a.weighted and i != index)
        check(len(failing) == 1 and others, f"{label}: failing layers {failing}")
        if kind in ("short", "past", "mid") and index >= 0:
            # the failing layer keeps a prefix of its weights in stream order
            kept = back.layers[index].weights.reshape(-1)
            full = good.layers[index].weights.reshape(-1)
            cut = np.flatnonzero(kept != full)
            check(cut.size == 0 or not np.any(kept[cut[0]:]),
                  f"{label}: decoded weights are not a cut-off prefix")
        outputs = forward(back, calibration_maps(np.random.default_rng(11), 1)[0])
        check(len(outputs) == index + 1, f"{label}: {len(outputs)} layers run")

    # Dead channels: the weights of the network without them, the chosen count in every
    # hidden ReLU and ReLU6 layer, and 0 from the largest accumulator the weights allow
    for name, fraction in (("reference", 0.25), ("reference", 0.5), ("minimal", 0.5),
                           ("pool", 0.3), ("stream_ref", 0.5), ("stream_fc_tpool", 0.25),
                           ("stream_fc_tpool", 0.5), ("random", 0.5)):
        plain = BUILDERS[name](seed=3)
        model = BUILDERS[name](seed=3, dead_fraction=fraction, dead_seed=9)
        label = f"{name} with {fraction} dead"
        same = all(np.array_equal(a.weights, b.weights) for a, b in
                   zip(plain.layers, model.layers) if a.weighted)
        check(same, f"{label}: weights differ from the plain network")
        back = parse(pack(model))
        for index, (layer, read) in enumerate(zip(model.layers, back.layers)):
            hidden = index < len(model.layers) - 1 and layer.clamp != CLAMP_NONE
            count = int(round(fraction * layer.out_ch)) if hidden else 0
            chosen = layer.dead if layer.dead is not None else np.zeros(0, dtype=np.int64)
            check(len(chosen) == count, f"{label} layer {index}: {len(chosen)} dead channels")
            worst = requant(-dead_bias(read), read.bias, read.mult, read.shift, read.clamp,
                            read.relu6_max)
            check(not np.any(worst[chosen]), f"{label} layer {index}: a dead channel reaches 1")
        maps = [calibration_maps(np.random.default_rng(11), 1)[0],
                np.full((BANDS, FRAMES), 127), np.full((BANDS, FRAMES), -128)]
        for feature_map in maps:
            if model.stream:
                feature_map = np.concatenate([feature_map] * 2, axis=1)
            outputs = forward(back, feature_map)
            held = np.zeros(0, dtype=np.int64)
            for (y, _), layer in zip(outputs, model.layers):
                chosen = layer.dead if layer.dead is not None else np.zeros(0, dtype=np.int64)
                held = chosen if layer.weighted else np.union1d(held, chosen)
                check(not np.any(y[held]), f"{label}: a dead channel is not 0")
    plain = pack(reference_model(seed=3))
    check(plain == pack(reference_model(seed=3, dead_fraction=0.0, dead_seed=9)),
          "a dead fraction of 0 changes the image")

    # Dead channels that follow their input: exactly half of every hidden layer is 0 on the
    # calibration frames, each depthwise layer where its input is, and nowhere else
    frames = noise_features(26)
    follow = dict(seed=3, dead_fraction=0.5, dead_seed=9, dead_follow=True, noise_frames=26)
    plain = stream_ref_model(**follow)
    for top in (3.0, None, "mixed"):
        if top == "mixed":
            built = stream_ref_model(depthwise_mixed=True, **follow)
        else:
            built = stream_ref_model(depthwise_top=top, **follow)
        shares = [layer.top_percent for layer in built.layers]
        model = parse(pack(built))
        x, previous = frames.T.reshape(1, BANDS, -1), None
        for index, layer in enumerate(model.layers[:11]):
            acc = stream_layer_acc(layer, x)
            x = requant(acc, layer.bias, layer.mult, layer.shift, layer.clamp, layer.relu6_max)
            zero = {c for c in range(layer.out_ch) if not x[c].any()}
            label = f"--dead-follow, top {top}, layer {index}"
            check(len(zero) == 32, f"{label}: {len(zero)} channels 0 everywhere")
            if layer.kind == DWCONV:
                check(zero == previous, f"{label}: dead channels differ from the input")
            if layer.kind == DWCONV and shares[index]:
                # The positive sums are the top P% but for one group of tied sums at the cut,
                # and a largest sum shared by more than P% stays above 0 whole.
                sums = acc.reshape(layer.out_ch, -1)
                most = max(1, int(round(shares[index] / 100 * sums.shape[1])))
                for c in set(range(layer.out_ch)) - zero:
                    positive = sums[c] + layer.bias[c] > 0
                    above = int(np.count_nonzero(positive))
                    ties = int(np.count_nonzero(sums[c] == sums[c].max()))
                    below = sums[c][~positive]
                    edge = int(np.count_nonzero(below == below.max())) if below.size else 0
                    check(above <= max(most, ties) and above + edge >= most,
                          f"{label} channel {c}: {above} sums above 0, want {most}")
            previous = zero

        # the option moves only the depthwise biases
        same = all(np.array_equal(a.weights, b.weights) and np.array_equal(a.dead, b.dead)
                   for a, b in zip(plain.layers, built.layers) if a.weighted)
        check(same, f"--dead-follow, top {top}: weights or dead channels differ")

    # the mixed draw: one P per depthwise block, dense and sparse blocks both present
    for seed in range(100):
        drawn = mixed_percents(5, seed)
        dense = [DENSE_TOP[0] <= p <= DENSE_TOP[1] for p in drawn]
        sparse = [SPARSE_TOP[0] <= p <= SPARSE_TOP[1] for p in drawn]
        check(all(d or s for d, s in zip(dense, sparse)) and any(dense) and any(sparse),
              f"--depthwise-mixed, dead seed {seed}: {drawn}")

    # gate tables against double precision, and the worked example of the gate stage
    ts, tt = gate_tables()
    check(list(ts[[0, 64, 328, 329]]) == [128, 187, 254, 255] and list(ts).index(255) == 329,
          "sigmoid table ends")
    check(list(tt[[0, 45, 164, 165]]) == [0, 78, 126, 127] and list(tt).index(127) == 165,
          "tanh table ends")
    k = np.arange(TABLE_DEPTH)
    check(np.array_equal(ts, np.minimum(255, np.floor(256 / (1 + np.exp(-k / 64)) + 0.5)))
          and np.array_equal(tt, np.minimum(127, np.floor(128 * np.tanh(k / 64) + 0.5))),
          "gate tables against double precision")
    check(int(sigmoid_code(table_index(np.array(-512)))) == 31
          and int(tanh_code(np.array(-45))) == -78, "negative table halves")
    got = gate_stage(np.array([256]), np.array([-512]), np.array([384]), np.array([-100]),
                     np.array([50]))
    check(list(got) == [75], f"gate stage example gives h' {list(got)}, want 75")
    extremes = gate_stage(np.array([GATE_HIGH, GATE_LOW]), np.array([GATE_LOW, GATE_HIGH]),
                          np.array([GATE_HIGH, GATE_LOW]), np.array([GATE_HIGH, GATE_LOW]),
                          np.array([-127, 127]))
    check(np.all(np.abs(extremes) <= 127), f"h' at the gate extremes {list(extremes)}")
    got = requant(np.array([5000, -5000]), np.zeros(2, np.int64), np.ones(2, np.int64),
                  np.zeros(2, np.int64), CLAMP_GATE, 0)
    check(list(got) == [GATE_HIGH, GATE_LOW], "GATE clamp")

    # INT8 dense layout: area sizes and block positions of the specification
    check(dense_bytes(FC, 64, 12, 1) == 2048 and dense_bytes(FC, 48, 130, 1) == 7680
          and dense_bytes(GRU, 64, 64, 1) == 24576, "INT8 dense area sizes")
    weights = np.random.default_rng(5).integers(-128, 128, (130, 48))
    weights[70, 5], weights[129, 47] = -128, 127
    area = encode_dense8(weights)
    check(len(area) == 7680 and area[64 * 48 + 64 * 5 + 6] == 0x80
          and area[2 * 64 * 48 + 32 * 47 + 1] == 127, "INT8 block positions")
    check(np.array_equal(decode_dense8(area, 0, 130, 48), weights), "INT8 dense round trip")

    # INT8 and GRU networks: legal, sized and allocated as specified
    model = gru_model(seed=3)
    image = pack(model)
    back = parse(image)
    check(check_rules(image) is None and model.foot == (9, 21) and model.warmup == 2
          and 29000 < len(image) <= 31000,
          f"reference GRU network: {check_rules(image)}, {model.foot}, warm-up {model.warmup},"
          f" {len(image)} bytes")
    gru = back.layers[2]
    check(gru.kind == GRU and gru.w8 and gru.clamp == CLAMP_GATE and gru.w_bytes == 24576
          and np.array_equal(gru.weights, model.layers[2].weights)
          and np.array_equal(gru.bias, model.layers[2].bias)
          and np.array_equal(gru.mult, model.layers[2].mult), "GRU round trip")
    check([layer.ring_depth for layer in back.layers] == [3, 1, 1, 2]
          and [layer.ring_buf for layer in back.layers] == [0, 1, 0, 0]
          and (back.layers[-1].out_buf, back.layers[-1].out_base) == (1, 20),
          "rings of the reference GRU network")
    frames = np.concatenate(calibration_maps(np.random.default_rng(12), 2), axis=1)
    saturated = gate_saturation(model.layers[2], forward(model, frames)[1][0])
    check(saturated < 0.01, f"{100 * saturated:.2f}% of gate values saturate")
    for units in (1, 32, 33, 63, 64):
        for inputs in (1, "max"):
            model = gru_model(seed=3, gru_i=inputs, gru_h=units)
            image = pack(model)
            check(check_rules(image) is None and len(image) <= IMAGE_MAX
                  and len(image) == image_bytes(model), f"gru_shape I {inputs} H {units}")
    try:
        gru_model(seed=3, gru_i=gru_inputs_max(3, 0.5, 12, 40) + 1, gru_h=40)
        check(False, "an oversized GRU image was built")
    except ValueError:
        pass
    for out in (12, 32, 33, 64, 200):
        image = pack(fc8_stream_model(seed=3, fc8_out=out, fc8_extreme=True))
        check(check_rules(image) is None, f"fc8_stream {out}: {check_rules(image)}")
    for name in INT8_BUILDERS:
        back = parse(pack(BUILDERS[name](seed=3, fc8_extreme=True)))
        for layer in back.layers:
            if layer.w8:
                check(all(np.count_nonzero(layer.weights == v) >= layer.out_ch // 2
                          for v in EXTREME_WEIGHTS), f"{name} extreme weights")
    check(gru_model(seed=3, dead_fraction=0.9).layers[0].dead.size == 58,
          "dead channels ahead of the GRU")

    # a fully connected layer that is not the last runs only on new steps
    rng = np.random.default_rng(3)
    layers = [stream_layer(rng, CONV, 1, 64, stride=(2, 2))]
    for _ in range(5):
        layers += [stream_layer(rng, DWCONV, 64, 64),
                   stream_layer(rng, PWCONV, 64, 64, (1, 1), clamp=CLAMP_NONE)]
    layers += [Layer(kind=GAPOOL, in_ch=64, out_ch=64), make_layer(rng, FC, 64, 64),
               Layer(kind=TPOOL, in_ch=64, out_ch=64, tpool_n=4),
               make_layer(rng, FC, 64, 12, clamp=CLAMP_NONE)]
    model = Model(layers=layers, n_classes=12, ly0=1, stream=1)
    allocate_rings(model)
    check(stream_warmup(model) == 28, f"warm-up of the FC-into-TPOOL example: "
          f"{stream_warmup(model)}")

    # one broken INT8 or GRU rule per image
    expected = {"gru_full": 2, "gru_h65": 2, "w8_conv": 0, "gru_no_w8": 2, "gate_conv": 0,
                "gru_clamp": 2, "gru_plane": 2, "gru_last": 2, "gru_ring_r1": 3,
                "gru_ring_buf": 3, "gru_area": 2, "gru_kernel": 2, "gru_wbytes": 2,
                "fc8_wbytes": 3}
    for rule, index in expected.items():
        model = gru_model(seed=3, bad_gru=rule if rule in GRU_MODEL_RULES else None)
        image = break_rule(model, pack(model), rule)
        check(check_rules(image) == (index, BAD_RULES[rule]), f"--bad {rule}: {check_rules(image)}")
    model = fc8_full_model(seed=3)
    image = break_rule(model, pack(model), "fc8_area")
    check(check_rules(image) == (12, BAD_RULES["fc8_area"]),
          f"--bad fc8_area: {check_rules(image)}")

    # decode cycles of hand-made streams: (bytes, OUT_CH, filter size, cycles)
    for data, out_ch, size, cycles in [
            (b"\x01\x00\x00\x21\x00\x00", 4, 9, 4), (b"\x01\x02\x00", 1, 9, 1),
            (b"\x01\x02\x03\x00", 1, 9, 2), (b"\x01\x01\x01\x01\x01", 1, 5, 3),
            (b"\xF0\x23\x00", 1, 25, 1), (b"\xF0\xF0\xF0\x01\x00", 1, 64, 1),
            (b"\x01\xF0\x00\x05", 2, 20, 2), (b"\x01\xF0\x05", 1, 10, 1),
            (b"\x01\xF1", 1, 4, 1), (b"\x01", 1, 9, 1), (b"\x01\x01\xF0", 4, 9, 2),
            (b"", 2, 9, 1), (b"\x05\xF0\xF3", 2, 18, 2), (b"\x81\x00\x01", 3, 9, 2)]:
        got = decode_cycles(data, 0, out_ch, size, len(data))
        check(got == cycles, f"decode cycles of {data.hex()}: {got}, want {cycles}")
    print(f"tv_pack self-test: {failures} failures")
    return failures == 0


def mutate(image, rng):
    """One random descriptor or header field set to a random value, CRC kept valid."""
    data = bytearray(image[:-8])
    # a broken header may count no descriptor, or more than the image holds
    n_layers = min(max(data[4], 1), len(data) // 32 - 1)
    pick = int(rng.integers(16))
    if pick == 0:
        data[4 + int(rng.integers(3))] = int(rng.integers(256))
    elif pick == 13:
        # STREAM, FOOT0 or FOOT1, near the values that matter
        offset = [7, 12, 14][int(rng.integers(3))]
        if offset == 7:
            data[7] ^= 1
        else:
            value = struct.unpack_from("<H", data, offset)[0] + int(rng.integers(-8, 9))
            struct.pack_into("<H", data, offset, value & 0xFFFF)
    elif pick > 13:
        # one ring field of one layer
        base = 32 * (1 + int(rng.integers(n_layers)))
        ring = unpack_ring(struct.unpack_from("<Q", data, base + 16)[0])
        name = sorted(RING_FIELDS)[int(rng.integers(len(RING_FIELDS)))]
        width = RING_FIELDS[name][1]
        ring[name] = (ring[name] + int(rng.integers(-3, 4))) % (1 << width)
        ring = ring_fields(Layer(kind=0, in_ch=1, out_ch=1, **ring))
        struct.pack_into("<Q", data, base + 16, ring)
    else:
        base = 32 * (1 + int(rng.integers(n_layers)))
        if pick < 7:
            lsb, width = [(0, 4), (4, 3), (7, 3), (10, 2), (12, 6), (18, 11)][pick - 1]
            bits = struct.unpack_from("<I", data, base)[0]
            value = int(rng.integers(1 << width))
            struct.pack_into("<I", data, base, (bits & ~(((1 << width) - 1) << lsb)) | value << lsb)
        elif pick < 9:
            data[base + 4 + pick - 7] = int(rng.integers(256))
        else:
            offset = base + 8 + 2 * int(rng.integers(3))
            value = struct.unpack_from("<H", data, offset)[0] + int(rng.integers(-64, 65))
            struct.pack_into("<H", data, offset, value & 0xFFFF)
    return bytes(data) + struct.pack("<II", zlib.crc32(bytes(data)), 0)


def crosscheck(library, paths, mutations=0):
    """Compare the C model's image checks (a shared build of tvm_eng.c) with check_rules."""
    import ctypes
    engine = ctypes.CDLL(library)
    engine.tvm_eng_parse.argtypes = [ctypes.c_void_p, ctypes.c_char_p, ctypes.c_size_t]
    engine.tvm_eng_free.argtypes = [ctypes.c_void_p]
    engine.tvm_eng_stream_layer.argtypes = [ctypes.c_void_p]
    model = ctypes.create_string_buffer(1 << 19)
    failures = streams = 0
    rng = np.random.default_rng(1)
    cases = [(path, open(path, "rb").read()) for path in paths]
    for path, image in list(cases):
        cases += [(f"{path} mutant {k}", mutate(image, rng)) for k in range(mutations)]
    for path, image in cases:
        code = engine.tvm_eng_parse(model, image, len(image))
        theirs = engine.tvm_eng_stream_layer(model)
        # the error text is the last field of the model
        message = ""
        if code:
            pattern = (rb"(layer (\d+): |last layer|magic|N_LAYERS|N_CLASSES|input level"
                       rb"|IMAGE_BYTES|descriptor table|image size|FOOT|LX0)[^\0]*")
            found = list(re.finditer(pattern, model.raw[IMAGE_MAX:]))
            message = found[-1].group(0).decode() if found else "?"
        engine.tvm_eng_free(model)
        verdict = check_rules(image)
        named = re.match(r"layer (\d+): ", message)
        named = int(named.group(1)) if named else -1
        if message.startswith("last layer"):
            named = image[4] - 1
        ours = -1
        if verdict is None:
            # a legal image runs, and both decoders must find the same first stream error
            ours = next((i for i, layer in enumerate(parse(image).layers) if layer.stream_error),
                        -1)
            agree = code == 0 and theirs == ours
            streams += ours >= 0
        else:
            agree = code == 8 and named == verdict[0]
        failures += not agree
        if agree and "mutant" in path:
            continue
        stream = f", stream error in layer {theirs} (ours {ours})" if max(theirs, ours) >= 0 else ""
        print(f"{'agree' if agree else 'DIFFER'} {path}: C model {code} ({message}), "
              f"rules {'legal' if verdict is None else verdict}{stream}")
    print(f"crosscheck: {len(cases)} images, {failures} differ, {streams} legal ones with a"
          " stream error")
    return failures == 0


def build_image(args):
    options = dict(seed=args.seed, sparsity=args.sparsity, empty_last=args.empty_last,
                   minus8=args.minus8, tail_escape=args.tail_escape)
    if args.dead_fraction:
        if not 0 <= args.dead_fraction <= 1:
            raise ValueError("--dead-fraction lies between 0 and 1")
        options.update(dead_fraction=args.dead_fraction, dead_seed=args.dead_seed)
        if args.dead_mult:
            options["dead_mult"] = True
        if args.dead_follow:
            if args.dead_mult:
                raise ValueError("--dead-follow and --dead-mult exclude each other")
            options["dead_follow"] = True
    elif args.dead_mult or args.dead_follow:
        raise ValueError("--dead-mult and --dead-follow need --dead-fraction")
    if args.depthwise_top is not None:
        if not 0 < args.depthwise_top < 100:
            raise ValueError("--depthwise-top lies between 0 and 100")
        options["depthwise_top"] = args.depthwise_top
    if args.depthwise_mixed:
        if not args.dead_follow or args.depthwise_top is not None:
            raise ValueError("--depthwise-mixed needs --dead-follow and excludes --depthwise-top")
        options["depthwise_mixed"] = True
    if args.noise_calibration is not None:
        if not args.model.startswith("stream_") or args.noise_calibration < 1:
            raise ValueError("--noise-calibration needs a streaming network and one frame")
        options["noise_frames"] = args.noise_calibration
    if args.classes is not None:
        options["classes"] = args.classes
    if args.bad == "capacity":
        if args.model != "wide":
            raise ValueError("--bad capacity needs the wide network")
        options["bad_capacity"] = True
    if args.bad in GRU_MODEL_RULES:
        if args.model not in GRU_BUILDERS:
            raise ValueError(f"--bad {args.bad} needs a GRU network")
        options["bad_gru"] = args.bad
    if args.gru_i is not None or args.gru_h is not None:
        if args.model != "gru_shape":
            raise ValueError("--gru-i and --gru-h need the gru_shape network")
        options["gru_i"] = 64 if args.gru_i is None else args.gru_i
        options["gru_h"] = 64 if args.gru_h is None else args.gru_h
    if args.fc8_out is not None:
        if args.model != "fc8_stream":
            raise ValueError("--fc8-out needs the fc8_stream network")
        options["fc8_out"] = args.fc8_out
    if args.fc8_extreme:
        if args.model not in INT8_BUILDERS:
            raise ValueError("--fc8-extreme needs a network with INT8 layers")
        options["fc8_extreme"] = True
    model = BUILDERS[args.model](**options)
    if args.no_bitmaps:
        if not model.stream:
            raise ValueError("--no-bitmaps needs a streaming network")
        allocate_rings(model, bitmaps=False)
    image = pack(model)
    if args.relu6_max is not None:
        index = next(i for i, layer in enumerate(model.layers) if layer.clamp == CLAMP_RELU6)
        image = set_relu6_max(image, index, args.relu6_max)
    if args.warmup is not None:
        if not model.stream:
            raise ValueError("--warmup needs a streaming network")
        image = set_header(image, warmup=args.warmup)
    if not args.bad and model.extra.get("bad"):
        # a network that exists to break a rule
        args.bad = model.extra["bad"]
    if args.bad:
        image = break_rule(model, image, args.bad)
    elif args.bad_stream:
        image = break_stream(model, args.bad_stream, args.bad_layer, args.seed)
    verdict = check_rules(image)
    if args.bad and (verdict is None or verdict[1] != BAD_RULES[args.bad]):
        raise ValueError(f"--bad {args.bad} gave {verdict}")
    if not args.bad and verdict is not None:
        raise ValueError(f"illegal network: layer {verdict[0]}, {verdict[1]}")
    return model, image


def show(model):
    names = ["CONV", "DWCONV", "PWCONV", "AVGPOOL", "GAPOOL", "FC", "TPOOL", "GRU"]
    clamps = ["none", "ReLU", "ReLU6", "GATE"]
    mode = f"streaming, warm-up {model.warmup} hops" if model.stream else "full recompute"
    print(f"level ({model.ly0}, {model.lx0}), {model.n_classes} classes, {mode}")
    use = buffer_use(model)
    print(f"words used: {use[0]} in buffer 0, {use[1]} in buffer 1")
    for index, layer in enumerate(model.layers):
        clamp = clamps[layer.clamp] + (f" {layer.relu6_max}" if layer.clamp == CLAMP_RELU6 else "")
        text = f"{index:2d} {names[layer.kind]:7s} {layer.in_ch:3d} -> {layer.out_ch:3d}"
        if layer.kind in (CONV, DWCONV, AVGPOOL, PWCONV):
            text += (f" {layer.kh}x{layer.kw} stride ({1 + layer.sy2},{1 + layer.sx2})"
                     f" pad ({layer.pad_y},{layer.pad_x})")
        if layer.w8:
            text += f" INT8 dense {layer.w_bytes} bytes"
        elif layer.weighted:
            text += f" sparsity {1 - np.count_nonzero(layer.weights) / layer.weights.size:.2f}"
        if layer.kind == TPOOL:
            text += f" N {layer.tpool_n}"
        held = 0 if layer.kind == GRU else int(np.count_nonzero(layer.bias <= dead_bias(layer)))
        if held and layer.clamp != CLAMP_NONE:
            text += f" {held} dead"
        if layer.stream_error:
            text += f" stream error ({layer.w_bytes} bytes)"
        if model.stream:
            text += (f" ring buffer {layer.ring_buf} word {layer.ring_base}"
                     f" {layer.ring_depth} x {layer.ring_words}")
            text += " with bitmaps" if layer.ring_bitmap else ""
        print(text + f" {clamp}")
    if model.stream:
        last = model.layers[-1]
        print(f"output word {last.out_base} of buffer {last.out_buf}")


def gru_inputs(text):
    return text if text == "max" else int(text)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    build = sub.add_parser("build", help="write a model image")
    build.add_argument("model", choices=sorted(BUILDERS))
    build.add_argument("-o", "--output", required=True)
    build.add_argument("--seed", type=int, default=1)
    build.add_argument("--sparsity", type=float, default=0.5)
    build.add_argument("--classes", type=int)
    build.add_argument("--empty-last", action="store_true")
    build.add_argument("--minus8", action="store_true")
    build.add_argument("--tail-escape", action="store_true")
    build.add_argument("--bad", choices=sorted(BAD_RULES),
                       help="break one header or layer rule, keeping the CRC valid")
    build.add_argument("--relu6-max", type=int, choices=range(256), metavar="N",
                       help="RELU6_MAX of the first ReLU6 layer, written after packing")
    build.add_argument("--warmup", type=int, choices=range(65536), metavar="N",
                       help="WARMUP of a streaming network, written after packing")
    build.add_argument("--bad-stream", choices=STREAM_KINDS + ("random",),
                       help="give one layer a weight stream error, keeping the layer rules")
    build.add_argument("--bad-layer", default="last",
                       help="layer of --bad-stream: an index, first, last or random")
    build.add_argument("--dead-fraction", type=float, default=0.0, metavar="F",
                       help="hold round(F * OUT_CH) output channels of every hidden ReLU or ReLU6"
                       " layer at 0 through their bias")
    build.add_argument("--no-bitmaps", action="store_true",
                       help="streaming rings without bitmap words, so no streaming layer skips")
    build.add_argument("--dead-seed", type=int, default=1, metavar="S",
                       help="seed of the choice of dead channels")
    build.add_argument("--dead-mult", action="store_true",
                       help="with --dead-fraction, take the dead channels from every convolution"
                       " layer that is not the network's last, whatever its clamp, and give them"
                       " MULT = 0 in the network calibrated without them")
    build.add_argument("--dead-follow", action="store_true",
                       help="with --dead-fraction, give MULT = 0 to the chosen channels of every"
                       " CONV and PWCONV layer up to the last pointwise layer and to exactly the"
                       " channels of each DWCONV layer whose input is dead, calibrating each"
                       " layer on its input with those channels at 0")
    build.add_argument("--depthwise-top", type=float, metavar="P",
                       help="bias of each live DWCONV channel such that acc + BIAS is above 0"
                       " only on the largest P%% of its calibration sums")
    build.add_argument("--depthwise-mixed", action="store_true",
                       help="with --dead-follow, --depthwise-top with a P of its own per DWCONV"
                       " layer, drawn dense (25 to 60) or sparse (2 to 5) from the dead seed")
    build.add_argument("--noise-calibration", type=int, metavar="N",
                       help="calibrate a streaming network on the first N frames of the"
                       " testbench's default PCM with +steady instead of the synthetic maps")
    build.add_argument("--gru-i", type=gru_inputs, metavar="N",
                       help="GRU inputs of gru_shape, 1 to 256, or max for the most that fit")
    build.add_argument("--gru-h", type=int, metavar="N", help="GRU hidden units of gru_shape")
    build.add_argument("--fc8-out", type=int, metavar="N",
                       help="outputs of the first INT8 FC of fc8_stream")
    build.add_argument("--fc8-extreme", action="store_true",
                       help="plant -128, 127 and four-digit weights in every INT8 layer")
    expect = sub.add_parser("expect", help="write the NumPy reference writes for one map")
    expect.add_argument("image")
    expect.add_argument("features", help="40 x 64 INT8, band-major")
    expect.add_argument("-o", "--output", required=True)
    stream_expect = sub.add_parser("stream-expect",
                                   help="write the logits of every hop of a stream of frames")
    stream_expect.add_argument("image")
    stream_expect.add_argument("frames", help="T x 40 INT8, frame-major")
    stream_expect.add_argument("--restart", type=int, default=0,
                               help="hop at which the stream restarts")
    stream_expect.add_argument("-o", "--output", required=True)
    dump_check = sub.add_parser("stream-dump-check",
                                help="check the logits of a testbench dump against the NumPy pass")
    dump_check.add_argument("dump")
    dump_check.add_argument("--streams", type=int, default=1, help="streams the dump must hold")
    terms = sub.add_parser("terms", help="print column terms per layer")
    terms.add_argument("image")
    check = sub.add_parser("check", help="print the first broken layer rule of an image")
    check.add_argument("image")
    compare = sub.add_parser("crosscheck", help="image checks of the C model against ours")
    compare.add_argument("library", help="shared build of tvm_eng.c")
    compare.add_argument("images", nargs="+")
    compare.add_argument("--mutants", type=int, default=0, help="random field changes per image")
    cycles = sub.add_parser("decode-cycles",
                            help="print the decode cycles of one pass of each layer, comma-separated")
    cycles.add_argument("image")
    describe = sub.add_parser("show", help="print the layers of an image")
    describe.add_argument("image")
    sub.add_parser("selftest")
    args = parser.parse_args()

    if args.command == "build":
        try:
            model, image = build_image(args)
        except ValueError as error:
            print(f"tv_pack build {args.model}: {error}", file=sys.stderr)
            return 1
        if args.depthwise_mixed:
            print("depthwise top percent: " + ", ".join(
                f"layer {index} {layer.top_percent}%" for index, layer in enumerate(model.layers)
                if layer.kind == DWCONV))
        with open(args.output, "wb") as handle:
            handle.write(image)
        return 0
    if args.command == "expect":
        model = parse(open(args.image, "rb").read())
        if model.stream:
            raise ValueError("a streaming image has no 40 x 64 map, see stream-expect")
        features = np.fromfile(args.features, dtype=np.int8).reshape(BANDS, FRAMES)
        write_expected(args.output, model, features)
        return 0
    if args.command == "stream-expect":
        model = parse(open(args.image, "rb").read())
        frames = np.fromfile(args.frames, dtype=np.int8).reshape(-1, BANDS)
        write_stream_expected(args.output, model, frames, args.restart)
        return 0
    if args.command == "stream-dump-check":
        return 0 if check_stream_dump(args.dump, args.streams) else 1
    if args.command == "terms":
        counts = terms_per_layer(parse(open(args.image, "rb").read()))
        for index, count in enumerate(counts):
            print(index, count)
        print("total", sum(counts))
        return 0
    if args.command == "check":
        verdict = check_rules(open(args.image, "rb").read())
        print("legal" if verdict is None else f"layer {verdict[0]}: {verdict[1]}")
        return 0
    if args.command == "crosscheck":
        return 0 if crosscheck(args.library, args.images, args.mutants) else 1
    if args.command == "show":
        show(parse(open(args.image, "rb").read()))
        return 0
    if args.command == "decode-cycles":
        print(",".join(str(c) for c in layer_decode_cycles(open(args.image, "rb").read())))
        return 0
    return 0 if selftest() else 1


if __name__ == "__main__":
    sys.exit(main())
