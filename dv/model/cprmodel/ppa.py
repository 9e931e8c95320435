# ============================================================================
# ppa.py  Post-processing stages, partial-sum and causal inits, POST
# ============================================================================

from dataclasses import dataclass

from .formats import (FI32_MASK, FI32_ZERO, fi32_round, fi32_unpack, fp8_to_fi32,
                      mx_to_fi32, sign_extend)
from .lut import lut_eval, table_words, unpack_items, words_to_items
from .tmatmul import (MXFP8, MXINT8, OUT_FI32, OUT_NONE, array_operand, fi32_lanes,
                      fi32_tile, group_rows, groups, matmul_fi32, mx_out_tile,
                      operand_format, read_mx_tensor, tile_base, unpack_fi32_tile)

MODE_OFF = 0
MODE_ALONG_N = 1
MODE_ALONG_M = 2
MODE_IMMEDIATE = 3

COMBINE_NONE = 0
COMBINE_MULTIPLY = 1
COMBINE_ADD = 2

INIT_ZERO = 0
INIT_CAUSAL = 1
INIT_PARTIAL = 2


# ----------------------------------------------------------------------------
# Exact stage arithmetic, each result rounded once
# ----------------------------------------------------------------------------

def exact_sum(terms):
    """Rounds the exact sum of terms (num, exp2)."""
    terms = [(num, exp) for num, exp in terms if num]
    if not terms:
        return FI32_ZERO
    base = min(exp for _, exp in terms)
    return fi32_round(sum(num << (exp - base) for num, exp in terms), base)


def bias_stage(v, b, negate):
    if v == FI32_MASK or b == FI32_MASK:
        return FI32_MASK
    frac_v, exp_v = fi32_unpack(v)
    frac_b, exp_b = fi32_unpack(b)
    return exact_sum([(frac_v, exp_v), (-frac_b if negate else frac_b, exp_b)])


def scale_stage(v, s):
    if v == FI32_MASK or s == FI32_MASK:
        return FI32_MASK
    frac_v, exp_v = fi32_unpack(v)
    frac_s, exp_s = fi32_unpack(s)
    return fi32_round(frac_v * frac_s, exp_v + exp_s)


def rotary_stage(x, y, cos, sin):
    """x c - y s and x s + y c, with c and s given as (element, exponent)."""
    if x == FI32_MASK or y == FI32_MASK:
        return x, y
    fx, ex = fi32_unpack(x)
    fy, ey = fi32_unpack(y)
    (mc, ec), (ms, es) = cos, sin
    first = exact_sum([(fx * mc, ex + ec), (-fy * ms, ey + es)])
    second = exact_sum([(fx * ms, ex + es), (fy * mc, ey + ec)])
    return first, second


def combine_stage(v, kind, element, exponent):
    if kind == COMBINE_NONE or v == FI32_MASK:
        return v
    frac, exp = fi32_unpack(v)
    if kind == COMBINE_MULTIPLY:
        return fi32_round(frac * element, exp + exponent)
    return exact_sum([(frac, exp), (element, exponent)])


# ----------------------------------------------------------------------------
# Operands in the gbuf
# ----------------------------------------------------------------------------

