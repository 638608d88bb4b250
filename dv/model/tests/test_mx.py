import numpy as np

from bwmodel import mkcase

def _run(case):
    case = dict(case, name=case.get("name", "mx"), seed=case.get("seed", 60))
    setup, initial, machine, touched, checked = mkcase.run_case(case)
    regions = {label: (start, end) for start, end, label in setup.regions}

    def read(label, memory=None):
        start, end = regions[label]
        return (memory or machine.memory).read(start, end - start, track=False)

    return machine, initial, read


def _f16(raw):
    return np.frombuffer(raw, dtype=np.float16).astype(np.float64)


def test_deconvolution_against_a_scatter():
    for k in (2, 3, 4):
        for pad in (0, 1, 3):
            iw, ih = 5, 4
            case = dict(program="mx_conv", ksize=k, pad=pad, deconv=1, iw=iw, ih=ih)
            machine, initial, read = _run(case)
            assert machine.fault is None, (k, pad, machine.fault)
            image = _f16(read("input map", initial)).reshape(ih, iw, 32)
            weights = _f16(read("weights", initial)).reshape(k * k, 32, 32)
            want = np.zeros((2 * ih + 2 * k, 2 * iw + 2 * k, 32))
            for y in range(ih):
                for x in range(iw):
                    for t in range(k * k):
                        ky, kx = divmod(t, k)
                        big_x, big_y = 2 * x + kx - pad, 2 * y + ky - pad
                        if 0 <= big_x < 2 * iw and 0 <= big_y < 2 * ih:
                            want[big_y, big_x] += image[y, x] @ weights[t]
            got = _f16(read("output tile")).reshape(2 * ih, 2 * iw, 32)
            assert np.allclose(got, want[:2 * ih, :2 * iw], rtol=1e-2, atol=1e-2), (k, pad)


def test_deconvolution_tile_inside_the_map():
    case = dict(program="mx_conv", ksize=3, pad=1, deconv=1, iw=4, ih=4, origin=(3, 5),
                tile=(4, 2), sb=1, relu=1)
    machine, initial, read = _run(case)
    assert machine.fault is None
    whole = dict(case, origin=(0, 0), tile=(8, 8))
    other, _, read_whole = _run(whole)
    got = np.frombuffer(read("output tile"), dtype=np.uint16).reshape(2, 4, 32)
    full = np.frombuffer(read_whole("output tile"), dtype=np.uint16).reshape(8, 8, 32)
    assert (got == full[5:7, 3:7]).all()


def test_weight_ring_changes_only_addresses():
    base = dict(program="mx_conv", ksize=3, pad=1, iw=6, ih=5, cw=2, ow=2, sb=1)
    plain, _, read_plain = _run(base)
    ring, _, read_ring = _run(dict(base, wring=8))  # 2,048 words hold all 1,152
    assert plain.fault is None and ring.fault is None
    assert read_plain("output tile") == read_ring("output tile")
    small, _, read_small = _run(dict(base, wring=5))  # 256 words: later weights alias earlier ones
    assert small.fault is None and read_small("output tile") != read_plain("output tile")


def test_int8_gemm_layouts_agree_and_are_exact():
    for extreme in (False, True):
        case = dict(program="mx_gemm", int8=1, m=37, kw=2, nw=2, extreme=extreme)
        machine, initial, read = _run(case)
        assert machine.fault is None
        a = np.frombuffer(read("A", initial), dtype=np.int8).reshape(37, 128).astype(np.int64)
        b_t = np.frombuffer(read("B transposed", initial), dtype=np.int8).reshape(64, 128).astype(np.int64)
        want = (a @ b_t.T).astype(np.float32).astype(np.float16).view(np.uint16)
        outputs = [np.frombuffer(read(f"output mode {mode}"), dtype=np.uint16).reshape(37, 64) for mode in range(3)]
        for got in outputs:
            assert (got == want).all(), extreme


def test_int8_conv_sums_and_drain_overflow():
    side = 7
    case = dict(program="mx_conv", ksize=7, pad=3, iw=side, ih=side, cw=4, int8=1, extreme=True)
    machine, initial, read = _run(case)
    assert machine.fault is None
    image = np.frombuffer(read("input map", initial), dtype=np.int8).reshape(side, side, 256).astype(np.int64)
    raw = np.frombuffer(read("weights", initial), dtype=np.int8).reshape(49, 4, 32, 32, 2).astype(np.int64)
    weights = np.stack([raw[..., 0], raw[..., 1]], axis=3).reshape(49, 256, 32)
    sums = np.zeros((side, side, 32), dtype=np.int64)
    for y in range(side):
        for x in range(side):
            for t in range(49):
                ky, kx = divmod(t, 7)
                sy, sx = y + ky - 3, x + kx - 3
                if 0 <= sx < side and 0 <= sy < side:
                    sums[y, x] += image[sy, sx] @ weights[t]
    assert np.abs(sums).max() > 2 ** 24  # the conversion to FP32 rounds
    got = np.frombuffer(read("output tile"), dtype=np.float16).reshape(side, side, 32)
    assert (got == sums.astype(np.float32).astype(np.float16)).all()
    assert np.isinf(got).any()
    scaled, _, read_scaled = _run(dict(case, sb=1, scale=2.0 ** -20))
    got = np.frombuffer(read_scaled("output tile"), dtype=np.float16).reshape(side, side, 32)
    assert np.isfinite(got).all()


