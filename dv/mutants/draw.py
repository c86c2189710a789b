#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table."""

import argparse
import csv
import fnmatch
import os
import re
import subprocess
import sys

SEED = "tarvisio-kws-mutants"
UNIT_DIRS = ["rtl/ctrl", "rtl/fe", "rtl/eng", "rtl/common"]

# A line is control logic when one of its identifiers contains one of these
CONTROL_WORDS = ("state", "ptr", "count", "valid", "ready", "busy", "done")

# Unit test for each file prefix
TARGETS = [
    ("tv_reg", "test-reg"),
    ("tv_dma", "test-dma"),
    ("tv_pcm", "test-pcm"),
    ("tv_fft", "test-fft"),
    ("tv_mel", "test-mel"),
    ("tv_act", "test-act"),
    ("tv_col", "test-colpost"),
    ("tv_post", "test-colpost"),
    ("tv_loop", "test-loop"),
    ("tv_wdec", "test-wdec"),
    ("tv_sched", "test-sched"),
    ("tv_det", "test-det"),
    ("tv_fifo", "test-common"),
    ("tv_ram_", "test-common"),
]
TOP_TARGET = "test-top-minimal"

COLUMNS = ["id", "class", "file", "line", "operator", "old", "new", "target", "result"]

DECLARATION = re.compile(
    r"^\s*(input|output|inout|wire|reg|integer|genvar|module|"
    r"endmodule|function|endfunction|task|endtask)\b"
)
PARAMETER = re.compile(r"^\s*(localparam|parameter)\b")
REPLICATION = re.compile(r"\{\s*(\([^{}]*\)|\w+)\s*\{")
IDENT = re.compile(r"\b[A-Za-z_][A-Za-z0-9_$]*\b")
SIZED = re.compile(r"(?<![\w'])(\d+)'([sS]?)([bdhBDH])([0-9a-fA-F]+)\b")
DECIMAL = re.compile(r"(?<![\w'$.\[:])(\d+)(?![\w'.\]:{])")
INDEX = re.compile(r"(?<=[\w\]])\[(\d+)\]")
NONBLOCKING = re.compile(r"^(\s*)([A-Za-z_][\w]*(?:\[[^\]]+\])?)\s*<=\s*(.+);\s*$")
CONSTANT = re.compile(r"^(\d+'[sS]?[bdhBDH][0-9a-fA-F_]+|\d+|'[01]|\{[^{}]*\{\d+'[bB][01]\}\}|[A-Z][A-Z0-9_]*)$")


def shuf(items, source):
    """Order items with GNU shuf and a fixed random source."""
    text = "".join(item + "\n" for item in items)
    result = subprocess.run(
        ["bash", "-c", 'shuf --random-source=<(yes "$0")', source],
        input=text, capture_output=True, text=True, check=True,
    )
    return result.stdout.splitlines()


def git(*command):
    return subprocess.run(["git", *command], capture_output=True, text=True,
                          check=True).stdout


def generated(lines):
    return "generated" in "\n".join(lines[:5]).lower()


def code_part(line):
    """Text before a line comment, or None for lines we do not touch."""
    if "/*" in line or "*/" in line or '"' in line:
        return None
    return line.split("//", 1)[0].rstrip()


def reset_values(lines):
    """Right-hand sides assigned under if (!rst_n), by left-hand side."""
    values = {}
    depth = 0
    for line in lines:
        code = code_part(line) or ""
        if depth == 0 and re.search(r"\bif\s*\(\s*!\s*rst_n\s*\)\s*begin\b", code):
            depth = 1
            continue
        if depth:
            match = NONBLOCKING.match(code)
            if match and CONSTANT.match(match.group(3).strip()):
                values.setdefault(match.group(2), match.group(3).strip())
            depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
    return values


def replace(line, start, end, text):
    return line[:start] + text + line[end:]


def change_constant(digits, base, size):
    """The value one up, or one down where one up does not fit."""
    radix = {"b": 2, "d": 10, "h": 16}[base.lower()]
    value = int(digits, radix)
    new = value + 1
    if size is not None and new >= (1 << size):
        new = value - 1
    if new < 0:
        return None
    if radix == 2:
        return format(new, "b").zfill(len(digits))
    if radix == 16:
        return format(new, "x").zfill(len(digits))
    return str(new)


def mask_replication(code):
    """Blank out replication counts, where a change only moves a width."""
    return REPLICATION.sub(lambda match: " " * (len(match.group(0)) - 1) + "{", code)


