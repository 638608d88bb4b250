#!/usr/bin/env python3
"""Writes the term tables of the Wigner-D recurrence: rtl/ggu/bw_ggu_wigner_ops.v
(the products of each phase), rtl/ggu/bw_ggu_wigner_rom.v (the entry of each
lane and phase) and rtl/include/bw_ggu_wigner.vh (sizes and latency)."""

import math
import random
import sys

LATENCY = 7  # operands, two product cycles, group sums, two constant cycles, sum
FRAC = 39
K_W = FRAC + 2
PHASES = 15
SLOT_BITS = 4  # {used, group, negate} of one product for one lane

# Products per phase and constant slots per lane. Every product of a phase is
# formed once and shared by the entries of that phase that use it.
BANDS = {
    2: {"mults": 6, "constants": [2, 1], "seed": 1},
    3: {"mults": 11, "constants": [3, 2, 2, 1], "seed": 1},
}
SLOTS = max(b["mults"] for b in BANDS.values())

# The covariance takes R_ik R_jk of its entry (i, j) from slot k of the band 2
# products in phases 0 to 5, in the order 00, 01, 02, 11, 12, 22.
SIGMA_ENTRIES = [(0, 0), (0, 1), (0, 2), (1, 1), (1, 2), (2, 2)]
D1_ROW = {0: 1, 1: -1, 2: 0}  # R row or column to its D^1 index


def sqrt_fix(num, den):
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
        k_u = sqrt_fix(u_num, den)
        terms += [(0,) + t for t in p_terms(l, 0, m, n)]
    if v_num:
        k_v = sqrt_fix(2 * v_num if abs(m) == 1 else v_num, 4 * den)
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
        k_w = -sqrt_fix(w_num, 4 * den)
        if m > 0:
            group = p_terms(l, 1, m + 1, n) + p_terms(l, -1, -m - 1, n)
        else:
            group = p_terms(l, 1, m - 1, n) + negate(p_terms(l, -1, 1 - m, n))
        terms += [(2,) + t for t in group]
    return terms, (k_u, k_v, k_w)


def operand_code(l, r_index, d_index):
    """Multiplier operands {band 1 entry, band l - 1 entry}."""
    (i, j), (a, b) = r_index, d_index
    side = 2 * l - 1
    didx = (a + l - 1) * side + (b + l - 1)
    assert 0 <= didx < side * side
    return ((i + 1) * 3 + (j + 1)) << 5 | didx


def sigma_codes(phase):
    """Products R_ik R_jk of the covariance entry of a phase, by slot k. Both
    factors are entries of D^1, so the order that band 2 uses is taken where
    band 2 has that product."""
    if phase >= len(SIGMA_ENTRIES):
        return []
    band2 = set()
    for e in band_entries(2):
        band2 |= e["products"]
    i, j = SIGMA_ENTRIES[phase]
    codes = []
    for k in range(3):
        first = operand_code(2, (D1_ROW[i], D1_ROW[k]), (D1_ROW[j], D1_ROW[k]))
        second = operand_code(2, (D1_ROW[j], D1_ROW[k]), (D1_ROW[i], D1_ROW[k]))
        codes.append(second if second in band2 and first not in band2 else first)
    return codes


def band_entries(l):
    side = 2 * l + 1
    out = []
    for m in range(-l, l + 1):
        for n in range(-l, l + 1):
            terms, ks = entry(l, m, n)
            products = [operand_code(l, t[2], t[3]) for t in terms]
            assert len(set(products)) == len(products)
            out.append({
                "index": (m + l) * side + (n + l),
                "terms": terms,
                "ks": ks,
                "used": sum(1 for k in ks if k),
                "products": frozenset(products),
            })
    return out


