import struct

# REGISTER MAP

ID = 0x000
VERSION = 0x004
BUILD = 0x008
CTRL = 0x010
STATUS = 0x014
FAULT_INDEX = 0x018
IRQ_ENABLE = 0x01C
IRQ_STATUS = 0x020
RING_BASE_LO = 0x030
RING_BASE_HI = 0x034
RING_SIZE = 0x038
RING_HEAD = 0x03C
RING_TAIL = 0x040

PERF_BASE = 0x080
PERF_NAMES = [
    "busy_cycles", "retired", "mx_active", "smp_slices", "gaussians",
    "dc_lookups", "dc_hits", "axi_read_beats", "axi_write_beats", "stalls",
    "tiles_l0", "tiles_l1", "tiles_full", "records",
]
PERF = {name: PERF_BASE + 4 * index for index, name in enumerate(PERF_NAMES)}

# Job registers: offset, name, field mask, reset value
JOB_REGS = [
    (0x100, "VIEWS", 0x7, 2),
    (0x104, "MAP_SIZE", 0x01FF01FF, 0x00200020),
    (0x108, "CHANNELS", 0x1FF, 32),
    (0x10C, "HYPS", 0x1FF, 16),
    (0x110, "WINDOW", 0x3, 1),
    (0x114, "TILE", 0x7, 2),
    (0x118, "SIG_K", 0x3F, 16),
    (0x11C, "SH_DEGREE", 0x3, 0),
    (0x120, "LAG", 0xFF, 64),
    (0x124, "HAM_THRESH", 0x3F, 2),
    (0x130, "INVD_BASE", 0xFFFFFFFF, 0),
    (0x134, "INVD_STEP", 0xFFFFFFFF, 0),
    (0x138, "INVD_SCALE", 0xFFFFFFFF, 0),
    (0x13C, "INVD_OFFSET", 0xFFFFFFFF, 0),
    (0x140, "TAU_F", 0xFFFFFFFF, 0x3E4CCCCD),
    (0x144, "TAU_D", 0xFFFFFFFF, 0x3DCCCCCD),
    (0x148, "BETA_X", 0xFFFFFFFF, 0x40000000),
    (0x14C, "BETA_F", 0xFFFFFFFF, 0x3F800000),
    (0x150, "BETA_D", 0xFFFFFFFF, 0x3F800000),
    (0x154, "EPSILON", 0xFFFFFFFF, 0x35800000),
    (0x158, "QUAT_THRESH", 0xFFFFFFFF, 0x33800000),
    (0x160, "REC_BASE_LO", 0xFFFFFFC0, 0),
    (0x164, "REC_BASE_HI", 0xFF, 0),
    (0x168, "TILE_TAB_BASE_LO", 0xFFFFFFC0, 0),
    (0x16C, "TILE_TAB_BASE_HI", 0xFF, 0),
    (0x170, "PIX_TAB_BASE_LO", 0xFFFFFFC0, 0),
    (0x174, "PIX_TAB_BASE_HI", 0xFF, 0),
    (0x180, "REF_INV_FX", 0xFFFFFFFF, 0),
    (0x184, "REF_INV_FY", 0xFFFFFFFF, 0),
    (0x188, "REF_CX", 0xFFFFFFFF, 0),
    (0x18C, "REF_CY", 0xFFFFFFFF, 0),
]
JOB_REGS += [(0x190 + 4 * i, f"REF_ROT{i}", 0xFFFFFFFF, 0) for i in range(9)]
JOB_REGS += [(0x1B4 + 4 * i, f"REF_TRANS{i}", 0xFFFFFFFF, 0) for i in range(3)]
for _view in range(4):
    JOB_REGS += [(0x200 + 0x40 * _view + 4 * i, f"HOMO_M{i}_V{_view}", 0xFFFFFFFF, 0) for i in range(9)]
    JOB_REGS += [(0x224 + 0x40 * _view + 4 * i, f"HOMO_B{i}_V{_view}", 0xFFFFFFFF, 0) for i in range(3)]
JOB_BY_NAME = {name: (offset, mask, reset) for offset, name, mask, reset in JOB_REGS}

# The high halves hold address bits [39:32] in [7:0] (the interface names
# only the pair, so the width follows the 40-bit address).
CTRL_REGS = {
    RING_BASE_LO: (0xFFFFFE00, 0),
    RING_BASE_HI: (0xFF, 0),
    RING_SIZE: (0x1FFFF, 0x100),
    RING_HEAD: (0xFFFF, 0),
    RING_TAIL: (0xFFFF, 0),
    IRQ_ENABLE: (0x3, 0),
}


def f32_word(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


class RegisterFile:
    """Software-visible registers and the writes that set them up."""

    def __init__(self):
        self.values = {offset: reset for offset, (mask, reset) in CTRL_REGS.items()}
        self.values.update({offset: reset for offset, name, mask, reset in JOB_REGS})
        self.values[STATUS] = 0
        self.values[FAULT_INDEX] = 0
        self.values[IRQ_STATUS] = 0
        self.writes = []

    def write(self, offset, value):
        if offset in CTRL_REGS:
            mask = CTRL_REGS[offset][0]
        else:
            mask = next((m for o, n, m, r in JOB_REGS if o == offset), None)
            if mask is None:
                raise KeyError(f"no writable register at {offset:#05x}")
        self.values[offset] = value & mask
        self.writes.append((offset, value & 0xFFFFFFFF))

    def set(self, name, value):
        if isinstance(value, float):
            value = f32_word(value)
        self.write(JOB_BY_NAME[name][0], value)

    def get(self, name):
        return self.values[JOB_BY_NAME[name][0]]

    def ring_base(self):
        return (self.values[RING_BASE_HI] << 32) | self.values[RING_BASE_LO]

    def address(self, name):
        return (self.get(name + "_HI") << 32) | self.get(name + "_LO")
