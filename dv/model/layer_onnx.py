# ============================================================================
# layer_onnx.py  The decoder layer as an ONNX graph, run in float32
# ============================================================================

import numpy as np

from layer_ref import EPS, HEAD_DIM, HEADS, HIDDEN, rope_angles


def build_graph(p, positions, length):
    """Graph of one layer for the rows at positions over a cache of length.

    The cache rows before the first position come in as inputs past_k and
    past_v (K after rotary). Rotary is a product with a fixed pair-swap
    matrix, and the causal mask an additive constant.
    """
    import onnx
    from onnx import TensorProto, helper, numpy_helper

    rows = len(positions)
    past = length - rows
    nodes, inits = [], []

    def const(name, value):
        inits.append(numpy_helper.from_array(np.asarray(value, dtype=np.float32), name))
        return name

    def node(op, inputs, output, **attrs):
        nodes.append(helper.make_node(op, inputs, [output], **attrs))
        return output

    def rms(x, tag):
        sq = node("Mul", [x, x], f"{tag}_sq")
        mean = node("ReduceMean", [sq, const(f"{tag}_axes_f", [1])], f"{tag}_mean", keepdims=1)
        return node("Div", [x, node("Sqrt", [node("Add", [mean, const(f"{tag}_eps", EPS)],
                                                       f"{tag}_plus")], f"{tag}_root")], f"{tag}_out")

    def linear(x, weight, tag, bias=None):
        out = node("MatMul", [x, const(f"{tag}_wt", weight.T)], f"{tag}_mm")
        if bias is not None:
            out = node("Add", [out, const(f"{tag}_b", bias)], f"{tag}_add")
        return out

    # Rotary tables over the whole hidden width
    angles = rope_angles(positions)
    cos = np.repeat(np.cos(angles), 2, axis=1)
    sin = np.repeat(np.sin(angles), 2, axis=1)
    cos, sin = np.tile(cos, (1, HEADS)), np.tile(sin, (1, HEADS))
    swap = np.zeros((HIDDEN, HIDDEN))
    for i in range(0, HIDDEN, 2):
        swap[i + 1, i] = -1.0
        swap[i, i + 1] = 1.0
    const("rope_cos", cos)
    const("rope_sin", sin)
    const("rope_swap", swap)

    def rope(x, tag):
        turned = node("MatMul", [x, "rope_swap"], f"{tag}_swap")
        return node("Add", [node("Mul", [x, "rope_cos"], f"{tag}_c"),
                            node("Mul", [turned, "rope_sin"], f"{tag}_s")], f"{tag}_rope")

    h = rms("x", "n1")
    q = rope(linear(h, p["wq"], "q", p["bq"]), "q")
    k = rope(linear(h, p["wk"], "k", p["bk"]), "k")
    v = linear(h, p["wv"], "v", p["bv"])
    if past:
        k = node("Concat", ["past_k", k], "k_all", axis=0)
        v = node("Concat", ["past_v", v], "v_all", axis=0)

    def heads(x, tag, count):
        shaped = node("Reshape", [x, const(f"{tag}_shape_f", [count, HEADS, HEAD_DIM])],
                      f"{tag}_shaped")
        return node("Transpose", [shaped], f"{tag}_heads", perm=[1, 0, 2])

    shape_names = []
    for tag in ("qh", "kh", "vh"):
        shape_names.append(tag)
    qh = heads(q, "qh", rows)
    kh = heads(k, "kh", length)
    vh = heads(v, "vh", length)
    kt = node("Transpose", [kh], "kt", perm=[0, 2, 1])
    scores = node("Mul", [node("MatMul", [qh, kt], "qk"), const("scale", 1.0 / np.sqrt(HEAD_DIM))],
                  "scores")
    keys = np.arange(length)[None, :]
    mask = np.where(keys <= np.asarray(positions)[:, None], 0.0, -1e30)
    probs = node("Softmax", [node("Add", [scores, const("mask", mask)], "masked")], "probs",
                 axis=-1)
    attn = node("MatMul", [probs, vh], "pv")
    attn = node("Transpose", [attn], "pv_t", perm=[1, 0, 2])
    attn = node("Reshape", [attn, const("attn_shape_f", [rows, HIDDEN])], "attn")
    x1 = node("Add", ["x", linear(attn, p["wo"], "o")], "x1")

    h2 = rms(x1, "n2")
    gate = linear(h2, p["wg"], "g")
    gate = node("Mul", [gate, node("Sigmoid", [gate], "g_sig")], "g_silu")
    up = linear(h2, p["wu"], "u")
    down = linear(node("Mul", [gate, up], "gated"), p["wd"], "d")
    node("Add", [x1, down], "out")

    # Shapes are integer tensors
    for init in inits:
        if init.name.endswith("_f"):
            init.CopyFrom(numpy_helper.from_array(
                numpy_helper.to_array(init).astype(np.int64), init.name))

    inputs = [helper.make_tensor_value_info("x", TensorProto.FLOAT, [rows, HIDDEN])]
    if past:
        inputs += [helper.make_tensor_value_info(name, TensorProto.FLOAT, [past, HIDDEN])
                   for name in ("past_k", "past_v")]
    outputs = [helper.make_tensor_value_info("out", TensorProto.FLOAT, [rows, HIDDEN])]
    graph = helper.make_graph(nodes, "decoder_layer", inputs, outputs, inits)
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 18)])
    onnx.checker.check_model(model)
    return model


def run(p, x, positions, past_k=None, past_v=None):
    """Runs the layer in onnxruntime in float32; returns float64."""
    import onnxruntime

    length = int(np.max(positions)) + 1
    model = build_graph(p, list(positions), length)
    session = onnxruntime.InferenceSession(model.SerializeToString(),
                                           providers=["CPUExecutionProvider"])
    feeds = {"x": np.asarray(x, dtype=np.float32)}
    if past_k is not None:
        feeds["past_k"] = np.asarray(past_k, dtype=np.float32)
        feeds["past_v"] = np.asarray(past_v, dtype=np.float32)
    return session.run(["out"], feeds)[0].astype(np.float64)
