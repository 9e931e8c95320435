# ============================================================================
# tmatmul.py  Tile layouts and the TMATMUL operation
# ============================================================================

from dataclasses import dataclass, fields

import numpy as np

from .formats import (FI32_ZERO, acc_step, fp4_grid_block, fp8_grid_block, requant_block,
                      requant_fp8_block, sign_extend)

MXINT8 = 0
MXINT4 = 1
MXFP8 = 2
MXFP4 = 3

WIDE_FORMATS = (MXINT8, MXFP8)
FLOAT_FORMATS = (MXFP8, MXFP4)

OUT_MXINT8 = 0
OUT_FI32 = 1
OUT_NONE = 2
OUT_MXFP8 = 3


# ----------------------------------------------------------------------------
# Tile geometry
# ----------------------------------------------------------------------------

def ceil_div(a, b):
    return -(-a // b)


def groups(rows, block):
    return ceil_div(rows, block)


def group_rows(rows, group, block):
    return min(block, rows - group * block)


def operand_format(fp, width):
    """Format of a TMATMUL operand from its fp and width fields."""
    return 2 * fp + width


def mx_tile_words(fmt, rows):
    return 1 + (rows if fmt in WIDE_FORMATS else ceil_div(rows, 2))


def fi32_tile_words(rows):
    return 4 * rows


def fi32_lanes(block):
    return block // 4


# ----------------------------------------------------------------------------
# Tile packing
# ----------------------------------------------------------------------------

def pack_exponents(exps, block):
    word = 0
    for r in range(block):
        byte = exps[r] & 0xFF if r < len(exps) else 0x80
        word |= byte << (8 * r)
    return word


def pack_int8_row(elems):
    word = 0
    for i, m in enumerate(elems):
        word |= (m & 0xFF) << (8 * i)
    return word


def pack_int4_pair(low_row, high_row, block):
    word = 0
    for i, m in enumerate(low_row):
        word |= (m & 0xF) << (4 * i)
    if high_row is not None:
        for i, m in enumerate(high_row):
            word |= (m & 0xF) << (4 * block + 4 * i)
    return word


def mx_tile(fmt, rows, exps, block):
    """Words of one MX tile: rows is R lists of BLOCK elements."""
    words = [pack_exponents(exps, block)]
    if fmt in WIDE_FORMATS:
        words += [pack_int8_row(row) for row in rows]
    else:
        for j in range(0, len(rows), 2):
            high = rows[j + 1] if j + 1 < len(rows) else None
            words.append(pack_int4_pair(rows[j], high, block))
    return words


def unpack_mx_tile(fmt, words, nrows, block):
    """Inverse of mx_tile, reading only the words of valid rows.

    Integer elements are signed, floating-point elements their codes.
    """
    exps = [sign_extend(words[0] >> (8 * r), 8) for r in range(nrows)]
    width = 8 if fmt in WIDE_FORMATS else 4
    extend = (lambda code: code) if fmt in FLOAT_FORMATS else \
        (lambda code: sign_extend(code, width))
    rows = []
    for r in range(nrows):
        if width == 8:
            word = words[1 + r]
        else:
            word = words[1 + r // 2] >> (4 * block * (r % 2))
        rows.append([extend((word >> (width * i)) & ((1 << width) - 1)) for i in range(block)])
    return rows, exps


def fi32_tile(rows, block):
    """Words of one FI32 tile: rows is R lists of up to BLOCK FI32 words."""
    lanes = fi32_lanes(block)
    words = []
    for row in rows:
        padded = list(row) + [FI32_ZERO] * (block - len(row))
        for w in range(4):
            word = 0
            for lane in range(lanes):
                word |= padded[w * lanes + lane] << (32 * lane)
            words.append(word)
    return words


def unpack_fi32_tile(words, nrows, block):
    lanes = fi32_lanes(block)
    rows = []
    for r in range(nrows):
        row = []
        for i in range(block):
            word = words[4 * r + i // lanes]
            row.append((word >> (32 * (i % lanes))) & 0xFFFFFFFF)
        rows.append(row)
    return rows


# ----------------------------------------------------------------------------
# Tensors in a word image
# ----------------------------------------------------------------------------

def tile_base(base, pitch_k, pitch_g, g, k):
    return base + g * pitch_g + k * pitch_k


def write_mx_tensor(image, base, pitch_k, pitch_g, fmt, elems, exps, block):
    """Writes an MX tensor: elems[row][kblock][i], exps[row][kblock]."""
    nrows, kblocks = len(elems), len(elems[0])
    for g in range(groups(nrows, block)):
        r0, nr = g * block, group_rows(nrows, g, block)
        for k in range(kblocks):
            rows = [elems[r0 + r][k] for r in range(nr)]
            row_exps = [exps[r0 + r][k] for r in range(nr)]
            addr = tile_base(base, pitch_k, pitch_g, g, k)
            for offset, word in enumerate(mx_tile(fmt, rows, row_exps, block)):
                image[addr + offset] = word


def read_mx_tensor(image, base, pitch_k, pitch_g, fmt, nrows, kblocks, block):
    """Reads an MX tensor back; only words of valid rows are touched."""
    elems = [[None] * kblocks for _ in range(nrows)]
    exps = [[None] * kblocks for _ in range(nrows)]
    for g in range(groups(nrows, block)):
        r0, nr = g * block, group_rows(nrows, g, block)
        for k in range(kblocks):
            addr = tile_base(base, pitch_k, pitch_g, g, k)
            words = [image[addr + w] for w in range(mx_tile_words(fmt, nr))]
            rows, row_exps = unpack_mx_tile(fmt, words, nr, block)
            for r in range(nr):
                elems[r0 + r][k] = rows[r]
                exps[r0 + r][k] = row_exps[r]
    return elems, exps


# ----------------------------------------------------------------------------
# Matrix product
# ----------------------------------------------------------------------------

def array_operand(fmt, elems, exps):
    """Integer blocks and 9-bit exponents that enter the array.

    elems[row][kblock] and exps[row][kblock] as read; a floating-point
    block becomes its integer block with X plus the adjustment.
    """
    if fmt not in FLOAT_FORMATS:
        return elems, exps
    convert = fp8_grid_block if fmt == MXFP8 else fp4_grid_block
    out_elems, out_exps = [], []
    for row, row_exps in zip(elems, exps):
        pairs = [convert(block) for block in row]
        out_elems.append([ints for ints, _ in pairs])
        out_exps.append([x + adjust for (_, adjust), x in zip(pairs, row_exps)])
    return out_elems, out_exps


def requant_row(out_fmt, values, masked, block):
    """Output block of a row of up to BLOCK FI32 values, padded with zero."""
    padded = list(values) + [FI32_ZERO] * (block - len(values))
    if out_fmt == OUT_MXFP8:
        return requant_fp8_block(padded)
    return requant_block(padded, masked)


def mx_out_tile(out_fmt, rows, masked, block):
    """Words of an MXINT8 or MXFP8 output tile of FI32 rows."""
    exps, elems = [], []
    for row in rows:
        exp, q = requant_row(out_fmt, row, masked, block)
        exps.append(exp)
        elems.append(q)
    return mx_tile(MXINT8, elems, exps, block)


def block_dot(a, b):
    return int(np.dot(np.asarray(a, dtype=np.int64), np.asarray(b, dtype=np.int64)))


def matmul_fi32(in0_elems, in0_exps, in1_elems, in1_exps, init=None):
    """OUT[m][n] as FI32 words, K blocks accumulated in order.

    Without init the accumulator starts as zero, else as init[m][n].
    """
    a = np.asarray(in0_elems, dtype=np.int64)
    b = np.asarray(in1_elems, dtype=np.int64)
    sums = np.einsum("mki,nki->mnk", a, b)
    ea = np.asarray(in0_exps, dtype=np.int64)
    eb = np.asarray(in1_exps, dtype=np.int64)
    nrows_m, kblocks = ea.shape
    nrows_n = eb.shape[0]
    out = [[FI32_ZERO] * nrows_n for _ in range(nrows_m)]
    for m in range(nrows_m):
        for n in range(nrows_n):
            acc = FI32_ZERO if init is None else init[m][n]
            for k in range(kblocks):
                acc = acc_step(acc, int(sums[m, n, k]), int(ea[m, k] + eb[n, k]),
                               init is None and k == 0)
            out[m][n] = acc
    return out


# ----------------------------------------------------------------------------
# TMATMUL command
# ----------------------------------------------------------------------------

@dataclass
class TmatmulFields:
    m: int
    n: int
    k: int
    in0_fmt: int = MXINT8
    in1_fmt: int = MXINT8
    out_fmt: int = OUT_MXINT8
    out_masked: int = 0
    in0_stat: int = 0
    in0_base: int = 0
    in0_pitch_k: int = 0
    in0_pitch_g: int = 0
    in1_base: int = 0
    in1_pitch_k: int = 0
    in1_pitch_g: int = 0
    out_base: int = 0
    out_pitch_k: int = 0
    out_pitch_g: int = 0


def as_fields(cmd):
    if isinstance(cmd, TmatmulFields):
        return cmd
    names = {f.name for f in fields(TmatmulFields)}
    return TmatmulFields(**{key: cmd[key] for key in names if key in cmd})


def output_tiles(cmd, out, block):
    """Yields (word address, words) of every output tile, OUT given M x N."""
    if cmd.in0_stat:
        streamed, stationary = cmd.n, cmd.m
        value = lambda s, t: out[t][s]
    else:
        streamed, stationary = cmd.m, cmd.n
        value = lambda s, t: out[s][t]

    for i in range(groups(streamed, block)):
        nr = group_rows(streamed, i, block)
        for j in range(groups(stationary, block)):
            nl = group_rows(stationary, j, block)
            rows = [[value(i * block + r, j * block + c) for c in range(nl)]
                    for r in range(nr)]
            addr = tile_base(cmd.out_base, cmd.out_pitch_k, cmd.out_pitch_g, i, j)
            if cmd.out_fmt == OUT_FI32:
                yield addr, fi32_tile(rows, block)
            else:
                yield addr, mx_out_tile(cmd.out_fmt, rows, bool(cmd.out_masked), block)


def tmatmul(image, cmd, block):
    """Runs one segment of TMATMUL on a word image; returns OUT (M x N FI32)."""
    cmd = as_fields(cmd)
    a, ea = read_mx_tensor(image, cmd.in0_base, cmd.in0_pitch_k, cmd.in0_pitch_g,
                           cmd.in0_fmt, cmd.m, cmd.k, block)
    b, eb = read_mx_tensor(image, cmd.in1_base, cmd.in1_pitch_k, cmd.in1_pitch_g,
                           cmd.in1_fmt, cmd.n, cmd.k, block)
    out = matmul_fi32(*array_operand(cmd.in0_fmt, a, ea), *array_operand(cmd.in1_fmt, b, eb))
    if cmd.out_fmt != OUT_NONE:
        for addr, words in output_tiles(cmd, out, block):
            for offset, word in enumerate(words):
                image[addr + offset] = word
    return out
