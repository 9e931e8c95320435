# ============================================================================
# test_layer_ref.py  Float64 decoder layer: causality, cache and rotary
# ============================================================================

import numpy as np
import pytest

import layer_ref as ref

ROWS = 40


@pytest.fixture(scope="module")
def params():
    rng = np.random.default_rng(5)

    def weight(rows, cols):
        return rng.standard_normal((rows, cols)) / np.sqrt(cols)

    p = {name: weight(rows, cols) for name, rows, cols in
         [("wq", ref.HIDDEN, ref.HIDDEN), ("wk", ref.HIDDEN, ref.HIDDEN),
          ("wv", ref.HIDDEN, ref.HIDDEN), ("wo", ref.HIDDEN, ref.HIDDEN),
          ("wg", ref.FFN, ref.HIDDEN), ("wu", ref.FFN, ref.HIDDEN),
          ("wd", ref.HIDDEN, ref.FFN)]}
    for name in ("bq", "bk", "bv"):
        p[name] = rng.standard_normal(ref.HIDDEN) * 0.2
    return p


def test_decode_matches_prompt_row(params):
    x = np.random.default_rng(6).standard_normal((ROWS, ref.HIDDEN))
    full, k_all, v_all = ref.layer(x, params, np.arange(ROWS))
    _, k_cache, v_cache = ref.layer(x[:-1], params, np.arange(ROWS - 1))
    step, k_next, v_next = ref.layer(x[-1:], params, [ROWS - 1], k_cache, v_cache)
    assert np.allclose(step[0], full[-1], rtol=0, atol=1e-12)
    assert np.allclose(k_next, k_all, rtol=0, atol=1e-12)
    assert np.allclose(v_next, v_all, rtol=0, atol=1e-12)


def test_causal(params):
    x = np.random.default_rng(7).standard_normal((ROWS, ref.HIDDEN))
    changed = x.copy()
    changed[ROWS // 2:] += 1.0
    first, _, _ = ref.layer(x, params, np.arange(ROWS))
    second, _, _ = ref.layer(changed, params, np.arange(ROWS))
    assert np.array_equal(first[:ROWS // 2], second[:ROWS // 2])
    assert not np.allclose(first[ROWS // 2:], second[ROWS // 2:])


def test_rotary_pairs():
    x = np.random.default_rng(8).standard_normal((3, ref.HIDDEN))
    turned = ref.rotary(x, [0, 1, 77])
    assert np.array_equal(turned[0], x[0])
    pairs = lambda t: np.hypot(t[:, 0::2], t[:, 1::2])
    assert np.allclose(pairs(turned), pairs(x), rtol=1e-13)
    angle = ref.rope_angles([1])[0, 1]
    expect = x[1, 2] * np.cos(angle) - x[1, 3] * np.sin(angle)
    assert turned[1, 2] == pytest.approx(expect, rel=1e-14)


def test_softmax_rows_sum_to_one():
    scores = np.random.default_rng(9).standard_normal((4, 9)) * 30
    assert np.allclose(ref.softmax(scores).sum(axis=1), 1.0, rtol=1e-14)
