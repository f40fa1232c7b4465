#!/usr/bin/env python3
"""Write eu_det_fd_rom.sv, the fractional-delay taps of the detector's fine timing."""
import math
import pathlib
import subprocess

PHASES = 16       # 1/16-sample steps
TAPS = 8          # samples k - 3 to k + 4 around position k + phase/16
CENTER = 3
FRAC_BITS = 14    # signed 2.14


def window(x):
    # Blackman window over the eight-sample span
    return 0.42 + 0.5 * math.cos(math.pi * x / 4) + 0.08 * math.cos(math.pi * x / 2)


def sinc(x):
    return 1.0 if x == 0 else math.sin(math.pi * x) / (math.pi * x)


def taps(phase):
    values = []
    for tap in range(TAPS):
        x = tap - CENTER - phase / PHASES
        values.append(sinc(x) * window(x))
    total = sum(values)
    return [v / total for v in values]


def table():
    return [[round(v * (1 << FRAC_BITS)) for v in taps(phase)] for phase in range(PHASES)]


def verible_format(text):
    """Return text in verible-verilog-format's layout, as make lint requires of every RTL file."""
    return subprocess.run(["verible-verilog-format", "-"], input=text, capture_output=True,
                          text=True, check=True).stdout


def main():
    lines = [
        "// Fractional-delay taps of the fine timing, written by gen_fd_rom.py.",
        "module eu_det_fd_rom (",
        "  input  logic [3:0]         phase_i,",
        "  input  logic [2:0]         tap_i,",
        "  output logic signed [15:0] coef_o",
        ");",
        "",
        "  always_comb begin",
        "    unique case ({phase_i, tap_i})",
    ]
    for phase, row in enumerate(table()):
        for tap, value in enumerate(row):
            lines.append(f"      7'd{phase * TAPS + tap}: coef_o = {'-' if value < 0 else ''}16'sd{abs(value)};")
    lines += [
        "      default: coef_o = 16'sd0;",
        "    endcase",
        "  end",
        "",
        "endmodule",
        "",
    ]
    out = pathlib.Path(__file__).resolve().parent / "eu_det_fd_rom.sv"
    out.write_text(verible_format("\n".join(lines)))


if __name__ == "__main__":
    main()
