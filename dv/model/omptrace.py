#!/usr/bin/env python3
"""Stop decisions of the device's OMP against the model's, from a bench built with OMP_TRACE."""
import argparse
import json
import struct
import sys
from pathlib import Path

import numpy as np

import toptest

BASEBAND_SCALE = 2.0 ** 30    # squared full scale of the 16-bit baseband, 1.0 in the model


def bits_float(text):
    return struct.unpack("<f", struct.pack("<I", int(text, 16)))[0]


def pilot_word(text):
    value = int(text, 16)
    re, im = value & 0xFFFF, value >> 16
    return complex(re - (re >> 15 << 16), im - (im >> 15 << 16))


def read_trace(path):
    """Channel blocks in the order the contexts finished their loads, keyed by (tag, blk, ch)."""
    pairs = {}
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        key = tuple(int(v) for v in fields[1:4])
        if fields[0] == "start":
            count = int(fields[8])
            pairs[key] = {"noise": bits_float(fields[4]), "y_exp": int(fields[5]),
                          "energy": [bits_float(fields[6])], "threshold": bits_float(fields[7]),
                          "pilots": np.array([pilot_word(v) for v in fields[9:9 + count]]),
                          "atoms": [], "dependent": False}
        elif fields[0] == "step":
            pair = pairs[key]
            if int(fields[6]):
                pair["dependent"] = True
            else:
                pair["atoms"].append(int(fields[4]))
                pair["energy"].append(bits_float(fields[5]))
    return pairs


def plain_omp(mode, pilots, threshold):
    """Double-precision OMP with the model's atoms and stop rule on any pilots and threshold."""
    delays = np.arange(mode.lg * mode.omp_o + 1)
    atoms = np.exp(-2j * np.pi * np.outer(mode.pilot_signed(), delays / mode.omp_o) / mode.n)
    residual, chosen = pilots.copy(), []
    energy = [float(np.vdot(pilots, pilots).real)]
    while len(chosen) < mode.s_max and energy[-1] >= threshold:
        corr = np.abs(atoms.conj().T @ residual)
        corr[chosen] = -1
        chosen.append(int(np.argmax(corr)))
        basis = atoms[:, chosen]
        gains = np.linalg.lstsq(basis, pilots, rcond=None)[0]
        residual = pilots - basis @ gains
        energy.append(float(np.vdot(residual, residual).real))
    return chosen, energy


def compare(folder):
    folder = Path(folder)
    meta = json.loads((folder / "expected.json").read_text())
    expected = np.load(folder / "expected.npz")
    pairs = read_trace(folder / "omp_trace.txt")
    tags = []
    for tag, _, _ in pairs:
        if tag not in tags:
            tags.append(tag)
    packets = [i for i, p in enumerate(meta["packets"]) if p["status"] == "ok"]
    rows = []
    for (tag, blk, ch), dev in pairs.items():
        index = packets[tags.index(tag)]
        params = meta["modes"][index] if "modes" in meta else meta["mode"]
        mode = toptest.mode_from_params(params)
        channels = [c for c in range(8) if (mode.hydro_mask >> c) & 1]
        i = channels.index(ch)
        scale = 2.0 ** (2 * dev["y_exp"])
        model_noise = expected[f"omp_noise_{index}"][blk][i] * BASEBAND_SCALE
        model_energy = np.array(meta["packets"][index]["omp_energy"][blk][i]) * BASEBAND_SCALE
        model_threshold = mode.omp_eta * mode.pilot_count * model_noise
        energy = np.array(dev["energy"]) * scale
        threshold = dev["threshold"] * scale
        raw_pilots = expected[f"omp_pilots_{index}"][blk][:, i]
        model_atoms, _ = plain_omp(mode, raw_pilots, model_threshold / BASEBAND_SCALE)

        # The rotation origins differ, so the model's pilots take the best complex scale.
        model_pilots = raw_pilots * np.vdot(raw_pilots, dev["pilots"]) / np.vdot(raw_pilots, raw_pilots)

        # double-precision OMP on the device's own pilots and noise word
        own_atoms, own_energy = plain_omp(mode, dev["pilots"], dev["threshold"])
        count, model_count = len(dev["atoms"]), len(model_energy) - 1
        decision = min(count, model_count)
        same = 0
        while same < decision and dev["atoms"][same] == model_atoms[same]:
            same += 1
        rows.append({
            "packet": index, "blk": blk, "ch": ch, "count": count, "model_count": model_count,
            "own_count": len(own_atoms), "dependent": dev["dependent"],
            "noise_ratio": dev["noise"] / model_noise, "threshold_ratio": threshold / model_threshold,
            "energy_ratio": [float(e / m) for e, m in zip(energy, model_energy)],
            "margin": float(energy[min(decision, len(energy) - 1)] / threshold),
            "model_margin": float(model_energy[decision] / model_threshold),
            "own_margin": float(own_energy[min(decision, len(own_energy) - 1)] / dev["threshold"]),
            "pilot_error": float(np.sum(np.abs(dev["pilots"] - model_pilots) ** 2)
                                 / (mode.pilot_count * model_noise / scale)),
            "own_energy_ratio": [float(e / o) for e, o in zip(dev["energy"], own_energy)],
            "same_atoms": same, "decision": decision,
            "margin_ratio": float(energy[decision] / threshold
                                  / (model_energy[decision] / model_threshold)) if same == decision else None,
        })
    return rows


