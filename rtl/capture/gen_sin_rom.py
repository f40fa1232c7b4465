#!/usr/bin/env python3
import math
import pathlib
import subprocess

POINTS = 256            # quarter wave, one extra entry closes it at pi/2
AMPLITUDE = 131056      # 2^17 - 16 leaves room for the interpolation step


def table():
    return [round(AMPLITUDE * math.sin(math.pi / 2 * k / POINTS)) for k in range(POINTS + 1)]


def verible_format(text):
    """Return text in verible-verilog-format's layout, as make lint requires of every RTL file."""
    return subprocess.run(["verible-verilog-format", "-"], input=text, capture_output=True,
                          text=True, check=True).stdout


def main():
    lines = [
        "// Quarter-wave sine table of the DDC oscillator, written by gen_sin_rom.py.",
        "module eu_ddc_sin_rom (",
        "  input  logic [8:0]         addr_i,",
        "  output logic signed [17:0] data_o",
        ");",
        "",
        "  always_comb begin",
        "    case (addr_i)",
    ]
    for k, value in enumerate(table()):
        lines.append(f"      9'd{k}: data_o = 18'sd{value};")
    lines += [
        "      default: data_o = 18'sd0;",
        "    endcase",
        "  end",
        "",
        "endmodule",
        "",
    ]
    out = pathlib.Path(__file__).resolve().parent / "eu_ddc_sin_rom.sv"
    out.write_text(verible_format("\n".join(lines)))


if __name__ == "__main__":
    main()
