#!/usr/bin/env python3
# ============================================================================
# gen_fit_rom.py : writes the fit seed tables, ahs_tf_fit_rom.v
# ============================================================================
"""Write ahs_tf_fit_rom.v, the reciprocal square root and reciprocal seeds.

    RSQRT[k] = floor(2^19 / sqrt(k + 0.5) + 0.5)    k = 64 to 255
    RECIP[k] = floor(2^24 / (256 + k + 0.5) + 0.5)  k = 0 to 255

Both are computed in exact integer arithmetic. The output is passed through
verible-verilog-format, as every RTL file of the block is.
"""

import math
import pathlib
import subprocess
import sys

SEED_W = 16


def rsqrt_seed(k):
    # n = floor(X + 1/2) with X^2 = 2^39 / (2k + 1) is the largest n
    # with (2n - 1)^2 (2k + 1) <= 2^41.
    root = math.isqrt(2**41 // (2 * k + 1))
    return (root + 1) // 2


def recip_seed(k):
    # n = floor(2^25 / d + 1/2) with d = 2 (256 + k) + 1
    divisor = 2 * (256 + k) + 1
    return (2**26 + divisor) // (2 * divisor)


def case_lines(entries):
    lines = []
    for index, seed in entries:
        assert 0 <= seed < 2**SEED_W
        lines.append(f"8'd{index}: seed = {SEED_W}'d{seed};")
    lines.append(f"default: seed = {SEED_W}'d0;")
    return lines


def render():
    rsqrt = case_lines((k, rsqrt_seed(k)) for k in range(64, 256))
    recip = case_lines((k, recip_seed(k)) for k in range(256))
    indent = "                    "
    text = f"""\
// ============================================================================
// ahs_tf_fit_rom.v : fit seed tables, written by gen_fit_rom.py
// ============================================================================
// Generated file: edit gen_fit_rom.py and run it again instead.
module ahs_tf_fit_rom #(
    parameter TABLE = "RSQRT"
) (
    input  wire [7:0] index,
    output reg  [{SEED_W - 1}:0] seed
);

    generate
        if (TABLE == "RSQRT") begin : g_rsqrt

            // ----------------------------------------------------------------
            // 2^19 / sqrt(k + 0.5), indices 64 to 255
            // ----------------------------------------------------------------
            always @(*) begin
                case (index)
{chr(10).join(indent + line for line in rsqrt)}
                endcase
            end

        end else begin : g_recip

            // ----------------------------------------------------------------
            // 2^24 / (256 + k + 0.5), indices 0 to 255
            // ----------------------------------------------------------------
            always @(*) begin
                case (index)
{chr(10).join(indent + line for line in recip)}
                endcase
            end

        end
    endgenerate

endmodule
"""
    return text


def main():
    target = pathlib.Path(__file__).with_name("ahs_tf_fit_rom.v")
    formatted = subprocess.run(
        ["verible-verilog-format", "--indentation_spaces=4", "-"],
        input=render(),
        capture_output=True,
        text=True,
        check=True,
    ).stdout
    target.write_text(formatted)
    return 0


if __name__ == "__main__":
    sys.exit(main())
