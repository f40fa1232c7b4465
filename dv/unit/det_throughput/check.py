import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "det_common"))
import det_model as dm  # noqa: E402

LIMIT = 1024


def main():
    build = pathlib.Path(sys.argv[1])
    ok = dm.check(build)
    takes = [tuple(int(v) for v in line.split())
             for line in (build / "takes.txt").read_text().split("\n") if line]
    intervals = []
    for (cycle, pre, post, waiting), (next_cycle, next_pre, next_post, _) in zip(takes, takes[1:]):
        if pre and post and next_pre and next_post and waiting > 0:
            intervals.append(next_cycle - cycle)
    if len(intervals) < 8:
        print(f"only {len(intervals)} back-to-back samples with both references, need 8")
        return 1
    print(f"cycles per sample with both 4,096-sample references: max {max(intervals)}, "
          f"mean {sum(intervals) / len(intervals):.1f} over {len(intervals)} samples")
    if max(intervals) > LIMIT:
        print(f"over the {LIMIT}-cycle limit")
        ok = False
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
