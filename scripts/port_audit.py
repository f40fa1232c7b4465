#!/usr/bin/env python3
"""List each unit's ports registered at the input or output and the unit-to-unit connections that neither side registers."""
import json
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
WORK = ROOT / "build" / "port_audit"
TOP = "eu_uam_rx"
UNITS = [
    "eu_capture", "eu_ring_wr", "eu_detector", "eu_job_seq", "eu_dop_refine", "eu_resampler", "eu_fft",
    "eu_cfo", "eu_omp", "eu_combiner", "eu_dma", "eu_axi_mgr", "eu_regs"
]
CLOCKS = {"clk_i", "rst_ni", "tdm_bclk_i", "tdm_rst_ni"}
READ = f"read_slang --ignore-assertions -F rtl/eu_uam_rx.f -F rtl/macros/macros.f --top {{top}}"

UNIT_SCRIPT = """{read}
hierarchy -top {top}
proc
flatten
opt
opt_clean
write_json {out}/{top}.json
"""
TOP_SCRIPT = """{read} --keep-hierarchy
hierarchy -top {top}
{keep}
proc
flatten
opt_clean
select {top}
write_json -selected {out}/{top}.json
"""


def yosys(name, text):
    script = WORK / f"{name}.ys"
    script.write_text(text)
    subprocess.run(["yosys", "-q", "-l", str(WORK / f"{name}.log"), "-s", str(script)], cwd=ROOT, check=True)


def sequential(kind):
    """Flip-flops and memories end a cone."""
    return "dff" in kind or kind.startswith("$mem") or kind.startswith("fakeram") or kind.startswith("$sr")


def spans(bits):
    """Bit indices as ranges, highest first, for example 5:3 0."""
    out, bits = [], sorted(set(bits))
    while bits:
        low = high = bits.pop(0)
        while bits and bits[0] == high + 1:
            high = bits.pop(0)
        out.append(f"{low}" if low == high else f"{high}:{low}")
    return " ".join(reversed(out))


def audit(unit):
    """Per port, the bit indices that meet logic on this unit's side."""
    yosys(unit, UNIT_SCRIPT.format(read=READ.format(top=unit), top=unit, out=WORK))
    module = json.loads((WORK / f"{unit}.json").read_text())["modules"][unit]
    loads, drivers = {}, {}
    for cell in module["cells"].values():
        for port, bits in cell["connections"].items():
            table = drivers if cell["port_directions"].get(port) == "output" else loads
            for bit in bits:
                table.setdefault(bit, []).append(cell["type"])
    result = {}
    for name, port in module["ports"].items():
        if name in CLOCKS:
            continue
        comb, none = [], []
        for index, bit in enumerate(port["bits"]):
            kinds = loads.get(bit, []) if port["direction"] == "input" else drivers.get(bit, [])
            if not kinds:
                none.append(index)
            elif not all(sequential(kind) for kind in kinds):
                comb.append(index)
        result[name] = {"dir": port["direction"], "width": len(port["bits"]), "comb": comb, "none": none}
    return result


def connections():
    """Bit pairs from a unit output to a unit input of the top, and whether top-level logic lies between."""
    keep = "\n".join(f"setattr -mod -set keep_hierarchy 1 {unit}$*" for unit in UNITS)
    yosys(TOP, TOP_SCRIPT.format(read=READ.format(top=TOP), top=TOP, keep=keep, out=WORK))
    module = json.loads((WORK / f"{TOP}.json").read_text())["modules"][TOP]
    drivers, loads = {}, {}
    glue = []
    for name, cell in module["cells"].items():
        unit = cell["type"].split("$")[0] if cell["type"].split("$")[0] in UNITS else None
        for port, bits in cell["connections"].items():
            output = cell["port_directions"].get(port) == "output"
            for index, bit in enumerate(bits):
                if unit:
                    (drivers if output else loads).setdefault(bit, []).append((name, port, index))
        if not unit:
            glue.append(cell)

    # Follow top-level logic without flops from each unit output to unit inputs.
    through = {}
    for cell in glue:
        if sequential(cell["type"]):
            continue
        ins = [b for p, bits in cell["connections"].items() if cell["port_directions"].get(p) == "input" for b in bits]
        outs = [b for p, bits in cell["connections"].items() if cell["port_directions"].get(p) == "output" for b in bits]
        for bit in ins:
            through.setdefault(bit, set()).update(outs)

    pairs = set()
    for bit, sources in drivers.items():
        seen, stack, hops = {bit}, [(bit, False)], []
        while stack:
            here, via = stack.pop()
            hops.append((here, via))
            for nxt in through.get(here, ()):
                if nxt not in seen:
                    seen.add(nxt)
                    stack.append((nxt, True))
        for here, via in hops:
            for sink in loads.get(here, ()):
                for source in sources:
                    pairs.add((source[0], source[1], sink[0], sink[1], via, source[2], sink[2]))
    return pairs, {name: cell["type"].split("$")[0] for name, cell in module["cells"].items()}


def main():
    WORK.mkdir(parents=True, exist_ok=True)
    units = sys.argv[1:] or UNITS
    result = {unit: audit(unit) for unit in units}
    (WORK / "units.json").write_text(json.dumps(result, indent=1))
    for unit in units:
        print(unit)
        for name, port in result[unit].items():
            state = "registered" if not port["comb"] else f"logic on bits {spans(port['comb'])}"
            print(f"  {port['dir']:6} {name} [{port['width']}] {state}")
    if sys.argv[1:]:
        return 0

    pairs, types = connections()
    bad = {}
    for source, out_port, sink, in_port, via, out_bit, in_bit in pairs:
        if out_bit in result[types[source]][out_port]["comb"] and in_bit in result[types[sink]][in_port]["comb"]:
            bad.setdefault((source, out_port, sink, in_port, via), []).append(out_bit)
    print("connections registered on neither side (source bits):")
    for (source, out_port, sink, in_port, via), bits in sorted(bad.items()):
        print(f"  {source}.{out_port}[{spans(bits)}] -> {sink}.{in_port}{' through top logic' if via else ''}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
