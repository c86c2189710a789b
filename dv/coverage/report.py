#!/usr/bin/env python3
"""Line, branch and cover-point report over the coverage data of make test."""

import argparse
import collections
import glob
import os
import re
import shutil
import subprocess
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

UNITS = [
    ("tv_reg", r"rtl/ctrl/tv_reg"),
    ("tv_dma", r"rtl/ctrl/tv_dma"),
    ("tv_pcm", r"rtl/fe/(tv_pcm|tv_hann_rom)"),
    ("tv_fft", r"rtl/fe/tv_fft"),
    ("tv_mel", r"rtl/fe/(tv_mel|tv_log2_rom)"),
    ("tv_sched", r"rtl/eng/tv_sched"),
    ("tv_loop", r"rtl/eng/tv_loop"),
    ("tv_wdec", r"rtl/eng/tv_wdec"),
    ("tv_act", r"rtl/eng/tv_act"),
    ("tv_col", r"rtl/eng/tv_col"),
    ("tv_post", r"rtl/eng/(tv_post|tv_gate_)"),
    ("tv_det", r"rtl/eng/tv_det"),
    ("common", r"rtl/common/"),
    ("tv_top", r"rtl/top/"),
]

# Checkers whose cover properties count towards the cover points
COVER_SOURCES = ("dv/sva/tv_cover_sva.sv", "dv/sva/tv_engine_sva.sv", "dv/sva/tv_loop_sva.sv",
                 "dv/sva/tv_wdec_sva.sv", "dv/sva/tv_post_sva.sv")

# Cover points of the test plan and the cover properties that count them
COVER_POINTS = [
    ("pass that is a lone end-of-pass token", ["c_lone_eop"]),
    ("first term with empty of at least one", ["c_first_empty"]),
    ("term of weight -8", ["c_minus8"]),
    ("dense term with a two-digit lane", ["c_dense_two_digit"]),
    ("escape that ends exactly at the end of a tile pass", ["c_escape_pass_end"]),
    ("every clamp mode", ["c_clamp_none", "c_clamp_relu", "c_clamp_relu6"]),
    ("ReLU6 output at RELU6_MAX", ["c_relu6_at_max"]),
    ("four AXI bursts outstanding", ["c_four_bursts"]),
    ("SLVERR beat", ["c_slverr_beat"]),
    ("load rejected before any read", ["c_load_rejected"]),
    ("full descriptor queue", ["c_push_full"]),
    ("event popped", ["c_event_popped"]),
    ("overrun frame", ["c_overrun"]),
    ("reset with each port busy",
     ["c_reset_apb_busy", "c_reset_axi_busy", "c_reset_pcm_busy", "c_reset_engine_busy"]),
    ("access in the first cycle after reset", ["c_apb_first_cycle", "c_pcm_first_cycle"]),
    ("stride-2 streaming layer resting on an odd step", ["c_stream_stride2_skip"]),
    ("streaming layer skipped after STREAM_BAD", ["c_stream_stop_skip"]),
    ("stream restart after an odd number of hops", ["c_stream_restart_odd"]),
    ("streaming layer with a dead tap", ["c_stream_dead_tap"]),
    ("TPOOL over more than one vector word", ["c_stream_tpool_words"]),
    ("bind refused by the footprint check", ["c_bind_refused"]),
    ("warm-up hop and the first decision after it", ["c_stream_warm_hop", "c_stream_warm_end"]),
    ("streaming output word that starts inside a line", ["c_stream_line_straddle"]),
    ("skipping mask with no dead channel", ["c_mask_live"]),
    ("skipping mask with every channel dead", ["c_mask_all_dead"]),
    ("dense pass with every element dead", ["c_dense_all_dead", "c_vector_all_dead"]),
    ("sparse pass that drops weights", ["c_sparse_dropped"]),
    ("mask read as soon as the builder watermark allows it", ["c_builder_watermark"]),
    ("ring bitmap word read for a streaming mask", ["c_bitmap_read"]),
    ("streaming pass with a dead channel", ["c_stream_mask_dead"]),
    ("streaming bitmap word written", ["c_post_bitmap_write"]),
    ("pair of decode steps placing two weights", ["c_pair"]),
    ("step sent alone because it ends its filter", ["c_pair_cut"]),
    ("second step discarded behind a pass end or failure", ["c_pair_discard"]),
    ("wholly dead pass left undecoded", ["c_dead_pass"]),
    ("bias-only tile-channel drained from the byte store", ["c_post_bias_byte_drain"]),
]

