import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "det_common"))
import det_model as dm  # noqa: E402


def main():
    build, seed = sys.argv[1], int(sys.argv[2])
    rng = np.random.default_rng(seed)
    length = 64 if seed % 2 else 512
    snr = None if seed <= 2 else 6.0
    mask = 0x0F
    l_nom = 1500
    pre_wave = lambda t: dm.chirp(t, length, 0.4)
    post_wave = lambda t: dm.chirp(t, length, -0.4)
    refs = {(0, 0): dm.quantize_ref(pre_wave, length), (1, 0): dm.quantize_ref(post_wave, length)}
    starts = [600 + rng.uniform(0, 1), 600 + l_nom + 1900 + rng.uniform(0, 1)]
    total = int(starts[-1]) + l_nom + 2 * length + 600
    signal = np.zeros(total, dtype=complex)
    for start in starts:
        stretch = rng.uniform(-3, 3)
        dm.place(signal, pre_wave, length, start, 1.0)
        dm.place(signal, post_wave, length, start + l_nom + stretch, 1.0)
    channels = dm.make_channels(signal, rng, snr, mask)
    mode = dm.Mode(mask=mask, pre_len=length, post_len=length, theta=int(0.3 * 65536), hold=24,
                   l_nom=l_nom, margin=8)
    x = dm.channel_sum(channels, mask)
    events = dm.detect(x, [mode], refs)
    gap = max(40, length // 4 + 24)
    dm.write_case(build, channels, [gap] * total, [mode], refs, refs, events)
    for e in events:
        print(e)


if __name__ == "__main__":
    main()
