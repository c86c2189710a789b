#!/usr/bin/env python3
"""Cycle figures of GRU and INT8 fully connected layers from a testbench run with +cycles."""

import argparse
import bisect
import math
import os
import re
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "scripts"))
import tv_pack as tp  # noqa: E402

HEADER = re.compile(r"^hop (\d+) model (\d+): (\d+) terms, (\d+) live")
ROW = re.compile(r"^\s+(\d+) (\S+)\s+(\d+)\s+(\d+)\s+(\d+)\s+(-?\d+)\s+([\d.]+)%")


def read_cycles(path):
    """Hops in order, each with its start, end, retire cycles, writes, decisions and overruns."""
    hops, retires, writes, decisions = [], [], [], []
    with open(path) as trace:
        for line in trace:
            fields = line.split()
            if not fields:
                continue
            tag, values = fields[0], [int(v) for v in fields[1:]]
            if tag == "h":
                hops.append({"hop": values[1], "start": values[0], "end": None})
            elif tag == "e":
                hops[-1]["end"] = values[0]
            elif tag == "r":
                retires.extend(range(values[0], values[0] + values[1]))
            elif tag == "w":
                writes.append(values[0])
            elif tag == "d":
                decisions.append(values[0])
    retires.sort()
    writes.sort()
    for hop in hops:
        end = hop["end"] if hop["end"] is not None else math.inf
        for key, cycles in (("retires", retires), ("writes", writes), ("decisions", decisions)):
            hop[key] = cycles[bisect.bisect_left(cycles, hop["start"]):
                              bisect.bisect_right(cycles, end)]
    return hops


def read_busy(path):
    """Busy tables of the log by (hop, model), in run order within each hop."""
    tables, current = {}, None
    with open(path) as log:
        for line in log:
            match = HEADER.match(line)
            if match:
                key = (int(match[1]), int(match[2]))
                current = None if key in tables else key
                if current:
                    tables[current] = []
                continue
            match = ROW.match(line)
            if match and current:
                tables[current].append({"layer": int(match[1]), "retired": int(match[3]),
                                        "live": int(match[4])})
            elif not line.startswith("  layer kind"):
                current = None
    return tables