# Cover points that the C model counts behind the DPI scoreboard, one "model cover" line
# each in the log of every simulation
MODEL_POINTS = [
    ("GRU state pass", ["m_gru_state_pass"]),
    ("GRU gate passes", ["m_gru_r_pass", "m_gru_z_pass", "m_gru_nh_pass", "m_gru_nx_pass"]),
    ("INT8 fully connected pass", ["m_fc8_pass"]),
    ("gate value saturated at either end", ["m_gate_sat_low", "m_gate_sat_high"]),
    ("gate table address 0 and 511", ["m_gate_index_0", "m_gate_index_511"]),
    ("GRU step with every h element dead", ["m_gru_h_all_dead"]),
    ("h' at -127 and at 127", ["m_gru_out_min", "m_gru_out_max"]),
]

POINT_RE = re.compile(r"^C '(.*)' (\d+)$")
MODEL_POINT_RE = re.compile(r"^model cover: (\w+) (\d+)$")
EXCLUSION_RE = re.compile(
    r"^(?P<file>rtl/\S+):(?P<first>\d+)(-(?P<last>\d+))? "
    r"(?P<kind>line|branch|all|if|else|elsif|case|cond_then|cond_else) "
    r"\| (?P<text>.*?) \| (?P<reason>\S.*)$")


class ReportError(Exception):
    pass


def unit_of(path):
    for name, pattern in UNITS:
        if re.match(pattern, path):
            return name
    return None


def line_set(text):
    lines = set()
    for item in filter(None, text.split(",")):
        if "-" in item:
            first, last = item.split("-")
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(item))
    return lines


def read_points(path, root):
    """Points of the merged database, keyed by source position."""
    points = collections.defaultdict(int)
    lines_of = {}
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, raw in enumerate(handle, 1):
            raw = raw.rstrip("\n")
            if not raw or raw.startswith("#"):
                continue
            match = POINT_RE.match(raw)
            if not match:
                raise ReportError(f"{path}:{number}: unparsed line: {raw[:80]!r}")
            fields = {}
            for part in match.group(1).split("\001")[1:]:
                key, _, value = part.partition("\002")
                fields[key] = value
            for key in ("f", "l", "t", "o"):
                if key not in fields:
                    raise ReportError(f"{path}:{number}: point without '{key}'")
            source = fields["f"]
            if os.path.isabs(source):
                source = os.path.relpath(source, root)
            source = os.path.normpath(source)
            kind = fields["t"]
            comment = fields["o"]
            if kind == "user":
                points[("user", comment, source)] += int(match.group(2))
                continue
            key = (kind, source, int(fields["l"]), int(fields.get("n", 0)), comment)
            points[key] += int(match.group(2))
            lines_of[key] = line_set(fields.get("S", ""))
    return points, lines_of


def read_model_points(build, tests):
    """Model cover counts summed over the logs of the tests that ran."""
    counts = collections.defaultdict(int)
    for test in tests:
        path = os.path.join(build, "logs", test + ".log")
        if not os.path.exists(path):
            continue
        with open(path, encoding="utf-8", errors="replace") as handle:
            for raw in handle:
                match = MODEL_POINT_RE.match(raw.strip())
                if match:
                    counts[match.group(1)] += int(match.group(2))
    return counts


def read_exclusions(path, root):
    exclusions = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            raw = raw.rstrip("\n")
            if not raw.strip() or raw.startswith("#"):
                continue
            match = EXCLUSION_RE.match(raw)
            if not match:
                raise ReportError(f"{path}:{number}: unparsed exclusion: {raw[:80]!r}")
            source = match["file"]
            first = int(match["first"])
            last = int(match["last"] or first)
            try:
                with open(os.path.join(root, source), encoding="utf-8") as rtl:
                    text = rtl.read().split("\n")
            except OSError as error:
                raise ReportError(f"{path}:{number}: {error}") from error
            if first > len(text) or text[first - 1].strip() != match["text"].strip():
                raise ReportError(f"{path}:{number}: {source}:{first} no longer reads "
                                  f"{match['text']!r}, the exclusion is stale")
            exclusions.append((source, first, last, match["kind"], match["reason"]))
    return exclusions


