#!/usr/bin/env python3
# ============================================================================
# probe_cmd_cases.py  Random decoder probe against the model
# ============================================================================
"""Writes random commands of every opcode, pushed to the edges of the
malformed checks of the Interface Specification (sections 4.2 and 5), with
the verdicts and region sets of the model's decode(), in the case files of
gen_cmd_cases.py. With --compare it reads the decoder's verdicts that
tb_cmd_decode wrote with +verdicts and sorts every difference by the check
that differs.

Each case name lists the edges that were applied to a random well-formed
command, so a difference can be traced to the field that was moved."""

import argparse
import collections
import os
import random
import re
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, HERE)

from cprmodel.commands import (  # noqa: E402
    CHECKS, CLASS_NAMES, FIELDS, MALFORMED, OK, OP_DMA, OP_FENCE, OP_JOB, OP_POST,
    OP_REDUCE, OP_SYNC, OP_TMATMUL, OP_TMU, UNSUPPORTED, Build, Reject, decode, get_bits,
    set_bits)
from gen_cmd_cases import STATUS_CODE  # noqa: E402

SIZES = (32, 8)
OP_INVALID = 0x00
CLASSES = [OP_JOB, OP_DMA, OP_TMATMUL, OP_POST, OP_REDUCE, OP_TMU, OP_SYNC, OP_FENCE,
           OP_INVALID]
WEIGHT = {OP_TMATMUL: 3, OP_POST: 2}

# A TMU destination base that no source range reaches
FAR = 60000

# Fields that place a tensor, vector or row span
PLACE_FIELDS = {
    OP_DMA: ["gbuf_addr"],
    OP_TMATMUL: ["in0_base", "seg0_in1_base", "seg1_in1_base", "seg2_in1_base",
                 "seg0_out_base", "seg1_out_base", "seg2_out_base", "init_base",
                 "bias_arg", "scale_arg", "aux_a", "aux_b"],
    OP_POST: ["in_base", "out_base", "bias_arg", "scale_arg", "aux_a"],
    OP_REDUCE: ["in_base", "out_base"],
    OP_TMU: ["src_base", "dst_base"],
}

# Fields whose growth moves the end of a range
REACH_FIELDS = {
    OP_DMA: ["gbuf_addr", "row_bytes", "count1", "count2", "gbuf_stride1", "gbuf_stride2"],
    OP_TMATMUL: PLACE_FIELDS[OP_TMATMUL] + [
        "m", "k", "seg0_n", "seg1_n", "seg2_n", "in0_pitch_k", "in0_pitch_g", "in1_pitch_k",
        "in1_pitch_g", "out_pitch_k", "out_pitch_g", "init_a", "init_b"],
    OP_POST: PLACE_FIELDS[OP_POST] + ["rows", "blocks", "in_pitch_k", "in_pitch_g",
                                      "out_pitch_k", "out_pitch_g"],
    OP_REDUCE: PLACE_FIELDS[OP_REDUCE] + ["rows", "blocks", "in_pitch_k", "in_pitch_g"],
    OP_TMU: PLACE_FIELDS[OP_TMU] + ["count1", "count2", "src_stride1", "src_stride2",
                                    "dst_stride1", "dst_stride2", "src_row", "dst_row", "rows"],
}

PITCH_FIELDS = {
    OP_TMATMUL: ["in0_pitch_k", "in0_pitch_g", "in1_pitch_k", "in1_pitch_g", "out_pitch_k",
                 "out_pitch_g", "init_a", "init_b"],
    OP_POST: ["in_pitch_k", "in_pitch_g", "out_pitch_k", "out_pitch_g"],
    OP_REDUCE: ["in_pitch_k", "in_pitch_g"],
}

