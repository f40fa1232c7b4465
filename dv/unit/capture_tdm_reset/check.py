import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "capture_ddc"))
from ddc_model import ddc  # noqa: E402


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def main():
    out = pathlib.Path(sys.argv[1])
    params = (out / "params.txt").read_text().split("\n")
    ratio, shift, word = params[0].split()
    ratio, shift, word = int(ratio), int(shift), int(word, 16)
    taps = [int(v) for v in params[1].split()]
    frames = [[int(v) for v in row.split()]
              for row in (out / "taken.txt").read_text().split("\n") if row.strip()]
    expected = ddc(frames, word, ratio, shift, taps)
    got = []
    for row in (out / "out.txt").read_text().split("\n"):
        if not row.strip():
            continue
        fields = row.split()
        values = [signed(int(v, 16), 16) for v in fields[1:]]
        got.append((int(fields[0]), [(values[2 * c], values[2 * c + 1]) for c in range(8)]))
    bad = 0
    if len(got) != len(expected):
        print(f"{len(got)} output frames, expected {len(expected)} from {len(frames)} taken")
        bad += 1
    for position, ((index, frame), model) in enumerate(zip(got, expected)):
        if index != position:
            print(f"frame {position} carries index {index}")
            bad += 1
        if frame != model:
            bad += 1
            if bad < 6:
                print(f"frame {position} differs\n  rtl   {frame}\n  model {model}")
    print(f"R={ratio}: {len(frames)} frames taken, {len(expected)} outputs checked, "
          f"{'ok' if not bad else 'MISMATCH'}")
    print("CHECK PASSED" if not bad else "CHECK FAILED")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
