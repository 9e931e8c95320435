# ============================================================================
# tmu.py  Tensor unit: row copy, zero fill and V append
# ============================================================================

from .formats import fp8_to_fi32, mx_to_fi32, requant_block, requant_fp8_block, sign_extend

COPY = 0
ZERO_FILL = 1
V_APPEND = 2

EMPTY_EXP = 0x80


# ----------------------------------------------------------------------------
# Byte and element access
# ----------------------------------------------------------------------------

def get_byte(word, index):
    return (word >> (8 * index)) & 0xFF


def put_byte(word, index, value):
    return (word & ~(0xFF << (8 * index))) | ((value & 0xFF) << (8 * index))


def row_elements(word, block, fp8=False):
    if fp8:
        return [(word >> (8 * i)) & 0xFF for i in range(block)]
    return [sign_extend(word >> (8 * i), 8) for i in range(block)]


def to_fi32(element, exp, fp8):
    return fp8_to_fi32(element, exp) if fp8 else mx_to_fi32(element, exp)


def pack_row(elements):
    word = 0
    for i, m in enumerate(elements):
        word |= (m & 0xFF) << (8 * i)
    return word


# ----------------------------------------------------------------------------
# One move
# ----------------------------------------------------------------------------

def copy_rows(image, src, dst, src_row, dst_row, rows, block):
    src_exps = image[src]
    if rows == block:
        exps = src_exps
    else:
        # Bytes of rows outside the move keep the destination's value
        exps = image[dst]
        for r in range(rows):
            exps = put_byte(exps, dst_row + r, get_byte(src_exps, src_row + r))
    for r in range(rows):
        image[dst + 1 + dst_row + r] = image[src + 1 + src_row + r]
    image[dst] = exps


def zero_rows(image, dst, dst_row, rows, block):
    exps = 0 if rows == block else image[dst]
    for r in range(rows):
        exps = put_byte(exps, dst_row + r, EMPTY_EXP)
        image[dst + 1 + dst_row + r] = 0
    image[dst] = exps


def append_value(image, src, dst, src_row, position, rows, block, src_fp8=False,
                 dst_fp8=False):
    new_exp = sign_extend(get_byte(image[src], src_row), 8)
    new_values = row_elements(image[src + 1 + src_row], block, src_fp8)
    requant = requant_fp8_block if dst_fp8 else requant_block
    exps = image[dst]
    for c in range(rows):
        old_exp = sign_extend(get_byte(exps, c), 8)
        values = [to_fi32(m, old_exp, dst_fp8)
                  for m in row_elements(image[dst + 1 + c], block, dst_fp8)]
        values[position] = to_fi32(new_values[c], new_exp, src_fp8)
        exp, elements = requant(values)
        image[dst + 1 + c] = pack_row(elements)
        exps = put_byte(exps, c, exp)
    image[dst] = exps


# ----------------------------------------------------------------------------
# TMU command
# ----------------------------------------------------------------------------

def tmu(image, v, block):
    """Runs a decoded TMU command on a word image, moves in command order."""
    for c2 in range(v["count2"]):
        for c1 in range(v["count1"]):
            src = v["src_base"] + c1 * v["src_stride1"] + c2 * v["src_stride2"]
            dst = v["dst_base"] + c1 * v["dst_stride1"] + c2 * v["dst_stride2"]
            if v["kind"] == COPY:
                copy_rows(image, src, dst, v["src_row"], v["dst_row"], v["rows"], block)
            elif v["kind"] == ZERO_FILL:
                zero_rows(image, dst, v["dst_row"], v["rows"], block)
            elif v["kind"] == V_APPEND:
                append_value(image, src, dst, v["src_row"], v["dst_row"], v["rows"], block,
                             bool(v.get("src_fp8")), bool(v.get("dst_fp8")))
            else:
                raise ValueError(f"reserved TMU kind {v['kind']}")
