"""Sparse-channel pilot cases and a double-precision OMP reference for the estimator tests."""
import json
import pathlib
import struct

import numpy as np

NUM_CH = 8

# The pursuit stops at an atom whose energy orthogonal to the chosen ones is below this share of
# its own energy P, as the estimator's QR unit does.
DEPENDENT_SHARE = 2.0 ** -8


def signed_subcarriers(n):
    """Signed subcarrier f of every FFT bin, bin f mod N."""
    bins = np.arange(n)
    return np.where(bins >= n // 2, bins - n, bins)


def comb(cfg):
    """Signed pilot subcarriers k0 + p Dp."""
    return cfg["k0"] + (1 << cfg["dp_log2"]) * np.arange(cfg["P"])


def check_comb(cfg):
    n = 1 << cfg["n_log2"]
    subcarriers = comb(cfg)
    assert subcarriers[0] >= -(n // 2) and subcarriers[-1] <= n // 2 - 1, "comb outside the band"
    assert cfg["o_log2"] <= cfg["dp_log2"] and cfg["lg"] < n >> cfg["dp_log2"], "dictionary rule"


def pilot_phasors(k0, dp, pilots, o_log2, n_log2, atoms):
    """Dictionary columns a_q[p] = exp(-j 2 pi (k0 + p Dp) q / (O N)), k0 signed."""
    subcarriers = k0 + dp * np.arange(pilots)
    span = float(1 << (o_log2 + n_log2))
    return np.exp(-2j * np.pi * np.outer(subcarriers, np.asarray(atoms)) / span)


def orthogonal_share(dictionary, chosen, pick):
    """Energy of atom pick orthogonal to the chosen atoms, over its own energy."""
    atom = dictionary[:, pick]
    if not chosen:
        return 1.0
    prior = dictionary[:, chosen]
    rest = atom - prior @ np.linalg.lstsq(prior, atom, rcond=None)[0]
    return float(np.vdot(rest, rest).real / np.vdot(atom, atom).real)


def reference_omp(y, sigma2, cfg):
    """Greedy OMP with the estimator's atoms and stop rules, in double precision."""
    pilots = cfg["P"]
    dictionary = pilot_phasors(cfg["k0"], 1 << cfg["dp_log2"], pilots, cfg["o_log2"], cfg["n_log2"],
                               np.arange(cfg["lg"] * (1 << cfg["o_log2"]) + 1))
    threshold = cfg["eta"] / 256.0 * pilots * sigma2
    residual = y.copy()
    energy = float(np.vdot(y, y).real)
    chosen, gains, steps = [], np.zeros(0, complex), []
    while len(chosen) < cfg["s_max"] and energy >= threshold:
        corr = np.abs(dictionary.conj().T @ residual)
        corr[chosen] = -1.0
        pick = int(np.argmax(corr))
        share = orthogonal_share(dictionary, chosen, pick)
        if share < DEPENDENT_SHARE:
            steps.append({"corr": [], "energy": energy, "threshold": threshold, "dependent": share})
            return chosen, gains, steps
        steps.append({"corr": corr.tolist(), "energy": energy, "threshold": threshold,
                      "share": share})
        chosen.append(pick)
        columns = dictionary[:, chosen]
        gains = np.linalg.lstsq(columns, y, rcond=None)[0]
        residual = y - columns @ gains
        energy = float(np.vdot(residual, residual).real)
    steps.append({"corr": [], "energy": energy, "threshold": threshold})
    return chosen, gains, steps


def response(chosen, gains, cfg):
    """H(f) on the signed subcarriers, indexed by bin f mod N."""
    n = 1 << cfg["n_log2"]
    span = float(1 << (cfg["o_log2"] + cfg["n_log2"]))
    if not chosen:
        return np.zeros(n, complex)
    return np.exp(-2j * np.pi * np.outer(signed_subcarriers(n), chosen) / span) @ gains


def float_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def bits_float(bits):
    return struct.unpack("<f", struct.pack("<I", bits))[0]


def write_case(builddir, seed, cfg, snr_db=25.0, num_paths=5):
    """Write cfg.txt, blk_<b>.txt and the reference for one test case."""
    out = pathlib.Path(builddir)
    rng = np.random.default_rng(7000 + int(seed))
    n = 1 << cfg["n_log2"]
    mask = cfg["chan_mask"]
    check_comb(cfg)
    (out / "cfg.txt").write_text(" ".join(str(cfg[k]) for k in (
        "n_log2", "dp_log2", "o_log2", "k0", "P", "lg", "s_max", "eta", "chan_mask", "blocks",
        "cir_enable")) + "\n")
    bins = comb(cfg) % n
    reference = []
    for blk in range(cfg["blocks"]):
        lines = []
        for ch in range(NUM_CH):
            if not (mask >> ch) & 1:
                continue
            # Paths inside the guard, the last one exactly at its edge.
            delays = np.sort(rng.uniform(0.0, cfg["lg"], num_paths - 1))
            delays = np.append(delays, float(cfg["lg"]))
            power = np.exp(-delays / max(cfg["lg"], 1) * 1.5)
            power[-1] = max(power[-1], 0.15)
            gains = np.sqrt(power / 2) * (rng.standard_normal(num_paths) +
                                          1j * rng.standard_normal(num_paths))
            true_h = np.exp(-2j * np.pi * np.outer(signed_subcarriers(n), delays) / n) @ gains
            signal_power = np.mean(np.abs(true_h[bins]) ** 2)
            sigma2 = signal_power * 10 ** (-snr_db / 10)
            level = 10 ** rng.uniform(-3.0, 3.0)
            noise = np.sqrt(sigma2 / 2) * (rng.standard_normal(cfg["P"]) +
                                           1j * rng.standard_normal(cfg["P"]))
            observed = (true_h[bins] + noise) * level
            true_h = true_h * level
            sigma2_abs = np.float32(sigma2 * level * level)
            peak = max(np.max(np.abs(observed.real)), np.max(np.abs(observed.imag)))
            y_exp = int(np.ceil(np.log2(peak / 16000.0)))
            mant_re = np.clip(np.round(observed.real / 2.0 ** y_exp), -32768, 32767).astype(int)
            mant_im = np.clip(np.round(observed.imag / 2.0 ** y_exp), -32768, 32767).astype(int)
            lines.append(f"{y_exp} {float_bits(float(sigma2_abs)):08x}")
            lines.extend(f"{a} {b}" for a, b in zip(mant_re, mant_im))
            y = mant_re + 1j * mant_im
            sigma2_mant = float(sigma2_abs) * 2.0 ** (-2 * y_exp)
            chosen, x, steps = reference_omp(y, sigma2_mant, cfg)
            h_ref = response(chosen, x, cfg) * 2.0 ** y_exp
            reference.append({
                "blk": blk, "ch": ch, "y_exp": y_exp, "chosen": chosen,
                "gains": [[v.real * 2.0 ** y_exp, v.imag * 2.0 ** y_exp] for v in x],
                "steps": steps,
                "h_ref": [[v.real, v.imag] for v in h_ref],
                "h_true": [[v.real, v.imag] for v in true_h]})
        (out / f"blk_{blk}.txt").write_text("\n".join(lines) + "\n")
    (out / "ref.json").write_text(json.dumps({"cfg": cfg, "blocks": reference}))


def read_outputs(builddir):
    out = pathlib.Path(builddir)
    blocks, aborted = {}, set()
    current = None
    for line in (out / "out.txt").read_text().split("\n"):
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "A":
            aborted.add(int(fields[1]))
        elif fields[0] == "B":
            current = (int(fields[1]), int(fields[2]))
            blocks[current] = {"h_exp": int(fields[3]), "paths": int(fields[4]), "h": []}
        else:
            blocks[current]["h"].append(int(fields[0]) + 1j * int(fields[1]))
    cir = []
    for line in (out / "cir.txt").read_text().split("\n"):
        fields = line.split()
        if fields:
            cir.append((int(fields[1]), int(fields[2]), int(fields[3]),
                        bits_float(int(fields[4], 16)), bits_float(int(fields[5], 16)),
                        int(fields[6])))
    cycles = [tuple(int(v) for v in line.split()[1:])
              for line in (out / "cycles.txt").read_text().split("\n") if line.strip()]
    return blocks, aborted, cir, cycles


def read_energies(builddir):
    """Residual energy and stop threshold of every channel block, by the number of atoms."""
    energies = {}
    for line in (pathlib.Path(builddir) / "energy.txt").read_text().split("\n"):
        fields = line.split()
        if not fields:
            continue
        key = (int(fields[1]), int(fields[2]))
        energies.setdefault(key, []).append((int(fields[3]), bits_float(int(fields[4], 16)),
                                             bits_float(int(fields[5], 16))))
    return energies


def dependent_stop(steps, count):
    """True when the reference stops at a dependent atom after count atoms, or when the share of
    its atom there lies within a factor of two of the floor, where the 18-bit Gram sums decide."""
    if count >= len(steps):
        return False
    share = steps[count].get("dependent", steps[count].get("share", 1.0))
    if "dependent" in steps[count]:
        return True
    return share < 2.0 * DEPENDENT_SHARE


def db(num, den):
    return 10.0 * np.log10(max(num, 1e-30) / max(den, 1e-30))


def block_name(key):
    blk, channel = key
    return f"block{blk}.channel{channel}"


def check_case(builddir, near_tie=0.98, gain_tol=2e-3, h_margin_db=1.0, h_fraction=0.95,
               h_pair_db=-40.0, energy_tol=1e-4):
    """Compare the estimator's outputs with the reference. Returns the number of failures, each
    printed as a named check."""
    out = pathlib.Path(builddir)
    ref = json.loads((out / "ref.json").read_text())
    cfg = ref["cfg"]
    blocks, aborted, cir, cycles = read_outputs(builddir)
    energies = read_energies(builddir)
    failed = []

    def fail(name, text):
        failed.append(name)
        print(f"CHECK FAIL {name}: {text}")

    if not cfg["cir_enable"] and cir:
        fail("cir_disabled", "CIR entries with the CIR output disabled")
    n = 1 << cfg["n_log2"]
    dp = 1 << cfg["dp_log2"]
    band = np.arange(cfg["k0"], cfg["k0"] + dp * (cfg["P"] - 1) + 1) % n
    ties = 0
    within = 0
    counted = 0
    worst_gain = 0.0
    worst_margin = -99.0
    worst_pair = -999.0
    used = set()
    worst_energy = 0.0
    worst_threshold = 0.0
    # Invariant on every channel block, aborted ones too: E never increases.
    for key, trace in sorted(energies.items()):
        counts = [t[0] for t in trace]
        if counts != list(range(len(counts))):
            fail(f"{block_name(key)}.energy_order", f"energy updates out of order {counts}")
        for (k, before, _), (_, after, _) in zip(trace, trace[1:]):
            if after > before:
                fail(f"{block_name(key)}.energy_rise",
                     f"residual energy rose from {before:.6g} to {after:.6g} at atom {k + 1}")
    for entry in ref["blocks"]:
        key = (entry["blk"], entry["ch"])
        if entry["blk"] in aborted:
            continue
        if key not in blocks:
            fail(f"{block_name(key)}.output", "no output")
            continue
        dut = blocks[key]
        chosen = entry["chosen"]
        # CIR entries of this channel, in order
        paths = dut["paths"]
        picked = [i for i, e in enumerate(cir) if e[0] == entry["blk"] and e[1] == entry["ch"]]
        used.update(picked)
        entries = [cir[i][1:] for i in picked]
        delays = [e[1] for e in entries]
        if cfg["cir_enable"] and len(entries) != paths:
            fail(f"{block_name(key)}.cir_count", f"CIR entries do not match paths {paths}")
            continue
        if cfg["cir_enable"] and len(set(delays)) != len(delays):
            fail(f"{block_name(key)}.atoms", f"an atom was picked twice {delays}")
        # Stop rule on the design's own energies, and the energies against the model's
        trace = energies.get(key, [])
        if len(trace) != paths + 1:
            fail(f"{block_name(key)}.energy_count",
                 f"{len(trace)} energy updates for {paths} paths")
        else:
            for k, energy, threshold in trace[:-1]:
                if energy < threshold:
                    fail(f"{block_name(key)}.stop",
                         f"went on after E {energy:.6g} < T {threshold:.6g} at {k}")
            last_k, last_energy, last_threshold = trace[-1]
            if last_k < cfg["s_max"] and last_energy >= last_threshold:
                if dependent_stop(entry["steps"], last_k):
                    print(f"block {key}: stopped at a dependent atom after {last_k} atoms")
                else:
                    fail(f"{block_name(key)}.stop", f"stopped at {last_k} atoms with E "
                         f"{last_energy:.6g} >= T {last_threshold:.6g}")
            model_threshold = entry["steps"][0]["threshold"]
            if model_threshold > 0:
                error = abs(trace[0][2] - model_threshold) / model_threshold
                worst_threshold = max(worst_threshold, error)
                if error > 1e-5:
                    fail(f"{block_name(key)}.threshold",
                         f"T {trace[0][2]:.6g} against {model_threshold:.6g}")
            same = 0
            while same < min(len(delays), len(chosen)) and delays[same] == chosen[same]:
                same += 1
            # The design subtracts |z_k|^2 from ||y||^2 in single precision, with z_k
            # projected on the stored residual, so its error is held against ||y||^2.
            start_energy = entry["steps"][0]["energy"]
            for k, energy, _ in trace[:same + 1]:
                if k < len(entry["steps"]) and start_energy > 0:
                    error = abs(energy - entry["steps"][k]["energy"]) / start_energy
                    worst_energy = max(worst_energy, error)
                    if error > energy_tol:
                        fail(f"{block_name(key)}.energy", f"E after {k} atoms {energy:.6g} "
                             f"against {entry['steps'][k]['energy']:.6g}")
        tie = False
        if delays != chosen and cfg["cir_enable"]:
            steps = entry["steps"]
            first = next((i for i in range(min(len(delays), len(chosen))) if delays[i] != chosen[i]),
                         min(len(delays), len(chosen)))
            if first < min(len(delays), len(chosen)):
                corr = steps[first]["corr"]
                ratio = corr[delays[first]] / corr[chosen[first]]
                tie = ratio >= near_tie
                why = f"step {first}: atom {delays[first]} against {chosen[first]}, ratio {ratio:.4f}"
            else:
                step = steps[first]
                ratio = step["energy"] / step["threshold"]
                tie = abs(ratio - 1.0) < 0.02
                why = f"stop after {len(delays)} against {len(chosen)}, E/T {ratio:.4f}"
                share = step.get("dependent", step.get("share", 1.0))
                if share < 2.0 * DEPENDENT_SHARE:
                    tie = share > 0.5 * DEPENDENT_SHARE
                    why += f", orthogonal share {share:.3g} against {DEPENDENT_SHARE:.3g}"
            if tie:
                ties += 1
                print(f"near tie in block {key}: {why}")
            else:
                fail(f"{block_name(key)}.atoms", f"atoms {delays} against {chosen} ({why})")
        elif not cfg["cir_enable"] and paths != len(chosen):
            fail(f"{block_name(key)}.paths", f"{paths} paths against {len(chosen)}")
        if cfg["cir_enable"] and not tie and delays == chosen and chosen:
            ref_gains = np.array([g[0] + 1j * g[1] for g in entry["gains"]])
            dut_gains = np.array([e[2] + 1j * e[3] for e in entries])
            error = np.max(np.abs(dut_gains - ref_gains)) / np.max(np.abs(ref_gains))
            worst_gain = max(worst_gain, error)
            if error > gain_tol:
                fail(f"{block_name(key)}.gain", f"gain error {error:.2e} of the largest gain")
        # Frequency response against the true channel, over the pilot band
        h_dut = np.array(dut["h"]) * 2.0 ** dut["h_exp"]
        h_ref = np.array([v[0] + 1j * v[1] for v in entry["h_ref"]])
        h_true = np.array([v[0] + 1j * v[1] for v in entry["h_true"]])
        power = np.sum(np.abs(h_true[band]) ** 2)
        err_dut = db(np.sum(np.abs(h_dut[band] - h_true[band]) ** 2), power)
        err_ref = db(np.sum(np.abs(h_ref[band] - h_true[band]) ** 2), power)
        err_pair = db(np.sum(np.abs(h_dut[band] - h_ref[band]) ** 2), np.sum(np.abs(h_ref[band]) ** 2))
        margin = err_dut - err_ref
        worst_margin = max(worst_margin, margin)
        # Every bin against the reference when the atoms agree
        if not chosen and np.any(h_dut != 0):
            fail(f"{block_name(key)}.response", "nonzero H without paths")
        elif cfg["cir_enable"] and not tie and delays == chosen and chosen:
            err_full = db(np.sum(np.abs(h_dut - h_ref) ** 2), np.sum(np.abs(h_ref) ** 2))
            worst_pair = max(worst_pair, err_full)
            if err_full > h_pair_db:
                fail(f"{block_name(key)}.response",
                     f"H over all bins {err_full:.1f} dB from the reference")
        counted += 1
        within += margin <= h_margin_db
        print(f"block {key}: paths {paths}/{len(chosen)} H error {err_dut:.2f} dB, reference "
              f"{err_ref:.2f} dB, against reference {err_pair:.1f} dB")
    if cfg["cir_enable"]:
        stray = [i for i, e in enumerate(cir) if i not in used and e[0] not in aborted]
        if stray:
            fail("cir_stray", f"{len(stray)} CIR entries belong to no channel")
        for blk in sorted({e[0] for e in cir} - aborted):
            flags = [e[5] for e in cir if e[0] == blk]
            if flags != [0] * (len(flags) - 1) + [1]:
                fail(f"block{blk}.last_flags", f"last flags {flags}")
        print(f"CIR entries {len(cir)}")
    if counted == 0 or within < h_fraction * counted:
        fail("response_fraction", f"H within {h_margin_db} dB in {within} of {counted} blocks")
    for blk, count, was_aborted in cycles:
        print(f"cycles block {blk}: {count}{' (aborted)' if was_aborted else ''}")
    pair = f"{worst_pair:.1f} dB" if worst_pair > -999.0 else "not compared"
    print(f"energy against the model: worst difference {worst_energy:.2e} of ||y||^2, threshold "
          f"{worst_threshold:.2e} of the model's")
    print(f"summary: {counted} channel blocks, {within} within {h_margin_db} dB, worst margin "
          f"{worst_margin:.2f} dB, worst gain error {worst_gain:.2e}, worst H against reference "
          f"{pair}, near ties {ties}")
    return len(failed)


def write_replay(builddir, case):
    """Write cfg.txt, blk_<b>.txt and the reference for a recorded case: the mode and, per block
    and channel, the noise word, y_exp and pilot mantissas that eu_omp read at the top level."""
    out = pathlib.Path(builddir)
    cfg = case["cfg"]
    check_comb(cfg)
    (out / "cfg.txt").write_text(" ".join(str(cfg[k]) for k in (
        "n_log2", "dp_log2", "o_log2", "k0", "P", "lg", "s_max", "eta", "chan_mask", "blocks",
        "cir_enable")) + "\n")
    reference = []
    for blk, block in enumerate(case["blocks"]):
        lines = []
        for ch in range(NUM_CH):
            if not (cfg["chan_mask"] >> ch) & 1:
                continue
            entry = block[str(ch)]
            lines.append(f"{entry['y_exp']} {entry['noise']}")
            lines.extend(f"{re} {im}" for re, im in entry["pilots"])
            y = np.array([re + 1j * im for re, im in entry["pilots"]])
            sigma2 = bits_float(int(entry["noise"], 16)) * 2.0 ** (-2 * entry["y_exp"])
            chosen, x, steps = reference_omp(y, sigma2, cfg)
            h_ref = response(chosen, x, cfg) * 2.0 ** entry["y_exp"]
            reference.append({
                "blk": blk, "ch": ch, "y_exp": entry["y_exp"], "chosen": chosen,
                "gains": [[v.real * 2.0 ** entry["y_exp"], v.imag * 2.0 ** entry["y_exp"]] for v in x],
                "steps": steps, "h_ref": [[v.real, v.imag] for v in h_ref]})
        (out / f"blk_{blk}.txt").write_text("\n".join(lines) + "\n")
    (out / "ref.json").write_text(json.dumps({"cfg": cfg, "blocks": reference}))


def check_stops(builddir, margin=5e-3, near_tie=0.98, gain_tol=2e-3, h_pair_db=-40.0):
    """Stop decisions of a recorded case against the reference on the same inputs.

    Every E/T of the design must lie within margin of the reference's while the atoms agree, and
    the design must stop where the reference does unless the reference's E/T there lies within
    margin of 1. Returns the number of failures."""
    out = pathlib.Path(builddir)
    ref = json.loads((out / "ref.json").read_text())
    cfg = ref["cfg"]
    blocks, _, cir, _ = read_outputs(builddir)
    energies = read_energies(builddir)
    failures, ties, worst, closest = 0, 0, 0.0, np.inf
    for entry in ref["blocks"]:
        key = (entry["blk"], entry["ch"])
        steps, chosen = entry["steps"], entry["chosen"]
        entries = [e[1:] for e in cir if e[0] == entry["blk"] and e[1] == entry["ch"]]
        delays = [e[1] for e in entries]
        trace = energies.get(key, [])
        if key not in blocks or len(trace) != len(delays) + 1:
            print(f"FAIL block {key}: {len(trace)} energy updates for {len(delays)} paths")
            failures += 1
            continue
        same = 0
        while same < min(len(delays), len(chosen)) and delays[same] == chosen[same]:
            same += 1

        # atoms
        if same < min(len(delays), len(chosen)):
            corr = steps[same]["corr"]
            ratio = corr[delays[same]] / corr[chosen[same]]
            if ratio >= near_tie:
                ties += 1
                print(f"near tie in block {key}: step {same}, atom {delays[same]} against "
                      f"{chosen[same]}, ratio {ratio:.4f}")
            else:
                print(f"FAIL block {key}: atoms {delays} against {chosen}")
                failures += 1
            continue

        # energies and the stop
        for k, energy, threshold in trace[:same + 1]:
            error = abs(energy / threshold - steps[k]["energy"] / steps[k]["threshold"])
            worst = max(worst, error)
            if error > margin:
                print(f"FAIL block {key}: E/T after {k} atoms {energy / threshold:.5f} against "
                      f"{steps[k]['energy'] / steps[k]['threshold']:.5f}")
                failures += 1
        decision = steps[same]["energy"] / steps[same]["threshold"]
        closest = min(closest, abs(decision - 1.0))
        if len(delays) != len(chosen):
            if abs(decision - 1.0) < margin:
                ties += 1
                print(f"near tie in block {key}: stop after {len(delays)} against {len(chosen)}, "
                      f"E/T {decision:.5f}")
            else:
                print(f"FAIL block {key}: stop after {len(delays)} atoms against {len(chosen)}, "
                      f"E/T {trace[same][1] / trace[same][2]:.5f} against {decision:.5f}")
                failures += 1
            continue

        # gains and H
        if chosen:
            ref_gains = np.array([g[0] + 1j * g[1] for g in entry["gains"]])
            dut_gains = np.array([e[2] + 1j * e[3] for e in entries])
            error = np.max(np.abs(dut_gains - ref_gains)) / np.max(np.abs(ref_gains))
            if error > gain_tol:
                print(f"FAIL block {key}: gain error {error:.2e} of the largest gain")
                failures += 1
            h_dut = np.array(blocks[key]["h"]) * 2.0 ** blocks[key]["h_exp"]
            h_ref = np.array([v[0] + 1j * v[1] for v in entry["h_ref"]])
            error = db(np.sum(np.abs(h_dut - h_ref) ** 2), np.sum(np.abs(h_ref) ** 2))
            if error > h_pair_db:
                print(f"FAIL block {key}: H over all bins {error:.1f} dB from the reference")
                failures += 1
        print(f"block {key}: {len(delays)} atoms as the reference, E/T at the stop "
              f"{trace[-1][1] / trace[-1][2]:.5f} against {steps[-1]['energy'] / steps[-1]['threshold']:.5f}")
    print(f"summary: {len(ref['blocks'])} channel blocks, worst E/T difference {worst:.2e}, "
          f"closest reference stop margin {closest:.4f}, near ties {ties}")
    return failures
