#!/usr/bin/env python3
# ============================================================================
# gen_cmd_cases.py  Decoder cases with the model's verdicts
# ============================================================================
"""Writes TMATMUL and DMA commands for the decoder testbench, each with the
verdict and region sets of the reference model (cprmodel.commands.decode).

The TMATMUL cases cover two pitch rules of the Interface Specification
(sections 4.2 and 5.6). The combine tensor takes the output pitches whether
or not the command writes an output. The rotary cos and sin tables take
init_b as their pitch_g, which must hold a full MXINT8 tile once the rows
init_a to init_a + m - 1 cross a row group. The DMA cases take rows of more
than 65,536 - BLOCK bytes, whose word count needs a seventeenth bit. Two
files are written for each build size (BLOCK of 32 and 8):

  cases_<B>.hex  32-bit words, one a line:
                   number of cases
                   per case:
                     16 command dwords
                     status: 0 well formed, 1 malformed, 2 unsupported
                     read regions bits 31:0, then bit 32 (table engine)
                     write regions bits 31:0, then bit 32
                   number of cases again
  cases_<B>.txt  one line a case: index, name, status and the model's reason
"""

import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from cprmodel.commands import (  # noqa: E402
    MALFORMED, OK, UNSUPPORTED, Build, decode, encode_dma, encode_tmatmul, get_bits)
from cprmodel.tmatmul import OUT_FI32, OUT_MXINT8, OUT_NONE  # noqa: E402

STATUS_CODE = {OK: 0, MALFORMED: 1, UNSUPPORTED: 2}
COMB_MULTIPLY, COMB_ADD = 1, 2


# ----------------------------------------------------------------------------
# Cases
# ----------------------------------------------------------------------------

