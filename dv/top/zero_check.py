#!/usr/bin/env python3
"""Checks of the zero-skipping tests on a testbench trace or log, with the counts of dead
channels worked out from the image itself."""

import argparse
import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "scripts"))
import tv_pack as tp  # noqa: E402

SPARSE = (tp.CONV, tp.DWCONV, tp.PWCONV)


def read_trace(path):
    """Hops in order, each with its figures, copy words and output words (bytes, byte 0
    first), and the binds as (model, hop at which it took effect)."""
    hops, binds = [], []
    with open(path) as trace:
        for line in trace:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "hop" and fields[2] == "start":
                hops.append({"hop": int(fields[1]), "skip": int(fields[4]), "copy": [],
                             "copy_at": {}, "writes": [], "write_at": []})
            elif fields[0] == "hop" and fields[2] == "end":
                values = dict(zip(fields[3::2], fields[4::2]))
                hops[-1].update({key: int(values[key]) for key in
                                 ("cycles", "terms", "all", "dropped", "decode_cycles")})
                hops[-1]["kinds"] = int(values["kinds"], 16)
            elif fields[0] == "copy":
                word = bytes.fromhex(fields[2])[::-1]
                hops[-1]["copy"].append(word)
                hops[-1]["copy_at"].setdefault(int(fields[1]), word)
            elif fields[0] == "write":
                word = bytes.fromhex(fields[3])[::-1]
                hops[-1]["writes"].append(word)
                hops[-1]["write_at"].append((int(fields[1]), int(fields[2]), word))
            elif fields[0] == "bind":
                binds.append((int(fields[1]), int(fields[3])))
    return hops, binds


def csd_length(weights):
    return np.vectorize(lambda w: len(tp.CSD[int(w)]))(weights) if weights.size else weights


def dead_outputs(layer, dead_in):
    """Output channels that are 0 whatever the live inputs hold: the bias requantizes to 0
    both with the largest and with the smallest accumulator that INT8 inputs can reach."""
    live = np.ones(layer.in_ch, dtype=bool)
    live[list(dead_in)] = False
    if layer.kind in (tp.CONV, tp.PWCONV):
        weights = np.abs(layer.weights.reshape(layer.out_ch, layer.in_ch, layer.taps))
        reach = weights[:, live, :].sum(axis=(1, 2))
    elif layer.kind == tp.DWCONV:
        reach = np.where(live, np.abs(layer.weights).sum(axis=1), 0)
    elif layer.kind == tp.FC:
        reach = np.abs(layer.weights[:, live]).sum(axis=1)
    else:
        span = {tp.AVGPOOL: layer.taps, tp.GAPOOL: tp.BANDS * tp.FRAMES, tp.TPOOL: layer.tpool_n}
        reach = np.where(live, span[layer.kind], 0)
    reach = 128 * reach.astype(np.int64)
    high, low = (tp.requant(sign * reach, layer.bias, layer.mult, layer.shift, layer.clamp,
                            layer.relu6_max) for sign in (1, -1))
    return {c for c in range(layer.out_ch) if high[c] == 0 and low[c] == 0}


