# ============================================================================
# red.py  REDUCE: row maximum, sum and sum of squares
# ============================================================================

from .formats import (E4M3_MASK, E4M3_STEP, FI32_MASK, FI32_ZERO, e4m3_units, fi32_round,
                      fi32_unpack, fp8_grid_block)
from .ppa import read_fi32_tiles, read_mx_grid
from .tmatmul import MXFP8, MXINT8, ceil_div, fi32_lanes

KIND_MAX = 0
KIND_SUM = 1
KIND_SUMSQ = 2


# ----------------------------------------------------------------------------
# One row
# ----------------------------------------------------------------------------

def row_max(values):
    """Largest of the exact values (num, exp2), or the mask code for none."""
    best = None
    for num, exp in values:
        if best is None:
            best = (num, exp)
            continue
        base = min(exp, best[1])
        if num << (exp - base) > best[0] << (best[1] - base):
            best = (num, exp)
    if best is None:
        return FI32_MASK
    return fi32_round(*best)


def add_block(running, num, exp):
    """round(v + num x 2^exp) for the running FI32 value v."""
    frac, run_exp = fi32_unpack(running)
    if frac == 0:
        return fi32_round(num, exp)
    base = min(run_exp, exp)
    return fi32_round((frac << (run_exp - base)) + (num << (exp - base)), base)


def row_sum(blocks, squares):
    """blocks lists (elements left after masking, block exponent) in order."""
    running = FI32_ZERO
    for elems, exp in blocks:
        if squares:
            running = add_block(running, sum(m * m for m in elems), 2 * exp)
        else:
            running = add_block(running, sum(elems), exp)
    return running


# ----------------------------------------------------------------------------
# Command
# ----------------------------------------------------------------------------

def reduce_rows(image, v, block):
    """FI32 result of every row of a REDUCE (decoded field values)."""
    rows, ncols = v["rows"], v["blocks"] * block
    kind = v["kind"]
    if v["in_fi32"]:
        grid = read_fi32_tiles(image, v["in_base"], v["in_pitch_k"], v["in_pitch_g"],
                               rows, ncols, block)
        results = []
        for row in grid:
            live = [fi32_unpack(w) for w in row if w != FI32_MASK]
            results.append(row_max(live))
        return results

    fp8 = bool(v.get("in_fp8"))
    grid = read_mx_grid(image, v["in_base"], v["in_pitch_k"], v["in_pitch_g"],
                        rows, ncols, block, MXFP8 if fp8 else MXINT8)
    masked = bool(v["in_masked"])
    mask_code = E4M3_MASK if fp8 else -128
    results = []
    for row in grid:
        blocks, values = [], []
        for k in range(v["blocks"]):
            cells = row[k * block:(k + 1) * block]
            elems = [m for m, _ in cells if not (masked and m == mask_code)]
            exp = cells[0][1]
            if fp8:
                # Masked elements stay out of kmax as well as out of the sums
                values += [(e4m3_units(code), exp + E4M3_STEP) for code in elems]
                ints, adjust = fp8_grid_block(elems) if elems else ([], 0)
                blocks.append((ints, exp + adjust))
            else:
                values += [(m, exp) for m in elems]
                blocks.append((elems, exp))
        if kind == KIND_MAX:
            results.append(row_max(values))
        else:
            results.append(row_sum(blocks, kind == KIND_SUMSQ))
    return results


def reduce_command(image, v, block):
    """Runs a REDUCE and writes its vector, lanes past the last row zero."""
    results = reduce_rows(image, v, block)
    lanes = fi32_lanes(block)
    padded = results + [FI32_ZERO] * (-len(results) % lanes)
    for w in range(ceil_div(len(results), lanes)):
        word = 0
        for lane in range(lanes):
            word |= padded[w * lanes + lane] << (32 * lane)
        image[v["out_base"] + w] = word
    return results