# Codes and flags taken over their whole field
CODE_FIELDS = {
    OP_JOB: ["irq"],
    OP_FENCE: ["irq"],
    OP_SYNC: ["wait", "sync_id", "peer"],
    OP_DMA: ["store"],
    OP_TMATMUL: ["core", "nseg_m1", "init", "in0_fmt", "in1_fmt", "out_fmt", "out_masked",
                 "in0_fp", "in1_fp", "func", "bias_mode", "bias_negate", "scale_mode",
                 "combine", "comb_fp8", "seg0_in0_stat", "seg1_in0_stat", "seg2_in0_stat",
                 "seg0_rotary", "seg1_rotary", "seg2_rotary"],
    OP_POST: ["core", "table_load", "in_fi32", "in_masked", "out_fmt", "out_masked", "in_fp8",
              "func", "bias_mode", "bias_negate", "scale_mode", "combine", "comb_fp8"],
    OP_REDUCE: ["core", "kind", "in_fi32", "in_masked", "in_fp8"],
    OP_TMU: ["kind", "src_fp8", "dst_fp8"],
}

# Counts with their lower and upper limits
SIZE_FIELDS = {
    OP_JOB: [("length", 1, 65535)],
    OP_DMA: [("row_bytes", 1, 65535), ("count1", 1, 65535), ("count2", 1, 65535)],
    OP_TMATMUL: [("m", 1, 4096), ("k", 1, 128), ("seg0_n", 1, 4096), ("seg1_n", 1, 4096),
                 ("seg2_n", 1, 4096)],
    OP_POST: [("rows", 1, 4096), ("blocks", 1, 128)],
    OP_REDUCE: [("rows", 1, 4096), ("blocks", 1, 128)],
    OP_TMU: [("rows", 1, None), ("count1", 1, 65535), ("count2", 1, 65535),
             ("src_row", 0, None), ("dst_row", 0, None)],
}


# ----------------------------------------------------------------------------
# Field access
# ----------------------------------------------------------------------------

def table(opcode):
    return {name: (dword, lsb, width) for name, dword, lsb, width in FIELDS[opcode]}


def width_of(opcode, name):
    return table(opcode)[name][2]


def read_fields(cmd):
    return {name: get_bits(cmd, dword, lsb, width)
            for name, dword, lsb, width in FIELDS[cmd[0]]}


def write_fields(opcode, values):
    cmd = set_bits(bytes(64), 0, 0, 8, opcode)
    for name, (dword, lsb, width) in table(opcode).items():
        cmd = set_bits(cmd, dword, lsb, width, values.get(name, 0))
    return cmd


def ranges(opcode, values, block):
    """Read and write ranges of the model's checks, None if a check fails."""
    try:
        full = dict.fromkeys(table(opcode), 0)
        full.update(values)
        reads, writes = CHECKS[opcode](full, Build(block))
    except Reject:
        return None
    return [r for r in reads + writes if r[0] is not None]


def fits(opcode, name, value):
    return 0 <= value < (1 << width_of(opcode, name))


# ----------------------------------------------------------------------------
# Well-formed starting points
# ----------------------------------------------------------------------------

def pick_rows(rng, block, limit=4096):
    return min(limit, rng.choice([1, 2, block - 1, block, block + 1, 2 * block,
                                  rng.randint(1, 4 * block), rng.randint(1, 4 * block)]))


def tile_pitches(rng, values, block, names):
    """Pitches at the largest tile any format gives, sometimes with room."""
    for name in names:
        values[name] = 4 * block if rng.random() < 0.5 else block + 1
        if rng.random() < 0.3:
            values[name] += rng.randint(1, 8)


