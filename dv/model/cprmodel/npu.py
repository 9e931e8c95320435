# ============================================================================
# npu.py  Transaction-level model of rings, jobs and engines
# ============================================================================

from dataclasses import dataclass, field

from .commands import (MALFORMED, OK, OP_DMA, OP_FENCE, OP_JOB, OP_POST, OP_REDUCE,
                       OP_SYNC, OP_TMATMUL, OP_TMU, Build, decode, dma_sys_addr)
from .lut import NAMES
from .ppa import load_table, post, tmatmul_command
from .red import reduce_command
from .tmatmul import ceil_div
from .tmu import tmu

CAUSE_AXI_DATA = 1
CAUSE_MALFORMED = 3
CAUSE_UNSUPPORTED = 4
CAUSE_FRAMING = 5
CAUSE_HOST_ABORT = 6

ADDR_MASK = (1 << 40) - 1


class ModelError(Exception):
    """The program relies on data the NPU never defined."""


class Gbuf(dict):
    def __init__(self):
        super().__init__()
        self.written = set()

    def __setitem__(self, addr, word):
        self.written.add(addr)
        super().__setitem__(addr, word)

    def __missing__(self, addr):
        raise ModelError(f"gbuf word {addr} read before it was written")


@dataclass
class Ring:
    base: int
    log2_size: int
    tail: int
    fetch: int = 0
    enabled: bool = True
    jobs: int = 0

    def pending(self):
        diff = (self.tail - self.fetch) & 0xFFFF
        return diff if diff < 0x8000 else 0

    def slot_addr(self, pointer):
        return self.base + 64 * (pointer % (1 << self.log2_size))


@dataclass
class ErrorEntry:
    cause: int
    ring: int
    index: int


