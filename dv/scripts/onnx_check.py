#!/usr/bin/env python3
"""Top-class agreement between the INT8 engine and the dequantized float network."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import tv_pack  # noqa: E402

ONNX_VERSION = "1.23.2"
ONNXRUNTIME_VERSION = "1.31.1"
TARGET = 0.97
GRU_DECISIONS_MIN = 200


class Graph:
    """ONNX nodes and initializers of one float network, built layer by layer."""

    def __init__(self):
        from onnx import helper, numpy_helper

        self.helper, self.numpy_helper = helper, numpy_helper
        self.nodes, self.inits = [], []
        self.count = 0

    def const(self, array):
        self.count += 1
        name = f"c{self.count}"
        self.inits.append(self.numpy_helper.from_array(np.asarray(array), name))
        return name

    def node(self, op, inputs, **attrs):
        self.count += 1
        out = f"t{self.count}"
        self.nodes.append(self.helper.make_node(op, inputs, [out], **attrs))
        return out

    def conv(self, x, layer, height, width, pad_x, end_x):
        """Padded convolution or average pooling of one layer, cut to its output size."""
        sy, sx = (2 if layer.sy2 else 1), (2 if layer.sx2 else 1)
        out_h, out_w = height // sy, width // sx
        end_y = max(0, (out_h - 1) * sy + layer.kh - height - layer.pad_y)
        pads = self.const(np.array([0, 0, layer.pad_y, pad_x, 0, 0, end_y, end_x], np.int64))
        padded = self.node("Pad", [x, pads])
        group = 1
        if layer.kind in (tv_pack.CONV, tv_pack.PWCONV):
            w = layer.weights.reshape(layer.out_ch, layer.in_ch, layer.kh, layer.kw)
        else:
            group = layer.out_ch
            w = (np.ones((layer.out_ch, layer.kh * layer.kw)) if layer.kind == tv_pack.AVGPOOL
                 else layer.weights).reshape(layer.out_ch, 1, layer.kh, layer.kw)
        conv = self.node("Conv", [padded, self.const(w.astype(np.float32))], strides=[sy, sx],
                         group=group)
        acc = self.node("Slice", [conv, self.const(np.array([0, 0], np.int64)),
                                  self.const(np.array([out_h, out_w], np.int64)),
                                  self.const(np.array([2, 3], np.int64))])
        return acc, out_h, out_w

    def requant(self, acc, layer, shape):
        """Bias, the float scale of the requantization, and the clamp."""
        scale = layer.mult.astype(np.float64) / np.power(2.0, layer.shift.astype(np.float64))
        y = self.node("Add", [acc, self.const(layer.bias.astype(np.float32).reshape(shape))])
        y = self.node("Mul", [y, self.const(scale.astype(np.float32).reshape(shape))])
        # the clamp keeps the INT8 range, as the engine's does; only the rounding differs
        low = -128.0 if layer.clamp == tv_pack.CLAMP_NONE else 0.0
        high = float(layer.relu6_max) if layer.clamp == tv_pack.CLAMP_RELU6 else 127.0
        return self.node("Clip", [y, self.const(np.float32(low)), self.const(np.float32(high))])

    def gru(self, x, layer):
        """ONNX GRU over the steps of x [1, I, 1, T], giving h' in codes of 1/128.

        A gate value of the engine is its requantized accumulator, so each gate row of the
        float weights is the INT8 row times the float scale of its record. The h columns are
        also scaled by 128 because the float GRU keeps h in [-1, 1].
        """
        inputs, units = layer.in_ch, layer.out_ch
        scale = (layer.mult.astype(np.float64) / np.power(2.0, layer.shift.astype(np.float64))
                 / 256).reshape(4, units, 1)
        bias = layer.bias.astype(np.float64).reshape(4, units, 1) * scale
        w_r, w_z, w_nh, w_nx = (w.astype(np.float64) for w in tv_pack.gru_parts(layer))
        r, z, nh, nx = (scale[k] for k in (tv_pack.GATE_R, tv_pack.GATE_Z, tv_pack.GATE_NH,
                                           tv_pack.GATE_NX))
        # ONNX gate order z, r, h, with b_r and b_z in Wb and b_nh in Rb
        w = np.concatenate([w_z[:, :inputs] * z, w_r[:, :inputs] * r, w_nx * nx])
        rec = 128 * np.concatenate([w_z[:, inputs:] * z, w_r[:, inputs:] * r, w_nh * nh])
        b = np.concatenate([bias[tv_pack.GATE_Z], bias[tv_pack.GATE_R], bias[tv_pack.GATE_NX],
                            np.zeros((2 * units, 1)), bias[tv_pack.GATE_NH]]).reshape(1, -1)
        steps = self.node("Transpose", [x], perm=[3, 0, 2, 1])
        steps = self.node("Reshape", [steps, self.const(np.array([-1, 1, inputs], np.int64))])
        h = self.node("GRU", [steps, self.const(w[None].astype(np.float32)),
                              self.const(rec[None].astype(np.float32)),
                              self.const(b.astype(np.float32))],
                      hidden_size=units, linear_before_reset=1)
        h = self.node("Mul", [h, self.const(np.float32(128))])
        return self.node("Transpose", [h], perm=[1, 3, 2, 0])

    def model(self, name, in_shape, out, out_shape):
        from onnx import TensorProto

        helper = self.helper
        graph = helper.make_graph(
            self.nodes, name,
            [helper.make_tensor_value_info("features", TensorProto.FLOAT, in_shape)],
            [helper.make_tensor_value_info(out, TensorProto.FLOAT, out_shape)], self.inits)
        onnx_model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 17)])
        onnx_model.ir_version = 8
        return onnx_model


def float_graph(model):
    """ONNX graph of the network with every requantization folded into a float scale."""
    g = Graph()
    x = "features"
    height, width = tv_pack.BANDS, tv_pack.FRAMES
    for layer in model.layers:
        if layer.kind in (tv_pack.CONV, tv_pack.DWCONV, tv_pack.PWCONV, tv_pack.AVGPOOL):
            sx = 2 if layer.sx2 else 1
            end_x = max(0, (width // sx - 1) * sx + layer.kw - width - layer.pad_x)
            acc, height, width = g.conv(x, layer, height, width, layer.pad_x, end_x)
            shape = (1, -1, 1, 1)
        elif layer.kind == tv_pack.GAPOOL:
            acc = g.node("ReduceSum", [x, g.const(np.array([2, 3], np.int64))], keepdims=0)
            shape = (1, -1)
        else:
            acc = g.node("MatMul", [x, g.const(layer.weights.T.astype(np.float32))])
            shape = (1, -1)
        x = g.requant(acc, layer, shape)
    return g.model("tarvisio_float", [1, 1, 40, 64], x, [1, model.layers[-1].out_ch])


def stream_graph(model, steps):
    """ONNX graph of a streaming network over `steps` frames, every layer causal.

    Output step j of each layer is computed from the frames up to its own hop only, so one run
    over the whole stream gives the logits of every hop. A GRU runs over the steps from h = 0.
    """
    g = Graph()
    x = "features"
    height, width, factor = tv_pack.BANDS, steps, 1
    for index, layer in enumerate(model.layers):
        shape = (1, -1, 1, 1)
        if layer.kind == tv_pack.GRU:
            x = g.gru(x, layer)
            continue
        if layer.kind == tv_pack.FC and index == len(model.layers) - 1 and factor > 1:
            # the FC runs in every hop on the newest step, so its input is held over the hops
            hold = np.kron(np.eye(width, dtype=np.float32), np.ones((1, factor), np.float32))
            x = g.node("MatMul", [x, g.const(hold)])
            width, factor = width * factor, 1
        if layer.kind in (tv_pack.CONV, tv_pack.DWCONV, tv_pack.PWCONV, tv_pack.AVGPOOL):
            acc, height, width = g.conv(x, layer, height, width, layer.kw - 1, 0)
            factor *= 2 if layer.sx2 else 1
        elif layer.kind == tv_pack.GAPOOL:
            acc = g.node("ReduceSum", [x, g.const(np.array([2], np.int64))], keepdims=1)
        elif layer.kind == tv_pack.TPOOL:
            # steps before the stream start count as zero
            pads = g.const(np.array([0, 0, 0, layer.tpool_n - 1, 0, 0, 0, 0], np.int64))
            ones = np.ones((layer.out_ch, 1, 1, layer.tpool_n), np.float32)
            acc = g.node("Conv", [g.node("Pad", [x, pads]), g.const(ones)], group=layer.out_ch)
        else:
            rows = g.node("Transpose", [x], perm=[0, 2, 3, 1])
            acc = g.node("MatMul", [rows, g.const(layer.weights.T.astype(np.float32))])
            shape = (1, 1, 1, -1)
        x = g.requant(acc, layer, shape)
        if layer.kind == tv_pack.FC:
            x = g.node("Transpose", [x], perm=[0, 3, 1, 2])
    return g.model("tarvisio_stream_float", [1, 1, 40, steps], x,
                   [1, model.layers[-1].out_ch, 1, width])


def decimation(model):
    factor = 1
    for layer in model.layers:
        factor *= 2 if layer.sx2 else 1
    return factor


def read_dump(path):
    """Full-recompute lines: hop model image hex-map logits.

    Streaming lines: hop model image step hex-frame logits, where step counts the hops of the
    stream from 0 and the logits are '-' in a hop whose last layer did not run.
    """
    runs, streams = [], []
    current = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if len(fields) == 5:
                hop, model, image, hexmap, logits = fields
                feature_map = np.frombuffer(bytes.fromhex(hexmap), dtype=np.int8).reshape(40, 64)
                runs.append((int(hop), int(model), image, feature_map,
                             np.array([int(v) for v in logits.split(",")])))
                continue
            hop, model, image, step, hexframe, logits = fields
            model, step = int(model), int(step)
            frame = np.frombuffer(bytes.fromhex(hexframe), dtype=np.int8)
            values = None if logits == "-" else np.array([int(v) for v in logits.split(",")])
            stream = current.get(model)
            if step == 0 or stream is None or stream["image"] != image:
                if step != 0:
                    raise ValueError(f"line {number}: model {model} joins a stream at step {step}")
                stream = {"model": model, "image": image, "hops": [], "frames": [], "logits": []}
                current[model] = stream
                streams.append(stream)
            elif step != len(stream["frames"]):
                raise ValueError(f"line {number}: model {model} step {step} follows step "
                                 f"{len(stream['frames']) - 1}")
            stream["hops"].append(int(hop))
            stream["frames"].append(frame)
            stream["logits"].append(values)
    return runs, streams


def check_streams(streams, onnx, onnxruntime):
    """Decisions after warm-up of every stream, and how many agree on the top class."""
    decisions = agree = 0
    images = {}
    for stream in streams:
        image = stream["image"]
        if image not in images:
            images[image] = tv_pack.parse(open(image, "rb").read())
        model = images[image]
        if not model.stream:
            raise ValueError(f"{image} is not a streaming model")
        steps = len(stream["frames"])
        factor = decimation(model)
        held = model.layers[-1].kind == tv_pack.FC
        recurrent = any(layer.kind == tv_pack.GRU for layer in model.layers)
        stream_decisions = decisions
        width = -(-steps // factor) * factor
        frames = np.zeros((40, width), np.int64)
        frames[:, :steps] = np.stack(stream["frames"], axis=1)

        # the dump's logits come from the C model; the NumPy reference must agree
        reference = tv_pack.stream_logits(model, np.stack(stream["frames"]))
        graph = stream_graph(model, width)
        onnx.checker.check_model(graph)
        session = onnxruntime.InferenceSession(graph.SerializeToString(),
                                               providers=["CPUExecutionProvider"])
        output = session.run(None, {"features": frames.astype(np.float32).reshape(1, 1, 40, width)})
        float_out = np.asarray(output[0]).reshape(model.layers[-1].out_ch, -1)

        for step, (hop, logits) in enumerate(zip(stream["hops"], stream["logits"])):
            expected = reference[step]
            if (expected is None) != (logits is None):
                raise ValueError(f"hop {hop} model {stream['model']} step {step}: NumPy logits "
                                 f"{expected}, dump {logits}")
            if logits is None:
                continue
            index = step if held else step // factor
            if not np.array_equal(expected, logits):
                raise ValueError(f"hop {hop} model {stream['model']} step {step}: NumPy logits "
                                 f"{expected.tolist()}, dump {logits.tolist()}")
            if step < model.warmup:
                continue
            top = int(np.argmax(float_out[:model.n_classes, index]))
            same = logits[top] == logits.max()
            decisions += 1
            agree += int(same)
            if not same:
                print(f"hop {hop} model {stream['model']} step {step}: float top class {top}, "
                      f"INT8 top class {int(np.argmax(logits))} (logits {logits.tolist()})")
        print(f"stream of {image} on model {stream['model']}: {steps} hops, warm-up "
              f"{model.warmup}")
        if recurrent and decisions - stream_decisions < GRU_DECISIONS_MIN:
            raise ValueError(f"{image} on model {stream['model']}: "
                             f"{decisions - stream_decisions} decisions after warm-up, a GRU"
                             f" network needs {GRU_DECISIONS_MIN}")
    return decisions, agree


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dump", help="feature maps and engine logits written by the testbench")
    parser.add_argument("--also", action="append", default=[],
                        help="another image to run on the same feature maps")
    parser.add_argument("--target", type=float, default=TARGET)
    args = parser.parse_args()

    try:
        import onnx
        import onnxruntime
    except ImportError as error:
        print(f"FAIL onnx_check: {error}")
        return 1
    if onnx.__version__ != ONNX_VERSION or onnxruntime.__version__ != ONNXRUNTIME_VERSION:
        print(f"FAIL onnx_check: onnx {onnx.__version__} and onnxruntime "
              f"{onnxruntime.__version__}, want {ONNX_VERSION} and {ONNXRUNTIME_VERSION}")
        return 1

    try:
        runs, streams = read_dump(args.dump)
        decisions, agree = check_streams(streams, onnx, onnxruntime)
    except ValueError as error:
        print(f"FAIL onnx_check: {error}")
        return 1
    if not runs and decisions == 0:
        print("FAIL onnx_check: no decision in the dump")
        return 1

    # extra images get their INT8 logits from the NumPy reference
    for image in args.also:
        model = tv_pack.parse(open(image, "rb").read())
        for hop, _, _, feature_map, _ in list(runs):
            logits = tv_pack.forward(model, feature_map)[-1][0][:model.n_classes]
            runs.append((hop, -1, image, feature_map, logits))

    sessions, images = {}, {}
    for hop, model_index, image, feature_map, logits in runs:
        if image not in sessions:
            images[image] = tv_pack.parse(open(image, "rb").read())
            graph = float_graph(images[image])
            onnx.checker.check_model(graph)
            sessions[image] = onnxruntime.InferenceSession(
                graph.SerializeToString(), providers=["CPUExecutionProvider"])
        model = images[image]

        # the dump's logits come from the C model; the NumPy reference must agree
        reference = tv_pack.forward(model, feature_map)[-1][0][:model.n_classes]
        if not np.array_equal(reference, logits):
            print(f"FAIL onnx_check: hop {hop} model {model_index}: NumPy logits differ")
            return 1

        session = sessions[image]
        output = session.run(None, {"features": feature_map.astype(np.float32).reshape(1, 1, 40, 64)})
        float_logits = np.asarray(output[0]).reshape(-1)[:model.n_classes]
        top = int(np.argmax(float_logits))
        # a tie among the INT8 logits counts for any of the tied classes
        same = logits[top] == logits.max()
        agree += int(same)
        decisions += 1
        if not same:
            print(f"hop {hop} model {model_index}: float top class {top}, "
                  f"INT8 top class {int(np.argmax(logits))} (logits {logits.tolist()})")

    ratio = agree / decisions
    verdict = "PASS" if ratio >= args.target else "FAIL"
    print(f"{verdict} onnx_check: top class agrees on {agree} of {decisions} decisions "
          f"({100 * ratio:.1f}%, target {100 * args.target:.0f}%)")
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