def excluded(exclusions, source, line, arm=None):
    """A line when arm is None, otherwise the branch arm named by its comment."""
    for ex_source, first, last, kind, _ in exclusions:
        if ex_source != source or not first <= line <= last:
            continue
        if kind == "all" or kind == ("line" if arm is None else "branch") or kind == arm:
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, help="build folder of make test")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--known-issues", default="doc/known_issues.rst")
    parser.add_argument("--no-sim", default="", help="tests that run no simulation, comma separated")
    args = parser.parse_args()
    root = os.getcwd()
    out = os.path.join(args.build, "coverage")
    tool = shutil.which("verilator_coverage")
    if not tool:
        raise ReportError("verilator_coverage not found")

    # Data of every test that make test ran
    results = sorted(os.listdir(os.path.join(args.build, "results"))) \
        if os.path.isdir(os.path.join(args.build, "results")) else []
    if not results:
        raise ReportError(f"no test results in {args.build}/results, run make test first")
    no_sim = set(filter(None, args.no_sim.split(",")))
    files = []
    missing = []
    for test in results:
        data = sorted(glob.glob(os.path.join(out, "data", test, "*.dat")))
        empty = [name for name in data if os.path.getsize(name) == 0]
        if empty:
            raise ReportError(f"empty coverage file {empty[0]}")
        if not data and test not in no_sim:
            missing.append(test)
        files += data
    if missing:
        raise ReportError("no coverage data from " + ", ".join(missing))

    # Merge, and keep annotated sources for reading the misses
    merged = os.path.join(out, "merged.dat")
    subprocess.run([tool, "--write", merged] + files, check=True, stdout=subprocess.DEVNULL)
    subprocess.run([tool, "--write-info", os.path.join(out, "merged.info"), merged],
                   check=True, stdout=subprocess.DEVNULL)
    annotated = os.path.join(out, "annotated")
    shutil.rmtree(annotated, ignore_errors=True)
    subprocess.run([tool, "--annotate", annotated, "--annotate-min", "1", merged],
                   check=True, stdout=subprocess.DEVNULL)

    points, lines_of = read_points(merged, root)
    exclusions = read_exclusions(args.exclusions, root)

    # Lines and branches of the RTL
    line_hits = {}
    branches = {}
    for key, count in points.items():
        if key[0] == "user":
            continue
        kind, source, line, _, comment = key
        if not source.startswith("rtl/"):
            continue
        if kind not in ("line", "branch"):
            raise ReportError(f"unknown coverage type {kind} at {source}:{line}")
        for covered in lines_of[key]:
            line_hits[(source, covered)] = max(line_hits.get((source, covered), 0), count)
        if kind == "branch" or comment != "block":
            branches[key] = count

    stats = collections.defaultdict(lambda: [0, 0, 0, 0, 0, 0])
    misses = collections.defaultdict(list)
    unknown = set()
    for (source, line), count in line_hits.items():
        unit = unit_of(source)
        if unit is None:
            unknown.add(source)
            continue
        if excluded(exclusions, source, line):
            stats[unit][4] += 1
            continue
        stats[unit][1] += 1
        if count:
            stats[unit][0] += 1
        else:
            misses[source].append((line, "line"))
    for (kind, source, line, column, comment), count in branches.items():
        unit = unit_of(source)
        if unit is None:
            unknown.add(source)
            continue
        if excluded(exclusions, source, line, comment):
            stats[unit][5] += 1
            continue
        stats[unit][3] += 1
        if count:
            stats[unit][2] += 1
        else:
            misses[source].append((line, comment))
    if unknown:
        raise ReportError("RTL files in no unit: " + ", ".join(sorted(unknown)))

    # Cover points
    cover_counts = collections.defaultdict(int)
    for key, count in points.items():
        if key[0] == "user" and key[2] in COVER_SOURCES:
            cover_counts[key[1]] += count

    with open(args.known_issues, encoding="utf-8") as handle:
        known = handle.read()

    report = []
    report.append(f"Coverage of the RTL over {len(files)} simulation runs of {len(results)} tests")
    report.append("")
    report.append(f"{'unit':10} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6} {'excluded':>9}")
    total = [0, 0, 0, 0, 0, 0]
    failures = []
    for unit, _ in UNITS:
        row = stats.get(unit)
        if row is None:
            # tv_top holds only wiring, so it may have no points at all
            if unit != "tv_top":
                failures.append(f"no coverage points for {unit}")
            report.append(f"{unit:10} {'no coverage points':>15}")
            continue
        total = [a + b for a, b in zip(total, row)]
        line_pct = percent(row[0], row[1])
        branch_pct = percent(row[2], row[3])
        mark = ""
        if line_pct < LINE_TARGET or branch_pct < BRANCH_TARGET:
            mark = " below target"
            if f"``coverage_{unit}``" not in known:
                failures.append(f"{unit} is below target and not listed as coverage_{unit} "
                                f"in {args.known_issues}")
        report.append(f"{unit:10} {row[0]:>7}/{row[1]:<7} {line_pct:6.1f} {row[2]:>7}/{row[3]:<7} "
                      f"{branch_pct:6.1f} {row[4] + row[5]:>9}{mark}")
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    report.append(f"{'design':10} {total[0]:>7}/{total[1]:<7} {line_pct:6.1f} {total[2]:>7}/{total[3]:<7} "
                  f"{branch_pct:6.1f} {total[4] + total[5]:>9}")
    if line_pct < LINE_TARGET:
        failures.append(f"line coverage {line_pct:.1f}% is below {LINE_TARGET:.0f}%")
    if branch_pct < BRANCH_TARGET:
        failures.append(f"branch coverage {branch_pct:.1f}% is below {BRANCH_TARGET:.0f}%")

    report.append("")
    report.append("Cover points")
    for description, names in COVER_POINTS:
        counts = []
        for name in names:
            if name not in cover_counts:
                failures.append(f"cover property {name} is not in the coverage data")
                counts.append(f"{name} missing")
                continue
            counts.append(f"{name} {cover_counts[name]}")
            if cover_counts[name] == 0:
                failures.append(f"cover point never reached: {description} ({name})")
        report.append(f"  {description}: " + ", ".join(counts))
    model_counts = read_model_points(args.build, results)
    for description, names in MODEL_POINTS:
        counts = []
        for name in names:
            if name not in model_counts:
                failures.append(f"model cover point {name} is in no test log")
                counts.append(f"{name} missing")
                continue
            counts.append(f"{name} {model_counts[name]}")
            if model_counts[name] == 0:
                failures.append(f"cover point never reached: {description} ({name})")
        report.append(f"  {description}: " + ", ".join(counts))

    # RTL files that no simulation compiled
    simulated = {source for source, _ in line_hits}
    idle = sorted(path for path in glob.glob("rtl/**/*.v", recursive=True) if path not in simulated)
    if idle:
        report.append("")
        report.append("RTL files without coverage points: " + ", ".join(idle))

    with open(os.path.join(out, "uncovered.txt"), "w", encoding="utf-8") as handle:
        for source in sorted(misses):
            with open(source, encoding="utf-8") as rtl:
                text = rtl.read().split("\n")
            for line, what in sorted(set(misses[source])):
                handle.write(f"{source}:{line} {what:9} {text[line - 1].strip()}\n")

    report.append("")
    report.append(f"Uncovered lines and branches: {out}/uncovered.txt, annotated sources: {annotated}")
    for failure in failures:
        report.append(f"coverage: FAIL {failure}")
    report.append("coverage: " + ("FAIL" if failures else "PASS"))
    text = "\n".join(report) + "\n"
    with open(os.path.join(out, "report.txt"), "w", encoding="utf-8") as handle:
        handle.write(text)
    sys.stdout.write(text)
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, subprocess.CalledProcessError, OSError) as error:
        print(f"coverage: FAIL {error}")
        sys.exit(1)
