"""Scene file of the SystemVerilog signal models: seeds, stream layout and plant paths."""
import numpy as np


def write(path, tx_seed, plant_seed, channel, packets, lead_fb, gap_fb, tail_fb, snr_db,
          extra=()):
    """extra holds further (key, value) lines that the shared bench reads."""
    lines = [f"tx_seed {tx_seed}", f"plant_seed {plant_seed}", f"packets {packets}",
             f"lead_fb {lead_fb}", f"gap_fb {gap_fb}", f"tail_fb {tail_fb}",
             f"snr_db {snr_db:.3f}"]
    lines += [f"{key} {value}" for key, value in extra]
    for p in channel.paths:
        lines.append(f"path {p.delay:.12e} {abs(p.gain):.12e} {np.angle(p.gain):.12e} "
                     f"{p.scale:.12e} {p.fading_hz:.6f} {p.fading_depth:.6f}")
    path.write_text("\n".join(lines) + "\n")


def read(path):
    """Settings as a dictionary, paths as (delay, gain, phase, scale, fade_hz, fade_depth)."""
    setting = {"path": []}
    for line in path.read_text().splitlines():
        key, *values = line.split()
        if key == "path":
            setting["path"].append(tuple(float(v) for v in values))
        else:
            try:
                setting[key] = float(values[0])
            except ValueError:
                setting[key] = values[0]
    return setting