@dataclass
class Npu:
    block: int = 32
    mem: dict = field(default_factory=dict)
    rings: dict = field(default_factory=dict)
    errors: list = field(default_factory=list)
    written: set = field(default_factory=set)
    trace: list = field(default_factory=list)
    read_faults: list = field(default_factory=list)
    host_aborts: set = field(default_factory=set)
    tables: dict = field(default_factory=dict)

    def __post_init__(self):
        self.build = Build(self.block)
        self.gbuf = Gbuf()

    # ------------------------------------------------------------------------
    # System memory
    # ------------------------------------------------------------------------

    def read_bytes(self, addr, count):
        return bytes(self.mem.get((addr + b) & ADDR_MASK, 0) for b in range(count))

    def write_byte(self, addr, value):
        addr &= ADDR_MASK
        self.mem[addr] = value
        self.written.add(addr)

    def set_ring(self, index, base, log2_size, tail):
        self.rings[index] = Ring(base, log2_size, tail)

    # ------------------------------------------------------------------------
    # Rings and jobs
    # ------------------------------------------------------------------------

    def run(self):
        """Runs jobs round robin until no enabled ring holds a whole job."""
        last = -1
        while True:
            order = sorted(self.rings)
            ready = [r for r in order if self.rings[r].enabled and self.job_ready(r)]
            if not ready:
                return
            after = [r for r in ready if r > last]
            last = (after or ready)[0]
            self.run_job(last)

    def job_ready(self, index):
        ring = self.rings[index]
        if ring.pending() == 0:
            return False
        first = self.read_bytes(ring.slot_addr(ring.fetch), 64)
        if first[0] != OP_JOB:
            return True
        length = max(decode(first, self.block).fields.get("length", 1), 1)
        return ring.pending() >= length

    def log(self, cause, ring, pointer):
        self.errors.append(ErrorEntry(cause, ring, pointer & 0xFFFF))

    def run_job(self, index):
        ring = self.rings[index]
        first = self.read_bytes(ring.slot_addr(ring.fetch), 64)
        if first[0] != OP_JOB:
            self.log(CAUSE_FRAMING, index, ring.fetch)
            ring.enabled = False
            return

        job = decode(first, self.block)
        length = max(job.fields["length"], 1)
        aborted = job.status != OK
        if job.status != OK:
            self.log(CAUSE_MALFORMED, index, ring.fetch)
        else:
            for offset in range(1, length):
                pointer = ring.fetch + offset
                cmd = self.read_bytes(ring.slot_addr(pointer), 64)
                decoded = decode(cmd, self.block)
                if decoded.opcode == OP_JOB:
                    decoded.status = MALFORMED
                if decoded.status != OK:
                    cause = CAUSE_MALFORMED if decoded.status == MALFORMED else CAUSE_UNSUPPORTED
                    self.log(cause, index, pointer)
                    self.trace.append((index, pointer, decoded.name, decoded.reason))
                    aborted = True
                    break
                if (index, pointer & 0xFFFF) in self.host_aborts:
                    # The host aborts the job while this command waits at issue
                    self.log(CAUSE_HOST_ABORT, index, pointer)
                    aborted = True
                    break
                if self.faulting_load(decoded):
                    # Commands after the failing load do not run. Its own
                    # data lands in the gbuf, but the job's outputs are lost.
                    self.log(CAUSE_AXI_DATA, index, pointer)
                    aborted = True
                    break
                self.execute(decoded)

        ring.fetch = (ring.fetch + length) & 0xFFFF
        if not aborted:
            ring.jobs += 1

    # ------------------------------------------------------------------------
    # Engines
    # ------------------------------------------------------------------------

    def execute(self, decoded):
        v = decoded.fields
        if decoded.opcode in (OP_TMATMUL, OP_POST) and v["func"] and \
                not v.get("table_load") and v["func"] not in self.tables:
            raise ModelError(f"{NAMES[v['func']]} used before its table was loaded")
        if decoded.opcode == OP_DMA:
            self.dma(v)
        elif decoded.opcode == OP_TMATMUL:
            tmatmul_command(self.gbuf, v, self.block, self.tables)
        elif decoded.opcode == OP_POST and v["table_load"]:
            self.tables[v["func"]] = load_table(self.gbuf, v, self.block)
        elif decoded.opcode == OP_POST:
            post(self.gbuf, v, self.block, self.tables)
        elif decoded.opcode == OP_REDUCE:
            reduce_command(self.gbuf, v, self.block)
        elif decoded.opcode == OP_TMU:
            tmu(self.gbuf, decoded.fields, self.block)
        elif decoded.opcode not in (OP_FENCE, OP_SYNC):
            raise ModelError(f"no model for {decoded.name}")

    def faulting_load(self, decoded):
        """True for a load that reads a range given an error response."""
        if decoded.opcode != OP_DMA or decoded.fields["store"]:
            return False
        size = decoded.fields["row_bytes"]
        return any(lo < sys_addr + size and sys_addr <= hi
                   for sys_addr, _ in self.dma_rows(decoded.fields)
                   for lo, hi in self.read_faults)

    def dma_rows(self, v):
        for j2 in range(v["count2"]):
            for j1 in range(v["count1"]):
                sys_addr = (dma_sys_addr(v) + j2 * v["sys_stride2"]
                            + j1 * v["sys_stride1"]) & ADDR_MASK
                gbuf_addr = v["gbuf_addr"] + j2 * v["gbuf_stride2"] + j1 * v["gbuf_stride1"]
                yield sys_addr, gbuf_addr

    def dma(self, v):
        width = self.build.word_bytes
        row_bytes = v["row_bytes"]
        words = ceil_div(row_bytes, width)
        for sys_addr, gbuf_addr in self.dma_rows(v):
            if v["store"]:
                for b in range(row_bytes):
                    word = self.gbuf[gbuf_addr + b // width]
                    self.write_byte(sys_addr + b, (word >> (8 * (b % width))) & 0xFF)
            else:
                data = self.read_bytes(sys_addr, row_bytes) + bytes(words * width - row_bytes)
                for w in range(words):
                    chunk = data[w * width:(w + 1) * width]
                    self.gbuf[gbuf_addr + w] = int.from_bytes(chunk, "little")