def start_tmatmul(rng, block):
    build = Build(block)
    nseg = rng.choice([1, 1, 2, 3])
    v = dict(core=rng.randrange(build.num_cores), nseg_m1=nseg - 1,
             in0_fmt=rng.randint(0, 1), in1_fmt=rng.randint(0, 1),
             in0_fp=rng.randint(0, 1), in1_fp=rng.randint(0, 1),
             out_fmt=rng.choice([0, 1, 2, 3]), out_masked=rng.randint(0, 1),
             m=pick_rows(rng, block), k=rng.choice([1, 1, 2, 3, rng.randint(1, 8)]),
             func=rng.choice([0, 0, 1, 2, 3, 4]), bias_mode=rng.randint(0, 3),
             bias_negate=rng.randint(0, 1), scale_mode=rng.randint(0, 3))
    tile_pitches(rng, v, block, ["in0_pitch_k", "in0_pitch_g", "in1_pitch_k", "in1_pitch_g",
                                 "out_pitch_k", "out_pitch_g"])
    rotary = nseg == 1 and rng.random() < 0.25 or nseg > 1 and rng.random() < 0.15
    for s in range(nseg):
        v[f"seg{s}_n"] = pick_rows(rng, block)
        v[f"seg{s}_in0_stat"] = rng.randint(0, 1)
        if rotary and rng.random() < 0.7:
            v[f"seg{s}_rotary"], v[f"seg{s}_in0_stat"] = 1, 0
    if rotary:
        v["init_a"] = rng.choice([0, rng.randint(0, 2 * block), rng.randint(0, 300)])
        v["init_b"] = rng.choice([block + 1, block + 1 + rng.randint(0, 40)])
    else:
        v["combine"] = rng.choice([0, 1, 2])
        v["comb_fp8"] = rng.randint(0, 1) if v["combine"] else 0
        if nseg == 1:
            v["init"] = rng.choice([0, 0, 1, 2])
        if v.get("init") == 2:
            v["init_a"] = 4 * block + rng.choice([0, 0, rng.randint(0, 8)])
            v["init_b"] = 4 * block + rng.choice([0, 0, rng.randint(0, 8)])
        elif v.get("init") == 1:
            v["init_a"], v["init_b"] = rng.randrange(1 << 16), rng.randrange(1 << 16)
    if v["bias_mode"] == 3:
        v["bias_arg"] = rng.randrange(1 << 32)
    if v["scale_mode"] == 3:
        v["scale_arg"] = rng.randrange(1 << 32)
    return v


def start_post(rng, block):
    build = Build(block)
    if rng.random() < 0.15:
        v = dict(core=0, table_load=1, func=rng.randint(1, 4), out_fmt=2)
        # Fields a table load does not check
        for name in ("rows", "blocks", "in_pitch_k", "out_base", "bias_arg", "aux_a"):
            if rng.random() < 0.3:
                v[name] = rng.randrange(1 << width_of(OP_POST, name))
        return v
    v = dict(core=rng.randrange(build.num_cores), out_fmt=rng.choice([0, 1, 3]),
             out_masked=rng.randint(0, 1), in_masked=rng.randint(0, 1),
             rows=pick_rows(rng, block), blocks=rng.choice([1, 1, 2, 3, rng.randint(1, 8)]),
             func=rng.choice([0, 0, 1, 2, 3, 4]), bias_mode=rng.randint(0, 3),
             bias_negate=rng.randint(0, 1), scale_mode=rng.randint(0, 3),
             combine=rng.choice([0, 1, 2]))
    fmt = rng.choice(["fi32", "fp8", "int8"])
    v["in_fi32"], v["in_fp8"] = int(fmt == "fi32"), int(fmt == "fp8")
    v["comb_fp8"] = rng.randint(0, 1) if v["combine"] else 0
    tile_pitches(rng, v, block, ["in_pitch_k", "in_pitch_g", "out_pitch_k", "out_pitch_g"])
    if v["bias_mode"] == 3:
        v["bias_arg"] = rng.randrange(1 << 32)
    if v["scale_mode"] == 3:
        v["scale_arg"] = rng.randrange(1 << 32)
    return v


def start_reduce(rng, block):
    build = Build(block)
    kind = rng.choice([0, 1, 2])
    fmt = rng.choice(["fi32", "fp8", "int8"] if kind == 0 else ["fp8", "int8"])
    v = dict(core=rng.randrange(build.num_cores), kind=kind, in_fi32=int(fmt == "fi32"),
             in_fp8=int(fmt == "fp8"), in_masked=rng.randint(0, 1), rows=pick_rows(rng, block),
             blocks=rng.choice([1, 1, 2, 3, rng.randint(1, 8)]))
    tile_pitches(rng, v, block, ["in_pitch_k", "in_pitch_g"])
    return v


