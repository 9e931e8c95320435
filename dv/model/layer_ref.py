# ============================================================================
# layer_ref.py  Float64 decoder layer, independent of the bit-exact model
# ============================================================================

import numpy as np

HIDDEN = 512
HEADS = 8
HEAD_DIM = 64
FFN = 1536
EPS = 2.0 ** -16
ROPE_BASE = 10000.0


# ----------------------------------------------------------------------------
# Pieces
# ----------------------------------------------------------------------------

def rms_norm(x, eps=EPS):
    """RMSNorm with unit gain; a gain is folded into the next weights."""
    return x / np.sqrt(np.mean(x * x, axis=-1, keepdims=True) + eps)


def rope_angles(positions, head_dim=HEAD_DIM, base=ROPE_BASE):
    """Angle of pair i at each position, shape (positions, head_dim / 2)."""
    inv_freq = base ** (-np.arange(0, head_dim, 2, dtype=np.float64) / head_dim)
    return np.outer(np.asarray(positions, dtype=np.float64), inv_freq)


def rotary(x, positions, heads=HEADS, head_dim=HEAD_DIM):
    """Rotates the pairs (2i, 2i + 1) of every head by the position's angle."""
    angles = rope_angles(positions, head_dim)
    cos, sin = np.cos(angles), np.sin(angles)
    t = x.reshape(x.shape[0], heads, head_dim // 2, 2)
    even, odd = t[..., 0], t[..., 1]
    cos, sin = cos[:, None, :], sin[:, None, :]
    out = np.stack([even * cos - odd * sin, even * sin + odd * cos], axis=-1)
    return out.reshape(x.shape)


def softmax(scores):
    top = np.max(scores, axis=-1, keepdims=True)
    e = np.exp(scores - top)
    return e / np.sum(e, axis=-1, keepdims=True)


def silu(x):
    return x / (1.0 + np.exp(-x))


def attention(q, k_cache, v_cache, q_positions, heads=HEADS, head_dim=HEAD_DIM):
    """Causal attention of q over the cache, whose row t is position t."""
    keys = np.arange(k_cache.shape[0])
    allowed = keys[None, :] <= np.asarray(q_positions)[:, None]
    out = np.zeros((q.shape[0], heads * head_dim))
    for h in range(heads):
        cols = slice(h * head_dim, (h + 1) * head_dim)
        scores = q[:, cols] @ k_cache[:, cols].T / np.sqrt(head_dim)
        scores = np.where(allowed, scores, -np.inf)
        out[:, cols] = softmax(scores) @ v_cache[:, cols]
    return out


# ----------------------------------------------------------------------------
# Layer
# ----------------------------------------------------------------------------

def layer(x, p, positions, k_cache=None, v_cache=None):
    """One decoder layer on the rows of x at the given positions.

    p holds wq, wk, wv, wo, wg, wu, wd (out x in) and bq, bk, bv. The new
    rows of K (after rotary) and V are written into the caches at their
    positions; caches given as None start empty. Returns the output and the
    caches.
    """
    positions = np.asarray(positions)
    length = int(positions.max()) + 1
    if k_cache is None:
        k_cache = np.zeros((length, HIDDEN))
        v_cache = np.zeros((length, HIDDEN))
    else:
        grow = max(0, length - k_cache.shape[0])
        k_cache = np.vstack([k_cache, np.zeros((grow, HIDDEN))])
        v_cache = np.vstack([v_cache, np.zeros((grow, HIDDEN))])

    h = rms_norm(x)
    q = rotary(h @ p["wq"].T + p["bq"], positions)
    k = rotary(h @ p["wk"].T + p["bk"], positions)
    v = h @ p["wv"].T + p["bv"]
    k_cache[positions] = k
    v_cache[positions] = v

    attn = attention(q, k_cache[:length], v_cache[:length], positions)
    x1 = x + attn @ p["wo"].T

    h2 = rms_norm(x1)
    gated = silu(h2 @ p["wg"].T) * (h2 @ p["wu"].T)
    out = x1 + gated @ p["wd"].T
    return out, k_cache, v_cache


def cosine(a, b):
    a = np.asarray(a, dtype=np.float64).ravel()
    b = np.asarray(b, dtype=np.float64).ravel()
    return float(a @ b / (np.linalg.norm(a) * np.linalg.norm(b)))