def schedule(l):
    """Places every entry of band l in a (phase, lane) whose lane has enough
    constant slots, so that no phase needs more distinct products than the
    band has multipliers. A seeded local search, so the tables are reproducible."""
    spec = BANDS[l]
    caps, mults = spec["constants"], spec["mults"]
    rnd = random.Random(spec["seed"])
    ents = band_entries(l)
    places = [(p, c) for p in range(PHASES) for c in range(len(caps))]
    occupant = {place: None for place in places}
    free = list(places)
    for i in sorted(range(len(ents)), key=lambda i: (-ents[i]["used"], ents[i]["index"])):
        fits = [pl for pl in free if caps[pl[1]] >= ents[i]["used"]]
        place = rnd.choice(fits)
        free.remove(place)
        occupant[place] = i

    def union(p):
        found = set(sigma_codes(p)) if l == 2 else set()
        for c in range(len(caps)):
            if occupant[(p, c)] is not None:
                found |= ents[occupant[(p, c)]]["products"]
        return len(found)

    def cost(sizes):
        return sum(10 * max(0, s - mults) ** 2 + max(0, s - mults + 1) for s in sizes)

    sizes = [union(p) for p in range(PHASES)]
    current = cost(sizes)
    steps = 400000
    for step in range(steps):
        if max(sizes) <= mults:
            break
        temp = max(0.05, 2.0 * (1 - step / steps))
        a, b = rnd.choice(places), rnd.choice(places)
        if a[0] == b[0]:
            continue
        ia, ib = occupant[a], occupant[b]
        if ia is None and ib is None:
            continue
        if ia is not None and caps[b[1]] < ents[ia]["used"]:
            continue
        if ib is not None and caps[a[1]] < ents[ib]["used"]:
            continue
        occupant[a], occupant[b] = ib, ia
        trial = list(sizes)
        trial[a[0]] = union(a[0])
        trial[b[0]] = union(b[0])
        value = cost(trial)
        if value <= current or rnd.random() < math.exp(-(value - current) / temp):
            current, sizes = value, trial
        else:
            occupant[a], occupant[b] = ia, ib
    assert max(sizes) <= mults, f"band {l}: no schedule with {mults} products a phase"
    return ents, occupant


def assign_slots(l, ents, occupant):
    """Puts the products of each phase in multiplier slots so that each
    group sum of a lane sees as few slots as it can, which trims its adders."""
    caps = BANDS[l]["constants"]
    mults = BANDS[l]["mults"]
    seen = set()  # (lane, constant slot, multiplier slot)
    table = []
    for p in range(PHASES):
        users = {}
        for c in range(len(caps)):
            i = occupant[(p, c)]
            if i is None:
                continue
            slot_of = {}
            for g, k in enumerate(ents[i]["ks"]):
                if k:
                    slot_of[g] = len(slot_of)
            for group, _neg, r_index, d_index in ents[i]["terms"]:
                users.setdefault(operand_code(l, r_index, d_index), []).append((c, slot_of[group]))
        slots = {}
        if l == 2:
            for k, code in enumerate(sigma_codes(p)):
                slots[code] = k
                for u in users.get(code, []):
                    seen.add((u[0], u[1], k))
        products = sorted((x for x in users if x not in slots), key=lambda x: (-len(users[x]), x))
        for x in products:
            best = None
            for s in range(mults):
                if s in slots.values():
                    continue
                fresh = sum(1 for u in users[x] if (u[0], u[1], s) not in seen)
                if best is None or fresh < best[0]:
                    best = (fresh, s)
            slots[x] = best[1]
            for u in users[x]:
                seen.add((u[0], u[1], best[1]))
        table.append(slots)
    return table, len(seen)


def build(l):
    ents, occupant = schedule(l)
    slots, inputs = assign_slots(l, ents, occupant)
    caps = BANDS[l]["constants"]
    ops = []
    lanes = []
    for p in range(PHASES):
        word = 0
        for code, s in slots[p].items():
            word |= code << (9 * s)
        if l == 2:
            for k, code in enumerate(sigma_codes(p)):
                assert (word >> (9 * k)) & 0x1FF == code
        ops.append(word)
    for c in range(len(caps)):
        rows = []
        for p in range(PHASES):
            i = occupant[(p, c)]
            if i is None:
                rows.append(None)
                continue
            e = ents[i]
            slot_of = {}
            coeff = 0
            for g, k in enumerate(e["ks"]):
                if k:
                    slot_of[g] = len(slot_of)
                    coeff |= (k & ((1 << K_W) - 1)) << (K_W * slot_of[g])
            members = 0
            for group, neg, r_index, d_index in e["terms"]:
                s = slots[p][operand_code(l, r_index, d_index)]
                members |= (0b1000 | slot_of[group] << 1 | neg) << (SLOT_BITS * s)
            rows.append((e["index"], members, coeff))
        lanes.append(rows)
    uses = 0  # one bit per product slot of each group sum, lane 0 lowest
    for c, rows in enumerate(lanes):
        for row in rows:
            if row is None:
                continue
            for s in range(SLOTS):
                member = (row[1] >> (SLOT_BITS * s)) & 0xF
                if member & 0b1000:
                    uses |= 1 << (3 * SLOTS * c + SLOTS * ((member >> 1) & 3) + s)
    return ops, lanes, inputs, uses


