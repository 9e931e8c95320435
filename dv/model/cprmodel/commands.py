# ============================================================================
# commands.py  Command encoders, decoder and region sets
# ============================================================================

from dataclasses import dataclass, field

from .lut import table_words
from .tmatmul import (MXINT8, OUT_FI32, OUT_NONE, TmatmulFields, ceil_div, fi32_lanes,
                      fi32_tile_words, group_rows, groups, mx_tile_words, operand_format)

OP_JOB = 0x01
OP_DMA = 0x02
OP_TMATMUL = 0x03
OP_POST = 0x04
OP_REDUCE = 0x05
OP_TMU = 0x06
OP_SYNC = 0x07
OP_FENCE = 0x08

CLASS_NAMES = {OP_JOB: "JOB", OP_DMA: "DMA", OP_TMATMUL: "TMATMUL", OP_POST: "POST",
               OP_REDUCE: "REDUCE", OP_TMU: "TMU", OP_SYNC: "SYNC", OP_FENCE: "FENCE"}

OK = "ok"
MALFORMED = "malformed"
UNSUPPORTED = "unsupported"

TABLE_REGION = 32


# ----------------------------------------------------------------------------
# Build configuration
# ----------------------------------------------------------------------------

@dataclass(frozen=True)
class Build:
    block: int = 32

    @property
    def num_cores(self):
        return 2 if self.block == 32 else 1

    @property
    def gbuf_words(self):
        return 16 * 1024 if self.block == 32 else 2 * 1024

    @property
    def region_words(self):
        return self.gbuf_words // 32

    @property
    def word_bytes(self):
        return self.block


# ----------------------------------------------------------------------------
# Field tables: name, dword, lsb, width
# ----------------------------------------------------------------------------

PP_FIELDS = [
    ("bias_mode", 1, 24, 2), ("bias_negate", 1, 26, 1), ("scale_mode", 1, 27, 2),
    ("combine", 1, 29, 2), ("comb_fp8", 1, 31, 1), ("bias_arg", 13, 0, 32),
    ("scale_arg", 14, 0, 32), ("aux_a", 15, 0, 16), ("aux_b", 15, 16, 16),
]

SEGMENT_FIELDS = [
    (f"seg{s}_{name}", dword + 2 * s, lsb, width)
    for s in range(3)
    for name, dword, lsb, width in [("n", 7, 0, 13), ("in0_stat", 7, 13, 1),
                                    ("rotary", 7, 14, 1), ("in1_base", 7, 16, 16),
                                    ("out_base", 8, 0, 16)]
]

