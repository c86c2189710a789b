#!/usr/bin/env python3
"""Compare the values of sw/tv_regs.h with the RTL definitions in tv_defs.vh."""
import re
import subprocess
import sys
from pathlib import Path

root = Path(__file__).resolve().parents[3]
out = root / "build" / "reg"
out.mkdir(parents=True, exist_ok=True)

# RTL side
rtl = {}
for path in ("rtl/include/tv_defs.vh", "rtl/include/tv_reg_defs.vh"):
    for m in re.finditer(r"localparam\s+(?:integer\s+|\[[^\]]*\]\s*)?(TV_\w+)\s*=\s*([^;]+);",
                         (root / path).read_text()):
        text = m.group(2).strip().replace("_", "")
        lit = re.fullmatch(r"(?:\d+)?'([hdb])([0-9a-fA-F]+)", text)
        if lit:
            rtl[m.group(1)] = int(lit.group(2), {"h": 16, "d": 10, "b": 2}[lit.group(1)])
        elif re.fullmatch(r"\d+", text):
            rtl[m.group(1)] = int(text)

# Header side, through the C compiler
header = (root / "sw/tv_regs.h").read_text()
names = sorted(set(re.findall(r"#define\s+(TV_\w+)\s+\S", header)) - {"TV_REGS_H"})
names = [n for n in names if "(" not in n]
program = ['#include <stdio.h>', '#include "tv_regs.h"', "int main(void)", "{"]
for n in names:
    program.append(f'  printf("{n} %llu\\n", (unsigned long long)({n}));')
program += ["  return 0;", "}"]
(out / "header_dump.c").write_text("\n".join(program) + "\n")
subprocess.run(["gcc", "-std=c99", "-Wall", "-Werror", "-I", str(root / "sw"),
                str(out / "header_dump.c"), "-o", str(out / "header_dump")], check=True)
dump = subprocess.run([str(out / "header_dump")], check=True, capture_output=True, text=True)
c_values = {k: int(v) for k, v in (line.split() for line in dump.stdout.splitlines())}

failures = 0
for name, value in c_values.items():
    if name in rtl and rtl[name] != value:
        print(f"mismatch {name}: header {value:#x}, RTL {rtl[name]:#x}")
        failures += 1

# Every register, error code, opcode and descriptor field must be in the header
required = [n for n in rtl if re.match(r"TV_(REG|ERR|OP|DF|CTRL|IRQ)_\w+$", n)]
required += ["TV_ID_VALUE", "TV_DESC_DEPTH", "TV_SLOT_NONE"]
for name in required:
    if name not in c_values:
        print(f"missing from header: {name}")
        failures += 1

checked = len([n for n in c_values if n in rtl])
print(f"{checked} header values compared with the RTL, {failures} failures")
sys.exit(1 if failures or checked < 60 else 0)