def mutations(line, code, resets):
    """Every (operator, new line) the fixed operator list allows on one line."""
    found = []
    code = mask_replication(code)

    def each(pattern, operator, text):
        for match in re.finditer(pattern, code):
            found.append((operator, replace(line, match.start(), match.end(), text)))

    each(r"==", "== to !=", "!=")
    each(r"!=", "!= to ==", "==")
    each(r"(?<![<])<(?![<=])", "< to <=", "<=")
    each(r"(?<![>\-=])>(?![>=])", "> to >=", ">=")
    each(r"(?<![>])>=", ">= to >", ">")
    each(r" \+ ", "+ to -", " - ")
    each(r" - ", "- to +", " + ")
    each(r" & ", "& to |", " | ")
    each(r" \| ", "| to &", " & ")
    each(r" && ", "&& to ||", " || ")
    each(r" \|\| ", "|| to &&", " && ")

    # Constants changed by one, outside selects and replication counts
    for match in SIZED.finditer(code):
        digits = match.group(4)
        new = change_constant(digits, match.group(3), int(match.group(1)))
        if new is not None:
            found.append(("constant by one", replace(line, match.start(4), match.end(4), new)))
    for match in DECIMAL.finditer(code):
        if code[max(0, match.start() - 1)] == "'" or code[match.end():match.end() + 1] == "'":
            continue
        new = str(int(match.group(1)) + 1)
        found.append(("constant by one", replace(line, match.start(1), match.end(1), new)))

    # Bit index changed by one
    for match in INDEX.finditer(code):
        index = int(match.group(1))
        new = str(index - 1 if index > 0 else index + 1)
        found.append(("bit index", replace(line, match.start(1), match.end(1), new)))

    # Condition negated
    match = re.search(r"\bif\s*\(", code)
    if match:
        depth = 0
        for position in range(match.end() - 1, len(code)):
            if code[position] == "(":
                depth += 1
            elif code[position] == ")":
                depth -= 1
                if depth == 0:
                    condition = code[match.end():position]
                    found.append(("condition negated",
                                  replace(line, match.end(), position, "!(" + condition + ")")))
                    break

    # Right-hand side replaced by the reset value
    match = NONBLOCKING.match(code)
    if match and match.group(2) in resets:
        value = resets[match.group(2)]
        if match.group(3).strip() != value:
            found.append(("reset value", replace(line, match.start(3), match.end(3), value)))

    return [(operator, new) for operator, new in found if new != line]


def control(code):
    return any(word in name.lower() for name in IDENT.findall(code) for word in CONTROL_WORDS)


def target_for(path, overrides=()):
    for pattern, target in overrides:
        if fnmatch.fnmatch(path, pattern):
            return target
    name = os.path.basename(path)
    for prefix, target in TARGETS:
        if name.startswith(prefix):
            return target
    return TOP_TARGET


def candidates(commit):
    """Candidate lines of one commit by class, each with its list of faults."""
    pools = {"control": {}, "data": {}}
    for path in sorted(git("ls-tree", "-r", "--name-only", commit, "--", *UNIT_DIRS).split()):
        if not path.endswith(".v"):
            continue
        lines = git("show", f"{commit}:{path}").splitlines()
        if generated(lines):
            continue
        resets = reset_values(lines)
        macro_branch = False
        for number, line in enumerate(lines):
            stripped = line.strip()
            # Only the simulation branch of `ifdef TV_ASAP7_MACROS is built by the tests
            if stripped.startswith("`ifdef TV_ASAP7_MACROS"):
                macro_branch = True
                continue
            if stripped.startswith("`else") or stripped.startswith("`endif"):
                macro_branch = False
                continue
            if macro_branch:
                continue
            code = code_part(line)
            if not code or not code.strip() or code.lstrip().startswith("`"):
                continue
            if DECLARATION.match(code) and "=" not in code.replace("==", ""):
                continue
            if PARAMETER.match(code) or code.lstrip().startswith("."):
                continue
            faults = mutations(line, code, resets)
            if faults:
                kind = "control" if control(code) else "data"
                pools[kind][f"{path}:{number + 1}"] = (line, faults)
    return pools


def changed_lines(commit, since, paths):
    """Keys of the lines of paths added or changed after commit since."""
    # Blame ignores whitespace and follows lines moved within a file or into
    # another file of the same commit, so a split or a reformat keeps a line's age
    newer = set(git("rev-list", f"{since}..{commit}").split())
    keys = set()
    for path in paths:
        blame = git("blame", "--porcelain", "-w", "-M", "-C", commit, "--", path)
        for match in re.finditer(r"^([0-9a-f]{40}) \d+ (\d+)", blame, re.MULTILINE):
            if match.group(1) in newer:
                keys.add(f"{path}:{match.group(2)}")
    return keys


def allowed_lines(pools, commit, files, since):
    """Candidate keys inside the file globs and, with since, changed after it."""
    keys = {key for pool in pools.values() for key in pool}
    if files:
        keys = {key for key in keys
                if any(fnmatch.fnmatch(key.rsplit(":", 1)[0], pattern) for pattern in files)}
    if since:
        keys &= changed_lines(commit, since, sorted({key.rsplit(":", 1)[0] for key in keys}))
    return keys


LEFT = re.compile(r"^# (m\d+) left the table \(([^)]*)\): (\S+):(\d+) (.*)$")