FIELDS = {
    OP_JOB: [("irq", 0, 8, 1), ("length", 1, 0, 16)],
    OP_FENCE: [("irq", 0, 8, 1)],
    OP_SYNC: [("wait", 0, 8, 1), ("sync_id", 1, 0, 4), ("peer", 1, 8, 4)],
    OP_DMA: [
        ("store", 0, 8, 1), ("sys_addr_lo", 1, 0, 32), ("sys_addr_hi", 2, 0, 8),
        ("gbuf_addr", 3, 0, 16), ("row_bytes", 4, 0, 16), ("count1", 5, 0, 16),
        ("count2", 5, 16, 16), ("sys_stride1", 6, 0, 32), ("sys_stride2", 7, 0, 32),
        ("gbuf_stride1", 8, 0, 16), ("gbuf_stride2", 8, 16, 16),
    ],
    OP_TMATMUL: [
        ("core", 0, 8, 1), ("nseg_m1", 0, 9, 2), ("init", 0, 11, 2),
        ("in0_fmt", 0, 13, 1), ("in1_fmt", 0, 14, 1), ("out_fmt", 0, 15, 2),
        ("out_masked", 0, 17, 1), ("in0_fp", 0, 18, 1), ("in1_fp", 0, 19, 1),
        ("m", 1, 0, 13), ("func", 1, 13, 3), ("k", 1, 16, 8),
        ("in0_base", 2, 0, 16), ("in0_pitch_k", 2, 16, 16), ("in0_pitch_g", 3, 0, 16),
        ("in1_pitch_k", 3, 16, 16), ("in1_pitch_g", 4, 0, 16), ("out_pitch_k", 4, 16, 16),
        ("out_pitch_g", 5, 0, 16), ("init_base", 5, 16, 16), ("init_a", 6, 0, 16),
        ("init_b", 6, 16, 16),
    ] + SEGMENT_FIELDS + PP_FIELDS,
    OP_POST: [
        ("core", 0, 8, 1), ("table_load", 0, 9, 1), ("in_fi32", 0, 10, 1),
        ("in_masked", 0, 11, 1), ("out_fmt", 0, 12, 2), ("out_masked", 0, 14, 1),
        ("in_fp8", 0, 15, 1),
        ("rows", 1, 0, 13), ("func", 1, 13, 3), ("blocks", 1, 16, 8),
        ("in_base", 2, 0, 16), ("in_pitch_k", 2, 16, 16), ("in_pitch_g", 3, 0, 16),
        ("out_pitch_k", 3, 16, 16), ("out_base", 4, 0, 16), ("out_pitch_g", 4, 16, 16),
    ] + PP_FIELDS,
    OP_REDUCE: [
        ("core", 0, 8, 1), ("kind", 0, 9, 2), ("in_fi32", 0, 11, 1), ("in_masked", 0, 12, 1),
        ("in_fp8", 0, 15, 1),
        ("rows", 1, 0, 13), ("blocks", 1, 16, 8), ("in_base", 2, 0, 16),
        ("in_pitch_k", 2, 16, 16), ("in_pitch_g", 3, 0, 16), ("out_base", 3, 16, 16),
    ],
    OP_TMU: [
        ("kind", 0, 8, 2), ("src_fp8", 0, 10, 1), ("dst_fp8", 0, 11, 1),
        ("src_base", 1, 0, 16), ("src_row", 1, 16, 5), ("rows", 1, 21, 6),
        ("dst_base", 2, 0, 16), ("dst_row", 2, 16, 5), ("count1", 3, 0, 16),
        ("count2", 3, 16, 16), ("src_stride1", 4, 0, 16), ("src_stride2", 4, 16, 16),
        ("dst_stride1", 5, 0, 16), ("dst_stride2", 5, 16, 16),
    ],
}


# ----------------------------------------------------------------------------
# Encoding
# ----------------------------------------------------------------------------

def get_bits(cmd, dword, lsb, width):
    value = int.from_bytes(cmd[4 * dword:4 * dword + 4], "little")
    return (value >> lsb) & ((1 << width) - 1)


def set_bits(cmd, dword, lsb, width, value):
    """Returns a copy of cmd with a bit field replaced; used for bad commands."""
    raw = bytearray(cmd)
    word = int.from_bytes(raw[4 * dword:4 * dword + 4], "little")
    mask = ((1 << width) - 1) << lsb
    word = (word & ~mask) | ((value << lsb) & mask)
    raw[4 * dword:4 * dword + 4] = word.to_bytes(4, "little")
    return bytes(raw)


def encode(opcode, **values):
    table = {name: (dword, lsb, width) for name, dword, lsb, width in FIELDS.get(opcode, [])}
    cmd = bytes(64)
    cmd = set_bits(cmd, 0, 0, 8, opcode)
    for name, value in values.items():
        if name not in table:
            raise KeyError(f"{name} is not a field of opcode {opcode:#x}")
        dword, lsb, width = table[name]
        if not 0 <= value < (1 << width):
            raise ValueError(f"{name}={value} does not fit {width} bits")
        cmd = set_bits(cmd, dword, lsb, width, value)
    return cmd


def encode_job(length, irq=0):
    return encode(OP_JOB, length=length, irq=irq)


def encode_fence(irq=0):
    return encode(OP_FENCE, irq=irq)


def encode_sync(wait, sync_id, peer=0):
    return encode(OP_SYNC, wait=wait, sync_id=sync_id, peer=peer)


