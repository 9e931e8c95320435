# ============================================================================
# test_layer_fp.py  Floating-point layer program and host quantizers
# ============================================================================

import numpy as np
import pytest

import gen_layer as gl
from cprmodel.commands import OK, OP_POST, OP_TMATMUL, OP_TMU, decode
from cprmodel.formats import e2m1_units, e4m3_units

# Format fields that only the floating-point configuration sets
FP_FIELDS = ("in0_fp", "in1_fp", "comb_fp8", "in_fp8", "src_fp8", "dst_fp8")


class CommandCase(gl.LayerCase):
    """Layer case that keeps the commands and drops the memory image."""

    def put_bytes(self, addr, data):
        pass


def test_fp4_ties_to_even_and_exponent():
    row = np.zeros((1, gl.BLOCK))
    row[0, :12] = [6, 0.25, 0.75, 1.25, 1.75, 2.5, 3.5, 5, -5, 4.9, 5.1, -0.3]
    codes, exps, dequant = gl.quantize_fp4(row)
    assert exps[0, 0] == 0
    assert list(dequant[0, :12]) == [6, 0, 1, 1, 2, 2, 4, 4, -4, 4, 6, -0.5]
    assert list(codes[0, 0, :12]) == [0x7, 0x0, 0x2, 0x2, 0x4, 0x4, 0x6, 0x6, 0xE, 0x6,
                                      0x7, 0x9]

    # 6.01 no longer fits 6 x 2^0, and 3 fits 6 x 2^-1
    assert gl.quantize_fp4(np.full((1, gl.BLOCK), 6.01))[1][0, 0] == 1
    assert gl.quantize_fp4(np.full((1, gl.BLOCK), 3.0))[1][0, 0] == -1
    assert gl.quantize_fp4(np.zeros((1, gl.BLOCK)))[1][0, 0] == -128


def test_fp4_values_match_the_model_decode():
    values = np.random.default_rng(3).standard_normal((16, 4 * gl.BLOCK)) * 0.05
    codes, exps, dequant = gl.quantize_fp4(values)
    blocks = values.reshape(16, 4, gl.BLOCK)
    for r in range(16):
        for k in range(4):
            decoded = [e2m1_units(int(c)) * 2.0 ** (exps[r, k] - 1) for c in codes[r, k]]
            assert decoded == list(dequant[r, k * gl.BLOCK:(k + 1) * gl.BLOCK])
            peak = np.max(np.abs(blocks[r, k]))
            assert 3 * 2.0 ** exps[r, k] < peak <= 6 * 2.0 ** exps[r, k]


def test_fp8_inputs_keep_four_significant_bits():
    values = np.random.default_rng(4).standard_normal((4, 2 * gl.BLOCK))
    codes, exps, dequant = gl.quantize_fp8(values)
    for r in range(4):
        for k in range(2):
            decoded = [e4m3_units(int(c)) * 2.0 ** (exps[r, k] - 9) for c in codes[r, k]]
            assert decoded == list(dequant[r, k * gl.BLOCK:(k + 1) * gl.BLOCK])
    normal = np.abs(values) > np.max(np.abs(values)) * 2.0 ** -8
    error = np.abs(dequant - values)[normal] / np.abs(values)[normal]
    assert np.max(error) <= 2.0 ** -4


@pytest.fixture(scope="module")
def programs():
    """Commands of the decode step in the integer and fp configurations."""
    out = {}
    for name in ("int", "fp"):
        config = gl.CONFIGS[name]
        case = CommandCase("layer_commands", gl.SEED, config)
        params = gl.make_params(gl.SEED, config)
        x_q = gl.quantize_as(np.random.default_rng(1).standard_normal((1, gl.HIDDEN)),
                             config.residual)
        gl.layer_program(case, params, x_q, gl.DECODE_POS, ({0: 0}, {0: 0}))
        out[name] = [decode(cmd) for cmd in case.commands]
    return out


def test_fp_program_is_well_formed_and_differs_only_in_formats(programs):
    integer, fp = programs["int"], programs["fp"]
    assert len(fp) == len(integer)
    for a, b in zip(integer, fp):
        assert b.status == OK
        assert a.opcode == b.opcode
        fields = {name: 0 if name in FP_FIELDS else value
                  for name, value in b.fields.items()}
        if fields.get("out_fmt") == gl.OUT_FP8:
            fields["out_fmt"] = gl.OUT_MX8
        assert fields == a.fields


def test_fp_program_operand_formats(programs):
    weights = scores = probabilities = residual = appends = 0
    for cmd in programs["fp"]:
        f = cmd.fields
        if cmd.opcode == OP_TMATMUL and f["in1_fmt"] == 1:
            weights += 1
            assert f["in1_fp"] == 1 and f["in0_fp"] == 1 and f["in0_fmt"] == 0
            if f["combine"] == gl.ADD:
                residual += 1
                assert f["out_fmt"] == gl.OUT_MX8 and f["comb_fp8"] == 0
            else:
                assert f["out_fmt"] == gl.OUT_FP8
        elif cmd.opcode == OP_TMATMUL and f["init"] == 1:
            scores += 1
            assert (f["in0_fp"], f["in1_fp"], f["out_fmt"]) == (1, 1, gl.OUT_FP8)
        elif cmd.opcode == OP_TMATMUL:
            probabilities += 1
            assert (f["in0_fp"], f["in1_fp"], f["out_fmt"]) == (0, 1, gl.OUT_FP8)
        elif cmd.opcode == OP_POST and f["func"] == gl.FUNC_EXP and not f["table_load"]:
            assert f["in_fp8"] == 1 and f["out_fmt"] == gl.OUT_MX8
        elif cmd.opcode == OP_TMU and f["kind"] == 2:
            appends += 1
            assert f["src_fp8"] == 1 and f["dst_fp8"] == 1
    assert weights and scores == probabilities == gl.HEADS and residual and appends == 1
