import numpy as np

from bwmodel import isa, units


def test_field_tables_fit():
    assert units.CLASS_MODULES
    for opc, fields in isa.CLASS_FIELDS.items():
        used = 0
        for name, lsb, width in fields:
            assert lsb >= 102 and lsb + width <= 128, (opc, name)
            mask = ((1 << width) - 1) << lsb
            assert not used & mask, (opc, name)
            used |= mask
        assert used == ((1 << 128) - 1) ^ ((1 << 102) - 1) or opc == isa.FENCE, hex(opc)
    for opc, fields in isa.SLOT_FIELDS.items():
        used = 0
        for name, lsb, width in fields:
            # the attention fields of GEMM take the whole slot
            assert lsb >= (0 if opc == isa.GEMM else 72) and lsb + width <= 128, (opc, name)
            mask = ((1 << width) - 1) << lsb
            assert not used & mask, (opc, name)
            used |= mask


def test_encode_decode_roundtrip():
    rng = np.random.default_rng(41)
    for opc, fields in isa.CLASS_FIELDS.items():
        for _ in range(50):
            values = {name: int(rng.integers(0, 1 << width)) for name, lsb, width in isa.COMMON[1:-1] + fields}
            word = isa.encode(opc, values)
            decoded = isa.decode(word)
            assert decoded.opc == opc
            for name, value in values.items():
                assert decoded[name] == value, (opc, name)
            assert isa.from_bytes(isa.to_bytes(word)) == word


def test_common_field_positions():
    word = isa.encode(isa.GEMM, ra_base=0x1ABC, ra_len=0x0123, rb_base=0x0456, rb_len=0x1789,
                      w_base=0x0ABC, w_len=0x1DEF, npix=64, seqf=1, pmask=5, xslot=9, xuse=1)
    assert (word >> 16) & 0x1FFF == 0x1ABC and (word >> 29) & 0x1FFF == 0x0123
    assert (word >> 42) & 0x1FFF == 0x0456 and (word >> 55) & 0x1FFF == 0x1789
    assert (word >> 68) & 0x1FFF == 0x0ABC and (word >> 81) & 0x1FFF == 0x1DEF
    assert (word >> 94) & 0x7F == 64 and (word >> 101) & 1 == 1
    assert (word >> 6) & 7 == 5 and (word >> 9) & 0xF == 9 and (word >> 13) & 1 == 1


def test_set_halves():
    low = isa.encode_set(3, 0, 0x1122334455667788)
    high = isa.encode_set(3, 1, 0x99AABBCCDDEEFF00)
    assert low & 0x3F == isa.SET and (low >> 6) & 0xF == 3 and (low >> 10) & 1 == 0
    assert (high >> 10) & 1 == 1 and high >> 64 == 0x99AABBCCDDEEFF00
