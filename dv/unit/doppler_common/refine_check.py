import importlib.util
import pathlib

import refine

HARNESS_CHECK = pathlib.Path(__file__).resolve().parents[1] / "doppler_refine" / "check.py"


def harness_reader():
    spec = importlib.util.spec_from_file_location("doppler_refine_check", HARNESS_CHECK)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module.read_passes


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
