"""The encoder as an integer ONNX graph, run by onnxruntime."""

import numpy as np
import onnx
import onnxruntime
from onnx import TensorProto, helper, numpy_helper

from .program import ACC_W, CELLS, KERNEL, LATENTS, PLANES, layer_weights

OPSET = 17
PLANE_DIM = 4
ACT_MAX = 255


def _const(name, array):
    return numpy_helper.from_array(np.asarray(array), name)


def _round_shift_nodes(prefix, source, shifts, limit, shape):
    """Unsigned round half up, right shift and saturation on a uint32 tensor."""
    shifts = np.asarray(shifts, dtype=np.uint32).reshape(shape)
    halves = np.where(shifts > 0, np.left_shift(np.uint32(1), np.maximum(shifts, 1) - 1), 0).astype(np.uint32)
    nodes = [
        helper.make_node("Add", [source, f"{prefix}_half"], [f"{prefix}_biased"]),
        helper.make_node("BitShift", [f"{prefix}_biased", f"{prefix}_shift"], [f"{prefix}_shifted"], direction="RIGHT"),
        helper.make_node("Min", [f"{prefix}_shifted", f"{prefix}_limit"], [f"{prefix}_out"]),
    ]
    constants = [
        _const(f"{prefix}_half", halves),
        _const(f"{prefix}_shift", shifts),
        _const(f"{prefix}_limit", np.array([limit], dtype=np.uint32)),
    ]
    return nodes, constants, f"{prefix}_out"


def _relu_unsigned(prefix, source):
    nodes = [
        helper.make_node("Max", [source, "zero_i32"], [f"{prefix}_relu"]),
        helper.make_node("Cast", [f"{prefix}_relu"], [f"{prefix}_u32"], to=TensorProto.UINT32),
    ]
    return nodes, f"{prefix}_u32"


def _clamp_nodes(prefix, source, target, acc_w):
    """Clip the exact int32 sums to the signed ACC_W range."""
    top = (1 << (acc_w - 1)) - 1
    nodes = [helper.make_node("Clip", [source, f"{prefix}_low", f"{prefix}_high"], [target])]
    constants = [
        _const(f"{prefix}_low", np.array(-top - 1, dtype=np.int32)),
        _const(f"{prefix}_high", np.array(top, dtype=np.int32)),
    ]
    return nodes, constants


