#!/usr/bin/env python3
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
HEADER_DIR = ROOT / "sw"


def snake(name):
    return re.sub(r"(?<=[a-z])(?=[A-Z0-9])", "_", name).upper()


def main():
    build = pathlib.Path(sys.argv[1])
    rows = [line.split() for line in (build / "svh_map.txt").read_text().splitlines() if line.strip()]
    expected = []
    lines = ["#include <stdio.h>", "#include \"eu_uam_rx_regs.h\"", "int main(void) {"]
    for row in rows:
        kind = row[0]
        if kind == "REG":
            name, offset, reset = row[1], int(row[2], 16), int(row[3], 16)
            expected.append(f"REG {name} {offset} {reset if not name.startswith('ACTIVE_') else 0}")
            reset_macro = "0u" if name.startswith("ACTIVE_") else f"EU_REG_{name}_RESET"
            lines.append(f'  printf("REG {name} %u %u\\n", (unsigned)EU_REG_{name}, (unsigned){reset_macro});')
        else:
            prefix = {"RULE": ("Rule", "EU_RULE_"), "STATUS": ("Status", "EU_STATUS_"),
                      "TABLE": ("Tbl", "EU_TBL_"), "IRQ": ("", "EU_IRQ_")}[kind]
            name, value = row[1], int(row[2])
            macro = prefix[1] + snake(name[len(prefix[0]):])
            if kind == "IRQ":
                expected.append(f"{kind} {name} {1 << value}")
            else:
                expected.append(f"{kind} {name} {value}")
            lines.append(f'  printf("{kind} {name} %u\\n", (unsigned)({macro}));')
    lines += ["  return 0;", "}"]
    source = build / "header_check.c"
    source.write_text("\n".join(lines) + "\n")
    program = build / "header_check"
    subprocess.run(["gcc", "-std=c99", "-Wall", "-Werror", "-O1", f"-I{HEADER_DIR}", "-o", str(program),
                    str(source)], check=True)
    got = subprocess.run([str(program)], check=True, capture_output=True, text=True).stdout.split("\n")
    got = [line for line in got if line]
    bad = 0
    for want_line, got_line in zip(expected, got):
        if want_line != got_line:
            print(f"header mismatch: testbench map {want_line!r}, C header {got_line!r}")
            bad += 1
    if len(expected) != len(got) or not expected:
        print(f"header check compared {len(got)} lines, expected {len(expected)}")
        bad += 1

    stale = subprocess.run([sys.executable, str(ROOT / "scripts" / "regmap.py"), "--check"])
    if stale.returncode != 0:
        bad += 1
    print(f"header check: {len(expected)} values compared, {bad} mismatches")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
