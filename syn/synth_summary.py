#!/usr/bin/env python3
import collections
import json
import pathlib
import re
import sys

PLATFORM = "asap7"


def read(path):
    return path.read_text() if path.exists() else ""


def timing_report(text):
    result = {"macros": {}, "paths": []}
    match = re.search(r"corner WC setup_ws (\S+)", text)
    result["setup_ws"] = float(match.group(1)) if match else None
    match = re.search(r"reset trees cut at \d+ cells, corner WC setup_ws (\S+)", text)
    result["setup_ws_reset_cut"] = float(match.group(1)) if match else None
    match = re.search(r"cells (\d+) area (\S+) macros (\d+) macro_area (\S+)", text)
    if match:
        result["cells"] = int(match.group(1))
        result["area"] = float(match.group(2))
    for name, count in re.findall(r"^macro (\S+) (\d+)$", text, re.M):
        result["macros"][name] = int(count)
    for kind, slack, start, end in re.findall(
        r"^(worst|r2r|in2r|r2out|in2out)\s+(-?[\d.]+)\s+(\S+) -> (\S+)$", text, re.M
    ):
        result["paths"].append((kind, float(slack), start, end))
    return result


def run_time(text):
    elapsed = re.findall(r"Elapsed time: (\S+)\[h:\]min:sec\. CPU time: user ([\d.]+)", text)
    abc = re.findall(r"Time spent: .*?(\d+)% 1x abc \((\d+) sec\)", text)
    wall = 0
    cpu = 0.0
    for clock, user in elapsed:
        seconds = 0.0
        for field in clock.split(":"):
            seconds = seconds * 60 + float(field)
        wall += seconds
        cpu += float(user)
    return wall, cpu, sum(int(seconds) for _, seconds in abc)


def module_stats(text):
    """Local cell and flop counts of every module in a Yosys stat report."""
    stats = {}
    for section in re.split(r"^=== ", text, flags=re.M)[1:]:
        name = section.split(" ===", 1)[0].lstrip("\\")
        if name == "design hierarchy":
            continue
        cells = re.search(r"^\s+(\d+)\s+\S+\s+cells$", section, re.M)
        flops = sum(int(count) for count in re.findall(r"^\s+(\d+)\s+\S+\s+DFF\S+$", section, re.M))
        stats[name] = (int(cells.group(1)) if cells else 0, flops)
    return stats


def kind_of(module):
    kind = module.split("$", 1)[0]
    return re.sub(r"_macro$", "", kind)


def parameter(value):
    return int(value, 2) if isinstance(value, str) else int(value)


def arrays(mem_json):
    """Arrays left to Yosys' memory mapping, so they become flops or, without writes, logic."""
    if not mem_json.exists():
        return []
    design = json.loads(mem_json.read_text())
    found = []
    for module, body in design["modules"].items():
        for cell in body.get("cells", {}).values():
            if cell["type"] != "$mem_v2":
                continue
            params = cell["parameters"]
            words = parameter(params["SIZE"])
            width = parameter(params["WIDTH"])
            writes = parameter(params["WR_PORTS"])
            if writes == 0:
                kind = "rom"
            elif writes > 2:
                kind = "register chain"
            else:
                kind = "ram"
            found.append((words * width, words, width, kind, module))
    return found


