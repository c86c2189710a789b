#!/usr/bin/env python3
"""Detection thresholds chosen from the C model's smoothed scores of a streaming run."""
import argparse
import sys

import numpy as np

REFRACTORY_MAX = 6
STRETCH = 4
FIFO_DEPTH = 16


def read_streams(path):
    """Scores per stream, [decision][class]. A stream hop that does not follow the previous
    one starts a new stream."""
    streams, rows, last = [], [], None
    with open(path) as handle:
        for line in handle:
            fields = [int(field) for field in line.split()]
            if last is not None and fields[2] != last + 1:
                streams.append(np.array(rows))
                rows = []
            rows.append(fields[3:])
            last = fields[2]
    if rows:
        streams.append(np.array(rows))
    return streams


def hysteresis(scores, on, off, refractory):
    """Event positions, off transitions and refractory holds of one class over one stream,
    from a cleared state, as tv_det applies ON, OFF and REFRACTORY."""
    events, offs, holds = [], 0, 0
    active, count = False, 0
    for index, score in enumerate(scores):
        if count > 0:
            count -= 1
            if active and score < off:
                active, offs = False, offs + 1
            elif not active and score >= on:
                holds += 1
        elif not active and score >= on:
            active, count = True, refractory
            events.append(index)
        elif active and score < off:
            active, offs = False, offs + 1
    return events, offs, holds


def run_class(streams, cls, on, off, refractory):
    results = [hysteresis(scores[:, cls], on, off, refractory) for scores in streams]
    events = [result[0] for result in results]
    return {"events": events, "count": sum(len(positions) for positions in events),
            "refires": sum(max(len(positions) - 1, 0) for positions in events),
            "again": int(len(events) > 1 and len(events[0]) > 0 and len(events[-1]) > 0),
            "holds": sum(result[2] for result in results),
            "offs": sum(result[1] for result in results)}


def choose(streams, cls):
    """ON and OFF from levels the class reaches, and a REFRACTORY, for a class that turns on
    in both streams and again within one. Next come a refractory hold, a band of up to 2
    between OFF and ON, and then the most events."""
    values = np.concatenate([scores[:, cls] for scores in streams])
    levels = sorted(set(int(v) for v in np.percentile(values, range(5, 100, 5))))
    best, best_key = None, None
    for on in levels:
        for off in range(int(values.min()) + 1, on + 1):
            for refractory in range(REFRACTORY_MAX + 1):
                result = run_class(streams, cls, on, off, refractory)
                key = (result["again"], result["refires"] > 0, result["holds"] > 0,
                       min(on - off, 2), result["count"], -refractory)
                if best_key is None or key > best_key:
                    best, best_key = (on, off, refractory, result), key
    return best


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("scores", help="lines of hop, model, stream hop and one score per class")
    parser.add_argument("-o", "--output", required=True, help="lines of class, ON, OFF, REFRACTORY")
    parser.add_argument("--expect", help="the event line the testbench must print")
    parser.add_argument("--min-events", type=int, default=20)
    args = parser.parse_args()

    streams = read_streams(args.scores)
    if len(streams) != 2:
        print(f"event_thresholds: {len(streams)} streams in {args.scores}, want 2")
        return 1
    classes = streams[0].shape[1]
    chosen = []
    for cls in range(classes):
        values = np.concatenate([scores[:, cls] for scores in streams])
        if values.max() == values.min():
            # a class whose score never moves stays at the reset thresholds
            chosen.append((cls, 255, 0, 0, run_class(streams, cls, 255, 0, 0)))
            continue
        on, off, refractory, result = choose(streams, cls)
        chosen.append((cls, on, off, refractory, result))

    with open(args.output, "w") as handle:
        for cls, on, off, refractory, _ in chosen:
            handle.write(f"{cls} {on} {off} {refractory}\n")
    print("class  min  max   ON  OFF  REFR  events  again  off  holds")
    for cls, on, off, refractory, result in chosen:
        values = np.concatenate([scores[:, cls] for scores in streams])
        print(f"{cls:5d} {values.min():4d} {values.max():4d} {on:4d} {off:4d} {refractory:5d} "
              f"{result['count']:7d} {result['again']:6d} {result['offs']:4d} {result['holds']:6d}")

    # totals, and the most events any stretch of decisions leaves in the FIFO
    results = [item[4] for item in chosen]
    before = sum(len(result["events"][0]) for result in results)
    total = sum(result["count"] for result in results)
    cycling = sum(result["refires"] > 0 for result in results)
    again = sum(result["again"] for result in results)
    holds = sum(result["holds"] for result in results)
    crowd = 0
    for index, scores in enumerate(streams):
        marks = np.zeros(len(scores), int)
        for result in results:
            for position in result["events"][index]:
                marks[position] += 1
        crowd = max([crowd] + [int(marks[k:k + STRETCH].sum()) for k in range(len(marks))])
    print(f"{total} events, {cycling} classes on again within a stream, {again} on again after "
          f"the restart, {holds} refractory holds, at most {crowd} events in {STRETCH} decisions")
    if args.expect:
        with open(args.expect, "w") as handle:
            handle.write(f"events {total} ({before} before the restart, {total - before} after)\n")
    if total < args.min_events or cycling == 0 or again == 0 or holds == 0 or crowd > FIFO_DEPTH:
        print("event_thresholds: these scores cannot give the events the test needs")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
