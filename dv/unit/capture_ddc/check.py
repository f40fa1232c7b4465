import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from ddc_model import ddc  # noqa: E402


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def main():
    out = pathlib.Path(sys.argv[1])
    lines = (out / "cases.txt").read_text().split("\n")
    count = int(lines[0])
    failures = 0
    for number in range(count):
        fields = lines[1 + number].split()
        ratio, shift, word, frames, _, change_at, new_word, new_ratio, _ = fields[:9]
        ratio, shift, word = int(ratio), int(shift), int(word, 16)
        change_at, new_word, new_ratio = int(change_at), int(new_word, 16), int(new_ratio)
        discard, gap_number = int(fields[9]), int(fields[10])
        gaps = [[int(v) for v in fields[11 + 6 * g:17 + 6 * g]] for g in range(gap_number)]
        if len(fields) != 11 + 6 * gap_number:
            sys.exit(f"case {number}: {len(fields)} fields for {gap_number} off periods")
        skipped = ((0, discard), *((start, end) for start, end, *_ in gaps))
        taps = [signed(int(v, 16), 18) for v in (out / f"taps_{number}.hex").read_text().split()]
        words = [int(v, 16) for v in (out / f"adc_{number}.hex").read_text().split()]
        frames = [[signed(w >> 8, 24) for w in words[i:i + 8]] for i in range(0, len(words), 8)]
        expected = ddc(frames, word, ratio, shift, taps, change_at, new_word, new_ratio, skipped)
        got = []
        for row in (out / f"out_{number}.txt").read_text().split("\n"):
            if not row.strip():
                continue
            fields = row.split()
            values = [signed(int(v, 16), 16) for v in fields[1:]]
            got.append((int(fields[0]), [(values[2 * c], values[2 * c + 1]) for c in range(8)]))
        bad = 0
        if len(got) != len(expected):
            print(f"case {number}: {len(got)} output frames, expected {len(expected)}")
            bad += 1
        for position, ((index, frame), model) in enumerate(zip(got, expected)):
            if index != position:
                print(f"case {number}: frame {position} carries index {index}")
                bad += 1
            if frame != model:
                bad += 1
                if bad < 6:
                    print(f"case {number}: frame {position} differs\n  rtl   {frame}\n  model {model}")

        # one stop per off period that discards a frame after capture was enabled, at the outputs
        # of the frames before it
        stops_expected = []
        for start, end, _, _, _, owed in gaps:
            if end > start:
                before = ddc(frames[:start], word, ratio, shift, taps, change_at, new_word,
                             new_ratio, skipped)
                stops_expected.append((len(before), owed))
        stops = [[int(v) for v in row.split()]
                 for row in (out / f"stops_{number}.txt").read_text().split("\n") if row.strip()]
        if len(stops) != len(stops_expected):
            print(f"case {number}: {len(stops)} stops, expected {len(stops_expected)}")
            bad += 1
        for position, ((index, outputs, cycle), (model, owed)) in enumerate(
                zip(stops, stops_expected)):
            if index != model:
                print(f"case {number}: stop {position} at cycle {cycle} reports next index "
                      f"{index}, expected {model}")
                bad += 1
            if index - outputs < owed:
                print(f"case {number}: stop {position} at cycle {cycle} finds {index - outputs} "
                      f"outputs owed, expected at least {owed}")
                bad += 1
        reported = " ".join(f"{index} ({index - outputs} owed)" for index, outputs, _ in stops)
        peak = max((max(abs(v) for pair in f for v in pair) for f in expected), default=0)
        print(f"case {number}: R={ratio} shift={shift} change at {change_at} "
              f"discarded {discard} and {' '.join(f'{g[0]}-{g[1]}' for g in gaps) or 'none'}, "
              f"{len(expected)} frames checked, {len(stops)} stops at "
              f"{reported or 'none'}, "
              f"peak |value| {peak}, {'ok' if not bad else 'MISMATCH'}")
        failures += bad
    print("CHECK PASSED" if not failures else "CHECK FAILED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
