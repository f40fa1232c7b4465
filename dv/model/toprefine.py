"""Reference runs and checks of the top-level tests of the refinement pass."""
import benchtest
import receiver
import stimulus
import toptest
from topscene import TIME_MASK, completion

STATUS_ABORTED = 5


# MODEL RUNS
def model_llr_gain(mode, plants, seed, lead_fb, gap_fb, tail_fb):
    """Host gain from the model on the Python plant with the same paths, before any testbench
    sample exists, because the gain is written with the configuration."""
    scene = stimulus.build_scenario([mode] * len(plants), plants, seed, lead_fb=lead_fb, gap_fb=gap_fb,
                                    tail_fb=tail_fb)
    _, results = receiver.receive(mode, scene.adc)
    return toptest.choose_llr_gain([r for r in results if r.status == "ok"])


def reference_run(out, mode):
    """The reference receiver, refinement included, on the testbench's noisy and noise-free
    samples. Returns the setup and a list of problems with the scenario itself, among them a
    packet that the model ends OVERRUN because its first block would read below frame 0."""
    setup = toptest.Setup(mode, [])
    problems = benchtest.reference(out, setup)
    problems += benchtest.decoded(setup)
    for i, r in enumerate(setup.results):
        if r.status == "overrun":
            print(f"packet {i}: model OVERRUN at job t_pre {r.job_t_pre:.3f}, coarse {r.coarse_scale:+.7f} "
                  f"({r.refine or 'no pass'})")
        if r.status != "ok":
            continue
        print(f"packet {i}: model coarse {r.coarse_scale:+.7f}, refined {r.scale:+.7f} ({r.refine}), "
              f"plant {setup.plants[0].paths[0].scale:+.7f}")
        if r.refine != "ok":
            problems.append(f"packet {i}: the model's pass found no peak")
    return setup, problems


# HOST LOG OF THE FIRST JOB
def read_watch(path):
    """Lines of job_watch.txt as dictionaries, in order."""
    rows = []
    if not path.exists():
        return rows
    for line in path.read_text().splitlines():
        parts = line.split()
        if not parts:
            continue
        row = {"name": parts[0], "cycle": int(parts[1])}
        if len(parts) >= 6:
            row.update(status=int(parts[2], 16), job=int(parts[3], 16), ratio=int(parts[4], 16),
                       no_peak=int(parts[5]))
            # an older testbench named the job's end "refined" as well
            if row["name"] == "refined" and not (row["status"] >> 2) & 1:
                row["name"] = "ended"
        rows.append(row)
    return rows


def first(rows, name):
    return next((r for r in rows if r["name"] == name), None)


# CHECKS
def check_refined(checker, index, slot, m_limit, plant_limit, offset_limit=2.0):
    """Refined scale and peak times of the completion against the model's pass.

    The interval M' = L_nom (1 + a') is held to m_limit samples of the model's, which is the
    check on the scale and on t_post - t_pre at once. The capture start is not pinned, so the
    common offset of both times is only held to offset_limit samples."""
    info = checker.meta["packets"][index]
    cpl = completion(checker, slot)
    mode = checker.mode
    tag = f"packet {index}"
    scale = cpl["ratio"] / 2 ** 32 - 1
    m_error = (scale - info["scale"]) * mode.l_nom
    to_plant = scale - info["plant_scale"]
    pre = (cpl["t_pre"] & TIME_MASK) / 256 - info["job_t_pre"]
    post = (cpl["t_post"] & TIME_MASK) / 256 - info["job_t_post"]
    checker.rows.append((tag, "refined scale", f"{scale:+.7f}",
                         f"model {info['scale']:+.7f} (coarse {info['coarse_scale']:+.7f}), "
                         f"plant {info['plant_scale']:+.7f}"))
    checker.rows.append((tag, "interval", f"{m_error:+.4f} samples from the model", f"limit {m_limit}"))
    checker.rows.append((tag, "times", f"t_pre {pre:+.4f}, t_post {post:+.4f} samples from the model",
                         f"spread {post - pre:+.4f}"))
    if abs(m_error) > m_limit:
        checker.fail(f"{tag}: refined interval {m_error:+.4f} samples from the model's, "
                     f"scale {scale:+.7f} against {info['scale']:+.7f}", f"packet{index}.interval")
    if abs(to_plant) > plant_limit:
        checker.fail(f"{tag}: refined scale {scale:+.7f} is {to_plant:+.2e} from the plant, "
                     f"limit {plant_limit:.1e}", f"packet{index}.refined_plant")
    if abs(post - pre) > m_limit:
        checker.fail(f"{tag}: t_pre and t_post keep offsets {pre:+.4f} and {post:+.4f} to the model",
                     f"packet{index}.time_spread")
    if max(abs(pre), abs(post)) > offset_limit:
        checker.fail(f"{tag}: peak times {pre:+.4f} and {post:+.4f} samples from the model's",
                     f"packet{index}.time_offset")
    return scale


def check_watch(checker, rows, index, no_peak=0):
    """The first job's coarse ratio at its start, the refined ratio after the pass, the counter of
    passes without a peak, and the pass time seen from the host. A refined ratio equal to the
    coarse one does not show in JOB_RATIO, so the host then sees only the job's end."""
    info = checker.meta["packets"][index]
    tag = f"packet {index}"
    active, refined = first(rows, "active"), first(rows, "refined")
    last = refined or first(rows, "ended")
    if active is None or last is None:
        checker.fail(f"{tag}: the host saw no start or end of the job", f"packet{index}.watch")
        return None
    coarse = active["ratio"] / 2 ** 32 - 1
    final = completion(checker, index)["ratio"]
    checker.rows.append((tag, "coarse at start", f"{coarse:+.7f}",
                         f"model coarse {info['coarse_scale']:+.7f}, device minus model "
                         f"{coarse - info['coarse_scale']:+.2e}"))
    if last["no_peak"] != no_peak:
        checker.fail(f"{tag}: REFINE_NO_PEAK {last['no_peak']}, the model expects {no_peak}",
                     f"packet{index}.no_peak")
    if refined is None:
        checker.rows.append((tag, "pass", "refined ratio equal to the coarse one",
                             f"{last['cycle'] - active['cycle']} cycles from the start to the job's end"))
        if final != active["ratio"]:
            checker.fail(f"{tag}: JOB_RATIO never left {active['ratio']:09x}, completion {final:09x}",
                         f"packet{index}.job_ratio")
        return None
    cycles = refined["cycle"] - active["cycle"]
    checker.rows.append((tag, "pass", f"{cycles} cycles from the start to the refined ratio",
                         "host polls every 256 and 32 cycles"))
    if refined["ratio"] != final:
        checker.fail(f"{tag}: JOB_RATIO after the pass {refined['ratio']:09x}, completion {final:09x}",
                     f"packet{index}.job_ratio")
    return cycles
