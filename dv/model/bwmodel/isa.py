SPM_WORDS = 7168

# OPCODES
CONV = 0x01
GEMM = 0x02
NORM = 0x03
ACTIVATION = 0x04
REDUCE = 0x05
BILINEAR = 0x06
DMA_LOAD = 0x08
DMA_STORE = 0x09
FENCE = 0x0C
SET = 0x0D
PATH_BEGIN = 0x10
PATH_GATHER = 0x11
PATH_DECIDE = 0x12
PATH_EMIT = 0x13
OPCODE_NAMES = {
    CONV: "CONV", GEMM: "GEMM", NORM: "NORM", ACTIVATION: "ACTIVATION",
    REDUCE: "REDUCE", BILINEAR: "BILINEAR", DMA_LOAD: "DMA_LOAD",
    DMA_STORE: "DMA_STORE", FENCE: "FENCE", SET: "SET",
    PATH_BEGIN: "PATH_BEGIN", PATH_GATHER: "PATH_GATHER",
    PATH_DECIDE: "PATH_DECIDE", PATH_EMIT: "PATH_EMIT",
}

# COMMON FIELDS (name, lsb, width)
COMMON = [
    ("opc", 0, 6),
    ("pmask", 6, 3),
    ("xslot", 9, 4),
    ("xuse", 13, 1),
    ("rsvd", 14, 2),
    ("ra_base", 16, 13),
    ("ra_len", 29, 13),
    ("rb_base", 42, 13),
    ("rb_len", 55, 13),
    ("w_base", 68, 13),
    ("w_len", 81, 13),
    ("npix", 94, 7),
    ("seqf", 101, 1),
    ("ops", 102, 26),
]
SLOT_COMMON = [
    ("dram_base", 0, 40),
    ("dram_bytes", 40, 32),
    ("xops", 72, 56),
]

# Class fields inside OPS (instruction) and inside the slot, each as
# (name, lsb, width) with the lsb counted in the 128-bit word. The class
# sections fill these in.
CLASS_FIELDS = {FENCE: [("end", 102, 1), ("frame", 103, 1)]}
SLOT_FIELDS = {}


def get_bits(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def put_bits(word, lsb, width, value):
    if value < 0 or value >= (1 << width):
        raise ValueError(f"value {value} does not fit {width} bits at {lsb}")
    mask = ((1 << width) - 1) << lsb
    return (word & ~mask) | (value << lsb)


class Fields(dict):
    def __getattr__(self, name):
        try:
            return self[name]
        except KeyError as error:
            raise AttributeError(name) from error


def encode(opc, fields=None, **kwargs):
    fields = dict(fields or {}, **kwargs)
    word = put_bits(0, 0, 6, opc)
    table = {name: (lsb, width) for name, lsb, width in COMMON + CLASS_FIELDS.get(opc, [])}
    for name, value in fields.items():
        if name not in table:
            raise KeyError(f"{OPCODE_NAMES.get(opc, opc)} has no field {name}")
        lsb, width = table[name]
        word = put_bits(word, lsb, width, value)
    return word


def encode_slot(opc, fields=None, **kwargs):
    fields = dict(fields or {}, **kwargs)
    word = 0
    table = {name: (lsb, width) for name, lsb, width in SLOT_COMMON + SLOT_FIELDS.get(opc, [])}
    for name, value in fields.items():
        if name not in table:
            raise KeyError(f"slot of {OPCODE_NAMES.get(opc, opc)} has no field {name}")
        lsb, width = table[name]
        word = put_bits(word, lsb, width, value)
    return word


def decode(word):
    out = Fields((name, get_bits(word, lsb, width)) for name, lsb, width in COMMON)
    for name, lsb, width in CLASS_FIELDS.get(out.opc, []):
        out[name] = get_bits(word, lsb, width)
    out["word"] = word
    return out


def decode_slot(opc, word):
    out = Fields((name, get_bits(word, lsb, width)) for name, lsb, width in SLOT_COMMON)
    for name, lsb, width in SLOT_FIELDS.get(opc, []):
        out[name] = get_bits(word, lsb, width)
    out["word"] = word
    return out


def encode_set(slot, half, data):
    word = put_bits(0, 0, 6, SET)
    word = put_bits(word, 6, 4, slot)
    word = put_bits(word, 10, 1, half)
    return put_bits(word, 64, 64, data)


def to_bytes(word):
    return word.to_bytes(16, "little")


def from_bytes(data):
    return int.from_bytes(data, "little")


# ASSEMBLER

class Program:
    """Instruction list with automatic parameter-slot loading."""

    def __init__(self):
        self.words = []
        self.notes = []
        self.next_slot = 0

    def __len__(self):
        return len(self.words)

    def raw(self, word, note=""):
        self.words.append(word)
        self.notes.append(note)
        return len(self.words) - 1

    def set_slot(self, slot, value):
        self.raw(encode_set(slot, 0, value & ((1 << 64) - 1)), f"SET slot {slot} low")
        self.raw(encode_set(slot, 1, value >> 64), f"SET slot {slot} high")

    def op(self, opc, slot=None, note="", **fields):
        if slot is not None:
            number = self.next_slot
            self.next_slot = (self.next_slot + 1) % 16
            self.set_slot(number, encode_slot(opc, slot))
            fields["xslot"] = number
            fields["xuse"] = 1
        return self.raw(encode(opc, fields), note or OPCODE_NAMES.get(opc, hex(opc)))

    def fence(self, end=0, frame=0):
        return self.op(FENCE, end=end, frame=frame, note="FENCE END" if end else "FENCE")

    def ring_bytes(self):
        return b"".join(to_bytes(word) for word in self.words)
