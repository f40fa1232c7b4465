import importlib.util
import json
import pathlib

import numpy as np

import doppler_trials
import plant
import refine
import regmap

HARNESS_CHECK = pathlib.Path(__file__).resolve().parents[1] / "doppler_refine" / "check.py"


# STIMULUS
def one_path_plant(snr_db):
    """Plant maker for the trial builder: one steady path at snr_db on every hydrophone."""
    def make(rng, scale):
        path = plant.Path(delay=0.0, gain=np.exp(2j * np.pi * rng.uniform()), scale=scale,
                          fading_hz=0.5, fading_depth=0.0)
        return plant.Plant(paths=[path], snr_db=np.full(8, snr_db))
    return make


def build_trials(out, mode, kind, plant_maker, scales, seed, bb_rms=None):
    """Trials of one stream in this mode, without the model's estimates.

    The trial builder sizes each stream for the packet of the Doppler trials and scales the noisy
    samples to BB_RMS, so both are set to this case for the call and restored after it.
    """
    saved = doppler_trials.PACKET_FB, doppler_trials.BB_RMS
    doppler_trials.PLANTS[kind] = plant_maker
    doppler_trials.PACKET_FB = mode.packet_fb
    if bb_rms is not None:
        doppler_trials.BB_RMS = bb_rms
    try:
        return doppler_trials.build_case(out, mode, kind, scales, seed, with_model=False)
    finally:
        doppler_trials.PACKET_FB, doppler_trials.BB_RMS = saved


def add_pass_tables(out, mode, window, ring_log2):
    """The resampler prototype after the references, in the bank of rs_bank = 0, and the pass
    settings of the bench."""
    lines = (out / "tbl.txt").read_text().split("\n")[1:]
    lines = [line for line in lines if line]
    lines += [f"4 0 {index} {word}" for index, word in enumerate(regmap.proto_words(mode))]
    (out / "tbl.txt").write_text(f"{len(lines)}\n" + "\n".join(lines) + "\n")
    (out / "refine_cfg.txt").write_text(f"{window} {ring_log2}\n")


# CHECK
def harness_reader():
    spec = importlib.util.spec_from_file_location("doppler_refine_check", HARNESS_CHECK)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module.read_passes


def read_case(out):
    """Trials, window, ring samples, passes and completions of one simulation."""
    truth = json.loads((out / "truth.json").read_text())
    window = int((out / "refine_cfg.txt").read_text().split()[0])
    re, im = doppler_trials.read_frames(out / "frames.hex")
    jobs = harness_reader()(out / "refine.txt")
    completions = doppler_trials.read_results(out / "results.txt")
    return truth, window, re + 1j * im, jobs, completions


def model_outcome(mode, bb, job, window, **options):
    """Scale that the sequencer keeps after the pass, from the design's own coarse record."""
    try:
        found = refine.refine_job(mode, bb, job["coarse_t_pre"], job["coarse_t_post"],
                                  job["coarse_scale"], window, **options)
    except refine.NoPeak as refused:
        return "kept", job["coarse_scale"], str(refused)
    if not 0.5 <= 1 + found.scale < 2:
        return "kept", job["coarse_scale"], f"ratio {1 + found.scale:.3f}"
    return "refined", found.scale, f"alignment {found.result.align}"
