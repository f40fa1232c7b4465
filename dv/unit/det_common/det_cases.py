"""Detector scenarios shared by the det_* tests; each writes a case and its expected events."""
import numpy as np

import det_model as dm


def gaps_for(total, fill_until, modes_at, slow_gap):
    """Short gaps while the history fills, then room for the correlator."""
    gaps = []
    for n in range(total):
        gaps.append(12 if n < fill_until else slow_gap(n))
    return gaps


def window_gap(ends, half, one, both):
    """Gap for one reference, or for both within half samples of a postamble peak."""
    return lambda n: both if any(abs(n - end) <= half for end in ends) else one


def finish(build, channels, gaps, modes, refs, mask):
    x = dm.channel_sum(channels, mask)
    events = dm.detect(x, modes, refs)
    dm.write_case(build, channels, gaps, modes, refs, refs, events)
    for event in events:
        print(event)
    return events


def pn_case(build, seed):
    rng = np.random.default_rng(seed)
    length, snr = {1: (64, None), 2: (512, 0.0), 3: (4096, -6.0)}.get(seed, (512, 3.0))
    mask = 0xFF
    l_nom = length + 300
    pre = dm.PnWave(length, rng)
    post = dm.PnWave(length, rng)
    refs = {(0, 0): dm.quantize_ref(pre, length), (1, 0): dm.quantize_ref(post, length)}
    first = 300
    starts = [first + rng.uniform(0, 1)]
    if length < 4096:
        starts.append(first + 2 * l_nom + rng.uniform(0, 1))
    total = int(starts[-1]) + l_nom + length + 100
    signal = np.zeros(total, dtype=complex)
    ends = []
    for start in starts:
        dm.place(signal, pre, length, start, 1.0)
        dm.place(signal, post, length, start + l_nom + rng.uniform(-2, 2), 1.0)
        ends.append(int(start) + l_nom + length)
    channels = dm.make_channels(signal, rng, snr, mask, scale=1500.0)
    mode = dm.Mode(mask=mask, pre_len=length, post_len=length, theta=int(0.2 * 65536), hold=16,
                   l_nom=l_nom, margin=6)
    gaps = gaps_for(total, length - 4, None,
                    window_gap(ends, 80, length // 8 + 24, length // 4 + 24))
    return finish(build, channels, gaps, [mode], refs, mask)


def slots_case(build, seed):
    """Hold window, blanking, threshold, two open packets, drop and timeout."""
    rng = np.random.default_rng(seed)
    length = 64
    mask = 0x03
    l_nom = 1000
    pre = lambda t: dm.chirp(t, length, 0.4)
    post = lambda t: dm.chirp(t, length, -0.4)
    refs = {(0, 1): dm.quantize_ref(pre, length), (1, 1): dm.quantize_ref(post, length)}
    a = 500 + rng.uniform(0, 1)
    b = a + 650 + rng.uniform(0, 1)
    c = a + 1300 + rng.uniform(0, 1)
    weak = 3500 + rng.uniform(0, 1)
    total = 4300
    signal = np.zeros(total, dtype=complex)
    dm.place(signal, pre, length, a, 1.0)            # packet A, its postamble is missing
    dm.place(signal, pre, length, a + 150, 0.8)      # echo of A, blanked
    dm.place(signal, pre, length, b, 0.7)            # packet B in A's window
    dm.place(signal, pre, length, b + 11, 1.0)       # stronger path inside B's hold window
    dm.place(signal, pre, length, c, 1.0)            # third preamble with both slots open
    dm.place(signal, post, length, b + 11 + l_nom + 0.4, 1.0)
    dm.place(signal, pre, length, weak, 0.12)        # under the threshold
    channels = dm.make_channels(signal, rng, 6.0, mask, scale=3000.0)
    mode = dm.Mode(mask=mask, pre_len=length, post_len=length, pre_bank=1, post_bank=1,
                   theta=int(0.35 * 65536), hold=24, l_nom=l_nom, margin=400)
    gaps = gaps_for(total, 60, None, lambda n: 48)
    events = finish(build, channels, gaps, [mode], refs, mask)
    kinds = [e[0] for e in events]
    assert kinds.count("drop") == 1 and kinds.count("timeout") >= 1, kinds
    return events


def equal_case(build, seed):
    """The same waveform loaded as preamble and postamble."""
    rng = np.random.default_rng(seed)
    length = 128
    mask = 0x01
    l_nom = 900
    wave = dm.PnWave(length, rng)
    ref = dm.quantize_ref(wave, length)
    refs = {(0, 0): ref, (1, 0): ref}
    starts = [300 + rng.uniform(0, 1)]
    for _ in range(2):
        starts.append(starts[-1] + l_nom + length + 40 + rng.uniform(0, 30))
    total = int(starts[-1]) + l_nom + length + 300
    signal = np.zeros(total, dtype=complex)
    for start in starts:
        dm.place(signal, wave, length, start, 1.0)
        dm.place(signal, wave, length, start + l_nom + rng.uniform(-1, 1), 1.0)
    channels = dm.make_channels(signal, rng, 3.0, mask, scale=4000.0)
    mode = dm.Mode(mask=mask, pre_len=length, post_len=length, theta=int(0.3 * 65536), hold=12,
                   l_nom=l_nom, margin=10)
    gaps = gaps_for(total, length - 4, None, lambda n: 64)
    events = finish(build, channels, gaps, [mode], refs, mask)
    assert [e[0] for e in events] == ["pre", "post"] * 3, events
    return events


def mode_case(build, seed):
    """Back-to-back packets with 1,024 then 4,096-sample references."""
    rng = np.random.default_rng(seed)
    mask = 0x0F
    short, long = 1024, 4096
    waves = {}
    refs = {}
    for bank, length in ((0, short), (1, long)):
        for table in (0, 1):
            waves[(table, bank)] = dm.PnWave(length, rng)
            refs[(table, bank)] = dm.quantize_ref(waves[(table, bank)], length)
    l_short, l_long = short + 200, long + 200
    a = 1200 + rng.uniform(0, 1)
    switch = int(a) + l_short + short + 60
    b = switch + 40 + rng.uniform(0, 1)
    total = int(b) + l_long + long + 100
    signal = np.zeros(total, dtype=complex)
    dm.place(signal, waves[(0, 0)], short, a, 1.0)
    dm.place(signal, waves[(1, 0)], short, a + l_short, 1.0)
    dm.place(signal, waves[(0, 1)], long, b, 1.0)
    dm.place(signal, waves[(1, 1)], long, b + l_long + 0.3, 1.0)
    channels = dm.make_channels(signal, rng, 0.0, mask, scale=1500.0)
    first = dm.Mode(mask=mask, pre_len=short, post_len=short, pre_bank=0, post_bank=0,
                    theta=int(0.15 * 65536), hold=16, l_nom=l_short, margin=6)
    second = dm.Mode(mask=mask, pre_len=long, post_len=long, pre_bank=1, post_bank=1,
                     theta=int(0.15 * 65536), hold=16, l_nom=l_long, margin=6, apply_at=switch)
    short_gap = window_gap([int(a) + l_short + short], 80, short // 8 + 24, short // 4 + 24)
    long_gap = window_gap([int(b) + l_long + long], 80, long // 8 + 24, long // 4 + 24)
    gaps = gaps_for(total, short - 4, None, lambda n: short_gap(n) if n < switch else long_gap(n))
    events = finish(build, channels, gaps, [first, second], refs, mask)
    assert [e[0] for e in events] == ["pre", "post", "pre", "post"], events
    return events


def throughput_case(build, seed):
    """Both 4,096-sample references inside a window, with a burst of frames to measure cost."""
    rng = np.random.default_rng(seed)
    length = 4096
    mask = 0x0F
    l_nom = 300
    pre = lambda t: dm.chirp(t, length, 0.4)
    post = lambda t: dm.chirp(t, length, -0.4)
    refs = {(0, 0): dm.quantize_ref(pre, length), (1, 0): dm.quantize_ref(post, length)}
    start = 300 + rng.uniform(0, 1)
    total = int(start) + length + 700
    signal = np.zeros(total, dtype=complex)
    dm.place(signal, pre, length, start, 1.0)
    dm.place(signal, post, length, start + l_nom + 0.6, 1.0)
    channels = dm.make_channels(signal, rng, 10.0, mask, scale=1500.0)
    mode = dm.Mode(mask=mask, pre_len=length, post_len=length, theta=int(0.2 * 65536), hold=8,
                   l_nom=l_nom, margin=200)
    burst = int(start) + length + 150

    def gap(n):
        if burst <= n < burst + 14:
            return 8
        return 1100 if n > burst - 200 else 540

    gaps = gaps_for(total, length - 4, None, gap)
    return finish(build, channels, gaps, [mode], refs, mask)


def paths_case(build, seed):
    """Two paths of equal mean power that fade apart between the preamble and the postamble.
    The postamble time must come from the path that gave the preamble peak."""
    rng = np.random.default_rng(seed)
    length = 256
    mask = 0x0F
    l_nom = 2000
    delay = 16
    pre = dm.PnWave(length, rng)
    post = dm.PnWave(length, rng)
    refs = {(0, 0): dm.quantize_ref(pre, length), (1, 0): dm.quantize_ref(post, length)}
    start = 400 + rng.uniform(0, 1)
    stretch = 0.4
    total = int(start) + l_nom + length + delay + 400
    signal = np.zeros(total, dtype=complex)
    # Even seeds make the later path the stronger one at the preamble.
    strong, weak = 1.0, 0.8 * np.exp(2j * np.pi * rng.uniform())
    first_gain, second_gain = (weak, strong) if seed % 2 == 0 else (strong, weak)
    dm.place(signal, pre, length, start, first_gain)
    dm.place(signal, pre, length, start + delay, second_gain)
    dm.place(signal, post, length, start + l_nom + stretch, second_gain)
    dm.place(signal, post, length, start + l_nom + stretch + delay, first_gain)
    channels = dm.make_channels(signal, rng, 10.0, mask, scale=2000.0)
    mode = dm.Mode(mask=mask, pre_len=length, post_len=length, theta=int(0.15 * 65536), hold=32,
                   l_nom=l_nom, margin=40)
    gaps = gaps_for(total, length - 4, None, lambda n: length // 4 + 24)
    x = dm.channel_sum(channels, mask)
    corr = {}
    events = dm.detect(x, [mode], refs, keep=corr)
    assert [e[0] for e in events] == ["pre", "post"], events
    # Same-path rule: the postamble peak of the path that gave the preamble peak.
    t_pre = events[0][2]
    target = int(round(t_pre + l_nom + stretch))
    near = {pos: abs(value[0]) for pos, value in corr[1].items() if abs(pos - target) <= 3}
    peak = max(near, key=near.get)
    values = [corr[1].get(peak + d, (0j, 0))[0] for d in range(-4, 5)]
    metric = corr[1][peak][1]
    same_path = dm.fine_time(values, peak)
    assert abs(events[1][2] - same_path) < 1 / 16, (events[1], same_path)
    events[1] = ("post", events[1][1], same_path, metric)
    dm.write_case(build, channels, gaps, [mode], refs, refs, events)
    for event in events:
        print(event)
    return events


def disable_case(build, seed, reset=False):
    """Disabling in the middle of a packet closes it with a timeout, a reset closes it silently."""
    rng = np.random.default_rng(seed)
    length = 64
    mask = 0x0F
    l_nom = 1000
    pre = lambda t: dm.chirp(t, length, 0.4)
    post = lambda t: dm.chirp(t, length, -0.4)
    refs = {(0, 0): dm.quantize_ref(pre, length), (1, 0): dm.quantize_ref(post, length)}
    a = 300 + rng.uniform(0, 1)
    off = int(a) + length + 200
    b = a + 1500 + rng.uniform(0, 1)
    total = int(b) + l_nom + length + 200
    signal = np.zeros(total, dtype=complex)
    dm.place(signal, pre, length, a, 1.0)
    dm.place(signal, post, length, a + l_nom, 1.0)
    dm.place(signal, pre, length, b, 1.0)
    dm.place(signal, post, length, b + l_nom + rng.uniform(-2, 2), 1.0)
    channels = dm.make_channels(signal, rng, 10.0, mask, scale=2000.0)
    mode = dm.Mode(mask=mask, pre_len=length, post_len=length, theta=int(0.3 * 65536), hold=16,
                   l_nom=l_nom, margin=8)
    gaps = gaps_for(total, length - 4, None, lambda n: 48)
    x = dm.channel_sum(channels, mask)
    if reset:
        events = dm.detect(x, [mode], refs, resets=(off,))
        assert [e[0] for e in events] == ["pre", "pre", "post"], events
        dm.write_case(build, channels, gaps, [mode], refs, refs, events, resets=[(off, 7)])
    else:
        events = dm.detect(x, [mode], refs, disables=(off,))
        assert [e[0] for e in events] == ["pre", "timeout", "pre", "post"], events
        dm.write_case(build, channels, gaps, [mode], refs, refs, events, disables=[(off, 40)])
    for event in events:
        print(event)
    return events


def random_case(build, seed, lengths=(64, 128, 256, 512, 1024)):
    """One packet with a random reference type, length, noise, offset and stretch."""
    rng = np.random.default_rng(seed)
    length = int(rng.choice(lengths))
    snr = [None, 10.0, 3.0, 0.0, -3.0][int(rng.integers(5))]
    mask = int(rng.integers(1, 256))
    l_nom = length + int(rng.integers(100, 2000))
    if rng.integers(2):
        pre = lambda t: dm.chirp(t, length, 0.4)
        post = lambda t: dm.chirp(t, length, -0.4)
    else:
        pre = dm.PnWave(length, rng)
        post = dm.PnWave(length, rng)
    refs = {(0, 0): dm.quantize_ref(pre, length), (1, 0): dm.quantize_ref(post, length)}
    start = 100 + rng.uniform(0, 100)
    stretch = rng.uniform(-0.01, 0.01) * l_nom
    margin = 8
    total = int(start + l_nom + stretch) + length + 200
    signal = np.zeros(total, dtype=complex)
    dm.place(signal, pre, length, start, 1.0)
    dm.place(signal, post, length, start + l_nom + stretch, 1.0)
    channels = dm.make_channels(signal, rng, snr, mask, scale=float(rng.uniform(300, 3000)))
    mode = dm.Mode(mask=mask, pre_len=length, post_len=length, theta=int(0.25 * 65536),
                   hold=int(rng.integers(0, 40)), l_nom=l_nom, margin=margin)
    end = int(start + l_nom) + length
    half = int(0.01 * l_nom) + margin + 60
    gaps = gaps_for(total, length - 4, None,
                    window_gap([end], half, length // 8 + 24, length // 4 + 24))
    events = finish(build, channels, gaps, [mode], refs, mask)
    truth = (BASE + start, BASE + start + l_nom + stretch)
    return events, truth, snr


BASE = dm.BASE_INDEX