def read_fi32_vector(image, base, index, block):
    lanes = fi32_lanes(block)
    return (image[base + index // lanes] >> (32 * (index % lanes))) & 0xFFFFFFFF


def operand(image, mode, arg, n_index, m_index, block):
    if mode == MODE_IMMEDIATE:
        return arg & 0xFFFFFFFF
    index = n_index if mode == MODE_ALONG_N else m_index
    return read_fi32_vector(image, arg & 0xFFFF, index, block)


def read_table_element(image, base, pitch_g, row, column, block):
    """Element and exponent of a full-tile MXINT8 table (cos and sin)."""
    tile = base + (row // block) * pitch_g + (column // block) * (block + 1)
    exp = sign_extend(image[tile] >> (8 * (row % block)), 8)
    elem = sign_extend(image[tile + 1 + row % block] >> (8 * (column % block)), 8)
    return elem, exp


@dataclass
class PpaControls:
    bias_mode: int = MODE_OFF
    bias_negate: int = 0
    bias_arg: int = 0
    scale_mode: int = MODE_OFF
    scale_arg: int = 0
    combine: int = COMBINE_NONE
    aux_a: int = 0
    aux_b: int = 0
    func: int = 0

    @classmethod
    def from_values(cls, values):
        return cls(**{name: values.get(name, 0) for name in cls.__dataclass_fields__})


def run_stages(image, values, m_coords, n_coords, ppa, block, combine_tensor=None,
               rotary=None, tables=None):
    """Runs bias, rescale, rotary, function and combine on values[m][n] in place.

    m_coords and n_coords give the M and N coordinates of the rows and
    columns. combine_tensor(m, n) returns the combine element and exponent.
    rotary is (first_row, pitch_g) of the cos and sin tables, whose columns
    are the grid's own columns. tables holds the loaded function tables.
    """
    if ppa.func and (tables is None or ppa.func not in tables):
        raise KeyError(f"function {ppa.func} used before its table was loaded")
    for r, m in enumerate(m_coords):
        row = values[r]
        for c, n in enumerate(n_coords):
            v = row[c]
            if ppa.bias_mode:
                v = bias_stage(v, operand(image, ppa.bias_mode, ppa.bias_arg, n, m, block),
                               ppa.bias_negate)
            if ppa.scale_mode:
                v = scale_stage(v, operand(image, ppa.scale_mode, ppa.scale_arg, n, m, block))
            row[c] = v

        if rotary is not None:
            first_row, pitch_g = rotary
            if len(n_coords) % 2:
                raise ValueError("rotary needs an even number of columns")
            for c in range(0, len(n_coords), 2):
                cos = read_table_element(image, ppa.aux_a, pitch_g, first_row + r, c, block)
                sin = read_table_element(image, ppa.aux_b, pitch_g, first_row + r, c, block)
                row[c], row[c + 1] = rotary_stage(row[c], row[c + 1], cos, sin)

        if ppa.func:
            for c in range(len(n_coords)):
                row[c] = lut_eval(ppa.func, row[c], tables)

        if ppa.combine:
            for c, n in enumerate(n_coords):
                element, exponent = combine_tensor(r, c)
                row[c] = combine_stage(row[c], ppa.combine, element, exponent)
    return values


# ----------------------------------------------------------------------------
# Output tiles of a grid in stored orientation
# ----------------------------------------------------------------------------

def write_tiles(image, stored, base, pitch_k, pitch_g, out_fmt, out_masked, block):
    """Writes stored[row][column] as tiles: rows in groups, columns in blocks."""
    if out_fmt == OUT_NONE:
        return
    nrows, ncols = len(stored), len(stored[0])
    for g in range(groups(nrows, block)):
        nr = group_rows(nrows, g, block)
        for k in range(groups(ncols, block)):
            nl = group_rows(ncols, k, block)
            rows = [stored[g * block + r][k * block:k * block + nl] for r in range(nr)]
            addr = tile_base(base, pitch_k, pitch_g, g, k)
            if out_fmt == OUT_FI32:
                words = fi32_tile(rows, block)
            else:
                words = mx_out_tile(out_fmt, rows, bool(out_masked), block)
            for offset, word in enumerate(words):
                image[addr + offset] = word


def read_fi32_tiles(image, base, pitch_k, pitch_g, nrows, ncols, block):
    """Reads an FI32 tensor of nrows x ncols values stored as tiles."""
    out = [[None] * ncols for _ in range(nrows)]
    for g in range(groups(nrows, block)):
        nr = group_rows(nrows, g, block)
        for k in range(groups(ncols, block)):
            addr = tile_base(base, pitch_k, pitch_g, g, k)
            rows = unpack_fi32_tile([image[addr + w] for w in range(4 * nr)], nr, block)
            for r in range(nr):
                for i in range(min(block, ncols - k * block)):
                    out[g * block + r][k * block + i] = rows[r][i]
    return out


def read_mx_grid(image, base, pitch_k, pitch_g, nrows, ncols, block, fmt=MXINT8):
    """(element, exponent) grid of an MXINT8 or MXFP8 tensor stored as tiles."""
    elems, exps = read_mx_tensor(image, base, pitch_k, pitch_g, fmt, nrows,
                                 groups(ncols, block), block)
    return [[(elems[r][c // block][c % block], exps[r][c // block]) for c in range(ncols)]
            for r in range(nrows)]


def grid_to_fi32(grid, fmt, masked):
    convert = fp8_to_fi32 if fmt == MXFP8 else mx_to_fi32
    return [[convert(m, e, masked) for m, e in row] for row in grid]


def read_combine(image, v, nrows, ncols, block):
    """Combine tensor as (fraction, exponent) of its unmasked FI32 conversions."""
    if not v.get("comb_fp8"):
        return read_mx_grid(image, v["aux_a"], v["out_pitch_k"], v["out_pitch_g"],
                            nrows, ncols, block)
    grid = read_mx_grid(image, v["aux_a"], v["out_pitch_k"], v["out_pitch_g"],
                        nrows, ncols, block, MXFP8)
    return [[fi32_unpack(fp8_to_fi32(code, x)) for code, x in row] for row in grid]


def transpose(grid):
    return [list(col) for col in zip(*grid)]


# ----------------------------------------------------------------------------
# POST
# ----------------------------------------------------------------------------

def post(image, v, block, tables=None):
    """Runs a POST command (decoded field values) on a word image."""
    if v["table_load"]:
        raise ValueError("a table load is run by load_table")
    rows, ncols = v["rows"], v["blocks"] * block
    if v["in_fi32"]:
        values = read_fi32_tiles(image, v["in_base"], v["in_pitch_k"], v["in_pitch_g"],
                                 rows, ncols, block)
    else:
        fmt = MXFP8 if v.get("in_fp8") else MXINT8
        grid = read_mx_grid(image, v["in_base"], v["in_pitch_k"], v["in_pitch_g"],
                            rows, ncols, block, fmt)
        values = grid_to_fi32(grid, fmt, bool(v["in_masked"]))

    ppa = PpaControls.from_values(v)
    combine_tensor = None
    if ppa.combine:
        table = read_combine(image, v, rows, ncols, block)
        combine_tensor = lambda r, c: table[r][c]
    run_stages(image, values, range(rows), range(ncols), ppa, block, combine_tensor,
               tables=tables)
    write_tiles(image, values, v["out_base"], v["out_pitch_k"], v["out_pitch_g"],
                v["out_fmt"], v["out_masked"], block)
    return values


def load_table(image, v, block):
    """Table of func read from in_base by a POST with table_load (5.10.5)."""
    words = [image[v["in_base"] + w] for w in range(table_words(v["func"], block))]
    return unpack_items(v["func"], words_to_items(words, v["func"], block))


# ----------------------------------------------------------------------------
# TMATMUL with inits, segments and post-processing
# ----------------------------------------------------------------------------

def causal_init(m, n, query, key):
    return [[FI32_MASK if key + c > query + r else FI32_ZERO for c in range(n)]
            for r in range(m)]


def segment_count(v):
    return v["nseg_m1"] + 1


def tmatmul_command(image, v, block, tables=None):
    """Runs a TMATMUL command (decoded field values); returns OUT per segment."""
    m, k = v["m"], v["k"]
    in0_fmt = operand_format(v.get("in0_fp", 0), v["in0_fmt"])
    in1_fmt = operand_format(v.get("in1_fp", 0), v["in1_fmt"])
    a, ea = array_operand(in0_fmt, *read_mx_tensor(image, v["in0_base"], v["in0_pitch_k"],
                                                   v["in0_pitch_g"], in0_fmt, m, k, block))
    ppa = PpaControls.from_values(v)
    results = []
    n_offset = 0
    for s in range(segment_count(v)):
        n, in0_stat = v[f"seg{s}_n"], v[f"seg{s}_in0_stat"]
        b, eb = array_operand(in1_fmt, *read_mx_tensor(image, v[f"seg{s}_in1_base"],
                                                       v["in1_pitch_k"], v["in1_pitch_g"],
                                                       in1_fmt, n, k, block))
        stored_shape = (n, m) if in0_stat else (m, n)
        orient = transpose if in0_stat else (lambda grid: grid)

        if v["init"] == INIT_CAUSAL:
            init = causal_init(m, n, v["init_a"], v["init_b"])
        elif v["init"] == INIT_PARTIAL:
            init = orient(read_fi32_tiles(image, v["init_base"], v["init_a"], v["init_b"],
                                          *stored_shape, block))
        else:
            init = None
        out = matmul_fi32(a, ea, b, eb, init)

        combine_tensor = None
        if ppa.combine:
            table = orient(read_combine(image, v, *stored_shape, block))
            combine_tensor = lambda r, c, table=table: table[r][c]
        rotary = (v["init_a"], v["init_b"]) if v[f"seg{s}_rotary"] else None
        run_stages(image, out, range(m), range(n_offset, n_offset + n), ppa, block,
                   combine_tensor, rotary, tables)

        write_tiles(image, orient(out), v[f"seg{s}_out_base"], v["out_pitch_k"],
                    v["out_pitch_g"], v["out_fmt"], v["out_masked"], block)
        results.append(out)
        n_offset += n
    return results
