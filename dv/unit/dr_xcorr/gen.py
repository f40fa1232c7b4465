#!/usr/bin/env python3
import pathlib
import sys

import numpy as np

SCRATCH = 0x20_0000_0000
TABLE_DEPTH = 4096
BIG_CASE = (4096, 1024)


def nf_log2(length, win):
    points = length + 2 * win - 1
    return points.bit_length()


def align256(value):
    return (value + 255) // 256 * 256


class Command:
    def __init__(self, length, win, mask, ready_delay, abort_delay=0, error="", ready_pct=100):
        self.length = length
        self.win = win
        self.mask = mask
        self.ready_delay = ready_delay
        self.abort_delay = abort_delay
        self.error = error  # "", "read" or "write"
        self.ready_pct = ready_pct


# Seed 1 has the smallest and the largest span and the abort and error cases, the other seeds
# draw mid-size spans and masks.
def commands(seed, rng):
    if seed == 1:
        return [
            Command(64, 4, 0x08, ready_delay=50),
            Command(*BIG_CASE, 0xFF, ready_delay=20000),
            Command(300, 50, 0x81, ready_delay=0, ready_pct=40),
            Command(1024, 200, 0xFF, ready_delay=3000, abort_delay=3000 + 24000),
            Command(200, 20, 0x3C, ready_delay=100, error="read"),
            Command(512, 64, 0xFF, ready_delay=10, error="write"),
            Command(64, 4, 0xFF, ready_delay=10, abort_delay=5),
            Command(100, 14, 0x55, ready_delay=500),
            Command(64, 4, 0x00, ready_delay=10),
        ]
    result = []
    for index in range(5):
        length = int(rng.integers(64, 1025))
        win = int(rng.integers(4, 257))
        mask = [1 << int(rng.integers(0, 8)), 0xFF, int(rng.integers(1, 256))][index % 3]
        result.append(Command(length, win, mask, ready_delay=int(rng.integers(0, 3000)),
                              ready_pct=int(rng.choice([30, 70, 100]))))
    # The abort falls while the inverse results stream out.
    length, win = int(rng.integers(64, 513)), int(rng.integers(4, 65))
    points = 1 << nf_log2(length, win)
    duration = 17 * (1.75 * points + 100) + points
    result.append(Command(length, win, 0xFF, ready_delay=200,
                          abort_delay=200 + int(duration * rng.uniform(0.4, 0.9))))
    result.append(Command(int(rng.integers(64, 257)), 16, int(rng.integers(1, 256)),
                          ready_delay=50, error=str(rng.choice(["read", "write"]))))
    result.append(Command(128, 8, 0xFF, ready_delay=0))
    return result


def span_samples(rng, ref, length, win):
    """One channel: a scaled, delayed copy of the reference plus noise at a random level."""
    size = length + 2 * win
    level = float(rng.choice([0.0, 1.0, 3.0, 40.0, 1500.0, 20000.0]))
    noise = float(rng.choice([0.0, 0.5, 2.0, 30.0, 3000.0]))
    span = np.zeros(size, dtype=complex)
    if level > 0:
        delay = int(rng.integers(0, 2 * win + 1))
        gain = level / 128 * np.exp(2j * np.pi * rng.random())
        span[delay:delay + length] += gain * ref[:length]
    span += noise * (rng.standard_normal(size) + 1j * rng.standard_normal(size))
    re = np.clip(np.round(span.real), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(span.imag), -32768, 32767).astype(np.int64)
    return re, im


def main():
    out = pathlib.Path(sys.argv[1])
    seed = int(sys.argv[2])
    rng = np.random.default_rng(1000 + seed)

    # reference tables: post, bank, address
    tables = rng.integers(-128, 128, size=(2, 2, TABLE_DEPTH, 2))
    with open(out / "ref.hex", "w") as f:
        for post in range(2):
            for bank in range(2):
                for address in range(TABLE_DEPTH):
                    re, im = tables[post, bank, address]
                    f.write(f"{(int(im) & 0xFF) << 8 | (int(re) & 0xFF):04x}\n")
    np.save(out / "tables.npy", tables)

    memory = open(out / "mem.hex", "w")
    case = open(out / "case.txt", "w")
    cmds = commands(seed, rng)
    case.write(f"{len(cmds)}\n")
    base = SCRATCH
    spans = {}
    for index, cmd in enumerate(cmds):
        post = int(rng.integers(0, 2))
        bank = int(rng.integers(0, 2))
        stride = align256(4 * (cmd.length + 2 * cmd.win)) + 256 * int(rng.integers(0, 2))
        span_base = base + 512
        spec_base = span_base + 8 * stride
        log2n = nf_log2(cmd.length, cmd.win)
        ref = tables[post, bank, :, 0] + 1j * tables[post, bank, :, 1]
        for channel in range(8):
            # Words past the span in its last beat and the rest of the stride hold noise, which
            # the zero padding must not let through.
            words = stride // 4
            fill = rng.integers(0, 1 << 32, size=words, dtype=np.uint64)
            re, im = span_samples(rng, ref, cmd.length, cmd.win)
            fill[:len(re)] = (im.astype(np.uint64) & 0xFFFF) << 16 | (re.astype(np.uint64) & 0xFFFF)
            spans[(index, channel)] = (re, im)
            for beat in range(words // 4):
                value = 0
                for lane in range(4):
                    value |= int(fill[4 * beat + lane]) << (32 * lane)
                memory.write(f"{span_base + channel * stride + 16 * beat:010x} {value:032x}\n")
        err_low = err_high = 0
        if cmd.error == "read":
            channel = [c for c in range(8) if cmd.mask >> c & 1][-1]
            err_low = span_base + channel * stride + 256
            err_high = err_low + 15
        elif cmd.error == "write":
            err_low = spec_base + 4 * (1 << log2n) - 256
            err_high = err_low + 15
        case.write(f"{cmd.length} {cmd.win} {log2n} {cmd.mask} {post} {bank} {span_base:x} "
                   f"{stride} {spec_base:x} {cmd.ready_delay} {cmd.abort_delay} "
                   f"{err_low:x} {err_high:x} {cmd.ready_pct}\n")
        base = align256(spec_base + 4 * (1 << log2n)) + 4096
    memory.close()
    case.close()
    np.savez(out / "spans.npz", **{f"{i}_{c}_{part}": spans[(i, c)][k]
                                   for (i, c) in spans for k, part in enumerate(("re", "im"))})


if __name__ == "__main__":
    main()
