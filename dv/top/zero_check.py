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
    first), and the hops at which a bind took effect."""
    hops, binds = [], []
    with open(path) as trace:
        for line in trace:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "hop" and fields[2] == "start":
                hops.append({"hop": int(fields[1]), "skip": int(fields[4]), "copy": [],
                             "writes": []})
            elif fields[0] == "hop" and fields[2] == "end":
                values = dict(zip(fields[3::2], fields[4::2]))
                hops[-1].update({key: int(values[key]) for key in
                                 ("cycles", "terms", "all", "dropped", "decoded")})
            elif fields[0] == "copy":
                hops[-1]["copy"].append(bytes.fromhex(fields[2])[::-1])
            elif fields[0] == "write":
                hops[-1]["writes"].append(bytes.fromhex(fields[3])[::-1])
            elif fields[0] == "bind":
                binds.append(int(fields[3]))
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


def dead_channel_counts(model, input_dead, skipping=SPARSE):
    """Per layer of one hop that runs every layer: passes, the weights and terms dropped for
    the channels that are dead by construction, and the terms without skipping. Only the
    kinds in `skipping` drop anything (FC always does)."""
    rows, pitch, sub_words = tp.geometry(model)
    ly, lx = model.ly0, model.lx0
    dead = {0} if input_dead else set()
    layers = []
    for layer in model.layers:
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
            if layer.kind in skipping:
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


def check_bound(args):
    """Every hop with skipping on drops at least the weights on dead channels."""
    model = load(args.image)
    hops, _ = read_trace(args.trace)
    failures = []
    checked = 0
    for hop in hops:
        if "dropped" not in hop:
            failures.append(f"hop {hop['hop']} never ended")
            continue
        # streaming convolutions keep every weight, and one copied frame is not the input
        silent = bool(hop["copy"]) and not any(any(word) for word in hop["copy"])
        if model.stream:
            layers = dead_channel_counts(model, False, skipping=())
        else:
            layers = dead_channel_counts(model, silent)
        bound = sum(entry["dropped"] for entry in layers) if hop["skip"] else 0
        exact = args.exact and hop["skip"]
        verdict = ""
        if hop["dropped"] < bound or (exact and hop["dropped"] != bound):
            verdict = "  MISSED"
            failures.append(f"hop {hop['hop']}: {hop['dropped']} weights dropped, want "
                            f"{'exactly' if exact else 'at least'} {bound}")
        if args.silence and not silent:
            failures.append(f"hop {hop['hop']}: the copied map is not all zero")
        zero_words = sum(not any(word) for word in hop["copy"])
        if args.partial and not 0 < zero_words < len(hop["copy"]):
            failures.append(f"hop {hop['hop']}: {zero_words} of {len(hop['copy'])} copied words "
                            "are zero, want some but not all")
        if args.partial and hop["skip"] and hop["dropped"] <= bound:
            failures.append(f"hop {hop['hop']}: no weight dropped beyond the dead channels")
        print(f"hop {hop['hop']}: skip {hop['skip']}, {zero_words} of {len(hop['copy'])} copied "
              f"words zero, {hop['dropped']} weights dropped, {bound} on dead channels{verdict}")
        checked += hop["skip"]
    if not checked:
        failures.append("no hop ran with skipping on")
    if args.drops and not any(hop.get("dropped") for hop in hops):
        failures.append("no weight dropped in any hop")
    return failures


def fc_input(hop, in_ch):
    """The FC input of a hop: the word written before the FC output word."""
    if len(hop["writes"]) < 2:
        return None
    return hop["writes"][-2][:in_ch]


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
        if args.at_binds and hop["hop"] not in binds:
            others += any(vector)
            continue
        zero = [i for i, value in enumerate(vector) if value == 0]
        want = {"first": [0], "last": [fc.in_ch - 1], "all": list(range(fc.in_ch))}[args.dead]
        shown = "every element" if len(zero) == fc.in_ch else str(zero)
        print(f"hop {hop['hop']}: FC input zero at {shown}, {hop.get('dropped')} weights dropped")
        if zero != want:
            failures.append(f"hop {hop['hop']}: FC input zero at {zero}, want {want}")
        if args.dropped is not None and hop.get("dropped") != args.dropped:
            failures.append(f"hop {hop['hop']}: {hop.get('dropped')} weights dropped, want "
                            f"{args.dropped}")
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
                             r"all terms (\d+) dropped (\d+) decoded (\d+)", line)
            if found:
                hops.append(dict(zip(("cycles", "retired", "live", "all", "dropped", "decoded"),
                                     map(int, found.groups())), busy=[]))
                continue
            # layer, kind, retired terms, live terms, window, busy on retired terms
            found = re.match(r"\s+(\d+) (\w+)\s+(\d+)\s+(\d+)\s+(\d+)\s+[\d.]+%", line)
            if not found and hops and re.match(r"\s+\d+ \w+\s+\d+", line):
                raise SystemExit(f"FAIL zero_check: unparsed busy row: {line.rstrip()}")
            if found and hops:
                live, window = int(found[4]), int(found[5])
                busy = 100.0 * live / window if window else 0.0
                hops[-1]["busy"].append((int(found[1]), found[2], busy))
    return hops


def check_perf(args):
    """Frame-ready to decision against max(live terms, nonzero weights decoded), and column
    busy of the standard and pointwise layers. The live terms are the C model's, which may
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
    figure = max(live, hop["decoded"])
    limit = args.ratio * figure
    verdict = "met" if hop["cycles"] <= limit else "MISSED"
    print(f"frame-ready to decision {hop['cycles']} cycles, {hop['cycles'] / figure:.3f} x "
          f"max({live} live terms, {hop['decoded']} decoded), target {args.ratio} x: {verdict}")
    if verdict != "met":
        failures.append(f"{hop['cycles']} cycles, over {limit:.0f}")
    if args.busy is not None:
        rows = [row for row in hop["busy"] if row[1] in ("conv", "pwconv")]
        if not rows:
            failures.append("no standard or pointwise layer in the busy table")
        for layer, kind, busy in rows:
            miss = busy < args.busy
            print(f"layer {layer} {kind}: column busy {busy:.1f}% on live terms, target "
                  f"{args.busy}%{'  MISSED' if miss else ''}")
            if miss:
                failures.append(f"layer {layer} {kind}: column busy {busy:.1f}%")
    if args.second_max is not None:
        if len(hops) < 2:
            failures.append("no second measured hop")
        else:
            second = hops[1]["cycles"]
            print(f"copy and FC hop {second} cycles, target {args.second_max}")
            if second > args.second_max:
                failures.append(f"copy and FC hop of {second} cycles")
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
    fc = sub.add_parser("fc", help="dead elements of the FC input")
    fc.add_argument("trace")
    fc.add_argument("image")
    fc.add_argument("--dead", choices=("first", "last", "all"), required=True)
    fc.add_argument("--at-binds", action="store_true", help="only the first hop of each stream")
    fc.add_argument("--dropped", type=int)
    perf = sub.add_parser("perf", help="hop cycles and column busy of a measured hop")
    perf.add_argument("log")
    perf.add_argument("image")
    perf.add_argument("--ratio", type=float, default=1.15)
    perf.add_argument("--busy", type=float)
    perf.add_argument("--second-max", type=int)
    args = parser.parse_args()
    failures = {"bound": check_bound, "fc": check_fc, "perf": check_perf}[args.command](args)
    for failure in failures:
        print(f"FAIL zero_check {args.command}: {failure}")
    if not failures:
        print(f"PASS zero_check {args.command}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
