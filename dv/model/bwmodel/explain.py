import re
import sys

RECORD_FIELDS = ["position x", "position y", "position z", "s00", "s01", "s02", "s11", "s12", "s22", "opacity"]


def read_meta(case_dir):
    meta = {"region": [], "record": {}, "instr": {}}
    with open(f"{case_dir}/meta.txt") as handle:
        for line in handle:
            key, _, value = line.rstrip("\n").partition("=")
            fields = value.split()
            if len(fields) == 2 and all(re.fullmatch(r"[0-9a-f]+", field) for field in fields):
                meta["region"].append((int(fields[0], 16), int(fields[1], 16), key))
            elif key == "record":
                index, tile, x, y = (int(v) for v in value.split(","))
                meta["record"][index] = (tile, x, y)
            elif key == "instr":
                index, note = value.split(",", 1)
                meta["instr"][int(index)] = note
            else:
                meta[key] = value
    return meta


def record_field(offset, lines):
    line, byte = divmod(offset, 64)
    if line == 0 and byte < 40:
        return RECORD_FIELDS[byte // 4]
    j = (byte - 40) // 2 if line == 0 else 12 + (line - 1) * 32 + byte // 2
    if j >= 48:
        return "padding"
    k, colour = divmod(j, 3)
    band = int(k ** 0.5)
    return f"SH coefficient {j} (band {band}, m {k - band * band - band}, colour {'rgb'[colour]})"


def tiles(meta):
    width, height, side = int(meta["width"]), int(meta["height"]), int(meta["tile"])
    for ty in range(0, height, side):
        for tx in range(0, width, side):
            yield tx, ty, min(side, width - tx), min(side, height - ty)


def describe(meta, address):
    for start, end, label in meta["region"]:
        if not start <= address < end:
            continue
        offset = address - start
        if label == "records":
            lines = (1, 1, 2, 3)[int(meta.get("sh_degree", 0))]
            index, inner = divmod(offset, 64 * lines)
            where = meta["record"].get(index)
            origin = f" tile {where[0]} pixel ({where[1]}, {where[2]})" if where else ""
            return f"record {index}{origin}, {record_field(inner, lines)}"
        if label == "tile_table":
            entry, byte = divmod(offset, 8)
            return f"tile table entry {entry}, {'first record' if byte < 4 else 'record count'}"
        if label == "pixel_table":
            slot = offset // 4
            for number, (x0, y0, w, h) in enumerate(tiles(meta)):
                if slot < w * h:
                    return f"pixel table slot {offset // 4}, tile {number} pixel ({x0 + slot % w}, {y0 + slot // w})"
                slot -= w * h
            return f"pixel table slot {offset // 4}"
        if label == "ring":
            entry = offset // 16
            return f"ring entry {entry}: {meta['instr'].get(entry, 'not part of the program')}"
        if label == "reference_features":
            slices = int(meta["channels"]) // 32
            pixel, rest = divmod(offset, 64 * slices)
            width = int(meta["width"])
            return (f"reference feature pixel ({pixel % width}, {pixel // width}), slice {rest // 64}, "
                    f"channel {(rest % 64) // 2}")
        if label.startswith("sampled_map"):
            width, height = int(meta["width"]), int(meta["height"])
            slices = int(meta["channels"]) // 32
            qwl, qhl = ((width + 1) // 2 + 3) // 4, ((height + 1) // 2 + 1) // 2
            line, word = offset // 512, (offset % 512) // 64
            block_x, rest = line % qwl, line // qwl
            pair, rest = rest % qhl, rest // qhl
            s, g = rest % slices, rest // slices
            qx, qy = 4 * block_x + word % 4, 2 * pair + word // 4
            x, y = 2 * qx + (g & 1), 2 * qy + (g >> 1)
            inside = "" if x < width and y < height else " (padding)"
            return (f"{label}, quarter map {g}, pixel ({x}, {y}){inside}, slice {s}, "
                    f"channel {(offset % 64) // 2}")
        return f"{label} + {offset:#x}"
    return "outside every named region"


def main(argv=None):
    argv = sys.argv[1:] if argv is None else argv
    if len(argv) < 2:
        print("usage: python -m bwmodel.explain <case dir> <address> ...", file=sys.stderr)
        return 2
    meta = read_meta(argv[0])
    for text in argv[1:]:
        address = int(text, 16)
        print(f"{address:010x}: {describe(meta, address)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