def read_table(path):
    """Header comments, rows, and the ids and lines of rows that left."""
    if not os.path.exists(path):
        return [], [], {}
    with open(path) as handle:
        lines = handle.read().splitlines()
    header = [line for line in lines if line.startswith("#")]
    body = [line for line in lines if not line.startswith("#")]
    rows = list(csv.DictReader(body, delimiter="\t", quoting=csv.QUOTE_NONE))
    left = {match.group(1): (match.group(3), match.group(5))
            for match in map(LEFT.match, header) if match}
    return header, rows, left


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--control", type=int, help="control rows to add (15 for a new table)")
    parser.add_argument("--data", type=int, help="other rows to add (15 for a new table)")
    parser.add_argument("--drop", action="append", default=[], metavar="ID",
                        help="take a row out before drawing")
    parser.add_argument("--reason", default="line gone", choices=["line gone", "no build"])
    parser.add_argument("--commit", default="HEAD", help="RTL to draw from")
    parser.add_argument("--files", action="append", default=[], metavar="GLOB",
                        help="draw only from files matching one of these globs")
    parser.add_argument("--since", metavar="COMMIT",
                        help="draw only from lines added or changed after this commit")
    parser.add_argument("--target", action="append", default=[], metavar="GLOB=TARGET",
                        help="test for rows drawn from matching files, in place of the unit test")
    parser.add_argument("--list", action="store_true", help="print the candidate counts only")
    args = parser.parse_args()
    overrides = [tuple(item.split("=", 1)) for item in args.target]
    if any(len(item) != 2 for item in overrides):
        parser.error("--target takes GLOB=TARGET")

    commit = git("rev-parse", "--short", args.commit).strip()
    pools = candidates(commit)
    allowed = None
    if args.files or args.since:
        allowed = allowed_lines(pools, commit, args.files, args.since)
    if args.list:
        for kind, pool in pools.items():
            count = len(pool) if allowed is None else len(allowed & set(pool))
            print(f"{kind}: {count} lines")
        return 0

    limits = [f"--files {pattern}" for pattern in args.files]
    limits += [f"--since {args.since}"] if args.since else []
    limits += [f"--target {item}" for item in args.target]
    options = f" ({' '.join(limits)})" if limits else ""

    header, rows, left = read_table(args.table)
    if not header:
        header = [
            "# Deliberate faults for checking the tests. Each row is planted only in a",
            "# throwaway copy of the tree by dv/mutants/run.py, never in the product.",
            f"# Rows come from dv/mutants/draw.py with shuf seeded by \"{SEED}\",",
            f"# drawn from the RTL of commit {commit}{options}.",
        ]
    fresh = not rows and not left
    wanted = {
        "control": args.control if args.control is not None else (15 if fresh else 0),
        "data": args.data if args.data is not None else (15 if fresh else 0),
    }

    # A row that leaves is kept as a comment, so no later draw takes its line again
    for identifier in args.drop:
        row = next((row for row in rows if row["id"] == identifier), None)
        if row is None:
            print(f"no row {identifier}", file=sys.stderr)
            return 1
        rows.remove(row)
        header.append(f"# {identifier} left the table ({args.reason}): "
                      f"{row['file']}:{row['line']} {row['old']}")
        left[identifier] = (row["file"], row["old"])

    taken = {(row["file"], row["old"]) for row in rows} | set(left.values())
    number = max([int(row["id"][1:]) for row in rows] + [int(key[1:]) for key in left] + [0])
    added = []

    # Later draws keep the order of the first and skip lines already taken.
    # The file and commit limits skip lines of the same order.
    for kind in ("control", "data"):
        pool = pools[kind]
        for key in shuf(sorted(pool), f"{SEED}/{kind}"):
            if wanted[kind] == 0:
                break
            if allowed is not None and key not in allowed:
                continue
            path, line_number = key.rsplit(":", 1)
            line, faults = pool[key]
            if (path, line.strip()) in taken:
                continue
            choices = [f"{index}" for index in range(len(faults))]
            pick = int(shuf(choices, f"{SEED}/{key}")[0])
            operator, new = faults[pick]
            number += 1
            rows.append({
                "id": f"m{number:02d}", "class": kind, "file": path, "line": line_number,
                "operator": operator, "old": line.strip(), "new": new.strip(),
                "target": target_for(path, overrides), "result": "not run",
            })
            added.append(f"m{number:02d}")
            taken.add((path, line.strip()))
            wanted[kind] -= 1

    if any(wanted.values()):
        print(f"not enough candidate lines: {wanted}", file=sys.stderr)
        return 1
    if added and not fresh:
        header.append(f"# {', '.join(added)} drawn from the RTL of commit {commit}{options}.")
    write_table(args.table, header, rows)
    return 0


def write_table(path, header, rows):
    with open(path, "w") as handle:
        handle.write("\n".join(header) + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")


if __name__ == "__main__":
    sys.exit(main())
