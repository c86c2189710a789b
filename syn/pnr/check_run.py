#!/usr/bin/env python3
"""Check one layout run: check_run.py RUN LOG_DIR REPORT_DIR CHECK_DIR."""

import json
import re
import sys
from pathlib import Path

run, log_dir, report_dir, check_dir = sys.argv[1], *map(Path, sys.argv[2:5])
misses = []


def metrics(name):
    path = log_dir / name
    if not path.is_file():
        misses.append(f"{path} missing")
        return {}
    return json.loads(path.read_text())


def metric(table, key, file_name):
    if key not in table:
        misses.append(f"{key} missing from {file_name}")
        return None
    return table[key]


# Timing at both corners
timing = {}
for corner in ("wc", "bc"):
    path = check_dir / f"{run}_{corner}.txt"
    if not path.is_file():
        misses.append(f"{path} missing")
        continue
    values = dict(line.split() for line in path.read_text().splitlines() if line.strip())
    for key in ("setup_ws", "setup_tns", "setup_violations", "hold_ws", "hold_tns",
                "hold_violations", "unrouted_nets"):
        try:
            timing[corner, key] = float(values[key])
        except (KeyError, ValueError):
            misses.append(f"{corner}: {key} missing or unreadable in {path}")
    for check in ("setup", "hold"):
        if timing.get((corner, f"{check}_ws"), 0.0) < 0.0:
            misses.append(f"{corner}: {check} slack {timing[corner, f'{check}_ws']} ps")
        if timing.get((corner, f"{check}_violations"), 0.0) > 0:
            misses.append(f"{corner}: {timing[corner, f'{check}_violations']:.0f} {check} "
                          "endpoints fail")
    if timing.get((corner, "unrouted_nets"), 0.0) > 0:
        misses.append(f"{timing[corner, 'unrouted_nets']:.0f} unrouted nets")

# Router DRC count, and the flow must have reached its final report
route = metrics("5_2_route.json")
drc = metric(route, "detailedroute__route__drc_errors", "5_2_route.json")
if drc is None or drc > 0:
    misses.append(f"router DRC violations: {drc}")
final = metrics("6_report.json")
instances = metric(final, "finish__design__instance__count__stdcell", "6_report.json")
area = metric(final, "finish__design__instance__area", "6_report.json")
utilisation = metric(final, "finish__design__instance__utilization", "6_report.json")

# Synthesized cells, runtime and peak memory, for the record
cells = None
stat = report_dir / "synth_stat.txt"
if stat.is_file():
    found = re.search(r"^\s*(\d+)\s+\S+\s+cells$", stat.read_text(), re.M)
    cells = int(found.group(1)) if found else None
seconds = 0.0
peak_mb = 0.0
steps = []
for log in sorted(log_dir.glob("*.log")):
    for found in re.finditer(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*"
                             r"Peak memory: (\d+)KB", log.read_text(errors="replace")):
        hours, minutes, secs, peak = found.groups()
        step_seconds = int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
        seconds += step_seconds
        peak_mb = max(peak_mb, int(peak) / 1024)
        steps.append(f"{log.stem} {step_seconds / 60:.1f} min {int(peak) / 1024 / 1024:.2f} GB\n")
(check_dir / f"{run}_steps.txt").write_text("".join(steps))


def figure(corner, key, spec="{:.0f}"):
    value = timing.get((corner, key))
    return "-" if value is None else spec.format(value)


fields = [
    run,
    f"cells {cells if cells is not None else '-'}",
    f"instances {instances if instances is not None else '-'}",
    f"area_um2 {area:.0f}" if area is not None else "area_um2 -",
    f"util {utilisation * 100:.0f}%" if utilisation is not None else "util -",
]
for corner in ("wc", "bc"):
    fields.append(f"{corner} setup {figure(corner, 'setup_ws')}/{figure(corner, 'setup_tns')}"
                  f" hold {figure(corner, 'hold_ws')}/{figure(corner, 'hold_tns')}")
fields += [f"drc {drc if drc is not None else '-'}", f"runtime_min {seconds / 60:.0f}",
           f"peak_gb {peak_mb / 1024:.1f}"]
verdict = "FAIL" if misses else "PASS"
line = f"{verdict} " + ", ".join(fields)
(check_dir / f"{run}.result").write_text(line + "\n" + "".join(f"  {m}\n" for m in misses))
print(line)
for miss in misses:
    print(f"  {miss}")
sys.exit(1 if misses else 0)
