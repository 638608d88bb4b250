from bwmodel import isa, mkcase
from bwmodel.machine import FAULT_ILLEGAL, Machine, Operation

LEGAL = {
    "CONV": dict(ra=[0, 16], rb=[512, 32], w=[64, 16]),
    "GEMM": dict(ra=[0, 16], rb=[512, 32], w=[64, 16]),
    "NORM": dict(ra=[0, 2], rb=[512, 8], w=[20, 2]),
    "ACTIVATION": dict(ra=[0, 16], w=[16, 16]),
    "REDUCE": dict(ra=[0, 16], w=[16, 1]),
    "BILINEAR": dict(ra=[0, 16], rb=[512, 64], w=[16, 16]),
    "PATH_GATHER": dict(ra=[0, 16], w=[16, 18]),
}


def _run(kind, **ranges):
    case = dict(name="overlap", program="overlap", seed=7, store=1, **{"class": kind})
    case.update(LEGAL[kind])
    case.update(ranges)
    setup, initial, machine, touched, checked = mkcase.run_case(case)
    middle = [i for i, note in enumerate(setup.program.notes) if note.endswith("under test")]
    assert len(middle) == 1
    machine.middle = Operation(middle[0], setup.program.words[middle[0]], [0] * 16)
    return machine, middle[0]


def _expect_illegal(kind, **ranges):
    machine, middle = _run(kind, **ranges)
    assert (machine.fault, machine.fault_at) == (FAULT_ILLEGAL, middle), (kind, ranges, machine.fault)
    assert machine.reads_own_write(machine.middle)
    values = machine.registers.values
    assert values[0x018] == middle and values[0x03C] == middle
    # the operation before it ran, the one after it was never decoded
    names = [entry[1] for entry in machine.trace if entry[0] < middle]
    assert isa.OPCODE_NAMES[getattr(isa, kind)] in names
    assert all(entry[0] <= middle for entry in machine.trace)


def _expect_done(kind, **ranges):
    machine, middle = _run(kind, **ranges)
    assert machine.fault is None, (kind, ranges, machine.fault, machine.fault_at)
    assert not machine.reads_own_write(machine.middle)
    return machine, middle


def test_write_range_equal_to_read_range():
    for kind, ranges in LEGAL.items():
        ra = ranges["ra"]
        _expect_illegal(kind, w=[ra[0], ranges["w"][1]])


def test_one_word_at_either_end():
    for kind, ranges in LEGAL.items():
        ra, words = ranges["ra"], ranges["w"][1]
        _expect_illegal(kind, ra=[100, ra[1]], w=[101 - words, words])
        _expect_illegal(kind, ra=[100, ra[1]], w=[100 + ra[1] - 1, words])


def test_adjacent_ranges_are_legal():
    for kind, ranges in LEGAL.items():
        ra, words = ranges["ra"], ranges["w"][1]
        _expect_done(kind, ra=[100, ra[1]], w=[100 - words, words])
        _expect_done(kind, ra=[100, ra[1]], w=[100 + ra[1], words])


def test_second_read_range():
    _expect_illegal("NORM", ra=[0, 2], rb=[10, 8], w=[12, 2])
    _expect_illegal("GEMM", ra=[0, 16], rb=[40, 32], w=[60, 16])
    _expect_illegal("CONV", ra=[0, 16], rb=[32, 32], w=[63, 16])
    _expect_illegal("GEMM", ra=[20, 32], rb=[0, 32], w=[40, 32], fields=dict(mm=31))


def test_reduce_result_inside_its_input():
    _expect_illegal("REDUCE", ra=[0, 16], w=[8, 1])


def test_zero_lengths_never_overlap():
    # a skipped operation writes nothing, so an absent W range is legal there
    machine, middle = _expect_done("ACTIVATION", ra=[0, 16], w=[4, 0], fields=dict(pmask=3))
    assert any(entry[0] == middle and entry[2] for entry in machine.trace)
    # sample mode reads no RA
    _expect_done("BILINEAR", ra=[16, 0], w=[16, 16], fields=dict(mode=0))
    _expect_illegal("BILINEAR", ra=[16, 1], w=[16, 16], fields=dict(mode=0))


def test_skipped_operation_is_checked():
    _expect_illegal("ACTIVATION", ra=[0, 16], w=[8, 16], fields=dict(pmask=3))


def test_other_classes_may_overlap():
    machine = Machine()
    ranges = dict(ra_base=0, ra_len=16, rb_base=16, rb_len=16, w_base=8, w_len=16)
    for opc in (isa.PATH_BEGIN, isa.PATH_DECIDE, isa.PATH_EMIT, isa.DMA_LOAD, isa.DMA_STORE):
        assert not machine.reads_own_write(Operation(0, isa.encode(opc, ranges), [0] * 16))
    for opc in Machine.overlap_classes:
        assert machine.reads_own_write(Operation(0, isa.encode(opc, ranges), [0] * 16))


def test_legal_programs_do_not_depend_on_scratchpad_contents():
    import copy

    from bwmodel import progs
    from bwmodel.units import new_machine
    for kind, ranges in LEGAL.items():
        case = dict(name="overlap", program="overlap", seed=7, store=1, **{"class": kind})
        case.update(ranges, ra=[100, ranges["ra"][1]], w=[100 - ranges["w"][1], ranges["w"][1]])
        setup = progs.build(case)
        results = []
        for seed in (None, 7):
            machine = new_machine(setup.memory.copy(), copy.deepcopy(setup.registers), spm_seed=seed)
            machine.start()
            assert machine.fault is None, kind
            written = machine.memory.chunks(machine.memory.write_mask)
            results.append(b"".join(machine.memory.chunk_bytes(a) for a in written))
        assert results[0] == results[1], kind
