#!/usr/bin/env python3
"""Writes rtl/ggu/bw_ggu_wigner_rom.v, the term table of the Wigner-D recurrence."""

import math
import sys

TERMS = 8
FRAC = 44


def sqrt_q44(num, den):
    twice = math.isqrt((4 * num << (2 * FRAC)) // den)
    return (twice + 1) // 2


def p_terms(l, i, a, b):
    if abs(b) < l:
        return [(0, (i, 0), (a, b))]
    if b == l:
        return [(0, (i, 1), (a, l - 1)), (1, (i, -1), (a, 1 - l))]
    return [(0, (i, 1), (a, 1 - l)), (0, (i, -1), (a, l - 1))]


def negate(terms):
    return [(1 - neg, ri, di) for neg, ri, di in terms]


def entry(l, m, n):
    delta = 1 if m == 0 else 0
    den = 2 * l * (2 * l - 1) if abs(n) == l else (l + n) * (l - n)
    u_num = (l + m) * (l - m)
    v_num = (1 + delta) * (l + abs(m) - 1) * (l + abs(m))
    w_num = (l - abs(m) - 1) * (l - abs(m))
    terms = []
    k_u = k_v = k_w = 0
    if u_num:
        k_u = sqrt_q44(u_num, den)
        terms += [(0,) + t for t in p_terms(l, 0, m, n)]
    if v_num:
        k_v = sqrt_q44(2 * v_num if abs(m) == 1 else v_num, 4 * den)
        k_v = -k_v if delta else k_v
        if m == 0:
            group = p_terms(l, 1, 1, n) + p_terms(l, -1, -1, n)
        elif m == 1:
            group = p_terms(l, 1, 0, n)
        elif m == -1:
            group = p_terms(l, -1, 0, n)
        elif m > 1:
            group = p_terms(l, 1, m - 1, n) + negate(p_terms(l, -1, 1 - m, n))
        else:
            group = p_terms(l, 1, m + 1, n) + p_terms(l, -1, -m - 1, n)
        terms += [(1,) + t for t in group]
    if w_num and not delta:
        k_w = -sqrt_q44(w_num, 4 * den)
        if m > 0:
            group = p_terms(l, 1, m + 1, n) + p_terms(l, -1, -m - 1, n)
        else:
            group = p_terms(l, 1, m - 1, n) + negate(p_terms(l, -1, 1 - m, n))
        terms += [(2,) + t for t in group]
    return terms, (k_u, k_v, k_w)


def encode(l, term):
    group, neg, (i, j), (a, b) = term
    ridx = (i + 1) * 3 + (j + 1)
    side = 2 * l - 1
    didx = (a + l - 1) * side + (b + l - 1)
    assert 0 <= didx < side * side
    return (1 << 12) | (group << 10) | (neg << 9) | (ridx << 5) | didx


def main(path):
    lines = [
        "// Term table of the Wigner-D recurrence, bands 2 and 3.",
        "module bw_ggu_wigner_rom (",
        "    input  wire         band3,",
        "    input  wire [  5:0] index,",
        "    output reg  [103:0] terms,",
        "    output reg  [143:0] coeffs",
        ");",
        "",
        "  always @(*) begin",
        "    terms  = 104'd0;",
        "    coeffs = 144'd0;",
        "    case ({band3, index})",
    ]
    for band3, l in ((0, 2), (1, 3)):
        side = 2 * l + 1
        for m in range(-l, l + 1):
            for n in range(-l, l + 1):
                idx = (m + l) * side + (n + l)
                terms, ks = entry(l, m, n)
                assert len(terms) <= TERMS
                word = 0
                for slot, term in enumerate(terms):
                    word |= encode(l, term) << (13 * slot)
                coeff = 0
                for slot, k in enumerate(ks):
                    coeff |= (k & ((1 << 48) - 1)) << (48 * slot)
                lines.append(f"      7'd{band3 * 64 + idx}: begin")
                lines.append(f"        terms  = 104'h{word:026x};")
                lines.append(f"        coeffs = 144'h{coeff:036x};")
                lines.append("      end")
    lines += [
        "      default: begin",
        "        terms  = 104'd0;",
        "        coeffs = 144'd0;",
        "      end",
        "    endcase",
        "  end",
        "",
        "endmodule",
        "",
    ]
    with open(path, "w") as out:
        out.write("\n".join(lines))


if __name__ == "__main__":
    main(sys.argv[1] if len(sys.argv) > 1 else "rtl/ggu/bw_ggu_wigner_rom.v")