def dead_channel_counts(model, input_dead, skips=None):
    """Per layer of one hop that runs every layer: passes, the weights and terms dropped for
    the channels that are dead by construction, and the terms without skipping. Only the
    convolutions whose index is in `skips` drop anything (FC always does), by default all."""
    if skips is None:
        skips = range(len(model.layers))
    rows, pitch, sub_words = tp.geometry(model)
    ly, lx = model.ly0, model.lx0
    dead = {0} if input_dead else set()
    layers = []
    for index, layer in enumerate(model.layers):
        entry = {"kind": layer.kind, "dropped": 0, "dropped_terms": 0, "terms": 0}
        if layer.kind in tp.VECTOR_KINDS:
            passes = 1
        else:
            ly, lx = ly - layer.sy2, lx - (0 if model.stream else layer.sx2)
            passes = 1 << ly if model.stream else sub_words << (ly + lx)
        if layer.kind in SPARSE:
            lengths = csd_length(layer.weights)
            entry["terms"] = passes * int(lengths.sum())
            if layer.kind == tp.DWCONV:
                on_dead = np.zeros(layer.weights.shape, dtype=bool)
                on_dead[list(dead), :] = True
            else:
                on_dead = np.zeros((layer.out_ch, layer.in_ch, layer.taps), dtype=bool)
                on_dead[:, list(dead), :] = True
                on_dead = on_dead.reshape(layer.weights.shape)
            if index in skips:
                entry["dropped"] = passes * int(np.count_nonzero(layer.weights[on_dead]))
                entry["dropped_terms"] = passes * int(lengths[on_dead].sum())
        elif layer.kind == tp.FC:
            lengths = np.maximum(csd_length(layer.weights), 0)
            live = [i for i in range(layer.in_ch) if i not in dead] or [0]
            for group in range(-(-layer.out_ch // 64)):
                per_element = np.maximum(lengths[64 * group:64 * group + 64].max(axis=0), 1)
                entry["terms"] += int(per_element.sum())
                entry["dropped_terms"] += int(per_element.sum() - per_element[live].sum())
                entry["dropped"] += layer.in_ch - len(live)
        layers.append(entry)
        dead = dead_outputs(layer, dead)
        if layer.stream_error:
            break
    return layers


def load(path):
    with open(path, "rb") as image:
        return tp.parse(image.read())


def ring_bitmaps(path):
    return [bool(layer.ring_bitmap) for layer in load(path).layers]


def stream_runs(model, step):
    """Layers that run in hop `step` of a stream. A stride-2 layer runs on its even input
    steps, every other layer when its input receives a step, and a last fully connected
    layer in every hop."""
    runs, period = [], 1
    for index, layer in enumerate(model.layers):
        if layer.kind == tp.FC and index == len(model.layers) - 1:
            runs.append(True)
            continue
        stride = 2 if layer.sx2 else 1
        runs.append(step % (period * stride) == 0)
        period *= stride
    return runs


def copy_bitmap_words(path, position):
    """Bitmap words of layer 0's ring, which the copy writes beside the frame. Position 1's
    region ends at the last word of the buffer."""
    model = load(path)
    first = model.layers[0]
    if not model.stream or not ring_bitmaps(path)[0]:
        return set()
    base = first.ring_base + (768 - model.foot[0] if position else 0)
    step = tp.step_words(model, model.ly0, 1, False)
    return {base + k * first.ring_words + step for k in range(first.ring_depth)}


def hop_bound(path, model_index, hop, binds, silent, stream_silent):
    """Weights that a hop must drop at least in one model. A streaming hop counts the layers
    that run in it, and its convolutions only where their input rings carry bitmaps."""
    model = load(path)
    if not model.stream:
        return sum(entry["dropped"] for entry in dead_channel_counts(model, silent))
    starts = [at for position, at in binds if position == model_index and at <= hop]
    if not starts:
        raise SystemExit(f"FAIL zero_check: no bind of model {model_index} before hop {hop}")
    bitmaps = ring_bitmaps(path)
    skips = [i for i, layer in enumerate(model.layers)
             if layer.kind == tp.FC or (layer.kind in SPARSE and bitmaps[i])]
    layers = dead_channel_counts(model, stream_silent, skips)
    runs = stream_runs(model, hop - max(starts))
    return sum(entry["dropped"] for entry, ran in zip(layers, runs) if ran)


def check_bound(args):
    """Every hop with skipping on drops at least the weights on dead channels."""
    images = [args.image] + [os.path.join(os.path.dirname(args.image), name + ".bin")
                             for name in args.with_image]
    hops, binds = read_trace(args.trace)
    failures = []
    checked = 0
    fc_most = sum(layer.in_ch * -(-layer.out_ch // 64) for layer in load(args.image).layers
                  if layer.kind == tp.FC)
    if args.unskipped:
        failures += check_unskipped(args.image)
    bitmap_words = set()
    for position, path in enumerate(images):
        bitmap_words |= copy_bitmap_words(path, position)
    for hop in hops:
        if "dropped" not in hop:
            failures.append(f"hop {hop['hop']} never ended")
            continue
        data = [word for at, word in hop["copy_at"].items() if at not in bitmap_words]
        silent = bool(data) and not any(any(word) for word in data)

        # a streaming layer 0 counts as dead only when every frame of the run is silent
        bound = 0
        if hop["skip"]:
            bound = sum(hop_bound(path, index, hop["hop"], binds, silent, args.silence)
                        for index, path in enumerate(images))
        if args.unskipped and hop["dropped"] > fc_most:
            failures.append(f"hop {hop['hop']}: {hop['dropped']} weights dropped, more than the "
                            f"{fc_most} that the FC layers can drop")
        exact = args.exact and hop["skip"]
        verdict = ""
        if hop["dropped"] < bound or (exact and hop["dropped"] != bound):
            verdict = "  MISSED"
            failures.append(f"hop {hop['hop']}: {hop['dropped']} weights dropped, want "
                            f"{'exactly' if exact else 'at least'} {bound}")
        if args.silence and not silent:
            failures.append(f"hop {hop['hop']}: the copied map is not all zero")
        zero_words = sum(not any(word) for word in data)
        if args.partial and not 0 < zero_words < len(data):
            failures.append(f"hop {hop['hop']}: {zero_words} of {len(data)} copied words "
                            "are zero, want some but not all")
        if args.partial and hop["skip"] and hop["dropped"] <= bound:
            failures.append(f"hop {hop['hop']}: no weight dropped beyond the dead channels")
        print(f"hop {hop['hop']}: skip {hop['skip']}, {zero_words} of {len(data)} copied "
              f"words zero, {hop['dropped']} weights dropped, {bound} on dead channels{verdict}")
        checked += hop["skip"]
    if not checked:
        failures.append("no hop ran with skipping on")
    if args.drops and not any(hop.get("dropped") for hop in hops):
        failures.append("no weight dropped in any hop")
    return failures


def check_unskipped(path):
    """The image has streaming convolutions and no ring with bitmap words."""
    model = load(path)
    if not model.stream or not any(layer.kind in SPARSE for layer in model.layers):
        return ["the image has no streaming convolution"]
    if any(ring_bitmaps(path)):
        return ["the image carries bitmap words"]
    return []


def fc_input(hop, in_ch):
    """The FC input of a hop: the word written before the FC output word."""
    if len(hop["writes"]) < 2:
        return None
    return hop["writes"][-2][:in_ch]


def check_fc_drops(hops, hop, args):
    """The FC's own dropped count. Streaming convolutions drop weights too, so at a stream
    start the count is taken from the next hop, in which the FC alone runs on the same
    vector."""
    if not args.at_binds:
        got = hop.get("dropped")
        return [] if got == args.dropped else [f"hop {hop['hop']}: {got} weights dropped, want "
                                               f"{args.dropped}"]
    after = [h for h in hops if h["hop"] == hop["hop"] + 1]
    if not after or after[0].get("kinds") != 1 << tp.FC:
        return [f"hop {hop['hop'] + 1} does not run the FC layer alone"]
    got = after[0].get("dropped")
    print(f"hop {hop['hop'] + 1}: FC alone, {got} weights dropped")
    failures = []
    if got != args.dropped:
        failures.append(f"hop {hop['hop'] + 1}: {got} weights dropped, want {args.dropped}")
    if hop.get("dropped", 0) < args.dropped:
        failures.append(f"hop {hop['hop']}: {hop.get('dropped')} weights dropped, fewer than "
                        f"{args.dropped}")
    return failures


def check_fc(args):
    """The FC input of each hop (or of the first hop of each stream) has exactly the dead
    elements asked for, and the model drops what that needs."""
    model = load(args.image)
    hops, binds = read_trace(args.trace)
    fc = model.layers[-1]
    if fc.kind != tp.FC:
        return ["the last layer is not an FC"]
    failures = []
    checked = others = 0
    for hop in hops:
        vector = fc_input(hop, fc.in_ch)
        if vector is None:
            continue
        if args.at_binds and hop["hop"] not in [at for _, at in binds]:
            others += any(vector)
            continue
        zero = [i for i, value in enumerate(vector) if value == 0]
        want = {"first": [0], "last": [fc.in_ch - 1], "all": list(range(fc.in_ch))}[args.dead]
        shown = "every element" if len(zero) == fc.in_ch else str(zero)
        print(f"hop {hop['hop']}: FC input zero at {shown}, {hop.get('dropped')} weights dropped")
        if zero != want:
            failures.append(f"hop {hop['hop']}: FC input zero at {zero}, want {want}")
        if args.dropped is not None:
            failures += check_fc_drops(hops, hop, args)
        if hop["skip"] and not hop.get("dropped"):
            failures.append(f"hop {hop['hop']}: no weight dropped")
        checked += 1
    if not checked:
        failures.append("no hop with the FC input to check")
    if args.at_binds and not others:
        failures.append("the FC input is zero in every hop, not only at the stream starts")
    return failures


def read_log(path):
    """Figures of each measured hop with the column-busy table printed after it, busy taken
    as the live terms of a layer over its window."""
    hops = []
    with open(path) as log:
        for line in log:
            found = re.match(r"hop figures: cycles (\d+) retired (\d+) live terms (\d+) "
                             r"all terms (\d+) dropped (\d+) decode cycles (\d+)", line)
            if found:
                hops.append(dict(zip(("cycles", "retired", "live", "all", "dropped", "decode"),
                                     map(int, found.groups())), busy=[]))
                continue
            # layer, kind, retired terms, live terms, decode cycles, window, busy, target
            found = re.match(r"\s+(\d+) (\w+)\s+(\d+)\s+(\d+)\s+(\d+)\s+(\d+)\s+[\d.]+%\s+\d+%",
                             line)
            if not found and hops and re.match(r"\s+\d+ \w+\s+\d+", line):
                raise SystemExit(f"FAIL zero_check: unparsed busy row: {line.rstrip()}")
            if found and hops:
                live, window = int(found[4]), int(found[6])
                busy = 100.0 * live / window if window else None
                hops[-1]["busy"].append((int(found[1]), found[2], busy))
    return hops


def check_perf(args):
    """Frame-ready to decision against max(live terms, decode cycles), and column busy of
    the layers asked for. The live terms are the C model's, which may
    not exceed the terms left once the channels dead by construction are taken out."""
    model = load(args.image)
    hops = read_log(args.log)
    if not hops:
        return ["no measured hop in the log"]
    failures = []
    hop = hops[0]
    live = hop["live"]
    layers = dead_channel_counts(model, False)
    full = sum(entry["terms"] for entry in layers)
    ceiling = sum(entry["terms"] - entry["dropped_terms"] for entry in layers) + hop["all"] - full
    print(f"live terms {live} by the model, at most {ceiling} from the dead channels of the "
          f"image, {hop['retired']} retired")
    if full > hop["all"]:
        failures.append(f"the model counts {hop['all']} terms, the image {full} in its "
                        "convolutions and FC layers")
    if live > ceiling:
        failures.append(f"the model counts {live} live terms, more than the {ceiling} that the "
                        "dead channels leave")
    figure = max(live, hop["decode"])
    limit = args.ratio * figure if args.ratio else float("inf")
    verdict = "met" if hop["cycles"] <= limit else "MISSED"
    print(f"frame-ready to decision {hop['cycles']} cycles, {hop['cycles'] / figure:.3f} x "
          f"max({live} live terms, {hop['decode']} decode cycles), target "
          f"{f'{args.ratio} x: {verdict}' if args.ratio else 'none'}")
    if verdict != "met":
        failures.append(f"{hop['cycles']} cycles, over {limit:.0f}")
    for kinds, target in ((("conv", "pwconv"), args.busy), (("dwconv",), args.busy_dw)):
        if target is None:
            continue
        rows = [row for row in hop["busy"] if row[1] in kinds]
        if not rows:
            failures.append(f"no {' or '.join(kinds)} layer in the busy table")
        for layer, kind, busy in rows:
            if busy is None:
                print(f"layer {layer} {kind}: no term retired, no busy figure")
                continue
            miss = busy < target
            print(f"layer {layer} {kind}: column busy {busy:.1f}% on live terms, target "
                  f"{target}%{'  MISSED' if miss else ''}")
            if miss:
                failures.append(f"layer {layer} {kind}: column busy {busy:.1f}%")
    if args.dead_tiles is not None:
        failures += check_dead_tiles(args, model)
    if args.second_max is not None:
        if len(hops) < 2:
            failures.append("no second measured hop")
        else:
            second = hops[1]["cycles"]
            print(f"copy and FC hop {second} cycles, target {args.second_max}")
            if second > args.second_max:
                failures.append(f"copy and FC hop of {second} cycles")
    return failures


def reference_l0_words(tile):
    """Word set of a tile of the reference network's first layer (3 x 3, stride 2, pad 1, on a
    level (1, 1) map of four ten-word sub-planes)."""
    return {w for w in (tile, tile + 9, tile + 10, tile + 19, tile + 20, tile + 29, tile + 30)
            if w < 40}


def check_dead_tiles(args, model):
    """Tiles of layer 0 whose every input word the copy wrote as zero, in the first hop of
    the trace. Such a pass drops every weight, and past tile 0 is not decoded at all. Only a
    dead tile before a live one falls inside the layer's busy window."""
    first = model.layers[0]
    shape = (first.kind, first.in_ch, first.kh, first.kw, first.sy2, first.sx2, first.pad_y,
             first.pad_x, model.ly0, model.lx0)
    if shape != (tp.CONV, 1, 3, 3, 1, 1, 1, 1, 1, 1):
        return ["the dead-tile count knows only the reference network's first layer"]
    if not args.trace:
        return ["the dead-tile count needs --trace"]
    hops, _ = read_trace(args.trace)
    if not hops or len(hops[0]["copy_at"]) < 40:
        return ["no copied map in the trace"]
    words = hops[0]["copy_at"]
    dead = [t for t in range(10) if not any(any(words[w]) for w in reference_l0_words(t))]
    inner = [t for t in dead if any(live not in dead for live in range(t + 1, 10))]
    print(f"layer 0: tiles {dead} read only zero words, {len(inner)} of them before a live tile")
    if len(inner) < args.dead_tiles:
        return [f"{len(inner)} dead tiles of layer 0 lie before a live tile, want "
                f"{args.dead_tiles}"]
    return []


def read_hop_figures(path):
    """The C model's figures of every hop that a log with the cycle trace prints, by hop. A
    hop measured again by +perf prints them twice, and the two must agree."""
    figures = {}
    with open(path) as log:
        for line in log:
            found = re.match(r"hop (\d+) model 0: (\d+) terms, (\d+) live, (\d+) without "
                             r"skipping, (\d+) weights dropped, (\d+) decode cycles", line)
            if not found:
                continue
            values = dict(zip(("terms", "live", "all", "dropped", "decode"),
                              map(int, found.groups()[1:])))
            if figures.setdefault(int(found[1]), values) != values:
                raise SystemExit(f"FAIL zero_check: two sets of figures for hop {found[1]}")
    return figures


def read_registers(path):
    """PERF_COL_BUSY and PERF_DROPPED as the testbench read them after each hop."""
    registers = {}
    with open(path) as trace:
        for line in trace:
            fields = line.split()
            if len(fields) == 6 and fields[0] == "perf":
                registers[int(fields[1])] = (int(fields[3]), int(fields[5]))
    return registers


def output_steps(model, hop):
    """Output steps that the hidden convolution layers of model 0 wrote in one hop, by layer,
    as arrays [channel, line, row]. Layer i writes into the input ring of layer i + 1."""
    rows = tp.BANDS >> model.ly0
    steps, ly = {}, model.ly0
    for index, layer in enumerate(model.layers[:-1]):
        if layer.kind in tp.VECTOR_KINDS:
            break
        ly -= layer.sy2
        ring = model.layers[index + 1]
        words = tp.step_words(model, ly, layer.out_ch, False)
        data = {}
        for buf, word, value in hop["write_at"]:
            offset = word - ring.ring_base
            if buf == ring.ring_buf and 0 <= offset < ring.ring_depth * ring.ring_words and \
                    offset % ring.ring_words < words:
                data[offset % ring.ring_words] = value
        if not data:
            continue
        if len(data) != words:
            raise SystemExit(f"FAIL zero_check: hop {hop['hop']} layer {index} wrote {len(data)} "
                             f"of the {words} words of its step")
        flat = np.frombuffer(b"".join(data[k] for k in range(words)), dtype=np.int8)
        lines = flat[:(1 << ly) * layer.out_ch * rows].reshape(1 << ly, layer.out_ch, rows)
        steps[index] = lines.transpose(1, 0, 2)
    return steps


def check_dead_channels(model, hops, fraction):
    """Exactly round(fraction x OUT_CH) outputs of every hidden layer, from layer 0 to the last
    pointwise layer, are 0 in every step that the layer wrote in the run, and no other output
    is. Each depthwise layer must be 0 on exactly the channels of its input."""
    hidden = max(i for i, layer in enumerate(model.layers) if layer.kind in SPARSE) + 1
    written = {index: [] for index in range(hidden)}
    for hop in hops:
        for index, step in output_steps(model, hop).items():
            if index < hidden:
                written[index].append(step)
    failures, previous = [], None
    for index in range(hidden):
        layer = model.layers[index]
        name = f"layer {index} {tp.KIND_NAMES[layer.kind]}"
        if not written[index]:
            failures.append(f"{name} wrote no step")
            previous = None
            continue
        steps = np.stack(written[index])
        zero = {c for c in range(layer.out_ch) if not steps[:, c].any()}
        per_step = np.mean([(~step.reshape(layer.out_ch, -1).any(axis=1)).sum() for step in steps])
        want = int(round(fraction * layer.out_ch))
        print(f"{name}: {len(zero)} of {layer.out_ch} outputs 0 in all {len(steps)} steps, "
              f"{per_step:.1f} 0 on average in a step")
        if len(zero) != want:
            failures.append(f"{name}: {len(zero)} outputs 0 in every step, want {want}")
        if layer.kind == tp.DWCONV and previous is not None and zero != previous:
            failures.append(f"{name}: outputs {sorted(zero ^ previous)} differ in deadness from "
                            "the input")
        previous = zero
    return failures


def check_hops(args):
    """Frame-ready to decision against max(live terms, decode cycles) in every hop of model
    0's stream that runs all its layers, from stream hop `first` on."""
    model = load(args.image)
    if not model.stream:
        return ["the hop check needs a streaming image"]
    hops, binds = read_trace(args.trace)
    figures = read_hop_figures(args.log)
    registers = read_registers(args.trace)
    layers = dead_channel_counts(model, False)
    full = sum(entry["terms"] for entry in layers)
    kept = sum(entry["terms"] - entry["dropped_terms"] for entry in layers)
    failures, measured = [], []
    for hop in hops:
        starts = [at for position, at in binds if position == 0 and at <= hop["hop"]]
        if not starts or "cycles" not in hop:
            continue
        step = hop["hop"] - max(starts)
        if step < args.first or not all(stream_runs(model, step)):
            continue
        number = hop["hop"]
        if number not in figures or number not in registers:
            failures.append(f"hop {number}: no model figures or register reads")
            continue
        figure = figures[number]
        col_busy, dropped = registers[number]
        live, decode = figure["live"], figure["decode"]

        # registers, and the model's own counts against the image
        if figure["terms"] != hop["terms"] or figure["dropped"] != hop["dropped"]:
            failures.append(f"hop {number}: the log and the trace give different figures")
        if col_busy != live:
            failures.append(f"hop {number}: PERF_COL_BUSY {col_busy}, want {live} live terms")
        if dropped != figure["dropped"]:
            failures.append(f"hop {number}: PERF_DROPPED {dropped}, want {figure['dropped']}")
        if full > figure["all"]:
            failures.append(f"hop {number}: the model counts {figure['all']} terms, the image "
                            f"{full}")
        ceiling = kept + figure["all"] - full
        if live > ceiling:
            failures.append(f"hop {number}: {live} live terms, more than the {ceiling} that "
                            "the dead channels leave")

        if hop["cycles"] < 0:
            failures.append(f"hop {number}: no decision")
            continue
        ratio = hop["cycles"] / max(live, decode)
        verdict = "met" if ratio <= args.ratio else "MISSED"
        print(f"stream hop {step} (hop {number}): {hop['cycles']} cycles, {ratio:.3f} x "
              f"max({live} live terms, {decode} decode cycles), target {args.ratio} x: {verdict}")
        if verdict != "met":
            failures.append(f"stream hop {step}: {hop['cycles']} cycles, over "
                            f"{args.ratio * max(live, decode):.0f}")
        measured.append((ratio, step, hop["cycles"], live, decode))
    if measured:
        ratio, step, cycles, live, decode = max(measured)
        print(f"worst: stream hop {step}, {cycles} cycles for max({live} live terms, {decode} "
              f"decode cycles), {ratio:.3f} x against {args.ratio} x")
    if len(measured) < args.hops:
        failures.append(f"{len(measured)} hops measured from stream hop {args.first} on, "
                        f"want {args.hops}")
    if args.dead_fraction is not None:
        bound = [hop for hop in hops if any(position == 0 and at <= hop["hop"]
                                            for position, at in binds)]
        failures += check_dead_channels(model, bound, args.dead_fraction)
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    bound = sub.add_parser("bound", help="dropped weights against the dead channels")
    bound.add_argument("trace")
    bound.add_argument("image")
    bound.add_argument("--exact", action="store_true")
    bound.add_argument("--silence", action="store_true", help="every copied map must be zero")
    bound.add_argument("--drops", action="store_true", help="some hop must drop weights")
    bound.add_argument("--partial", action="store_true",
                       help="some copied words must be zero, and drops go beyond dead channels")
    bound.add_argument("--with", dest="with_image", action="append", default=[],
                       help="image of model 1, from the folder of the first image")
    bound.add_argument("--unskipped", action="store_true",
                       help="an image without bitmaps, whose convolutions drop nothing")
    fc = sub.add_parser("fc", help="dead elements of the FC input")
    fc.add_argument("trace")
    fc.add_argument("image")
    fc.add_argument("--dead", choices=("first", "last", "all"), required=True)
    fc.add_argument("--at-binds", action="store_true", help="only the first hop of each stream")
    fc.add_argument("--dropped", type=int)
    perf = sub.add_parser("perf", help="hop cycles and column busy of a measured hop")
    perf.add_argument("log")
    perf.add_argument("image")
    perf.add_argument("--ratio", type=float, default=1.15, help="0 for no hop target")
    perf.add_argument("--busy", type=float)
    perf.add_argument("--second-max", type=int)
    perf.add_argument("--busy-dw", type=float, help="column busy of depthwise layers")
    perf.add_argument("--trace", help="trace of the run, for --dead-tiles")
    perf.add_argument("--dead-tiles", type=int,
                      help="layer 0 must have at least this many tiles on zero words before a "
                      "live tile")
    hops = sub.add_parser("hops", help="hop cycles of every measured hop that runs all layers")
    hops.add_argument("log")
    hops.add_argument("trace")
    hops.add_argument("image")
    hops.add_argument("--first", type=int, default=20, help="first stream hop to measure")
    hops.add_argument("--ratio", type=float, default=1.15)
    hops.add_argument("--hops", type=int, default=1, help="hops that must be measured")
    hops.add_argument("--dead-fraction", type=float, metavar="F",
                      help="every hidden layer has exactly round(F x OUT_CH) outputs that are 0 "
                      "in every step of the run, and each depthwise layer those of its input")
    args = parser.parse_args()
    failures = {"bound": check_bound, "fc": check_fc, "perf": check_perf,
                "hops": check_hops}[args.command](args)
    for failure in failures:
        print(f"FAIL zero_check {args.command}: {failure}")
    if not failures:
        print(f"PASS zero_check {args.command}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
