import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from ddc_model import ddc  # noqa: E402


def gap(start, end, fall=None, delay=200, dip=0, owed=0):
    """An off period that discards frames start to end - 1. The enable falls delay core cycles
    after the pop of frame start - 1, or with fall that many cycles after the FIR of that frame
    starts, and that frame must then complete an FIR pair. A gap of no frames is a dip of the
    enable, dip cycles long or until 80 cycles after the FIR start. The stop must find at least
    owed outputs still owed."""
    if fall is not None:
        return (start, end, 1, fall, 80 - fall, owed)
    return (start, end, 0, delay, dip, owed)


# ratio, cic_shift, carrier as a fraction of fs, frames, bit-clock half period in ps, signal, taps,
# and optionally a dict with the frame from which a new carrier and ratio apply ("change"), the
# frames sent while capture is disabled from the start ("discard") and the later off periods
# ("gaps").
CASES = [
    (1, 0, 0.1234, 240, 6000, "random", "random"),
    (2, 5, 0.2000, 400, 6000, "tone", "lowpass"),
    (24, 23, 0.0625, 2400, 6000, "tone", "lowpass"),
    (2, 5, 0.3100, 120, 20345, "tone", "lowpass"),
    (1, 0, 0.0500, 240, 1200, "tone", "lowpass"),
    # a short burst faster than the DDC, absorbed by the FIFO, measures its own rate
    (1, 0, 0.0500, 8, 600, "random", "random"),
    (2, 5, 0.0500, 8, 600, "random", "random"),
    # carrier and ratio changed on the fly
    (2, 5, 0.1500, 600, 6000, "tone", "lowpass", {"change": (200, 0.2100, 3)}),
    # decimation phase and FIR pairing counted from the core reset across discarded frames
    (2, 5, 0.2000, 240, 6000, "random", "random", {"discard": 3}),
    (1, 0, 0.1234, 120, 6000, "random", "random", {"discard": 2, "gaps": [gap(61, 64)]}),
    (3, 8, 0.0800, 360, 6000, "random", "random", {"discard": 5, "gaps": [gap(151, 155)]}),
    # enable falling while the FIR computes the output of a taken frame
    (1, 0, 0.1234, 160, 6000, "random", "random", {"gaps": [gap(64, 67, fall=0)]}),
    (1, 0, 0.0700, 160, 6000, "random", "random", {"gaps": [gap(90, 92, fall=68)]}),
    (2, 5, 0.2000, 200, 6000, "random", "random", {"gaps": [gap(100, 104, fall=30)]}),
    (3, 8, 0.0800, 240, 6000, "random", "random", {"discard": 1, "gaps": [gap(120, 126, fall=40)]}),
    (1, 0, 0.1234, 120, 6000, "random", "random", {"gaps": [gap(70, 70, fall=20)]}),
    # a dip between two frames, one frame off and several frames off
    (1, 0, 0.1234, 200, 6000, "random", "random",
     {"gaps": [gap(50, 50, delay=100, dip=60), gap(90, 91), gap(130, 136)]}),
    # stops while a taken frame still owes its output, frames every 51 core cycles
    (1, 0, 0.0500, 160, 1200, "random", "random", {"gaps": [gap(64, 65, delay=1, owed=1)]}),
    (2, 5, 0.2000, 240, 1200, "random", "random",
     {"gaps": [gap(100, 101, delay=1, owed=1), gap(160, 170, delay=1, owed=1)]}),
    # back-to-back off periods with the enable high for two cycles between them
    (2, 5, 0.1500, 200, 6000, "random", "random",
     {"gaps": [gap(80, 82), gap(82, 84, delay=2), gap(84, 85, delay=2)]}),
    # off with frames waiting in the FIFO
    (1, 0, 0.0500, 20, 600, "random", "random", {"gaps": [gap(10, 16, delay=1, owed=1)]}),
]


def lowpass(taps=32):
    n = np.arange(taps) - (taps - 1) / 2
    h = np.sinc(0.5 * n) * np.hamming(taps)
    h /= h.sum()
    return [int(v) for v in np.round(h * (1 << 17))]


def main():
    out = pathlib.Path(sys.argv[1])
    rng = np.random.default_rng(int(sys.argv[2]) * 7919 + 11)
    lines = [str(len(CASES))]
    for number, (ratio, shift, carrier, frames, half, signal, tap_kind, *extra) in enumerate(CASES):
        extra = extra[0] if extra else {}
        word = int(round(carrier * 2**32)) & 0xFFFFFFFF
        change_at, new_word, new_ratio = 0, 0, 0
        if "change" in extra:
            change_at = extra["change"][0]
            new_word = int(round(extra["change"][1] * 2**32)) & 0xFFFFFFFF
            new_ratio = extra["change"][2]
        discard = extra.get("discard", 0)
        gaps = extra.get("gaps", [])
        for start, _, from_fir, *_ in gaps:
            if from_fir and (start - 1) % (2 * ratio) != 2 * ratio - 1:
                sys.exit(f"case {number}: frame {start - 1} completes no FIR pair")
        skipped = ((0, discard), *((start, end) for start, end, *_ in gaps))
        if tap_kind == "random":
            taps = [int(v) for v in rng.integers(-(1 << 14), 1 << 14, 32)]
        else:
            taps = lowpass()
        if signal == "random":
            samples = rng.integers(-(1 << 23), 1 << 23, (frames, 8))
        else:
            t = np.arange(frames)[:, None]
            freq = carrier + rng.uniform(-0.02, 0.02, 8)[None, :] / ratio
            phase0 = rng.uniform(0, 2 * math.pi, 8)[None, :]
            amp = 0.45 * (1 << 23)
            wave = amp * np.cos(2 * math.pi * freq * t + phase0)
            wave += rng.normal(0, 2000, (frames, 8))
            samples = np.clip(np.round(wave), -(1 << 23), (1 << 23) - 1).astype(np.int64)
        expected = len(ddc([[int(v) for v in row] for row in samples], word, ratio, shift, taps,
                           change_at, new_word, new_ratio, skipped))
        lines.append(f"{ratio} {shift} {word:08x} {frames} {half} {change_at} {new_word:08x} "
                     f"{new_ratio} {expected} {discard} {len(gaps)}"
                     + "".join(" " + " ".join(str(v) for v in g) for g in gaps))
        (out / f"taps_{number}.hex").write_text("".join(f"{t & 0x3FFFF:05x}\n" for t in taps))
        junk = rng.integers(0, 256, (frames, 8))
        (out / f"adc_{number}.hex").write_text(
            "".join(f"{((int(s) & 0xFFFFFF) << 8) | int(j):08x}\n"
                    for s, j in zip(samples.ravel(), junk.ravel())))
    (out / "cases.txt").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
