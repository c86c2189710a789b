#!/usr/bin/env python3
"""Compare the traces of one run with zero-skipping on and one with it off."""

import argparse
import sys

CONV_KINDS = 0x7
DATA = ("copy", "write", "logit", "event")


def read_trace(path):
    hops, data = [], []
    with open(path) as trace:
        for number, line in enumerate(trace, 1):
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "hop" and fields[2] == "start":
                hops.append({"hop": int(fields[1]), "skip": int(fields[4]), "data": len(data)})
            elif fields[0] == "hop" and fields[2] == "end":
                values = dict(zip(fields[3::2], fields[4::2]))
                hop = hops[-1]
                if hop["hop"] != int(fields[1]):
                    sys.exit(f"{path}:{number}: hop {fields[1]} ends inside hop {hop['hop']}")
                hop["cycles"] = int(values["cycles"])
                hop["kinds"] = int(values["kinds"], 16)
                for key in ("terms", "all", "dropped", "decode_cycles"):
                    hop[key] = int(values[key])
            elif fields[0] == "perf":
                hops[-1]["perf"] = (int(fields[3]), int(fields[5]))
            elif fields[0] in DATA:
                data.append((len(hops) - 1, line.strip()))
    return hops, data


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("on")
    parser.add_argument("off")
    parser.add_argument("--cost", action="store_true",
                        help="hold the skipping run to 2%% above the other in a hop with a "
                        "convolution and to 16 cycles above in any other hop")
    parser.add_argument("--drops", action="store_true",
                        help="the skipping run must drop weights, or the comparison shows nothing")
    parser.add_argument("--no-drops", action="store_true",
                        help="no hop may have a dead input, as the cost figure needs")
    args = parser.parse_args()
    on_hops, on_data = read_trace(args.on)
    off_hops, off_data = read_trace(args.off)
    failures = []

    # same hops, each with its setting and every figure present
    if not on_hops:
        failures.append("no hop in the traces")
    if [h["hop"] for h in on_hops] != [h["hop"] for h in off_hops]:
        failures.append(f"hops differ: {[h['hop'] for h in on_hops]} and "
                        f"{[h['hop'] for h in off_hops]}")
    for name, hops, skip in (("on", on_hops, 1), ("off", off_hops, 0)):
        for hop in hops:
            if hop["skip"] != skip:
                failures.append(f"hop {hop['hop']} of the {name} run has skip {hop['skip']}")
            if "cycles" not in hop or "perf" not in hop:
                failures.append(f"hop {hop['hop']} of the {name} run never ended or was not read")
    for hop in off_hops:
        if hop.get("dropped", 0) or hop.get("terms") != hop.get("all"):
            failures.append(f"hop {hop['hop']} drops weights with skipping off")

    # every copy word, output word, logit and event alike
    if not any(line.startswith("write") for _, line in on_data):
        failures.append("no output word in the traces")
    for index, (on, off) in enumerate(zip(on_data, off_data)):
        if on[1] != off[1]:
            hop = on_hops[on[0]]["hop"] if on[0] >= 0 else "-"
            failures.append(f"hop {hop}, item {index}: '{on[1]}' with skipping on, "
                            f"'{off[1]}' with it off")
            break
    if len(on_data) != len(off_data):
        failures.append(f"{len(on_data)} items with skipping on, {len(off_data)} with it off")

    # hop cycles of both runs
    print(" hop  conv   cycles on  cycles off   change  live terms   all terms  dropped")
    for on, off in zip(on_hops, off_hops):
        if "cycles" not in on or "cycles" not in off:
            continue
        conv = bool(on["kinds"] & CONV_KINDS)
        change = on["cycles"] - off["cycles"]
        percent = 100.0 * change / off["cycles"] if off["cycles"] > 0 else float("nan")
        verdict = ""
        if args.cost:
            if on["cycles"] < 0 or off["cycles"] < 0:
                verdict = "  NOT MEASURED"
            elif conv and on["cycles"] > 1.02 * off["cycles"]:
                verdict = "  MISSED (2%)"
            elif not conv and change > 16:
                verdict = "  MISSED (16 cycles)"
            if verdict:
                failures.append(f"hop {on['hop']}: {on['cycles']} cycles with skipping on, "
                                f"{off['cycles']} with it off{verdict.lower()}")
        print(f"{on['hop']:4d}  {'yes' if conv else 'no ':3s} {on['cycles']:11d} "
              f"{off['cycles']:11d} {percent:+7.2f}% {on['terms']:11d} {on['all']:11d} "
              f"{on['dropped']:8d}{verdict}")
    if args.no_drops:
        for hop in on_hops:
            if hop.get("dropped", 0) or hop.get("terms") != hop.get("all"):
                failures.append(f"hop {hop['hop']} has a dead input, {hop.get('dropped')} weights "
                                "dropped")
    dropped = sum(hop.get("dropped", 0) for hop in on_hops)
    if args.drops and not dropped:
        failures.append("the skipping run dropped no weight")
    print(f"{len(on_hops)} hops, {len(on_data)} items compared, {dropped} weights dropped")

    for failure in failures:
        print(f"FAIL zero_compare: {failure}")
    if not failures:
        print("PASS zero_compare")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
