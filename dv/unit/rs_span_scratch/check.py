#!/usr/bin/env python3
import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "rs_common"))
import rs_model  # noqa: E402

GUARD_WORDS = 64  # 256 bytes below and above the span arrays
GROUP = 64  # outputs per write burst

builddir = pathlib.Path(sys.argv[1])
with open(builddir / "case.json") as f:
    saved = json.load(f)
case = rs_model.Case(**saved["case"])
spans = saved["spans"]
expect = np.load(builddir / "case.npz")

region = {}
with open(builddir / "out.txt") as f:
    for line in f:
        fields = line.split()
        if len(fields) != 3:
            sys.exit(rs_model.finish([f"unparsed dump line: {line.strip()}"]))
        number, offset, word = int(fields[0]), int(fields[1]), int(fields[2], 16)
        if offset % 4:
            sys.exit(rs_model.finish([f"dump offset {offset} not word aligned"]))
        region.setdefault(number, {})[offset // 4] = word

failures = []
errors = []
for number, span in enumerate(spans):
    name = f"span {number}"
    count, words_per_chan = span["count"], span["stride"] // 4
    total = 2 * GUARD_WORDS + 8 * words_per_chan
    if number not in region or len(region[number]) != total:
        failures.append(f"{name} dump has {len(region.get(number, {}))} of {total} words")
        continue
    words = np.array([region[number][i] for i in range(total)], dtype=np.int64)
    guard = np.concatenate([words[:GUARD_WORDS], words[-GUARD_WORDS:]])
    if np.any(guard != rs_model.SENTINEL):
        failures.append(f"{name} wrote outside its arrays")
    arrays = words[GUARD_WORDS:-GUARD_WORDS].reshape(8, words_per_chan)
    model = expect[f"span{number}"]

    # Outputs that read one of the frames answering SLVERR carry no defined value.
    defined = np.ones(count, dtype=bool)
    if span["error_frame"] >= 0:
        for n in range(count):
            position = span["start"] + n * span["step"]
            first = (position >> 32) + case.taps // 2 - (case.taps - 1)
            last = (position >> 32) + case.taps // 2
            if first < span["error_frame"] + 8 and last >= span["error_frame"]:
                defined[n] = False

    for ch in range(8):
        got_words = arrays[ch]
        if not (span["mask"] >> ch) & 1 or ch == span["write_error"]:
            if np.any(got_words != rs_model.SENTINEL):
                failures.append(f"{name} channel {ch} was written")
            continue
        if np.any(got_words[count:] != rs_model.SENTINEL):
            failures.append(f"{name} channel {ch} written past sample {count}")
        written = count
        if span["abort_delay"] >= 0:
            unwritten = np.flatnonzero(got_words[:count] == rs_model.SENTINEL)
            written = int(unwritten[0]) if len(unwritten) else count
            if np.any(got_words[written:count] != rs_model.SENTINEL):
                failures.append(f"{name} channel {ch} has a hole after sample {written}")
            if written % GROUP and written != count:
                failures.append(f"{name} channel {ch} stops inside a burst at sample {written}")
            print(f"{name} channel {ch}: {written} of {count} samples written before the abort")
        keep = defined[:written]
        got = rs_model.to_complex(got_words[:written])
        want = model[:written, ch]
        want_q = np.clip(want.real, -32768, 32767) + 1j * np.clip(want.imag, -32768, 32767)
        if np.any(got_words[:written][~keep] == rs_model.SENTINEL):
            failures.append(f"{name} channel {ch} left a sample by the read error unwritten")
        err = (got - want_q)[keep]
        if len(err):
            errors.append(np.concatenate([err.real, err.imag]))
            worst = np.max(np.abs(errors[-1]))
            if worst > rs_model.MAX_ERROR_LSB:
                bad = int(np.flatnonzero(keep)[np.argmax(np.abs(err))])
                failures.append(f"{name} channel {ch} sample {bad}: got {got[bad]}, "
                                f"model {want[bad]:.2f}")
    if not defined.all():
        print(f"{name}: {int((~defined).sum())} outputs read the failing frames and are not compared")

if not errors:
    failures.append("no sample was compared")
else:
    every = np.concatenate(errors)
    worst = float(np.max(np.abs(every)))
    rms = float(np.sqrt(np.mean(every ** 2)))
    print(f"{len(every) // 2} samples compared, largest error {worst:.2f} LSB, rms {rms:.3f} LSB "
          f"(bounds {rs_model.MAX_ERROR_LSB} and {rs_model.RMS_ERROR_LSB})")
    if rms > rs_model.RMS_ERROR_LSB:
        failures.append(f"rms error {rms:.3f} LSB")
sys.exit(rs_model.finish(failures))