def replay_case(folder):
    """The first job's blocks as an estimator test case: the mode and every channel's noise word,
    y_exp and pilots."""
    folder = Path(folder)
    meta = json.loads((folder / "expected.json").read_text())
    params = meta["modes"][0] if "modes" in meta else meta["mode"]
    mode = toptest.mode_from_params(params)
    subcarriers = mode.pilot_signed()
    if not np.array_equal(subcarriers, subcarriers[0] + mode.pilot_dp * np.arange(mode.pilot_count)):
        raise ValueError("the comb is not one run of signed subcarriers")
    pairs = read_trace(folder / "omp_trace.txt")
    tag = next(iter(pairs))[0]
    blocks = {}
    for (job, blk, ch), dev in sorted(pairs.items()):
        if job != tag:
            continue
        y_exp = dev["y_exp"]
        noise = struct.unpack("<I", struct.pack("<f", dev["noise"]))[0]
        blocks.setdefault(blk, {})[ch] = {
            "y_exp": y_exp, "noise": f"{noise:08x}",
            "pilots": [[int(v.real), int(v.imag)] for v in dev["pilots"]]}
    mask = 0
    for ch in blocks[0]:
        mask |= 1 << ch
    cfg = dict(n_log2=mode.n.bit_length() - 1, dp_log2=mode.pilot_dp.bit_length() - 1,
               o_log2=mode.omp_o.bit_length() - 1, k0=int(subcarriers[0]), P=mode.pilot_count,
               lg=mode.lg, s_max=mode.s_max, eta=int(round(mode.omp_eta * 256)), chan_mask=mask,
               blocks=len(blocks), cir_enable=1)
    return {"cfg": cfg, "blocks": [blocks[b] for b in sorted(blocks)]}


def summary(rows):
    noise = np.array([r["noise_ratio"] for r in rows]) - 1
    threshold = np.array([r["threshold_ratio"] for r in rows]) - 1
    own = np.concatenate([np.array(r["own_energy_ratio"]) - 1 for r in rows])
    print(f"{len(rows)} channel blocks, {sum(r['count'] == r['model_count'] for r in rows)} stop "
          f"with the model, {sum(r['count'] == r['own_count'] for r in rows)} with the "
          f"double-precision OMP on the device's pilots and noise")
    print(f"noise against the model: mean {noise.mean():+.4f}, sd {noise.std():.4f}, "
          f"range {noise.min():+.4f} to {noise.max():+.4f}")
    print(f"threshold against the model: mean {threshold.mean():+.4f}, sd {threshold.std():.4f}")
    print(f"E against the double-precision OMP on the device's pilots: mean {own.mean():+.2e}, "
          f"largest {np.abs(own).max():.2e}")
    agreed = [r for r in rows if r["margin_ratio"] is not None]
    margin = np.array([r["margin_ratio"] for r in agreed]) - 1
    energy = np.array([np.mean(np.array(r["energy_ratio"][1:r["same_atoms"] + 1]) - 1)
                       for r in agreed if r["same_atoms"]])
    print(f"E against the model while the atoms agree, mean of each pair: mean {energy.mean():+.4f}, "
          f"sd {energy.std():.4f}")
    print(f"E/T at the decision against the model's, {len(agreed)} pairs with the same atoms up to "
          f"it: mean {margin.mean():+.4f}, sd {margin.std():.4f}, median |.| "
          f"{np.median(np.abs(margin)):.4f}, largest |.| {np.abs(margin).max():.4f}")
    for r in rows:
        if r["count"] == r["model_count"]:
            continue
        ratio = np.array(r["energy_ratio"]) - 1
        print(f"{r['run']} packet {r['packet']} block {r['blk']} channel {r['ch']}: {r['count']} atoms, "
              f"model {r['model_count']}, own {r['own_count']}; E/T {r['margin']:.4f}, model "
              f"{r['model_margin']:.4f}, own {r['own_margin']:.4f}; noise {r['noise_ratio'] - 1:+.4f}, "
              f"E {ratio.mean():+.4f} mean over {len(ratio)}, pilot difference "
              f"{r['pilot_error']:.4f} of P sigma^2, atoms agree for {r['same_atoms']}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folders", nargs="+", help="run folders holding omp_trace.txt")
    parser.add_argument("--json", help="write every row to this file")
    parser.add_argument("--replay", help="write the first job of the first folder as a test case")
    args = parser.parse_args()
    rows = []
    for folder in args.folders:
        found = [dict(r, run=Path(folder).name) for r in compare(folder)]
        print(f"{folder}:")
        summary(found)
        rows += found
    if len(args.folders) > 1:
        print("all runs:")
        summary(rows)
    if args.json:
        Path(args.json).write_text(json.dumps(rows, indent=1))
    if args.replay:
        Path(args.replay).write_text(json.dumps(replay_case(args.folders[0])) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
