import numpy as np

PAGE = 4096
CHUNK = 32
ADDRESS_MASK = (1 << 40) - 1


class MemoryError_(Exception):
    pass


class Memory:
    """Sparse system memory with per-byte read and write tracking."""

    def __init__(self):
        self.pages = {}
        self.defined = {}
        self.read_mask = {}
        self.write_mask = {}
        self.errors = []  # (start, end, 'R' or 'W', 'SLVERR' or 'DECERR')

    def copy(self):
        other = Memory()
        other.pages = {key: page.copy() for key, page in self.pages.items()}
        other.defined = {key: mask.copy() for key, mask in self.defined.items()}
        other.errors = list(self.errors)
        return other

    def _spans(self, address, length):
        if address < 0 or address + length > ADDRESS_MASK + 1:
            raise MemoryError_(f"access {address:#x}+{length} outside 40 bits")
        while length > 0:
            page = address // PAGE
            offset = address % PAGE
            count = min(length, PAGE - offset)
            yield page, offset, count
            address += count
            length -= count

    def _page(self, table, page, dtype=np.uint8):
        if page not in table:
            table[page] = np.zeros(PAGE, dtype=dtype)
        return table[page]

    # ACCESS

    def write(self, address, data, track=True):
        data = np.frombuffer(bytes(data), dtype=np.uint8)
        position = 0
        for page, offset, count in self._spans(address, len(data)):
            self._page(self.pages, page)[offset:offset + count] = data[position:position + count]
            self._page(self.defined, page, bool)[offset:offset + count] = True
            if track:
                self._page(self.write_mask, page, bool)[offset:offset + count] = True
            position += count

    def read(self, address, length, track=True):
        out = np.zeros(length, dtype=np.uint8)
        position = 0
        for page, offset, count in self._spans(address, length):
            if page in self.pages:
                out[position:position + count] = self.pages[page][offset:offset + count]
            if track:
                # only bytes the job has not written itself depend on the initial image
                fresh = ~self._page(self.write_mask, page, bool)[offset:offset + count]
                self._page(self.read_mask, page, bool)[offset:offset + count] |= fresh
            position += count
        return out.tobytes()

    def define(self, address, length):
        for page, offset, count in self._spans(address, length):
            self._page(self.pages, page)
            self._page(self.defined, page, bool)[offset:offset + count] = True

    def read_u32(self, address):
        return int.from_bytes(self.read(address, 4), "little")

    def write_u32(self, address, value):
        self.write(address, int(value & 0xFFFFFFFF).to_bytes(4, "little"))

    # AXI ERRORS

    def error_for(self, address, length, direction):
        """Lowest fault code among the injected errors that the access touches."""
        codes = set()
        for start, end, kind, resp in self.errors:
            if kind == direction and address < end and start < address + length:
                codes.add(3 if resp == "DECERR" else 4)
        return codes

    # CHUNK VIEWS

    def chunks(self, table):
        found = set()
        for page, mask in table.items():
            hits = np.nonzero(mask.reshape(-1, CHUNK).any(axis=1))[0]
            found.update(page * PAGE + CHUNK * int(index) for index in hits)
        return sorted(found)

    def chunk_bytes(self, address):
        return self.read(address, CHUNK, track=False)

    def chunk_mask(self, table, address):
        page = address // PAGE
        if page not in table:
            return 0
        bits = table[page][address % PAGE:address % PAGE + CHUNK]
        return int(sum(1 << i for i in range(CHUNK) if bits[i]))
