import pathlib
import sys

import numpy as np

FULL_SCALE = (1 << 17) - 1

# SNR floor in dB by log2 N, about 1 dB under the lowest figure of the CI seeds and of a
# six-seed sweep at 0, -20 and -60 dB.
FLOOR_DB = {5: 87.0, 6: 85.0, 7: 84.0, 8: 81.0, 9: 81.0, 10: 79.5, 11: 79.5, 12: 78.5, 13: 78.5}


def write_case(builddir, seed, jobs, level_db=0.0):
    """jobs: (client, log2n, inverse, phase[, level_db]) tuples.

    Each component is uniform within level_db of full scale (the job's own level if it has one).
    """
    rng = np.random.default_rng(int(seed))
    out = pathlib.Path(builddir)
    with open(out / "jobs.txt", "w") as job_file, open(out / "in.txt", "w") as in_file:
        for job in jobs:
            client, log2n, inverse, phase = job[:4]
            level = job[4] if len(job) > 4 else level_db
            amplitude = int(round(FULL_SCALE * 10 ** (level / 20)))
            job_file.write(f"{client} {log2n} {int(inverse)} {phase}\n")
            points = rng.integers(-amplitude, amplitude, size=(1 << log2n, 2), endpoint=True)
            for re, im in points:
                in_file.write(f"{re} {im}\n")


def read_case(builddir):
    out = pathlib.Path(builddir)
    jobs = [tuple(int(v) for v in line.split()) for line in open(out / "jobs.txt") if line.strip()]
    samples = np.loadtxt(out / "in.txt", dtype=np.int64, ndmin=2)
    inputs = []
    offset = 0
    for _, log2n, _, _ in jobs:
        size = 1 << log2n
        block = samples[offset:offset + size]
        inputs.append(block[:, 0] + 1j * block[:, 1])
        offset += size
    return jobs, inputs


def check(builddir, threshold_db=None):
    """Compare every job run after any reset with numpy.fft; threshold_db maps log2n to a floor."""
    threshold_db = threshold_db or FLOOR_DB
    jobs, inputs = read_case(builddir)
    results = {}
    for line in open(pathlib.Path(builddir) / "out.txt"):
        job, index, re, im, exponent = (int(v) for v in line.split())
        results.setdefault(job, []).append((index, re, im, exponent))

    failed = 0
    rows = []
    for job, (client, log2n, inverse, phase) in enumerate(jobs):
        if phase != 1:
            continue
        size = 1 << log2n
        got = results.get(job, [])
        if len(got) != size or sorted(g[0] for g in got) != list(range(size)):
            print(f"job {job}: {len(got)} of {size} points returned")
            failed += 1
            continue
        got.sort()
        exponent = got[0][3]
        value = np.array([g[1] + 1j * g[2] for g in got]) * 2.0 ** exponent
        x = inputs[job]
        reference = size * np.fft.ifft(x) if inverse else np.fft.fft(x)
        noise = np.sum(np.abs(value - reference) ** 2)
        snr = 10 * np.log10(np.sum(np.abs(reference) ** 2) / max(noise, 1e-300))
        floor = threshold_db[log2n]
        verdict = "ok" if snr >= floor else "LOW"
        if snr < floor:
            failed += 1
        rows.append(f"{job} {client} {size} {'inverse' if inverse else 'forward'} "
                    f"{exponent} {snr:.2f} {floor:.1f} {verdict}")

    with open(pathlib.Path(builddir) / "snr.txt", "w") as snr_file:
        snr_file.write("job client points direction exponent snr_db floor_db verdict\n")
        snr_file.write("\n".join(rows) + "\n")
    print("job client points direction exponent snr_db floor_db verdict")
    print("\n".join(rows))
    if not rows:
        print("no job was checked")
        failed += 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit("import this module from a test's gen.py or check.py")
