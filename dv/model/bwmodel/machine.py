import numpy as np

from . import isa, regs
from .mem import Memory

WORD = 64
FAULT_ILLEGAL = 0
FAULT_RANGE = 1
FAULT_QUAT = 2
FAULT_DECERR = 3
FAULT_SLVERR = 4
COMMIT_QUEUE = 256  # depth commits the cache holds ahead of their lookups


class JobHang(Exception):
    pass


class Build:
    def __init__(self, dcache=True, saes=True, sh23=True):
        self.dcache = dcache
        self.saes = saes
        self.sh23 = sh23


class Job:
    """Shadow copy of the job registers, decoded."""

    def __init__(self, registers):
        get = registers.get
        self.raw = {name: get(name) for offset, name, mask, reset in regs.JOB_REGS}
        self.views = get("VIEWS")
        self.width = get("MAP_SIZE") & 0x1FF
        self.height = (get("MAP_SIZE") >> 16) & 0x1FF
        self.channels = get("CHANNELS")
        self.hyps = get("HYPS")
        self.log2r = get("WINDOW")
        self.log2t = get("TILE")
        self.sig_k = get("SIG_K")
        self.sh_degree = get("SH_DEGREE")
        self.lag = get("LAG")
        self.ham_thresh = get("HAM_THRESH")
        self.rec_base = registers.address("REC_BASE")
        self.tile_tab_base = registers.address("TILE_TAB_BASE")
        self.pix_tab_base = registers.address("PIX_TAB_BASE")

    def f32(self, name):
        return np.uint32(self.raw[name]).view(np.float32)

    def legal(self, build):
        checks = [
            2 <= self.views <= 4,
            1 <= self.width <= 256,
            1 <= self.height <= 256,
            32 <= self.channels <= 256 and self.channels % 32 == 0,
            16 <= self.hyps <= 256 and self.hyps % 16 == 0,
            1 <= self.log2r <= 3,
            2 <= self.log2t <= 5,
            8 <= self.sig_k <= 32,
            1 <= self.lag <= 128,
            build.sh23 or self.sh_degree <= 1,
        ]
        return all(checks)


class Operation:
    def __init__(self, index, word, slots):
        self.index = index
        self.word = word
        self.f = isa.decode(word)
        self.opc = self.f.opc
        self.slot = None
        if self.opc != isa.SET and self.f.xuse:
            self.slot = isa.decode_slot(self.opc, slots[self.f.xslot])
        self.skip = False
        self.seq = None
        self.faults = set()

    def ranges(self):
        out = {}
        for name in ("ra", "rb", "w"):
            base, length = self.f[name + "_base"], self.f[name + "_len"]
            if length:
                out[name] = (base, length)
        return out

    def field(self, name):
        if name in self.f:
            return self.f[name]
        return self.slot[name] if self.slot is not None else 0


def overlaps(first, second):
    return first[0] < second[0] + second[1] and second[0] < first[0] + first[1]


