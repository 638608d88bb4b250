import numpy as np

from . import isa, scoreboard

SOURCE = 0x12_3460_0000
RESULT = 0x12_3470_0000


def stall_free(setup, case):
    """Loads, compute operations and stores in three groups split by FENCEs, with no
    resource shared inside a group, so the head operation never waits for a conflict."""
    from .progs import load, store
    p = setup.program
    blocks = case.get("blocks", 4)
    words = 8

    # loads into disjoint words, from disjoint memory, on all four streams
    for block in range(blocks):
        address = SOURCE + 0x1000 * block
        data = setup.rng.normal(0, 1, 32 * words).astype(np.float16).tobytes()
        setup.memory.write(address, data, track=False)
        setup.region(address, len(data), f"source {block}")
        load(p, 64 * block, words, address, len(data), len(data), stream=block % 4)
    weights = SOURCE + 0x1000 * blocks
    data = setup.rng.normal(0, 1, 32 * 32).astype(np.float16).tobytes()
    setup.memory.write(weights, data, track=False)
    setup.region(weights, len(data), "GEMM weights")
    load(p, 0x1000, 32, weights, len(data), len(data), stream=blocks % 4)
    p.fence()

    # one vector or array operation per block, each writing its own result range
    outputs = []
    for block in range(blocks):
        out = 0x400 + 16 * block
        if block % 2:
            p.op(isa.GEMM, ra_base=64 * block, ra_len=words, rb_base=0x1000, rb_len=32, w_base=out,
                 w_len=words, kw=0, nw=0, mm=7)
        else:
            p.op(isa.ACTIVATION, ra_base=64 * block, ra_len=words, w_base=out, w_len=words,
                 func=1 + block // 2 % 2, cw=0, pix=7)
        outputs.append(out)
    p.fence()

    for block, out in enumerate(outputs):
        address = RESULT + 0x1000 * block
        store(p, out, words, address, 64 * words, 64 * words, stream=block % 4)
        setup.region(address, 64 * words, f"result {block}")
    p.fence(end=1)
    setup.place()

    found = scoreboard.conflicts(setup.program.words)
    assert not found, f"operations share a resource: {found}"
    setup.stall_exact = 0
