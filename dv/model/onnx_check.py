#!/usr/bin/env python3
"""Runs the network as QLinearConv layers under onnxruntime against gq_cli."""

import argparse
import pathlib
import sys

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import float_model  # noqa: E402

try:
    import onnx
    import onnxruntime
    from onnx import TensorProto, helper, numpy_helper
except ImportError as error:
    print(f"FAIL onnx_check: {error}; install with python3 -m pip install onnx onnxruntime")
    sys.exit(1)

TOLERANCE = 1


def conv_node(nodes, initializers, name, source, weights, bias, mult, shift, dilation, relu):
    """One QLinearConv with per-channel scale mult / 2^shift and zero points 0.
    The image holds tap 0 (time t) first, but a convolution with the history
    padded on the left takes the oldest sample first, so the taps are reversed."""
    outputs, fan_in = weights.shape
    taps = 3 if dilation else 1
    inputs = fan_in // taps
    kernel = weights.reshape(outputs, taps, inputs)[:, ::-1, :].transpose(0, 2, 1)
    scale = (np.asarray(mult, dtype=np.float64) / np.exp2(np.asarray(shift, dtype=np.float64))).astype(np.float32)
    tensors = {
        f"{name}_w": np.ascontiguousarray(kernel).astype(np.int8),
        f"{name}_w_scale": np.atleast_1d(scale),
        f"{name}_w_zero": np.zeros(outputs, dtype=np.int8),
        f"{name}_bias": np.atleast_1d(np.asarray(bias, dtype=np.int32)),
    }
    for key, value in tensors.items():
        initializers.append(numpy_helper.from_array(value, key))
    attributes = {"kernel_shape": [taps], "pads": [2 * dilation if dilation else 0, 0]}
    if dilation:
        attributes["dilations"] = [dilation]
    target = f"{name}_conv" if relu else f"{name}_out"
    nodes.append(
        helper.make_node(
            "QLinearConv",
            [source, "unit_scale", "zero_int8", f"{name}_w", f"{name}_w_scale", f"{name}_w_zero",
             "unit_scale", "zero_int8", f"{name}_bias"],
            [target],
            name=name,
            **attributes,
        )
    )
    if relu:
        nodes.append(helper.make_node("Max", [target, "zero_int8"], [f"{name}_out"], name=f"{name}_relu"))
    return f"{name}_out"


def build_model(layers, head):
    nodes = []
    initializers = [
        numpy_helper.from_array(np.array(1.0, dtype=np.float32), "unit_scale"),
        numpy_helper.from_array(np.array(0, dtype=np.int8), "zero_int8"),
    ]
    source = "features"
    for layer, (weights, bias, mult, shift) in enumerate(layers):
        source = conv_node(nodes, initializers, f"layer{layer}", source, weights, bias, mult, shift, 1 << layer, True)
    head_weights, head_bias, head_mult, head_shift = head
    source = conv_node(nodes, initializers, "head", source, head_weights.reshape(1, -1), [head_bias], [head_mult],
                       [head_shift], 0, False)
    graph = helper.make_graph(
        nodes,
        "greenlet_qds_network",
        [helper.make_tensor_value_info("features", TensorProto.INT8, ["cavities", 8, "evaluations"])],
        [helper.make_tensor_value_info(source, TensorProto.INT8, ["cavities", 1, "evaluations"])],
        initializers,
    )
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 13)])
    onnx.checker.check_model(model)
    return model


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="default", choices=float_model.BUILDS)
    parser.add_argument("--weights", required=True, help="weight image text file")
    parser.add_argument("--save", help="write the ONNX model to this file")
    parser.add_argument("cli_output", nargs="+", help="outputs of gq_cli for the same weights, one per record")
    arguments = parser.parse_args()

    n_cav, n_ch, n_layers = float_model.BUILDS[arguments.build]
    layers, head = float_model.parse_image(float_model.read_image(arguments.weights), n_ch, n_layers)
    model = build_model(layers, head)
    if arguments.save:
        onnx.save(model, arguments.save)
    session = onnxruntime.InferenceSession(model.SerializeToString(), providers=["CPUExecutionProvider"])
    failed = 0
    for path in arguments.cli_output:
        scores, features, cavities = float_model.read_cli(path, n_cav)
        if scores.size == 0:
            print(f"{path}: no evaluations")
            failed += 1
            continue
        inputs = np.ascontiguousarray(features[:, :cavities, :].transpose(1, 2, 0)).astype(np.int8)
        (output,) = session.run(None, {"features": inputs})
        reference = output[:, 0, :].T.astype(np.int64)
        difference = np.abs(scores[:, :cavities] - reference)
        print(f"{path}: onnxruntime {onnxruntime.__version__}, {difference.size} scores, "
              f"within {TOLERANCE} LSB {np.mean(difference <= TOLERANCE):.5f}, exact {np.mean(difference == 0):.5f}, "
              f"largest difference {difference.max()} LSB")
        if difference.max() > TOLERANCE:
            failed += 1
            for t, cav in np.argwhere(difference > TOLERANCE)[:20]:
                print(f"miss: evaluation {t} cavity {cav} score {scores[t, cav]} onnxruntime {reference[t, cav]}")
    if failed:
        print(f"FAIL onnx_check {arguments.build}: {failed} records with scores more than {TOLERANCE} LSB off, or empty")
        return 1
    print(f"PASS onnx_check {arguments.build}: {len(arguments.cli_output)} records within {TOLERANCE} LSB")
    return 0


if __name__ == "__main__":
    sys.exit(main())
