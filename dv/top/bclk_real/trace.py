#!/usr/bin/env python3
"""Peak times and scale of a bclk_real run, device against model, and the spread of the coarse
scale over other draws of the bench's own noise."""
import argparse
import json
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import testscript  # noqa: E402,F401
import numpy as np  # noqa: E402

import benchtest  # noqa: E402
import descriptor  # noqa: E402
import doppler_trials  # noqa: E402
import receiver  # noqa: E402
import scene  # noqa: E402
from topcheck import SCALE_TO_PLANT  # noqa: E402

TIME_MASK = (1 << 56) - 1
BASEBAND_SCALE = 2 ** 15   # model full scale 1.0 against the device's 16-bit baseband
SEARCH_FROM = 150          # baseband samples, past the start-up of the DDC on silent frames
SAME_PATH_SAMPLES = 2.0    # an interval further than this from the plant's took two paths


def specified_scale(mode, bb):
    """Model detector and the specified detector rules (sum shifted right by 3, hold window of
    det_hold + 1 positions, same-path rule, 8-tap fine timing) on one baseband."""
    words = np.round(bb[SEARCH_FROM:] * BASEBAND_SCALE)
    found = doppler_trials.float_estimates(mode, words.real, words.imag, w_r=0)
    return found["model_scale"], found["spec_scale"]


def redraws(mode, adc, clean, count, seed):
    """Scales of the bench's noise-free frames plus its noise, each channel's noise taken from
    another channel, circularly shifted and possibly negated."""
    noise = adc - clean
    frames, channels = adc.shape
    rng = np.random.default_rng(seed)
    rows = []
    for _ in range(count):
        shift = rng.integers(0, frames, channels)
        order = rng.permutation(channels)
        sign = rng.choice([-1, 1], channels)
        drawn = np.stack([sign[h] * np.roll(noise[:, order[h]], shift[h]) for h in range(channels)],
                         axis=1)
        rows.append(specified_scale(mode, receiver.ddc(mode, clean + drawn)))
    return np.array(rows)


def summary(name, errors, mode, limit):
    same = np.abs(errors) * mode.l_nom < SAME_PATH_SAMPLES
    kept = np.abs(errors[same])
    print(f"{name}: {same.sum()} of {len(errors)} on one path at both ends, |scale - plant| "
          f"median {np.median(kept):.2e}, 95th percentile {np.percentile(kept, 95):.2e}, largest "
          f"{kept.max():.2e}, {int(np.sum(np.abs(errors) > limit))} above {limit:.0e}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", type=Path, help="the test's build folder after a run")
    parser.add_argument("--draws", type=int, default=200)
    parser.add_argument("--seed", type=int, default=5)
    args = parser.parse_args()
    out = args.build

    meta = json.loads((out / "expected.json").read_text())
    mode = benchtest.load(out).mode
    setting = scene.read(out / "scene.txt")
    stream = benchtest.read_stream(out, setting, mode=mode)
    packet = meta["packets"][0]
    plant = packet["plant_scale"]

    # completion against the model's job record
    cpl = descriptor.unpack_completion(descriptor.read_dump(out / "desc_0.hex"))
    device_pre = (cpl["t_pre"] & TIME_MASK) / 256
    device_post = (cpl["t_post"] & TIME_MASK) / 256
    model_pre, model_post = packet["job_t_pre"], packet["job_t_post"]
    print(f"L_nom {mode.l_nom}, refinement pass {'on' if mode.refine_enable else 'off'}, "
          f"plant {plant:+.7f}")
    print(f"device t_pre {device_pre:.5f} t_post {device_post:.5f} interval {device_post - device_pre:.5f} "
          f"scale {cpl['ratio'] / 2 ** 32 - 1:+.7f}")
    print(f"model  t_pre {model_pre:.5f} t_post {model_post:.5f} interval {model_post - model_pre:.5f} "
          f"scale {packet['scale']:+.7f}")
    print(f"device minus model: t_pre {device_pre - model_pre:+.5f}, t_post {device_post - model_post:+.5f}, "
          f"interval {(device_post - device_pre) - (model_post - model_pre):+.5f} samples")

    # the same rules without noise, and the old model interpolator with it
    noisy = receiver.ddc(mode, stream.adc)
    clean = receiver.ddc(mode, stream.clean)
    for name, bb in (("bench samples", noisy), ("noise-free samples", clean)):
        model, specified = specified_scale(mode, bb)
        print(f"{name}: model detector {model - plant:+.2e}, specified rules {specified - plant:+.2e} "
              f"from the plant")
    found = receiver.detect(mode, noisy)[0]
    x = noisy[:, [c for c in range(8) if (mode.det_mask >> c) & 1]].sum(axis=1)
    kaiser = [receiver.band_limited_peak(receiver.correlate(x, mode.tables[ref])[0], int(round(t)))
              for ref, t in (("pre", found.t_pre), ("post", found.t_post))]
    old = receiver.doppler_scale(mode, *kaiser)
    print(f"32-tap Kaiser peaks on the bench samples: scale {old:+.7f}, {old - packet['scale']:+.2e} "
          f"from the model, {old - plant:+.2e} from the plant")

    # spread over the noise
    rows = redraws(mode, stream.adc.astype(np.int64), stream.clean.astype(np.int64), args.draws,
                   args.seed)
    summary("model detector", rows[:, 0] - plant, mode, SCALE_TO_PLANT)
    summary("specified rules", rows[:, 1] - plant, mode, SCALE_TO_PLANT)
    return 0


if __name__ == "__main__":
    sys.exit(main())
