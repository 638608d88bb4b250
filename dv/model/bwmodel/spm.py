import numpy as np

from .machine import WORD


class Reader:
    """Word reads of one operation, checked against a declared range."""

    def __init__(self, machine, op, name):
        self.machine = machine
        self.op = op
        declared = op.ranges().get(name)
        self.base, self.length = declared if declared else (0, 0)

    def inside(self, word):
        return (self.base <= word) & (word < self.base + self.length)

    def word(self, word):
        if not self.inside(word):
            self.op.faults.add(1)
            return np.zeros(WORD, dtype=np.uint8)
        return self.machine.spm[word * WORD:(word + 1) * WORD]

    def block(self, words):
        """Words at an integer array of addresses, shape (..., 64), zero where suppressed."""
        words = np.asarray(words, dtype=np.int64)
        inside = (words >= self.base) & (words < self.base + self.length)
        if not inside.all():
            self.op.faults.add(1)
        table = self.machine.spm.reshape(-1, WORD)
        out = table[np.where(inside, words, 0)]
        out[~inside] = 0
        return out

    def f16(self, word):
        return np.frombuffer(self.word(word).tobytes(), dtype=np.float16)

    def f32(self, word):
        return np.frombuffer(self.word(word).tobytes(), dtype=np.float32)


class Writer:
    def __init__(self, machine, op):
        self.machine = machine
        self.op = op
        declared = op.ranges().get("w")
        self.base, self.length = declared if declared else (0, 0)

    def word(self, word, data, lanes=None, lane_bytes=2):
        if not (self.base <= word < self.base + self.length):
            self.op.faults.add(1)
            return
        data = np.frombuffer(np.ascontiguousarray(data).tobytes(), dtype=np.uint8)
        view = self.machine.spm[word * WORD:(word + 1) * WORD]
        if lanes is None:
            view[:] = data
        else:
            for lane in lanes:
                view[lane * lane_bytes:(lane + 1) * lane_bytes] = data[lane * lane_bytes:(lane + 1) * lane_bytes]