def attribute(hop, tables, models):
    """Splits the hop's retires over the layers of its runs in order, as the C model counts
    them, and finds each layer's last write before the next layer's first term."""
    rows = []
    for model in sorted(m for (h, m) in tables if h == hop["hop"]):
        for row in tables[(hop["hop"], model)]:
            rows.append(dict(row, model=model, spec=models[model].layers[row["layer"]]))
    retires = hop["retires"]
    index = 0
    for row in rows:
        row["cycles"] = retires[index:index + row["retired"]]
        index += row["retired"]
    if index != len(retires):
        return None, f"hop {hop['hop']}: {len(retires)} retires, the C model counts {index}"
    rows = [row for row in rows if row["cycles"]]
    for k, row in enumerate(rows):
        first, last = row["cycles"][0], row["cycles"][-1]
        bound = rows[k + 1]["cycles"][0] if k + 1 < len(rows) else math.inf
        mine = [c for c in hop["writes"] if first <= c < bound]
        row.update(first=first, last=last, writes=len(mine), last_write=mine[-1] if mine else None)
    return rows, None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("log")
    parser.add_argument("cycles")
    parser.add_argument("--image", action="append", default=[], metavar="MODEL=PATH")
    parser.add_argument("--gru-budget", choices=("elements", "live"),
                        help="GRU layer from first term to h' write within 1.10 x 4 x its "
                        "elements + 100, or 1.10 x its live terms + 100")
    parser.add_argument("--gru-busy", type=float, help="column busy of a GRU layer, percent")
    parser.add_argument("--gru-sparse", type=int,
                        help="at least one GRU step must retire at most this many terms")
    parser.add_argument("--fc-budget", action="store_true",
                        help="INT8 FC from first term to last write within 4 x elements x "
                        "groups + 60")
    parser.add_argument("--hop-max", type=int,
                        help="frame-ready to decision in hops that run a GRU layer")
    parser.add_argument("--min-gru", type=int, default=0)
    parser.add_argument("--min-fc", type=int, default=0)
    args = parser.parse_args()

    models = {}
    for item in args.image:
        model, path = item.split("=", 1)
        with open(path, "rb") as image:
            models[int(model)] = tp.parse(image.read())
    hops = read_cycles(args.cycles)
    tables = read_busy(args.log)
    failures = []
    grus, fcs, hop_figures = [], [], []
    if not hops:
        failures.append("no hop in the cycle trace")

    for hop in hops:
        if hop["end"] is None:
            continue
        rows, problem = attribute(hop, tables, models)
        if problem:
            failures.append(problem)
            continue
        ran_gru = False
        for row in rows:
            spec = row["spec"]
            dense8 = spec.kind == tp.GRU or (spec.kind == tp.FC and spec.w8)
            if dense8 and row["retired"] != row["live"]:
                failures.append(f"hop {hop['hop']} layer {row['layer']}: {row['retired']} terms "
                                f"retired, the C model has {row['live']} live")
            if spec.kind == tp.GRU:
                ran_gru = True
                elements = 3 * (spec.in_ch + spec.out_ch)
                if args.gru_budget == "elements":
                    budget = 1.10 * 4 * elements + 100
                else:
                    budget = 1.10 * row["live"] + 100
                cycles = (row["last_write"] - row["first"] + 1) if row["last_write"] else None
                busy = 100.0 * row["retired"] / (row["last"] - row["first"] + 1)
                grus.append((hop["hop"], row["model"], cycles, budget, busy, row["live"]))
                if row["writes"] != 1:
                    failures.append(f"hop {hop['hop']}: GRU layer {row['layer']} made "
                                    f"{row['writes']} writes, want its one h' word")
            elif spec.kind == tp.FC and spec.w8:
                groups = -(-spec.out_ch // 64)
                budget = 4 * spec.in_ch * groups + 60
                cycles = (row["last_write"] - row["first"] + 1) if row["last_write"] else None
                fcs.append((hop["hop"], row["model"], row["layer"], cycles, budget))
        if ran_gru and hop["decisions"]:
            hop_figures.append((hop["hop"], hop["decisions"][-1] - hop["start"]))

    # GRU layer cycles and column busy
    if len(grus) < args.min_gru:
        failures.append(f"{len(grus)} GRU steps measured, want at least {args.min_gru}")
    if grus and args.gru_budget:
        missing = [g for g in grus if g[2] is None]
        if missing:
            failures.append(f"hop {missing[0][0]}: GRU layer without an h' write")
        timed = [g for g in grus if g[2] is not None]
        worst = max(timed, key=lambda g: g[2] - g[3]) if timed else None
        if worst:
            verdict = "pass" if worst[2] <= worst[3] else "fail"
            print(f"GRU layer, first term to h' write: worst {worst[2]} cycles in hop {worst[0]} "
                  f"(model {worst[1]}, {worst[5]} live terms), target {worst[3]:.0f} "
                  f"({args.gru_budget}), {verdict}, over {len(timed)} steps")
            if verdict == "fail":
                failures.append(f"GRU layer took {worst[2]} cycles in hop {worst[0]}, over "
                                f"{worst[3]:.0f}")
    if grus and args.gru_busy is not None:
        worst = min(grus, key=lambda g: g[4])
        verdict = "pass" if worst[4] >= args.gru_busy else "fail"
        print(f"GRU layer, column busy first to last term: lowest {worst[4]:.1f}% in hop "
              f"{worst[0]}, target {args.gru_busy:.0f}%, {verdict}")
        if verdict == "fail":
            failures.append(f"GRU layer busy {worst[4]:.1f}% in hop {worst[0]}")
    if grus and args.gru_sparse is not None:
        fewest = min(grus, key=lambda g: g[5])
        print(f"GRU step with the fewest live terms: {fewest[5]} in hop {fewest[0]}")
        if fewest[5] > args.gru_sparse:
            failures.append(f"no GRU step with at most {args.gru_sparse} live terms, so the "
                            "short passes never ran")

    # INT8 fully connected layers
    if len(fcs) < args.min_fc:
        failures.append(f"{len(fcs)} INT8 FC passes measured, want at least {args.min_fc}")
    if fcs and args.fc_budget:
        missing = [f for f in fcs if f[3] is None]
        if missing:
            failures.append(f"hop {missing[0][0]}: INT8 FC layer {missing[0][2]} without a write")
        timed = [f for f in fcs if f[3] is not None]
        for layer in sorted({(f[1], f[2]) for f in timed}):
            own = [f for f in timed if (f[1], f[2]) == layer]
            worst = max(own, key=lambda f: f[3] - f[4])
            verdict = "pass" if worst[3] <= worst[4] else "fail"
            print(f"INT8 FC model {layer[0]} layer {layer[1]}, first term to last write: worst "
                  f"{worst[3]} cycles in hop {worst[0]}, target {worst[4]}, {verdict}, over "
                  f"{len(own)} hops")
            if verdict == "fail":
                failures.append(f"INT8 FC layer {layer[1]} took {worst[3]} cycles in hop "
                                f"{worst[0]}, over {worst[4]}")

    # frame-ready to decision
    if args.hop_max is not None:
        if not hop_figures:
            failures.append("no hop ran a GRU layer to a decision")
        else:
            worst = max(hop_figures, key=lambda h: h[1])
            verdict = "pass" if worst[1] <= args.hop_max else "fail"
            print(f"hop with a GRU step, frame-ready to decision: worst {worst[1]} cycles in hop "
                  f"{worst[0]}, target {args.hop_max}, {verdict}, over {len(hop_figures)} hops")
            if verdict == "fail":
                failures.append(f"hop {worst[0]} took {worst[1]} cycles to its decision")

    for failure in failures:
        print(f"FAIL gru_check: {failure}")
    if failures:
        sys.exit(1)
    print("PASS gru_check")


if __name__ == "__main__":
    main()
