import math

CIC_WIDTH = 54
CIC_ORDER = 5
FIR_SHIFT = 6
OUT_SHIFT = 19
TWO_PI = 51472                 # 2 pi in 3.13
AMPLITUDE = 131056
QUARTER = [round(AMPLITUDE * math.sin(math.pi / 2 * k / 256)) for k in range(257)]
MASK = (1 << CIC_WIDTH) - 1
# Low bits pruned at the input of each CIC stage, integrators first.
CIC_DROP = [5] + [6] * (2 * CIC_ORDER - 1)


def oscillator(phase):
    """Return (cos, sin) of a 32-bit phase as 18-bit integers."""
    index = phase >> 22
    frac = (phase >> 10) & 0xFFF
    quadrant = index >> 8
    offset = index & 0xFF
    sin_addr = 256 - offset if quadrant & 1 else offset
    cos_addr = offset if quadrant & 1 else 256 - offset
    sin0 = -QUARTER[sin_addr] if quadrant & 2 else QUARTER[sin_addr]
    cos0 = -QUARTER[cos_addr] if ((quadrant >> 1) ^ quadrant) & 1 else QUARTER[cos_addr]
    delta = (frac * TWO_PI + 8192) >> 14
    sin = sin0 + ((cos0 * delta + (1 << 20)) >> 21)
    cos = cos0 - ((sin0 * delta + (1 << 20)) >> 21)
    return cos, sin


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def saturate(value, width):
    high = (1 << (width - 1)) - 1
    return max(-high - 1, min(high, value))


def ddc(frames, nco_word, ratio, shift, taps, change_at=0, new_word=0, new_ratio=0, skipped=()):
    """frames: list of 8 signed 24-bit samples per ADC frame, counted from the core reset. From
    frame change_at on (when it is above 0) the NCO word and the CIC ratio take their new values.
    Frames in the half-open ranges of skipped arrive while capture is disabled: they leave the
    oscillator, the integrators and the FIR history alone, but still count for the decimation
    phase and the FIR pairing. Frame n feeds the combs when n mod R is R - 1 and completes an FIR
    pair when n mod 2R is 2R - 1, with R the ratio in force for that frame. Returns a list of
    output frames, each a list of eight (I, Q) pairs."""
    streams = 16
    integ = [[0] * CIC_ORDER for _ in range(streams)]
    delay = [[0] * CIC_ORDER for _ in range(streams)]
    history = [[] for _ in range(streams)]
    phase = 0
    outputs = []
    for number, frame in enumerate(frames):
        if change_at and number == change_at:
            nco_word = new_word
            ratio = new_ratio or ratio
        comb_frame = number % ratio == ratio - 1
        fir_frame = number % (2 * ratio) == 2 * ratio - 1
        if any(start <= number < end for start, end in skipped):
            continue
        cos, sin = oscillator(phase)
        phase = (phase + nco_word) & 0xFFFFFFFF
        for stream in range(streams):
            x = frame[stream >> 1]
            coef = -sin if stream & 1 else cos
            value = (x * coef + (1 << 16)) >> 17
            # At R = 1 every stage forwards its input and keeps it as its state.
            bypass = ratio == 1
            value &= MASK
            for stage in range(CIC_ORDER):
                value &= ~((1 << CIC_DROP[stage]) - 1)
                if not bypass:
                    value = (integ[stream][stage] + value) & MASK
                integ[stream][stage] = value
            if not comb_frame:
                continue
            for stage in range(CIC_ORDER):
                value &= ~((1 << CIC_DROP[CIC_ORDER + stage]) - 1)
                old = delay[stream][stage]
                delay[stream][stage] = value
                if not bypass:
                    value = (value - old) & MASK
            sample = saturate(signed(value, CIC_WIDTH) >> (shift + FIR_SHIFT), 18)
            history[stream].append(sample)
        if not comb_frame:
            continue
        if fir_frame:
            out = []
            for channel in range(8):
                pair = []
                for stream in (2 * channel, 2 * channel + 1):
                    hist = history[stream]
                    acc = 0
                    for k, tap in enumerate(taps):
                        pos = len(hist) - 1 - k
                        if pos >= 0:
                            acc += tap * hist[pos]
                    pair.append(saturate((acc + (1 << (OUT_SHIFT - 1))) >> OUT_SHIFT, 16))
                out.append(tuple(pair))
            outputs.append(out)
    return outputs