def test_attention_scores_per_head():
    for heads, d, length, m in ((1, 64, 45, 20), (3, 128, 100, 16), (8, 32, 70, 33)):
        case = dict(program="mx_attention", heads=heads, d=d, length=length, m=m)
        machine, initial, read = _run(case)
        assert machine.fault is None
        nwd, kwd = (length + 31) // 32, d // 32
        astr, bstr, wstr = m * kwd + 1, 32 * nwd * kwd + 1, m * nwd + 1
        a = _f16(read("A of every head", initial))
        b = _f16(read("B of every head", initial))
        before = _f16(read("output pattern", initial))
        out = _f16(read("outputs of every head"))
        for head in range(heads):
            q = a[32 * astr * head:32 * astr * head + m * d].reshape(m, d)
            keys = b[32 * bstr * head:32 * bstr * head + length * d].reshape(length, d)
            block = out[32 * wstr * head:32 * wstr * head + 32 * m * nwd].reshape(m, 32 * nwd)
            old = before[32 * wstr * head:32 * wstr * head + 32 * m * nwd].reshape(m, 32 * nwd)
            want = q @ keys.T / np.sqrt(d)
            assert np.allclose(block[:, :length], want, rtol=1e-2, atol=2e-2), (heads, head)
            assert np.array_equal(block[:, length:], old[:, length:], equal_nan=True)