def main(rom_path, ops_path, header):
    tables = {l: build(l) for l in (2, 3)}
    op_w = 9 * SLOTS
    mem_w = SLOT_BITS * SLOTS

    ops = [
        "// Products of each phase of the Wigner-D recurrence, {band 1 entry, band l - 1 entry}",
        "// a slot, generated by dv/unit/ggu/gen_wigner_rom.py.",
        "module bw_ggu_wigner_ops (",
        "    input  wire        band3,",
        "    input  wire [ 3:0] phase,",
        f"    output reg  [{op_w - 1:2d}:0] operands",
        ");",
        "",
        "  always @(*) begin",
        "    case ({",
        "      band3, phase",
        "    })",
    ]
    for band3, l in ((0, 2), (1, 3)):
        for p, word in enumerate(tables[l][0]):
            ops.append(f"      5'd{(band3 << 4) | p}: operands = {op_w}'h{word:0{(op_w + 3) // 4}x};")
    ops += [f"      default: operands = {op_w}'d0;", "    endcase", "  end", "", "endmodule", ""]
    with open(ops_path, "w") as out:
        out.write("\n".join(ops))

    rom = [
        "// Entry of each lane and phase of the Wigner-D recurrence, with the products of",
        "// its group sums and its constants, generated by dv/unit/ggu/gen_wigner_rom.py.",
        "module bw_ggu_wigner_rom (",
        "    input  wire         band3,",
        "    input  wire [  1:0] lane,",
        "    input  wire [  3:0] phase,",
        "    output reg          valid,",
        "    output reg  [  5:0] index,",
        f"    output reg  [{mem_w - 1:3d}:0] members,  // {{used, group, negate}} a product slot",
        "    output reg  [122:0] coeffs",
        ");",
        "",
        "  always @(*) begin",
        "    valid   = 1'b0;",
        "    index   = 6'd0;",
        f"    members = {mem_w}'d0;",
        "    coeffs  = 123'd0;",
        "    case ({",
        "      band3, lane, phase",
        "    })",
    ]
    for band3, l in ((0, 2), (1, 3)):
        for lane, rows in enumerate(tables[l][1]):
            for p, row in enumerate(rows):
                if row is None:
                    continue
                idx, members, coeff = row
                key = (band3 << 6) | (lane << 4) | p
                rom += [
                    f"      7'd{key}: begin",
                    "        valid   = 1'b1;",
                    f"        index   = 6'd{idx};",
                    f"        members = {mem_w}'h{members:0{(mem_w + 3) // 4}x};",
                    f"        coeffs  = 123'h{coeff:031x};",
                    "      end",
                ]
    rom += [
        "      default: begin",
        "        valid   = 1'b0;",
        "        index   = 6'd0;",
        f"        members = {mem_w}'d0;",
        "        coeffs  = 123'd0;",
        "      end",
        "    endcase",
        "  end",
        "",
        "endmodule",
        "",
    ]
    with open(rom_path, "w") as out:
        out.write("\n".join(rom))

    def packed(values):
        return "{" + ", ".join(f"8'd{v}" for v in reversed(values)) + "}"

    head = [
        "// Sizes and latency of the Wigner-D recurrence, generated by dv/unit/ggu/gen_wigner_rom.py.",
        "// An entry is written LAT cycles after the phase it issues in.",
        "// verilator lint_off UNUSEDPARAM",
        f"localparam [3:0] BW_GGU_WIGNER_LAT = 4'd{LATENCY};",
        f"localparam BW_WIGNER_SLOTS = {SLOTS};",
    ]
    for l in (2, 3):
        caps = BANDS[l]["constants"]
        head.append(f"localparam BW_WIGNER{l}_LANES = {len(caps)};")
        head.append(f"localparam BW_WIGNER{l}_MULTS = {BANDS[l]['mults']};")
        head.append(f"localparam [{8 * len(caps) - 1}:0] BW_WIGNER{l}_CONSTANTS = {packed(caps)};")
        width = 3 * SLOTS * len(caps)
        head.append(f"localparam [{width - 1}:0] BW_WIGNER{l}_USES = {width}'h{tables[l][3]:0{(width + 3) // 4}x};")
    head.append("// verilator lint_on UNUSEDPARAM")
    with open(header, "w") as out:
        out.write("\n".join(head) + "\n")
    for l in (2, 3):
        print(f"band {l}: {BANDS[l]['mults']} products a phase, {tables[l][2]} group-sum inputs")


if __name__ == "__main__":
    args = sys.argv[1:] + [None] * 3
    main(args[0] or "rtl/ggu/bw_ggu_wigner_rom.v",
         args[1] or "rtl/ggu/bw_ggu_wigner_ops.v",
         args[2] or "rtl/include/bw_ggu_wigner.vh")