def encode_dma(store, sys_addr, gbuf_addr, row_bytes, count1=1, count2=1,
               sys_stride1=0, sys_stride2=0, gbuf_stride1=0, gbuf_stride2=0):
    return encode(OP_DMA, store=store, sys_addr_lo=sys_addr & 0xFFFFFFFF,
                  sys_addr_hi=(sys_addr >> 32) & 0xFF, gbuf_addr=gbuf_addr,
                  row_bytes=row_bytes, count1=count1, count2=count2,
                  sys_stride1=sys_stride1, sys_stride2=sys_stride2,
                  gbuf_stride1=gbuf_stride1, gbuf_stride2=gbuf_stride2)


def encode_tmatmul(fields_or_values=None, **values):
    """TMATMUL from a TmatmulFields (one segment) and/or raw field values."""
    merged = {}
    if isinstance(fields_or_values, TmatmulFields):
        f = fields_or_values
        merged = dict(m=f.m, k=f.k, in0_fmt=f.in0_fmt & 1, in1_fmt=f.in1_fmt & 1,
                      in0_fp=f.in0_fmt >> 1, in1_fp=f.in1_fmt >> 1,
                      out_fmt=f.out_fmt, out_masked=f.out_masked, in0_base=f.in0_base,
                      in0_pitch_k=f.in0_pitch_k, in0_pitch_g=f.in0_pitch_g,
                      in1_pitch_k=f.in1_pitch_k, in1_pitch_g=f.in1_pitch_g,
                      out_pitch_k=f.out_pitch_k, out_pitch_g=f.out_pitch_g,
                      seg0_n=f.n, seg0_in0_stat=f.in0_stat, seg0_in1_base=f.in1_base,
                      seg0_out_base=f.out_base)
    merged.update(values)
    return encode(OP_TMATMUL, **merged)


def encode_post(**values):
    return encode(OP_POST, **values)


def encode_reduce(**values):
    return encode(OP_REDUCE, **values)


def encode_tmu(**values):
    return encode(OP_TMU, **values)


# ----------------------------------------------------------------------------
# Decoding
# ----------------------------------------------------------------------------

@dataclass
class Decoded:
    opcode: int
    name: str
    fields: dict
    status: str = OK
    reason: str = ""
    reads: int = 0
    writes: int = 0
    read_ranges: list = field(default_factory=list)
    write_ranges: list = field(default_factory=list)


class Reject(Exception):
    def __init__(self, status, reason):
        super().__init__(reason)
        self.status = status
        self.reason = reason


def require(condition, reason):
    if not condition:
        raise Reject(MALFORMED, reason)