class Machine:
    """Sequential reference of one job, run from START to its end."""

    # Class handlers: opcode -> (check(machine, op) -> legal, run(machine, op))
    handlers = {}
    unit_types = {}

    def __init__(self, memory=None, registers=None, build=None, spm_seed=None):
        self.memory = memory if memory is not None else Memory()
        self.registers = registers if registers is not None else regs.RegisterFile()
        self.build = build or Build()
        self.spm = np.zeros(isa.SPM_WORDS * WORD, dtype=np.uint8)
        if spm_seed is not None:
            self.spm[:] = np.random.default_rng(spm_seed).integers(0, 256, self.spm.size, dtype=np.uint8)
        self.hyper_table = np.zeros(512 * 32, dtype=np.uint8)  # kept across jobs, never cleared
        self.trace = []
        self.units = {name: kind() for name, kind in self.unit_types.items()}
        self.counters = {name: 0 for name in regs.PERF_NAMES}
        # MAC array cycles depend on the array size, so both sizes are counted
        self.counters.update(mx_active_dim8=0, mx_active_dim32=0)
        self.max_ops = 1 << 22
        # AXI beats are counted only where the specification fixes them (see count_beats)
        self.beats_exact = True

    def commit(self, seq, depth):
        if "dcache" in self.units:
            self.units["dcache"].commit(self, seq, depth)

    def check_common(self, op):
        f = op.f
        if op.opc not in self.handlers:
            return False
        if f.rsvd:
            return False
        if op.opc == isa.FENCE:
            return True
        if f.npix > 64:
            return False
        for base, length in op.ranges().values():
            if base + length > isa.SPM_WORDS:
                return False
        return True

    # Classes whose W range must not overlap RA or RB. The others never read and
    # write the scratchpad in one operation (PATH.EMIT only reads its W range).
    overlap_classes = {isa.CONV, isa.GEMM, isa.NORM, isa.ACTIVATION, isa.REDUCE, isa.BILINEAR, isa.PATH_GATHER}

    def reads_own_write(self, op):
        declared = op.ranges()
        if op.opc not in self.overlap_classes or "w" not in declared:
            return False
        return any(name in declared and overlaps(declared[name], declared["w"]) for name in ("ra", "rb"))

    # JOB

    def start(self):
        r = self.registers
        self.job = Job(r)
        self.slots = [0] * 16
        self.path = None
        self.seq_lookup = 0
        self.seq_commit = 0
        self.status_fault = None
        self.fault_index = r.values[regs.FAULT_INDEX]
        self.ring_reset()
        for unit in self.units.values():
            unit.job_start(self)
        head = r.values[regs.RING_HEAD]
        tail = r.values[regs.RING_TAIL]
        size = r.values[regs.RING_SIZE]
        if not self.job.legal(self.build):
            return self.finish(head, FAULT_ILLEGAL, head)
        if size < 32 or size > 65536 or size % 32:
            # A ring size outside its range is taken as illegal job parameters
            # (the register map lists the range, the fault list does not).
            return self.finish(head, FAULT_ILLEGAL, head)
        base = r.ring_base()
        index = head
        decoded = 0
        self.fetched = set()
        while True:
            if index == tail:
                raise JobHang(f"ring empty at index {index} before FENCE END")
            decoded += 1
            if decoded > self.max_ops:
                raise JobHang("too many instructions")
            entry_address = base + 16 * index
            beat = entry_address & ~31
            self.fetched.add(beat)
            codes = self.memory.error_for(beat, 32, "R")
            word = isa.from_bytes(self.memory.read(entry_address, 16))
            following = (index + 1) % size
            if codes:
                return self.finish(*self.ring_flush((index, min(codes))), following)
            outcome = self.issue(index, word)
            if outcome == "end":
                self.count_beats(following == tail)
                return self.finish(None, None, following)
            if isinstance(outcome, tuple):
                return self.finish(outcome[0], outcome[1], following)
            if outcome is not None:
                return self.finish(index, outcome, following)
            index = following

    def count_beats(self, fetch_exact):
        """Read and write beats of a clean job. The fetch reads every beat that holds an entry
        between the head and the tail once, and a DMA run moves every beat it touches once. Tap
        cache fills and record bursts depend on timing, so a job with a BILINEAR or an EMIT, or
        with entries past its END, has no exact count."""
        self.beats_exact = self.beats_exact and fetch_exact
        self.counters["axi_read_beats"] += len(self.fetched)

    # WEIGHT RING

    def ring_reset(self):
        self.ring = None  # (RB_BASE, WRING) of the first ring CONV
        self.ring_chunk_count = 0
        self.ring_loads = 0
        self.ring_preload = 4  # chunks in the ring before the first ring load, 0 after WCOLD
        self.ring_initial = None
        self.ring_loaded = []  # slot contents after each ring load
        self.ring_pending = []  # ring CONVs waiting for chunks of later ring loads

    def ring_slot(self, slot):
        quarter = 1 << (self.ring[1] + 1)
        first = (self.ring[0] + slot * quarter) * WORD
        out = np.zeros(quarter * WORD, dtype=np.uint8)
        part = self.spm[first:first + quarter * WORD]
        out[:len(part)] = part
        return out

    def ring_chunk(self, chunk):
        if chunk < self.ring_preload:
            return self.ring_initial[chunk]
        if chunk - self.ring_preload < len(self.ring_loaded):
            return self.ring_loaded[chunk - self.ring_preload]
        # a chunk that an aborted job never loaded, whose data is unspecified
        return np.zeros((1 << (self.ring[1] + 1)) * WORD, dtype=np.uint8)

    def ring_decode(self, op):
        """Decode rules of the weight ring. Returns False for an illegal
        instruction and updates the counters otherwise."""
        f = op.f
        ring_conv = op.opc == isa.CONV and f.wsync
        ring_load = op.opc == isa.DMA_LOAD and f.wsync
        if self.ring_loads + self.ring_preload < self.ring_chunk_count and not ring_load:
            return False
        if ring_conv:
            if f.wcold and self.ring is not None:
                return False
            if self.ring is None:
                self.ring = (f.rb_base, f.wring)
                self.ring_preload = 0 if f.wcold else 4
                self.ring_initial = [self.ring_slot(slot) for slot in range(4)]
            if (f.rb_base, f.wring) != self.ring or op.slot.wfirst != self.ring_chunk_count % 4 or f.pmask:
                return False
            op.ring_first = self.ring_chunk_count
            op.ring_source = self.ring_chunk
            self.ring_chunk_count += ring_chunks_of(op, 1 << (f.wring + 1))
        elif ring_load:
            if self.ring_loads + self.ring_preload >= self.ring_chunk_count + 4 or f.table:
                return False
            quarter = 1 << (self.ring[1] + 1)
            low = self.ring[0] + (self.ring_loads % 4) * quarter
            if not (low <= f.w_base and f.w_base + f.w_len <= low + quarter):
                return False
            op.ring_load = self.ring_loads
            self.ring_loads += 1
        return True

    def ring_run(self, op):
        self.handlers[op.opc][1](self, op)
        self.trace.append((op.index, isa.OPCODE_NAMES[op.opc], op.skip, sorted(op.faults)))
        if op.faults:
            return op.index, min(op.faults)
        self.counters["retired"] += 1
        return None

    def ring_advance(self):
        """Runs the waiting ring CONVs whose chunks have all been loaded.
        Returns (index, fault) of a CONV that faults."""
        quarter = 1 << (self.ring[1] + 1) if self.ring else 0
        while self.ring_pending:
            op = self.ring_pending[0]
            last = op.ring_first + ring_chunks_of(op, quarter) - 1
            if last >= self.ring_preload and last - self.ring_preload >= len(self.ring_loaded):
                return None
            self.ring_pending.pop(0)
            fault = self.ring_run(op)
            if fault:
                return fault
        return None

    def ring_flush(self, fault):
        """On a fault the command processor opens every ring slot, so a waiting
        CONV finishes with unspecified weights. Its own fault is older than
        the given (index, fault) and is reported instead."""
        while self.ring_pending:
            older = self.ring_run(self.ring_pending.pop(0))
            if older:
                return older
        return fault

    # COMMIT RULE

    def breaks_commit_rule(self, npix):
        """Commit m leaves the queue at lookup m + LAG, so only the lookups decoded so far
        are sure to make room. Later lookups may never come, and the REDUCE would not retire."""
        last = self.seq_commit + npix - 1
        return npix > 0 and last >= COMMIT_QUEUE + max(0, self.seq_lookup - self.job.lag)

    def issue(self, index, word):
        opc = isa.get_bits(word, 0, 6)
        if opc == isa.SET:
            slot = isa.get_bits(word, 6, 4)
            half = isa.get_bits(word, 10, 1)
            data = isa.get_bits(word, 64, 64)
            if half:
                self.slots[slot] = (self.slots[slot] & ((1 << 64) - 1)) | (data << 64)
            else:
                self.slots[slot] = (self.slots[slot] & ~((1 << 64) - 1)) | data
            self.trace.append((index, "SET"))
            self.counters["retired"] += 1
            return None
        op = Operation(index, word, self.slots)
        if op.opc in (isa.BILINEAR, isa.PATH_EMIT):
            self.beats_exact = False
        if not self.check_common(op):
            self.trace.append((index, "illegal"))
            return self.ring_flush((index, FAULT_ILLEGAL))
        check, run = self.handlers[op.opc]
        if self.reads_own_write(op) or not check(self, op) or not self.ring_decode(op):
            self.trace.append((index, "illegal"))
            return self.ring_flush((index, FAULT_ILLEGAL))
        # Lag rule: the last lookup n of the batch needs commit n - LAG, which
        # an earlier REDUCE in program order must have taken.
        if op.f.seqf and op.opc == isa.BILINEAR:
            last = self.seq_lookup + op.f.npix - 1
            if last - self.job.lag >= self.seq_commit:
                self.trace.append((index, "lag rule"))
                return self.ring_flush((index, FAULT_ILLEGAL))
            op.seq = self.seq_lookup
            self.seq_lookup += op.f.npix
        elif op.f.seqf and op.opc == isa.REDUCE:
            if self.breaks_commit_rule(op.f.npix):
                self.trace.append((index, "commit rule"))
                return self.ring_flush((index, FAULT_ILLEGAL))
            op.seq = self.seq_commit
            self.seq_commit += op.f.npix
        if op.f.pmask and op.opc != isa.FENCE:
            # before the first PATH.BEGIN the path is taken as Full
            path = 2 if self.path is None else self.path
            op.skip = not (op.f.pmask >> path) & 1
        if op.opc == isa.CONV and op.f.wsync:
            # A ring CONV reads chunks that later ring loads bring, so it runs
            # once the last of them has been decoded.
            self.ring_pending.append(op)
            return self.ring_advance()
        run(self, op)
        self.trace.append((index, isa.OPCODE_NAMES[op.opc], op.skip, sorted(op.faults)))
        if op.opc == isa.DMA_LOAD and op.f.wsync:
            self.ring_loaded.append(self.ring_slot(op.ring_load % 4))
            if op.faults:
                return self.ring_flush((index, min(op.faults)))
            self.counters["retired"] += 1
            return self.ring_advance()
        if op.faults:
            return min(op.faults)
        self.counters["retired"] += 1
        if op.opc == isa.FENCE:
            self.ring_reset()
        if op.opc == isa.FENCE and op.f.end:
            return "end"
        return None

    def finish(self, fault_index, fault, head):
        r = self.registers.values
        if fault is None:
            r[regs.STATUS] = 0x2
            r[regs.IRQ_STATUS] = 0x1
        else:
            r[regs.STATUS] = 1 << (4 + fault)
            r[regs.IRQ_STATUS] = 0x2
            r[regs.FAULT_INDEX] = fault_index
        r[regs.RING_HEAD] = head if fault is None else fault_index
        self.fault = fault
        self.fault_at = fault_index
        return fault


def ring_chunks_of(op, quarter):
    f = op.f
    return -(-(f.coutw + 1) * f.ksize ** 2 * (f.cinw + 1) * 32 // quarter)


def handler(opc):
    def register(pair):
        Machine.handlers[opc] = pair
        return pair
    return register


# FENCE

def _fence_check(machine, op):
    # Every field but OPC, the reserved bits, END and FRAME is ignored.
    return True


def _fence_run(machine, op):
    if op.f.frame:
        machine.seq_lookup = 0
        machine.seq_commit = 0
        for unit in machine.units.values():
            unit.frame_start(machine)


handler(isa.FENCE)((_fence_check, _fence_run))