def start_tmu(rng, block):
    kind = rng.choice([0, 1, 2])
    rows = rng.choice([1, block, rng.randint(1, block)])
    v = dict(kind=kind, rows=rows, count1=rng.choice([1, 1, 2, rng.randint(1, 6)]),
             count2=rng.choice([1, 1, 2, rng.randint(1, 4)]))
    if kind == 2:
        v["src_fp8"], v["dst_fp8"] = rng.randint(0, 1), rng.randint(0, 1)
        v["src_row"], v["dst_row"] = rng.randrange(block), rng.randrange(block)
    else:
        v["dst_row"] = rng.randint(0, block - rows)
        if kind == 0:
            v["src_row"] = rng.randint(0, block - rows)
    for side in (("src", "dst") if kind != 1 else ("dst",)):
        v[f"{side}_stride1"] = rng.choice([0, block + 1, block + 1 + rng.randint(0, 20)])
        v[f"{side}_stride2"] = rng.choice([0, v[f"{side}_stride1"] * v["count1"],
                                           rng.randint(0, 400)])
    return v


def start_dma(rng, block):
    row_bytes = rng.choice([1, block - 1, block, block + 1, rng.randint(1, 4 * block),
                            rng.randint(1, 2000)])
    words = -(-row_bytes // block)
    v = dict(store=rng.randint(0, 1), sys_addr_lo=rng.randrange(1 << 32),
             sys_addr_hi=rng.randrange(1 << 8), row_bytes=row_bytes,
             count1=rng.choice([1, 2, rng.randint(1, 40)]), count2=rng.choice([1, 2, rng.randint(1, 8)]),
             sys_stride1=rng.randrange(1 << 32), sys_stride2=rng.randrange(1 << 32))
    v["gbuf_stride1"] = rng.choice([0, words, words + rng.randint(0, 8)])
    v["gbuf_stride2"] = rng.choice([0, v["gbuf_stride1"] * v["count1"], rng.randint(0, 300)])
    return v


def start_simple(rng, opcode):
    if opcode == OP_JOB:
        return dict(irq=rng.randint(0, 1), length=rng.randint(1, 65535))
    if opcode == OP_SYNC:
        wait = rng.randint(0, 1)
        return dict(wait=wait, sync_id=rng.randrange(16), peer=0 if wait else rng.randrange(16))
    return dict(irq=rng.randint(0, 1))


STARTS = {OP_TMATMUL: start_tmatmul, OP_POST: start_post, OP_REDUCE: start_reduce,
          OP_TMU: start_tmu, OP_DMA: start_dma}


def place_tmu(rng, values, block):
    """Source and destination one after the other, in either order."""
    far = dict(values, src_base=0, dst_base=FAR)
    found = ranges(OP_TMU, far, block)
    if found is None:
        return values
    src_words = found[0][1] + 1
    dst_words = found[-1][1] - FAR + 1
    cursor = rng.choice([0, rng.randrange(Build(block).gbuf_words // 2)])
    gap = rng.choice([0, 0, rng.randint(0, 64)])
    placed = dict(values)
    if values["kind"] == 1:
        placed["dst_base"] = cursor
    elif rng.random() < 0.5:
        placed["src_base"], placed["dst_base"] = cursor, cursor + src_words + gap
    else:
        placed["dst_base"], placed["src_base"] = cursor, cursor + dst_words + gap
    if all(fits(OP_TMU, name, placed.get(name, 0)) for name in ("src_base", "dst_base")):
        return placed
    return values


def place(rng, opcode, values, block):
    """Lays the command's tensors out one after another from a random word."""
    if opcode == OP_TMU:
        return place_tmu(rng, values, block)
    names = [n for n in PLACE_FIELDS.get(opcode, []) if n in values or n in table(opcode)]
    if not names:
        return values
    vectors = [n for n in names
               if n.endswith("_arg") and values.get(n.replace("_arg", "_mode")) in (1, 2)]
    names = [n for n in names if not n.endswith("_arg") or n in vectors]
    bases = dict(values)
    for name in names:
        bases[name] = bases.get(name, 0) & ~0xFFFF
    origin = ranges(opcode, bases, block)
    if origin is None:
        return values
    cursor = rng.choice([0, rng.randrange(Build(block).gbuf_words // 2)])
    for name in rng.sample(names, len(names)):
        moved = dict(bases)
        moved[name] += 1
        after = ranges(opcode, moved, block)
        if after is None or len(after) != len(origin):
            continue
        ends = [hi for (lo, hi), (lo1, hi1) in zip(origin, after) if lo1 != lo]
        if not ends:
            continue
        if (bases[name] & 0xFFFF) + cursor < 1 << 16:
            bases[name] += cursor
            cursor += max(ends) + 1 + rng.choice([0, 0, rng.randint(0, 64)])
    return bases


# ----------------------------------------------------------------------------
# Edges
# ----------------------------------------------------------------------------

def edge_reach(rng, opcode, values, block):
    """Moves one field so that a range ends on the last gbuf word or one past."""
    names = [n for n in REACH_FIELDS.get(opcode, []) if n in table(opcode)]
    rng.shuffle(names)
    gbuf = Build(block).gbuf_words
    for name in names:
        now = values.get(name, 0)
        before = ranges(opcode, values, block)
        grown = dict(values)
        grown[name] = now + 1
        after = ranges(opcode, grown, block)
        if before is None or after is None or len(before) != len(after):
            continue
        slopes = [(hi1 - hi, hi) for (lo, hi), (lo1, hi1) in zip(before, after) if hi1 > hi]
        if not slopes:
            continue
        slope, hi = rng.choice(slopes)
        target = now + (gbuf - 1 - hi) // slope + rng.choice([0, 1])
        if target != now and fits(opcode, name, target) and target >= 0:
            if name.endswith("_arg"):
                target |= values.get(name, 0) & ~0xFFFF
            values[name] = target
            return f"{name}@end"
    return None


def tile_sizes(block, rows):
    short = min(rows, block) if rows else block
    sizes = {block + 1, 1 + short, 1 + -(-block // 2), 1 + -(-short // 2), 4 * block, 4 * short}
    return sorted(sizes | {s - 1 for s in sizes})


def edge_pitch(rng, opcode, values, block):
    names = PITCH_FIELDS.get(opcode)
    if not names:
        return None
    name = rng.choice(names)
    rows = values.get("m", values.get("rows", block))
    values[name] = rng.choice(tile_sizes(block, rows) + [0, 1])
    return f"{name}={values[name]}"


def edge_size(rng, opcode, values, block):
    name, low, high = rng.choice(SIZE_FIELDS[opcode])
    width = width_of(opcode, name)
    high = block if high is None else high
    choices = [low - 1, low, low + 1, high - 1, high, high + 1, block - 1, block, block + 1,
               (1 << width) - 1]
    value = rng.choice([c for c in choices if 0 <= c < (1 << width)])
    values[name] = value
    return f"{name}={value}"


def edge_code(rng, opcode, values, block):
    name = rng.choice(CODE_FIELDS[opcode])
    values[name] = rng.randrange(1 << width_of(opcode, name))
    return f"{name}={values[name]}"


def edge_vector_arg(rng, opcode, values, block):
    name = rng.choice(["bias", "scale"])
    values[f"{name}_mode"] = rng.choice([1, 2, 3])
    high = rng.choice([0, 1, 0x8000, 0xFFFF, rng.randrange(1 << 16)])
    values[f"{name}_arg"] = (high << 16) | (values.get(f"{name}_arg", 0) & 0xFFFF)
    return f"{name}_arg_high={high:x},mode={values[name + '_mode']}"


def edge_segments(rng, opcode, values, block):
    """Unused segment fields, or a change of the segment count."""
    nseg = values.get("nseg_m1", 0) + 1
    if nseg < 3 and rng.random() < 0.6:
        s = rng.randint(nseg, 2)
        name = rng.choice(["n", "in0_stat", "rotary", "in1_base", "out_base"])
        field = f"seg{s}_{name}"
        values[field] = rng.randint(1, (1 << width_of(opcode, field)) - 1)
        return f"{field}={values[field]}"
    values["nseg_m1"] = rng.randint(0, 3)
    return f"nseg_m1={values['nseg_m1']}"


def edge_rotary(rng, opcode, values, block):
    """Rotary with combine, IN0 stationary, an init, or rows across a group."""
    s = rng.randrange(min(values.get("nseg_m1", 0) + 1, 3))
    values[f"seg{s}_rotary"] = 1
    pick = rng.choice(["plain", "combine", "in0_stat", "init", "cross"])
    if pick == "combine":
        values["combine"] = rng.randint(1, 2)
    elif pick == "in0_stat":
        values[f"seg{s}_in0_stat"] = 1
    elif pick == "init":
        values["init"] = rng.randint(1, 2)
    else:
        values["combine"], values[f"seg{s}_in0_stat"] = 0, 0
    if pick == "cross":
        values["init_a"] = rng.choice([block - 1, 2 * block - 1, block // 2,
                                       rng.randrange(1 << 12)])
        values["init_b"] = rng.choice([0, 1, block, block + 1, block + 2])
    return f"seg{s}_rotary,{pick}"


def edge_combine(rng, opcode, values, block):
    """Combine tensor pitches, with or without an output."""
    values["combine"] = rng.choice([0, 1, 2])
    values["comb_fp8"] = rng.randint(0, 1)
    if opcode == OP_TMATMUL:
        values["out_fmt"] = rng.choice([0, 1, 2, 2, 3])
        for s in range(min(values.get("nseg_m1", 0) + 1, 3)):
            values[f"seg{s}_rotary"] = 0
    name = rng.choice(["out_pitch_k", "out_pitch_g"])
    values[name] = rng.choice(tile_sizes(block, values.get("m", values.get("rows", block)))
                              + [0])
    return f"combine={values['combine']},comb_fp8={values['comb_fp8']},{name}={values[name]}"


def edge_overlap(rng, opcode, values, block):
    """TMU destination next to the source range, or just meeting it."""
    if values.get("kind") not in (0, 2):
        return None
    far = dict(values, dst_base=FAR)
    found = ranges(opcode, far, block)
    if found is None:
        return None
    (src_lo, src_hi), (dst_lo, dst_hi) = found[0], found[-1]
    dst_lo -= FAR
    dst_hi -= FAR
    if rng.random() < 0.5:
        target = src_hi + 1 - dst_lo - rng.choice([0, 1])
    else:
        target = src_lo - 1 - dst_hi + rng.choice([0, 1])
    if not fits(opcode, "dst_base", target):
        return None
    values["dst_base"] = target
    return f"dst_base=overlap{target}"


def edge_table_load(rng, opcode, values, block):
    values["table_load"] = 1
    values["func"] = rng.randrange(8)
    values["core"] = rng.randint(0, 1)
    values["out_fmt"] = rng.choice([2, 2, 0, 1, 3])
    values["in_base"] = rng.choice([0, rng.randrange(1 << 16)])
    return f"table_load,func={values['func']}"


EDGES = {
    OP_JOB: [edge_size, edge_code],
    OP_FENCE: [edge_code],
    OP_SYNC: [edge_code],
    OP_DMA: [edge_reach, edge_reach, edge_size, edge_code],
    OP_TMATMUL: [edge_reach, edge_reach, edge_pitch, edge_pitch, edge_size, edge_code,
                 edge_code, edge_vector_arg, edge_segments, edge_rotary, edge_combine],
    OP_POST: [edge_reach, edge_reach, edge_pitch, edge_size, edge_code, edge_code,
              edge_vector_arg, edge_combine, edge_table_load],
    OP_REDUCE: [edge_reach, edge_reach, edge_pitch, edge_size, edge_code, edge_code],
    OP_TMU: [edge_reach, edge_reach, edge_size, edge_code, edge_overlap, edge_overlap],
}


def reserved_bit(rng, opcode):
    """A command word with one bit set outside every field of the class."""
    used = [0] * 16
    used[0] = 0xFF
    for _, dword, lsb, width in FIELDS[opcode]:
        used[dword] |= ((1 << width) - 1) << lsb
    free = [(d, b) for d in range(16) for b in range(32) if not used[d] >> b & 1]
    return rng.choice(free) if free else None


# ----------------------------------------------------------------------------
# Cases
# ----------------------------------------------------------------------------

def random_case(rng, opcode, block):
    if opcode == OP_INVALID:
        code = rng.choice([0x00, 0x09, 0x0A, 0x0F, 0x10, 0x83, 0xFF, rng.randrange(9, 256)])
        cmd = bytes([code]) + bytes(rng.randrange(256) if rng.random() < 0.5 else 0
                                    for _ in range(63))
        return f"invalid:{code:#04x}", cmd

    start = STARTS.get(opcode)
    values = start(rng, block) if start else start_simple(rng, opcode)
    values = place(rng, opcode, values, block)
    edges = []
    for _ in range(rng.choice([0, 1, 1, 2, 2, 3])):
        edge = rng.choice(EDGES[opcode])(rng, opcode, values, block)
        if edge:
            edges.append(edge)
    for name, value in list(values.items()):
        values[name] = value & ((1 << width_of(opcode, name)) - 1)
    cmd = write_fields(opcode, values)
    if rng.random() < 0.06:
        spot = reserved_bit(rng, opcode)
        if spot:
            dword, bit = spot
            cmd = set_bits(cmd, dword, bit, 1, 1)
            edges.append(f"reserved=dw{dword}[{bit}]")
    return f"{CLASS_NAMES[opcode]}:{'+'.join(edges) or 'plain'}", cmd


def write_cases(out, block, count, seed):
    rng = random.Random(f"{seed}-{block}")
    cases = []
    for opcode in CLASSES:
        for _ in range(count * WEIGHT.get(opcode, 1)):
            cases.append(random_case(rng, opcode, block))
    rng.shuffle(cases)
    words, lines = [], []
    tally = collections.Counter()
    for index, (name, cmd) in enumerate(cases):
        result = decode(cmd, block)
        words += [get_bits(cmd, dword, 0, 32) for dword in range(16)]
        words += [STATUS_CODE[result.status],
                  result.reads & 0xFFFFFFFF, result.reads >> 32,
                  result.writes & 0xFFFFFFFF, result.writes >> 32]
        reason = result.reason.replace(" ", "_") or "-"
        lines.append(f"{index} {name} {result.status} {reason}")
        tally[(CLASS_NAMES.get(cmd[0], "invalid"), result.status)] += 1
    with open(os.path.join(out, f"cases_{block}.hex"), "w") as f:
        f.write(f"{len(cases):08x}\n")
        f.writelines(f"{w:08x}\n" for w in words)
        f.write(f"{len(cases):08x}\n")
    with open(os.path.join(out, f"cases_{block}.txt"), "w") as f:
        f.writelines(line + "\n" for line in lines)
    return len(cases), tally


# ----------------------------------------------------------------------------
# Comparison
# ----------------------------------------------------------------------------

# Differences listed in doc/known_issues.rst, section 5
KNOWN = {}


def classify(cmd, block, status, reason, seen):
    """Class of a command on which the decoder and the model differ."""
    opname = CLASS_NAMES.get(cmd[0], "invalid")
    malformed, unsupported, reads, writes = seen[:4]
    if (status == MALFORMED) != bool(malformed):
        side = ("model rejects, decoder accepts" if status == MALFORMED
                else "model accepts, decoder rejects")
    elif (status == UNSUPPORTED) != bool(unsupported):
        side = "unsupported differs"
    elif status == OK:
        side = "region sets differ"
    else:
        return None
    for name, explains in KNOWN.items():
        if explains(cmd, block, seen):
            return f"{side}: {name}", True
    detail = reason_key(reason) if status == MALFORMED else ""
    return f"{side}: {opname} {detail}".rstrip(), False


def reason_key(reason):
    return re.sub(r"0x[0-9a-f]+", "X", reason.replace("_", " "))


def nonzero_fields(cmd):
    if cmd[0] not in FIELDS:
        return {"opcode": cmd[0]}
    return {name: value for name, value in read_fields(cmd).items() if value}


def compare(out, block):
    hex_path = os.path.join(out, f"cases_{block}.hex")
    with open(hex_path) as f:
        words = [int(line, 16) for line in f]
    count = words[0]
    if len(words) != 2 + 21 * count or words[-1] != count:
        raise SystemExit(f"probe: {hex_path} does not hold {count} cases")
    with open(os.path.join(out, f"cases_{block}.txt")) as f:
        names = [line.split() for line in f]
    verdict_path = os.path.join(out, f"verdicts_{block}.txt")
    seen = {}
    with open(verdict_path) as f:
        for line in f:
            index, malformed, unsupported, reads, writes, reference = line.split()
            seen[int(index)] = (int(malformed), int(unsupported), int(reads, 16),
                                int(writes, 16), int(reference))
    if sorted(seen) != list(range(count)):
        raise SystemExit(f"probe: {verdict_path} holds {len(seen)} of {count} verdicts")

    classes = collections.defaultdict(list)
    reference_diffs = collections.Counter()
    for index in range(count):
        at = 1 + 21 * index
        cmd = b"".join(w.to_bytes(4, "little") for w in words[at:at + 16])
        status = {0: OK, 1: MALFORMED, 2: UNSUPPORTED}[words[at + 16]]
        reads = words[at + 17] | words[at + 18] << 32
        writes = words[at + 19] | words[at + 20] << 32
        malformed, unsupported, seen_reads, seen_writes, reference = seen[index]
        _, name, _, reason = names[index]
        if (status == MALFORMED) != bool(reference):
            reference_diffs[CLASS_NAMES.get(cmd[0], "invalid")] += 1
        decoded = decode(cmd, block)
        if (reads, writes) != (decoded.reads, decoded.writes) or status != decoded.status:
            raise SystemExit(f"probe: case {index} of {hex_path} is not the model's verdict")
        verdict = (malformed, unsupported, seen_reads, seen_writes)
        if (status == MALFORMED) == bool(malformed) and (status == UNSUPPORTED) == bool(
                unsupported) and (status != OK or (reads, writes) == (seen_reads, seen_writes)):
            continue
        key, known = classify(cmd, block, status, reason, verdict)
        classes[key].append((len(nonzero_fields(cmd)), index, name, cmd, status, reason,
                             malformed, (reads, writes, seen_reads, seen_writes), known))
    return count, classes, reference_diffs


def report(out):
    new = 0
    for block in SIZES:
        count, classes, reference_diffs = compare(out, block)
        print(f"probe: BLOCK = {block}, {count} commands, "
              f"{sum(len(c) for c in classes.values())} differences in {len(classes)} classes")
        for key in sorted(classes):
            found = sorted(classes[key], key=lambda c: (c[0], c[1]))
            _, index, name, cmd, status, reason, malformed, regions, known = found[0]
            new += not known
            print(f"  {'known' if known else 'NEW'}  {key}: {len(found)} commands")
            print(f"    smallest: case {index} {name}")
            print(f"    fields: {nonzero_fields(cmd)}")
            print(f"    model {status} {reason}, decoder malformed {malformed}")
            if key.startswith("region"):
                print("    regions rd %09x wr %09x, decoder rd %09x wr %09x" % regions)
        if reference_diffs:
            print(f"  testbench reference checks differ from the model on "
                  f"{dict(reference_diffs)}")
    return new


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    parser.add_argument("--count", type=int, default=4000,
                        help="commands per class, three times that for TMATMUL, twice for POST")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--compare", action="store_true",
                        help="read verdicts_<BLOCK>.txt and sort the differences")
    args = parser.parse_args()
    if args.compare:
        new = report(args.out)
        print("probe: " + (f"FAIL, {new} classes of difference not in the known issues"
                           if new else "no difference besides the known ones"))
        sys.exit(1 if new else 0)
    os.makedirs(args.out, exist_ok=True)
    for block in SIZES:
        total, tally = write_cases(args.out, block, args.count, args.seed)
        summary = ", ".join(f"{op} {tally[(op, OK)]}/{tally[(op, MALFORMED)]}"
                            for op in list(CLASS_NAMES.values()) + ["invalid"])
        print(f"probe: {total} commands at BLOCK = {block} (well formed/malformed: {summary})")


if __name__ == "__main__":
    main()
