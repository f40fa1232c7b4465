#!/usr/bin/env python3
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "rs_common"))
import rs_model  # noqa: E402

REJECTION_DB = 60.0

builddir = sys.argv[1]
case, data, dump = rs_model.load_run(builddir)
labels = list(range(case.nblk))
failures = rs_model.compare(case, data["expect"], dump, labels)

design = rs_model.proto_design
proto = data["proto"] / 2 ** design.COEF_FRAC
on_proto = design.image_rejection_db(proto, case.osr, case.taps)
print(f"OSR {case.osr}: prototype image rejection {on_proto:.1f} dB")
if on_proto < REJECTION_DB:
    failures.append(f"prototype rejects images by {on_proto:.1f} dB only")

for freq, amp, ch in case.tones:
    got = rs_model.to_complex(np.concatenate([dump[b][ch, :case.count] for b in labels]))
    out_freq = rs_model.output_frequency(case, freq)
    level = 20 * np.log10(max(rs_model.tone_amplitude(got, out_freq), 1e-3) / amp)
    band = "image" if ch < 6 else "pass"
    print(f"channel {ch}: {band} tone at {freq * case.osr:.3f} B lands at {out_freq:+.3f} B, "
          f"{level:.1f} dB")
    if ch < 6 and level > -REJECTION_DB:
        failures.append(f"image tone at {freq * case.osr:.3f} B only {-level:.1f} dB down")
    if ch >= 6 and abs(level) > 0.1:
        failures.append(f"passband tone at {freq * case.osr:.3f} B comes out at {level:+.2f} dB")
sys.exit(rs_model.finish(failures))
