#!/usr/bin/env python3
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "rs_common"))
import rs_model  # noqa: E402

builddir = sys.argv[1]
case, data, dump = rs_model.load_run(builddir)
labels = list(range(case.nblk))
failures = rs_model.compare(case, data["expect"], dump, labels)

# Every tone must come out at its own frequency with its input level. Without the rotation
# the same input loses the tone that the carrier Doppler pushes past the band edge.
still = rs_model.Case(**{**case.__dict__, "cd_step": 0})
plain = rs_model.model_block(still, data["table"], int(data["ring_first"]), data["ring"], 0)
shift = case.cd_step * case.rs_step / rs_model.ONE ** 2
for ch in range(8):
    if not (case.chan_mask >> ch) & 1:
        continue
    got = rs_model.to_complex(np.concatenate([dump[b][ch, :case.count] for b in labels]))
    for freq, amp, _ in case.tones:
        out_freq = rs_model.output_frequency(case, freq)
        level = 20 * np.log10(rs_model.tone_amplitude(got, out_freq) / amp)
        if ch == 0:
            moved = (out_freq + shift + 0.5) % 1 - 0.5
            kept = 20 * np.log10(rs_model.tone_amplitude(plain[:, ch], moved) / amp + 1e-12)
            print(f"tone at {out_freq:+.3f} B: {level:+.3f} dB with rotation, "
                  f"{kept:+.1f} dB at {moved:+.3f} B without")
        if abs(level) > 0.1:
            failures.append(f"channel {ch} tone at {out_freq:+.3f} B comes out at {level:+.2f} dB")

# The tone at +0.3 B sits at +0.65 B ahead of the filter when the rotation is left out.
last = case.tones[-1]
moved = (rs_model.output_frequency(case, last[0]) + shift + 0.5) % 1 - 0.5
lost = 20 * np.log10(rs_model.tone_amplitude(plain[:, 0], moved) / last[1] + 1e-12)
if lost > -40:
    failures.append(f"control without rotation keeps the shifted tone at {lost:.1f} dB")
sys.exit(rs_model.finish(failures))
