#!/usr/bin/env python3
"""RTL sweep on the shared top-level bench, against the reference receiver on the same samples."""
import os

# One BLAS thread: OMP's small products slow down badly when threads compete on a shared machine.
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import argparse
import concurrent.futures
import copy
import importlib.util
import json
import subprocess
import sys
import time
import traceback
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv"))

import descriptor  # noqa: E402
import run_tests  # noqa: E402
import scene  # noqa: E402
import sweep  # noqa: E402
import toptest  # noqa: E402
from topcheck import (OMP_FRACTION, OMP_MARGIN_DB, POST_SNR_DB, SCALE_TO_MODEL,  # noqa: E402
                      SIGN_AGREEMENT, SIGN_MAGNITUDE, MEAN_ABS_LIMIT, cir_response, group_cir,
                      shape_error_db, unpack_snapshot)

BENCH = ROOT / "dv" / "top" / "bench"
BCLK_RATIO = 2
LEAD_FB = 120
LEAD_SPARE_FB = 32
TAIL_FB = 200
PATHS = 5


def load_reference_run():
    """The shared bench's reference run, kept in the worked example of the bench."""
    path = ROOT / "dv" / "top" / "e2e_sv" / "check.py"
    sys.path.insert(0, str(path.parent))
    spec = importlib.util.spec_from_file_location("e2e_sv_check", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module.reference_run


# STIMULUS
def lead_fb(mode):
    """Samples ahead of the preamble, which with the pass also hold the preamble span's reach of
    W_r and half the prototype."""
    if not mode.refine_enable:
        return LEAD_FB
    return max(LEAD_FB, mode.refine_win + mode.rs_taps // 2 + LEAD_SPARE_FB)


def write_point(point, out, seed):
    """Scene, host configuration and dump list. The LLR gain comes from a model run on the
    Python plant with the same settings, because the configuration is written before the bench
    makes its samples."""
    mode = copy.deepcopy(point["mode"])
    toptest.modes.build_tables(mode)
    if mode.reference == "hfm":
        toptest.modes.use_hfm(mode, mode.sweep_hz)
    else:
        mode.sweep_delay = toptest.receiver.sweep_delay(mode)
    rng = np.random.default_rng(seed)
    channel = toptest.standard_plants(mode, 1, rng, scale=point["scale"], snr_db=point["snr_db"],
                                      paths=min(PATHS, mode.s_max))[0]
    channel.level_dbfs = point["adc_level_dbfs"]
    tx_seed, plant_seed = (int(s) for s in rng.integers(1, 2 ** 31, 2))

    # The model may find a spurious packet after the postamble, which leaves packet 0 as it is.
    trial = toptest.Setup(mode, [channel])
    peak_dbfs = float("nan")
    try:
        toptest.run_model(trial, seed, lead_fb=lead_fb(mode))
    except RuntimeError:
        pass
    if trial.scene is not None:
        peak = np.max(np.abs(trial.scene.adc))
        peak_dbfs = float(20 * np.log10(max(peak, 1) / toptest.plant.ADC_MAX))
    mode.llr_gain = toptest.choose_llr_gain(trial.results)

    scene.write(out / "scene.txt", tx_seed, plant_seed, channel, 1, lead_fb(mode), 0, tail_fb(mode),
                point["snr_db"], extra=[("adc_level_dbfs", point["adc_level_dbfs"])])
    setup = toptest.Setup(mode, [channel])
    toptest.host_config(setup, toptest.load_regs(), descriptors=1).save(out / "config.txt")
    (out / "dumps.txt").write_text(toptest.dump_list(setup, 1))
    return mode, peak_dbfs


def tail_fb(mode):
    """Samples after the packet. The bench waits for the job only while its stream lasts, so the
    tail covers the latency target, one air time. Frames after the job cost no simulation."""
    return TAIL_FB + mode.packet_fb


def cycle_budget(mode):
    """Core cycles of the whole stream and the bench's own allowance, plus the dumps."""
    frames = (lead_fb(mode) + mode.packet_fb * 1.02 + tail_fb(mode)) * 2 * mode.cic_ratio
    return int(frames * 64 * BCLK_RATIO + 5_000_000)


# FIGURES
def measure(out, mode, reference_run):
    setting = scene.read(out / "scene.txt")
    setup, frames, clean_frames = reference_run(out, mode, setting)
    figures = {"model_packets": len(setup.results)}
    if frames != clean_frames or not setup.results or setup.results[0].status != "ok":
        figures["problem"] = (f"model found {len(setup.results)} packets, status "
                              f"{[r.status for r in setup.results]}, {frames}/{clean_frames} frames")
        return figures, []
    result, clean = setup.results[0], setup.clean_results[0]
    sent = setup.scene.packets[0]
    cpl = descriptor.unpack_completion(descriptor.read_dump(out / "desc_0.hex"))
    figures["status"] = cpl["status"]
    figures["blocks"] = cpl["blocks"]
    plant_scale = setting["path"][0][3]
    figures["scale"] = cpl["ratio"] / 2 ** 32 - 1
    figures["scale_model"] = float(result.scale)
    figures["scale_plant"] = plant_scale

    # LLRs
    got = descriptor.llr_bytes_to_int(descriptor.read_dump(out / "llr_0.hex"), len(result.llr))
    strong = np.abs(result.llr) >= SIGN_MAGNITUDE
    figures["llr_bytes"] = cpl["llr_bytes"]
    figures["llr_expected"] = len(result.llr)
    figures["llr_strong"] = int(strong.sum())
    figures["llr_sign"] = float(np.mean(np.sign(got[strong]) == np.sign(result.llr[strong]))) \
        if strong.any() else float("nan")
    figures["llr_mad"] = float(np.mean(np.abs(got - result.llr)))
    figures["bit_errors_model"] = int(np.sum((result.llr_float < 0).astype(int) != sent.bits))

    # OMP response per block and channel
    channels = [c for c in range(8) if (result.chan_mask >> c) & 1]
    cir = descriptor.unpack_cir(descriptor.read_dump(out / "cir_0.hex"),
                                cpl["cir_bytes"] // descriptor.CIR_ENTRY_BYTES)
    groups = group_cir(cir, mode.nblk, channels)
    used = np.flatnonzero(mode.tables["map"] != 0)
    excess = []
    for blk in range(mode.nblk):
        truth = clean.y[blk] / np.where(sent.symbols[blk][:, None] == 0, 1, sent.symbols[blk][:, None])
        for i, channel in enumerate(channels):
            model_db = shape_error_db(result.h[blk][used, i], truth[used, i])
            if (blk, channel) not in groups:
                excess.append(float("inf"))
                continue
            rtl_db = shape_error_db(cir_response(mode, groups[(blk, channel)])[used], truth[used, i])
            excess.append(float(rtl_db - model_db))
    figures["omp_pairs"] = len(excess)
    figures["omp_within"] = int(sum(e <= OMP_MARGIN_DB for e in excess))
    figures["omp_worst"] = float(max(excess))

    # post-equalization SNR from the snapshot
    data = mode.data_bins()
    symbols = np.concatenate([sent.symbols[b][data] for b in range(mode.nblk)])
    x = unpack_snapshot(descriptor.read_dump(out / "snap_0.hex"), len(symbols))
    error = max(float(np.sum(np.abs(x - symbols) ** 2)), 1e-30)
    figures["snr_rtl"] = float(10 * np.log10(np.sum(np.abs(symbols) ** 2) / error)) \
        if np.all(np.isfinite(x)) else float("nan")
    figures["snr_model"] = float(result.post_snr_db)

    # latency against the packet's air time
    figures["latency"] = int(cpl["done_cycle"] - cpl["post_cycle"])
    figures["air"] = float(mode.packet_fb / mode.fb * toptest.modes.CORE_HZ)
    return figures, excess


def verdicts(fig):
    """Pass or miss per target. The OMP target is taken over the whole sweep, so a point only
    reports its own fraction."""
    if "problem" in fig or "status" not in fig:
        return {"run": False}
    return {
        "status": fig["status"] == 0 and fig["blocks"] == fig.get("nblk", fig["blocks"]),
        "snr": abs(fig["snr_rtl"] - fig["snr_model"]) <= POST_SNR_DB,
        "llr": fig["llr_sign"] >= SIGN_AGREEMENT and fig["llr_mad"] <= MEAN_ABS_LIMIT
        and fig["llr_bytes"] == fig["llr_expected"],
        "scale": abs(fig["scale"] - fig["scale_model"]) <= SCALE_TO_MODEL,
        "latency": 0 < fig["latency"] <= fig["air"],
    }


# ONE POINT
def run_point(point, model, build, seed, reference_run, keep=""):
    """keep is "passed" to reuse the runs that have figures without a problem, "all" to reuse
    every run that has figures."""
    name = point["name"]
    out = build / name / f"seed_{seed}"
    out.mkdir(parents=True, exist_ok=True)
    if keep and (out / "figures.json").exists():
        fig = json.loads((out / "figures.json").read_text())
        if "problem" not in fig or keep == "all":
            return fig, fig.pop("excess", [])
    for stale in ("desc_0.hex", "llr_0.hex", "cir_0.hex", "snap_0.hex", "adc.hex", "adc_clean.hex"):
        (out / stale).unlink(missing_ok=True)
    start = time.time()
    fig = {"point": name, "seed": seed, "snr_db": point["snr_db"],
           "adc_level_dbfs": point["adc_level_dbfs"]}
    excess = []
    try:
        mode, fig["adc_peak_dbfs"] = write_point(point, out, seed)
        fig["nblk"] = mode.nblk
        fig["refine"] = bool(mode.refine_enable)
        budget = cycle_budget(mode)
        sim = [str(model), f"+seed={seed}", "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
               f"+bclk_ratio={BCLK_RATIO}", f"+watchdog_cycles={budget}"]
        timeout = budget / 3_000 + 600
        sim_start = time.time()
        with open(out / "sim.log", "w") as log:
            proc = subprocess.run(sim, cwd=out, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=timeout)
        fig["sim_s"] = round(time.time() - sim_start)
        text = (out / "sim.log").read_text()
        if proc.returncode != 0 or "TEST PASSED" not in text:
            fig["problem"] = f"simulation exit {proc.returncode}, " + (
                "no pass line" if "TEST PASSED" not in text else "pass line")
        else:
            figures, excess = measure(out, mode, reference_run)
            fig.update(figures)
    except subprocess.TimeoutExpired:
        fig["problem"] = "simulation timed out"
    except Exception as error:  # noqa: BLE001
        fig["problem"] = f"{type(error).__name__}: {error}"
        traceback.print_exc()
    fig["run_s"] = round(time.time() - start)
    fig["verdict"] = verdicts(fig)
    (out / "figures.json").write_text(json.dumps({**fig, "excess": excess}, indent=1))
    return fig, excess


# TABLE
def row_text(fig):
    tag = f"{fig['point']} seed {fig['seed']}"
    if "problem" in fig:
        return f"{tag:48s} did not run: {fig['problem']} ({fig['run_s']} s)"
    mark = lambda ok: "pass" if ok else "MISS"                                   # noqa: E731
    v = fig["verdict"]
    return (f"{tag:48s} status {fig['status']} {mark(v['status'])} | "
            f"SNR {fig['snr_rtl']:.2f}/{fig['snr_model']:.2f} dB {mark(v['snr'])} | "
            f"OMP {fig['omp_within']}/{fig['omp_pairs']} worst {fig['omp_worst']:+.2f} dB | "
            f"LLR sign {fig['llr_sign']:.4f} ({fig['llr_strong']}) mad {fig['llr_mad']:.2f} "
            f"{mark(v['llr'])} | a {fig['scale']:+.6f}/{fig['scale_model']:+.6f} "
            f"(plant {fig['scale_plant']:+.6f}) {mark(v['scale'])} | "
            f"latency {fig['latency'] / 1e6:.2f}/{fig['air'] / 1e6:.2f} M {mark(v['latency'])} | "
            f"ADC peak {fig['adc_peak_dbfs']:.1f} dBFS | sim {fig['sim_s']} s, all {fig['run_s']} s")


def rst_rows(fig):
    """One list-table row of the results in the verification plan."""
    cells = [fig["point"], str(fig["seed"])]
    if "problem" in fig:
        return cells + [f"did not run: {fig['problem']}"] + [""] * 5 + [f"{fig['run_s']} s"]
    v = fig["verdict"]
    miss = lambda ok: "" if ok else ", missed"                                   # noqa: E731
    cells += [f"{fig['snr_rtl']:.2f} / {fig['snr_model']:.2f} dB{miss(v['snr'])}",
              f"{fig['omp_within']} of {fig['omp_pairs']}, {fig['omp_worst']:+.2f} dB",
              f"{fig['llr_sign']:.3f} ({fig['llr_strong']:,}), {fig['llr_mad']:.2f} LSB{miss(v['llr'])}",
              f"{fig['scale'] - fig['scale_model']:+.1e} / {fig['scale'] - fig['scale_plant']:+.1e}"
              f"{miss(v['scale'])}",
              f"{fig['latency'] / 1e6:.2f} M / {fig['air'] / 1e6:.2f} M{miss(v['latency'])}",
              f"{fig['status']}{miss(v['status'])}",
              f"{fig['run_s']} s"]
    return cells


def rst_table(results):
    head = ["Point", "Seed", "post-EQ SNR, RTL / model", "OMP pairs within 1 dB, worst excess",
            "LLR sign agreement (strong bits), mean difference",
            "scale, RTL minus model / minus plant", "latency / air time (cycles)", "status",
            "time"]
    lines = [".. list-table::", "   :header-rows: 1", ""]
    for row in [head] + [rst_rows(fig) for fig in results]:
        lines.append(f"   * - {row[0]}")
        lines += [f"     - {cell}".rstrip() for cell in row[1:]]
    return "\n".join(lines) + "\n"


def rst_summary(results):
    """Per point: runs, OMP pairs over all its seeds, the worst of each figure and the time a run
    takes."""
    head = ["Point", "runs", "OMP pairs within 1 dB", "largest SNR gap to the model",
            "scale, largest gap to the model", "latency, largest share of air time",
            "time a run"]
    rows = [head]
    counts = omp_counts(results)
    for name in dict.fromkeys(fig["point"] for fig, _ in results):
        figs = [fig for fig, _ in results if fig["point"] == name and "problem" not in fig]
        failed = sum(1 for fig, _ in results if fig["point"] == name and "problem" in fig)
        within, pairs = counts[name]
        if not figs:
            rows.append([name, f"0 ({failed} did not run)"] + [""] * 5)
            continue
        times = [fig["run_s"] for fig in figs]
        rows.append([name, f"{len(figs)}" + (f" ({failed} did not run)" if failed else ""),
                     f"{within} of {pairs}",
                     f"{max(abs(f['snr_rtl'] - f['snr_model']) for f in figs):.2f} dB",
                     f"{max(abs(f['scale'] - f['scale_model']) for f in figs):.1e}",
                     f"{max(f['latency'] / f['air'] for f in figs):.3f}",
                     f"{min(times)} to {max(times)} s"])
    within = sum(c[0] for c in counts.values())
    pairs = sum(c[1] for c in counts.values())
    rows.append(["sweep", str(sum(1 for fig, _ in results if "problem" not in fig)),
                 f"{within} of {pairs} ({within / max(pairs, 1):.1%})", "", "", "", ""])
    lines = [".. list-table::", "   :header-rows: 1", ""]
    for row in rows:
        lines.append(f"   * - {row[0]}")
        lines += [f"     - {cell}".rstrip() for cell in row[1:]]
    return "\n".join(lines) + "\n"


def omp_counts(results):
    """Pairs within 1 dB over pairs run, per point and over the sweep."""
    counts = {}
    for fig, excess in results:
        within, pairs = counts.get(fig["point"], (0, 0))
        counts[fig["point"]] = (within + sum(e <= OMP_MARGIN_DB for e in excess), pairs + len(excess))
    return counts


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "sweep")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--only", default="", help="substring of the point names to run")
    parser.add_argument("--seeds", type=int, nargs="+", default=[1, 2, 3])
    parser.add_argument("--resume", action="store_true", help="keep the runs that have figures")
    parser.add_argument("--rebuild", action="store_true", help="build the bench even if it exists")
    parser.add_argument("--report", action="store_true",
                        help="write the tables from the runs that have figures, and run nothing")
    args = parser.parse_args()
    build = args.build.resolve()
    build.mkdir(parents=True, exist_ok=True)

    model = build / BENCH.name / "obj" / "Vtb"
    if args.report:
        pass
    elif args.rebuild or not model.exists():
        log = build / BENCH.name / "build.log"
        log.parent.mkdir(parents=True, exist_ok=True)
        model, ok = run_tests.build_model(BENCH, build, [], 3600, False, log)
        if not ok:
            print(f"bench build failed, see {log}")
            return 1
    reference_run = load_reference_run()

    # One seed of every point before the next seed, longest streams first, so a sweep cut short
    # still has every point.
    points = [p for p in sweep.rtl_points() if args.only in p["name"]]
    runs = sorted(((p, seed) for p in points for seed in args.seeds),
                  key=lambda run: (args.seeds.index(run[1]), -cycle_budget(run[0]["mode"])))
    results = []
    if args.report:
        runs = [run for run in runs if (build / run[0]["name"] / f"seed_{run[1]}" / "figures.json").exists()]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        keep = "all" if args.report else "passed" if args.resume else ""
        futures = [pool.submit(run_point, p, model, build, seed, reference_run, keep)
                   for p, seed in runs]
        for future in concurrent.futures.as_completed(futures):
            fig, excess = future.result()
            results.append((fig, excess))
            print(row_text(fig), flush=True)

    # whole-sweep verdict
    order = {p["name"]: i for i, p in enumerate(points)}
    results.sort(key=lambda item: (order[item[0]["point"]], item[0]["seed"]))
    lines = [row_text(fig) for fig, _ in results]
    counts = omp_counts(results)
    for name, (within, pairs) in counts.items():
        lines.append(f"OMP {name}: {within} of {pairs} block-channel pairs within {OMP_MARGIN_DB} dB")
    within = sum(c[0] for c in counts.values())
    pairs = sum(c[1] for c in counts.values())
    omp_ok = pairs > 0 and within >= OMP_FRACTION * pairs
    lines.append(f"OMP over the sweep: {within} of {pairs} block-channel pairs within "
                 f"{OMP_MARGIN_DB} dB, target {OMP_FRACTION:.0%}: {'pass' if omp_ok else 'MISS'}")
    missed = [f"{fig['point']} seed {fig['seed']}" for fig, _ in results
              if not all(fig["verdict"].values())]
    lines.append(f"{len(results) - len(missed)} of {len(results)} runs met every target"
                 + (f", missed or not run: {', '.join(missed)}" if missed else ""))
    (build / "sweep_table.txt").write_text("\n".join(lines) + "\n")
    (build / "sweep_table.rst").write_text(rst_summary(results) + "\n"
                                           + rst_table([fig for fig, _ in results]))
    (build / "sweep.json").write_text(json.dumps([fig for fig, _ in results], indent=1))
    print("\n".join(lines))
    return 0 if omp_ok and not missed else 1


if __name__ == "__main__":
    sys.exit(main())