def region_bits(ranges, build):
    bits = 0
    for lo, hi in ranges:
        if lo is None:
            bits |= 1 << TABLE_REGION
            continue
        for region in range(lo // build.region_words, hi // build.region_words + 1):
            bits |= 1 << region
    return bits


def decode(cmd, block=32):
    """Classifies a 64-byte command and derives its gbuf region sets."""
    build = Build(block)
    opcode = cmd[0]
    if opcode not in FIELDS:
        return Decoded(opcode, "invalid", {}, MALFORMED, "unknown opcode")

    table = FIELDS[opcode]
    values = {name: get_bits(cmd, dword, lsb, width) for name, dword, lsb, width in table}
    result = Decoded(opcode, CLASS_NAMES[opcode], values)

    used = [0] * 16
    used[0] = 0xFF
    for _, dword, lsb, width in table:
        used[dword] |= ((1 << width) - 1) << lsb
    try:
        for dword in range(16):
            extra = get_bits(cmd, dword, 0, 32) & ~used[dword]
            require(extra == 0, f"reserved bits {extra:#x} set in dw{dword}")
        reads, writes = CHECKS[opcode](values, build)
        for lo, hi in reads + writes:
            require(lo is None or hi < build.gbuf_words, "word beyond the gbuf")
        result.read_ranges, result.write_ranges = reads, writes
        result.reads = region_bits(reads, build)
        result.writes = region_bits(writes, build)
        unsupported = UNSUPPORTED_RULES[opcode](values)
        if unsupported:
            raise Reject(UNSUPPORTED, unsupported)
    except Reject as reject:
        result.status, result.reason = reject.status, reject.reason
    return result


# ----------------------------------------------------------------------------
# Operand ranges
# ----------------------------------------------------------------------------

def tensor_range(base, pitch_k, pitch_g, rows, kcount, tile_words, block):
    """Bounding word range of a tiled tensor, with the pitch rule checked."""
    ngroups = groups(rows, block)
    if kcount > 1:
        require(pitch_k >= tile_words(min(rows, block)), "pitch_k below the tile size")
    if ngroups > 1:
        require(pitch_g >= tile_words(block), "pitch_g below the tile size")
    last = max(base + g * pitch_g + (kcount - 1) * pitch_k
               + tile_words(group_rows(rows, g, block)) - 1 for g in range(ngroups))
    return base, last


def vector_range(base, count, block):
    return base, base + ceil_div(count, fi32_lanes(block)) - 1


def mx_words(fmt):
    return lambda rows: mx_tile_words(fmt, rows)


def out_words(out_fmt):
    return fi32_tile_words if out_fmt == OUT_FI32 else mx_words(MXINT8)


# ----------------------------------------------------------------------------
# Per-class checks: return (read ranges, write ranges)
# ----------------------------------------------------------------------------

def check_job(v, build):
    require(v["length"] >= 1, "length out of range")
    return [], []


def check_fence(v, build):
    return [], []


def check_sync(v, build):
    require(not (v["wait"] and v["peer"]), "peer set on WAIT")
    return [], []


def check_dma(v, build):
    require(v["row_bytes"] >= 1, "row_bytes out of range")
    require(v["count1"] >= 1 and v["count2"] >= 1, "count out of range")
    last = (v["gbuf_addr"] + (v["count2"] - 1) * v["gbuf_stride2"]
            + (v["count1"] - 1) * v["gbuf_stride1"]
            + ceil_div(v["row_bytes"], build.word_bytes) - 1)
    span = [(v["gbuf_addr"], last)]
    return (span, []) if v["store"] else ([], span)


def check_pp(v, build, rows_n, rows_m, outputs):
    """Vector, table and combine reads; outputs lists (streamed, stationary)."""
    require(v["func"] <= 4, "reserved func")
    require(v["combine"] != 3, "reserved combine")
    require(v["combine"] or not v["comb_fp8"], "comb_fp8 without combine")
    reads = []
    for mode, arg in (("bias_mode", "bias_arg"), ("scale_mode", "scale_arg")):
        if v[mode] in (1, 2):
            require(v[arg] >> 16 == 0, f"reserved {arg} bits")
            reads.append(vector_range(v[arg] & 0xFFFF, rows_n if v[mode] == 1 else rows_m,
                                      build.block))
    if v["func"]:
        reads.append((None, None))
    if v["combine"]:
        for streamed, stationary in outputs:
            reads.append(tensor_range(v["aux_a"], v["out_pitch_k"], v["out_pitch_g"],
                                      streamed, groups(stationary, build.block),
                                      mx_words(MXINT8), build.block))
    return reads


def rotary_ranges(v, n, m, block):
    """cos and sin tables: full MXINT8 tiles, init_b their pitch_g."""
    first, last = v["init_a"] // block, (v["init_a"] + m - 1) // block
    if last > first:
        require(v["init_b"] >= block + 1, "rotary pitch_g below the tile size")
    span = last * v["init_b"] + (groups(n, block) - 1) * (block + 1) + block
    return [(v["aux_a"], v["aux_a"] + span), (v["aux_b"], v["aux_b"] + span)]


def check_tmatmul(v, build):
    nseg = v["nseg_m1"] + 1
    require(nseg <= 3, "nseg_m1 out of range")
    require(v["core"] < build.num_cores, "core not present")
    require(1 <= v["m"] <= 4096, "m out of range")
    require(1 <= v["k"] <= 128, "k out of range")
    require(v["init"] != 3, "reserved init")
    for s in range(nseg, 3):
        for name in ("n", "in0_stat", "rotary", "in1_base", "out_base"):
            require(v[f"seg{s}_{name}"] == 0, f"unused segment {s} not zero")
    rotary = any(v[f"seg{s}_rotary"] for s in range(nseg))
    require(not (rotary and v["combine"]), "rotary and combine both enabled")
    require(nseg == 1 or v["init"] == 0, "init with more than one segment")
    for s in range(nseg):
        if v[f"seg{s}_rotary"]:
            require(not v[f"seg{s}_in0_stat"], "rotary with IN0 stationary")
            require(v["init"] == 0, "rotary with an init")

    m, k, block = v["m"], v["k"], build.block
    reads = [tensor_range(v["in0_base"], v["in0_pitch_k"], v["in0_pitch_g"], m, k,
                          mx_words(v["in0_fmt"]), block)]
    writes = []
    outputs = []
    total_n = 0
    for s in range(nseg):
        n = v[f"seg{s}_n"]
        require(1 <= n <= 4096, f"segment {s} n out of range")
        total_n += n
        reads.append(tensor_range(v[f"seg{s}_in1_base"], v["in1_pitch_k"], v["in1_pitch_g"],
                                  n, k, mx_words(v["in1_fmt"]), block))
        streamed, stationary = (n, m) if v[f"seg{s}_in0_stat"] else (m, n)
        outputs.append((streamed, stationary))
        if v[f"seg{s}_rotary"]:
            reads += rotary_ranges(v, n, m, block)
        if v["out_fmt"] != OUT_NONE:
            writes.append(tensor_range(v[f"seg{s}_out_base"], v["out_pitch_k"],
                                       v["out_pitch_g"], streamed, groups(stationary, block),
                                       out_words(v["out_fmt"]), block))
        if v["init"] == 2:
            reads.append(tensor_range(v["init_base"], v["init_a"], v["init_b"], streamed,
                                      groups(stationary, block), fi32_tile_words, block))
    reads += check_pp(v, build, total_n, m, outputs)
    return reads, writes


def check_post(v, build):
    require(v["core"] < build.num_cores, "core not present")
    if v["table_load"]:
        # The other fields of a table load are not used and not checked
        require(v["core"] == 0, "table load on core 1")
        require(1 <= v["func"] <= 4, "table load without a function")
        require(v["out_fmt"] == OUT_NONE, "table load with an output")
        last = v["in_base"] + table_words(v["func"], build.block) - 1
        return [(v["in_base"], last)], [(None, None)]
    require(1 <= v["rows"] <= 4096, "rows out of range")
    require(1 <= v["blocks"] <= 128, "blocks out of range")
    require(v["out_fmt"] != OUT_NONE, "POST without an output")
    require(not (v["in_fi32"] and v["in_fp8"]), "in_fi32 and in_fp8 both set")
    reads = check_pp(v, build, v["blocks"] * build.block, v["rows"],
                     [(v["rows"], v["blocks"] * build.block)])
    in_words = fi32_tile_words if v["in_fi32"] else mx_words(MXINT8)
    reads.append(tensor_range(v["in_base"], v["in_pitch_k"], v["in_pitch_g"], v["rows"],
                              v["blocks"], in_words, build.block))
    writes = []
    if v["out_fmt"] != OUT_NONE:
        writes.append(tensor_range(v["out_base"], v["out_pitch_k"], v["out_pitch_g"],
                                   v["rows"], v["blocks"], out_words(v["out_fmt"]),
                                   build.block))
    return reads, writes


def check_reduce(v, build):
    require(v["core"] < build.num_cores, "core not present")
    require(v["kind"] != 3, "reserved kind")
    require(not v["in_fi32"] or v["kind"] == 0, "FI32 input to a sum")
    require(not (v["in_fi32"] and v["in_fp8"]), "in_fi32 and in_fp8 both set")
    require(1 <= v["rows"] <= 4096, "rows out of range")
    require(1 <= v["blocks"] <= 128, "blocks out of range")
    in_words = fi32_tile_words if v["in_fi32"] else mx_words(MXINT8)
    reads = [tensor_range(v["in_base"], v["in_pitch_k"], v["in_pitch_g"], v["rows"],
                          v["blocks"], in_words, build.block)]
    return reads, [vector_range(v["out_base"], v["rows"], build.block)]


def check_tmu(v, build):
    block = build.block
    kind, rows = v["kind"], v["rows"]
    require(kind != 3, "reserved kind")
    require(1 <= rows <= block, "rows out of range")
    require(v["count1"] >= 1 and v["count2"] >= 1, "count out of range")
    if kind != 2:
        require(not (v["src_fp8"] or v["dst_fp8"]), "format bit set on copy or zero fill")
    if kind == 0:
        require(v["src_row"] + rows <= block, "source rows beyond the tile")
        require(v["dst_row"] + rows <= block, "destination rows beyond the tile")
    elif kind == 1:
        for name in ("src_base", "src_row", "src_stride1", "src_stride2"):
            require(v[name] == 0, f"{name} set on zero fill")
        # The rule list names copy alone; rows past the tile have no exponent
        # byte, so the model treats them as malformed too.
        require(v["dst_row"] + rows <= block, "destination rows beyond the tile")
    else:
        # Only reachable in the reduced build, where the fields are wider
        # than the tile.
        require(v["src_row"] < block and v["dst_row"] < block, "row beyond the tile")

    def span(base, stride1, stride2, last_row):
        moves = (v["count2"] - 1) * stride2 + (v["count1"] - 1) * stride1
        return base, base + moves + 1 + last_row

    if kind == 2:
        src = span(v["src_base"], v["src_stride1"], v["src_stride2"], v["src_row"])
        dst = span(v["dst_base"], v["dst_stride1"], v["dst_stride2"], rows - 1)
    else:
        src = span(v["src_base"], v["src_stride1"], v["src_stride2"], v["src_row"] + rows - 1)
        dst = span(v["dst_base"], v["dst_stride1"], v["dst_stride2"], v["dst_row"] + rows - 1)
    if kind == 1:
        return [], [dst]
    require(src[1] < dst[0] or dst[1] < src[0], "source range meets the destination")
    if kind == 0:
        return [src], [dst]
    return [src, dst], [dst]


CHECKS = {OP_JOB: check_job, OP_FENCE: check_fence, OP_SYNC: check_sync, OP_DMA: check_dma,
          OP_TMATMUL: check_tmatmul, OP_POST: check_post, OP_REDUCE: check_reduce,
          OP_TMU: check_tmu}


# ----------------------------------------------------------------------------
# Engines and features that are not built (none at present)
# ----------------------------------------------------------------------------

UNSUPPORTED_RULES = {opcode: (lambda v: "") for opcode in FIELDS}


def tmatmul_fields(values):
    """Single-segment TMATMUL fields of a decoded command."""
    return TmatmulFields(
        m=values["m"], n=values["seg0_n"], k=values["k"],
        in0_fmt=operand_format(values["in0_fp"], values["in0_fmt"]),
        in1_fmt=operand_format(values["in1_fp"], values["in1_fmt"]),
        out_fmt=values["out_fmt"], out_masked=values["out_masked"],
        in0_stat=values["seg0_in0_stat"], in0_base=values["in0_base"],
        in0_pitch_k=values["in0_pitch_k"], in0_pitch_g=values["in0_pitch_g"],
        in1_base=values["seg0_in1_base"], in1_pitch_k=values["in1_pitch_k"],
        in1_pitch_g=values["in1_pitch_g"], out_base=values["seg0_out_base"],
        out_pitch_k=values["out_pitch_k"], out_pitch_g=values["out_pitch_g"])


def dma_sys_addr(values):
    return values["sys_addr_lo"] | (values["sys_addr_hi"] << 32)
