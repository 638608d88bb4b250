"""Writes the constant tables of the FP32 function units as Verilog case ROMs."""

import pathlib
import sys

import fp_ref

HEADER = {
    "recip": "// Reciprocal seed table, 1/(1 + (k + 0.5)/256) in 0.16 fixed point.",
    "rsqrt": "// Reciprocal square root seed table and its exact square.",
    "exp": "// Exponential tables 2^(j/64) and 2^(j/4096) - 1 in 2.30 fixed point.",
}


def case_lines(select, target, width, table, hex_digits):
    lines = [f"    case ({select})"]
    for index, value in enumerate(table):
        lines.append(f"      {len(bin(len(table) - 1)) - 2}'d{index}: {target} = {width}'h{value:0{hex_digits}X};")
    lines.append("    endcase")
    return lines


def rom(name, ports, body):
    text = [HEADER[name], f"module bw_fp32_{name}_rom (", ",\n".join(ports), ");", ""]
    text += ["  always @(*) begin"] + body + ["  end", "", "endmodule", ""]
    return "\n".join(text)


def main(out_dir):
    out = pathlib.Path(out_dir)
    recip = rom(
        "recip",
        ["    input  wire [ 7:0] index", "    output reg  [15:0] seed"],
        case_lines("index", "seed", 16, fp_ref.RECIP_T, 4),
    )
    squares = [t * t for t in fp_ref.RSQRT_T]
    rsqrt = rom(
        "rsqrt",
        ["    input  wire [ 7:0] index", "    output reg  [15:0] seed", "    output reg  [31:0] square"],
        case_lines("index", "seed", 16, fp_ref.RSQRT_T, 4) + case_lines("index", "square", 32, squares, 8),
    )
    exp = rom(
        "exp",
        [
            "    input  wire [ 5:0] coarse_index",
            "    input  wire [ 5:0] fine_index",
            "    output reg  [30:0] coarse",
            "    output reg  [23:0] fine",
        ],
        case_lines("coarse_index", "coarse", 31, fp_ref.EXP_T1, 8)
        + case_lines("fine_index", "fine", 24, fp_ref.EXP_T2, 6),
    )
    (out / "bw_fp32_recip_rom.v").write_text(recip)
    (out / "bw_fp32_rsqrt_rom.v").write_text(rsqrt)
    (out / "bw_fp32_exp_rom.v").write_text(exp)


if __name__ == "__main__":
    main(sys.argv[1])
