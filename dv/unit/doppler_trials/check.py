import json
import math
import pathlib
import sys

import gen

TARGET = gen.doppler_trials.TARGET
FRACTION = 0.95


def main(out):
    out = pathlib.Path(out)
    refine_check = gen.harness("check")
    rows, failures, lines = refine_check.score(out)
    print("\n".join(lines))

    # The target is a fraction of trials per sweep point, so a single trial off the plant is
    # counted there and is not a failure of its own. Every other check of the harness is.
    failures = [f for f in failures if "off the plant" not in f]
    truth = json.loads((out / "truth.json").read_text())
    fc_hz = truth[0]["fc_hz"]
    error_of = {row["trial"]: row["error"] for row in rows}
    for scale in gen.SCALES:
        trials = [entry["trial"] for entry in truth if entry["scale"] == scale]
        errors = [error_of.get(trial, math.nan) for trial in trials]
        within = sum(1 for e in errors if abs(e) <= TARGET)
        needed = math.ceil(FRACTION * len(trials))
        largest = max(abs(e) for e in errors)
        print(f"fc {fc_hz / 1e3:.0f} kHz, a {scale:+.2%}: {within} of {len(trials)} within "
              f"{TARGET:.0e}, largest {largest:.1e}, {needed} needed")
        if not trials or within < needed:
            failures.append(f"fc {fc_hz / 1e3:.0f} kHz, a {scale:+.2%}: {within} of {len(trials)} "
                            f"trials within {TARGET:.0e}")
    if rows:
        print(f"pass {min(r['cycles'] for r in rows)} to {max(r['cycles'] for r in rows)} cycles, "
              f"largest design-model difference {max(abs(r['versus_model']) for r in rows):.1e}")

    for failure in failures:
        print("FAIL:", failure)
    print("CHECK PASSED" if not failures else "CHECK FAILED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
