import pathlib
import random

import numpy as np

import rs_model

ONE = rs_model.ONE
KINDS = ("between channels", "feeding before AW", "feeding while the burst limit holds AW",
         "AW raised", "W partly sent")
GROUP = 64  # outputs per channel in one burst


def generate(builddir, seed):
    """A one-block job whose block the bench stops at a state of the store's burst writer, then
    runs again as a fresh job. The stop target goes to stop.txt: the writer's state, and whether
    it must be at the last channel of its group."""
    rng = random.Random(seed * 7919 + 13)
    kind = (seed - 1) % len(KINDS)
    last = (seed - 1) // len(KINDS) % 2
    taps = rng.choice([8, 16])
    lg = rng.randrange(0, 120)
    count = 256 + lg
    # The burst limit holds AW back mostly when many channels are written.
    mask = rng.randrange(1, 256) | (0x3E if kind == 2 else 0)
    # Writes start once the first group of 64 outputs closes, 128 T cycles in, and the filter
    # ends at 2 T cycles per output, so the abort waits into the middle of the block.
    delay = rng.randrange(128 * taps + 100, count * taps)
    case = rs_model.Case(seed=seed, taps=taps, osr_log2=1, n_log2=8, lg=lg, nblk=1,
                         chan_mask=mask, abort_blk=0, abort_delay=delay,
                         rs_step=round(2 * (1 + rng.uniform(-0.01, 0.01)) * ONE),
                         rs_start=(4000 << 32) + rng.randrange(ONE),
                         cd_step=rng.randrange(-ONE // 64, ONE // 64), t_pre=3990 << 8,
                         lat_max=40, ready_pct=rng.choice([30, 50, 70]))
    rs_model.write_case(builddir, case)
    (pathlib.Path(builddir) / "stop.txt").write_text(f"{kind} {last}\n")
    where = ", last channel" if last else ""
    print(f"stop target {kind} ({KINDS[kind]}{where}) after {delay} cycles, taps {taps}, "
          f"{case.count} outputs, mask {mask:02x}")


def read_writes(builddir):
    """Samples that the stopped block wrote, as {(channel, sample): word}."""
    writes = {}
    for line in (pathlib.Path(builddir) / "writes.txt").read_text().split("\n"):
        if line.strip():
            ch, m, word = line.split()
            writes[(int(ch), int(m))] = int(word, 16)
    return writes


def check(builddir):
    """The stopped block wrote whole bursts of model data, and the rerun matches the model."""
    case, data, dump = rs_model.load_run(builddir)
    expect = data["expect"][0]
    failures = rs_model.compare(case, data["expect"], dump, [100], [0])
    failures += rs_model.check_positions(builddir, case, [100], [0])
    if -1 in dump or 0 in dump:
        failures.append("the stopped block was reported as finished")

    writes = read_writes(builddir)
    groups = {}
    wrong = {}
    for (ch, m), word in sorted(writes.items()):
        if not (case.chan_mask >> ch) & 1 or m >= case.count:
            failures.append(f"stopped block wrote channel {ch} sample {m}")
            continue
        groups.setdefault((ch, m // GROUP), set()).add(m)
        got = rs_model.to_complex(np.int64(word))
        want = expect[m, ch]
        want_q = np.clip(want.real, -32768, 32767) + 1j * np.clip(want.imag, -32768, 32767)
        if max(abs((got - want_q).real), abs((got - want_q).imag)) > rs_model.MAX_ERROR_LSB:
            wrong.setdefault((ch, m // GROUP), []).append((m, got, want))
    for (ch, group), samples in sorted(groups.items()):
        whole = set(range(group * GROUP, min((group + 1) * GROUP, case.count)))
        if samples != whole:
            failures.append(f"stopped block wrote {len(samples)} of the {len(whole)} samples of "
                            f"channel {ch} in group {group}")
        if (ch, group) in wrong:
            m, got, want = wrong[(ch, group)][0]
            failures.append(f"stopped block channel {ch} group {group}: "
                            f"{len(wrong[(ch, group)])} samples differ from the model, first "
                            f"sample {m}: got {got}, model {want:.2f}")
    print(f"stopped block wrote {len(writes)} samples in {len(groups)} bursts")
    return rs_model.finish(failures)