def main():
    base = pathlib.Path(sys.argv[1])
    units = sys.argv[2:]
    rows = []
    owners = collections.Counter()
    owner_flops = collections.Counter()
    owner_count = collections.Counter()
    array_rows = []
    for unit in units:
        results = base / unit / "results" / PLATFORM / unit / "base"
        reports = base / unit / "reports" / PLATFORM / unit / "base"
        logs = base / unit / "logs" / PLATFORM / unit / "base"
        timing = timing_report(read(reports / "synth_timing.rpt"))
        wall, cpu, abc = run_time(read(logs / "1_2_yosys.log"))
        r2r = [path[1] for path in timing["paths"] if path[0] == "r2r"]
        rows.append((unit, timing, r2r[0] if r2r else None, wall, cpu, abc))
        for module, (cells, flops) in module_stats(read(reports / "synth_stat.txt")).items():
            owners[(unit, kind_of(module))] += cells
            owner_flops[(unit, kind_of(module))] += flops
            owner_count[(unit, kind_of(module))] += 1
        for entry in arrays(results / "mem.json"):
            array_rows.append(entry + (unit,))

    glue = base / "eu_uam_rx" / "reports" / PLATFORM / "eu_uam_rx"
    block = timing_report(read(glue / "base" / "synth_timing.rpt"))
    glue_stats = module_stats(read(glue / "glue" / "synth_stat.txt"))

    print(f"revision {read(base / 'src' / 'revision').strip()}")
    print()
    print("| unit | cells | area (um2, without macros) | macros | setup WS (ps) | flop to flop (ps) "
          "| yosys wall (s) | CPU (s) | ABC (s) |")
    print("|---|---|---|---|---|---|---|---|---|")
    total_cells = 0
    total_area = 0.0
    for unit, timing, r2r, wall, cpu, abc in rows:
        if "cells" not in timing:
            print(f"| {unit} | no report | | | | | | | |")
            continue
        total_cells += timing["cells"]
        total_area += timing["area"]
        macros = ", ".join(f"{count} {name}" for name, count in sorted(timing["macros"].items()))
        print(f"| {unit} | {timing['cells']:,} | {timing['area']:,.0f} | {macros} | "
              f"{timing['setup_ws']:+.1f} | {r2r:+.1f} | {wall:.0f} | {cpu:.0f} | {abc} |")
    glue_cells = sum(cells for cells, _ in glue_stats.values())
    print(f"| glue | {glue_cells:,} | | | | | | | |")
    print(f"| sum of units and glue | {total_cells + glue_cells:,} | {total_area:,.0f} | | | | | | |")
    if "cells" in block:
        macros = ", ".join(f"{count} {name}" for name, count in sorted(block["macros"].items()))
        r2r = [path[1] for path in block["paths"] if path[0] == "r2r"]
        print(f"| block, linked netlist | {block['cells']:,} | {block['area']:,.0f} | {macros} | "
              f"{block['setup_ws']:+.1f} | {r2r[0] if r2r else 0:+.1f} | | | |")
    else:
        print("| block, linked netlist | no report | | | | | | | |")

    print()
    if block.get("setup_ws_reset_cut") is not None:
        print(f"block setup WS with the reset trees cut: {block['setup_ws_reset_cut']:+.1f} ps")
    print("block paths at WC")
    for kind, slack, start, end in block["paths"]:
        print(f"  {kind:6} {slack:+9.1f}  {start} -> {end}")

    print()
    print("cell owners (module kind within a unit, submodules under 1,000 NAND2 merged upward)")
    print("| unit | module | instances | cells | flops |")
    print("|---|---|---|---|---|")
    for (unit, kind), cells in owners.most_common(40):
        print(f"| {unit} | {kind} | {owner_count[(unit, kind)]} | {cells:,} | "
              f"{owner_flops[(unit, kind)]:,} |")

    print()
    print("arrays mapped by Yosys (flops, or logic for a ROM), register chains left out")
    print("| unit | module | words | width | bits | kind |")
    print("|---|---|---|---|---|---|")
    by_kind = collections.Counter()
    for bits, words, width, kind, module, unit in sorted(array_rows, reverse=True):
        by_kind[kind] += bits
        if bits >= 512 and kind != "register chain":
            print(f"| {unit} | {module} | {words} | {width} | {bits:,} | {kind} |")
    print(f"total ram bits {by_kind['ram']:,}, rom bits {by_kind['rom']:,}, "
          f"register chain bits {by_kind['register chain']:,}")


if __name__ == "__main__":
    main()
