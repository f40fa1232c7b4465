#!/usr/bin/env python3
import dataclasses
import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "rs_common"))
import rs_model  # noqa: E402

builddir, seed = pathlib.Path(sys.argv[1]), int(sys.argv[2])
ONE = rs_model.ONE
SPAN_BASE = 0x20_0000_0200  # scratch area plus its info slots


def round256(value):
    return (value + 255) // 256 * 256


# Spans written to scratch. Seed 1 covers the largest span of the pass, a count that is not a
# multiple of a burst, a stride with a gap behind the array, a ring read error, a write error on
# one channel, an abort in mid-span and a clean span after it. Seed 2 runs the largest count that
# a request may carry, a single output and a short span at 64 taps.
if seed == 1:
    case = rs_model.Case(seed=seed, taps=16, osr_log2=1, cd_step=0x0345_6789, t_pre=9990 << 8,
                         lat_min=2, lat_max=60, ready_pct=60, valid_pct=70)
    spans = [
        dict(start=(10000 << 32) + 0x3C3C_3C3C, step=round(1.0087 * ONE), count=6144, mask=0xB5),
        dict(start=(10500 << 32) + 0x0123_4567, step=round(0.9931 * ONE), count=1001, mask=0x5A,
             gap=512),
        dict(start=(12000 << 32) + 0x8000_0000, step=round(1.0041 * ONE), count=189, mask=0x81,
             read_error=True),
        dict(start=(13000 << 32) + 0x0F0F_0F0F, step=round(1.0101 * ONE), count=700, mask=0xEF,
             write_error=5),
        dict(start=(11000 << 32) + 0x7777_7777, step=round(0.9902 * ONE), count=3000, mask=0x7E,
             abort_delay=40000),
        dict(start=(10200 << 32) + 0x0000_0001, step=round(1.0003 * ONE), count=2049, mask=0xFF),
    ]
else:
    case = rs_model.Case(seed=seed, taps=64, osr_log2=2, cd_step=-0x0234_5678, t_pre=4990 << 8,
                         lat_min=1, lat_max=90, ready_pct=40, valid_pct=50)
    spans = [
        dict(start=(5000 << 32) + 0x1357_9BDF, step=round(0.9917 * ONE), count=16384, mask=0xD3),
        dict(start=(6000 << 32) + 0x4000_0000, step=round(1.0059 * ONE), count=1, mask=0x02),
        dict(start=(7000 << 32) + 0x2222_2222, step=round(1.0019 * ONE), count=67, mask=0x99,
             gap=256),
    ]

# Rotation origins differ from span to span, as they may in the pass.
for number, span in enumerate(spans):
    span.setdefault("gap", 0)
    span.setdefault("read_error", False)
    span.setdefault("write_error", -1)
    span.setdefault("abort_delay", -1)
    span["rot_origin"] = (span["start"] >> 32) - 17 * number - 5
    span["stride"] = round256(4 * span["count"]) + span["gap"]
    span["base"] = SPAN_BASE
    span["first"] = (span["start"] >> 32) - (case.taps - 1) // 2
    span["last"] = ((span["start"] + (span["count"] - 1) * span["step"]) >> 32) + case.taps // 2

# The ring covers every span with a margin.
ring_first = min(s["first"] for s in spans) - case.margin
ring_last = max(s["last"] for s in spans) + case.margin
ring = rs_model.make_input(case, ring_first, ring_last - ring_first + 1)
proto_q, table = rs_model.prototype(case)

# A read error hits the aligned eight frames in the middle of its span.
for span in spans:
    span["error_frame"] = -1
    if span["read_error"]:
        middle = (span["first"] + span["last"]) // 2
        span["error_frame"] = middle - middle % 8

with open(builddir / "cfg.txt", "w") as f:
    f.write(f"{case.taps} {case.osr_log2} {case.ring_log2} {case.rs_bank} {len(spans)}\n")
    f.write(f"{case.ring_base:x} {ring_first} {len(ring)}\n")
    f.write(f"{case.lat_min} {case.lat_max} {case.ready_pct} {case.valid_pct}\n")
    for s in spans:
        f.write(f"{s['start']:x} {s['step']:x} {s['count']} {case.cd_step & (ONE - 1):x} "
                f"{s['rot_origin']:x} {s['mask']:x} {s['base']:x} {s['stride']:x} {s['first']} "
                f"{s['last']} {s['abort_delay']} {s['error_frame']} {s['write_error']}\n")

with open(builddir / "ring.hex", "w") as f:
    for frame in ring:
        value = 0
        for ch, sample in enumerate(frame):
            value |= ((int(sample.imag) & 0xFFFF) << 16 | (int(sample.real) & 0xFFFF)) << (32 * ch)
        f.write(f"{value:064x}\n")

with open(builddir / "proto.hex", "w") as f:
    for value in table.reshape(-1):
        f.write(f"{int(value) & 0x3FFFF:05x}\n")

# Expected outputs from the float model, one span at a time as a block of its own positions.
expect = {}
for number, s in enumerate(spans):
    span_case = dataclasses.replace(case, n_log2=0, lg=s["count"] - 1, rs_start=s["start"],
                                    rs_step=s["step"], t_pre=s["rot_origin"] << 8,
                                    chan_mask=s["mask"])
    expect[f"span{number}"] = rs_model.model_block(span_case, table, ring_first, ring, 0)
np.savez(builddir / "case.npz", **expect)
with open(builddir / "case.json", "w") as f:
    json.dump(dict(case=dataclasses.asdict(case), spans=spans), f)