def test_attention_context_ignores_memory_past_the_sequence():
    for heads, d, length, m, int8 in ((3, 64, 77, 12, 0), (8, 32, 40, 9, 0), (2, 64, 90, 5, 1)):
        case = dict(program="mx_attention", heads=heads, d=d, length=length, m=m, ctx=1,
                    int8=int8)
        machine, initial, read = _run(case)
        assert machine.fault is None
        word = 64 if int8 else 32
        kwd, nwd = (length + word - 1) // word, d // 32
        astr, bstr, wstr = m * kwd + 1, (word * kwd // (2 if int8 else 1)) * nwd + 1, m * nwd + 1
        kind = np.int8 if int8 else np.float16
        a = np.frombuffer(read("A of every head", initial), dtype=kind).astype(np.float64)
        b = np.frombuffer(read("B of every head", initial), dtype=kind).astype(np.float64)
        out = _f16(read("outputs of every head"))
        per = 64 if int8 else 32
        for head in range(heads):
            p = a[per * astr * head:per * astr * head + m * word * kwd].reshape(m, word * kwd)[:, :length]
            v = b[per * bstr * head:per * bstr * head + word * kwd * d].reshape(-1, d, 2) if int8 else \
                b[per * bstr * head:per * bstr * head + word * kwd * d].reshape(word * kwd, d)
            if int8:
                v = np.stack([v[:, :, 0], v[:, :, 1]], axis=1).reshape(-1, d)
            want = p @ v[:length]
            got = out[32 * wstr * head:32 * wstr * head + m * d].reshape(m, d)
            assert np.isfinite(got).all() or int8
            assert np.allclose(got, want.astype(np.float32).astype(np.float16), rtol=1e-2, atol=2e-2), head


def _decode_fault(opc, slot=None, **fields):
    from bwmodel import isa, progs
    from bwmodel.machine import Build
    from bwmodel.units import new_machine

    setup = progs.Setup("illegal", 1)
    setup.program.op(opc, slot=slot, **fields)
    setup.program.fence(end=1)
    setup.place()
    machine = new_machine(setup.memory, setup.registers, Build())
    machine.start()
    return machine.fault


def test_reserved_fields_and_illegal_combinations():
    from bwmodel import isa

    ranges = dict(ra_base=0, ra_len=64, rb_base=0x1000, rb_len=600, w_base=0x200, w_len=64)
    conv = dict(inw=3, inh=3, ox0=0, oy0=0, otw=3, oth=3)
    good = dict(ranges, ksize=3, pad=1)
    assert _decode_fault(isa.CONV, slot=conv, **good) is None
    for change in (dict(ksize=0), dict(ring=10), dict(wring=9), dict(wcold=1), dict(deconv=1, stride2=0),
                   dict(deconv=1, stride2=1, ksize=5), dict(deconv=1, stride2=1, ksize=1)):
        assert _decode_fault(isa.CONV, slot=conv, **dict(good, **change)) == 0, change
    assert _decode_fault(isa.CONV, slot=dict(conv, conv_xrsvd=1), **good) == 0
    assert _decode_fault(isa.CONV, **good) == 0  # no parameter slot

    gemm = dict(ra_base=0, ra_len=64, rb_base=0x1000, rb_len=256, w_base=0x200, w_len=64, kw=0, nw=0, mm=7)
    attention = dict(ctx=0, heads=1, tail=8, astr=8, bstr=32, wstr=8)
    assert _decode_fault(isa.GEMM, slot=attention, mode=3, **gemm) is None
    assert _decode_fault(isa.GEMM, mode=3, **gemm) == 0
    assert _decode_fault(isa.GEMM, slot=dict(attention, tail=32), mode=3, **gemm) == 0
    assert _decode_fault(isa.GEMM, slot=dict(attention, attn_rsvd=1), mode=3, **gemm) == 0
    assert _decode_fault(isa.GEMM, gemm_rsvd=1, **gemm) == 0


# WEIGHT RING HANDSHAKE

RING_CASE = dict(program="mx_conv", name="ring", seed=61, ksize=3, pad=1, iw=4, ih=4, cw=4, ow=4, sb=1,
                 wring=8, wsync=1)


def _ring_job(case=None, edit=None, errors=()):
    from bwmodel import progs
    from bwmodel.machine import Build
    from bwmodel.units import new_machine

    setup = progs.build(dict(RING_CASE, **(case or {})))
    words, notes = setup.program.words, setup.program.notes
    if edit:
        edit(setup, words, notes)
    setup.place()
    setup.memory.errors.extend(errors)
    machine = new_machine(setup.memory, setup.registers, Build())
    machine.start()
    at = notes[machine.fault_at] if machine.fault is not None else None
    return machine.fault, at, setup


def _change(words, notes, note, **fields):
    from bwmodel import isa

    index = notes.index(note)
    table = {name: (lsb, width) for name, lsb, width in isa.COMMON + isa.CLASS_FIELDS[isa.get_bits(words[index], 0, 6)]}
    for name, value in fields.items():
        words[index] = isa.put_bits(words[index], *table[name], value)


def _change_slot(words, notes, note, lsb, width, value):
    from bwmodel import isa

    high = notes.index(note) - 1  # the SET of the upper half, slot bit n at bit n
    words[high] = isa.put_bits(words[high], lsb, width, value)


def _drop(words, notes, note):
    index = notes.index(note)
    del words[index - 2:index + 1]
    del notes[index - 2:index + 1]


def test_weight_ring_stream_equals_resident_weights():
    plain, _, read_plain = _run(dict(RING_CASE, wring=0, wsync=0))
    for extra in (dict(), dict(convs=2), dict(convs=3, relu=1), dict(wring=7, cw=2)):
        reference = read_plain if "cw" not in extra and "relu" not in extra else \
            _run(dict(RING_CASE, wring=0, wsync=0, **{k: v for k, v in extra.items() if k in ("cw", "relu")}))[2]
        machine, _, read = _run(dict(RING_CASE, **extra))
        assert machine.fault is None, extra
        assert read("output tile") == reference("output tile"), extra


def test_weight_ring_decode_rules():
    from bwmodel import isa

    quarter = 512
    fence = isa.encode(isa.FENCE)
    cases = [
        (None, None, None),
        (None, lambda s, w, n: _change_slot(w, n, "CONV ring part 0", 120, 2, 1), "CONV ring part 0"),
        (None, lambda s, w, n: _change(w, n, "CONV ring part 0", wring=3), "CONV ring part 0"),
        (dict(wring=5), None, "CONV ring part 0"),
        (None, lambda s, w, n: _change(w, n, "CONV ring part 0", pmask=4), "CONV ring part 0"),
        (None, lambda s, w, n: _drop(w, n, "DMA_LOAD ring 0"), "DMA_LOAD ring 1"),
        (None, lambda s, w, n: _drop(w, n, "DMA_LOAD ring 4"), "DMA_STORE"),
        (None, lambda s, w, n: _change(w, n, "DMA_LOAD ring 0", w_base=_first_ring_load_base(s, n) + quarter),
         "DMA_LOAD ring 0"),
        (None, lambda s, w, n: _change(w, n, "DMA_LOAD ring 2", table=1), "DMA_LOAD ring 2"),
        (None, lambda s, w, n: (w.insert(n.index("DMA_LOAD ring 1") + 1, fence),
                                n.insert(n.index("DMA_LOAD ring 1") + 1, "FENCE")), "FENCE"),
        (None, lambda s, w, n: _change(w, n, "DMA_STORE", wsync=1), "DMA_STORE"),
        (dict(convs=2), lambda s, w, n: _change(w, n, "CONV ring part 1", rb_base=_second_conv_rb_base(s, n) + 1),
         "CONV ring part 1"),
        (dict(convs=2), lambda s, w, n: _change_slot(w, n, "CONV ring part 1", 120, 2, 0), "CONV ring part 1"),
    ]
    for case, edit, where in cases:
        fault, at, setup = _ring_job(case, edit)
        assert (fault, at) == ((None, None) if where is None else (0, where)), (where, fault, at)

    # a ring load before any ring CONV
    fault, at, setup = _ring_job(dict(wring=0, wsync=0), lambda s, w, n: _change(w, n, "DMA_LOAD", wsync=1))
    assert (fault, at) == (0, "DMA_LOAD")


def _first_ring_load_base(setup, notes):
    from bwmodel import isa

    return isa.get_bits(setup.program.words[notes.index("DMA_LOAD ring 0")], 68, 13)


def _second_conv_rb_base(setup, notes):
    from bwmodel import isa

    return isa.get_bits(setup.program.words[notes.index("CONV ring part 1")], 42, 13)


def test_weight_ring_faults_in_program_order():
    from bwmodel import progs

    chunk_bytes = 64 * 512
    stream = progs.DATA_BASE + 0x80_0000
    # ring load 2 brings chunk 6
    decerr = [(stream + 6 * chunk_bytes, stream + 6 * chunk_bytes + 64, "R", "DECERR")]
    fault, at, setup = _ring_job(errors=decerr)
    assert (fault, at) == (3, "DMA_LOAD ring 2")

    # the CONV writes one word past W: its range violation is older than the load's error
    def short(setup, words, notes):
        _change(words, notes, "CONV ring part 0", w_len=4 * 4 * 4 - 1)

    fault, at, setup = _ring_job(edit=short, errors=decerr)
    assert (fault, at) == (1, "CONV ring part 0")

    # the same with ring load 1 illegal at decode instead
    def short_and_illegal(setup, words, notes):
        short(setup, words, notes)
        _change(words, notes, "DMA_LOAD ring 1", table=1)

    fault, at, setup = _ring_job(edit=short_and_illegal)
    assert (fault, at) == (1, "CONV ring part 0")



def test_cold_ring_equals_resident_weights():
    plain, _, read_plain = _run(dict(RING_CASE, wring=0, wsync=0))
    for extra in (dict(), dict(convs=2), dict(wring=7, cw=2)):
        reference = read_plain if "cw" not in extra else _run(dict(RING_CASE, wring=0, wsync=0, cw=2))[2]
        machine, _, read = _run(dict(RING_CASE, wcold=1, **extra))
        assert machine.fault is None, extra
        assert read("output tile") == reference("output tile"), extra


def test_cold_ring_decode_rules():
    from bwmodel import isa

    cold = dict(wcold=1)
    fence = isa.encode(isa.FENCE)
    cases = [
        (cold, None, None),
        # WCOLD on a later ring CONV of the segment
        (dict(cold, convs=2), lambda s, w, n: _change(w, n, "CONV ring part 1", wcold=1), "CONV ring part 1"),
        # a FENCE while the cold CONV still waits for its first chunk
        (cold, lambda s, w, n: (w.insert(n.index("CONV ring part 0") + 1, fence),
                                n.insert(n.index("CONV ring part 0") + 1, "FENCE")), "FENCE"),
        # WCOLD without WSYNC
        (None, lambda s, w, n: _change(w, n, "CONV ring part 0", wsync=0, wcold=1), "CONV ring part 0"),
    ]
    for case, edit, where in cases:
        fault, at, setup = _ring_job(case, edit)
        assert (fault, at) == ((None, None) if where is None else (0, where)), (where, fault, at)

    # only the first CONV is cold, and every load of the ring region is a ring load
    fault, at, setup = _ring_job(dict(cold, convs=2))
    words, notes = setup.program.words, setup.program.notes
    convs = [i for i, note in enumerate(notes) if note.startswith("CONV ring")]
    assert [isa.get_bits(words[i], 127, 1) for i in convs] == [1, 0]
    ring_base = isa.get_bits(words[convs[0]], 42, 13)
    for i, note in enumerate(notes):
        if note.startswith("DMA_LOAD") and isa.get_bits(words[i], 68, 13) in range(ring_base, ring_base + 2048):
            assert isa.get_bits(words[i], 126, 1), note