def base_fields(block):
    """Two streamed and two stationary row groups, K of one block, a
    multiply combine and no output, every pitch at the MXINT8 tile."""
    gbuf = Build(block).gbuf_words
    tile = block + 1
    return dict(m=2 * block, k=1, out_fmt=OUT_NONE, combine=COMB_MULTIPLY,
                in0_base=0, in0_pitch_k=tile, in0_pitch_g=tile,
                in1_pitch_k=tile, in1_pitch_g=tile,
                out_pitch_k=tile, out_pitch_g=2 * tile,
                seg0_n=2 * block, seg0_in1_base=4 * tile, seg0_out_base=gbuf // 4,
                aux_a=gbuf // 2)


def build_cases(block):
    tile = block + 1
    fi32_tile = 4 * block
    cases = []

    def add(name, **changes):
        fields = base_fields(block)
        fields.update(changes)
        cases.append((name, encode_tmatmul(**fields)))

    # No output: the combine tensor alone uses the output pitches
    add("combine_out_none")
    add("combine_out_none_pitch_k_short", out_pitch_k=tile - 1)
    add("combine_out_none_pitch_g_short", out_pitch_g=tile - 1)
    add("combine_out_none_comb_fp8_pitch_k_short", combine=COMB_ADD, comb_fp8=1,
        out_pitch_k=tile - 1)

    # IN0 stationary: pitch_k holds a tile of the streamed rows only
    add("combine_out_none_in0_stat", combine=COMB_ADD, seg0_n=3, seg0_in0_stat=1,
        out_pitch_k=4, out_pitch_g=0)
    add("combine_out_none_in0_stat_pitch_k_short", combine=COMB_ADD, seg0_n=3,
        seg0_in0_stat=1, out_pitch_k=3, out_pitch_g=0)

    # Pitches that no tensor uses
    add("no_combine_out_none_zero_pitches", combine=0, out_pitch_k=0, out_pitch_g=0)
    add("combine_out_none_one_tile_zero_pitches", m=block, seg0_n=block, out_pitch_k=0,
        out_pitch_g=0)

    # A second segment that alone uses pitch_k
    second = dict(m=block, nseg_m1=1, seg0_n=block, seg1_n=2 * block,
                  seg1_in1_base=8 * tile, seg1_out_base=Build(block).gbuf_words // 4 + 4 * tile,
                  out_pitch_g=0)
    add("combine_out_none_second_segment", out_pitch_k=tile, **second)
    add("combine_out_none_second_segment_pitch_k_short", out_pitch_k=tile - 1, **second)

    # With an output, its own tile sets the pitches
    add("combine_out_mxint8", out_fmt=OUT_MXINT8)
    add("combine_out_fi32", out_fmt=OUT_FI32, out_pitch_k=fi32_tile, out_pitch_g=2 * fi32_tile)
    add("combine_out_fi32_pitch_k_mxint8_tile", out_fmt=OUT_FI32, out_pitch_g=2 * fi32_tile)

    # Rotary tables with init_b as their pitch_g
    gbuf = Build(block).gbuf_words
    rotary = dict(combine=0, out_fmt=OUT_MXINT8, seg0_rotary=1, aux_a=gbuf // 2,
                  aux_b=gbuf // 2 + gbuf // 8)
    add("rotary_pitch_g_tile", init_b=tile, **rotary)
    add("rotary_pitch_g_short", init_b=tile - 1, **rotary)
    add("rotary_offset_pitch_g_tile", m=block, init_a=block // 2, init_b=tile, **rotary)
    add("rotary_offset_pitch_g_short", m=block, init_a=block // 2, init_b=tile - 1, **rotary)
    add("rotary_last_row_pitch_g_short", m=2, init_a=2 * block - 1, init_b=1, **rotary)

    # Rows in one group leave init_b unused
    add("rotary_one_group_pitch_g_zero", m=block, init_a=block, init_b=0, **rotary)
    add("rotary_one_row_pitch_g_short", m=1, init_a=2 * block - 1, init_b=1, **rotary)

    # IN1 stationary over two segments, the second one rotary
    two = dict(rotary, seg0_rotary=0, seg1_rotary=1, nseg_m1=1, seg1_n=block,
               seg1_in1_base=8 * tile, seg1_out_base=gbuf // 4 + 4 * tile)
    add("rotary_second_segment_pitch_g_tile", init_b=tile, **two)
    add("rotary_second_segment_pitch_g_short", init_b=tile - 1, **two)

    # DMA rows whose word count needs a seventeenth bit
    for direction, store in (("load", 0), ("store", 1)):
        def dma(name, gbuf_addr, row_bytes, count1=1):
            cases.append((f"dma_{direction}_{name}",
                          encode_dma(store, 0, gbuf_addr, row_bytes, count1=count1)))

        dma("row_65535_at_zero", 0, 65535)
        dma("row_65534_at_zero", 0, 65534)
        dma("row_65534_21_rows_no_stride", 456, 65534, count1=21)
        dma("row_65535_last_word", gbuf - 1, 65535)
        dma("row_65535_one_past_end", max(gbuf - 65536 // block + 1, 0), 65535)

        # The longest row that fits 16 bits and the shortest that does not,
        # each ending at the last gbuf word and one past it. No such row
        # fits the gbuf of BLOCK 8, so there they start at word 0 and 1.
        for row_bytes in (65536 - block, 65536 - block + 1):
            words = -(-row_bytes // block)
            end = max(gbuf - words, 0)
            dma(f"row_{row_bytes}_at_end", end, row_bytes)
            dma(f"row_{row_bytes}_past_end", end + 1, row_bytes)
    return cases


# ----------------------------------------------------------------------------
# Output
# ----------------------------------------------------------------------------

def write_files(out, block):
    words = []
    lines = []
    cases = build_cases(block)
    for index, (name, cmd) in enumerate(cases):
        result = decode(cmd, block)
        words += [get_bits(cmd, dword, 0, 32) for dword in range(16)]
        words += [STATUS_CODE[result.status],
                  result.reads & 0xFFFFFFFF, result.reads >> 32,
                  result.writes & 0xFFFFFFFF, result.writes >> 32]
        lines.append(f"{index} {name} {result.status} {result.reason}".rstrip())
    with open(os.path.join(out, f"cases_{block}.hex"), "w") as f:
        f.write(f"{len(cases):08x}\n")
        f.writelines(f"{w:08x}\n" for w in words)
        f.write(f"{len(cases):08x}\n")
    with open(os.path.join(out, f"cases_{block}.txt"), "w") as f:
        f.writelines(line + "\n" for line in lines)
    return cases, lines


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for block in (32, 8):
        cases, lines = write_files(args.out, block)
        malformed = sum(line.split()[2] == MALFORMED for line in lines)
        print(f"gen_cmd_cases: {len(cases)} cases at BLOCK = {block}, {malformed} malformed")


if __name__ == "__main__":
    main()
