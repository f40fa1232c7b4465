#!/usr/bin/env python3
import os

# One BLAS thread: OMP's small products slow down badly when threads compete on a shared machine.
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import argparse
import concurrent.futures
import json
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import mode as modes   # noqa: E402
import plant           # noqa: E402
import receiver        # noqa: E402
import toptest         # noqa: E402
from topcheck import shape_error_db  # noqa: E402

SCALES = (-0.01, 0.0, 0.01)


def point_modes(comb):
    """Modes of the sweep: bandwidth, OSR, largest fc/B, smallest and largest N."""
    wrap = comb == "wrap"
    points = []

    def add(name, fc, bw, osr, n, min_seconds):
        fb = bw * osr
        ratio = int(round(modes.FS_HZ / (2 * fb)))
        edge = n // 16 if osr == 2 else n // 8
        lg = max(n // 8, 16)
        mode = modes.Mode(fc_hz=fc, cic_ratio=ratio, osr=osr, n=n, lg=lg, lpc=min(8, lg // 4),
                          edge_nulls=edge, pilot_dp=2 if n <= 1024 else 4, pilot_wrap=wrap, omp_o=2,
                          pre_len=256, post_len=256, modulation="qpsk", det_theta=0.15)
        mode.s_max = min(32, mode.pilot_count // 4)
        block_s = mode.block_fb / mode.fb
        mode.nblk = max(1, int(np.ceil((min_seconds - 2 * mode.pre_len / mode.fb) / block_s)))
        points.append((name, mode))

    add("B4k_osr2_fc140k_N128", 140e3, 4e3, 2, 128, 0.5)
    add("B4k_osr2_fc140k_N8192", 140e3, 4e3, 2, 8192, 0.5)
    add("B48k_osr2_fc60k_N256", 60.5e3, 48e3, 2, 256, 0.5)
    add("B24k_osr4_fc40k_N128", 40e3, 24e3, 4, 128, 0.5)
    add("B96k_osr2_fc60k_N8192", 60e3, 96e3, 2, 8192, 0.5)
    return points


# Largest fc/B that keeps linear chirps and the coarse scale. Above it the 1% carrier Doppler
# exceeds 6% of the swept band and the coarse peaks are good to about 1e-4 only, so the point takes
# hyperbolic references and the refinement pass.
LARGE_FC_TO_B = 5.0
HFM_SAMPLES_PER_OSR = 48
# Refined scale error that the CFO grid of a point with the pass is sized for. The sweep has
# seen 5.1e-4 on its 73 to 84 ms packets, far above the 2e-5 target of 0.5 s packets.
PASS_SCALE_ERROR = 6e-4
CFO_GRID_STEP = 128            # 1/256 subcarrier, the largest spacing the CFO_GRID rule allows
CFO_GRID_COUNT_MAX = 32
ADC_PEAK_SIGMA = 6.0
ADC_MARGIN_DB = 3.0


def ambient_ratio_db(mode):
    """Total ambient noise power over the noise inside the band, for the plant's power law."""
    slope = plant.Plant(paths=[], snr_db=np.zeros(1)).noise_slope
    freqs = np.fft.rfftfreq(1 << 18, 1 / modes.FS_HZ)
    shape = np.maximum(freqs, 1e3) ** slope
    band = (freqs >= mode.fc_hz - mode.bw / 2) & (freqs <= mode.fc_hz + mode.bw / 2)
    return float(10 * np.log10(shape.sum() / shape[band].sum()))


def adc_level_dbfs(mode, snr_db, path_power=2.5):
    """Highest whole-dB signal level at which signal and ambient noise stay ADC_PEAK_SIGMA rms
    under full scale, less a margin. Below the band the noise rises as f^-1.7, so at fc 140 kHz
    and B 4 kHz it carries about 34 dB more power than inside the band."""
    total = path_power + 10 ** ((ambient_ratio_db(mode) - snr_db) / 10)
    level = -10 * np.log10(total) - 20 * np.log10(ADC_PEAK_SIGMA) - ADC_MARGIN_DB
    return float(min(np.floor(level), -20.0))


def cfo_grid(mode, scale_error):
    """Start, step, count and refinement points of a CFO grid that spans the residual carrier
    of scale_error, which is scale_error (fc/B) N subcarriers to either side, in half-subcarrier
    steps. The mode keeps its own grid where it already spans that residual."""
    reach = scale_error * mode.fc_exact / mode.bw * mode.n
    half_width = int(np.ceil(reach))
    if half_width * 256 <= -mode.cfo_start:
        return mode.cfo_start, mode.cfo_step, mode.cfo_count, mode.cfo_refine
    count = 2 * half_width * 256 // CFO_GRID_STEP + 1
    if count > CFO_GRID_COUNT_MAX:
        raise ValueError(f"a residual of {reach:.2f} subcarriers needs {count} CFO candidates")
    # Fibonacci steps down to a bracket of 5, as in the search of the residual CFO unit
    fib = [0, 1]
    while len(fib) < 20:
        fib.append(fib[-1] + fib[-2])
    k = min(j for j in range(5, len(fib)) if fib[j - 2] >= CFO_GRID_STEP)
    return -half_width * 256, CFO_GRID_STEP, count, k - 4


def rtl_point(name, fc, bw, osr, n, lg, lpc, pilot_dp, omp_o, modulation, cp_mode, hydrophones,
              scale, snr_db=5.0, nblk=1, ref_len=128, ring_log2=14, det_theta=0.15):
    """One RTL sweep point: the mode, the hydrophones in use and the plant's scale and SNR.

    A point with fc/B above LARGE_FC_TO_B runs as the specification recommends for a large
    carrier Doppler: hyperbolic references of 48 samples at rate B with their sweep_delay, gaps that
    hold 1% of sweep_delay and the hold window, and the refinement pass. Its CFO grid spans the
    residual carrier that a refined scale PASS_SCALE_ERROR off the plant leaves."""
    fb = bw * osr
    edge = n // 16 if osr == 2 else n // 8
    large = fc / bw > LARGE_FC_TO_B
    mode = modes.Mode(fc_hz=fc, cic_ratio=int(round(modes.FS_HZ / (2 * fb))), osr=osr, n=n, lg=lg,
                      lpc=lpc, cp_mode=cp_mode, nblk=nblk, edge_nulls=edge, pilot_dp=pilot_dp,
                      omp_o=omp_o, modulation=modulation, ring_log2=ring_log2, det_theta=det_theta,
                      stats_enable=True, snap_enable=True)
    mode.s_max = min(32, mode.pilot_count // 4)
    if large:
        mode.pre_len = mode.post_len = HFM_SAMPLES_PER_OSR * osr
        mode.reference = "hfm"
        # The sweep spans the same share of B at OSR 4 as at OSR 2, inside the DDC passband.
        mode.sweep_hz = modes.HFM_SWEEP_FRACTION * 2 * bw
        delay = modes.hfm_sweep_delay(mode.pre_len, mode.fc_exact, mode.sweep_hz)
        mode.det_hold = mode.post_margin = 32
        mode.gap = int(np.ceil(0.01 * delay + mode.det_hold / 4)) + 8
        mode.refine_enable = True
        mode.refine_win = max(96, osr * lg + modes.REFINE_COARSE_ERROR)
        mode.cfo_start, mode.cfo_step, mode.cfo_count, mode.cfo_refine = cfo_grid(
            mode, PASS_SCALE_ERROR)
    else:
        mode.pre_len = mode.post_len = ref_len
    mask = (1 << hydrophones) - 1
    mode.hydro_mask = mask
    mode.det_mask = mask
    return {"name": name, "mode": mode, "hydrophones": hydrophones, "scale": scale,
            "snr_db": snr_db, "adc_level_dbfs": adc_level_dbfs(mode, snr_db)}


def rtl_points():
    """Points of the RTL sweep, one packet each, chosen so that every range bound of the test
    plan appears at least once.

    A block at N 8,192 and B 4 kHz lasts 2 s, far beyond what the simulator can play, so N 8,192
    runs at B 96 kHz and the smallest N at B 4 kHz.

    At B 96 kHz the ambient noise below 12 kHz passes the DDC's transition band, and with one
    hydrophone the detector's metric then peaks near 0.1 at 5 dB, so the N 8,192 point detects
    at 0.06 with 512-sample chirps."""
    return [
        rtl_point("N128_B4k_osr2_fc140k_O1_bpsk_zp_h8", 140e3, 4e3, 2, 128, 16, 4, 2, 1, "bpsk",
                  False, 8, scale=-0.01),
        rtl_point("N128_B4k_osr4_fc140k_O2_64qam_cp_h4", 140e3, 4e3, 4, 128, 16, 4, 2, 2, "64qam",
                  True, 4, scale=0.01),
        rtl_point("N128_B4k_osr2_fc10k_O2_qpsk_cp_h8", 10e3, 4e3, 2, 128, 16, 4, 2, 2, "qpsk",
                  True, 8, scale=0.0),
        rtl_point("N512_B8k_osr2_fc100k_O2_16qam_cp_h8", 100e3, 8e3, 2, 512, 32, 8, 4, 2, "16qam",
                  True, 8, scale=0.005),
        rtl_point("N256_B48k_osr2_fc60k_O2_16qam_cp_h2", 60.5e3, 48e3, 2, 256, 32, 8, 2, 2, "16qam",
                  True, 2, scale=-0.01, nblk=2),
        rtl_point("N1024_B24k_osr4_fc40k_O4_qpsk_zp_h8", 40e3, 24e3, 4, 1024, 64, 8, 4, 4, "qpsk",
                  False, 8, scale=0.01),
        rtl_point("N8192_B96k_osr2_fc60k_O4_64qam_zp_h1", 60e3, 96e3, 2, 8192, 256, 16, 4, 4,
                  "64qam", False, 1, scale=-0.005, ref_len=512, ring_log2=16, det_theta=0.06),
    ]


def run_trial(mode, scale, seed, write_dir=None):
    rng = np.random.default_rng(seed)
    modes.build_tables(mode)
    mode.sweep_delay = receiver.sweep_delay(mode)
    plants = toptest.standard_plants(mode, 1, rng, scale=scale, snr_db=5.0,
                                     paths=min(5, mode.s_max))
    setup = toptest.Setup(mode, plants)
    try:
        toptest.run_model(setup, seed)
    except RuntimeError:
        return {"status": "missed"}
    result = setup.results[0]
    if result.status != "ok":
        return {"status": result.status}
    used = np.flatnonzero(mode.tables["map"] != 0)
    symbols = setup.scene.packets[0].symbols
    omp_db = []
    for blk in range(mode.nblk):
        truth = setup.clean_results[0].y[blk] / np.where(symbols[blk][:, None] == 0, 1, symbols[blk][:, None])
        for ch in range(result.h[blk].shape[1]):
            omp_db.append(shape_error_db(result.h[blk][used, ch], truth[used, ch]))
    if write_dir is not None:
        write_dir.mkdir(parents=True, exist_ok=True)
        toptest.write_common(setup, write_dir, toptest.load_regs(), descriptors=1)
        toptest.save_expected(setup, write_dir, {"expected_jobs": 1})
        (write_dir / "jobs.txt").write_text("1\n")
    return {"status": "ok", "scale_error": result.scale - plants[0].paths[0].scale,
            "post_snr_db": result.post_snr_db, "omp_db": float(np.median(omp_db)),
            "seconds": mode.packet_fb / mode.fb}


def run_row(name, mode, scale, count, write):
    """One point at one scale: every trial and the row of figures."""
    start = time.time()
    trials = []
    for trial in range(count):
        target = write / f"{name}_a{scale:+.3f}_{trial}" if write else None
        trials.append(run_trial(mode, scale, 1000 + trial, target))
    good = [t for t in trials if t["status"] == "ok"]
    errors95 = np.percentile(np.abs([t["scale_error"] for t in good]), 95) if good else np.nan
    return {"point": name, "scale": scale, "trials": len(trials), "detected": len(good),
            "scale_error_95": float(errors95),
            "post_snr_db_min": float(min((t["post_snr_db"] for t in good), default=np.nan)),
            "omp_db_median": float(np.median([t["omp_db"] for t in good])) if good else np.nan,
            "packet_s": good[0]["seconds"] if good else np.nan,
            "run_s": time.time() - start}


def main():
    parser = argparse.ArgumentParser(description="Parameter sweep of the reference receiver.")
    parser.add_argument("--trials", type=int, default=20)
    parser.add_argument("--only", default="", help="substring of the point names to run")
    parser.add_argument("--comb", choices=("wrap", "half"), default="wrap")
    parser.add_argument("--write", type=Path, help="folder for RTL stimulus sets")
    parser.add_argument("--json", type=Path, help="results file")
    parser.add_argument("-j", "--jobs", type=int, default=1, help="rows run side by side")
    args = parser.parse_args()

    rows = []
    for name, mode in point_modes(args.comb):
        if args.only not in name:
            continue
        errors = mode.rule_violations()
        if errors:
            print(f"{name}: breaks {errors}, skipped")
            continue
        rows.extend((name, mode, scale) for scale in SCALES)

    # Rows are independent, so they run in processes of their own and print in sweep order.
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_row, name, mode, scale, args.trials, args.write)
                   for name, mode, scale in rows]
        report = []
        for (name, _, scale), future in zip(rows, futures):
            row = future.result()
            report.append(row)
            print(f"{name:28s} a={scale:+.3f} detected {row['detected']}/{row['trials']} "
                  f"|a err| 95% {row['scale_error_95']:.2e} post-EQ min {row['post_snr_db_min']:.1f} dB "
                  f"OMP median {row['omp_db_median']:.1f} dB  ({row['run_s']:.0f} s)", flush=True)
    if args.json:
        args.json.write_text(json.dumps(report, indent=1))


if __name__ == "__main__":
    main()