def encoder_graph(setting, acc_w=ACC_W):
    """Fractions [N, 48] uint8 to conv sums, activations, dense sums and latents."""
    conv, dense = layer_weights(setting)
    filters, activations = setting.filters, setting.activations
    nodes = []
    constants = [
        _const("conv_weights", conv),
        _const("dense_weights_t", np.ascontiguousarray(dense.T)),
        _const("zero_u8", np.array(0, dtype=np.uint8)),
        _const("zero_i8", np.array(0, dtype=np.int8)),
        _const("zero_i32", np.array([0], dtype=np.int32)),
        _const("plane_shape", np.array([-1, PLANES, PLANE_DIM, PLANE_DIM], dtype=np.int64)),
        _const("flat_acts", np.array([-1, activations], dtype=np.int64)),
        _const("scales", np.asarray(setting.scales, dtype=np.uint32)),
    ]

    # convolution: cell i is plane i / 16, row (i mod 16) / 4, column i mod 4
    nodes += [
        helper.make_node("Reshape", ["fractions", "plane_shape"], ["planes"]),
        helper.make_node(
            "ConvInteger",
            ["planes", "conv_weights", "zero_u8", "zero_i8"],
            ["conv_exact"],
            kernel_shape=[KERNEL, KERNEL],
            strides=[2, 2],
            pads=[1, 1, 1, 1],
        ),
    ]
    clamp, clamp_constants = _clamp_nodes("conv_clamp", "conv_exact", "conv_grid", acc_w)
    nodes += clamp
    constants += clamp_constants
    nodes.append(helper.make_node("Reshape", ["conv_grid", "flat_acts"], ["conv_sums"]))

    # ReLU, shift and saturation per filter
    relu, source = _relu_unsigned("conv", "conv_grid")
    nodes += relu
    quant, quant_constants, source = _round_shift_nodes("act", source, setting.conv_shifts, ACT_MAX, (1, filters, 1, 1))
    nodes += quant
    constants += quant_constants
    nodes += [
        helper.make_node("Cast", [source], ["act_grid"], to=TensorProto.UINT8),
        helper.make_node("Reshape", ["act_grid", "flat_acts"], ["activations"]),
        helper.make_node("MatMulInteger", ["activations", "dense_weights_t", "zero_u8", "zero_i8"], ["dense_exact"]),
    ]
    clamp, clamp_constants = _clamp_nodes("dense_clamp", "dense_exact", "dense_sums", acc_w)
    nodes += clamp
    constants += clamp_constants

    # scale, shift and latent width
    relu, source = _relu_unsigned("dense", "dense_sums")
    nodes += relu
    nodes.append(helper.make_node("Mul", [source, "scales"], ["scaled"]))
    limit = (1 << setting.latent_width) - 1
    quant, quant_constants, source = _round_shift_nodes("latent", "scaled", setting.shifts, limit, (LATENTS,))
    nodes += quant
    constants += quant_constants
    nodes.append(helper.make_node("Identity", [source], ["latents"]))

    graph = helper.make_graph(
        nodes,
        f"encoder_{setting.name}",
        [helper.make_tensor_value_info("fractions", TensorProto.UINT8, ["N", CELLS])],
        [
            helper.make_tensor_value_info("conv_sums", TensorProto.INT32, ["N", 4 * filters]),
            helper.make_tensor_value_info("activations", TensorProto.UINT8, ["N", activations]),
            helper.make_tensor_value_info("dense_sums", TensorProto.INT32, ["N", LATENTS]),
            helper.make_tensor_value_info("latents", TensorProto.UINT32, ["N", LATENTS]),
        ],
        constants,
    )
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", OPSET)])
    onnx.checker.check_model(model, full_check=True)
    return model


def dense_graph(setting, acc_w=ACC_W):
    """Activations uint8 to clamped dense sums, for feeding the reference model's activations."""
    _, dense = layer_weights(setting)
    nodes = [helper.make_node("MatMulInteger", ["activations", "dense_weights_t", "zero_u8", "zero_i8"], ["dense_exact"])]
    clamp, clamp_constants = _clamp_nodes("dense_clamp", "dense_exact", "dense_sums", acc_w)
    graph = helper.make_graph(
        nodes + clamp,
        f"dense_{setting.name}",
        [helper.make_tensor_value_info("activations", TensorProto.UINT8, ["N", setting.activations])],
        [helper.make_tensor_value_info("dense_sums", TensorProto.INT32, ["N", LATENTS])],
        [
            _const("dense_weights_t", np.ascontiguousarray(dense.T)),
            _const("zero_u8", np.array(0, dtype=np.uint8)),
            _const("zero_i8", np.array(0, dtype=np.int8)),
        ]
        + clamp_constants,
    )
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", OPSET)])
    onnx.checker.check_model(model, full_check=True)
    return model


def session(model):
    options = onnxruntime.SessionOptions()
    options.intra_op_num_threads = 1
    options.inter_op_num_threads = 1
    return onnxruntime.InferenceSession(model.SerializeToString(), options, providers=["CPUExecutionProvider"])


def run_encoder(setting, fractions, acc_w=ACC_W):
    fractions = np.asarray(fractions)
    if fractions.min() < 0 or fractions.max() > ACT_MAX:
        raise ValueError("fractions must be 0 to 255")
    outputs = session(encoder_graph(setting, acc_w)).run(None, {"fractions": fractions.astype(np.uint8)})
    return dict(zip(("conv_sums", "activations", "dense_sums", "latents"), (o.astype(np.int64) for o in outputs)))


def run_dense(setting, activations, acc_w=ACC_W):
    activations = np.asarray(activations)
    if activations.min() < 0 or activations.max() > ACT_MAX:
        raise ValueError("activations must be 0 to 255")
    (sums,) = session(dense_graph(setting, acc_w)).run(None, {"activations": activations.astype(np.uint8)})
    return sums.astype(np.int64)
